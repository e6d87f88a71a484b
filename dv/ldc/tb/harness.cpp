#include "harness.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "Vatw_ldc_top.h"
#include "verilated.h"

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

// PORT PACKING
// Narrow ports are plain integers and wide ones VlWide, so both forms are overloaded.
template <typename T>
void pack(T& port, const uint8_t* bytes, unsigned count) {
  uint64_t value = 0;
  for (unsigned i = 0; i < count; ++i) value |= uint64_t(bytes[i]) << (8 * i);
  port = T(value);
}

template <std::size_t N>
void pack(VlWide<N>& port, const uint8_t* bytes, unsigned count) {
  for (std::size_t word = 0; word < N; ++word) port[word] = 0;
  for (unsigned i = 0; i < count; ++i) port[i / 4] |= uint32_t(bytes[i]) << (8 * (i % 4));
}

static_assert(kAxiDataWidth == 64 || kAxiDataWidth == 128 || kAxiDataWidth == 256,
              "AXI data width must be 64, 128 or 256");

AxiMemoryConfig memory_config() {
  AxiMemoryConfig config;
  config.data_bytes = kAxiDataBytes;
  config.read_burst_bytes = 64;
  config.read_latency = 160;
  config.interleave_reads = true;
  return config;
}

}  // namespace

std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> registry;
  return registry;
}

Harness::Harness(int argc, char** argv, const HarnessOptions& options)
    : memory(memory_config(), options.seed),
      apb(),
      display(options.seed),
      options_(options),
      context_(new VerilatedContext) {
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  context_->randReset(2);
  context_->randSeed(int(options.seed & 0x7fffffff) ? int(options.seed & 0x7fffffff) : 1);
  top_.reset(new Vatw_ldc_top{context_.get(), "atw_ldc_top"});

  options_.reset_cycles = unsigned(plusarg_int("reset_cycles", options_.reset_cycles));
  options_.max_cycles = uint64_t(plusarg_int("max_cycles", (long long)options_.max_cycles));
  memory.config().read_latency = unsigned(plusarg_int("read_latency", 160));
  memory.config().read_latency_jitter = unsigned(plusarg_int("read_jitter", 0));
  trace_ = plusarg_int("trace", 0) != 0;

  // Display clock from plusargs, with a phase that follows the seed unless given
  uint64_t period = uint64_t(plusarg_int("display_period", kFastDisplayPeriod));
  uint64_t phase = uint64_t(
      plusarg_int("display_phase", (long long)((options.seed * 2654435761ull) % period)));
  display.set_clock(period, phase, 0);

  apb.set_step([this] { step(); });
  top_->clk = 0;
  top_->display_clk = 0;
  top_->rst_n = 0;
  top_->display_rst_n = 0;
  reset_asserted_ = true;
  display_reset_asserted_ = true;
  drive_clk();
  drive_display();
  top_->eval();
}

Harness::~Harness() {
  if (top_) top_->final();
}

// CLOCKS AND RESETS

void Harness::power_on_reset() {
  set_reset(true);
  set_display_reset(true);
  step(options_.reset_cycles);
  // The display side needs as many of its own edges, whatever its clock
  while (display_reset_age_ < options_.reset_cycles) step();
  set_reset(false);
  set_display_reset(false);
#if VM_COVERAGE
  // Counts taken before the first reset come from the random initial state, not from
  // behaviour, so coverage starts at the release.
  context_->coveragep()->zero();
#endif
}

// The model is evaluated as soon as a reset pin changes. Otherwise the next edge of the other
// clock could come first, and the checkers would sample outputs from before the change beside
// the new reset.
void Harness::set_reset(bool asserted) {
  if (asserted && !reset_asserted_) reset_age_ = 0;
  reset_asserted_ = asserted;
  top_->rst_n = !asserted;
  drive_clk();
  top_->eval();
}

void Harness::set_display_reset(bool asserted) {
  if (asserted && !display_reset_asserted_) display_reset_age_ = 0;
  if (!asserted) {
    display_reset_pulse_ = 0;
    before_display_release_ = nullptr;
  }
  display_reset_asserted_ = asserted;
  top_->display_rst_n = !asserted;
  top_->eval();
}

void Harness::pulse_display_reset(unsigned edges, std::function<void()> before_release) {
  if (edges == 0) fail("display reset pulse of no edges");
  set_display_reset(true);
  display_reset_pulse_ = edges;
  before_display_release_ = std::move(before_release);
}

