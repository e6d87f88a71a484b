#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vatw_ldc_top.h"
#include "harness.h"
#include "ldc_mesh.h"
#include "ldc_model.h"
#include "scenario.h"

namespace {

constexpr uint64_t kHigh = kAxiAddrWidth > 38 ? 0x20'0000'0000ull : 0;
constexpr uint64_t kSourceBase = kHigh + 0x0100'0000;
constexpr uint64_t kMeshBase = kHigh + 0x0800'0000;
constexpr uint64_t kSecondSourceBase = kHigh + 0x1000'0000;
constexpr uint64_t kSecondMeshBase = kHigh + 0x1800'0000;

constexpr unsigned kLatency = 160;
constexpr unsigned kSlowLatency = 1500;
constexpr double kArreadyGap = 0.5;

// REGISTERS
struct ShadowRegister {
  uint32_t offset;
  const char* name;
};

const ShadowRegister kShadow[] = {
    {ATW_LDC_REG_SRC_BASE_LO, "SRC_BASE_LO"},   {ATW_LDC_REG_SRC_BASE_HI, "SRC_BASE_HI"},
    {ATW_LDC_REG_SRC_PITCH, "SRC_PITCH"},       {ATW_LDC_REG_SRC_SIZE, "SRC_SIZE"},
    {ATW_LDC_REG_OUT_SIZE, "OUT_SIZE"},         {ATW_LDC_REG_MESH_BASE_LO, "MESH_BASE_LO"},
    {ATW_LDC_REG_MESH_BASE_HI, "MESH_BASE_HI"}, {ATW_LDC_REG_MESH_PITCH, "MESH_PITCH"},
    {ATW_LDC_REG_MESH_GRID, "MESH_GRID"},       {ATW_LDC_REG_ERROR_COLOUR, "ERROR_COLOUR"},
};

std::vector<uint32_t> shadow_values(const LdcConfig& config) {
  return {uint32_t(config.src_base),
          uint32_t(config.src_base >> 32),
          config.src_pitch,
          config.src_width | config.src_height << 16,
          config.out_width | config.out_height << 16,
          uint32_t(config.mesh_base),
          uint32_t(config.mesh_base >> 32),
          config.mesh_pitch,
          config.grid_spacing,
          config.error_colour};
}

void expect_shadow(Harness& harness, const LdcConfig& config, const std::string& when) {
  std::vector<uint32_t> values = shadow_values(config);
  for (size_t i = 0; i < values.size(); ++i)
    expect_register(harness, kShadow[i].offset, values[i],
                    std::string(kShadow[i].name) + " " + when);
}

void expect_counters(Harness& harness, uint32_t value, const std::string& when) {
  for (unsigned k = 0; k < ATW_LDC_COUNTERS; ++k)
    expect_register(harness, ATW_LDC_REG_COUNTER(k), value,
                    "counter " + hex(ATW_LDC_REG_COUNTER(k), 3) + " " + when);
}

// Every register that rst_n sets, but the shadow set, which the caller checks
void expect_reset_state(Harness& harness, const std::string& when) {
  expect_register(harness, ATW_LDC_REG_ID, ATW_LDC_ID_VALUE, "ID " + when);
  expect_register(harness, ATW_LDC_REG_CTRL, 0, "CTRL " + when);
  expect_register(harness, ATW_LDC_REG_STATUS, 0, "STATUS " + when);
  expect_register(harness, ATW_LDC_REG_COMMIT_STATUS, 0, "COMMIT_STATUS " + when);
  expect_register(harness, ATW_LDC_REG_LAST_FRAME, 0, "LAST_FRAME " + when);
  expect_register(harness, ATW_LDC_REG_IRQ_RAW, 0, "IRQ_RAW " + when);
  expect_register(harness, ATW_LDC_REG_IRQ_ENABLE, 0, "IRQ_ENABLE " + when);
  expect_register(harness, ATW_LDC_REG_READ_ERROR_INFO, 0, "READ_ERROR_INFO " + when);
  expect_register(harness, ATW_LDC_REG_MESH_ERROR_INFO, 0, "MESH_ERROR_INFO " + when);
  expect_counters(harness, 0, when);
}

// AXI READ SIDE
// Reads outstanding after every clk edge, counted from the pins. The monitor also fails on
// RREADY low outside reset, on an AR while ARs are forbidden and on irq high while a read
// is outstanding, whenever the test asks for those.
class ReadWatch {
 public:
  explicit ReadWatch(Harness& harness) : harness_(harness) {
    harness.add_monitor([this] { sample(); });
  }

  unsigned outstanding() const { return outstanding_; }
  unsigned mesh_outstanding() const {
    auto it = accepted_.find(kMeshId);
    return it == accepted_.end() ? 0 : unsigned(it->second.size());
  }
  // Reads outstanding after the edge of the given cycle
  unsigned outstanding_after(uint64_t cycle) const {
    return cycle < history_.size() ? history_[cycle] : outstanding_;
  }
  uint64_t ars() const { return line_ars_ + mesh_ars_; }
  const std::vector<uint64_t>& ar_cycles() const { return ar_cycles_; }
  // AR handshakes of one kind at clk edges after the given cycle
  uint64_t ars_after(uint64_t cycle, bool mesh) const {
    uint64_t count = 0;
    for (size_t i = 0; i < ar_cycles_.size(); ++i)
      count += ar_cycles_[i] > cycle && ar_mesh_[i] == mesh;
    return count;
  }
  uint64_t line_ars() const { return line_ars_; }
  uint64_t mesh_ars() const { return mesh_ars_; }
  const std::set<uint64_t>& lines() const { return lines_; }
  uint64_t last_r_cycle() const { return last_r_cycle_; }
  bool beat_at(uint64_t cycle) const {
    return std::binary_search(beat_cycles_.begin(), beat_cycles_.end(), cycle);
  }
  // Whether a read now outstanding has its first R beat due in the given cycles
  bool due_between(uint64_t from, uint64_t to) const {
    for (const auto& entry : accepted_)
      for (uint64_t cycle : entry.second)
        if (cycle + latency_ >= from && cycle + latency_ <= to) return true;
    return false;
  }
  // Cycle of the first R beat that the memory can send for a read now outstanding
  uint64_t first_due() const {
    uint64_t due = ~0ull;
    for (const auto& entry : accepted_)
      if (!entry.second.empty()) due = std::min(due, entry.second.front() + latency_);
    return due;
  }
  void set_latency(unsigned latency) { latency_ = latency; }

  void forbid_ar(const std::string& after) { forbid_ar_ = after; }
  void allow_ar() { forbid_ar_.clear(); }
  // irq must stay low while a read is outstanding, and its first rise is kept
  void watch_irq() {
    watch_irq_ = true;
    irq_cycle_ = 0;
  }
  void unwatch_irq() { watch_irq_ = false; }
  void set_soft_reset(bool running) { soft_reset_ = running; }
  unsigned rready_low() const { return rready_low_; }
  uint64_t irq_cycle() const { return irq_cycle_; }
  // The first ARVALID after this point must meet ARREADY high
  void expect_first_ar() {
    first_ar_pending_ = true;
    first_ar_cycle_ = 0;
  }
  uint64_t first_ar_cycle() const { return first_ar_cycle_; }

 private:
  void sample() {
    Vatw_ldc_top& t = harness_.dut();
    const uint64_t now = harness_.cycle();
    if (history_.size() <= now) history_.resize(now + 1, uint16_t(outstanding_));

    if (harness_.in_reset()) {
      released_ = true;
      accepted_.clear();
      outstanding_ = 0;
      history_[now] = 0;
      return;
    }

    // Flops hold their reset values until the first edge with rst_n high, so RREADY may be low
    // in the cycle after the release, as ARVALID may be high in the cycle before the assertion
    // A soft reset ends with a cycle of reset for fetch, which may take RREADY low then, but
    // never with a read outstanding
    if (!t.m_axi_rready && !released_) {
      if (!soft_reset_ || outstanding_ != 0)
        harness_.fail("RREADY low outside reset at cycle " + std::to_string(now) + " with " +
                      std::to_string(outstanding_) + " reads outstanding");
      ++rready_low_;
    }
    released_ = false;
    if (watch_irq_ && harness_.irq()) {
      if (outstanding_ != 0)
        harness_.fail("irq high at cycle " + std::to_string(now) + " with " +
                      std::to_string(outstanding_) + " reads outstanding");
      if (irq_cycle_ == 0) irq_cycle_ = now;
    }
    if (t.m_axi_arvalid && !forbid_ar_.empty())
      harness_.fail("ARVALID at cycle " + std::to_string(now) + " after " + forbid_ar_);
    if (t.m_axi_arvalid && first_ar_pending_) {
      if (!t.m_axi_arready)
        harness_.fail("ARREADY low at the first AR after a reset, cycle " + std::to_string(now));
      first_ar_pending_ = false;
      first_ar_cycle_ = now;
    }

    if (t.m_axi_arvalid && t.m_axi_arready) {
      const uint32_t id = t.m_axi_arid;
      accepted_[id].push_back(now);
      ar_cycles_.push_back(now);
      ar_mesh_.push_back(id == kMeshId);
      ++outstanding_;
      if (id == kMeshId) {
        ++mesh_ars_;
      } else {
        ++line_ars_;
        lines_.insert(uint64_t(t.m_axi_araddr));
      }
    }
    if (t.m_axi_rvalid && t.m_axi_rready) beat_cycles_.push_back(now);
    if (t.m_axi_rvalid && t.m_axi_rready && t.m_axi_rlast) {
      auto& queue = accepted_[t.m_axi_rid];
      if (queue.empty())
        harness_.fail("R last beat of ID " + std::to_string(t.m_axi_rid) + " with no read");
      queue.pop_front();
      --outstanding_;
      last_r_cycle_ = now;
    }
    history_[now] = uint16_t(outstanding_);
  }

  Harness& harness_;
  std::map<uint32_t, std::deque<uint64_t>> accepted_;  // AR cycles per ID, oldest first
  std::vector<uint16_t> history_;
  unsigned outstanding_ = 0;
  unsigned latency_ = kLatency;
  uint64_t line_ars_ = 0;
  uint64_t mesh_ars_ = 0;
  std::set<uint64_t> lines_;
  uint64_t last_r_cycle_ = 0;
  std::vector<uint64_t> beat_cycles_;  // R beats taken, in order
  std::vector<uint64_t> ar_cycles_;
  std::vector<bool> ar_mesh_;
  std::string forbid_ar_;
  bool watch_irq_ = false;
  uint64_t irq_cycle_ = 0;
  bool first_ar_pending_ = false;
  uint64_t first_ar_cycle_ = 0;
  bool released_ = true;  // first cycle after rst_n
  bool soft_reset_ = false;
  unsigned rready_low_ = 0;
};

// VIDEO STREAM
// After a reset the stream must stay idle from a given display cycle until a beat with TUSER
// starts the next frame. After rst_n the beat shown at the first display edge after step B is
// let through first: it must stay, with its payload, until TREADY takes it.
class StreamWatch {
 public:
  explicit StreamWatch(Harness& harness) : harness_(harness) {
    harness.add_display_monitor([this] { sample(); });
  }

  void expect_idle(uint64_t from_display_cycle, const std::string& after) {
    watch(Phase::idle, from_display_cycle, 0, after);
  }
  // The same from the first display edge later than a time in ps
  void expect_idle_after(uint64_t time, const std::string& after) {
    watch(Phase::idle, 0, time, after);
  }
  // The same, but a beat shown at the first display edge later than the time completes first
  void expect_last_beat_after(uint64_t time, const std::string& after) {
    watch(Phase::first, 0, time, after);
  }
  // TVALID low at every display edge up to and including this time, TUSER or not
  void expect_low_through(uint64_t time, const std::string& after) {
    low_through_ = time;
    low_after_ = after;
  }
  bool idle() const { return phase_ != Phase::off; }
  // Display cycles in a row, up to the last sample, with TVALID high
  uint64_t valid_run() const { return valid_run_; }
  // The same with TVALID high and TREADY low
  uint64_t stall_run() const { return stall_run_; }
  // The beat let through after step B: display edges that showed it, the one taking it
  // included, and the time of that edge
  uint64_t last_beat_edges() const { return last_beat_edges_; }
  uint64_t last_beat_taken() const { return last_beat_taken_; }

 private:
  enum class Phase { off, first, held, idle };

  void watch(Phase phase, uint64_t from_display_cycle, uint64_t time, const std::string& after) {
    phase_ = phase;
    idle_from_ = from_display_cycle;
    idle_time_ = time;
    idle_after_ = after;
    last_beat_edges_ = 0;
    last_beat_taken_ = 0;
  }

  std::string where() const {
    return "display cycle " + std::to_string(harness_.display_cycle()) + " (" +
           std::to_string(harness_.display.next_rise()) + " ps)";
  }

