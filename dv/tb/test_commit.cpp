#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "atw_regs.h"
#include "harness.h"
#include "latch_helpers.h"
#include "scene.h"

namespace {

constexpr unsigned kLineCycles = 150;

LayoutSettings commit_layout() {
  LayoutSettings layout;
  layout.out_width = 64;
  layout.out_height = 64;
  layout.active_start = 40;
  layout.band_lead = 32;
  return layout;
}

unsigned total_lines(const atw::Config& config) {
  return config.active_start + config.out_height + 4;
}

// Same layout under other display intrinsics, with buffers of its own
atw::Config variant(FrameWatch& watch, atw::Config config, double shift) {
  for (unsigned e = 0; e < 2; ++e) config.eye[e].a[2] += int32_t(shift * 65536.0);
  watch.relocate(config);
  return config;
}

void wait_retired(Harness& harness, const FrameWatch& watch, size_t count, uint64_t limit) {
  harness.wait_for([&] { return watch.retired().size() >= count; }, limit,
                   std::to_string(count) + " retired bands");
}

void wait_until(Harness& harness, uint64_t cycle) {
  harness.check(harness.cycle() <= cycle, "scenario: cycle " + std::to_string(cycle) +
                                              " already passed at " +
                                              std::to_string(harness.cycle()));
  harness.step(unsigned(cycle - harness.cycle()));
}

// Wait states of an access posted now: setup in the next cycle, first access cycle after it
unsigned wait_states(Harness& harness, bool is_write, uint32_t offset, uint32_t data,
                     ApbResult* out = nullptr) {
  uint64_t posted = harness.cycle();
  unsigned ticket = harness.apb.post(is_write, offset, data);
  harness.wait_for([&] { return harness.apb.done(ticket); }, 100, "APB access");
  const ApbResult& result = harness.apb.result(ticket);
  harness.check(!result.timeout && !result.slverr, "APB access to " + hex32(offset) + " failed");
  if (out) *out = result;
  return unsigned(result.cycle - posted - 2);
}

// Writes the registers in which two sets differ
void write_difference(Harness& harness, const atw::Config& from, const atw::Config& to) {
  std::vector<atw::RegisterWrite> old_writes = from.register_writes();
  std::vector<atw::RegisterWrite> new_writes = to.register_writes();
  for (size_t k = 0; k < new_writes.size(); ++k)
    if (new_writes[k].value != old_writes[k].value)
      harness.apb.write(new_writes[k].offset, new_writes[k].value);
}

uint32_t status_field(uint32_t value, uint32_t mask, unsigned shift) {
  return (value & mask) >> shift;
}

}  // namespace

