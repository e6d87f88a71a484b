#include <cstdio>
#include <string>
#include <vector>

#include "atw_regs.h"
#include "harness.h"
#include "scene.h"

namespace {

SceneSettings error_settings() {
  SceneSettings settings;
  settings.out_width = 256;
  settings.out_height = 64;
  settings.src_width = 384;
  settings.src_height = 160;
  settings.active_start = 40;
  settings.band_lead = 32;
  settings.cycles_per_line = 600;
  return settings;
}

std::vector<Pose> error_poses() {
  PoseAngles first;
  first.yaw = 2.0;
  first.pitch = -1.5;
  first.roll = 1.0;
  first.tx = 4.0;
  PoseAngles second = first;
  second.yaw = 2.5;
  return {make_pose(first, 0x10), make_pose(second, 0x11)};
}

// Band 0 must see the errors and band 1 must not, so band 1 shows the recovery
void check_error_scenario(Harness& harness, Scene& scene, const std::vector<Pose>& poses,
                          bool read_error) {
  atw::BandResult first = scene.render(poses[0], 0);
  atw::BandResult second = scene.render(poses[1], 1);
  harness.check(first.read_error == read_error, "scenario: model read error in band 0 is " +
                                                    std::to_string(first.read_error));
  harness.check(!second.read_error, "scenario: model shows a read error in band 1");
  for (unsigned e = 0; e < 2; ++e)
    std::printf("model: eye %u band 0 has %u poisoned pixels\n", e, first.eye[e].poisoned_pixels);
}

uint32_t info_band(uint32_t info) {
  return (info & ATW_ERROR_INFO_BAND_MASK) >> ATW_ERROR_INFO_BAND_SHIFT;
}

void run_two_bands(Harness& harness, Scene& scene, const std::vector<Pose>& poses) {
  scene.program();
  scene.start_display(2000);
  scene.run(poses, 2, 400000);
  scene.finish();
}

}  // namespace

// READ ERRORS ON LINES
// Left eye: SLVERR on a whole line in tile 3. Right eye: DECERR on the second 16 bytes of a
// line in the band's last tile, so one beat of the burst fails.
ATW_TEST(read_error_line, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  Scene scene(harness, error_settings());
  std::vector<Pose> poses = error_poses();
  scene.load();

  atw::BandResult clean = scene.render(poses[0], 0);
  const unsigned last = scene.tiles() - 1;
  struct Target {
    unsigned eye, tile;
    uint32_t resp;
    uint64_t offset, bytes;
  };
  const Target targets[] = {{0, 3, AXI_SLVERR, 0, 64}, {1, last, AXI_DECERR, 16, 16}};
  for (const Target& target : targets) {
    const atw::Box& box = clean.eye[target.eye].tiles.at(target.tile).box;
    harness.check(box.valid, "scenario: target tile has an empty box");
    unsigned x = unsigned(box.x0 + box.x1) / 2;
    unsigned y = unsigned(box.y0 + 1 + harness.options().seed % 3);
    uint64_t line = atw::line_of_texel(scene.config().eye[target.eye], x, y);
    harness.memory.add_error(line + target.offset, target.bytes, target.resp, true, false);
    std::printf("eye %u tile %u: %s on line %s (texel %u, %u)\n", target.eye, target.tile,
                target.resp == AXI_SLVERR ? "SLVERR" : "DECERR", hex64(line).c_str(), x, y);
  }
  atw::BandResult poisoned = scene.render(poses[0], 0);
  harness.check(poisoned.eye[0].poisoned_pixels > 0 && poisoned.eye[1].poisoned_pixels > 0,
                "scenario: model poisons no pixel in one of the eyes");
  check_error_scenario(harness, scene, poses, true);

  run_two_bands(harness, scene, poses);
  harness.check(scene.done()[0].status & BAND_READ_ERROR, "band 0 not flagged read error");
  uint32_t info = harness.apb.read(ATW_REG_READ_ERROR_INFO);
  harness.check(info_band(info) == 0, "READ_ERROR_INFO names band " +
                                          std::to_string(info_band(info)));
}

// READ ERRORS ON PLANE RECORDS
// Band 0: SLVERR on left tiles 4 to 7, and DECERR on the last beat of the right eye's last
// burst of records
ATW_TEST(read_error_plane, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  Scene scene(harness, error_settings());
  std::vector<Pose> poses = error_poses();
  scene.load();

  uint64_t left = atw::plane_burst_address(scene.config(), 0, 0, 4);
  uint64_t right = atw::plane_burst_address(scene.config(), 1, 0, scene.tiles() - 1);
  harness.memory.add_error(left, 64, AXI_SLVERR, true, false);
  harness.memory.add_error(right + 48, 16, AXI_DECERR, true, false);

  atw::BandResult model = scene.render(poses[0], 0);
  unsigned poisoned_tiles = 0;
  for (unsigned e = 0; e < 2; ++e)
    for (const atw::TileSetup& tile : model.eye[e].tiles) poisoned_tiles += tile.poison;
  harness.check(poisoned_tiles == 8, "scenario: model poisons " + std::to_string(poisoned_tiles) +
                                         " tiles, expected 8");
  check_error_scenario(harness, scene, poses, true);

  run_two_bands(harness, scene, poses);
  harness.check(scene.done()[0].status & BAND_READ_ERROR, "band 0 not flagged read error");
  uint32_t info = harness.apb.read(ATW_REG_READ_ERROR_INFO);
  harness.check(info_band(info) == 0, "READ_ERROR_INFO names band " +
                                          std::to_string(info_band(info)));
}

// WRITE ERRORS
// SLVERR on row 5 of left tiles 2 and 3, DECERR on the band's last burst (right eye, last tile,
// row 31). Failed bursts leave memory untouched, so their pixels are skipped by the check.
ATW_TEST(write_error, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  Scene scene(harness, error_settings());
  std::vector<Pose> poses = error_poses();
  scene.load();

  const atw::Config& config = scene.config();
  uint64_t left = atw::output_address(config.eye[0], 64, 5);
  uint64_t right = atw::output_address(config.eye[1], 32 * (scene.tiles() - 1), 31);
  harness.memory.add_error(left, 256, AXI_SLVERR, false, true);
  harness.memory.add_error(right, 4, AXI_DECERR, false, true);
  check_error_scenario(harness, scene, poses, false);

  run_two_bands(harness, scene, poses);
  harness.check(scene.done()[0].status & BAND_WRITE_ERROR, "band 0 not flagged write error");
  harness.check(harness.memory.stats().write_error_bursts == 3,
                "write error bursts: " + std::to_string(harness.memory.stats().write_error_bursts) +
                    ", expected 3");
  uint32_t info = harness.apb.read(ATW_REG_WRITE_ERROR_INFO);
  harness.check(info_band(info) == 0, "WRITE_ERROR_INFO names band " +
                                           std::to_string(info_band(info)));
  uint64_t address = harness.apb.read(ATW_REG_WRITE_ERROR_ADDR_LO) |
                     uint64_t(harness.apb.read(ATW_REG_WRITE_ERROR_ADDR_HI)) << 32;
  harness.check(address >= left && address < left + 128,
                "WRITE_ERROR_ADDR " + hex64(address) + ", expected the burst at " + hex64(left));
}