  void sample() {
    Vatw_ldc_top& t = harness_.dut();
    const bool valid = t.m_axis_video_tvalid;
    const bool ready = harness_.display.tready();
    const uint64_t edge = harness_.display.next_rise();
    valid_run_ = valid && !harness_.in_display_reset() ? valid_run_ + 1 : 0;
    stall_run_ = valid && !ready && !harness_.in_display_reset() ? stall_run_ + 1 : 0;

    if (valid && edge <= low_through_)
      harness_.fail("TVALID at " + where() + ", up to " + std::to_string(low_through_) +
                    " ps after " + low_after_);

    if (phase_ == Phase::off) return;
    if (harness_.display_cycle() < idle_from_ || edge <= idle_time_) return;

    if (phase_ == Phase::first) {
      phase_ = valid ? Phase::held : Phase::idle;
      held_ = {valid, uint32_t(t.m_axis_video_tdata), bool(t.m_axis_video_tuser),
               bool(t.m_axis_video_tlast)};
    }
    if (phase_ == Phase::held) {
      if (!valid)
        harness_.fail("TVALID dropped at " + where() + " before TREADY took the beat shown at " +
                      "the first display edge after step B of " + idle_after_);
      if (t.m_axis_video_tdata != held_.tdata || t.m_axis_video_tuser != held_.tuser ||
          t.m_axis_video_tlast != held_.tlast)
        harness_.fail("payload " + hex(t.m_axis_video_tdata, 6) + " at " + where() +
                      " in place of " + hex(held_.tdata, 6) + ", shown at the first display " +
                      "edge after step B of " + idle_after_);
      ++last_beat_edges_;
      if (ready) {
        last_beat_taken_ = edge;
        phase_ = Phase::idle;
      }
      return;
    }

    if (!valid) return;
    if (!t.m_axis_video_tuser)
      harness_.fail("TVALID without TUSER at " + where() + " after " + idle_after_ + " (pixel " +
                    hex(t.m_axis_video_tdata & 0xffffff, 6) + ")");
    phase_ = Phase::off;
  }

  Harness& harness_;
  Phase phase_ = Phase::off;
  uint64_t idle_from_ = 0;
  uint64_t idle_time_ = 0;
  std::string idle_after_;
  StreamPins held_;
  uint64_t last_beat_edges_ = 0;
  uint64_t last_beat_taken_ = 0;
  uint64_t low_through_ = 0;
  std::string low_after_;
  uint64_t valid_run_ = 0;
  uint64_t stall_run_ = 0;
};

// RESET HANDSHAKE
// Rising edges of one clock, at phase + k period
struct ClockGrid {
  uint64_t period;
  uint64_t phase;

  // The n-th edge strictly after a time, since an edge at the same time as one of the other
  // clock samples the values from before it
  uint64_t after(uint64_t time, unsigned n) const {
    const uint64_t k = time < phase ? 0 : (time - phase) / period + 1;
    return phase + (k + n - 1) * period;
  }
};

ClockGrid clk_grid() { return {kClockPeriod, 0}; }

ClockGrid display_grid(const Harness& harness) {
  const uint64_t period = harness.display.period();
  return {period, harness.display.next_rise() % period};
}

// Cycle index of the harness at the clk edge of a given time
uint64_t clk_index(uint64_t time) { return time / kClockPeriod - 1; }

// The handshake of the specification's clocks and resets section, as edge times in ps, for a
// reset alone whose first own edge in reset is at time a and that lasts the given own cycles
struct ResetSteps {
  uint64_t a, b, c, d, e, f, g;
};

ResetSteps reset_steps(const ClockGrid& own, const ClockGrid& other, uint64_t a,
                       unsigned cycles = 1) {
  ResetSteps steps;
  steps.a = a;
  steps.b = other.after(a, 2);
  steps.c = own.after(steps.b, 2);
  steps.d = std::max(own.after(steps.c, 1), a + cycles * own.period);
  steps.e = other.after(steps.d, 2);
  steps.f = own.after(steps.e, 2);
  steps.g = own.after(steps.f, 2);
  return steps;
}

void print_steps(const ResetSteps& steps) {
  std::printf("handshake at ps A %llu, B %llu, C %llu, D %llu, E %llu, F %llu, G %llu\n",
              (unsigned long long)steps.a, (unsigned long long)steps.b,
              (unsigned long long)steps.c, (unsigned long long)steps.d,
              (unsigned long long)steps.e, (unsigned long long)steps.f,
              (unsigned long long)steps.g);
}

// PORTS IN RESET
// At every clk edge with rst_n low PREADY, ARVALID and RREADY are low, and RREADY is low at the
// first edge after it. At every display edge with display_rst_n low TVALID is low. These hold
// from the first edge of a reset, since the pulses come in traffic and no flop is unknown.
class ResetPortWatch {
 public:
  explicit ResetPortWatch(Harness& harness) : harness_(harness) {
    harness.add_monitor([this] { sample_clk(); });
    harness.add_display_monitor([this] { sample_display(); });
  }

 private:
  void sample_clk() {
    Vatw_ldc_top& t = harness_.dut();
    const std::string when = " at cycle " + std::to_string(harness_.cycle());
    if (harness_.in_reset()) {
      if (t.s_apb_pready) harness_.fail("PREADY high with rst_n low" + when);
      if (t.m_axi_arvalid) harness_.fail("ARVALID high with rst_n low" + when);
      if (t.m_axi_rready) harness_.fail("RREADY high with rst_n low" + when);
    } else if (was_in_reset_ && t.m_axi_rready) {
      harness_.fail("RREADY high at the first edge after rst_n" + when);
    }
    was_in_reset_ = harness_.in_reset();
  }

  void sample_display() {
    if (harness_.in_display_reset() && harness_.dut().m_axis_video_tvalid)
      harness_.fail("TVALID high with display_rst_n low at display cycle " +
                    std::to_string(harness_.display_cycle()));
  }

