#include "harness.h"

#include <cstdio>
#include <cstdlib>

#include "Vatw_top.h"
#include "verilated.h"

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

// PORT PACKING
// Narrow ports are plain integers and wide ones VlWide, so both forms are overloaded.
template <typename T>
void unpack(const T& port, uint8_t* bytes, unsigned count) {
  for (unsigned i = 0; i < count; ++i) bytes[i] = uint8_t(uint64_t(port) >> (8 * i));
}

template <std::size_t N>
void unpack(const VlWide<N>& port, uint8_t* bytes, unsigned count) {
  for (unsigned i = 0; i < count; ++i) bytes[i] = uint8_t(port[i / 4] >> (8 * (i % 4)));
}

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

template <typename T>
uint64_t as_integer(const T& port) {
  return uint64_t(port);
}

static_assert(kAxiDataWidth == 64 || kAxiDataWidth == 128 || kAxiDataWidth == 256,
              "AXI data width must be 64, 128 or 256");

AxiMemoryConfig memory_config() {
  AxiMemoryConfig config;
  config.data_bytes = kAxiDataBytes;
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
      pose(options.seed),
      options_(options),
      context_(new VerilatedContext) {
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  context_->randReset(2);
  context_->randSeed(int(options.seed & 0x7fffffff) ? int(options.seed & 0x7fffffff) : 1);
  top_.reset(new Vatw_top{context_.get(), "atw_top"});

  options_.reset_cycles = unsigned(plusarg_int("reset_cycles", options_.reset_cycles));
  options_.max_cycles = uint64_t(plusarg_int("max_cycles", (long long)options_.max_cycles));

  // Display clock from plusargs, with a phase that follows the seed unless given
  uint64_t display_period = uint64_t(plusarg_int("display_period", kDisplayClockPeriod));
  uint64_t display_phase = uint64_t(
      plusarg_int("display_phase", (long long)((options.seed * 2654435761ull) % display_period)));
  display.set_clocks(kClockPeriod, display_period, display_phase, 0);
  display.configure({});

  apb.set_step([this] { step(); });
  top_->clk = 0;
  top_->rst_n = 0;
  top_->display_clk = 0;
  top_->display_rst_n = 0;
  drive();
  drive_display();
  top_->eval();
}

Harness::~Harness() {
  if (top_) top_->final();
}

// CLOCK AND RESET

void Harness::power_on_reset() {
  set_reset(true);
  set_display_reset(true);
  step(options_.reset_cycles);
  set_reset(false);
  set_display_reset(false);
}

void Harness::reset(unsigned cycles) {
  if (cycles == 0) cycles = options_.reset_cycles;
  set_reset(true);
  step(cycles);
  set_reset(false);
}

void Harness::set_reset(bool asserted) {
  if (asserted && !reset_asserted_) reset_age_ = 0;
  reset_asserted_ = asserted;
  top_->rst_n = !asserted;
  drive();
}

void Harness::set_display_reset(bool asserted) {
  display_reset_asserted_ = asserted;
  top_->display_rst_n = !asserted;
}

void Harness::set_display_clock(uint64_t period, uint64_t phase) {
  display.set_clocks(kClockPeriod, period, phase, time());
}

// Display edges before the next clk edge run on their own. One that meets the clk edge rises in
// the same evaluation, so flops of both domains sample the values from before it.
void Harness::display_edge(uint64_t time) {
  top_->display_clk = 0;
  top_->eval();
  check_errors();
  context_->time(time);
  display.edge(time);
  top_->display_clk = 1;
  top_->eval();
  drive_display();
  check_errors();
}

void Harness::step(unsigned cycles) {
  for (unsigned i = 0; i < cycles; ++i) {
    const uint64_t edge = (cycle_ + 1) * kClockPeriod;
    while (display.next_edge() < edge) display_edge(display.next_edge());
    const bool both = display.next_edge() == edge;

    top_->clk = 0;
    top_->display_clk = 0;
    top_->eval();
    check_errors();

    sample();
    for (auto& monitor : monitors_) monitor();

    context_->time(edge);
    if (both) display.edge(edge);
    top_->clk = 1;
    top_->display_clk = both;
    top_->eval();
    ++cycle_;
    display.set_time(edge);
    if (reset_asserted_) ++reset_age_;

    drive();
    if (both) drive_display();
    check_errors();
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

void Harness::sample() {
  Vatw_top& t = *top_;
  uint64_t now = cycle_;

  if (reset_asserted_) {
    memory.reset();
    apb.reset();
    pose.reset();
    // Registers are random until the first edge in reset, so the checks start after it
    if (options_.reset_checks && reset_age_ >= 1) {
      if (t.m_axi_arvalid || t.m_axi_awvalid || t.m_axi_wvalid)
        fail("AXI VALID asserted during reset");
      if (t.s_axis_pose_tready) fail("pose TREADY asserted during reset");
      if (t.band_done_valid) fail("band_done_valid asserted during reset");
    }
    return;
  }

  ApbSlavePins apb_pins;
  apb_pins.prdata = t.s_apb_prdata;
  apb_pins.pready = t.s_apb_pready;
  apb_pins.pslverr = t.s_apb_pslverr;
  apb.sample(now, apb_pins);

  pose.sample(now, t.s_axis_pose_tready);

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
  axi.awvalid = t.m_axi_awvalid;
  axi.awid = t.m_axi_awid;
  axi.awaddr = t.m_axi_awaddr;
  axi.awlen = t.m_axi_awlen;
  axi.awsize = t.m_axi_awsize;
  axi.awburst = t.m_axi_awburst;
  axi.awcache = t.m_axi_awcache;
  axi.awprot = t.m_axi_awprot;
  axi.wvalid = t.m_axi_wvalid;
  unpack(t.m_axi_wdata, axi.wdata.data(), kAxiDataBytes);
  axi.wstrb = uint32_t(as_integer(t.m_axi_wstrb));
  axi.wlast = t.m_axi_wlast;
  axi.bready = t.m_axi_bready;
  memory.sample(now, axi);

  if (t.band_done_valid) {
    const EngineView settled = display.settled_view(now);
    const EngineView newest = display.newest_view(now);
    bands_.push_back({now, t.band_done_band, t.band_done_status, settled.line, settled.vsyncs,
                      newest.line, newest.vsyncs});
  }
}

void Harness::drive() {
  Vatw_top& t = *top_;
  uint64_t now = cycle_;

  ApbMasterPins apb_pins;
  AxiSlavePins axi;
  PoseStreamPins stream;
  if (!reset_asserted_) {
    apb.drive(now, apb_pins);
    memory.drive(now, axi);
    pose.drive(now, stream);
  }

  t.s_apb_psel = apb_pins.psel;
  t.s_apb_penable = apb_pins.penable;
  t.s_apb_pwrite = apb_pins.pwrite;
  t.s_apb_paddr = apb_pins.paddr & 0xfff;
  t.s_apb_pwdata = apb_pins.pwdata;
  t.s_apb_pstrb = apb_pins.pstrb & 0xf;
  t.s_apb_pprot = apb_pins.pprot & 0x7;

  t.s_axis_pose_tvalid = stream.tvalid;
  for (int word = 0; word < 4; ++word) t.s_axis_pose_tdata[word] = stream.tdata[word];
  t.s_axis_pose_tlast = stream.tlast;

  const uint32_t id_mask = (1u << kAxiIdWidth) - 1;
  t.m_axi_arready = axi.arready;
  t.m_axi_rvalid = axi.rvalid;
  t.m_axi_rid = axi.rid & id_mask;
  pack(t.m_axi_rdata, axi.rdata.data(), kAxiDataBytes);
  t.m_axi_rresp = axi.rresp;
  t.m_axi_rlast = axi.rlast;
  t.m_axi_awready = axi.awready;
  t.m_axi_wready = axi.wready;
  t.m_axi_bvalid = axi.bvalid;
  t.m_axi_bid = axi.bid & id_mask;
  t.m_axi_bresp = axi.bresp;
}

void Harness::drive_display() {
  top_->display_vsync = display.vsync();
  top_->display_line = display.line() & 0xfff;
}

bool Harness::irq() const { return top_->irq; }

// CHECKS

void Harness::check_errors() {
  if (context_->gotError()) fail("simulation error (assertion or $error)");
  if (context_->gotFinish()) fail("design called $finish");
  if (!memory.violations().empty()) fail("AXI " + memory.violations().front());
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

double Harness::plusarg_double(const std::string& name, double fallback) const {
  std::string text = plusarg(name);
  return text.empty() ? fallback : std::strtod(text.c_str(), nullptr);
}

bool Harness::plusarg_flag(const std::string& name) const {
  const char* match = context_->commandArgsPlusMatch(name.c_str());
  if (!match || !*match) return false;
  std::string text = match;
  return text == "+" + name || text.compare(0, name.size() + 2, "+" + name + "=") == 0;
}
