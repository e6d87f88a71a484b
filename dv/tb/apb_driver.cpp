#include "apb_driver.h"

#include <cstdio>
#include <stdexcept>

unsigned ApbDriver::post(bool is_write, uint32_t addr, uint32_t data, uint32_t strb,
                         uint32_t prot) {
  unsigned ticket = next_ticket_++;
  queue_.push_back({is_write, addr, data, is_write ? strb : 0u, prot, ticket});
  results_.emplace_back();
  return ticket;
}

ApbResult ApbDriver::access(bool is_write, uint32_t addr, uint32_t data, uint32_t strb) {
  if (!step_) throw std::runtime_error("APB driver has no clock");
  unsigned ticket = post(is_write, addr, data, strb);
  while (!done(ticket)) step_();
  const ApbResult& result = results_.at(ticket);
  if (result.timeout) {
    char text[96];
    std::snprintf(text, sizeof text, "APB %s of 0x%03x got no PREADY in %u cycles",
                  is_write ? "write" : "read", addr, timeout_cycles_);
    throw std::runtime_error(text);
  }
  return result;
}

void ApbDriver::write(uint32_t addr, uint32_t data, uint32_t strb, bool* slverr) {
  ApbResult result = access(true, addr, data, strb);
  if (slverr) *slverr = result.slverr;
}

uint32_t ApbDriver::read(uint32_t addr, bool* slverr) {
  ApbResult result = access(false, addr, 0, 0);
  if (slverr) *slverr = result.slverr;
  return result.data;
}

// CYCLE INTERFACE

void ApbDriver::sample(uint64_t cycle, const ApbSlavePins& slave) {
  if (!active_ || !out_.penable) return;
  if (slave.pready) {
    ApbResult& result = results_.at(current_.ticket);
    result.data = slave.prdata;
    result.slverr = slave.pslverr;
    result.cycle = cycle;
    completed_ = current_.ticket + 1;
    active_ = false;
    idle_ = 0;
    return;
  }
  if (++wait_ >= timeout_cycles_) {
    ApbResult& result = results_.at(current_.ticket);
    result.timeout = true;
    result.cycle = cycle;
    completed_ = current_.ticket + 1;
    active_ = false;
    error_ = "PREADY timeout";
  }
}

void ApbDriver::drive(uint64_t, ApbMasterPins& master) {
  if (active_) {
    // Setup phase is one cycle, then access until PREADY
    out_.penable = true;
  } else if (!queue_.empty() && idle_ >= idle_cycles_) {
    current_ = queue_.front();
    queue_.pop_front();
    active_ = true;
    wait_ = 0;
    out_.psel = true;
    out_.penable = false;
    out_.pwrite = current_.is_write;
    out_.paddr = current_.addr;
    out_.pwdata = current_.is_write ? current_.data : 0;
    out_.pstrb = current_.strb;
    out_.pprot = current_.prot;
  } else {
    ++idle_;
    out_.psel = false;
    out_.penable = false;
  }
  master = out_;
}

void ApbDriver::reset() {
  active_ = false;
  out_ = ApbMasterPins{};
  while (!queue_.empty()) {
    results_.at(queue_.front().ticket).timeout = true;
    queue_.pop_front();
  }
  completed_ = next_ticket_;
}
