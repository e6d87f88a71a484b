#include <algorithm>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "atw_regs.h"
#include "harness.h"
#include "scene.h"

namespace {

// 128x128 output in four bands, band b may start at line 8 + 32 b
SceneSettings crossing_settings() {
  SceneSettings settings;
  settings.out_width = 128;
  settings.out_height = 128;
  settings.src_width = 256;
  settings.src_height = 192;
  settings.active_start = 40;
  settings.band_lead = 32;
  settings.cycles_per_line = 600;
  return settings;
}

std::vector<Pose> crossing_poses(uint64_t seed, unsigned count) {
  std::mt19937_64 rng(seed ^ 0x6469737001ull);
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  std::vector<Pose> poses;
  for (unsigned k = 0; k < count; ++k) {
    PoseAngles angles;
    angles.yaw = 2.0 * unit(rng);
    angles.pitch = 2.0 * unit(rng);
    angles.roll = 1.0 * unit(rng);
    angles.tz = 4.0 * unit(rng);
    poses.push_back(make_pose(angles, 0x2000u + k));
  }
  return poses;
}

// Cycles in which the engine may take the start line of a band, frames counting from 1
EngineWindow start_window(const Harness& harness, const Scene& scene, uint64_t frame,
                          unsigned band) {
  unsigned line = atw::band_start_line(scene.config(), band);
  EngineWindow window = harness.display.engine_window(frame, line);
  if (!line) {
    ++window.first;
    ++window.last;
  }
  return window;
}

// An idle engine reads the first plane record of a band within this many cycles of taking its
// start line, as in the band lead test
constexpr uint64_t kStartAllowance = 64;

// Band starts of scene dones [first, last) against the start lines of their frames, where
// frame_of gives the display frame of a done index
template <typename FrameOf>
void check_starts(Harness& harness, const Scene& scene, size_t first, size_t last,
                  FrameOf frame_of) {
  for (size_t index = first; index < last; ++index) {
    const unsigned band = unsigned(index % scene.bands());
    const uint64_t start = scene.starts().at(index);
    const EngineWindow window = start_window(harness, scene, frame_of(index), band);
    std::printf("band %u of frame %llu: start line %u taken in [%llu, %llu], first record %llu\n",
                band, (unsigned long long)frame_of(index),
                atw::band_start_line(scene.config(), band), (unsigned long long)window.first,
                (unsigned long long)window.last, (unsigned long long)start);
    const std::string name = "band " + std::to_string(band) + " of frame " +
                             std::to_string(frame_of(index));
    harness.check(start >= window.first, name + " started before the engine could see its line");
    harness.check(start < window.last + kStartAllowance,
                  name + " started over " + std::to_string(kStartAllowance) +
                      " cycles after the crossing delivered its line");
  }
}

uint32_t read_register(Harness& harness, uint32_t offset) {
  bool slverr = false;
  uint32_t value = harness.apb.read(offset, &slverr);
  harness.check(!slverr, "PSLVERR reading " + hex32(offset));
  return value;
}

}  // namespace

// UNRELATED CLOCKS
// Two frames with a 148.5 MHz pixel clock (slower than clk), then two with a 1,901 ps one
// (faster). The line lasts the same time in both, and every band is checked against the model.
ATW_TEST(display_unrelated_clocks, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  harness.set_display_clock(kDisplayClockPeriod,
                            harness.options().seed * 977 % kDisplayClockPeriod);
  Scene scene(harness, crossing_settings());
  const unsigned bands = scene.bands();
  std::vector<Pose> poses = crossing_poses(harness.options().seed, 4 * bands);
  scene.load();
  scene.program();
  scene.start_display(2000);

  const std::vector<Pose> slow(poses.begin(), poses.begin() + 2 * bands);
  scene.run(slow, 2 * bands, 400000);
  check_starts(harness, scene, 0, 2 * bands, [&](size_t i) { return i / bands + 1; });
  harness.check(harness.display.frames() == 2,
                "scenario: the third vsync came before the last band of frame 2 was done");
  const unsigned slow_line = harness.display.display_cycles_per_line();

  // Faster clock once the last band of frame 2 is done
  constexpr uint64_t kFastPeriod = 1901;
  harness.set_display_clock(kFastPeriod, harness.options().seed * 389 % kFastPeriod);
  const std::vector<Pose> fast(poses.begin() + 2 * bands, poses.end());
  scene.run(fast, 4 * bands, 400000);
  check_starts(harness, scene, 2 * bands, 4 * bands, [&](size_t i) { return i / bands + 1; });
  std::printf("display lines of %u cycles at %llu ps, then %u at %llu ps\n", slow_line,
              (unsigned long long)kDisplayClockPeriod,
              harness.display.display_cycles_per_line(), (unsigned long long)kFastPeriod);
  scene.finish();
}