// VALIDATION RULES
// Every case breaks one rule of a valid set, alone. The model's validate() gives the expected
// rule and eye, and must name the rule the case was built for.
ATW_TEST(commit_rules, harness) {
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  atw::Config base = watch.make_config(commit_layout());
  const unsigned set_a = watch.add_config(base, "A");
  atw::Config other = variant(watch, base, 6.0);
  const unsigned set_b = watch.add_config(other, "B");
  watch.program_and_enable(base);
  const unsigned lines = total_lines(base);
  watch.start_display(kLineCycles, lines, 2000);
  const uint64_t frame_cycles = uint64_t(lines) * kLineCycles;
  watch.send_pose(step_pose(3, 0x800), 0);

  struct Case {
    unsigned rule;
    unsigned eye;
    const char* what;
    std::function<void(atw::Config&)> change;
  };
  const uint64_t top = uint64_t(1) << kAxiAddrWidth;
  std::vector<Case> cases{
      {1, 0, "width not a multiple of 8", [](atw::Config& c) { c.out_width = 60; }},
      {1, 0, "width 1928", [](atw::Config& c) { c.out_width = 1928; }},
      {1, 0, "width 0", [](atw::Config& c) { c.out_width = 0; }},
      {2, 0, "height not a multiple of 8", [](atw::Config& c) { c.out_height = 68; }},
      {2, 0, "height 1088", [](atw::Config& c) { c.out_height = 1088; }},
      {3, 0, "BAND_LEAD 0", [](atw::Config& c) { c.band_lead = 0; }},
      {3, 0, "BAND_LEAD 33", [](atw::Config& c) { c.band_lead = 33; }},
      {3, 0, "ACTIVE_START + HEIGHT 4096", [](atw::Config& c) { c.active_start = 4096 - 64; }},
  };
  for (unsigned e = 0; e < 2; ++e) {
    auto eye = [e](std::function<void(atw::EyeConfig&)> change) {
      return [e, change](atw::Config& c) { change(c.eye[e]); };
    };
    std::vector<Case> per_eye{
        {4, e, "source width 1", eye([](atw::EyeConfig& y) { y.src_width = 1; })},
        {4, e, "source height 2049", eye([](atw::EyeConfig& y) { y.src_height = 2049; })},
        {5, e, "SRC_BASE not 256-aligned", eye([](atw::EyeConfig& y) { y.src_base += 128; })},
        {5, e, "SRC_PITCH not a multiple of 256",
         eye([](atw::EyeConfig& y) { y.src_pitch += 64; })},
        {5, e, "SRC_PITCH below the width", eye([](atw::EyeConfig& y) { y.src_pitch = 256 * 31; })},
        {5, e, "SRC_PITCH 2^20", eye([](atw::EyeConfig& y) { y.src_pitch = 1u << 20; })},
        {6, e, "eye buffer past the address space",
         eye([top](atw::EyeConfig& y) { y.src_base = top - 256; })},
        {7, e, "PLANE_BASE not 64-aligned", eye([](atw::EyeConfig& y) { y.plane_base += 32; })},
        {8, e, "records past the address space",
         eye([top](atw::EyeConfig& y) { y.plane_base = top - 64; })},
        {9, e, "OUT_BASE not 128-aligned", eye([](atw::EyeConfig& y) { y.out_base += 64; })},
        {9, e, "OUT_PITCH below the width", eye([](atw::EyeConfig& y) { y.out_pitch = 128; })},
        {9, e, "OUT_PITCH 2^20", eye([](atw::EyeConfig& y) { y.out_pitch = 1u << 20; })},
        {9, e, "output past the address space",
         eye([top](atw::EyeConfig& y) { y.out_base = top - 128; })},
    };
    cases.insert(cases.end(), per_eye.begin(), per_eye.end());
  }

  // Frame 1 runs A; every case is rejected before vsync 2
  wait_retired(harness, watch, 2, 3 * frame_cycles);
  const uint64_t vsync_2 = watch.next_vsync();
  harness.apb.write(ATW_REG_IRQ_RAW, ATW_IRQ_ALL);
  unsigned longest = 0;
  atw::Config shadow = base;
  for (const Case& c : cases) {
    atw::Config broken = base;
    c.change(broken);
    atw::ValidationResult model = atw::validate(broken, kAxiAddrWidth);
    harness.check(model.rule == c.rule && model.eye == c.eye,
                  std::string("scenario: model gives rule ") + std::to_string(model.rule) +
                      " eye " + std::to_string(model.eye) + " for " + c.what);
    write_difference(harness, shadow, broken);
    shadow = broken;
    longest = std::max(longest, wait_states(harness, true, ATW_REG_COMMIT, ATW_COMMIT_GO_MASK));
    watch.expect_commit(ATW_COMMIT_REJECTED, model.rule, model.eye,
                        std::string("after ") + c.what + " (eye " + std::to_string(c.eye) + ")");
    uint32_t raw = watch.read(ATW_REG_IRQ_RAW);
    harness.check(raw & ATW_IRQ_COMMIT_REJECTED,
                  std::string("COMMIT_REJECTED not raised after ") + c.what);
    harness.check(!(raw & ATW_IRQ_COMMIT_APPLIED), "COMMIT_APPLIED raised by a rejected set");
    harness.apb.write(ATW_REG_IRQ_RAW, ATW_IRQ_COMMIT_REJECTED);
    uint32_t status = watch.read(ATW_REG_STATUS);
    harness.check(!(status & ATW_STATUS_SET_DUE_MASK), "SET_DUE after a rejected commit");
  }
  std::printf("%zu rejected commits, at most %u wait states\n", cases.size(), longest);
  harness.check(longest <= 8, "COMMIT held for " + std::to_string(longest) + " wait states");
  harness.check(harness.cycle() < vsync_2, "scenario: rejections ran past vsync 2");

  // Frame 2 keeps A. Then B is committed, a rejected commit follows, and frame 3 runs B.
  wait_retired(harness, watch, 4, 2 * frame_cycles);
  uint32_t raw = watch.read(ATW_REG_IRQ_RAW);
  harness.check(!(raw & ATW_IRQ_COMMIT_APPLIED), "COMMIT_APPLIED at vsync 2 with no valid commit");
  watch.write_shadow(other);
  watch.commit();
  watch.expect_commit(ATW_COMMIT_PENDING, 0, 0, "after B");
  atw::Config broken = other;
  broken.eye[1].plane_base += 32;
  write_difference(harness, other, broken);
  watch.commit();
  watch.expect_commit(ATW_COMMIT_REJECTED, 7, 1, "after a rejected commit behind B");
  wait_retired(harness, watch, 6, 2 * frame_cycles);
  raw = watch.read(ATW_REG_IRQ_RAW);
  harness.check(raw & ATW_IRQ_COMMIT_APPLIED, "COMMIT_APPLIED not raised for B");
  watch.finish_quiet();

  for (size_t k = 0; k < 4; ++k) watch.expect_config(k, set_a, "rejected sets never apply");
  for (size_t k = 4; k < 6; ++k) watch.expect_config(k, set_b, "valid commit before vsync 3");
}