  Harness& harness_;
  bool was_in_reset_ = false;
};

// FRAMES

void wait_frame(Harness& harness, unsigned index, uint64_t limit) {
  const Display& display = harness.display;
  harness.wait_for(
      [&] { return display.frames().size() > index && display.frames()[index].complete(); }, limit,
      "complete frame " + std::to_string(index));
}

// A cut frame's pixels are the first of the model's frame
void check_cut_frame(Harness& harness, unsigned index, const LdcConfig& config) {
  const auto& frames = harness.display.frames();
  if (index >= frames.size()) return;
  const CapturedFrame& cut = frames[index];
  harness.check(!cut.complete(), "frame " + std::to_string(index) + " was not cut");
  std::vector<LdcPixel> expected = ldc_frame(config, harness.model_memory());
  for (size_t i = 0; i < cut.rgb.size(); ++i)
    if (cut.rgb[i] != (expected[i].rgb & 0xffffff))
      harness.fail("cut frame " + std::to_string(index) + " pixel " + std::to_string(i) +
                   ": expected " + hex(expected[i].rgb & 0xffffff, 6) + ", seen " +
                   hex(cut.rgb[i], 6));
  std::printf("cut frame %u: %zu of %zu pixels\n", index, cut.rgb.size(), expected.size());
}

// Frame index is whole, exact and started after the given vsync
void check_next_frame(Harness& harness, unsigned index, const LdcConfig& config,
                      uint64_t first_vsync, uint64_t last_vsync) {
  check_frame(harness, index, config);
  uint64_t vsyncs = harness.display.frames()[index].vsyncs;
  harness.check(vsyncs >= first_vsync && vsyncs <= last_vsync,
                "frame " + std::to_string(index) + " started after vsync " +
                    std::to_string(vsyncs) + ", expected vsync " + std::to_string(first_vsync) +
                    (last_vsync > first_vsync ? " or " + std::to_string(last_vsync) : ""));
}

void start_display(Harness& harness, const LdcConfig& config, uint64_t delay,
                   unsigned cycles_per_pixel = 2) {
  harness.display.set_mode(StreamMode::always_ready);
  harness.display.set_frame_cycles(generous_frame_cycles(config, cycles_per_pixel));
  harness.display.start(delay);
}

uint64_t frame_limit(const LdcConfig& config) {
  return generous_frame_cycles(config) * kPanelDisplayPeriod / kClockPeriod + 20000;
}

// Holds TREADY low until the output FIFO and the pipeline behind it are full
void fill_output_fifo(Harness& harness, unsigned pixels_first, unsigned index) {
  const Display& display = harness.display;
  harness.wait_for(
      [&] {
        return display.frames().size() > index &&
               display.frames()[index].rgb.size() >= pixels_first;
      },
      200000, std::to_string(pixels_first) + " pixels of frame " + std::to_string(index));
  harness.display.set_mode(StreamMode::random_ready, 0.0);
  harness.step(400);
  harness.check(harness.dut().m_axis_video_tvalid, "TVALID low with TREADY held low mid-frame");
}

// TRAFFIC
// A random mesh with offsets near the field limit misses on most lines, and 1,500-cycle reads
// with ARREADY low half the time keep the bound full while the queue fills behind it. A mesh
// row of 1,024 pixels takes 17 bursts, so the first three rows do not fit in the bound and
// the third is still being read when the fills start.

constexpr unsigned kBusyCyclesPerPixel = 8;

LdcConfig busy_config() { return make_config(1024, 48, 1024, 48, 16, kSourceBase, kMeshBase); }

uint64_t busy_frame_limit(const LdcConfig& config) {
  return generous_frame_cycles(config, kBusyCyclesPerPixel) * kFastDisplayPeriod / kClockPeriod +
         20000;
}

void load_busy(Harness& harness, const LdcConfig& config, uint32_t seed) {
  load_source(harness, config, ldc_source_random(config.src_width, config.src_height, seed));
  load_mesh(harness, config, ldc_mesh_random(config, seed, 6 * 256, 7 * 256));
}

void slow_memory(Harness& harness, ReadWatch& reads) {
  harness.memory.config().read_latency = kSlowLatency;
  harness.memory.config().read_latency_jitter = 0;
  harness.memory.config().arready_gap = kArreadyGap;
  reads.set_latency(kSlowLatency);
}

void normal_memory(Harness& harness, ReadWatch& reads) {
  harness.memory.config().read_latency = kLatency;
  harness.memory.config().arready_gap = 0.0;
  reads.set_latency(kLatency);
}

// Waits until MAX_READ_BURSTS reads are outstanding, fills and mesh bursts both among them,
// so fill entries are taken that cannot go on AR, and no R beat is due for a while
void wait_full_bound(Harness& harness, const ReadWatch& reads) {
  const uint64_t margin = 32;
  harness.wait_for(
      [&] {
        const unsigned mesh = reads.mesh_outstanding();
        return reads.outstanding() == kMaxReadBursts && mesh > 0 && mesh < kMaxReadBursts &&
               reads.first_due() > harness.cycle() + margin;
      },
      40 * kSlowLatency,
      std::to_string(kMaxReadBursts) + " reads outstanding with fills and mesh bursts");
}

// DRAIN
// Writes CTRL and polls STATUS and CTRL back to back until the sequence is done. Every cycle
// irq, which has only the done source enabled, and every poll that shows done must find the
// AXI read side idle. No AR may go out once the write has completed.
struct Drain {
  uint64_t write_cycle = 0;
  uint64_t done_cycle = 0;  // first poll that showed done
  unsigned outstanding = 0;
  unsigned mesh_outstanding = 0;
};

Drain run_drain(Harness& harness, ReadWatch& reads, uint32_t ctrl, const std::string& name) {
  const bool soft_reset = ctrl & ATW_LDC_CTRL_SOFT_RESET_MASK;
  const uint32_t state = soft_reset ? ATW_LDC_STATE_SOFT_RESET : ATW_LDC_STATE_DRAINING;
  Drain drain;
  reads.watch_irq();
  reads.set_soft_reset(soft_reset);

  const uint64_t ars = reads.ars();
  const uint64_t posted = harness.cycle();
  drain.mesh_outstanding = reads.mesh_outstanding();
  ApbResult write = harness.apb.access(true, ATW_LDC_REG_CTRL, ctrl, 0xf);
  harness.check(!write.slverr, "PSLVERR on the " + name + " write");
  drain.write_cycle = write.cycle;
  drain.outstanding = reads.outstanding_after(write.cycle - 1);
  harness.check(reads.ars() == ars && (reads.last_r_cycle() < posted || drain.outstanding == 0),
                "reads changed while the " + name + " write was on APB");
  reads.forbid_ar("the " + name + " write at cycle " + std::to_string(write.cycle));

  struct Poll {
    uint64_t cycle;
    bool ctrl;
    uint32_t data;
  };
  std::vector<Poll> polls;
  const uint64_t limit = write.cycle + 4 * kSlowLatency + 20000;
  for (unsigned k = 0; !reads.irq_cycle() || harness.cycle() < reads.irq_cycle() + 12; ++k) {
    if (harness.cycle() > limit)
      harness.fail(name + " not done within " + std::to_string(limit - write.cycle) + " cycles");
    const bool is_ctrl = k % 2;
    ApbResult poll =
        harness.apb.access(false, is_ctrl ? ATW_LDC_REG_CTRL : ATW_LDC_REG_STATUS, 0, 0);
    harness.check(!poll.slverr, "PSLVERR on a poll");
    polls.push_back({poll.cycle, is_ctrl, poll.data});

    const bool done = is_ctrl ? poll.data == 0
                              : !soft_reset && (poll.data & ATW_LDC_STATUS_ABORT_DONE_MASK);
    const unsigned busy = reads.outstanding_after(poll.cycle - 1);
    if (done && busy)
      harness.fail((is_ctrl ? "CTRL" : "STATUS") + std::string(" reads ") + hex(poll.data) +
                   " at cycle " + std::to_string(poll.cycle) + " with " + std::to_string(busy) +
                   " reads outstanding");
    if (done && !drain.done_cycle) drain.done_cycle = poll.cycle;
  }
  reads.unwatch_irq();
  reads.set_soft_reset(false);

  // Each poll shows the sequence running before the done interrupt and ended after it. The
  // bits may settle up to two cycles apart around the end, and the state may show the frame
  // until the write has reached it.
  const uint64_t irq = reads.irq_cycle();
  const uint64_t settle = 2;
  for (const Poll& poll : polls) {
    const std::string when = " at cycle " + std::to_string(poll.cycle) + " (" + name +
                             " written at " + std::to_string(write.cycle) +
                             ", done interrupt at " + std::to_string(irq) + ")";
    const bool before = poll.cycle + settle < irq;
    const bool after = poll.cycle > irq + settle;
    if (poll.ctrl) {
      harness.check((before && poll.data == ctrl) || (after && poll.data == 0) ||
                        (!before && !after && (poll.data == ctrl || poll.data == 0)),
                    "CTRL reads " + hex(poll.data) + when);
      continue;
    }
    const uint32_t seen = poll.data & ATW_LDC_STATUS_STATE_MASK;
    const bool abort_done = poll.data & ATW_LDC_STATUS_ABORT_DONE_MASK;
    const bool early = poll.cycle <= write.cycle + 3 && seen == ATW_LDC_STATE_RUNNING;
    const bool running = (seen == state || early) && (soft_reset || !abort_done);
    const bool ended = seen == ATW_LDC_STATE_IDLE && (soft_reset || abort_done);
    const bool between = seen == state || seen == ATW_LDC_STATE_IDLE;
    harness.check((before && running) || (after && ended) || (!before && !after && between),
                  "STATUS reads " + hex(poll.data) + when);
  }

  std::printf("%s written at cycle %llu with %u reads outstanding (%u mesh), last R beat at "
              "cycle %llu, done interrupt at cycle %llu, first poll showing done at %llu, "
              "%u cycles of RREADY low\n",
              name.c_str(), (unsigned long long)drain.write_cycle, drain.outstanding,
              drain.mesh_outstanding, (unsigned long long)reads.last_r_cycle(),
              (unsigned long long)irq, (unsigned long long)drain.done_cycle, reads.rready_low());
  harness.check(reads.outstanding() == 0, std::to_string(reads.outstanding()) +
                                              " reads still outstanding after the " + name);
  return drain;
}

// FIRST ACCESSES
// An APB write of ERROR_COLOUR and a read of IRQ_ENABLE, posted for the first cycle after a
// release, in either order. Each must complete in its first access cycle.
struct FirstAccess {
  unsigned first = 0;
  unsigned second = 0;
  bool write_first = true;
  uint64_t posted = 0;
  uint32_t colour = 0;
};

FirstAccess post_first_access(Harness& harness, bool write_first, uint32_t colour) {
  harness.check(!harness.apb.busy(), "APB busy at a reset release");
  FirstAccess access;
  access.write_first = write_first;
  access.posted = harness.cycle();
  access.colour = colour;
  for (unsigned k = 0; k < 2; ++k) {
    const bool is_write = (k == 0) == write_first;
    unsigned ticket = harness.apb.post(is_write, is_write ? ATW_LDC_REG_ERROR_COLOUR
                                                          : ATW_LDC_REG_IRQ_ENABLE,
                                       is_write ? colour : 0, is_write ? 0xf : 0);
    (k == 0 ? access.first : access.second) = ticket;
  }
  return access;
}

// The setup phase of the first access is driven at once when the harness releases rst_n, or
// at the next clk edge when posted on a running bus
void check_first_access(Harness& harness, const FirstAccess& access, uint64_t first_done,
                        uint32_t irq_enable, const std::string& after) {
  harness.wait_for([&] { return harness.apb.done(access.second); }, 50,
                   "APB accesses in the first cycles after " + after);
  const ApbResult& first = harness.apb.result(access.first);
  const ApbResult& second = harness.apb.result(access.second);
  const ApbResult& read = access.write_first ? second : first;
  const ApbResult& write = access.write_first ? first : second;
  harness.check(!first.timeout && !second.timeout, "APB timeout after " + after);
  harness.check(first.cycle == first_done && second.cycle == first_done + 2,
                "APB accesses after " + after + " completed at cycles " +
                    std::to_string(first.cycle) + " and " + std::to_string(second.cycle) +
                    ", expected " + std::to_string(first_done) + " and " +
                    std::to_string(first_done + 2));
  harness.check(!write.slverr && !read.slverr, "PSLVERR in the first cycles after " + after);
  harness.check(read.data == irq_enable, "IRQ_ENABLE reads " + hex(read.data) +
                                             " in the first cycles after " + after +
                                             ", expected " + hex(irq_enable));
  expect_register(harness, ATW_LDC_REG_ERROR_COLOUR, access.colour,
                  "ERROR_COLOUR written in the first cycles after " + after);
}

// RESET CASES
LdcConfig reset_config() { return make_config(128, 64, 128, 64, 16, kSourceBase, kMeshBase); }

void load_reset_config(Harness& harness, const LdcConfig& config) {
  load_source(harness, config, ldc_source_random(config.src_width, config.src_height,
                                                 uint32_t(harness.options().seed)));
  load_mesh(harness, config, ldc_mesh_lens(config));
  harness.display.expect_frame(config.out_width, config.out_height);
}

// Starts a frame and returns its index once it has sent some pixels and the output FIFO is
// full behind a low TREADY
unsigned frame_in_flight(Harness& harness, const LdcConfig& config, bool commit) {
  if (commit) commit_set(harness, config);
  enable(harness);
  const unsigned index = unsigned(harness.display.frames().size());
  start_display(harness, config, 50);
  fill_output_fifo(harness, 2000, index);
  return index;
}

// After rst_n the block has no set, so a vsync starts nothing
void expect_quiet(Harness& harness, const ReadWatch& reads, const StreamWatch& stream,
                  const std::string& after) {
  const uint64_t ars = reads.ars();
  harness.step(500);
  harness.check(reads.ars() == ars, "AR within 500 cycles of " + after + " with no set");
  harness.check(stream.idle(), "frame started within 500 cycles of " + after + " with no set");
}

void expect_cleared_shadow(Harness& harness, uint32_t colour, const std::string& after) {
  for (const ShadowRegister& reg : kShadow)
    expect_register(harness, reg.offset, reg.offset == ATW_LDC_REG_ERROR_COLOUR ? colour : 0,
                    std::string(reg.name) + " after " + after);
}

// A whole frame at the next vsync under a new commit of config
void frame_after_commit(Harness& harness, const LdcConfig& config, unsigned index) {
  commit_set(harness, config);
  enable(harness);
  const uint64_t vsync = harness.display.vsyncs() + 1;
  start_display(harness, config, 50);
  wait_frame(harness, index, frame_limit(config));
  check_next_frame(harness, index, config, vsync, vsync);
}

void clk_reset_case(Harness& harness, ReadWatch& reads, StreamWatch& stream,
                    const LdcConfig& config, unsigned cycles, bool write_first) {
  const std::string name = "rst_n of " + std::to_string(cycles) + " cycles";
  std::printf("%s, display_clk period %llu ps\n", name.c_str(),
              (unsigned long long)harness.display.period());
  const unsigned index = frame_in_flight(harness, config, true);

  // rst_n alone with the memory reset beside it, TREADY high and an APB write tried in reset
  harness.display.set_mode(StreamMode::always_ready);
  // Beats of the cut frame may still be loaded up to step B of the handshake
  const ResetSteps steps = reset_steps(clk_grid(), display_grid(harness),
                                       (harness.cycle() + 1) * kClockPeriod, cycles);
  stream.expect_last_beat_after(steps.b, name);
  harness.set_reset_probe(true, ATW_LDC_REG_IRQ_ENABLE, ATW_LDC_IRQ_ALL);
  harness.set_reset(true);
  harness.step(cycles);

  // Release with an APB access, a vsync and TREADY in the first cycle
  const uint32_t colour = 0x5a0000u | cycles;
  FirstAccess access = post_first_access(harness, write_first, colour);
  harness.set_reset_probe(false);
  harness.set_reset(false);
  harness.display.start(0);
  reads.expect_first_ar();
  check_first_access(harness, access, access.posted + 1, 0, name);
  expect_quiet(harness, reads, stream, name);

  expect_reset_state(harness, "after " + name);
  expect_cleared_shadow(harness, colour, name);
  check_cut_frame(harness, index, config);
  frame_after_commit(harness, config, index + 1);
  harness.check(reads.first_ar_cycle() != 0, "no AR after " + name);
}

void display_reset_case(Harness& harness, ReadWatch& reads, StreamWatch& stream,
                        const LdcConfig& config, unsigned edges, bool vsync_at_release,
                        bool commit) {
  const std::string name = "display_rst_n of " + std::to_string(edges) + " display cycles";
  std::printf("%s, %s\n", name.c_str(), vsync_at_release ? "vsync at release" : "no vsync");
  const unsigned index = frame_in_flight(harness, config, commit);
  const uint32_t late = read_register(harness, ATW_LDC_REG_FRAMES_LATE);
  const uint32_t done = read_register(harness, ATW_LDC_REG_FRAMES_DONE);
  harness.check(harness.dut().m_axis_video_tvalid, "TVALID low before " + name);

  // The clk side keeps working, so APB accesses take no wait state during the reset. TVALID
  // stays low up to the third display edge after G, where a new frame's first pixel may load.
  harness.display.set_mode(StreamMode::always_ready);
  const uint64_t period = harness.display.period();
  const ResetSteps steps =
      reset_steps(display_grid(harness), clk_grid(), harness.display.next_rise(), edges);
  print_steps(steps);
  harness.check(steps.a + edges * period < steps.g,
                "stimulus: the vsync at the release of " + name + " is not before G");
  stream.expect_idle(harness.display_cycle(), name);
  stream.expect_low_through(steps.g + 3 * period, "G of " + name);
  harness.pulse_display_reset(edges, [&harness, vsync_at_release] {
    if (vsync_at_release)
      harness.display.start(0);
    else
      harness.display.stop();
  });
  while (harness.in_display_reset()) {
    const uint64_t posted = harness.cycle();
    ApbResult poll = harness.apb.access(false, ATW_LDC_REG_STATUS, 0, 0);
    harness.check(poll.cycle == posted + 2 && !poll.slverr,
                  "STATUS read during " + name + " completed at cycle " +
                      std::to_string(poll.cycle) + ", expected " + std::to_string(posted + 2));
  }
  const uint64_t release_vsyncs = harness.display.vsyncs();
  FirstAccess access = post_first_access(harness, edges % 2, 0x00a500u | edges);
  reads.expect_first_ar();
  check_first_access(harness, access, access.posted + 2, 0, name);

  // A vsync at the release comes before step G of the handshake, so it is ignored
  uint64_t first_vsync = release_vsyncs + 1, last_vsync = release_vsyncs + 1;
  if (!vsync_at_release) {
    // The cut drains and nothing starts until a real vsync
    harness.wait_for(
        [&] {
          return (read_register(harness, ATW_LDC_REG_STATUS) & ATW_LDC_STATUS_STATE_MASK) ==
                 ATW_LDC_STATE_IDLE;
        },
        20000, "idle state after " + name);
    const uint64_t ars = reads.ars();
    harness.step(500);
    harness.check(reads.ars() == ars, "AR after " + name + " with no vsync since");
    harness.check(stream.idle(), "frame started after " + name + " with no vsync since");
    expect_register(harness, ATW_LDC_REG_STATUS, 0, "STATUS after " + name + " with no vsync");
    first_vsync = last_vsync = harness.display.vsyncs() + 1;
    start_display(harness, config, 50);
  }

  wait_frame(harness, index + 1, 2 * frame_limit(config));
  check_next_frame(harness, index + 1, config, first_vsync, last_vsync);
  std::printf("frame after the reset began at vsync %llu (vsync %llu came at the release)\n",
              (unsigned long long)harness.display.frames()[index + 1].vsyncs,
              (unsigned long long)release_vsyncs);
  check_cut_frame(harness, index, config);
  expect_register(harness, ATW_LDC_REG_FRAMES_LATE, late + 1, "FRAMES_LATE after " + name);
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, done + 1, "FRAMES_DONE after " + name);
  harness.check(reads.first_ar_cycle() != 0, "no AR after " + name);
}

// ONE-CYCLE RESETS
// A pulse of one cycle of either reset, in a frame that the block outpaces under random TREADY,
// so the output FIFO holds pixels, with reads outstanding.

constexpr double kPulseReadyChance = 0.3;
constexpr unsigned kPulseReads = 4;
constexpr uint64_t kPulseValidRun = 256;  // display cycles of TVALID in a row before the pulse
constexpr unsigned kPulsePixels = 1000;

