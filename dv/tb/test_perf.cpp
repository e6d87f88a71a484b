#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "scene.h"

namespace {

constexpr double kTargetPixelsPerClock = 1.2;

// Rows 512 to 543 of a 1080-line display (band 16), so the band sees the middle of the view
SceneSettings full_band_settings() {
  SceneSettings settings;
  settings.out_width = 1920;
  settings.out_height = 32;
  settings.display_cy = 540.0 - 512.0;
  settings.src_width = 2048;
  settings.src_height = 1280;
  settings.active_start = 32;
  settings.band_lead = 32;
  settings.cycles_per_line = 4198;
  settings.total_lines = 1125;
  return settings;
}

// Corners of the target pose range: 10 degrees of yaw and pitch, 5 of roll, 20 mm
std::vector<Pose> target_poses() {
  std::vector<Pose> poses;
  const double signs[][3] = {{1, 1, 1}, {-1, -1, -1}, {1, -1, 1}, {-1, 1, -1}};
  for (unsigned k = 0; k < 4; ++k) {
    PoseAngles angles;
    angles.yaw = 10.0 * signs[k][0];
    angles.pitch = 10.0 * signs[k][1];
    angles.roll = 5.0 * signs[k][2];
    angles.tx = 16.0 * signs[k][0];
    angles.ty = 9.0 * signs[k][1];
    angles.tz = 7.5 * signs[k][2];
    poses.push_back(make_pose(angles, 0x100 + k));
  }
  return poses;
}

}  // namespace

// THROUGHPUT
// The band's start is its first plane-record read, the earliest sign of its latch at the
// ports, so the figure slightly understates the engine.
ATW_TEST(throughput, harness) {
  target_backpressure(harness.memory);
  Scene scene(harness, full_band_settings());
  std::vector<Pose> poses{target_poses()[0]};
  scene.load();
  scene.program();
  scene.start_display(2000);
  scene.run(poses, 1, 600000);
  scene.finish();

  const Scene::BandRecord& band = scene.done().front();
  const uint64_t pixels = 2ull * scene.config().out_width * 32;
  const uint64_t cycles = band.done_cycle - band.start_cycle;
  const double rate = double(pixels) / double(cycles);
  std::printf("throughput: %.3f pixels per clock (%llu pixels in %llu cycles, target %.1f)\n",
              rate, (unsigned long long)pixels, (unsigned long long)cycles,
              kTargetPixelsPerClock);
  harness.check(rate >= kTargetPixelsPerClock,
                "throughput " + std::to_string(rate) + " pixels per clock is below the target");
}

// ACCURACY
// Ramp images over the target pose range, one pose per band. The case folder goes to the
// SciPy comparison, which the test rule runs after the simulation.
ATW_TEST(accuracy, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  SceneSettings settings;
  settings.out_width = 512;
  settings.out_height = 128;
  settings.src_width = 768;
  settings.src_height = 384;
  settings.texture = Texture::kRamp;
  settings.active_start = 40;
  settings.band_lead = 32;
  settings.cycles_per_line = 1200;
  Scene scene(harness, settings);
  std::vector<Pose> poses = target_poses();
  scene.load();
  scene.program();
  scene.start_display(2000);
  scene.run(poses, 4, 1000000);
  scene.finish();

  std::string folder = harness.plusarg("case");
  harness.check(!folder.empty(), "no +case folder given for the SciPy comparison");
  scene.dump_case(folder);
  std::printf("case folder %s written\n", folder.c_str());
}
