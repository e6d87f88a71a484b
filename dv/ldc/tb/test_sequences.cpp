#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vatw_ldc_top.h"
#include "atw_ldc_regs.h"
#include "harness.h"
#include "ldc_mesh.h"
#include "ldc_model.h"
#include "scenario.h"

namespace {

constexpr uint64_t kDisplayPeriod = 2600;  // ps, slower than clk
constexpr unsigned kHeldLatency = 3000;    // clk cycles, so every read slot fills
constexpr unsigned kNormalLatency = 160;
constexpr uint32_t kDoneIrqs = ATW_LDC_IRQ_ABORT_DONE | ATW_LDC_IRQ_SOFT_RESET_DONE;
constexpr uint32_t kCtrlEnable = ATW_LDC_CTRL_ENABLE_MASK;
constexpr uint32_t kCtrlAbort = ATW_LDC_CTRL_ABORT_MASK;
constexpr uint32_t kCtrlSoftReset = ATW_LDC_CTRL_SOFT_RESET_MASK;

// SETS

struct Set {
  std::string name;
  LdcConfig config;
};

enum class MeshKind { lens, random, stride };

// Pixel (X, Y) reads texel column 16 X + 4 of rows 2 Y and 2 Y + 1, so every pixel misses two
// new lines and the read slots fill within a few pixels
std::vector<LdcMeshPoint> stride_mesh(const LdcConfig& config) {
  const unsigned columns = ldc_mesh_columns(config);
  const int32_t spacing = int32_t(config.grid_spacing);
  std::vector<LdcMeshPoint> points(size_t(columns) * ldc_mesh_rows(config));
  for (size_t index = 0; index < points.size(); ++index) {
    const int32_t i = int32_t(index % columns), j = int32_t(index / columns);
    points[index].gx = 256 * (16 * spacing * i + 4) + 100;
    points[index].gy = 256 * 2 * spacing * j + 64;
    points[index].rx = 256;
    points[index].bx = -256;
  }
  return points;
}

Set load_set(Harness& harness, const std::string& name, unsigned index, unsigned width,
             unsigned height, unsigned spacing, MeshKind kind) {
  const uint32_t seed = uint32_t(harness.options().seed) * 16 + index;
  const uint64_t source = 0x1000'0000ull * (index + 1);
  const unsigned src_width = kind == MeshKind::stride ? 16 * width + 16 : width;
  const unsigned src_height = kind == MeshKind::stride ? 2 * height + 2 : height;
  Set set{name, make_config(src_width, src_height, width, height, spacing, source,
                            source + 0x0800'0000)};
  set.config.error_colour = 0x102030 + 0x0f0f0f * index;
  load_source(harness, set.config, ldc_source_random(src_width, src_height, seed));
  if (kind == MeshKind::lens)
    load_mesh(harness, set.config, ldc_mesh_lens(set.config));
  else if (kind == MeshKind::random)
    load_mesh(harness, set.config, ldc_mesh_random(set.config, seed, 6 * 256, 4 * 256));
  else
    load_mesh(harness, set.config, stride_mesh(set.config));
  return set;
}

bool in_set(const Set& set, uint64_t addr) {
  const LdcConfig& c = set.config;
  const uint64_t source_size = uint64_t(c.src_pitch) * c.src_height;
  const uint64_t mesh_size = uint64_t(c.mesh_pitch) * ldc_mesh_rows(c);
  return (addr >= c.src_base && addr - c.src_base < source_size) ||
         (addr >= c.mesh_base && addr - c.mesh_base < mesh_size);
}

// PORT WATCH
// AR handshakes, completed reads and rises of irq, all from the ports. The
// stream part fails on a beat without TUSER between a vsync and the next start of frame,
// except a beat already presented at the vsync.

struct Ar {
  uint64_t cycle;
  uint32_t id;
  uint64_t addr;
};

struct IrqRise {
  uint64_t cycle;
  uint64_t outstanding;
};

class Watch {
 public:
  explicit Watch(Harness& harness) : harness_(harness) {
    harness.add_monitor([this] { sample(); });
    harness.add_display_monitor([this] { look(); });
  }

  uint64_t outstanding() const { return issued_ - returned_; }
  const std::vector<Ar>& ars() const { return ars_; }
  const std::vector<IrqRise>& rises() const { return rises_; }
  // The clk edge at which a monitor or APB result of this cycle is taken
  static uint64_t edge_time(uint64_t cycle) { return (cycle + 1) * kClockPeriod; }

  size_t count_after(uint64_t cycle, bool mesh) const {
    size_t count = 0;
    for (const Ar& ar : ars_)
      if (ar.cycle > cycle && (ar.id == kMeshId) == mesh) ++count;
    return count;
  }
  size_t rises_after(uint64_t cycle) const {
    size_t count = 0;
    for (const IrqRise& rise : rises_) count += rise.cycle > cycle;
    return count;
  }
  uint64_t line_ars() const {
    return std::count_if(ars_.begin(), ars_.end(), [](const Ar& ar) { return ar.id != kMeshId; });
  }
  uint64_t mesh_ars() const { return ars_.size() - line_ars(); }

 private:
  void sample() {
    if (harness_.in_reset()) return;
    Vatw_ldc_top& top = harness_.dut();
    const bool irq = top.irq;
    if (irq && !irq_) rises_.push_back({harness_.cycle(), outstanding()});
    irq_ = irq;
    if (top.m_axi_arvalid && top.m_axi_arready) {
      ++issued_;
      ars_.push_back({harness_.cycle(), uint32_t(top.m_axi_arid), uint64_t(top.m_axi_araddr)});
    }
    if (top.m_axi_rvalid && top.m_axi_rready && top.m_axi_rlast) ++returned_;
  }

  void look() {
    if (harness_.in_display_reset()) return;
    Vatw_ldc_top& top = harness_.dut();
    const uint32_t data = top.m_axis_video_tdata & 0xffffff;
    if (top.m_axis_video_tvalid && top.m_axis_video_tready) {
      const bool old = held_ && data == held_data_ && !top.m_axis_video_tuser;
      if (discarding_ && !top.m_axis_video_tuser && !old)
        harness_.fail("stream beat without TUSER after vsync " +
                      std::to_string(harness_.display.vsyncs()));
      if (top.m_axis_video_tuser) discarding_ = false;
      held_ = false;
    }
    if (top.display_vsync) {
      discarding_ = true;
      held_ = top.m_axis_video_tvalid && !top.m_axis_video_tready;
      held_data_ = data;
    }
  }

  Harness& harness_;
  uint64_t issued_ = 0;
  uint64_t returned_ = 0;
  bool irq_ = false;
  std::vector<Ar> ars_;
  std::vector<IrqRise> rises_;
  bool discarding_ = false;
  bool held_ = false;
  uint32_t held_data_ = 0;
};

// DISPLAY
// The timing generator gives one vsync per start and none after it, so a test places each one.

void setup_display(Harness& harness) {
  harness.set_display_clock(kDisplayPeriod, seeded_display_phase(harness, kDisplayPeriod));
  DisplayTimingConfig timing;
  timing.h_total = 100;
  timing.v_total = 10'000'000;
  timing.h_active = 0;
  timing.v_active = 0;
  timing.h_start = 0;
  timing.v_start = 0;
  harness.display.configure(timing);
  harness.display.set_mode(StreamMode::always_ready);
}

// The vsync after this many display cycles; returns its number, counted from 1
uint64_t launch_vsync(Harness& harness, uint64_t delay = 0) {
  harness.display.start(delay);
  return harness.display.vsyncs() + 1;
}

uint64_t fire_vsync(Harness& harness) {
  const uint64_t number = launch_vsync(harness);
  harness.wait_for([&] { return harness.display.vsyncs() >= number; }, 100, "vsync launch");
  return number;
}

// Time of the display edge that samples display_vsync high
uint64_t vsync_sample_time(const Harness& harness) {
  return harness.display.vsync_times().back() + harness.display.period();
}

void wait_whole(Harness& harness, unsigned index, uint64_t limit) {
  const Display& display = harness.display;
  harness.wait_for(
      [&] { return display.frames().size() > index && display.frames()[index].complete(); },
      limit, "whole frame " + std::to_string(index));
}

void wait_pixels(Harness& harness, unsigned index, uint64_t count) {
  const Display& display = harness.display;
  harness.wait_for(
      [&] { return display.frames().size() > index && display.frames()[index].rgb.size() >= count; },
      50000, std::to_string(count) + " pixels of frame " + std::to_string(index));
}

void expect_frame_after(Harness& harness, unsigned index, const Set& set, uint64_t vsync) {
  const CapturedFrame& frame = harness.display.frames().at(index);
  harness.check(frame.vsyncs == vsync, "frame " + std::to_string(index) + " began after vsync " +
                                           std::to_string(frame.vsyncs) + ", expected " +
                                           std::to_string(vsync));
  check_frame(harness, index, set.config);
}

// REGISTERS

void write_ctrl(Harness& harness, uint32_t value) {
  write_register(harness, ATW_LDC_REG_CTRL, value);
}

uint64_t write_ctrl_cycle(Harness& harness, uint32_t value) {
  ApbResult result = harness.apb.access(true, ATW_LDC_REG_CTRL, value, 0xf);
  harness.check(!result.slverr, "PSLVERR on CTRL");
  return result.cycle;
}

void clear_irq(Harness& harness) { write_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_ALL); }

void expect_masked(Harness& harness, uint32_t addr, uint32_t mask, uint32_t expected,
                   const std::string& what) {
  const uint32_t value = read_register(harness, addr) & mask;
  harness.check(value == expected,
                what + " reads " + hex(value) + ", expected " + hex(expected) +
                    (mask == ~0u ? "" : " under mask " + hex(mask)));
}

void expect_reg(Harness& harness, uint32_t addr, uint32_t expected, const std::string& what) {
  expect_masked(harness, addr, ~0u, expected, what);
}

uint32_t status(uint32_t state, uint32_t flags = 0) { return state | flags; }

void wait_abort_done(Harness& harness, uint64_t limit) {
  harness.wait_for(
      [&] { return read_register(harness, ATW_LDC_REG_STATUS) & ATW_LDC_STATUS_ABORT_DONE_MASK; },
      limit, "STATUS.ABORT_DONE");
}

void wait_soft_reset_done(Harness& harness, uint64_t limit) {
  harness.wait_for(
      [&] { return !(read_register(harness, ATW_LDC_REG_CTRL) & kCtrlSoftReset); }, limit,
      "CTRL.SOFT_RESET reading 0");
}

// The sequence's done event must find no read outstanding
void expect_done_rise(Harness& harness, const Watch& watch, uint64_t after,
                      const std::string& what) {
  harness.check(watch.rises_after(after) == 1,
                std::to_string(watch.rises_after(after)) + " rises of irq after " + what +
                    ", expected one");
  const IrqRise& rise = watch.rises().back();
  harness.check(rise.outstanding == 0, std::to_string(rise.outstanding) +
                                           " reads outstanding when " + what + " completed");
}

// Holds every read from now on, and waits until all read slots are taken
void fill_read_slots(Harness& harness, const Watch& watch) {
  harness.memory.config().read_latency = kHeldLatency;
  harness.step(2 * kNormalLatency);
  uint64_t most = 0;
  if (!harness.run_until(
          [&] {
            most = std::max(most, watch.outstanding());
            return watch.outstanding() == kMaxReadBursts;
          },
          kHeldLatency - 500))
    harness.fail(std::to_string(kMaxReadBursts) + " reads outstanding not seen, at most " +
                 std::to_string(most) + " after " + std::to_string(watch.ars().size()) + " reads");
}

void release_reads(Harness& harness) { harness.memory.config().read_latency = kNormalLatency; }

// Nothing is fetched or sent while ENABLE is 0 and the block idles
void expect_quiet(Harness& harness, const Watch& watch, uint64_t cycles, const std::string& when) {
  const size_t ars = watch.ars().size();
  const uint64_t beats = harness.display.beats();
  harness.step(unsigned(cycles));
  harness.check(watch.ars().size() == ars,
                std::to_string(watch.ars().size() - ars) + " AR handshakes " + when);
  harness.check(harness.display.beats() == beats, "stream beats " + when);
  expect_masked(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_STATE_MASK, ATW_LDC_STATE_IDLE,
                "STATUS.STATE " + when);
}

void begin(Harness& harness) {
  setup_display(harness);
  write_register(harness, ATW_LDC_REG_IRQ_ENABLE, kDoneIrqs);
}

}  // namespace

// VSYNC WITH ENABLE LOW
// The pending set becomes active at a vsync while ENABLE is 0 and no frame starts, after reset
// and again after an abort. ENABLE then gives a whole frame at the next vsync.

LDC_TEST(vsync_enable_low, harness) {
  begin(harness);
  Watch watch(harness);
  Set a = load_set(harness, "A", 0, 64, 32, 16, MeshKind::lens);
  Set b = load_set(harness, "B", 1, 48, 40, 16, MeshKind::random);
  harness.display.expect_frame(64, 32);
  harness.display.expect_frame(64, 32);
  harness.display.expect_frame(48, 40);

  // After reset
  commit_set(harness, a.config);
  expect_reg(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_SET_PENDING_MASK, "STATUS after commit");
  fire_vsync(harness);
  harness.step(40);
  expect_reg(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_APPLIED, "COMMIT_STATUS at vsync 1");
  expect_reg(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_COMMIT_APPLIED, "IRQ_RAW at vsync 1");
  expect_reg(harness, ATW_LDC_REG_STATUS, 0, "STATUS at vsync 1");
  expect_reg(harness, ATW_LDC_REG_FRAMES_DONE, 0, "FRAMES_DONE at vsync 1");
  harness.check(watch.ars().empty(), "AR handshake after vsync 1 with ENABLE 0");
  expect_quiet(harness, watch, 3000, "after vsync 1 with ENABLE 0");

  clear_irq(harness);
  write_ctrl(harness, kCtrlEnable);
  expect_reg(harness, ATW_LDC_REG_STATUS, 0, "STATUS after ENABLE");
  uint64_t vsync = fire_vsync(harness);
  wait_whole(harness, 0, 40000);
  expect_frame_after(harness, 0, a, vsync);
  expect_reg(harness, ATW_LDC_REG_FRAMES_DONE, 1, "FRAMES_DONE after frame 0");
  expect_reg(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_FRAME_DONE, "IRQ_RAW after frame 0");

  // After an abort, with B committed during the aborted frame
  vsync = fire_vsync(harness);
  wait_pixels(harness, 1, 200);
  commit_set(harness, b.config);
  const uint64_t written = write_ctrl_cycle(harness, kCtrlEnable | kCtrlAbort);
  wait_abort_done(harness, 20000);
  expect_done_rise(harness, watch, written, "the abort");
  expect_reg(harness, ATW_LDC_REG_CTRL, 0, "CTRL after the abort");
  expect_reg(harness, ATW_LDC_REG_STATUS,
             ATW_LDC_STATUS_ABORT_DONE_MASK | ATW_LDC_STATUS_SET_PENDING_MASK,
             "STATUS after the abort");
  harness.step(500);
  clear_irq(harness);
  const size_t ars = watch.ars().size();

  fire_vsync(harness);
  harness.step(40);
  expect_reg(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_APPLIED,
             "COMMIT_STATUS at the vsync after the abort");
  expect_reg(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_COMMIT_APPLIED,
             "IRQ_RAW at the vsync after the abort");
  expect_reg(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_ABORT_DONE_MASK,
             "STATUS at the vsync after the abort");
  expect_quiet(harness, watch, 3000, "after the vsync with ENABLE 0 after the abort");
  harness.check(watch.ars().size() == ars, "AR handshake after the abort with ENABLE 0");
  harness.check(harness.display.frames().size() == 2, "a frame began with ENABLE 0");

  clear_irq(harness);
  write_ctrl(harness, kCtrlEnable);
  expect_reg(harness, ATW_LDC_REG_STATUS, 0, "STATUS after ENABLE");
  vsync = fire_vsync(harness);
  wait_whole(harness, 2, 40000);
  expect_frame_after(harness, 2, b, vsync);
  check_partial_frame(harness, 1, a.config);
  harness.check(!harness.display.frames()[1].complete(), "aborted frame 1 is whole");
  expect_reg(harness, ATW_LDC_REG_FRAMES_DONE, 2, "FRAMES_DONE after frame 2");
  expect_reg(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_FRAME_DONE, "IRQ_RAW after frame 2");
  for (size_t i = ars; i < watch.ars().size(); ++i)
    harness.check(in_set(b, watch.ars()[i].addr),
                  "read of " + hex(watch.ars()[i].addr, 10) + " outside set B's buffers");
}

// CTRL WRITE AROUND THE FRAME START
// The write of ABORT or SOFT_RESET completes k clk edges after the display edge that samples
// vsync, k from 0 to 12, across the synchronizer and the frame start. The delay to the write is
// steered from the k seen on the run before, since the two clocks drift.

static void run_frame_start_sweep(Harness& harness, uint32_t bit) {
  const bool abort = bit == kCtrlAbort;
  const char* name = abort ? "abort" : "soft reset";
  begin(harness);
  Watch watch(harness);
  Set a = load_set(harness, "A", 0, 64, 32, 16, MeshKind::lens);
  harness.display.expect_frame(64, 32);

  commit_set(harness, a.config);
  write_ctrl(harness, kCtrlEnable);
  uint64_t vsync = fire_vsync(harness);
  wait_whole(harness, 0, 40000);
  expect_frame_after(harness, 0, a, vsync);

  constexpr uint64_t kLaunchDelay = 12;  // display cycles
  std::map<int, unsigned> seen;
  int offset = -12;  // k minus the clk delay, updated from each run
  unsigned frames_done = abort ? 1 : 0;
  for (unsigned run = 0; run < 40; ++run) {
    int target = -1;
    for (int k = 0; k <= 12 && target < 0; ++k)
      if (!seen.count(k)) target = k;
    if (target < 0) break;
    const int delay = std::max(0, target - offset);

    clear_irq(harness);
    const size_t frames_before = harness.display.frames().size();
    const size_t ars_before = watch.ars().size();
    vsync = launch_vsync(harness, kLaunchDelay);
    harness.step(unsigned(delay));
    const uint64_t written = write_ctrl_cycle(harness, kCtrlEnable | bit);
    harness.wait_for([&] { return harness.display.vsyncs() >= vsync; }, 100, "vsync launch");
    const int64_t gap = int64_t(watch.edge_time(written)) - int64_t(vsync_sample_time(harness));
    const int k = gap > 0 ? int((gap + kClockPeriod - 1) / kClockPeriod)
                          : -int((-gap) / kClockPeriod);
    offset = k - delay;
    seen[k]++;

    const std::string when = std::string(name) + " at k = " + std::to_string(k);
    if (abort)
      wait_abort_done(harness, 20000);
    else
      wait_soft_reset_done(harness, 20000);
    expect_done_rise(harness, watch, written, when);
    const uint64_t done = watch.rises().back().cycle;
    expect_reg(harness, ATW_LDC_REG_CTRL, 0, "CTRL after the " + when);
    if (abort) {
      expect_reg(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_ABORT_DONE_MASK,
                 "STATUS after the " + when);
      expect_masked(harness, ATW_LDC_REG_IRQ_RAW, kDoneIrqs, ATW_LDC_IRQ_ABORT_DONE,
                    "IRQ_RAW after the " + when);
      expect_reg(harness, ATW_LDC_REG_FRAMES_DONE, frames_done, "FRAMES_DONE after the " + when);
    } else {
      expect_reg(harness, ATW_LDC_REG_STATUS, 0, "STATUS after the " + when);
      expect_reg(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_SOFT_RESET_DONE,
                 "IRQ_RAW after the " + when);
      expect_reg(harness, ATW_LDC_REG_FRAMES_DONE, 0, "FRAMES_DONE after the " + when);
      expect_reg(harness, ATW_LDC_REG_LAST_FRAME, 0, "LAST_FRAME after the " + when);
    }
    expect_quiet(harness, watch, 1500, "after the " + when);
    harness.check(watch.count_after(done, false) + watch.count_after(done, true) == 0,
                  "AR handshake after the " + when + " completed");
    const size_t partial = harness.display.frames().size() - frames_before;
    harness.check(partial <= 1, std::to_string(partial) + " frames began after the " + when);
    for (size_t index = frames_before; index < harness.display.frames().size(); ++index) {
      harness.check(harness.display.frames()[index].vsyncs == vsync,
                    "frame after the " + when + " began after another vsync");
      check_partial_frame(harness, unsigned(index), a.config);
    }
    std::printf("%s: k %d, %zu AR, %zu frame begun with %zu pixels\n", name, k,
                watch.ars().size() - ars_before, partial,
                partial ? harness.display.frames().back().rgb.size() : size_t(0));

    // ENABLE and a whole frame at the next vsync
    write_ctrl(harness, kCtrlEnable);
    const unsigned next = unsigned(harness.display.frames().size());
    vsync = fire_vsync(harness);
    wait_whole(harness, next, 40000);
    expect_frame_after(harness, next, a, vsync);
    frames_done = abort ? frames_done + 1 : 1;
    expect_reg(harness, ATW_LDC_REG_FRAMES_DONE, frames_done, "FRAMES_DONE after the " + when);
  }
  for (int k = 0; k <= 12; ++k)
    harness.check(seen.count(k) > 0,
                  std::string(name) + " sweep never completed its write at k = " + std::to_string(k));
}

LDC_TEST(abort_frame_start, harness) { run_frame_start_sweep(harness, kCtrlAbort); }
LDC_TEST(soft_reset_frame_start, harness) { run_frame_start_sweep(harness, kCtrlSoftReset); }

// ABORT OR SOFT RESET IN A CUT FRAME'S DRAIN
// Vsync 2 cuts frame 0 with every read slot taken and B committed, and the CTRL write comes
// while the cut drains. It is performed when that drain ends, with B applied and no frame.

static void run_cut_drain(Harness& harness, uint32_t bit) {
  const bool abort = bit == kCtrlAbort;
  const std::string name = abort ? "abort" : "soft reset";
  begin(harness);
  Watch watch(harness);
  Set a = load_set(harness, "A", 0, 64, 32, 16, MeshKind::stride);
  Set b = load_set(harness, "B", 1, 48, 40, 16, MeshKind::random);
  harness.display.expect_frame(64, 32);
  harness.display.expect_frame(48, 40);

  commit_set(harness, a.config);
  write_ctrl(harness, kCtrlEnable);
  fire_vsync(harness);
  wait_pixels(harness, 0, 100);
  commit_set(harness, b.config);
  fill_read_slots(harness, watch);
  clear_irq(harness);

  fire_vsync(harness);
  harness.step(12);
  const uint64_t cut = harness.cycle();
  expect_reg(harness, ATW_LDC_REG_STATUS,
             status(ATW_LDC_STATE_DRAINING, ATW_LDC_STATUS_SET_DUE_MASK), "STATUS after the cut");
  const uint64_t written = write_ctrl_cycle(harness, kCtrlEnable | bit);
  harness.check(watch.outstanding() == kMaxReadBursts,
                std::to_string(watch.outstanding()) + " reads outstanding at the " + name +
                    ", so the cut's drain had ended");
  release_reads(harness);
  if (abort)
    wait_abort_done(harness, 3 * kHeldLatency);
  else
    wait_soft_reset_done(harness, 3 * kHeldLatency);
  expect_done_rise(harness, watch, written, "the " + name);
  const uint64_t done = watch.rises().back().cycle;
  harness.check(watch.count_after(cut, false) == 0, "line fill issued after the cut");
  harness.check(watch.count_after(cut, true) <= 1, "more than one mesh burst after the cut");

  expect_reg(harness, ATW_LDC_REG_CTRL, 0, "CTRL after the " + name);
  expect_reg(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_APPLIED,
             "COMMIT_STATUS after the " + name);
  expect_reg(harness, ATW_LDC_REG_FRAMES_DONE, 0, "FRAMES_DONE after the " + name);
  if (abort) {
    expect_reg(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_ABORT_DONE_MASK, "STATUS after the abort");
    expect_reg(harness, ATW_LDC_REG_IRQ_RAW,
               ATW_LDC_IRQ_ABORT_DONE | ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_LATE_FRAME,
               "IRQ_RAW after the abort");
    expect_reg(harness, ATW_LDC_REG_FRAMES_LATE, 1, "FRAMES_LATE after the abort");
    expect_reg(harness, ATW_LDC_REG_LAST_FRAME,
               ATW_LDC_LAST_FRAME_VALID_MASK | ATW_LDC_LAST_FRAME_LATE_MASK,
               "LAST_FRAME after the abort");
  } else {
    // Whether COMMIT_APPLIED and LATE_FRAME survive the clear is left open
    expect_reg(harness, ATW_LDC_REG_STATUS, 0, "STATUS after the soft reset");
    expect_masked(harness, ATW_LDC_REG_IRQ_RAW,
                  ~(ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_LATE_FRAME),
                  ATW_LDC_IRQ_SOFT_RESET_DONE, "IRQ_RAW after the soft reset");
    expect_reg(harness, ATW_LDC_REG_FRAMES_LATE, 0, "FRAMES_LATE after the soft reset");
    expect_reg(harness, ATW_LDC_REG_LAST_FRAME, 0, "LAST_FRAME after the soft reset");
    expect_reg(harness, ATW_LDC_REG_SOURCE_BYTES, 0, "SOURCE_BYTES after the soft reset");
  }

  // Exactly one sequence, and no frame at the vsync taken in the drain
  clear_irq(harness);
  expect_quiet(harness, watch, 3000, "after the " + name);
  expect_reg(harness, ATW_LDC_REG_IRQ_RAW, 0, "IRQ_RAW after the " + name);
  expect_reg(harness, ATW_LDC_REG_CTRL, 0, "CTRL well after the " + name);
  harness.check(watch.count_after(done, false) + watch.count_after(done, true) == 0,
                "AR handshake after the " + name + " completed");
  harness.check(harness.display.frames().size() == 1, "a frame began after the " + name);

  write_ctrl(harness, kCtrlEnable);
  const size_t ars = watch.ars().size();
  const uint64_t vsync = fire_vsync(harness);
  wait_whole(harness, 1, 40000);
  expect_frame_after(harness, 1, b, vsync);
  check_partial_frame(harness, 0, a.config);
  for (size_t i = ars; i < watch.ars().size(); ++i)
    harness.check(in_set(b, watch.ars()[i].addr),
                  "read of " + hex(watch.ars()[i].addr, 10) + " outside set B's buffers");
}

LDC_TEST(abort_in_cut_drain, harness) { run_cut_drain(harness, kCtrlAbort); }
LDC_TEST(soft_reset_in_cut_drain, harness) { run_cut_drain(harness, kCtrlSoftReset); }

// ABORT AND SOFT RESET DURING AN ABORT
// Both later writes are ignored: one ABORT_DONE, no SOFT_RESET_DONE, counters and logs kept.

LDC_TEST(ctrl_in_abort_drain, harness) {
  begin(harness);
  Watch watch(harness);
  Set a = load_set(harness, "A", 0, 64, 32, 16, MeshKind::stride);
  harness.display.expect_frame(64, 32);

  commit_set(harness, a.config);
  write_ctrl(harness, kCtrlEnable);
  fire_vsync(harness);
  wait_pixels(harness, 0, 100);
  fill_read_slots(harness, watch);
  clear_irq(harness);

  const uint64_t written = write_ctrl_cycle(harness, kCtrlEnable | kCtrlAbort);
  harness.step(8);
  expect_masked(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_STATE_MASK, ATW_LDC_STATE_DRAINING,
                "STATUS.STATE in the abort");
  write_ctrl(harness, kCtrlAbort);
  harness.step(8);
  write_ctrl(harness, kCtrlSoftReset);
  harness.step(8);
  expect_masked(harness, ATW_LDC_REG_CTRL, kCtrlSoftReset, 0, "CTRL.SOFT_RESET in the abort");
  harness.check(watch.outstanding() == kMaxReadBursts, "abort drain ended before the writes");
  release_reads(harness);
  wait_abort_done(harness, 3 * kHeldLatency);
  expect_done_rise(harness, watch, written, "the abort");
  const uint64_t done = watch.rises().back().cycle;

  expect_reg(harness, ATW_LDC_REG_CTRL, 0, "CTRL after the abort");
  expect_reg(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_ABORT_DONE_MASK, "STATUS after the abort");
  expect_reg(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_ABORT_DONE, "IRQ_RAW after the abort");
  expect_reg(harness, ATW_LDC_REG_SOURCE_BYTES, uint32_t(64 * watch.line_ars()),
             "SOURCE_BYTES after the abort");
  expect_reg(harness, ATW_LDC_REG_MESH_BYTES, uint32_t(64 * watch.mesh_ars()),
             "MESH_BYTES after the abort");
  expect_reg(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_APPLIED,
             "COMMIT_STATUS after the abort");

  clear_irq(harness);
  expect_quiet(harness, watch, 3000, "after the abort");
  expect_reg(harness, ATW_LDC_REG_IRQ_RAW, 0, "IRQ_RAW well after the abort");
  expect_reg(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_ABORT_DONE_MASK,
             "STATUS well after the abort");
  expect_reg(harness, ATW_LDC_REG_SOURCE_BYTES, uint32_t(64 * watch.line_ars()),
             "SOURCE_BYTES well after the abort");
  harness.check(watch.count_after(done, false) + watch.count_after(done, true) == 0,
                "AR handshake after the abort completed");

  write_ctrl(harness, kCtrlEnable);
  const uint64_t vsync = fire_vsync(harness);
  wait_whole(harness, 1, 40000);
  expect_frame_after(harness, 1, a, vsync);
  check_partial_frame(harness, 0, a.config);
}

// SECOND WRITE AS A SOFT RESET ENDS
// On an idle block the soft reset is short and repeats exactly. Reads of CTRL at each distance
// from the write give the last cycle with SOFT_RESET reading 1, and a second write lands at
// every distance from 2 to 16 around it. One APB master cannot complete two writes closer
// than two cycles apart.

static void run_soft_reset_overlap(Harness& harness, uint32_t bit) {
  const bool abort = bit == kCtrlAbort;
  const std::string name = abort ? "ABORT" : "SOFT_RESET";
  begin(harness);
  Watch watch(harness);
  Set a = load_set(harness, "A", 0, 64, 32, 16, MeshKind::lens);
  commit_set(harness, a.config);
  harness.step(100);

  // Last distance at which CTRL.SOFT_RESET reads 1
  std::map<unsigned, bool> running;
  for (unsigned wait = 0; wait <= 22; ++wait) {
    clear_irq(harness);
    const unsigned write_ticket = harness.apb.post(true, ATW_LDC_REG_CTRL, kCtrlSoftReset);
    if (wait > 0) {
      while (!harness.apb.done(write_ticket)) harness.step();
      harness.step(wait - 1);
    }
    const unsigned read_ticket = harness.apb.post(false, ATW_LDC_REG_CTRL);
    while (!harness.apb.done(read_ticket)) harness.step();
    const ApbResult read = harness.apb.result(read_ticket);
    const uint64_t first = harness.apb.result(write_ticket).cycle;
    running[unsigned(read.cycle - first)] = read.data & kCtrlSoftReset;
    wait_soft_reset_done(harness, 2000);
    harness.step(20);
  }
  int last = -1;
  for (const auto& entry : running)
    if (entry.second) last = int(entry.first);
  for (const auto& entry : running)
    harness.check(entry.second == (int(entry.first) <= last),
                  "CTRL.SOFT_RESET reads " + std::to_string(entry.second) + " at distance " +
                      std::to_string(entry.first) + ", but 1 at distance " + std::to_string(last));
  harness.check(last >= 2 && last < int(running.rbegin()->first),
                "soft reset of an idle block not seen in CTRL");
  std::printf("CTRL.SOFT_RESET reads 1 up to %d cycles after the write\n", last);

  // Both writes queued together complete two cycles apart
  std::set<unsigned> distances;
  std::vector<std::string> errors;
  for (unsigned wait = 0; wait <= 14; ++wait) {
    clear_irq(harness);
    const unsigned first_ticket = harness.apb.post(true, ATW_LDC_REG_CTRL, kCtrlSoftReset);
    if (wait > 0) {
      while (!harness.apb.done(first_ticket)) harness.step();
      harness.step(wait - 1);
    }
    const unsigned second_ticket = harness.apb.post(true, ATW_LDC_REG_CTRL, bit);
    while (!harness.apb.done(second_ticket)) harness.step();
    const uint64_t first = harness.apb.result(first_ticket).cycle;
    const uint64_t second = harness.apb.result(second_ticket).cycle;
    harness.check(!harness.apb.result(first_ticket).slverr &&
                      !harness.apb.result(second_ticket).slverr, "PSLVERR on CTRL");
    const unsigned distance = unsigned(second - first);
    distances.insert(distance);
    const std::string when = name + " at distance " + std::to_string(distance);
    const bool ignored = int(distance) <= last;
    auto expect = [&](bool condition, const std::string& what) {
      if (!condition) errors.push_back(what);
    };

    // CTRL seen at every other cycle until the sequences are over
    bool soft_reset_late = false, abort_seen = false;
    uint64_t end = second + 2 * uint64_t(last) + 40;
    while (harness.cycle() < end) {
      ApbResult read = harness.apb.access(false, ATW_LDC_REG_CTRL, 0, 0);
      if ((read.data & kCtrlSoftReset) && read.cycle > first + uint64_t(last))
        soft_reset_late = true;
      abort_seen |= bool(read.data & kCtrlAbort);
      harness.check(!(read.data & kCtrlEnable), "ENABLE reads 1 after the " + when);
    }
    if (abort)
      harness.wait_for([&] { return read_register(harness, ATW_LDC_REG_CTRL) == 0; }, 20000,
                       "CTRL reading 0 after the " + when);
    harness.step(200);
    const uint32_t raw = read_register(harness, ATW_LDC_REG_IRQ_RAW);
    const uint32_t state = read_register(harness, ATW_LDC_REG_STATUS);
    expect_reg(harness, ATW_LDC_REG_CTRL, 0, "CTRL after the " + when);
    harness.check((state & ATW_LDC_STATUS_STATE_MASK) == ATW_LDC_STATE_IDLE,
                  "STATUS " + hex(state) + " after the " + when);
    std::printf("%s: %s, IRQ_RAW %s\n", when.c_str(), ignored ? "ignored" : "performed",
                hex(raw, 2).c_str());

    if (abort && ignored) {
      expect(!abort_seen, "CTRL.ABORT reads 1 after the ignored " + when);
      expect(!(state & ATW_LDC_STATUS_ABORT_DONE_MASK), "ABORT_DONE after the ignored " + when);
      expect(raw == ATW_LDC_IRQ_SOFT_RESET_DONE, "IRQ_RAW " + hex(raw, 2) + " after the ignored " + when);
      expect(watch.rises_after(first) == 1, "irq rose " + std::to_string(watch.rises_after(first)) + " times after the ignored " + when);
    } else if (abort) {
      expect(bool(state & ATW_LDC_STATUS_ABORT_DONE_MASK), "no ABORT_DONE after the " + when);
      expect(raw == (ATW_LDC_IRQ_SOFT_RESET_DONE | ATW_LDC_IRQ_ABORT_DONE),
                    "IRQ_RAW " + hex(raw, 2) + " after the " + when);
      expect(watch.rises().back().outstanding == 0, "read outstanding at the " + when);
    } else if (ignored) {
      expect(!soft_reset_late, "CTRL.SOFT_RESET reads 1 past its end after the ignored " + when);
      expect(raw == ATW_LDC_IRQ_SOFT_RESET_DONE, "IRQ_RAW " + hex(raw, 2) + " after the ignored " + when);
      expect(watch.rises_after(first) == 1, "irq rose " + std::to_string(watch.rises_after(first)) + " times after the ignored " + when);
    } else {
      expect(soft_reset_late, "second " + when + " never read 1 in CTRL");
      expect(raw == ATW_LDC_IRQ_SOFT_RESET_DONE, "IRQ_RAW " + hex(raw, 2) + " after the " + when);
    }
    harness.check(watch.ars().empty(), "AR handshake on the idle block");

    // ENABLE 1 then 0 clears ABORT_DONE for the next distance
    write_ctrl(harness, kCtrlEnable);
    write_ctrl(harness, 0);
  }
  for (unsigned distance = 2; distance <= 16; ++distance)
    harness.check(distances.count(distance) > 0,
                  "second write never completed at distance " + std::to_string(distance));
  if (!errors.empty()) {
    std::string text = errors.front();
    for (size_t i = 1; i < errors.size(); ++i) text += "; " + errors[i];
    harness.fail(text);
  }
}

LDC_TEST(soft_reset_then_abort, harness) { run_soft_reset_overlap(harness, kCtrlAbort); }
LDC_TEST(soft_reset_then_soft_reset, harness) { run_soft_reset_overlap(harness, kCtrlSoftReset); }

// SECOND VSYNC IN A DRAIN
// Vsync 2 cuts frame 0 with A due and every read slot taken, B is committed and vsync 3 comes
// before the drain ends. B moves over A, and the next frame runs under B and never reads A.

LDC_TEST(vsync_in_cut_drain, harness) {
  begin(harness);
  Watch watch(harness);
  Set x = load_set(harness, "X", 0, 64, 32, 16, MeshKind::stride);
  Set a = load_set(harness, "A", 1, 48, 40, 16, MeshKind::random);
  Set b = load_set(harness, "B", 2, 32, 48, 32, MeshKind::lens);
  harness.display.expect_frame(64, 32);
  harness.display.expect_frame(32, 48);

  commit_set(harness, x.config);
  write_ctrl(harness, kCtrlEnable);
  fire_vsync(harness);
  wait_pixels(harness, 0, 100);
  commit_set(harness, a.config);
  fill_read_slots(harness, watch);
  clear_irq(harness);

  const uint64_t first = fire_vsync(harness);
  harness.step(12);
  const uint64_t cut = harness.cycle();
  expect_reg(harness, ATW_LDC_REG_STATUS,
             status(ATW_LDC_STATE_DRAINING, ATW_LDC_STATUS_SET_DUE_MASK), "STATUS after the cut");
  commit_set(harness, b.config);
  expect_reg(harness, ATW_LDC_REG_STATUS,
             status(ATW_LDC_STATE_DRAINING,
                    ATW_LDC_STATUS_SET_DUE_MASK | ATW_LDC_STATUS_SET_PENDING_MASK),
             "STATUS after the commit of B");
  const uint64_t second = fire_vsync(harness);
  harness.step(12);
  harness.check(clk_periods_between(harness.display.vsync_times()[first - 1],
                                    harness.display.vsync_times()[second - 1]) < 120,
                "second vsync more than 120 cycles after the cut");
  harness.check(watch.outstanding() == kMaxReadBursts, "drain ended before the second vsync");
  expect_reg(harness, ATW_LDC_REG_STATUS,
             status(ATW_LDC_STATE_DRAINING, ATW_LDC_STATUS_SET_DUE_MASK),
             "STATUS after the second vsync");
  expect_reg(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_PENDING,
             "COMMIT_STATUS after the second vsync");
  release_reads(harness);

  // The drain's reads all return before the first read of the next frame
  harness.wait_for([&] { return watch.count_after(cut, false) > 0; }, 3 * kHeldLatency,
                   "the next frame's first line fill");
  size_t first_new = watch.ars().size();
  for (size_t i = 0; i < watch.ars().size(); ++i)
    if (watch.ars()[i].cycle > cut && watch.ars()[i].addr == b.config.mesh_base) {
      first_new = i;
      break;
    }
  harness.check(first_new < watch.ars().size(), "next frame did not read mesh row 0 of B");
  size_t mesh_in_drain = 0;
  for (size_t i = 0; i < first_new; ++i) {
    const Ar& ar = watch.ars()[i];
    if (ar.cycle <= cut) continue;
    harness.check(ar.id == kMeshId, "line fill " + hex(ar.addr, 10) + " issued in the drain");
    ++mesh_in_drain;
  }
  harness.check(mesh_in_drain <= 1, std::to_string(mesh_in_drain) + " mesh bursts in the drain");

  wait_whole(harness, 1, 40000);
  expect_frame_after(harness, 1, b, second);
  check_partial_frame(harness, 0, x.config);
  for (size_t i = first_new; i < watch.ars().size(); ++i)
    harness.check(in_set(b, watch.ars()[i].addr),
                  "read of " + hex(watch.ars()[i].addr, 10) + " outside set B's buffers");
  for (const Ar& ar : watch.ars())
    harness.check(!in_set(a, ar.addr), "read of set A's buffer at " + hex(ar.addr, 10));
  expect_reg(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_APPLIED, "COMMIT_STATUS after frame 1");
  expect_reg(harness, ATW_LDC_REG_STATUS, status(ATW_LDC_STATE_IDLE), "STATUS after frame 1");
  expect_reg(harness, ATW_LDC_REG_IRQ_RAW,
             ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_LATE_FRAME | ATW_LDC_IRQ_FRAME_DONE,
             "IRQ_RAW after frame 1");
  expect_reg(harness, ATW_LDC_REG_FRAMES_DONE, 1, "FRAMES_DONE after frame 1");
  expect_reg(harness, ATW_LDC_REG_LAST_FRAME, ATW_LDC_LAST_FRAME_VALID_MASK,
             "LAST_FRAME after frame 1");
}

// A vsync in an abort's drain applies the due set when the drain ends, and no frame starts.

LDC_TEST(vsync_in_abort_drain, harness) {
  begin(harness);
  Watch watch(harness);
  Set x = load_set(harness, "X", 0, 64, 32, 16, MeshKind::stride);
  Set a = load_set(harness, "A", 1, 48, 40, 16, MeshKind::random);
  harness.display.expect_frame(64, 32);
  harness.display.expect_frame(48, 40);

  commit_set(harness, x.config);
  write_ctrl(harness, kCtrlEnable);
  fire_vsync(harness);
  wait_pixels(harness, 0, 100);
  commit_set(harness, a.config);
  fill_read_slots(harness, watch);
  clear_irq(harness);

  const uint64_t written = write_ctrl_cycle(harness, kCtrlEnable | kCtrlAbort);
  harness.step(8);
  expect_reg(harness, ATW_LDC_REG_STATUS,
             status(ATW_LDC_STATE_DRAINING, ATW_LDC_STATUS_SET_PENDING_MASK),
             "STATUS in the abort");
  fire_vsync(harness);
  harness.step(12);
  harness.check(watch.outstanding() == kMaxReadBursts, "abort drain ended before the vsync");
  expect_reg(harness, ATW_LDC_REG_STATUS,
             status(ATW_LDC_STATE_DRAINING, ATW_LDC_STATUS_SET_DUE_MASK),
             "STATUS after the vsync in the abort");
  release_reads(harness);
  wait_abort_done(harness, 3 * kHeldLatency);
  expect_done_rise(harness, watch, written, "the abort");
  const uint64_t done = watch.rises().back().cycle;

  expect_reg(harness, ATW_LDC_REG_CTRL, 0, "CTRL after the abort");
  expect_reg(harness, ATW_LDC_REG_STATUS, ATW_LDC_STATUS_ABORT_DONE_MASK, "STATUS after the abort");
  expect_reg(harness, ATW_LDC_REG_COMMIT_STATUS, ATW_LDC_COMMIT_APPLIED,
             "COMMIT_STATUS after the abort");
  // Whether a vsync in an abort's drain counts as a late frame is left open
  expect_masked(harness, ATW_LDC_REG_IRQ_RAW, ~ATW_LDC_IRQ_LATE_FRAME,
                ATW_LDC_IRQ_ABORT_DONE | ATW_LDC_IRQ_COMMIT_APPLIED, "IRQ_RAW after the abort");
  expect_reg(harness, ATW_LDC_REG_FRAMES_DONE, 0, "FRAMES_DONE after the abort");
  expect_quiet(harness, watch, 3000, "after the abort");
  harness.check(watch.count_after(done, false) + watch.count_after(done, true) == 0,
                "AR handshake after the abort completed");
  harness.check(harness.display.frames().size() == 1, "a frame began after the abort");

  write_ctrl(harness, kCtrlEnable);
  const size_t ars = watch.ars().size();
  const uint64_t vsync = fire_vsync(harness);
  wait_whole(harness, 1, 40000);
  expect_frame_after(harness, 1, a, vsync);
  check_partial_frame(harness, 0, x.config);
  for (size_t i = ars; i < watch.ars().size(); ++i)
    harness.check(in_set(a, watch.ars()[i].addr),
                  "read of " + hex(watch.ars()[i].addr, 10) + " outside set A's buffers");
}

// DRAIN AT A MESH CELL ROW
// Each output line of 64 pixels reads two new source rows, eight line fills. Reads are held
// from a point swept across the frame, so the read slots run out, and the scan stops, at lines
// swept across the cell row boundary at line 16 where mesh row 3 is wanted. The abort or the
// cut then comes at several delays. At most one mesh burst and no line fill may follow it.

static void run_mesh_row(Harness& harness, bool abort) {
  const char* name = abort ? "abort" : "cut";
  begin(harness);
  Watch watch(harness);
  harness.display.expect_frame(64, 48);

  LdcConfig config = make_config(64, 100, 64, 48, 16, 0x1000'0000, 0x1800'0000);
  std::vector<LdcMeshPoint> points(size_t(ldc_mesh_columns(config)) * ldc_mesh_rows(config));
  for (size_t index = 0; index < points.size(); ++index) {
    const int32_t i = int32_t(index % ldc_mesh_columns(config));
    const int32_t j = int32_t(index / ldc_mesh_columns(config));
    points[index].gx = 256 * 16 * i + 37;
    points[index].gy = 512 * 16 * j + 21;
  }
  load_source(harness, config, ldc_source_random(64, 100, uint32_t(harness.options().seed)));
  load_mesh(harness, config, points);
  const Set set{"S", config};
  const uint64_t row3 = config.mesh_base + 3 * uint64_t(config.mesh_pitch);

  // A whole frame gives the cycle of the first burst of mesh row 3 after the vsync launch
  commit_set(harness, config);
  write_ctrl(harness, kCtrlEnable);
  uint64_t launched = harness.cycle();
  uint64_t vsync = fire_vsync(harness);
  wait_whole(harness, 0, 40000);
  expect_frame_after(harness, 0, set, vsync);
  uint64_t row3_cycle = 0;
  for (const Ar& ar : watch.ars())
    if (ar.addr == row3) {
      row3_cycle = ar.cycle - launched;
      break;
    }
  harness.check(row3_cycle > 400, "mesh row 3 read too early to sweep before it");

  // Coarse steps over the frame and fine ones where the stall moves past the boundary
  std::vector<uint64_t> holds;
  for (int offset : {-400, -360, -160, -80, 0, 40}) holds.push_back(row3_cycle + offset);
  for (int offset = -300; offset <= -204; offset += 6) holds.push_back(row3_cycle + offset);
  std::sort(holds.begin(), holds.end());
  const unsigned delays[] = {0, 25};
  unsigned runs = 0, late_mesh = 0;
  for (uint64_t hold : holds) {
    for (unsigned delay : delays) {
      const std::string when = std::string(name) + " with reads held from cycle " +
                               std::to_string(hold) + ", delay " + std::to_string(delay);
      ++runs;
      clear_irq(harness);
      const size_t frames_before = harness.display.frames().size();
      launched = harness.cycle();
      vsync = fire_vsync(harness);
      harness.step(unsigned(hold - (harness.cycle() - launched)));
      harness.memory.config().read_latency = kHeldLatency;
      // The scan stops once the held reads leave too few slots for its next pixel
      const uint64_t held_from = harness.cycle();
      harness.wait_for(
          [&] {
            const uint64_t last = watch.ars().empty() ? 0 : watch.ars().back().cycle;
            return harness.cycle() > std::max(last, held_from) + 300;
          },
          kHeldLatency - 500, "no read for 300 cycles, " + when);
      harness.step(delay);
      const uint64_t in_flight = watch.outstanding();
      harness.check(in_flight + 2 >= kMaxReadBursts,
                    std::to_string(in_flight) + " reads in flight at the " + when);
      const bool row3_before =
          std::any_of(watch.ars().begin(), watch.ars().end(),
                      [&](const Ar& ar) { return ar.cycle > launched && ar.addr == row3; });

      uint64_t from;
      size_t mesh = 0;
      if (abort) {
        from = write_ctrl_cycle(harness, kCtrlEnable | kCtrlAbort);
        release_reads(harness);
        wait_abort_done(harness, 3 * kHeldLatency);
        expect_done_rise(harness, watch, from, when);
        const uint64_t done = watch.rises().back().cycle;
        expect_reg(harness, ATW_LDC_REG_CTRL, 0, "CTRL after the " + when);
        harness.check(watch.count_after(from, false) == 0, "line fill issued after the " + when);
        mesh = watch.count_after(from, true);
        expect_quiet(harness, watch, 500, "after the " + when);
        harness.check(watch.count_after(done, false) + watch.count_after(done, true) == 0,
                      "AR handshake after the " + when + " completed");
        write_ctrl(harness, kCtrlEnable);
        vsync = fire_vsync(harness);
      } else {
        vsync = fire_vsync(harness);
        from = harness.cycle();
        release_reads(harness);
        harness.wait_for(
            [&] {
              for (const Ar& ar : watch.ars())
                if (ar.cycle > from && ar.addr == config.mesh_base) return true;
              return false;
            },
            3 * kHeldLatency, "mesh row 0 of the frame after the " + when);
        for (const Ar& ar : watch.ars()) {
          if (ar.cycle <= from) continue;
          if (ar.addr == config.mesh_base) break;
          harness.check(ar.id == kMeshId, "line fill " + hex(ar.addr, 10) + " after the " + when);
          ++mesh;
        }
      }
      harness.check(mesh <= 1, std::to_string(mesh) + " mesh bursts after the " + when);
      late_mesh += mesh;

      // The cut or aborted frame, if any of it left, then a whole frame
      const Display& display = harness.display;
      auto find_next = [&]() -> long long {
        for (size_t index = frames_before; index < display.frames().size(); ++index)
          if (display.frames()[index].vsyncs == vsync) return (long long)index;
        return -1;
      };
      harness.wait_for(
          [&] {
            const long long index = find_next();
            return index >= 0 && display.frames()[size_t(index)].complete();
          },
          40000, "whole frame after the " + when);
      const unsigned next = unsigned(find_next());
      harness.check(next - frames_before <= 1, std::to_string(next - frames_before) +
                                                   " frames between the " + when +
                                                   " and the next whole frame");
      if (next > frames_before) {
        check_partial_frame(harness, unsigned(frames_before), config);
        harness.check(!display.frames()[frames_before].complete(),
                      "frame cut by the " + when + " is whole");
      }
      expect_frame_after(harness, next, set, vsync);
      std::printf("%s: %llu reads in flight, row 3 %s, %zu mesh bursts after\n", when.c_str(),
                  (unsigned long long)in_flight, row3_before ? "read before" : "not read before",
                  mesh);
    }
  }
  std::printf("%u runs, %u mesh bursts issued after a drain began\n", runs, late_mesh);
}

LDC_TEST(abort_mesh_row, harness) { run_mesh_row(harness, true); }
LDC_TEST(cut_mesh_row, harness) { run_mesh_row(harness, false); }
