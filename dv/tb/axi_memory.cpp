#include "axi_memory.h"

#include <cstdio>
#include <algorithm>
#include <cstring>

AxiMemory::AxiMemory(const AxiMemoryConfig& config, uint64_t seed)
    : config_(config), rng_(seed ^ 0x41584934ull) {}

// BACKING STORE

void AxiMemory::write(uint64_t addr, const void* data, size_t size) {
  const uint8_t* bytes = static_cast<const uint8_t*>(data);
  while (size > 0) {
    auto& page = pages_[addr >> 12];
    if (!page) {
      page = std::make_unique<Page>();
      page->fill(config_.fill_byte);
    }
    size_t offset = addr & 0xfff;
    size_t chunk = std::min(size, size_t(4096) - offset);
    std::memcpy(page->data() + offset, bytes, chunk);
    addr += chunk;
    bytes += chunk;
    size -= chunk;
  }
}

void AxiMemory::read(uint64_t addr, void* data, size_t size) const {
  uint8_t* bytes = static_cast<uint8_t*>(data);
  for (size_t i = 0; i < size; ++i) bytes[i] = byte(addr + i);
}

uint8_t AxiMemory::byte(uint64_t addr) const {
  auto it = pages_.find(addr >> 12);
  if (it == pages_.end()) return config_.fill_byte;
  return (*it->second)[addr & 0xfff];
}

void AxiMemory::write32(uint64_t addr, uint32_t value) {
  uint8_t bytes[4];
  for (int i = 0; i < 4; ++i) bytes[i] = uint8_t(value >> (8 * i));
  write(addr, bytes, 4);
}

uint32_t AxiMemory::read32(uint64_t addr) const {
  uint32_t value = 0;
  for (int i = 0; i < 4; ++i) value |= uint32_t(byte(addr + i)) << (8 * i);
  return value;
}

void AxiMemory::clear() { pages_.clear(); }

// TEST SET-UP

void AxiMemory::add_region(const std::string& name, uint64_t base, uint64_t size, bool read,
                           bool write) {
  regions_.push_back({name, base, size, read, write});
}

void AxiMemory::add_error(uint64_t base, uint64_t size, uint32_t resp, bool read, bool write) {
  error_ranges_.push_back({base, size, resp, read, write});
}

// HELPERS

bool AxiMemory::chance(double probability) {
  if (probability <= 0.0) return false;
  double draw = double(rng_() >> 11) * (1.0 / 9007199254740992.0);
  return draw < probability;
}

void AxiMemory::violation(uint64_t cycle, const std::string& text) {
  char prefix[48];
  std::snprintf(prefix, sizeof prefix, "cycle %llu: ", static_cast<unsigned long long>(cycle));
  violations_.push_back(prefix + text);
}

uint64_t AxiMemory::beat_address(uint64_t addr, uint32_t size, uint32_t beat) const {
  if (beat == 0) return addr;
  uint64_t aligned = addr & ~((uint64_t(1) << size) - 1);
  return aligned + (uint64_t(beat) << size);
}

uint32_t AxiMemory::error_response(uint64_t addr, uint64_t bytes, bool is_write) const {
  for (const auto& range : error_ranges_) {
    if (is_write ? !range.write : !range.read) continue;
    if (addr < range.base + range.size && range.base < addr + bytes) return range.resp;
  }
  return AXI_OKAY;
}

void AxiMemory::check_address(uint64_t cycle, const char* channel, uint32_t id, uint64_t addr,
                              uint32_t len, uint32_t size, uint32_t burst, bool is_write) {
  char text[160];
  unsigned full_size = 0;
  while ((1u << full_size) < config_.data_bytes) ++full_size;

  if (burst != 1) {
    std::snprintf(text, sizeof text, "%s id %u addr 0x%llx: burst type %u, expected INCR", channel,
                  id, static_cast<unsigned long long>(addr), burst);
    violation(cycle, text);
  }
  if (size != full_size) {
    std::snprintf(text, sizeof text, "%s id %u addr 0x%llx: size %u, expected %u", channel, id,
                  static_cast<unsigned long long>(addr), size, full_size);
    violation(cycle, text);
  }
  if (!is_write && config_.read_burst_bytes != 0 &&
      len + 1 != config_.read_burst_bytes / config_.data_bytes) {
    std::snprintf(text, sizeof text, "%s id %u addr 0x%llx: len %u, expected %u", channel, id,
                  static_cast<unsigned long long>(addr), len,
                  config_.read_burst_bytes / config_.data_bytes - 1);
    violation(cycle, text);
  }

  uint64_t aligned = addr & ~((uint64_t(1) << size) - 1);
  uint64_t end = aligned + (uint64_t(len + 1) << size);
  if ((addr >> 12) != ((end - 1) >> 12)) {
    std::snprintf(text, sizeof text, "%s id %u addr 0x%llx len %u crosses a 4 KB boundary",
                  channel, id, static_cast<unsigned long long>(addr), len);
    violation(cycle, text);
  }

  bool inside = false;
  for (const auto& region : regions_) {
    if (is_write ? !region.write : !region.read) continue;
    if (addr >= region.base && end <= region.base + region.size) inside = true;
  }
  if (!inside) {
    std::snprintf(text, sizeof text, "%s id %u addr 0x%llx len %u outside every allowed region",
                  channel, id, static_cast<unsigned long long>(addr), len);
    violation(cycle, text);
  }
}