// NEWEST COMMIT STATUS
// B is committed and a rejected commit follows before vsync 2. Once B is active, COMMIT_STATUS
// must still describe the newest commit, the rejected one.
ATW_TEST(commit_status_newest, harness) {
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  atw::Config config_a = watch.make_config(commit_layout());
  atw::Config config_b = variant(watch, config_a, 6.0);
  watch.add_config(config_a, "A");
  const unsigned set_b = watch.add_config(config_b, "B");
  watch.program_and_enable(config_a);
  const unsigned lines = total_lines(config_a);
  watch.start_display(kLineCycles, lines, 2000);
  const uint64_t frame_cycles = uint64_t(lines) * kLineCycles;
  watch.send_pose(step_pose(4, 0x880), 0);

  wait_retired(harness, watch, 2, 2 * frame_cycles);
  watch.write_shadow(config_b);
  watch.commit();
  atw::Config broken = config_b;
  broken.eye[1].plane_base += 32;
  write_difference(harness, config_b, broken);
  watch.commit();
  watch.expect_commit(ATW_COMMIT_REJECTED, 7, 1, "after a rejected commit behind B");
  harness.check(watch.frames() == 1, "scenario: commits ran past vsync 2");
  wait_retired(harness, watch, 4, 2 * frame_cycles);
  watch.expect_config(2, set_b, "B committed before vsync 2");
  watch.finish_quiet();
  watch.expect_commit(ATW_COMMIT_REJECTED, 7, 1, "once B is active");
}