// RESET OF ONE DOMAIN
// display_rst_n alone across the start line of band 2 of frame 1: the line event is lost, the
// line after the reset starts the band, and no vsync is made up. Then rst_n alone in mid-frame
// with the display running, after which the first vsync arms a frame again.
ATW_TEST(display_reset_alone, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  Scene scene(harness, crossing_settings());
  const unsigned bands = scene.bands();
  std::vector<Pose> poses = crossing_poses(harness.options().seed, 3 * bands);
  scene.load();
  scene.program();
  scene.start_display(2000);

  // Twenty display cycles around the launch of band 2's start line
  const DisplayTiming& display = harness.display;
  const unsigned line = atw::band_start_line(scene.config(), 2);
  const uint64_t launch = display.next_line_time(0) + line * display.line_period();
  const uint64_t reset_from = display.cycle_of(launch - 10 * display.display_period());
  const uint64_t reset_to = display.cycle_of(launch + 10 * display.display_period());
  harness.check(reset_to - reset_from >= 5, "scenario: display reset shorter than 5 clk cycles");
  harness.add_monitor([&] {
    if (harness.cycle() == reset_from) harness.set_display_reset(true);
    if (harness.cycle() == reset_to) harness.set_display_reset(false);
  });

  const std::vector<Pose> first(poses.begin(), poses.begin() + 2 * bands);
  scene.run(first, 2 * bands, 400000);
  harness.check(harness.cycle() > reset_to, "scenario: display reset after the frames");

  // Band 2 waits for the line after the reset, within the bound behind a busy handshake
  const uint64_t busy = 12 + (10 * display.display_period() + kClockPeriod - 1) / kClockPeriod;
  const uint64_t band_2 = scene.starts().at(2);
  std::printf("display_rst_n in cycles [%llu, %llu), band 2 start line launched in cycle %llu, "
              "first record %llu\n",
              (unsigned long long)reset_from, (unsigned long long)reset_to,
              (unsigned long long)display.cycle_of(launch), (unsigned long long)band_2);
  harness.check(band_2 > reset_to, "band 2 started from a line event lost in display_rst_n");
  harness.check(band_2 <= reset_to + busy + kStartAllowance,
                "band 2 started " + std::to_string(band_2 - reset_to) +
                    " cycles after display_rst_n, over the crossing bound");
  check_starts(harness, scene, 0, 2 * bands, [&](size_t i) {
    return i / bands + 1;
  });
  scene.finish();

  // rst_n alone, half a frame before the next vsync, with lines changing under it
  const uint64_t half_frame = display.frame_period() / 2;
  harness.wait_for([&] { return display.next_line_time(0) - harness.time() < half_frame; },
                   2 * display.cycles_per_frame(), "mid-frame");
  const uint64_t frames_before = display.frames();
  const unsigned reset_cycles =
      unsigned(std::max<uint64_t>(16, (5 * display.display_period()) / kClockPeriod + 2));
  harness.set_reset(true);
  harness.step(reset_cycles);
  harness.set_reset(false);
  harness.check(display.frames() == frames_before, "scenario: vsync during rst_n");

  // The configuration is gone with rst_n, so it is committed again before the vsync
  scene.program();
  harness.check(display.frames() == frames_before, "scenario: vsync before ENABLE");
  scene.align_next_frame();
  const std::vector<Pose> third(poses.begin() + 2 * bands, poses.end());
  scene.run(third, 3 * bands, 400000);
  const uint64_t armed = frames_before + 1;
  check_starts(harness, scene, 2 * bands, 3 * bands, [&](size_t i) {
    return armed + (i - 2 * bands) / bands;
  });

  // Counters restart at rst_n
  harness.apb.write(ATW_REG_CTRL, 0);
  harness.step(2000);
  harness.check(harness.bands().size() == 3 * bands, "band_done after the last expected band");
  harness.check(harness.memory.idle(), "AXI traffic outstanding after the last band");
  uint32_t done = read_register(harness, ATW_REG_BANDS_DONE);
  uint32_t dropped = read_register(harness, ATW_REG_BANDS_DROPPED);
  harness.check(done == bands, "BANDS_DONE reads " + std::to_string(done) + " after rst_n, expected " +
                                   std::to_string(bands));
  harness.check(dropped == 0, "BANDS_DROPPED reads " + std::to_string(dropped) + " after rst_n");
}

// LINE 511 TO 512
// ACTIVE_START 36 and BAND_LEAD 32 put band 16's start line at 516. A line number read as a
// mix of 511 and 512 (1023) would start it at the change to line 512.
ATW_TEST(display_line_511_512, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  SceneSettings settings;
  settings.out_width = 32;
  settings.out_height = 576;
  settings.src_width = 96;
  settings.src_height = 640;
  settings.active_start = 36;
  settings.band_lead = 32;
  settings.cycles_per_line = 150;
  Scene scene(harness, settings);
  const unsigned bands = scene.bands();
  harness.check(atw::band_start_line(scene.config(), 16) == 516,
                "scenario: band 16 does not start at line 516");
  std::vector<Pose> poses = crossing_poses(harness.options().seed, bands);
  scene.load();
  scene.program();
  scene.start_display(2000);
  scene.run(poses, bands, 400000);
  check_starts(harness, scene, 0, bands, [](size_t) { return uint64_t(1); });

  const EngineWindow line_512 = harness.display.engine_window(1, 512);
  const uint64_t band_16 = scene.starts().at(16);
  std::printf("line 512 taken in [%llu, %llu], band 16 first record %llu\n",
              (unsigned long long)line_512.first, (unsigned long long)line_512.last,
              (unsigned long long)band_16);
  scene.finish();
}
