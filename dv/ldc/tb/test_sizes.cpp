#include <algorithm>
#include <string>
#include <vector>

#include "harness.h"
#include "ldc_mesh.h"
#include "ldc_model.h"
#include "scenario.h"

namespace {

constexpr uint64_t kHigh = kAxiAddrWidth > 38 ? 0x20'0000'0000ull : 0;

struct Sizes {
  unsigned src_width, src_height;
  unsigned out_width, out_height;
  unsigned spacing;
};

// Outputs of one pixel, one line and one column, and a one-texel source
const Sizes kFrames[] = {
    {1, 1, 1, 1, 16},   {1, 1, 3, 2, 16},    {20, 12, 17, 1, 16},
    {20, 12, 1, 17, 32}, {3, 2, 2, 2, 64},   {40, 1, 33, 2, 16},
};

}  // namespace

// SMALLEST SIZES
// One frame per set, each set committed while the frame before it runs. Odd frames take a
// random mesh, so that their channels leave the source as well as land on it.

LDC_TEST(tiny_sizes, harness) {
  const uint32_t seed = uint32_t(harness.options().seed);
  const unsigned count = sizeof kFrames / sizeof kFrames[0];

  std::vector<LdcConfig> configs;
  uint64_t frame_cycles = 0;
  for (unsigned k = 0; k < count; ++k) {
    const Sizes& sizes = kFrames[k];
    LdcConfig config =
        make_config(sizes.src_width, sizes.src_height, sizes.out_width, sizes.out_height,
                    sizes.spacing, kHigh + 0x0100'0000 + k * 0x10'0000,
                    kHigh + 0x0800'0000 + k * 0x10'0000);
    load_source(harness, config,
                ldc_source_random(sizes.src_width, sizes.src_height, seed + k));
    load_mesh(harness, config,
              (k % 2) ? ldc_mesh_random(config, seed + k, 3 * 256, 2 * 256)
                      : ldc_mesh_identity(config));
    harness.display.expect_frame(sizes.out_width, sizes.out_height);
    frame_cycles = std::max(frame_cycles, generous_frame_cycles(config));
    configs.push_back(config);
  }

  commit_set(harness, configs[0]);
  enable(harness);
  run_fast_display(harness, frame_cycles);
  const uint64_t frame_clk = frame_cycles * kFastDisplayPeriod / kClockPeriod;
  harness.set_watchdog(harness.cycle() + (count + 2) * frame_clk);

  // Set k is committed once frame k - 1 has begun, so it applies at vsync k + 1
  const Display& display = harness.display;
  for (unsigned k = 1; k < count; ++k) {
    harness.wait_for([&] { return display.vsyncs() >= k; }, 2 * frame_clk,
                     "vsync " + std::to_string(k));
    harness.step(50);
    harness.check(display.vsyncs() == k, "vsync " + std::to_string(k + 1) +
                                             " came before set " + std::to_string(k) +
                                             " was committed");
    commit_set(harness, configs[k]);
  }

  wait_frames(harness, count, (count + 1) * frame_clk);
  for (unsigned k = 0; k < count; ++k) {
    harness.check(display.frames()[k].vsyncs == k + 1,
                  "frame " + std::to_string(k) + " began after vsync " +
                      std::to_string(display.frames()[k].vsyncs));
    check_frame(harness, k, configs[k]);
  }
  uint32_t done = harness.apb.read(ATW_LDC_REG_FRAMES_DONE);
  harness.check(done >= count, "FRAMES_DONE reads " + std::to_string(done) + " after " +
                                   std::to_string(count) + " frames");
}

// LARGEST SIZES
// The widest output takes 129 mesh points a row and the tallest 129 mesh rows, the most the
// mesh ring and its row count hold at spacing 16.

LDC_TEST(largest_sizes, harness) {
  const uint32_t seed = uint32_t(harness.options().seed);
  const Sizes frames[] = {{2048, 8, 2048, 8, 16}, {24, 2048, 24, 2048, 16}};

  std::vector<LdcConfig> configs;
  uint64_t frame_cycles = 0;
  for (unsigned k = 0; k < 2; ++k) {
    const Sizes& sizes = frames[k];
    LdcConfig config =
        make_config(sizes.src_width, sizes.src_height, sizes.out_width, sizes.out_height,
                    sizes.spacing, kHigh + 0x0100'0000 + k * 0x100'0000,
                    kHigh + 0x0800'0000 + k * 0x10'0000);
    load_source(harness, config,
                ldc_source_random(sizes.src_width, sizes.src_height, seed + k));
    load_mesh(harness, config, ldc_mesh_random(config, seed + k, 2 * 256, 2 * 256));
    harness.display.expect_frame(sizes.out_width, sizes.out_height);
    frame_cycles = std::max(frame_cycles, generous_frame_cycles(config));
    configs.push_back(config);
  }

  commit_set(harness, configs[0]);
  enable(harness);
  run_fast_display(harness, frame_cycles);
  const uint64_t frame_clk = frame_cycles * kFastDisplayPeriod / kClockPeriod;
  harness.set_watchdog(harness.cycle() + 4 * frame_clk);

  const Display& display = harness.display;
  harness.wait_for([&] { return display.vsyncs() >= 1; }, 2 * frame_clk, "vsync 1");
  harness.step(50);
  commit_set(harness, configs[1]);

  wait_frames(harness, 2, 3 * frame_clk);
  for (unsigned k = 0; k < 2; ++k) {
    harness.check(display.frames()[k].vsyncs == k + 1,
                  "frame " + std::to_string(k) + " began after vsync " +
                      std::to_string(display.frames()[k].vsyncs));
    check_frame(harness, k, configs[k]);
  }
}