// VSYNC AT A GIVEN EDGE
// The display's timing generator is stopped around a pulse, and this places one vsync so
// that the display edge at the given time samples it
class VsyncAt {
 public:
  explicit VsyncAt(Harness& harness) : harness_(harness) {
    harness.add_display_monitor([this] { sample(); });
  }
  void arm(uint64_t time) {
    target_ = time;
    armed_ = true;
  }
  void check_done(const std::string& after) {
    harness_.check(!armed_, "vsync after " + after + " never placed at " + std::to_string(target_) +
                                " ps");
  }

 private:
  void sample() {
    if (!armed_) return;
    const uint64_t edge = harness_.display.next_rise();
    if (edge + harness_.display.period() == target_) {
      harness_.display.start(0);
      armed_ = false;
    } else if (edge >= target_) {
      harness_.fail("vsync edge at " + std::to_string(target_) + " ps passed");
    }
  }

  Harness& harness_;
  uint64_t target_ = 0;
  bool armed_ = false;
};

// TREADY HIGH AGAIN AT A GIVEN EDGE
// The display holds TREADY low, and this raises it for the display edge at the given time on
class ReadyAt {
 public:
  explicit ReadyAt(Harness& harness) : harness_(harness) {
    harness.add_display_monitor([this] { sample(); });
  }
  void arm(uint64_t time) {
    target_ = time;
    armed_ = true;
  }
  bool done() const { return !armed_; }

 private:
  void sample() {
    if (!armed_) return;
    const uint64_t edge = harness_.display.next_rise();
    if (edge + harness_.display.period() == target_) {
      harness_.display.set_mode(StreamMode::always_ready);
      armed_ = false;
    } else if (edge >= target_) {
      harness_.fail("TREADY edge at " + std::to_string(target_) + " ps passed");
    }
  }

  Harness& harness_;
  uint64_t target_ = 0;
  bool armed_ = false;
};

// Frames of the busy mesh on the plain memory, so the block is far faster than the stream
uint64_t pulse_frame_cycles(const Harness& harness, const LdcConfig& config) {
  return paced_frame_cycles(config, harness.display.period(), kPulseReadyChance);
}

uint64_t pulse_frame_limit(const Harness& harness, const LdcConfig& config) {
  return pulse_frame_cycles(harness, config) * harness.display.period() / kClockPeriod + 20000;
}

// Frames after the pulse, the stream always ready, each with room for the busy mesh and for
// a stream on a display clock far slower than clk
uint64_t after_frame_cycles(const Harness& harness, const LdcConfig& config) {
  const uint64_t pixels = uint64_t(config.out_width) * config.out_height;
  const uint64_t block = (kBusyCyclesPerPixel * pixels + 20000) * kClockPeriod;
  return std::max(block / harness.display.period() + 1, 2 * pixels);
}

uint64_t after_frame_limit(const Harness& harness, const LdcConfig& config) {
  return 2 * after_frame_cycles(harness, config) * harness.display.period() / kClockPeriod;
}

void start_after_frames(Harness& harness, const LdcConfig& config, uint64_t delay) {
  harness.display.set_mode(StreamMode::always_ready);
  harness.display.set_frame_cycles(after_frame_cycles(harness, config));
  harness.display.start(delay);
}

// Starts a frame and returns its index once the traffic is there and the extra condition
// holds. The stream must have shown TVALID in every one of the last kPulseValidRun display
// cycles while it took about a third of them, so the output FIFO is not empty.
unsigned pulse_traffic(Harness& harness, const ReadWatch& reads, const StreamWatch& stream,
                       const LdcConfig& config, bool commit,
                       const std::function<bool()>& ready = nullptr) {
  if (commit) commit_set(harness, config);
  enable(harness);
  Display& display = harness.display;
  const unsigned index = unsigned(display.frames().size());
  display.set_mode(StreamMode::random_ready, kPulseReadyChance);
  display.set_frame_cycles(pulse_frame_cycles(harness, config));
  display.start(50);
  harness.wait_for(
      [&] {
        const auto& frames = display.frames();
        return frames.size() == index + 1 && !frames[index].complete() &&
               frames[index].rgb.size() >= kPulsePixels && stream.valid_run() >= kPulseValidRun &&
               reads.outstanding() >= kPulseReads && (!ready || ready());
      },
      pulse_frame_limit(harness, config), "traffic for the reset pulse");
  std::printf("pulse with %u reads outstanding, %zu pixels of frame %u taken, TVALID high for "
              "%llu display cycles\n",
              reads.outstanding(), display.frames()[index].rgb.size(), index,
              (unsigned long long)stream.valid_run());
  return index;
}

// rst_n for one clk edge. TREADY is high from the pulse on, so a pixel presented after B is
// taken. The beat shown at B+1, if any, must complete and no other may follow. In the stalled
// form TREADY is held low from before A until kStallEdges display edges after B, so the beat
// shown then must stay with its payload through B until TREADY rises. The memory is reset with
// rst_n, and the probe drives an APB write and ARREADY in the reset cycle. After it come an APB
// access in the first cycle with rst_n high, ARREADY high, and a vsync at E+1, the first
// display edge that takes it, which starts nothing because rst_n cleared the sets. Two whole
// frames follow a new commit, and no AR goes out before the first of them starts.
constexpr unsigned kStallEdges = 16;

void clk_pulse_case(Harness& harness, ReadWatch& reads, StreamWatch& stream, VsyncAt& vsync,
                    ReadyAt& ready, const LdcConfig& config, bool write_first, bool stall) {
  const std::string name = std::string(stall ? "one-cycle rst_n pulse, stream stalled"
                                             : "one-cycle rst_n pulse");
  std::printf("%s, display_clk period %llu ps\n", name.c_str(),
              (unsigned long long)harness.display.period());
  const unsigned index = pulse_traffic(harness, reads, stream, config, true);

  if (stall) {
    harness.display.set_mode(StreamMode::random_ready, 0.0);
    harness.wait_for([&] { return stream.stall_run() >= 2; }, 100, "a beat held by TREADY low");
  } else {
    harness.display.set_mode(StreamMode::always_ready);
  }
  harness.display.stop();
  const ResetSteps steps =
      reset_steps(clk_grid(), display_grid(harness), (harness.cycle() + 1) * kClockPeriod);
  print_steps(steps);
  const uint64_t period = harness.display.period();
  const uint64_t ready_edge = display_grid(harness).after(steps.b, kStallEdges + 1);
  if (stall) ready.arm(ready_edge);
  stream.expect_last_beat_after(steps.b, name);
  vsync.arm(display_grid(harness).after(steps.e, 1));
  harness.set_reset_probe(true, ATW_LDC_REG_IRQ_ENABLE, ATW_LDC_IRQ_ALL);
  harness.set_reset(true);
  harness.step(1);

  const uint32_t colour = 0x3c0000u | (write_first ? 1 : 2);
  FirstAccess access = post_first_access(harness, write_first, colour);
  harness.set_reset_probe(false);
  harness.set_reset(false);
  reads.forbid_ar(name + " with no set committed");
  check_first_access(harness, access, access.posted + 1, 0, name);
  harness.wait_for([&] { return harness.time() > std::max(steps.g, ready_edge + period); }, 400,
                   "the end of the handshake");
  vsync.check_done(name);

  // The held beat is shown at every edge from B+1 and taken at the first with TREADY high
  if (stall) {
    harness.check(ready.done(), "TREADY not raised after " + name);
    const uint64_t shown = (ready_edge - steps.b) / period;
    harness.check(stream.last_beat_edges() == shown && stream.last_beat_taken() == ready_edge,
                  "beat after " + name + " shown at " + std::to_string(stream.last_beat_edges()) +
                      " display edges from B+1 and taken at " +
                      std::to_string(stream.last_beat_taken()) + " ps, expected " +
                      std::to_string(shown) + " edges and TREADY at " +
                      std::to_string(ready_edge) + " ps");
  }
  std::printf("beat at B+1 shown for %llu display edges, taken at %llu ps\n",
              (unsigned long long)stream.last_beat_edges(),
              (unsigned long long)stream.last_beat_taken());
  expect_quiet(harness, reads, stream, name);

  expect_reset_state(harness, "after " + name);
  expect_cleared_shadow(harness, colour, name);
  check_cut_frame(harness, index, config);

  commit_set(harness, config);
  enable(harness);
  const uint64_t first_vsync = harness.display.vsyncs() + 1;
  start_after_frames(harness, config, 50);
  harness.wait_for([&] { return harness.display.vsyncs() >= first_vsync; }, 1000,
                   "vsync after the commit");
  reads.allow_ar();
  reads.expect_first_ar();
  for (unsigned k = 1; k <= 2; ++k) {
    wait_frame(harness, index + k, after_frame_limit(harness, config));
    check_next_frame(harness, index + k, config, first_vsync + k - 1, first_vsync + k - 1);
  }
  harness.check(reads.first_ar_cycle() != 0, "no AR after " + name);
}

// display_rst_n for one display edge, at a moment when R data of reads in flight is due at
// the first clk edge after E, when the clk side is out of reset again. TVALID must be low from
// A up to the third display edge after G, an APB access set up at that clk edge completes
// without a wait state and an R beat is taken there. A vsync at G, the first display edge that
// takes it, starts the next frame. A vsync at the edge before G is ignored, so the cut drains
// and nothing starts until a later vsync. Two whole frames follow.
void display_pulse_case(Harness& harness, ReadWatch& reads, StreamWatch& stream, VsyncAt& vsync,
                        const LdcConfig& config, bool commit, bool vsync_at_g) {
  const std::string name = "one-cycle display_rst_n pulse";
  const std::string placed = vsync_at_g ? "a vsync at G" : "a vsync at the edge before G";
  std::printf("%s, display_clk period %llu ps, %s\n", name.c_str(),
              (unsigned long long)harness.display.period(), placed.c_str());
  const uint32_t late = read_register(harness, ATW_LDC_REG_FRAMES_LATE);
  const uint32_t done = read_register(harness, ATW_LDC_REG_FRAMES_DONE);

  auto steps_now = [&harness] {
    return reset_steps(display_grid(harness), clk_grid(), harness.display.next_rise());
  };
  auto data_due = [&] {
    const uint64_t first = clk_index(clk_grid().after(steps_now().e, 1));
    return reads.due_between(first - 3, first - 1);
  };
  const unsigned index = pulse_traffic(harness, reads, stream, config, commit, data_due);

  harness.display.set_mode(StreamMode::always_ready);
  harness.display.stop();
  const ResetSteps steps = steps_now();
  print_steps(steps);
  const uint64_t period = harness.display.period();
  const uint64_t first_clk = clk_index(clk_grid().after(steps.e, 1));
  stream.expect_idle_after(steps.a - 1, name);
  stream.expect_low_through(steps.g + 3 * period, "G of " + name);
  vsync.arm(vsync_at_g ? steps.g : steps.g - period);
  uint64_t next_vsync = harness.display.vsyncs() + 1;
  harness.pulse_display_reset(1);

  harness.wait_for([&] { return harness.cycle() + 1 >= first_clk; }, 200,
                   "the clk edge before the end of the handshake");
  harness.check(harness.cycle() + 1 == first_clk, "stimulus: APB access posted late");
  FirstAccess access = post_first_access(harness, commit, 0x00a5c3u);
  check_first_access(harness, access, access.posted + 2, 0, name);
  harness.check(reads.beat_at(first_clk), "stimulus: no R beat taken at cycle " +
                                              std::to_string(first_clk) + ", the first after E");
  reads.expect_first_ar();

  harness.wait_for([&] { return harness.time() > steps.g + period; }, 200, "the vsync edge");
  vsync.check_done(name);
  if (vsync_at_g) {
    harness.display.set_frame_cycles(after_frame_cycles(harness, config));
  } else {
    harness.wait_for(
        [&] {
          return (read_register(harness, ATW_LDC_REG_STATUS) & ATW_LDC_STATUS_STATE_MASK) ==
                 ATW_LDC_STATE_IDLE;
        },
        20000, "idle state after " + name);
    const uint64_t ars = reads.ars();
    harness.step(500);
    harness.check(reads.ars() == ars, "AR after " + name + " and " + placed);
    harness.check(stream.idle(), "frame started after " + name + " and " + placed);
    expect_register(harness, ATW_LDC_REG_STATUS, 0, "STATUS after " + name + " and " + placed);
    next_vsync = harness.display.vsyncs() + 1;
    start_after_frames(harness, config, 50);
  }

  for (unsigned k = 1; k <= 2; ++k) {
    wait_frame(harness, index + k, after_frame_limit(harness, config));
    check_next_frame(harness, index + k, config, next_vsync + k - 1, next_vsync + k - 1);
  }
  const uint64_t first_pixel = harness.display.frames()[index + 1].first_time;
  harness.check(first_pixel >= steps.g + 4 * period,
                "first pixel after " + name + " taken at " + std::to_string(first_pixel) +
                    " ps, before the fourth display edge after G at " +
                    std::to_string(steps.g + 4 * period) + " ps");
  check_cut_frame(harness, index, config);
  expect_register(harness, ATW_LDC_REG_FRAMES_LATE, late + 1, "FRAMES_LATE after " + name);
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, done + 2, "FRAMES_DONE after " + name);
  harness.check(reads.first_ar_cycle() != 0, "no AR after " + name);
}