// SHADOW WRITES AT ANY TIME
// B is written into the shadow set while band 0 of frame 1 runs and never committed there.
// In frame 2, B and then C are committed, so frame 3 must run C.
ATW_TEST(commit_shadow_any_time, harness) {
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  atw::Config config_a = watch.make_config(commit_layout());
  atw::Config config_b = variant(watch, config_a, 6.0);
  atw::Config config_c = variant(watch, config_a, -6.0);
  const unsigned set_a = watch.add_config(config_a, "A");
  watch.add_config(config_b, "B");
  const unsigned set_c = watch.add_config(config_c, "C");
  watch.program_and_enable(config_a);
  const unsigned lines = total_lines(config_a);
  watch.start_display(kLineCycles, lines, 2000);
  const uint64_t frame_cycles = uint64_t(lines) * kLineCycles;
  watch.send_pose(step_pose(5, 0x900), 0);

  harness.wait_for([&] { return watch.starts().size() >= 1; }, 2 * frame_cycles, "band 0");
  watch.write_shadow(config_b);
  harness.check(watch.in_flight() == 1, "scenario: shadow writes outlasted band 0");
  watch.expect_commit(ATW_COMMIT_APPLIED, 0, 0, "during frame 1");

  // Frame 2: B committed after band 0 starts, then C before vsync 3
  harness.wait_for([&] { return watch.starts().size() >= 3; }, 2 * frame_cycles, "frame 2 band 0");
  watch.commit();
  watch.expect_commit(ATW_COMMIT_PENDING, 0, 0, "after B");
  harness.check(watch.starts().size() == 3, "scenario: B committed after band 1 started");
  watch.write_shadow(config_c);
  watch.commit();
  watch.expect_commit(ATW_COMMIT_PENDING, 0, 0, "after C");
  const uint64_t vsync_3 = watch.next_vsync();
  harness.check(watch.frames() == 2, "scenario: C committed after vsync 3");

  wait_retired(harness, watch, 6, 3 * frame_cycles);
  watch.expect_commit(ATW_COMMIT_APPLIED, 0, 0, "once C is active");
  watch.finish_quiet();
  std::printf("vsync 3 at %llu\n", (unsigned long long)vsync_3);
  for (size_t k = 0; k < 4; ++k) watch.expect_config(k, set_a, "uncommitted or pending sets");
  for (size_t k = 4; k < 6; ++k) watch.expect_config(k, set_c, "second commit replaced B");
}

// COMMIT AGAINST VSYNC
// The COMMIT access is placed from its measured wait states so it completes in the vsync
// cycle (B, applies one frame later) or in the cycle before it (C, applies at that vsync).
// The vsync cycle is the one in which the crossing delivers the vsync. The display clock is
// locked to clk, so every event crosses in the same time, which a pose probe in frame 1 finds.
ATW_TEST(commit_in_vsync_cycle, harness) {
  harness.lock_display_clock();
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  atw::Config config_a = watch.make_config(commit_layout());
  atw::Config config_b = variant(watch, config_a, 6.0);
  atw::Config config_c = variant(watch, config_a, -6.0);
  const unsigned set_a = watch.add_config(config_a, "A");
  const unsigned set_b = watch.add_config(config_b, "B");
  const unsigned set_c = watch.add_config(config_c, "C");
  watch.program_and_enable(config_a);
  const unsigned lines = total_lines(config_a);
  watch.start_display(kLineCycles, lines, 2000);
  const uint64_t frame_cycles = uint64_t(lines) * kLineCycles;
  watch.send_pose(step_pose(6, 0xa00), 0);

  // Latency probe: a pose accepted in the first cycle of band 1's window is latched only if
  // the engine takes the start line in the second
  const DisplayTiming& display = harness.display;
  const EngineWindow band_1 = display.engine_window(
      display.next_line_time(0) + atw::band_start_line(config_a, 1) * display.line_period());
  harness.check(band_1.last == band_1.first + 1, "scenario: crossing window not two cycles wide");
  const unsigned probe = watch.send_pose(step_pose(8, 0xa01), band_1.first - 1);
  auto vsync_cycle = [&](unsigned extra) {
    return display.engine_window(display.next_line_time(0)).first + extra;
  };

  // Calibration in frame 1: reads complete at once, a valid commit of A takes w wait states
  wait_retired(harness, watch, 2, 2 * frame_cycles);
  harness.check(watch.accepted(probe) == band_1.first,
                "scenario: probe pose accepted at " + std::to_string(watch.accepted(probe)) +
                    ", wanted " + std::to_string(band_1.first));
  const unsigned extra = watch.retired()[1].candidate == int(probe) ? 1 : 0;
  std::printf("crossing: engine takes an event %u cycle(s) after the start of its window\n",
              extra);
  harness.check(wait_states(harness, false, ATW_REG_ID, 0) == 0, "ID read took wait states");
  unsigned waits = wait_states(harness, true, ATW_REG_COMMIT, ATW_COMMIT_GO_MASK);
  unsigned again = wait_states(harness, true, ATW_REG_COMMIT, ATW_COMMIT_GO_MASK);
  std::printf("valid COMMIT: %u and %u wait states\n", waits, again);
  harness.check(waits == again && waits <= 8, "COMMIT wait states vary or exceed 8");

  // Frame 2: B completes in the vsync 3 cycle
  wait_retired(harness, watch, 4, 2 * frame_cycles);
  watch.write_shadow(config_b);
  const uint64_t vsync_3 = vsync_cycle(extra);
  wait_until(harness, vsync_3 - 2 - waits);
  ApbResult result;
  wait_states(harness, true, ATW_REG_COMMIT, ATW_COMMIT_GO_MASK, &result);
  harness.check(result.cycle == vsync_3, "scenario: COMMIT of B completed at " +
                                             std::to_string(result.cycle) + ", vsync at " +
                                             std::to_string(vsync_3));
  harness.step(4);
  uint32_t status = watch.read(ATW_REG_STATUS);
  harness.check(!(status & ATW_STATUS_SET_DUE_MASK), "B due at the vsync its COMMIT completed in");
  watch.expect_commit(ATW_COMMIT_PENDING, 0, 0, "in frame 3");

  // Frame 4: C completes in the cycle before vsync 5
  wait_retired(harness, watch, 8, 3 * frame_cycles);
  watch.write_shadow(config_c);
  const uint64_t vsync_5 = vsync_cycle(extra);
  wait_until(harness, vsync_5 - 3 - waits);
  wait_states(harness, true, ATW_REG_COMMIT, ATW_COMMIT_GO_MASK, &result);
  harness.check(result.cycle + 1 == vsync_5, "scenario: COMMIT of C completed at " +
                                                 std::to_string(result.cycle) + ", vsync at " +
                                                 std::to_string(vsync_5));
  wait_retired(harness, watch, 10, 2 * frame_cycles);
  watch.finish_quiet();

  for (size_t k = 0; k < 6; ++k)
    watch.expect_config(k, set_a, "frames 1 to 3 (B completed in the vsync 3 cycle)");
  for (size_t k = 6; k < 8; ++k) watch.expect_config(k, set_b, "frame 4, one vsync after B");
  for (size_t k = 8; k < 10; ++k)
    watch.expect_config(k, set_c, "frame 5 (C completed the cycle before vsync 5)");
}

