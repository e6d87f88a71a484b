#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "harness.h"
#include "scene.h"

namespace {

// Poses within the given angles (degrees) and translation (millimetres) of the origin
std::vector<Pose> random_poses(uint64_t seed, unsigned count, double angle, double roll,
                               double translation) {
  std::mt19937_64 rng(seed ^ 0x706f7365ull);
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  std::vector<Pose> poses;
  for (unsigned k = 0; k < count; ++k) {
    PoseAngles angles;
    angles.yaw = angle * unit(rng);
    angles.pitch = angle * unit(rng);
    angles.roll = roll * unit(rng);
    angles.tx = translation * unit(rng);
    angles.ty = translation * unit(rng);
    angles.tz = translation * unit(rng);
    poses.push_back(make_pose(angles, 0x1000u + k));
  }
  return poses;
}

SceneSettings small_settings() {
  SceneSettings settings;
  settings.out_width = 256;
  settings.out_height = 64;
  settings.src_width = 384;
  settings.src_height = 160;
  settings.eye_offset_x = 6.0;
  settings.active_start = 40;
  settings.band_lead = 32;
  settings.cycles_per_line = 600;
  return settings;
}

unsigned count_descriptors(const Scene& scene, const Pose& pose, unsigned band,
                           bool (*match)(const atw::Descriptor&)) {
  unsigned count = 0;
  atw::BandResult model = scene.render(pose, band);
  for (const atw::Descriptor& d : model.descriptors()) count += match(d);
  return count;
}

void run_frames(Harness& harness, Scene& scene, const std::vector<Pose>& poses, unsigned count,
                uint64_t limit) {
  scene.load();
  scene.program();
  scene.start_display(2000);
  scene.run(poses, count, limit);
  scene.finish();
}

}  // namespace

// SMALL FRAMES

ATW_TEST(frame_small, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  Scene scene(harness, small_settings());
  std::vector<Pose> poses = random_poses(harness.options().seed, 4, 3.0, 2.0, 5.0);
  run_frames(harness, scene, poses, 4, 400000);
}

// Band 0 runs with no pose at all, and a short stale limit flags every later band
ATW_TEST(frame_stale, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  SceneSettings settings = small_settings();
  settings.stale_limit = 100;
  Scene scene(harness, settings);
  std::vector<Pose> poses = random_poses(harness.options().seed, 4, 3.0, 2.0, 5.0);
  scene.load();
  scene.program();
  scene.start_display(2000);
  scene.run(poses, 4, 400000, false);
  for (const auto& record : scene.done())
    harness.check(record.expected_status & BAND_STALE, "scenario left a band fresh");
  scene.finish();
}

// A lead of 4 lines leaves each band far less time than it needs, so every band is late
ATW_TEST(frame_late, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  SceneSettings settings = small_settings();
  settings.band_lead = 4;
  Scene scene(harness, settings);
  std::vector<Pose> poses = random_poses(harness.options().seed, 4, 3.0, 2.0, 5.0);
  run_frames(harness, scene, poses, 4, 400000);
  for (const auto& record : scene.done())
    harness.check(record.expected_status & BAND_LATE, "scenario left a band on time");
}

// FULL WIDTH

ATW_TEST(frame_1080_band, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  SceneSettings settings;
  settings.out_width = 1920;
  settings.out_height = 1080;
  settings.src_width = 2048;
  settings.src_height = 1280;
  settings.active_start = 32;
  settings.band_lead = 32;
  settings.cycles_per_line = 4198;
  settings.total_lines = 1125;
  Scene scene(harness, settings);
  std::vector<Pose> poses = random_poses(harness.options().seed, 2, 6.0, 3.0, 10.0);

  // ENABLE is cleared once band 1 has started, so the rest of the frame is never armed
  scene.disable_after_start(2);
  run_frames(harness, scene, poses, 2, 1200000);
}

// SPLITS