void Harness::pulse_display_reset_at(uint64_t first_edge, unsigned edges) {
  if (first_edge == display.next_rise()) {
    pulse_display_reset(edges);
    return;
  }
  if (first_edge < display.next_rise() || (first_edge - display.next_rise()) % display.period())
    fail("display reset pulse scheduled off the display clock's coming edges");
  display_reset_at_ = first_edge;
  display_reset_at_edges_ = edges;
}

void Harness::set_reset_probe(bool on, uint32_t addr, uint32_t data) {
  reset_probe_ = on;
  reset_probe_addr_ = addr;
  reset_probe_data_ = data;
  drive_clk();
}

void Harness::set_display_clock(uint64_t period, uint64_t phase) {
  display.set_clock(period, phase, time_);
}

// Only rising edges act in the design, so a clock falls in the evaluation of the other clock's
// next rise, or in an evaluation of its own just before it rises again. Rising edges of both
// clocks at the same time happen in one evaluation, so flops of both domains sample the values
// from before them.
void Harness::step(unsigned cycles) {
  for (unsigned i = 0; i < cycles; ++i) {
    const uint64_t clk_rise = (cycle_ + 1) * kClockPeriod;
    for (;;) {
      const uint64_t next = std::min(clk_rise, display.next_rise());
      const bool clk_edge = next == clk_rise;
      const bool display_edge = display.next_rise() == next;

      if ((clk_edge && clk_high_) || (display_edge && display.high())) {
        top_->clk = 0;
        top_->display_clk = 0;
        clk_high_ = false;
        display.fall();
        time_ = next - 1;
        context_->time(time_);
        top_->eval();
        check_errors();
      }

      if (clk_edge) {
        sample_clk();
        for (auto& monitor : monitors_) monitor();
      }
      if (display_edge) {
        sample_display();
        for (auto& monitor : display_monitors_) monitor();
      }

      // Last edge of a display reset pulse
      if (display_edge && display_reset_pulse_ && display_reset_age_ + 1 >= display_reset_pulse_ &&
          before_display_release_) {
        auto hook = std::move(before_display_release_);
        before_display_release_ = nullptr;
        hook();
      }

      time_ = next;
      context_->time(time_);
      top_->clk = clk_edge;
      clk_high_ = clk_edge;
      top_->display_clk = display_edge;
      if (display_edge)
        display.rise(time_);
      else
        display.fall();
      top_->eval();
      if (clk_edge) {
        ++cycle_;
        if (reset_asserted_) ++reset_age_;
        drive_clk();
      }
      if (display_edge) {
        ++display_cycle_;
        if (display_reset_asserted_) ++display_reset_age_;
        if (display_reset_pulse_ && display_reset_age_ >= display_reset_pulse_) {
          display_reset_pulse_ = 0;
          set_display_reset(false);
        }
        drive_display();
        if (display_reset_at_ && display.next_rise() >= display_reset_at_) {
          if (display.next_rise() > display_reset_at_) fail("scheduled display reset missed");
          display_reset_at_ = 0;
          pulse_display_reset(display_reset_at_edges_);
        }
      }
      check_errors();
      if (clk_edge) break;
    }

    if (cycle_ > options_.max_cycles) {
      char text[64];
      std::snprintf(text, sizeof text, "watchdog at cycle %llu", (unsigned long long)cycle_);
      fail(text);
    }
  }
}

bool Harness::run_until(const std::function<bool()>& done, uint64_t limit) {
  uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) return false;
    step();
  }
  return true;
}

void Harness::wait_for(const std::function<bool()>& done, uint64_t limit,
                       const std::string& what) {
  if (!run_until(done, limit))
    fail(what + " not seen within " + std::to_string(limit) + " cycles");
}

// AGENT CONNECTIONS

void Harness::sample_clk() {
  Vatw_ldc_top& t = *top_;
  const uint64_t now = cycle_;

  if (reset_asserted_) {
    memory.reset();
    apb.reset();
    // Flops are random until the first edge in reset, so the checks start after it
    if (reset_age_ >= 1) {
      if (t.m_axi_arvalid) fail("ARVALID asserted during reset");
      if (t.m_axi_rready) fail("RREADY asserted during reset");
      if (t.s_apb_pready) fail("PREADY asserted during reset");
    }
    return;
  }

  ApbSlavePins apb_pins;
  apb_pins.prdata = t.s_apb_prdata;
  apb_pins.pready = t.s_apb_pready;
  apb_pins.pslverr = t.s_apb_pslverr;
  apb.sample(now, apb_pins);

  AxiMasterPins axi;
  axi.arvalid = t.m_axi_arvalid;
  axi.arid = t.m_axi_arid;
  axi.araddr = t.m_axi_araddr;
  axi.arlen = t.m_axi_arlen;
  axi.arsize = t.m_axi_arsize;
  axi.arburst = t.m_axi_arburst;
  axi.arcache = t.m_axi_arcache;
  axi.arprot = t.m_axi_arprot;
  axi.rready = t.m_axi_rready;
  memory.sample(now, axi);

  if (trace_) {
    if (axi.arvalid)
      std::printf("%llu AR id %u addr %010llx ready %u\n", (unsigned long long)now, axi.arid,
                  (unsigned long long)axi.araddr, unsigned(t.m_axi_arready));
    if (t.m_axi_rvalid)
      std::printf("%llu R id %u last %u ready %u\n", (unsigned long long)now,
                  unsigned(t.m_axi_rid), unsigned(t.m_axi_rlast), unsigned(axi.rready));
  }
}