void AxiMemory::check_stable(uint64_t cycle, const AxiMasterPins& m) {
  const AxiMasterPins& p = previous_;
  const AxiSlavePins& q = previous_slave_;
  if (p.arvalid && !q.arready) {
    if (!m.arvalid)
      violation(cycle, "ARVALID dropped before ARREADY");
    else if (m.arid != p.arid || m.araddr != p.araddr || m.arlen != p.arlen ||
             m.arsize != p.arsize || m.arburst != p.arburst || m.arcache != p.arcache ||
             m.arprot != p.arprot)
      violation(cycle, "AR payload changed while ARVALID and not ARREADY");
  }
  if (p.awvalid && !q.awready) {
    if (!m.awvalid)
      violation(cycle, "AWVALID dropped before AWREADY");
    else if (m.awid != p.awid || m.awaddr != p.awaddr || m.awlen != p.awlen ||
             m.awsize != p.awsize || m.awburst != p.awburst || m.awcache != p.awcache ||
             m.awprot != p.awprot)
      violation(cycle, "AW payload changed while AWVALID and not AWREADY");
  }
  if (p.wvalid && !q.wready) {
    if (!m.wvalid)
      violation(cycle, "WVALID dropped before WREADY");
    else if (m.wdata != p.wdata || m.wstrb != p.wstrb || m.wlast != p.wlast)
      violation(cycle, "W payload changed while WVALID and not WREADY");
  }
}

// CYCLE INTERFACE

void AxiMemory::sample(uint64_t cycle, const AxiMasterPins& m) {
  if (have_previous_) check_stable(cycle, m);
  const AxiSlavePins now = out_;
  previous_ = m;
  previous_slave_ = now;
  have_previous_ = true;

  // Read address
  if (m.arvalid && now.arready) {
    check_address(cycle, "AR", m.arid, m.araddr, m.arlen, m.arsize, m.arburst, false);
    ReadBurst burst{};
    burst.id = m.arid;
    burst.addr = m.araddr;
    burst.len = m.arlen;
    burst.size = m.arsize;
    burst.resp = error_response(m.araddr, uint64_t(m.arlen + 1) << m.arsize, false);
    unsigned jitter =
        config_.read_latency_jitter ? unsigned(rng_() % (config_.read_latency_jitter + 1)) : 0;
    burst.ready_cycle = cycle + (config_.read_latency ? config_.read_latency : 1) + jitter;
    reads_[m.arid].push_back(burst);
    stats_.read_bursts++;
    if (burst.resp != AXI_OKAY) stats_.read_error_bursts++;
    if (stats_.read_bursts == 1) stats_.first_read_cycle = cycle;
    stats_.last_read_cycle = cycle;
    stats_.reads_outstanding++;
    if (stats_.reads_outstanding > stats_.reads_outstanding_max)
      stats_.reads_outstanding_max = stats_.reads_outstanding;
    AxiBurstRecord entry{false, burst.id, burst.addr, burst.len, burst.resp, cycle};
    if (record_) records_.push_back(entry);
    for (auto& observer : burst_observers_) observer(entry);
  }

  // Read data
  if (now.rvalid && m.rready) {
    auto& queue = reads_[now.rid];
    ReadBurst& burst = queue.front();
    stats_.read_beats++;
    burst.beat++;
    if (burst.beat > burst.len) {
      queue.pop_front();
      stats_.reads_outstanding--;
      read_active_ = false;
    }
    out_.rvalid = false;
  }

  // Write address
  if (m.awvalid && now.awready) {
    check_address(cycle, "AW", m.awid, m.awaddr, m.awlen, m.awsize, m.awburst, true);
    WriteBurst burst{};
    burst.id = m.awid;
    burst.addr = m.awaddr;
    burst.len = m.awlen;
    burst.size = m.awsize;
    burst.resp = error_response(m.awaddr, uint64_t(m.awlen + 1) << m.awsize, true);
    writes_.push_back(burst);
    stats_.write_bursts++;
    if (burst.resp != AXI_OKAY) stats_.write_error_bursts++;
    stats_.writes_outstanding++;
    if (stats_.writes_outstanding > stats_.writes_outstanding_max)
      stats_.writes_outstanding_max = stats_.writes_outstanding;
    AxiBurstRecord entry{true, burst.id, burst.addr, burst.len, burst.resp, cycle};
    if (record_) records_.push_back(entry);
    for (auto& observer : burst_observers_) observer(entry);
  }

  // Write data
  if (m.wvalid && now.wready) {
    stats_.write_beats++;
    if (writes_.empty()) {
      violation(cycle, "W beat without a preceding AW");
    } else {
      WriteBurst& burst = writes_.front();
      uint64_t addr = beat_address(burst.addr, burst.size, burst.beat);
      unsigned bytes = 1u << burst.size;
      unsigned first = unsigned(addr % config_.data_bytes);
      unsigned last = unsigned((addr & ~uint64_t(bytes - 1)) % config_.data_bytes) + bytes;
      uint64_t lane_base = addr - first;
      for (unsigned lane = 0; lane < config_.data_bytes; ++lane) {
        if (!((m.wstrb >> lane) & 1)) continue;
        if (lane < first || lane >= last) {
          char text[96];
          std::snprintf(text, sizeof text, "WSTRB lane %u set outside the transfer at 0x%llx",
                        lane, static_cast<unsigned long long>(addr));
          violation(cycle, text);
          continue;
        }
        if (burst.resp == AXI_OKAY) write(lane_base + lane, &m.wdata[lane], 1);
      }
      AxiWriteBeat beat{cycle, lane_base, m.wstrb, burst.resp, burst.addr};
      for (auto& observer : write_observers_) observer(beat);
      bool is_last = burst.beat == burst.len;
      if (m.wlast != is_last) {
        char text[96];
        std::snprintf(text, sizeof text, "WLAST %s on beat %u of a %u-beat burst",
                      m.wlast ? "set" : "missing", burst.beat, burst.len + 1);
        violation(cycle, text);
      }
      burst.beat++;
      if (is_last) {
        unsigned jitter = config_.write_latency_jitter
                              ? unsigned(rng_() % (config_.write_latency_jitter + 1))
                              : 0;
        responses_.push_back({burst.id, burst.resp, cycle + config_.write_latency + jitter});
        writes_.pop_front();
      }
    }
  }

  // Write response
  if (now.bvalid && m.bready) {
    responses_.pop_front();
    stats_.writes_outstanding--;
    out_.bvalid = false;
  }
}