// Display clocks of the stream and clock tests
enum class PulseClock { slow, equal, fast };

void set_pulse_clock(Harness& harness, PulseClock clock) {
  const uint64_t period = clock == PulseClock::slow    ? kPanelDisplayPeriod
                          : clock == PulseClock::equal ? kClockPeriod
                                                       : 2000;
  harness.set_display_clock(period, seeded_display_phase(harness, period));
}

void run_pulses(Harness& harness, PulseClock clock, bool clk_side, bool stall = false) {
  ReadWatch reads(harness);
  StreamWatch stream(harness);
  ResetPortWatch ports(harness);
  VsyncAt vsync(harness);
  ReadyAt ready(harness);
  LdcConfig config = busy_config();
  load_busy(harness, config, uint32_t(harness.options().seed));
  harness.display.expect_frame(config.out_width, config.out_height);
  set_pulse_clock(harness, clock);
  harness.set_watchdog(harness.cycle() + 4 * pulse_frame_limit(harness, config) +
                       6 * after_frame_limit(harness, config));
  if (clk_side) {
    clk_pulse_case(harness, reads, stream, vsync, ready, config, true, stall);
    clk_pulse_case(harness, reads, stream, vsync, ready, config, false, stall);
  } else {
    display_pulse_case(harness, reads, stream, vsync, config, true, true);
    display_pulse_case(harness, reads, stream, vsync, config, false, false);
  }
}

// DISPLAY RESET WITH THE CLK SIDE IDLE
// Two sets of one output size, told apart by their source and mesh
void load_small_sets(Harness& harness, LdcConfig& first, LdcConfig& second) {
  const uint32_t seed = uint32_t(harness.options().seed);
  first = make_config(80, 40, 64, 32, 16, kSourceBase, kMeshBase);
  second = make_config(80, 40, 64, 32, 16, kSecondSourceBase, kSecondMeshBase);
  second.error_colour = 0x40a020;
  load_source(harness, first, ldc_source_random(first.src_width, first.src_height, seed));
  load_mesh(harness, first, ldc_mesh_lens(first));
  load_source(harness, second, ldc_source_random(second.src_width, second.src_height, seed + 11));
  load_mesh(harness, second, ldc_mesh_random(second, seed, 2 * 256, 2 * 256));
  harness.display.expect_frame(first.out_width, first.out_height);
}

void wait_idle_state(Harness& harness, const std::string& after) {
  harness.wait_for(
      [&] {
        return (read_register(harness, ATW_LDC_REG_STATUS) & ATW_LDC_STATUS_STATE_MASK) ==
               ATW_LDC_STATE_IDLE;
      },
      20000, "idle state after " + after);
}

// Whole frames under config from the next vsync, then the timing generator stops with exactly
// one vsync launched per frame
void run_frames(Harness& harness, const LdcConfig& config, unsigned count) {
  const unsigned index = unsigned(harness.display.frames().size());
  const uint64_t first_vsync = harness.display.vsyncs() + 1;
  start_after_frames(harness, config, 50);
  for (unsigned k = 0; k < count; ++k) {
    wait_frame(harness, index + k, after_frame_limit(harness, config));
    check_next_frame(harness, index + k, config, first_vsync + k, first_vsync + k);
  }
  harness.display.stop();
  harness.check(harness.display.vsyncs() == first_vsync + count - 1,
                "stimulus: a vsync launched after the last of " + std::to_string(count) +
                    " frames");
  wait_idle_state(harness, std::to_string(count) + " frames");
}

// The registers of an idle block with ENABLE set, a set pending and IRQ_RAW cleared beforehand
void expect_pending_idle(Harness& harness, uint32_t done, const std::string& when,
                         uint32_t last_frame = ATW_LDC_LAST_FRAME_VALID_MASK) {
  expect_register(harness, ATW_LDC_REG_CTRL, ATW_LDC_CTRL_ENABLE_MASK, "CTRL " + when);
  expect_register(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_SET_PENDING_MASK, "STATUS " + when);
  expect_register(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_PENDING,
                  "COMMIT_STATUS " + when);
  expect_register(harness, ATW_LDC_REG_IRQ_RAW, 0, "IRQ_RAW " + when);
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, done, "FRAMES_DONE " + when);
  expect_register(harness, ATW_LDC_REG_FRAMES_LATE, 0, "FRAMES_LATE " + when);
  expect_register(harness, ATW_LDC_REG_LAST_FRAME, last_frame, "LAST_FRAME " + when);
}

// The same after the pending set has run one or more whole frames
void expect_applied_idle(Harness& harness, uint32_t done, const std::string& when) {
  expect_register(harness, ATW_LDC_REG_STATUS, 0, "STATUS " + when);
  expect_register(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_APPLIED,
                  "COMMIT_STATUS " + when);
  expect_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_FRAME_DONE,
                  "IRQ_RAW " + when);
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, done, "FRAMES_DONE " + when);
  expect_register(harness, ATW_LDC_REG_FRAMES_LATE, 0, "FRAMES_LATE " + when);
  expect_register(harness, ATW_LDC_REG_LAST_FRAME, ATW_LDC_LAST_FRAME_VALID_MASK,
                  "LAST_FRAME " + when);
}

// VSYNC TOGGLE AT A DISPLAY RESET
// One display cycle of display_rst_n with the clk side idle and a set pending, after an odd
// number of vsyncs since the last reset, so the display end's toggle is 1 and the reset clears
// it, or after an even number. The clk side must see no vsync: the set stays pending, no frame
// is counted or cut and nothing is read until a real vsync, which then runs the set.
void toggle_case(Harness& harness, ReadWatch& reads, StreamWatch& stream, const LdcConfig& pending,
                 bool odd, uint64_t& vsyncs_at_reset, uint32_t done, unsigned frames_after) {
  const uint64_t since = harness.display.vsyncs() - vsyncs_at_reset;
  const std::string name = "one-cycle display_rst_n after " + std::to_string(since) +
                           " vsyncs, toggle at " + std::to_string(since % 2);
  harness.check(since > 0 && since % 2 == odd, "stimulus: " + name);
  std::printf("%s, display_clk period %llu ps\n", name.c_str(),
              (unsigned long long)harness.display.period());
  commit_set(harness, pending);
  write_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_ALL);
  expect_pending_idle(harness, done, "before " + name);

  const uint64_t period = harness.display.period();
  const uint64_t a = display_grid(harness).after(harness.time(), 2);
  const ResetSteps steps = reset_steps(display_grid(harness), clk_grid(), a);
  print_steps(steps);
  reads.forbid_ar(name + " with no vsync since");
  stream.expect_idle(harness.display_cycle(), name);
  stream.expect_low_through(steps.g + 3 * period, "G of " + name);
  harness.pulse_display_reset_at(a, 1);
  harness.wait_for([&] { return harness.time() > steps.g + 3 * period; }, 400,
                   "the end of the handshake");
  vsyncs_at_reset = harness.display.vsyncs();
  harness.step(300);

  expect_pending_idle(harness, done, "after " + name);
  harness.check(stream.idle(), "stream not idle after " + name);
  reads.allow_ar();
  run_frames(harness, pending, frames_after);
  expect_applied_idle(harness, done + frames_after, "after the frames that follow " + name);
}

void run_toggles(Harness& harness, PulseClock clock) {
  ReadWatch reads(harness);
  StreamWatch stream(harness);
  ResetPortWatch ports(harness);
  LdcConfig first, second;
  load_small_sets(harness, first, second);
  set_pulse_clock(harness, clock);
  harness.set_watchdog(harness.cycle() + 8 * after_frame_limit(harness, first));

  // One vsync since the power-on reset, then two since the first display reset
  uint64_t vsyncs_at_reset = 0;
  commit_set(harness, first);
  enable(harness);
  run_frames(harness, first, 1);
  toggle_case(harness, reads, stream, second, true, vsyncs_at_reset, 1, 2);
  toggle_case(harness, reads, stream, first, false, vsyncs_at_reset, 3, 1);
}

// VSYNC AROUND A DISPLAY RESET
// One display cycle of display_rst_n with the clk side idle and a set pending, and one vsync at
// a display edge from the one before A up to G+2. The vsync at the edge before A is passed on
// if its pulse on the clk side, at the third clk edge after it, comes at B or earlier. A vsync
// that reaches the clk side applies the set, and one that does not leaves it pending until a
// real vsync. Returns whether the vsync came before G+2, so the sweep goes on.
bool vsync_sweep_point(Harness& harness, ReadWatch& reads, StreamWatch& stream, VsyncAt& vsync,
                       const LdcConfig& config, int offset, uint32_t done) {
  Display& display = harness.display;
  const uint64_t period = display.period();
  commit_set(harness, config);
  write_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_ALL);
  expect_pending_idle(harness, done, "before the display reset");

  const ClockGrid grid = display_grid(harness);
  const uint64_t a = grid.after(harness.time(), 4);
  const ResetSteps steps = reset_steps(grid, clk_grid(), a);
  const uint64_t edge = uint64_t(int64_t(a) + offset * int64_t(period));
  const uint64_t pulse = clk_grid().after(edge, 3);
  const bool taken = edge >= steps.g || (edge < steps.a && pulse <= steps.b);
  const std::string from_a =
      offset == 0 ? std::string() : (offset < 0 ? "" : "+") + std::to_string(offset);
  const std::string name = "vsync at A" + from_a + " of a one-cycle display_rst_n";
  std::printf("%s (G is A+%llu), clk pulse due at %llu ps, %s\n", name.c_str(),
              (unsigned long long)((steps.g - a) / period), (unsigned long long)pulse,
              taken ? "taken" : edge < steps.a ? "lost" : "ignored");

  display.set_mode(StreamMode::always_ready);
  display.set_frame_cycles(after_frame_cycles(harness, config));
  const unsigned index = unsigned(display.frames().size());
  const uint64_t placed = display.vsyncs() + 1;
  const size_t ars = reads.ar_cycles().size();
  if (!taken) reads.forbid_ar(name + ", which must not reach the clk side");
  stream.expect_idle(harness.display_cycle(), name);
  stream.expect_low_through(steps.g + 3 * period, "G of the display reset with the " + name);
  vsync.arm(edge);
  harness.pulse_display_reset_at(a, 1);

  const uint64_t settle = clk_grid().after(std::max(edge, steps.g), 3) + 6 * kClockPeriod;
  harness.wait_for([&] { return harness.time() > settle; }, 400, "the end of the handshake");
  vsync.check_done(name);
  const uint32_t status = read_register(harness, ATW_LDC_REG_STATUS);
  uint64_t first_vsync = placed;
  if (taken) {
    harness.check(!(status & ATW_LDC_STATUS_SET_PENDING_MASK),
                  "STATUS reads " + hex(status) + " after the " + name + ", set still pending");
  }

  // A vsync passed on before A applies the set, and its frame is cut with the clk end's reset, so
  // nothing starts until a real vsync.
  if (taken && edge < steps.a) {
    harness.step(500);
    harness.check(reads.ar_cycles().size() == ars && stream.idle(),
                  "a frame started after the " + name + " without a vsync taken from G");
    expect_register(harness, ATW_LDC_REG_STATUS, 0, "STATUS after the " + name);
    expect_register(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_APPLIED,
                    "COMMIT_STATUS after the " + name);
    expect_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_COMMIT_APPLIED,
                    "IRQ_RAW after the " + name);
    expect_register(harness, ATW_LDC_REG_FRAMES_DONE, done, "FRAMES_DONE after the " + name);
    expect_register(harness, ATW_LDC_REG_FRAMES_LATE, 0, "FRAMES_LATE after the " + name);
    first_vsync = placed + 1;
    display.start(50);
  } else if (!taken) {
    harness.check(status == ATW_LDC_STATUS_SET_PENDING_MASK,
                  "STATUS reads " + hex(status) + " after the " + name + ", expected " +
                      hex(ATW_LDC_STATUS_SET_PENDING_MASK));
    harness.step(300);
    expect_pending_idle(harness, done, "after the " + name);
    harness.check(stream.idle(), "stream not idle after the " + name);
    reads.allow_ar();
    first_vsync = placed + 1;
    display.start(50);
  }

  wait_frame(harness, index, after_frame_limit(harness, config));
  check_next_frame(harness, index, config, first_vsync, first_vsync);
  display.stop();
  harness.check(display.vsyncs() == first_vsync, "stimulus: a vsync launched after the frame");
  const uint64_t first_ar = reads.ar_cycles().size() > ars ? reads.ar_cycles()[ars] : 0;
  const uint64_t earliest = clk_index(clk_grid().after(steps.e, 1));
  harness.check(first_ar >= earliest, "first AR after the " + name + " at cycle " +
                                          std::to_string(first_ar) + ", before E+1 at cycle " +
                                          std::to_string(earliest));
  wait_idle_state(harness, "the frame after the " + name);
  expect_applied_idle(harness, done + 1, "after the frame that follows the " + name);
  return edge < steps.g + 2 * period;
}