// RE-ARM AFTER A CHANGE
// Band 0 may start at line 0, so its first record read follows vsync by the re-arm time plus
// the issue latency, which band 1 of the same frame shows (its start line fixes its latch).
// With the display clock locked to clk, vsync and line take the same time through the
// crossing, which cancels out.
ATW_TEST(rearm_64, harness) {
  harness.lock_display_clock();
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  LayoutSettings layout = commit_layout();
  layout.active_start = 24;
  atw::Config config_a = watch.make_config(layout);
  layout.out_width = 96;
  atw::Config config_r = watch.make_config(layout);
  atw::Config config_i = config_r;
  for (unsigned e = 0; e < 2; ++e) {
    config_i.eye[e].a[0] += 40 << 16;
    config_i.eye[e].a[4] += 40 << 16;
    config_i.eye[e].a[2] += 5 << 16;
  }
  atw::Config config_d = config_i;
  watch.relocate(config_d);
  std::vector<unsigned> sets{
      watch.add_config(config_a, "A"), watch.add_config(config_r, "A at 96 wide"),
      watch.add_config(config_i, "new intrinsics"), watch.add_config(config_d, "new addresses")};
  const std::vector<const char*> changes{"first frame", "resolution", "intrinsics",
                                         "buffer addresses", "none"};
  const std::vector<atw::Config*> frames{&config_a, &config_r, &config_i, &config_d, &config_d};
  const std::vector<unsigned> frame_sets{sets[0], sets[1], sets[2], sets[3], sets[3]};

  watch.program_and_enable(config_a);
  const unsigned lines = total_lines(config_a);
  const unsigned line_cycles = 250;
  watch.start_display(line_cycles, lines, 2000);
  const uint64_t frame_cycles = uint64_t(lines) * line_cycles;
  watch.send_pose(step_pose(7, 0xb00), 0);

  for (size_t f = 1; f < frames.size(); ++f) {
    harness.wait_for([&] { return watch.starts().size() >= 2 * f; }, 2 * frame_cycles,
                     "band 1 of frame " + std::to_string(f));
    harness.check(watch.frames() == f,
                  "scenario: commit for frame " + std::to_string(f + 1) + " after its vsync");
    if (frames[f] != frames[f - 1]) {
      watch.write_shadow(*frames[f]);
      watch.commit();
    }
  }
  wait_retired(harness, watch, 2 * frames.size(), 3 * frame_cycles);
  watch.finish_quiet();
  watch.expect_register(ATW_REG_BANDS_DROPPED, 0, "BANDS_DROPPED");
  uint32_t raw = watch.read(ATW_REG_IRQ_RAW);
  harness.check(!(raw & ATW_IRQ_OVERRUN), "OVERRUN raised in back-to-back frames");

  std::printf("frame  change            vsync  band 0 AR  band 1 issue  re-arm\n");
  unsigned worst = 0;
  for (size_t f = 0; f < frames.size(); ++f) {
    watch.expect_config(2 * f, frame_sets[f], std::string("change: ") + changes[f]);
    watch.expect_config(2 * f + 1, frame_sets[f], std::string("change: ") + changes[f]);
    const FrameWatch::Retired& band0 = watch.retired()[2 * f];
    const FrameWatch::Retired& band1 = watch.retired()[2 * f + 1];
    harness.check(band0.start.epoch == f + 1 && band1.start.epoch == f + 1,
                  "frame " + std::to_string(f + 1) + " bands started in another frame");
    uint64_t vsync = watch.vsync_cycle(f + 1);
    uint64_t latch_1 = vsync + uint64_t(atw::band_start_line(*frames[f], 1)) * line_cycles;
    harness.check(band0.done_cycle < latch_1, "scenario: band 0 still running at band 1's line");
    harness.check(band1.start.cycle >= latch_1, "band 1 read records before its start line");
    uint64_t issue = band1.start.cycle - latch_1;
    uint64_t rearm = band0.start.cycle - vsync - issue;
    std::printf("%5zu  %-16s  %6llu  %9llu  %12llu  %6llu\n", f + 1, changes[f],
                (unsigned long long)vsync, (unsigned long long)band0.start.cycle,
                (unsigned long long)issue, (unsigned long long)rearm);
    if (f > 0 && f < 4) worst = std::max(worst, unsigned(rearm));
  }
  std::printf("re-arm after a committed change: %u cycles (limit 64)\n", worst);
  harness.check(worst <= 64, "re-arm took " + std::to_string(worst) + " cycles");
}