void AxiMemory::drive(uint64_t cycle, AxiSlavePins& s) {
  out_.arready = !chance(config_.arready_gap);
  out_.awready = !chance(config_.awready_gap);
  out_.wready = !chance(config_.wready_gap);

  // Read data: hold a beat until it is taken
  if (!out_.rvalid && !chance(config_.rvalid_gap)) {
    ReadBurst* next = nullptr;
    if (read_active_ && !config_.interleave_reads) {
      next = &reads_[read_active_id_].front();
    } else {
      std::vector<ReadBurst*> ready;
      for (auto& entry : reads_)
        if (!entry.second.empty() && entry.second.front().ready_cycle <= cycle)
          ready.push_back(&entry.second.front());
      if (!ready.empty()) next = ready[rng_() % ready.size()];
    }
    if (next) {
      uint64_t addr = beat_address(next->addr, next->size, next->beat);
      uint64_t lane_base = addr - addr % config_.data_bytes;
      out_.rvalid = true;
      out_.rid = next->id;
      // An error range answers only the beats it overlaps, so one bad beat poisons a burst
      out_.rresp = error_response(addr & ~uint64_t(config_.data_bytes - 1), config_.data_bytes,
                                  false);
      out_.rlast = next->beat == next->len;
      out_.rdata.fill(0);
      for (unsigned lane = 0; lane < config_.data_bytes; ++lane)
        out_.rdata[lane] = byte(lane_base + lane);
      read_active_ = true;
      read_active_id_ = next->id;
    }
  }

  // Write response
  if (!out_.bvalid && !responses_.empty() && responses_.front().ready_cycle <= cycle &&
      !chance(config_.bvalid_gap)) {
    out_.bvalid = true;
    out_.bid = responses_.front().id;
    out_.bresp = responses_.front().resp;
  }

  s = out_;
}

void AxiMemory::reset() {
  reads_.clear();
  writes_.clear();
  responses_.clear();
  out_ = AxiSlavePins{};
  have_previous_ = false;
  read_active_ = false;
  stats_.reads_outstanding = 0;
  stats_.writes_outstanding = 0;
}

bool AxiMemory::idle() const {
  for (const auto& entry : reads_)
    if (!entry.second.empty()) return false;
  return writes_.empty() && responses_.empty();
}

void AxiMemory::clear_stats() {
  unsigned reads = stats_.reads_outstanding;
  unsigned writes = stats_.writes_outstanding;
  stats_ = AxiStats{};
  stats_.reads_outstanding = reads;
  stats_.writes_outstanding = writes;
  records_.clear();
}