void run_vsync_sweep(Harness& harness, PulseClock clock) {
  ReadWatch reads(harness);
  StreamWatch stream(harness);
  ResetPortWatch ports(harness);
  VsyncAt vsync(harness);
  LdcConfig first, second;
  load_small_sets(harness, first, second);
  set_pulse_clock(harness, clock);

  harness.set_watchdog(harness.cycle() + 60 * after_frame_limit(harness, first));

  // Each point applies the set that is not active
  commit_set(harness, first);
  enable(harness);
  run_frames(harness, first, 1);
  uint32_t done = 1;
  bool more = true;
  for (int offset = -1; more; ++offset, ++done) {
    const LdcConfig& pending = offset % 2 == 0 ? first : second;
    more = vsync_sweep_point(harness, reads, stream, vsync, pending, offset, done);
    harness.check(offset < 40, "stimulus: the sweep never reached G+2");
  }
}

// VSYNC AROUND A CLK-SIDE RESET
// rst_n clears the sets, so a vsync after it shows only if a set is committed before it. A
// display clock of 10 MHz leaves room for a commit and ENABLE between the end of a one-cycle
// rst_n and step E. A vsync at E is lost, so the set stays pending until a real vsync, and one
// at E+1 is taken and starts the set's frame.
constexpr uint64_t kLowDisplayPeriod = 100000;  // ps, 10 MHz

void clk_vsync_case(Harness& harness, ReadWatch& reads, StreamWatch& stream, VsyncAt& vsync,
                    const LdcConfig& config, bool at_e) {
  const std::string name =
      std::string("vsync at ") + (at_e ? "E" : "E+1") + " of a one-cycle rst_n";
  std::printf("%s, display_clk period %llu ps\n", name.c_str(),
              (unsigned long long)harness.display.period());
  Display& display = harness.display;
  display.set_mode(StreamMode::always_ready);
  display.set_frame_cycles(after_frame_cycles(harness, config));
  const unsigned index = unsigned(display.frames().size());
  const uint64_t placed = display.vsyncs() + 1;
  const ResetSteps steps =
      reset_steps(clk_grid(), display_grid(harness), (harness.cycle() + 1) * kClockPeriod);
  print_steps(steps);
  const uint64_t edge = at_e ? steps.e : display_grid(harness).after(steps.e, 1);
  vsync.arm(edge);
  stream.expect_last_beat_after(steps.b, name);
  if (at_e) reads.forbid_ar(name + ", which is lost");
  harness.set_reset(true);
  harness.step(1);
  harness.set_reset(false);

  commit_set(harness, config);
  enable(harness);
  harness.check(harness.time() < steps.e,
                "stimulus: commit and ENABLE done at " + std::to_string(harness.time()) +
                    " ps, not before E at " + std::to_string(steps.e) + " ps");
  const uint64_t settle = clk_grid().after(edge, 3) + 6 * kClockPeriod;
  harness.wait_for([&] { return harness.time() > settle; }, 1000, "the vsync's pulse");
  vsync.check_done(name);

  uint64_t first_vsync = placed;
  if (at_e) {
    expect_pending_idle(harness, 0, "after the " + name, 0);
    harness.step(300);
    harness.check(stream.idle(), "stream not idle after the " + name);
    reads.allow_ar();
    first_vsync = placed + 1;
    display.start(50);
  } else {
    const uint32_t status = read_register(harness, ATW_LDC_REG_STATUS);
    harness.check(!(status & ATW_LDC_STATUS_SET_PENDING_MASK),
                  "STATUS reads " + hex(status) + " after the " + name + ", set still pending");
  }

  wait_frame(harness, index, after_frame_limit(harness, config));
  check_next_frame(harness, index, config, first_vsync, first_vsync);
  display.stop();
  harness.check(display.vsyncs() == first_vsync, "stimulus: a vsync launched after the frame");
  wait_idle_state(harness, "the frame after the " + name);
  expect_applied_idle(harness, 1, "after the frame that follows the " + name);
}

void run_clk_vsync(Harness& harness) {
  ReadWatch reads(harness);
  StreamWatch stream(harness);
  ResetPortWatch ports(harness);
  VsyncAt vsync(harness);
  LdcConfig first, second;
  load_small_sets(harness, first, second);
  harness.set_display_clock(kLowDisplayPeriod,
                            seeded_display_phase(harness, kLowDisplayPeriod));
  harness.set_watchdog(harness.cycle() + 8 * after_frame_limit(harness, first));

  commit_set(harness, first);
  enable(harness);
  run_frames(harness, first, 1);
  clk_vsync_case(harness, reads, stream, vsync, second, true);
  clk_vsync_case(harness, reads, stream, vsync, first, false);
}

// DISPLAY RESET AFTER A PENDING VSYNC
// A frame streams to a consumer that takes a beat one display cycle in five, and a vsync comes
// at the display edge before A of a display_rst_n of two display cycles. Its pulse reaches the
// clk side at B or earlier, so its set applies, but its frame is cut with the one in flight.
// Nothing is read or sent for 3,000 clk cycles after G, and a later vsync brings a whole frame
// under the set. In the drain form an earlier vsync has cut the frame with reads held in flight
// past B, so the second vsync is taken while the sequencer waits for the units.
constexpr uint64_t kPendingDisplayPeriod = 5000;  // ps, 200 MHz
constexpr unsigned kPendingLatency = 300;
constexpr unsigned kPendingHeldLatency = 1500;
constexpr double kPendingReadyChance = 0.2;
constexpr unsigned kPendingPixels = 300;
constexpr unsigned kPendingQuietCycles = 3000;
constexpr uint64_t kPendingFrameLimit = 80000;
constexpr unsigned kCutCycles = 8;  // from a vsync's pulse to the cut

void set_read_latency(Harness& harness, ReadWatch& reads, unsigned latency) {
  harness.memory.config().read_latency = latency;
  reads.set_latency(latency);
}

void pending_vsync_case(Harness& harness, ReadWatch& reads, StreamWatch& stream, VsyncAt& vsync,
                        const LdcConfig& active, const LdcConfig* pending, bool in_drain) {
  const std::string name = std::string(in_drain ? "vsync in a cut's drain" : "vsync") +
                           (pending ? " with a set pending" : "") +
                           " before a display_rst_n of two cycles";
  std::printf("%s, display_clk period %llu ps\n", name.c_str(),
              (unsigned long long)harness.display.period());
  Display& display = harness.display;
  const uint64_t period = display.period();

  // A frame in flight under the slow consumer
  const unsigned index = unsigned(display.frames().size());
  const uint64_t frame_vsync = display.vsyncs() + 1;
  display.set_mode(StreamMode::random_ready, kPendingReadyChance);
  display.start(50);
  harness.wait_for(
      [&] {
        return display.frames().size() > index &&
               display.frames()[index].rgb.size() >= kPendingPixels;
      },
      kPendingFrameLimit, std::to_string(kPendingPixels) + " pixels of frame " +
                              std::to_string(index));
  harness.check(display.frames()[index].vsyncs == frame_vsync,
                "frame " + std::to_string(index) + " began after vsync " +
                    std::to_string(display.frames()[index].vsyncs) + ", expected " +
                    std::to_string(frame_vsync));
  if (pending) commit_set(harness, *pending);
  write_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_ALL);
  const uint32_t late = read_register(harness, ATW_LDC_REG_FRAMES_LATE);
  const uint32_t done = read_register(harness, ATW_LDC_REG_FRAMES_DONE);
  const uint32_t pending_bit = pending ? ATW_LDC_STATUS_SET_PENDING_MASK : 0;
  expect_register(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATE_RUNNING | pending_bit,
                  "STATUS before the " + name);

  // Line fills are cancelled from the cut on, and at most one mesh burst may still go out
  uint64_t cut = 0;
  if (in_drain) {
    // Reads issued before the change keep their latency, so they are let home first
    set_read_latency(harness, reads, kPendingHeldLatency);
    harness.step(kPendingLatency + 1);
    harness.wait_for(
        [&] { return reads.outstanding() > 0 && reads.first_due() > harness.cycle() + 600; },
        4000, "a read held in flight");
    const uint64_t edge = display_grid(harness).after(harness.time(), 2);
    cut = clk_index(clk_grid().after(edge, 3)) + kCutCycles;
    vsync.arm(edge);
    harness.wait_for([&] { return harness.cycle() > cut; }, 100, "the cut by the first vsync");
    vsync.check_done("the first vsync of the " + name);
    expect_register(harness, ATW_LDC_REG_STATUS,
                    ATW_LDC_STATE_DRAINING | (pending ? ATW_LDC_STATUS_SET_DUE_MASK : 0),
                    "STATUS in the cut's drain");
  }

  const ClockGrid grid = display_grid(harness);
  const uint64_t edge = grid.after(harness.time(), 2);
  const uint64_t pulse = clk_grid().after(edge, 3);
  const ResetSteps steps = reset_steps(grid, clk_grid(), edge + period, 2);
  print_steps(steps);
  harness.check(pulse <= steps.b, "stimulus: the vsync's pulse at " + std::to_string(pulse) +
                                      " ps comes after B at " + std::to_string(steps.b) + " ps");
  if (!in_drain) cut = clk_index(pulse) + kCutCycles;
  vsync.arm(edge);
  harness.pulse_display_reset_at(steps.a, 2);
  stream.expect_idle_after(edge, name);
  harness.wait_for([&] { return harness.in_display_reset(); }, 100, "display_rst_n");
  stream.expect_low_through(steps.g + 3 * period, "G of the display reset after the " + name);
  const uint64_t beats = display.beats();
  harness.wait_for([&] { return harness.time() > steps.g; }, 200, "step G");
  vsync.check_done(name);
  if (in_drain)
    harness.check(reads.outstanding_after(clk_index(steps.b)) > 0,
                  "stimulus: no read outstanding at B, so the cut's drain had ended");

  // Nothing starts without a vsync taken from G
  const std::string quiet = std::to_string(kPendingQuietCycles) + " cycles after G of the " +
                            "display reset that follows the " + name;
  reads.forbid_ar("G of the display reset after the " + name + ", with no vsync since");
  harness.step(kPendingQuietCycles);
  reads.allow_ar();
  harness.check(display.beats() == beats, std::to_string(display.beats() - beats) +
                                              " beats taken from A up to " + quiet);
  const uint64_t fills = reads.ars_after(cut, false), bursts = reads.ars_after(cut, true);
  harness.check(fills == 0 && bursts <= 1,
                std::to_string(fills) + " line fills and " + std::to_string(bursts) +
                    " mesh bursts from the cut up to " + quiet +
                    ", expected none and at most one");

  // The vsync's set is active, the cut counted and nothing else left
  expect_register(harness, ATW_LDC_REG_STATUS, 0, "STATUS " + quiet);
  expect_register(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_APPLIED,
                  "COMMIT_STATUS " + quiet);
  expect_register(harness, ATW_LDC_REG_IRQ_RAW,
                  ATW_LDC_IRQ_LATE_FRAME | (pending ? ATW_LDC_IRQ_COMMIT_APPLIED : 0),
                  "IRQ_RAW " + quiet);
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, done, "FRAMES_DONE " + quiet);
  expect_register(harness, ATW_LDC_REG_LAST_FRAME,
                  ATW_LDC_LAST_FRAME_VALID_MASK | ATW_LDC_LAST_FRAME_LATE_MASK,
                  "LAST_FRAME " + quiet);
  // Whether a vsync taken in a cut's drain counts a second late frame is left open
  const uint32_t late_now = read_register(harness, ATW_LDC_REG_FRAMES_LATE);
  harness.check(late_now == late + 1 || (in_drain && late_now == late + 2),
                "FRAMES_LATE reads " + std::to_string(late_now) + " " + quiet + ", expected " +
                    std::to_string(late + 1) + (in_drain ? " or " + std::to_string(late + 2) : ""));
  check_cut_frame(harness, index, active);

  // A whole frame under the set at the next vsync
  set_read_latency(harness, reads, kPendingLatency);
  const LdcConfig& applied = pending ? *pending : active;
  const uint64_t next_vsync = display.vsyncs() + 1;
  display.start(50);
  wait_frame(harness, index + 1, kPendingFrameLimit);
  check_next_frame(harness, index + 1, applied, next_vsync, next_vsync);
  wait_idle_state(harness, "the frame after the " + name);
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, done + 1,
                  "FRAMES_DONE after the frame that follows the " + name);
}

