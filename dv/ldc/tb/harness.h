#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "axi_memory.h"
#include "display.h"
#include "ldc_model.h"

class Vatw_ldc_top;
class VerilatedContext;

// BUILD PARAMETERS
// The build passes the top's parameters as defines, so one source serves every build.
#ifndef LDC_AXI_DATA_WIDTH
#define LDC_AXI_DATA_WIDTH 128
#endif
#ifndef LDC_AXI_ADDR_WIDTH
#define LDC_AXI_ADDR_WIDTH 40
#endif
#ifndef LDC_MAX_READ_BURSTS
#define LDC_MAX_READ_BURSTS 32
#endif
#ifndef LDC_CACHE_ROWS
#define LDC_CACHE_ROWS 16
#endif

constexpr unsigned ceil_log2(unsigned value) {
  return value <= 1 ? 0 : 1 + ceil_log2((value + 1) / 2);
}

constexpr unsigned kAxiDataWidth = LDC_AXI_DATA_WIDTH;
constexpr unsigned kAxiDataBytes = kAxiDataWidth / 8;
constexpr unsigned kAxiAddrWidth = LDC_AXI_ADDR_WIDTH;
constexpr unsigned kMaxReadBursts = LDC_MAX_READ_BURSTS;
constexpr unsigned kCacheRows = LDC_CACHE_ROWS;
constexpr unsigned kAxiIdWidth = ceil_log2(kMaxReadBursts) + 1;
constexpr unsigned kMeshId = kMaxReadBursts;

// CLOCKS
constexpr uint64_t kClockPeriod = 2353;         // ps, 425 MHz
constexpr uint64_t kFastDisplayPeriod = 2237;   // ps, 447 MHz, so the stream never paces a test
constexpr uint64_t kPanelDisplayPeriod = 4489;  // ps, 222.75 MHz, 1920x1080 at 90 Hz

class TestFailure : public std::runtime_error {
 public:
  explicit TestFailure(const std::string& reason) : std::runtime_error(reason) {}
};

struct HarnessOptions {
  std::string test;
  uint64_t seed = 1;
  unsigned reset_cycles = 16;
  uint64_t max_cycles = 2000000;  // watchdog
};

class Harness {
 public:
  Harness(int argc, char** argv, const HarnessOptions& options);
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  // CLOCKS AND RESETS
  void power_on_reset();  // rst_n and display_rst_n together
  void set_reset(bool asserted);
  void set_display_reset(bool asserted);
  // display_rst_n from now for exactly this many display_clk edges. The hook runs before the
  // display agent drives the last edge in reset, so a vsync or TREADY that it sets up is on
  // the pins in the first display cycle after the release.
  void pulse_display_reset(unsigned edges, std::function<void()> before_release = nullptr);
  // The same pulse with its first edge in reset at a given display edge, asserted just after
  // the edge before it, so a vsync can be placed at any edge around the pulse
  void pulse_display_reset_at(uint64_t first_edge, unsigned edges);
  bool in_reset() const { return reset_asserted_; }
  bool in_display_reset() const { return display_reset_asserted_; }
  // While rst_n is low, an APB write to addr (setup, then access) and ARREADY high, so that a
  // PREADY or ARVALID in reset would complete a transfer
  void set_reset_probe(bool on, uint32_t addr = 0, uint32_t data = 0);
  // New display clock from the next edge on the phase grid
  void set_display_clock(uint64_t period, uint64_t phase);
  uint64_t time() const { return time_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t display_cycle() const { return display_cycle_; }  // display_clk edges
  void step(unsigned cycles = 1);
  bool run_until(const std::function<bool()>& done, uint64_t limit);
  void wait_for(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  void set_watchdog(uint64_t cycles) { options_.max_cycles = cycles; }

  // Called every cycle just before the rising clk edge, after the agents have sampled
  void add_monitor(std::function<void()> monitor) { monitors_.push_back(std::move(monitor)); }
  // Called at every display_clk edge just before it rises, after the display agent has sampled
  void add_display_monitor(std::function<void()> monitor) {
    display_monitors_.push_back(std::move(monitor));
  }

  // CHECKS
  [[noreturn]] void fail(const std::string& reason);
  void check(bool condition, const std::string& what);
  void finish();

  // PLUSARGS
  std::string plusarg(const std::string& name, const std::string& fallback = "") const;
  long long plusarg_int(const std::string& name, long long fallback) const;

  // AGENTS
  Vatw_ldc_top& dut() { return *top_; }
  const HarnessOptions& options() const { return options_; }
  AxiMemory memory;
  ApbDriver apb;
  Display display;
  // The memory as the model reads it
  LdcMemory model_memory() const;
  bool irq() const;

 private:
  void sample_clk();
  void drive_clk();
  void sample_display();
  void drive_display();
  void check_errors();

  HarnessOptions options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vatw_ldc_top> top_;
  uint64_t cycle_ = 0;
  uint64_t display_cycle_ = 0;
  uint64_t time_ = 0;
  bool clk_high_ = false;
  bool trace_ = false;  // AR and R beats to stdout
  bool reset_asserted_ = false;
  bool display_reset_asserted_ = false;
  unsigned reset_age_ = 0;          // clk edges
  unsigned display_reset_age_ = 0;  // display_clk edges
  unsigned display_reset_pulse_ = 0;  // edges of a pulse in progress, 0 for none
  std::function<void()> before_display_release_;
  uint64_t display_reset_at_ = 0;  // first edge of a scheduled pulse, 0 for none
  unsigned display_reset_at_edges_ = 0;
  bool reset_probe_ = false;
  uint32_t reset_probe_addr_ = 0;
  uint32_t reset_probe_data_ = 0;
  std::vector<std::function<void()>> monitors_;
  std::vector<std::function<void()>> display_monitors_;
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

#define LDC_TEST(name, harness)                                            \
  static void ldc_test_##name(Harness& harness);                           \
  static TestRegistration ldc_registration_##name(#name, ldc_test_##name); \
  static void ldc_test_##name(Harness& harness)
