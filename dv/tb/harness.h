#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "axi_memory.h"
#include "display_timing.h"
#include "pose_driver.h"

class Vatw_top;
class VerilatedContext;

// BUILD PARAMETERS
// The build passes the top's parameters as defines, so one source serves every width.
#ifndef ATW_AXI_DATA_WIDTH
#define ATW_AXI_DATA_WIDTH 128
#endif
#ifndef ATW_AXI_ADDR_WIDTH
#define ATW_AXI_ADDR_WIDTH 40
#endif
#ifndef ATW_MAX_READ_BURSTS
#define ATW_MAX_READ_BURSTS 32
#endif
#ifndef ATW_TCACHE_KB
#define ATW_TCACHE_KB 32
#endif

constexpr unsigned ceil_log2(unsigned value) {
  return value <= 1 ? 0 : 1 + ceil_log2((value + 1) / 2);
}

constexpr unsigned kAxiDataWidth = ATW_AXI_DATA_WIDTH;
constexpr unsigned kAxiDataBytes = kAxiDataWidth / 8;
constexpr unsigned kAxiAddrWidth = ATW_AXI_ADDR_WIDTH;
constexpr unsigned kMaxReadBursts = ATW_MAX_READ_BURSTS;
constexpr unsigned kTcacheKb = ATW_TCACHE_KB;
constexpr unsigned kAxiIdWidth = ceil_log2(kMaxReadBursts) + 1;

// CLOCKS
constexpr uint64_t kClockPeriod = 2353;         // ps
constexpr uint64_t kDisplayClockPeriod = 6734;  // ps, 148.5 MHz, the pixel clock of 1080p at 60 Hz

class TestFailure : public std::runtime_error {
 public:
  explicit TestFailure(const std::string& reason) : std::runtime_error(reason) {}
};

// The engine's copy of the display line trails the pins by the crossing latency, so a done
// cycle has a line and vsync count the engine must have seen, and the newest it may have seen.
struct BandDone {
  uint64_t cycle;
  unsigned band;
  unsigned status;       // bit 0 stale, 1 late, 2 read error, 3 write error
  unsigned line;         // engine's line in the done cycle, settled view
  uint64_t vsyncs;       // vsyncs the engine has taken, settled view
  unsigned line_next;    // newest view
  uint64_t vsyncs_next;  // newest view
  bool settled() const { return line == line_next && vsyncs == vsyncs_next; }
};

enum BandStatus : unsigned {
  BAND_STALE = 1u << 0,
  BAND_LATE = 1u << 1,
  BAND_READ_ERROR = 1u << 2,
  BAND_WRITE_ERROR = 1u << 3,
};

struct HarnessOptions {
  std::string test;
  uint64_t seed = 1;
  unsigned reset_cycles = 16;
  uint64_t max_cycles = 2000000;  // watchdog
  bool reset_checks = true;       // outputs quiet while rst_n is low
};

class Harness {
 public:
  Harness(int argc, char** argv, const HarnessOptions& options);
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  // CLOCK AND RESET
  void power_on_reset();  // rst_n and display_rst_n together
  void reset(unsigned cycles = 0);
  void set_reset(bool asserted);
  bool in_reset() const { return reset_asserted_; }
  void set_display_reset(bool asserted);
  bool in_display_reset() const { return display_reset_asserted_; }
  // New display clock from the next edge on the phase grid. Line lengths are converted when
  // the display is next configured, so this comes first.
  void set_display_clock(uint64_t period, uint64_t phase);
  void lock_display_clock() { set_display_clock(kClockPeriod, 0); }
  uint64_t time() const { return cycle_ * kClockPeriod; }
  void step(unsigned cycles = 1);
  bool run_until(const std::function<bool()>& done, uint64_t limit);
  void wait_for(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  uint64_t cycle() const { return cycle_; }

  // Called every cycle just before the rising edge, after the agents have sampled
  void add_monitor(std::function<void()> monitor) { monitors_.push_back(std::move(monitor)); }

  // CHECKS
  [[noreturn]] void fail(const std::string& reason);
  void check(bool condition, const std::string& what);
  void finish();

  // PLUSARGS
  std::string plusarg(const std::string& name, const std::string& fallback = "") const;
  long long plusarg_int(const std::string& name, long long fallback) const;
  double plusarg_double(const std::string& name, double fallback) const;
  bool plusarg_flag(const std::string& name) const;

  // AGENTS
  Vatw_top& dut() { return *top_; }
  VerilatedContext& context() { return *context_; }
  const HarnessOptions& options() const { return options_; }
  AxiMemory memory;
  ApbDriver apb;
  PoseDriver pose;
  DisplayTiming display;

  const std::vector<BandDone>& bands() const { return bands_; }
  bool irq() const;

 private:
  void sample();
  void drive();
  void drive_display();
  void display_edge(uint64_t time);
  void check_errors();

  HarnessOptions options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vatw_top> top_;
  uint64_t cycle_ = 0;
  bool reset_asserted_ = false;
  bool display_reset_asserted_ = false;
  unsigned reset_age_ = 0;
  std::vector<BandDone> bands_;
  std::vector<std::function<void()>> monitors_;
};

// TEST REGISTRY
using TestFunction = void (*)(Harness&);

struct TestEntry {
  const char* name;
  TestFunction function;
};

std::vector<TestEntry>& test_registry();

struct TestRegistration {
  TestRegistration(const char* name, TestFunction function) {
    test_registry().push_back({name, function});
  }
};

#define ATW_TEST(name, harness)                                              \
  static void atw_test_##name(Harness& harness);                             \
  static TestRegistration atw_registration_##name(#name, atw_test_##name);   \
  static void atw_test_##name(Harness& harness)