// OVERRUN
// A is 256x128 with 62-line frames, so band 1 is in flight at vsync 2 and bands 2 and 3 cannot
// start (line 64 is never reached). B (64x32, one band) is pending then and may apply only once
// band 1 retires.
namespace {

struct OverrunScene {
  atw::Config config_a;
  atw::Config config_b;
  unsigned set_a = 0;
  unsigned set_b = 0;
  uint64_t vsync_2 = 0;
};

OverrunScene start_overrun(Harness& harness, FrameWatch& watch) {
  OverrunScene scene;
  LayoutSettings layout = commit_layout();
  layout.out_width = 256;
  layout.out_height = 128;
  layout.src_width = 448;
  layout.active_start = 8;
  layout.band_lead = 8;
  scene.config_a = watch.make_config(layout);
  layout.out_width = 64;
  layout.out_height = 32;
  layout.display_shift_x = 5.0;
  scene.config_b = watch.make_config(layout);
  scene.set_a = watch.add_config(scene.config_a, "A");
  scene.set_b = watch.add_config(scene.config_b, "B");
  watch.program_and_enable(scene.config_a);
  watch.start_display(200, 62, 2000);
  watch.send_pose(step_pose(8, 0xc00), 0);

  harness.wait_for([&] { return watch.starts().size() >= 1; }, 30000, "band 0");
  watch.write_shadow(scene.config_b);
  watch.commit();
  // Last cycle in which the crossing may deliver vsync 2
  scene.vsync_2 = harness.display.engine_window(harness.display.next_line_time(0)).last;
  harness.apb.write(ATW_REG_IRQ_RAW, ATW_IRQ_ALL);
  wait_until(harness, scene.vsync_2 + 1);
  harness.check(watch.starts().size() == 2 && watch.in_flight() == 1 && watch.retired().size() == 1,
                "scenario: at vsync 2, " + std::to_string(watch.starts().size()) +
                    " bands started and " + std::to_string(watch.in_flight()) + " in flight");
  return scene;
}

}  // namespace