void Harness::drive_clk() {
  Vatw_ldc_top& t = *top_;
  const uint64_t now = cycle_;

  ApbMasterPins apb_pins;
  AxiSlavePins axi;
  if (!reset_asserted_) {
    apb.drive(now, apb_pins);
    memory.drive(now, axi);
  } else if (reset_probe_) {
    apb_pins.psel = true;
    apb_pins.penable = reset_age_ >= 1;
    apb_pins.pwrite = true;
    apb_pins.paddr = reset_probe_addr_;
    apb_pins.pwdata = reset_probe_data_;
    apb_pins.pstrb = 0xf;
    axi.arready = true;
  }

  t.s_apb_psel = apb_pins.psel;
  t.s_apb_penable = apb_pins.penable;
  t.s_apb_pwrite = apb_pins.pwrite;
  t.s_apb_paddr = apb_pins.paddr & 0xfff;
  t.s_apb_pwdata = apb_pins.pwdata;
  t.s_apb_pstrb = apb_pins.pstrb & 0xf;
  t.s_apb_pprot = apb_pins.pprot & 0x7;

  const uint32_t id_mask = (1u << kAxiIdWidth) - 1;
  t.m_axi_arready = axi.arready;
  t.m_axi_rvalid = axi.rvalid;
  t.m_axi_rid = axi.rid & id_mask;
  pack(t.m_axi_rdata, axi.rdata.data(), kAxiDataBytes);
  t.m_axi_rresp = axi.rresp;
  t.m_axi_rlast = axi.rlast;
}

void Harness::sample_display() {
  Vatw_ldc_top& t = *top_;
  if (display_reset_asserted_) {
    display.reset_stream();
    if (display_reset_age_ >= 1 && t.m_axis_video_tvalid)
      fail("TVALID asserted during display reset");
    return;
  }
  StreamPins pins;
  pins.tvalid = t.m_axis_video_tvalid;
  pins.tdata = t.m_axis_video_tdata;
  pins.tuser = t.m_axis_video_tuser;
  pins.tlast = t.m_axis_video_tlast;
  display.sample(pins);
}

void Harness::drive_display() {
  top_->display_vsync = display.vsync();
  top_->m_axis_video_tready = display.tready();
}

LdcMemory Harness::model_memory() const {
  const AxiMemory* store = &memory;
  LdcMemory view;
  view.read_byte = [store](uint64_t addr) { return store->byte(addr); };
  view.burst_error = [store](uint64_t addr) {
    return store->response(addr & ~uint64_t(63), 64, false) != AXI_OKAY;
  };
  return view;
}

bool Harness::irq() const { return top_->irq; }

// CHECKS

void Harness::check_errors() {
  if (context_->gotError()) fail("simulation error (assertion or $error)");
  if (context_->gotFinish()) fail("design called $finish");
  if (!memory.violations().empty()) fail("AXI " + memory.violations().front());
  if (!display.error().empty()) fail(display.error());
}

void Harness::fail(const std::string& reason) { throw TestFailure(reason); }

void Harness::check(bool condition, const std::string& what) {
  if (!condition) fail(what);
}

void Harness::finish() {
  top_->eval();
  check_errors();
  if (!apb.error().empty()) fail("APB " + apb.error());
#if VM_COVERAGE
  std::string file = plusarg("coverage", "coverage.dat");
  context_->coveragep()->write(file.c_str());
#endif
}

// PLUSARGS

std::string Harness::plusarg(const std::string& name, const std::string& fallback) const {
  std::string key = name + "=";
  const char* match = context_->commandArgsPlusMatch(key.c_str());
  std::string text = match ? match : "";
  if (text.size() <= key.size() + 1 || text.compare(1, key.size(), key) != 0) return fallback;
  return text.substr(key.size() + 1);
}

long long Harness::plusarg_int(const std::string& name, long long fallback) const {
  std::string text = plusarg(name);
  return text.empty() ? fallback : std::strtoll(text.c_str(), nullptr, 0);
}