void run_pending_vsync(Harness& harness) {
  ReadWatch reads(harness);
  StreamWatch stream(harness);
  ResetPortWatch ports(harness);
  VsyncAt vsync(harness);
  LdcConfig first, second;
  load_small_sets(harness, first, second);
  harness.set_display_clock(kPendingDisplayPeriod,
                            seeded_display_phase(harness, kPendingDisplayPeriod));
  set_read_latency(harness, reads, kPendingLatency);
  // One vsync for each start of the timing generator
  harness.display.set_frame_cycles(1'000'000'000);
  harness.set_watchdog(harness.cycle() + 9 * kPendingFrameLimit);

  commit_set(harness, first);
  enable(harness);
  pending_vsync_case(harness, reads, stream, vsync, first, nullptr, false);
  pending_vsync_case(harness, reads, stream, vsync, first, &second, false);
  pending_vsync_case(harness, reads, stream, vsync, second, &first, true);
}

// ONE-CYCLE rst_n IN AN ABORT OR SOFT RESET
// A frame runs with 800-cycle reads, and with at least twelve of them in flight CTRL is written
// with SOFT_RESET or ABORT alone. rst_n follows for one clk edge, with the memory's reset, 0, 1
// or 20 cycles after the write has completed, while the sequence still waits for six or more
// reads. The reset ends the sequence, and the ports, the registers and the frame after a new
// commit are those of any one-cycle rst_n.
constexpr unsigned kDrainPulseLatency = 800;
constexpr unsigned kDrainPulseReads = 6;

void drain_pulse_case(Harness& harness, ReadWatch& reads, StreamWatch& stream, VsyncAt& vsync,
                      const LdcConfig& config, uint32_t ctrl, unsigned delay, bool write_first) {
  const std::string sequence = ctrl == ATW_LDC_CTRL_SOFT_RESET_MASK ? "soft reset" : "abort";
  const std::string name = "one-cycle rst_n " + std::to_string(delay) + " cycles after the " +
                           sequence + " write";
  std::printf("%s, display_clk period %llu ps\n", name.c_str(),
              (unsigned long long)harness.display.period());
  Display& display = harness.display;

  set_read_latency(harness, reads, kDrainPulseLatency);
  commit_set(harness, config);
  enable(harness);
  const unsigned index = unsigned(display.frames().size());
  start_after_frames(harness, config, 50);
  harness.wait_for(
      [&] {
        return display.frames().size() > index && !display.frames()[index].complete() &&
               display.frames()[index].rgb.size() >= 64 &&
               reads.outstanding() >= 2 * kDrainPulseReads &&
               reads.mesh_outstanding() < reads.outstanding();
      },
      after_frame_limit(harness, config), "reads in flight for the " + sequence);

  ApbResult write = harness.apb.access(true, ATW_LDC_REG_CTRL, ctrl, 0xf);
  harness.check(!write.slverr, "PSLVERR on the " + sequence + " write");
  harness.step(delay);
  display.stop();
  const ResetSteps steps =
      reset_steps(clk_grid(), display_grid(harness), (harness.cycle() + 1) * kClockPeriod);
  print_steps(steps);
  const unsigned in_flight = reads.outstanding();
  harness.check(in_flight >= kDrainPulseReads,
                "stimulus: " + std::to_string(in_flight) + " reads in flight at the " + name +
                    ", expected at least " + std::to_string(kDrainPulseReads));
  std::printf("%u reads in flight at the reset, %zu pixels of frame %u taken\n", in_flight,
              display.frames()[index].rgb.size(), index);

  stream.expect_last_beat_after(steps.b, name);
  vsync.arm(display_grid(harness).after(steps.e, 1));
  harness.set_reset_probe(true, ATW_LDC_REG_IRQ_ENABLE, ATW_LDC_IRQ_ALL);
  harness.set_reset(true);
  harness.step(1);

  const uint32_t colour = 0x6b0000u | ctrl << 8 | delay;
  FirstAccess access = post_first_access(harness, write_first, colour);
  harness.set_reset_probe(false);
  harness.set_reset(false);
  set_read_latency(harness, reads, kLatency);
  reads.forbid_ar(name + " with no set committed");
  check_first_access(harness, access, access.posted + 1, 0, name);
  harness.wait_for([&] { return harness.time() > steps.g; }, 400, "the end of the handshake");
  vsync.check_done(name);
  expect_quiet(harness, reads, stream, name);

  expect_reset_state(harness, "after the " + name);
  expect_cleared_shadow(harness, colour, name);
  check_cut_frame(harness, index, config);

  // The set committed again and a whole frame at the vsync after it
  commit_set(harness, config);
  enable(harness);
  const uint64_t next_vsync = display.vsyncs() + 1;
  start_after_frames(harness, config, 50);
  harness.wait_for([&] { return display.vsyncs() >= next_vsync; }, 1000,
                   "vsync after the commit");
  reads.allow_ar();
  reads.expect_first_ar();
  wait_frame(harness, index + 1, after_frame_limit(harness, config));
  check_next_frame(harness, index + 1, config, next_vsync, next_vsync);
  harness.check(reads.first_ar_cycle() != 0, "no AR after the " + name);
  display.stop();
  wait_idle_state(harness, "the frame after the " + name);
}

void run_drain_pulses(Harness& harness) {
  ReadWatch reads(harness);
  StreamWatch stream(harness);
  ResetPortWatch ports(harness);
  VsyncAt vsync(harness);
  LdcConfig config = reset_config();
  load_reset_config(harness, config);
  harness.set_watchdog(harness.cycle() + 6 * (after_frame_limit(harness, config) + 40000));

  unsigned count = 0;
  for (uint32_t ctrl : {ATW_LDC_CTRL_SOFT_RESET_MASK, ATW_LDC_CTRL_ABORT_MASK})
    for (unsigned delay : {0u, 1u, 20u})
      drain_pulse_case(harness, reads, stream, vsync, config, ctrl, delay, count++ % 2 == 0);
}

}  // namespace

// ABORT WITH NO FRAME RUNNING
// A set is pending and ENABLE is set, but no vsync has come, so nothing is in flight.

LDC_TEST(abort_idle, harness) {
  ReadWatch reads(harness);
  LdcConfig config = make_config(64, 48, 64, 48, 16, kSourceBase, kMeshBase);
  load_source(harness, config, ldc_source_random(64, 48, uint32_t(harness.options().seed)));
  load_mesh(harness, config, ldc_mesh_lens(config));
  commit_set(harness, config);
  write_register(harness, ATW_LDC_REG_IRQ_ENABLE, ATW_LDC_IRQ_ABORT_DONE);
  enable(harness);

  run_drain(harness, reads, ATW_LDC_CTRL_ENABLE_MASK | ATW_LDC_CTRL_ABORT_MASK, "idle abort");
  expect_register(harness, ATW_LDC_REG_CTRL, 0, "CTRL after the abort");
  expect_register(harness, ATW_LDC_REG_STATUS,
                  ATW_LDC_STATUS_ABORT_DONE_MASK | ATW_LDC_STATUS_SET_PENDING_MASK,
                  "STATUS after the abort");
  expect_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_ABORT_DONE, "IRQ_RAW after the abort");
  expect_register(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_PENDING,
                  "COMMIT_STATUS after the abort");
  harness.step(200);
  reads.allow_ar();

  // ENABLE clears ABORT_DONE, and the pending set starts the next frame
  write_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_ALL);
  enable(harness);
  expect_register(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_SET_PENDING_MASK,
                  "STATUS after ENABLE");
  harness.display.expect_frame(64, 48);
  start_display(harness, config, 100);
  harness.set_watchdog(harness.cycle() + frame_limit(config) + 5000);
  wait_frame(harness, 0, frame_limit(config));
  check_next_frame(harness, 0, config, 1, 1);
}

// ABORT IN FLIGHT
// The abort comes with the read bound full, mesh bursts among the reads, fill entries waiting
// behind them and the request queue filling. The next frame, after ENABLE alone, must be whole.

LDC_TEST(abort_in_flight, harness) {
  ReadWatch reads(harness);
  StreamWatch stream(harness);
  const uint32_t seed = uint32_t(harness.options().seed);
  LdcConfig config = busy_config();
  load_busy(harness, config, seed);
  commit_set(harness, config);
  write_register(harness, ATW_LDC_REG_IRQ_ENABLE, ATW_LDC_IRQ_ABORT_DONE);
  enable(harness);
  slow_memory(harness, reads);

  harness.display.expect_frame(config.out_width, config.out_height);
  harness.display.set_frame_cycles(4'000'000);
  harness.display.start(100);
  harness.set_watchdog(harness.cycle() + 60 * kSlowLatency + 2 * busy_frame_limit(config));
  wait_full_bound(harness, reads);
  const size_t lines_needed = ldc_source_lines(config, harness.model_memory()).size();

  Drain drain =
      run_drain(harness, reads, ATW_LDC_CTRL_ENABLE_MASK | ATW_LDC_CTRL_ABORT_MASK, "abort");
  harness.check(drain.outstanding == kMaxReadBursts && drain.mesh_outstanding > 0,
                std::to_string(drain.outstanding) + " reads outstanding (" +
                    std::to_string(drain.mesh_outstanding) + " mesh) at the abort, expected " +
                    std::to_string(kMaxReadBursts) + " with a mesh burst among them");
  std::printf("abort after %zu of the %zu lines the frame needs\n", reads.lines().size(),
              lines_needed);
  harness.check(reads.lines().size() < lines_needed, "frame read all its lines before the abort");

  // The sequence ends as the interface says, and the byte counters saw every AR
  expect_register(harness, ATW_LDC_REG_CTRL, 0, "CTRL after the abort");
  expect_register(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_ABORT_DONE_MASK,
                  "STATUS after the abort");
  uint32_t raw = read_register(harness, ATW_LDC_REG_IRQ_RAW);
  harness.check(raw & ATW_LDC_IRQ_ABORT_DONE, "IRQ_RAW " + hex(raw) + " without ABORT_DONE");
  expect_register(harness, ATW_LDC_REG_SOURCE_BYTES, uint32_t(64 * reads.line_ars()),
                  "SOURCE_BYTES after " + std::to_string(reads.line_ars()) + " line reads");
  expect_register(harness, ATW_LDC_REG_MESH_BYTES, uint32_t(64 * reads.mesh_ars()),
                  "MESH_BYTES after " + std::to_string(reads.mesh_ars()) + " mesh reads");
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, 0, "FRAMES_DONE after the abort");

  // Nothing more of the aborted frame, then ENABLE alone and a whole frame at the next vsync
  harness.step(2000);
  reads.allow_ar();
  const unsigned next = unsigned(harness.display.frames().size());
  stream.expect_idle(harness.display_cycle(), "the abort");
  normal_memory(harness, reads);
  write_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_ALL);
  write_register(harness, ATW_LDC_REG_IRQ_ENABLE, 0);
  enable(harness);
  expect_register(harness, ATW_LDC_REG_STATUS, 0, "STATUS after ENABLE");
  const uint64_t vsync = harness.display.vsyncs() + 1;
  start_display(harness, config, 100, kBusyCyclesPerPixel);
  wait_frame(harness, next, busy_frame_limit(config));
  check_next_frame(harness, next, config, vsync, vsync);
  if (next > 0) check_cut_frame(harness, next - 1, config);
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, 1, "FRAMES_DONE after the next frame");
}

// SOFT RESET UNDER TRAFFIC
// Set A runs with an error on a mesh burst, set B is pending and set C sits in the shadow
// registers when the soft reset comes. B must then run at the next vsync. A second soft reset,
// idle after a frame with a line error and an abort, must keep the active set and ABORT_DONE,
// so the frame after it runs under B with no commit.