ATW_TEST(split_16, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  SceneSettings settings = small_settings();
  settings.render_focal = 2000.0;
  settings.src_width = 640;
  settings.src_height = 224;
  Scene scene(harness, settings);
  std::vector<Pose> poses = random_poses(harness.options().seed, 2, 1.0, 1.0, 2.0);
  scene.load();
  unsigned split = count_descriptors(scene, poses[0], 0, [](const atw::Descriptor& d) {
    return d.size == atw::kSize16;
  });
  harness.check(split > 0, "model shows no 16x16 sub-tile, so the scene does not split");
  std::printf("band 0: %u 16x16 sub-tiles\n", split);
  scene.program();
  scene.start_display(2000);
  scene.run(poses, 2, 600000);
  scene.finish();
}

ATW_TEST(split_8, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  SceneSettings settings = small_settings();
  settings.render_focal = 4000.0;
  settings.src_width = 1152;
  settings.src_height = 384;
  settings.cycles_per_line = 3000;
  Scene scene(harness, settings);
  std::vector<Pose> poses = random_poses(harness.options().seed, 2, 0.5, 0.5, 1.0);
  scene.load();
  unsigned split = count_descriptors(scene, poses[0], 0, [](const atw::Descriptor& d) {
    return d.size == atw::kSize8;
  });
  harness.check(split > 0, "model shows no 8x8 sub-tile, so the scene does not split to 8x8");
  std::printf("band 0: %u 8x8 sub-tiles\n", split);
  scene.program();
  scene.start_display(2000);
  scene.run(poses, 2, 1500000);
  scene.finish();
}

// GEOMETRY AT THE EDGES

ATW_TEST(transparent, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  SceneSettings settings = small_settings();
  settings.src_width = 320;
  settings.src_height = 96;
  Scene scene(harness, settings);
  PoseAngles angles;
  angles.yaw = 9.0;
  angles.pitch = 1.5;
  std::vector<Pose> poses{make_pose(angles, 1), make_pose(angles, 2)};
  scene.load();
  for (unsigned band = 0; band < 2; ++band) {
    unsigned clear = 0, drawn = 0;
    atw::BandResult model = scene.render(poses[band], band);
    for (const atw::Descriptor& d : model.descriptors())
      (d.transparent && d.size == atw::kSize32 ? clear : drawn)++;
    harness.check(clear > 0 && drawn > 0, "model shows no mix of transparent and drawn tiles");
    std::printf("band %u: %u transparent tiles\n", band, clear);
  }
  scene.program();
  scene.start_display(2000);
  scene.run(poses, 2, 400000);
  scene.finish();
}

// The display camera sits 1 m behind the render camera and a wall 0.1 m to its right
// crosses the render camera's focal plane inside the output, so w changes sign there.
ATW_TEST(w_crossing, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  SceneSettings settings = small_settings();
  settings.random_planes = false;
  settings.plane = make_plane(1.0, 0.0, 0.0, 0.1);
  Scene scene(harness, settings);
  PoseAngles angles;
  angles.tz = 1000.0;
  std::vector<Pose> poses{make_pose(angles, 1), make_pose(angles, 2)};
  scene.load();
  unsigned mixed = 0;
  for (unsigned band = 0; band < 2; ++band) {
    atw::BandResult model = scene.render(poses[band], band);
    for (const atw::TileSetup& tile : model.eye[0].tiles)
      for (const atw::Cell& cell : tile.cells)
        mixed += !cell.off_frame && cell.front_corners > 0 && cell.front_corners < 4;
  }
  harness.check(mixed > 0, "model shows no cell whose corners straddle w = 0");
  std::printf("%u cells straddle w = 0\n", mixed);
  scene.program();
  scene.start_display(2000);
  scene.run(poses, 2, 400000);
  scene.finish();
}

// 45 tiles per row, records padded to 48, and a last band of 24 lines
ATW_TEST(edge_1440, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  SceneSettings settings;
  settings.out_width = 1440;
  settings.out_height = 56;
  settings.src_width = 1600;
  settings.src_height = 192;
  settings.active_start = 40;
  settings.band_lead = 32;
  settings.cycles_per_line = 4000;
  Scene scene(harness, settings);
  harness.check(scene.tiles() == 45 && scene.bands() == 2, "scene geometry");
  std::vector<Pose> poses = random_poses(harness.options().seed, 2, 3.0, 2.0, 5.0);
  run_frames(harness, scene, poses, 2, 800000);
}
