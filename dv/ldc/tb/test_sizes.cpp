#include <algorithm>
#include <functional>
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

using MeshOf = std::function<std::vector<LdcMeshPoint>(const LdcConfig&, unsigned frame)>;

// One frame per set, each set committed once the frame before it has begun, so set k applies
// at vsync k + 1. Every frame is checked against the model under its own set.
void run_sequence(Harness& harness, const std::vector<Sizes>& frames, const MeshOf& mesh_of) {
  const uint32_t seed = uint32_t(harness.options().seed);
  const unsigned count = unsigned(frames.size());

  std::vector<LdcConfig> configs;
  uint64_t frame_cycles = 0;
  for (unsigned k = 0; k < count; ++k) {
    const Sizes& sizes = frames[k];
    LdcConfig config =
        make_config(sizes.src_width, sizes.src_height, sizes.out_width, sizes.out_height,
                    sizes.spacing, kHigh + 0x0100'0000 + k * 0x100'0000,
                    kHigh + 0x0800'0000 + k * 0x10'0000);
    load_source(harness, config,
                ldc_source_random(sizes.src_width, sizes.src_height, seed + k));
    load_mesh(harness, config, mesh_of(config, k));
    harness.display.expect_frame(sizes.out_width, sizes.out_height);
    frame_cycles = std::max(frame_cycles, generous_frame_cycles(config));
    configs.push_back(config);
  }

  commit_set(harness, configs[0]);
  enable(harness);
  run_fast_display(harness, frame_cycles);
  const uint64_t frame_clk = frame_cycles * kFastDisplayPeriod / kClockPeriod;
  harness.set_watchdog(harness.cycle() + (count + 2) * frame_clk);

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
  uint32_t done = read_register(harness, ATW_LDC_REG_FRAMES_DONE);
  harness.check(done >= count, "FRAMES_DONE reads " + std::to_string(done) + " after " +
                                   std::to_string(count) + " frames");
}

}  // namespace

// SMALLEST SIZES
// Outputs of one pixel, one line and one column, and a one-texel source. Odd frames take a
// random mesh, so that their channels leave the source as well as land on it.

LDC_TEST(tiny_sizes, harness) {
  const uint32_t seed = uint32_t(harness.options().seed);
  run_sequence(harness,
               {{1, 1, 1, 1, 16},
                {1, 1, 3, 2, 16},
                {20, 12, 17, 1, 16},
                {20, 12, 1, 17, 32},
                {3, 2, 2, 2, 64},
                {40, 1, 33, 2, 16}},
               [seed](const LdcConfig& config, unsigned frame) {
                 return (frame % 2) ? ldc_mesh_random(config, seed + frame, 3 * 256, 2 * 256)
                                    : ldc_mesh_identity(config);
               });
}

// LARGEST SIZES
// The widest output takes 129 mesh points a row and the tallest 129 mesh rows, the most the
// mesh ring and its row count hold at spacing 16.

LDC_TEST(largest_sizes, harness) {
  const uint32_t seed = uint32_t(harness.options().seed);
  run_sequence(harness, {{2048, 8, 2048, 8, 16}, {24, 2048, 24, 2048, 16}},
               [seed](const LdcConfig& config, unsigned frame) {
                 return ldc_mesh_random(config, seed + frame, 2 * 256, 2 * 256);
               });
}