LDC_TEST(soft_reset_traffic, harness) {
  ReadWatch reads(harness);
  StreamWatch stream(harness);
  const uint32_t seed = uint32_t(harness.options().seed);
  const uint32_t irq_enable = ATW_LDC_IRQ_SOFT_RESET_DONE;

  // A and B have one size, so the display takes a frame of either whether or not A sent pixels
  LdcConfig first = busy_config();
  LdcConfig second = make_config(first.src_width, first.src_height, first.out_width,
                                 first.out_height, 32, kSecondSourceBase, kSecondMeshBase, 64);
  second.error_colour = 0x3060c0;
  LdcConfig third = make_config(96, 40, 80, 40, 32, kSourceBase + 0x40000, kMeshBase + 0x40000);
  third.error_colour = 0x123456;
  load_busy(harness, first, seed);
  load_source(harness, second, ldc_source_random(second.src_width, second.src_height, seed + 7));
  load_mesh(harness, second, ldc_mesh_lens(second));
  harness.display.expect_frame(first.out_width, first.out_height);

  const uint64_t mesh_error = ldc_mesh_burst_address(first, 0, 1);
  const uint64_t line_error = ldc_line_address(second, 30, 5);
  harness.memory.add_error(mesh_error, 64, AXI_SLVERR, true, false);
  harness.memory.add_error(line_error, 64, AXI_DECERR, true, false);
  harness.check(ldc_source_lines(second, harness.model_memory()).count(line_error),
                "set B does not read the line with the error");

  commit_set(harness, first);
  write_register(harness, ATW_LDC_REG_IRQ_ENABLE, irq_enable);
  enable(harness);
  slow_memory(harness, reads);
  harness.display.set_frame_cycles(4'000'000);
  harness.display.start(100);
  harness.set_watchdog(harness.cycle() + 60 * kSlowLatency + 6 * frame_limit(second));

  // B pending and C in the shadow set while A runs
  harness.wait_for([&] { return reads.ars() > 0; }, 5000, "the first read of set A");
  commit_set(harness, second);
  write_shadow(harness, third);
  wait_full_bound(harness, reads);
  uint32_t info = read_register(harness, ATW_LDC_REG_MESH_ERROR_INFO);
  harness.check(info & ATW_LDC_ERROR_INFO_VALID_MASK,
                "mesh error not logged before the soft reset");
  harness.check(read_register(harness, ATW_LDC_REG_SOURCE_BYTES) != 0,
                "SOURCE_BYTES zero before the soft reset");
  uint32_t raw = read_register(harness, ATW_LDC_REG_IRQ_RAW);
  harness.check(raw & ATW_LDC_IRQ_MESH_ERROR, "IRQ_RAW " + hex(raw) + " without MESH_ERROR");
  wait_full_bound(harness, reads);

  Drain drain = run_drain(harness, reads, ATW_LDC_CTRL_ENABLE_MASK | ATW_LDC_CTRL_SOFT_RESET_MASK,
                          "soft reset");
  harness.check(drain.outstanding == kMaxReadBursts && drain.mesh_outstanding > 0,
                std::to_string(drain.outstanding) + " reads outstanding (" +
                    std::to_string(drain.mesh_outstanding) + " mesh) at the soft reset, expected " +
                    std::to_string(kMaxReadBursts) + " with a mesh burst among them");

  // Kept: the sets and IRQ_ENABLE. Cleared: ENABLE, counters, logs, LAST_FRAME and IRQ_RAW
  // but SOFT_RESET_DONE.
  expect_register(harness, ATW_LDC_REG_CTRL, 0, "CTRL after the soft reset");
  expect_register(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_SET_PENDING_MASK,
                  "STATUS after the soft reset");
  expect_register(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_PENDING,
                  "COMMIT_STATUS after the soft reset");
  expect_shadow(harness, third, "after the soft reset");
  expect_register(harness, ATW_LDC_REG_IRQ_ENABLE, irq_enable, "IRQ_ENABLE after the soft reset");
  expect_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_SOFT_RESET_DONE,
                  "IRQ_RAW after the soft reset");
  harness.check(harness.irq(), "irq low after the soft reset with SOFT_RESET_DONE enabled");
  expect_register(harness, ATW_LDC_REG_LAST_FRAME, 0, "LAST_FRAME after the soft reset");
  expect_register(harness, ATW_LDC_REG_MESH_ERROR_INFO, 0, "MESH_ERROR_INFO after the soft reset");
  expect_register(harness, ATW_LDC_REG_MESH_ERROR_ADDR_LO, 0,
                  "MESH_ERROR_ADDR_LO after the soft reset");
  expect_register(harness, ATW_LDC_REG_MESH_ERROR_ADDR_HI, 0,
                  "MESH_ERROR_ADDR_HI after the soft reset");
  expect_counters(harness, 0, "after the soft reset");

  // B at the next vsync, whole
  harness.step(2000);
  reads.allow_ar();
  unsigned next = unsigned(harness.display.frames().size());
  if (next > 0) check_cut_frame(harness, next - 1, first);
  stream.expect_idle(harness.display_cycle(), "the soft reset");
  normal_memory(harness, reads);
  write_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_ALL);
  enable(harness);
  uint64_t vsync = harness.display.vsyncs() + 1;
  start_display(harness, second, 100);
  wait_frame(harness, next, 2 * frame_limit(second));
  check_next_frame(harness, next, second, vsync, vsync);
  expect_register(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_APPLIED,
                  "COMMIT_STATUS after the frame under set B");
  harness.display.stop();
  harness.step(500);

  // Values for the idle soft reset to clear, and ABORT_DONE for it to keep
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, 1, "FRAMES_DONE after set B's frame");
  uint32_t last = read_register(harness, ATW_LDC_REG_LAST_FRAME);
  harness.check(last == (ATW_LDC_LAST_FRAME_VALID_MASK | ATW_LDC_LAST_FRAME_READ_ERROR_MASK),
                "LAST_FRAME reads " + hex(last) + " after set B's frame with a line error");
  info = read_register(harness, ATW_LDC_REG_READ_ERROR_INFO);
  harness.check(info & ATW_LDC_ERROR_INFO_VALID_MASK, "line error of set B not logged");
  write_register(harness, ATW_LDC_REG_CTRL, ATW_LDC_CTRL_ENABLE_MASK | ATW_LDC_CTRL_ABORT_MASK);
  harness.wait_for(
      [&] {
        return (read_register(harness, ATW_LDC_REG_STATUS) & ATW_LDC_STATUS_ABORT_DONE_MASK) != 0;
      },
      500, "ABORT_DONE of the idle abort");

  // ENABLE is left 0 in the write, since writing it 1 would clear ABORT_DONE
  run_drain(harness, reads, ATW_LDC_CTRL_SOFT_RESET_MASK, "idle soft reset");
  expect_register(harness, ATW_LDC_REG_CTRL, 0, "CTRL after the idle soft reset");
  expect_register(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_ABORT_DONE_MASK,
                  "STATUS after the idle soft reset");
  expect_register(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_APPLIED,
                  "COMMIT_STATUS after the idle soft reset");
  expect_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_SOFT_RESET_DONE,
                  "IRQ_RAW after the idle soft reset");
  expect_register(harness, ATW_LDC_REG_IRQ_ENABLE, irq_enable,
                  "IRQ_ENABLE after the idle soft reset");
  expect_register(harness, ATW_LDC_REG_LAST_FRAME, 0, "LAST_FRAME after the idle soft reset");
  expect_register(harness, ATW_LDC_REG_READ_ERROR_INFO, 0,
                  "READ_ERROR_INFO after the idle soft reset");
  expect_register(harness, ATW_LDC_REG_READ_ERROR_ADDR_LO, 0,
                  "READ_ERROR_ADDR_LO after the idle soft reset");
  expect_register(harness, ATW_LDC_REG_READ_ERROR_ADDR_HI, 0,
                  "READ_ERROR_ADDR_HI after the idle soft reset");
  expect_counters(harness, 0, "after the idle soft reset");
  expect_shadow(harness, third, "after the idle soft reset");

  // The active set survives, so ENABLE alone runs B again
  reads.allow_ar();
  next = unsigned(harness.display.frames().size());
  stream.expect_idle(harness.display_cycle(), "the idle soft reset");
  enable(harness);
  vsync = harness.display.vsyncs() + 1;
  start_display(harness, second, 100);
  wait_frame(harness, next, 2 * frame_limit(second));
  check_next_frame(harness, next, second, vsync, vsync);
}

// CLK-SIDE RESET ALONE
// rst_n alone in mid-frame with pixels in the output FIFO: 4 cycles with the display clock
// faster than clk, then 8 and 40 cycles on the panel clock. Each is followed by a new commit
// and a whole frame.

LDC_TEST(reset_clk_alone, harness) {
  ReadWatch reads(harness);
  StreamWatch stream(harness);
  ResetPortWatch ports(harness);
  LdcConfig config = reset_config();
  load_reset_config(harness, config);
  harness.set_watchdog(harness.cycle() + 8 * frame_limit(config));

  clk_reset_case(harness, reads, stream, config, 4, true);
  harness.set_display_clock(kPanelDisplayPeriod,
                            harness.options().seed * 977 % kPanelDisplayPeriod);
  clk_reset_case(harness, reads, stream, config, 8, false);
  clk_reset_case(harness, reads, stream, config, 40, true);
}

// DISPLAY-SIDE RESET ALONE
// display_rst_n alone in mid-frame with the output FIFO full, for 4 and 40 cycles of the panel
// clock. The frame is cut on the clk side and the next one must begin with TUSER at the first
// vsync after the handshake. A vsync in the first cycle after the release is ignored.

LDC_TEST(reset_display_alone, harness) {
  ReadWatch reads(harness);
  StreamWatch stream(harness);
  ResetPortWatch ports(harness);
  LdcConfig config = reset_config();
  load_reset_config(harness, config);
  harness.set_display_clock(kPanelDisplayPeriod,
                            harness.options().seed * 977 % kPanelDisplayPeriod);
  harness.set_watchdog(harness.cycle() + 10 * frame_limit(config));

  display_reset_case(harness, reads, stream, config, 4, true, true);
  display_reset_case(harness, reads, stream, config, 4, false, false);
  display_reset_case(harness, reads, stream, config, 40, true, false);
  display_reset_case(harness, reads, stream, config, 40, false, false);
}

// BOTH RESETS
// Both asserted together in mid-frame, then rst_n released about 30 display cycles before
// display_rst_n, and in the second case display_rst_n released about 30 clk cycles before
// rst_n. A vsync comes in the first display cycle after each release.

LDC_TEST(reset_both, harness) {
  ReadWatch reads(harness);
  StreamWatch stream(harness);
  ResetPortWatch ports(harness);
  LdcConfig config = reset_config();
  load_reset_config(harness, config);
  harness.set_watchdog(harness.cycle() + 6 * frame_limit(config));

  for (unsigned order = 0; order < 2; ++order) {
    const bool clk_first = order == 0;
    const std::string name = clk_first ? "both resets, rst_n released first"
                                       : "both resets, display_rst_n released first";
    std::printf("%s\n", name.c_str());
    const unsigned index = frame_in_flight(harness, config, true);

    harness.display.set_mode(StreamMode::always_ready);
    stream.expect_idle(harness.display_cycle(), name);
    harness.set_reset_probe(true, ATW_LDC_REG_IRQ_ENABLE, ATW_LDC_IRQ_ALL);
    harness.pulse_display_reset(clk_first ? 40 : 8, [&harness] { harness.display.start(0); });
    harness.set_reset(true);
    harness.step(clk_first ? 8 : 40);
    harness.check(clk_first == harness.in_display_reset(), name + ": releases out of order");

    const uint32_t colour = 0x0000c3u | order << 8;
    FirstAccess access = post_first_access(harness, order, colour);
    harness.set_reset_probe(false);
    harness.set_reset(false);
    harness.display.start(0);
    reads.expect_first_ar();
    check_first_access(harness, access, access.posted + 1, 0, name);
    harness.wait_for([&] { return !harness.in_display_reset(); }, 100, "display_rst_n release");
    expect_quiet(harness, reads, stream, name);

    expect_reset_state(harness, "after " + name);
    expect_cleared_shadow(harness, colour, name);
    check_cut_frame(harness, index, config);
    frame_after_commit(harness, config, index + 1);
    harness.check(reads.first_ar_cycle() != 0, "no AR after " + name);
  }
}

// ONE-CYCLE RESETS IN TRAFFIC
// One clk cycle of rst_n, or one display cycle of display_rst_n, twice each, with the stream
// slower than clk, equal to it at a phase drawn from the seed, and faster. The frames after
// each pulse are checked pixel for pixel.

LDC_TEST(reset_pulse_clk_slow, harness) { run_pulses(harness, PulseClock::slow, true); }
LDC_TEST(reset_pulse_clk_equal, harness) { run_pulses(harness, PulseClock::equal, true); }
LDC_TEST(reset_pulse_clk_fast, harness) { run_pulses(harness, PulseClock::fast, true); }
LDC_TEST(reset_pulse_display_slow, harness) { run_pulses(harness, PulseClock::slow, false); }
LDC_TEST(reset_pulse_display_equal, harness) { run_pulses(harness, PulseClock::equal, false); }
LDC_TEST(reset_pulse_display_fast, harness) { run_pulses(harness, PulseClock::fast, false); }

// ONE-CYCLE rst_n WITH THE STREAM STALLED
// TREADY low across step B and for 16 display cycles after it: the beat shown must stay until
// TREADY, and the frames after it are checked pixel for pixel.

LDC_TEST(reset_pulse_stall_slow, harness) { run_pulses(harness, PulseClock::slow, true, true); }
LDC_TEST(reset_pulse_stall_equal, harness) { run_pulses(harness, PulseClock::equal, true, true); }
LDC_TEST(reset_pulse_stall_fast, harness) { run_pulses(harness, PulseClock::fast, true, true); }

// DISPLAY RESET AND THE VSYNC TOGGLE
// A one-cycle display_rst_n after an odd and after an even number of vsyncs, with a set pending

LDC_TEST(reset_display_toggle_slow, harness) { run_toggles(harness, PulseClock::slow); }
LDC_TEST(reset_display_toggle_equal, harness) { run_toggles(harness, PulseClock::equal); }
LDC_TEST(reset_display_toggle_fast, harness) { run_toggles(harness, PulseClock::fast); }

// VSYNC SWEEP AROUND A DISPLAY RESET
// A vsync at each display edge from the one before A up to G+2 of a one-cycle display_rst_n

LDC_TEST(reset_display_vsync_slow, harness) { run_vsync_sweep(harness, PulseClock::slow); }
LDC_TEST(reset_display_vsync_equal, harness) { run_vsync_sweep(harness, PulseClock::equal); }
LDC_TEST(reset_display_vsync_fast, harness) { run_vsync_sweep(harness, PulseClock::fast); }

// VSYNC AROUND A ONE-CYCLE rst_n
// A set committed right after the pulse, then a vsync at E, which is lost, or at E+1

LDC_TEST(reset_clk_vsync, harness) { run_clk_vsync(harness); }

// DISPLAY RESET AFTER A PENDING VSYNC
// A vsync at the display edge before a display_rst_n of two cycles in a streaming frame, with
// and without a set pending, and in the drain of a cut

LDC_TEST(reset_display_pending_vsync, harness) { run_pending_vsync(harness); }

// ONE-CYCLE rst_n IN AN ABORT OR SOFT RESET
// The pulse 0, 1 and 20 cycles after the CTRL write, with reads in flight

LDC_TEST(reset_pulse_in_drain, harness) { run_drain_pulses(harness); }