ATW_TEST(overrun, harness) {
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  OverrunScene scene = start_overrun(harness, watch);

  // While band 1 runs, B stays due and no band starts
  unsigned polls = 0;
  while (watch.retired().size() < 2) {
    uint32_t status = watch.read(ATW_REG_STATUS);
    if (watch.retired().size() >= 2) break;
    harness.check(status & ATW_STATUS_SET_DUE_MASK, "SET_DUE clear while band 1 of frame 1 runs");
    harness.check(watch.starts().size() == 2, "a band started while B was due");
    ++polls;
    harness.step(200);
  }
  watch.expect_register(ATW_REG_BANDS_DROPPED, 2, "BANDS_DROPPED after vsync 2");
  uint32_t raw = watch.read(ATW_REG_IRQ_RAW);
  harness.check(raw & ATW_IRQ_OVERRUN, "OVERRUN not raised, IRQ_RAW " + hex32(raw));

  wait_retired(harness, watch, 4, 40000);
  watch.expect_register(ATW_REG_BANDS_DROPPED, 2, "BANDS_DROPPED at the end");
  watch.finish_quiet();

  const FrameWatch::Retired& old_band = watch.retired()[1];
  const FrameWatch::Retired& new_band = watch.retired()[2];
  std::printf(
      "band 1 of frame 1 done %llu (line %u of frame %llu), %u status polls; band 0 of "
      "frame 2 first record read %llu (+%llu)\n",
      (unsigned long long)old_band.done_cycle, old_band.done_line,
      (unsigned long long)old_band.done_epoch, polls, (unsigned long long)new_band.start.cycle,
      (unsigned long long)(new_band.start.cycle - old_band.done_cycle));
  harness.check(old_band.status & BAND_LATE, "band retired after vsync not flagged late");
  harness.check(new_band.start.cycle > old_band.done_cycle,
                "frame 2 started before the old band retired");
  watch.expect_config(0, scene.set_a, "frame 1");
  watch.expect_config(1, scene.set_a, "frame 1");
  watch.expect_config(2, scene.set_b, "frame 2 after the delayed switch");
  watch.expect_config(3, scene.set_b, "frame 3");
}

// DELAYED SWITCH
// As the overrun case, and C is committed while B is due: frame 2 runs B, frame 3 runs C.
ATW_TEST(commit_delayed_switch, harness) {
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  OverrunScene scene = start_overrun(harness, watch);
  atw::Config config_c = variant(watch, scene.config_b, -5.0);
  const unsigned set_c = watch.add_config(config_c, "C");

  harness.step(100);
  uint32_t status = watch.read(ATW_REG_STATUS);
  harness.check(status & ATW_STATUS_SET_DUE_MASK, "B not due after vsync 2 with band 1 in flight");
  write_difference(harness, scene.config_b, config_c);
  watch.commit();
  harness.check(watch.retired().size() == 1, "scenario: band 1 retired before C was committed");
  watch.expect_commit(ATW_COMMIT_PENDING, 0, 0, "after C while B is due");

  wait_retired(harness, watch, 3, 40000);
  harness.check(watch.frames() == 2, "scenario: frame 2 band 0 retired after vsync 3");
  watch.expect_commit(ATW_COMMIT_PENDING, 0, 0, "with B active and C pending");
  wait_retired(harness, watch, 4, 40000);
  watch.expect_commit(ATW_COMMIT_APPLIED, 0, 0, "once C is active");
  watch.finish_quiet();

  watch.expect_config(1, scene.set_a, "band in flight at vsync 2");
  watch.expect_config(2, scene.set_b, "frame 2 runs the set due at vsync 2");
  watch.expect_config(3, set_c, "C committed while B was due applies at vsync 3");
}

