#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>

struct ApbMasterPins {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
  uint32_t pprot = 0;
};

struct ApbSlavePins {
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

struct ApbResult {
  uint32_t data = 0;
  bool slverr = false;
  bool timeout = false;
  uint64_t cycle = 0;  // cycle in which PREADY completed the access
};

class ApbDriver {
 public:
  explicit ApbDriver(unsigned timeout_cycles = 1000) : timeout_cycles_(timeout_cycles) {}

  // Blocking accesses advance the clock through the step function the harness installs
  void set_step(std::function<void()> step) { step_ = std::move(step); }
  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xf, bool* slverr = nullptr);
  uint32_t read(uint32_t addr, bool* slverr = nullptr);
  ApbResult access(bool is_write, uint32_t addr, uint32_t data, uint32_t strb);

  // Non-blocking: queue an access and collect its result later
  unsigned post(bool is_write, uint32_t addr, uint32_t data = 0, uint32_t strb = 0xf,
                uint32_t prot = 0);
  bool done(unsigned ticket) const { return ticket < completed_; }
  const ApbResult& result(unsigned ticket) const { return results_.at(ticket); }
  bool busy() const { return active_ || !queue_.empty(); }

  void set_timeout(unsigned cycles) { timeout_cycles_ = cycles; }
  void set_idle_cycles(unsigned cycles) { idle_cycles_ = cycles; }

  // CYCLE INTERFACE
  void sample(uint64_t cycle, const ApbSlavePins& slave);
  void drive(uint64_t cycle, ApbMasterPins& master);
  void reset();

  const std::string& error() const { return error_; }

 private:
  struct Request {
    bool is_write;
    uint32_t addr;
    uint32_t data;
    uint32_t strb;
    uint32_t prot;
    unsigned ticket;
  };

  std::function<void()> step_;
  std::deque<Request> queue_;
  std::deque<ApbResult> results_;
  unsigned next_ticket_ = 0;
  unsigned completed_ = 0;

  ApbMasterPins out_;
  bool active_ = false;
  Request current_{};
  unsigned wait_ = 0;
  unsigned idle_ = 0;
  unsigned idle_cycles_ = 0;
  unsigned timeout_cycles_;
  std::string error_;
};