// ENABLE AFTER ABORT
// Abort while band 1 of four runs, commit B and set ENABLE before band 2's start line. Nothing
// may start before vsync 2, and the abort forgot the pose, so frame 2 band 0 is identity and
// stale.
ATW_TEST(enable_after_abort, harness) {
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  LayoutSettings layout = commit_layout();
  layout.out_height = 128;
  atw::Config config_a = watch.make_config(layout);
  atw::Config config_b = variant(watch, config_a, 6.0);
  const unsigned set_a = watch.add_config(config_a, "A");
  const unsigned set_b = watch.add_config(config_b, "B");
  watch.program_and_enable(config_a);
  const unsigned lines = total_lines(config_a);
  watch.start_display(kLineCycles, lines, 2000);
  const uint64_t vsync_1 = watch.next_vsync();
  const unsigned first = watch.send_pose(step_pose(1, 0xd00), 0);

  harness.wait_for([&] { return watch.starts().size() >= 2; }, 20000, "band 1");
  harness.step(300);
  harness.check(watch.in_flight() == 1 && watch.retired().size() == 1,
                "scenario: band 1 not alone in flight at the abort");
  harness.apb.write(ATW_REG_IRQ_RAW, ATW_IRQ_ALL);
  harness.apb.write(ATW_REG_CTRL, ATW_CTRL_ENABLE_MASK | ATW_CTRL_ABORT_MASK);
  harness.wait_for(
      [&] { return (harness.apb.read(ATW_REG_STATUS) & ATW_STATUS_ABORT_DONE_MASK) != 0; }, 20000,
      "ABORT_DONE");
  uint32_t status = watch.read(ATW_REG_STATUS);
  harness.check(
      status_field(status, ATW_STATUS_STATE_MASK, ATW_STATUS_STATE_SHIFT) == ATW_STATE_IDLE &&
          !(status & ATW_STATUS_ARMED_MASK),
      "STATUS after the abort reads " + hex32(status));
  watch.expect_register(ATW_REG_CTRL, 0, "CTRL after the abort");
  harness.check(harness.memory.idle(), "AXI traffic outstanding after ABORT_DONE");
  uint32_t raw = watch.read(ATW_REG_IRQ_RAW);
  harness.check(raw & ATW_IRQ_ABORT_DONE, "ABORT_DONE not raised in IRQ_RAW");
  watch.drop_in_flight();
  watch.flush_poses();

  watch.write_shadow(config_b);
  watch.commit();
  const uint64_t band_2_line = vsync_1 + uint64_t(atw::band_start_line(config_a, 2)) * kLineCycles;
  harness.check(harness.cycle() < band_2_line, "scenario: ENABLE set after band 2's start line");
  harness.apb.write(ATW_REG_CTRL, ATW_CTRL_ENABLE_MASK);
  status = watch.read(ATW_REG_STATUS);
  harness.check(!(status & ATW_STATUS_ABORT_DONE_MASK), "ABORT_DONE still set after ENABLE");
  const size_t dones = harness.bands().size();

  // No band of frame 1 may start once ENABLE is back, up to the first cycle in which the
  // crossing may deliver vsync 2
  const uint64_t vsync_2 = harness.display.engine_window(harness.display.next_line_time(0)).first;
  wait_until(harness, vsync_2);
  harness.check(watch.starts().size() == 2, "a band started in the aborted frame");
  harness.check(harness.bands().size() == dones, "the aborted band reported done");

  harness.wait_for([&] { return watch.starts().size() >= 3; }, 20000, "frame 2 band 0");
  unsigned second = watch.send_pose(step_pose(2, 0xd01), 0);
  wait_retired(harness, watch, 5, 40000);
  watch.finish_quiet();
  watch.expect_register(ATW_REG_BANDS_DROPPED, 0, "BANDS_DROPPED after an abort");

  watch.expect_config(0, set_a, "frame 1 before the abort");
  watch.expect_pose(0, int(first), "frame 1");
  for (size_t k = 1; k < 5; ++k) watch.expect_config(k, set_b, "frame 2 after the abort");
  watch.expect_pose(1, -1, "the abort forgets the newest pose");
  harness.check(watch.retired()[1].status & BAND_STALE, "band 0 after the abort not stale");
  watch.expect_pose(2, int(second), "first pose after the abort");
}
