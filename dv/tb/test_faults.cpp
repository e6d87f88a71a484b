#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "atw_regs.h"
#include "harness.h"
#include "recovery.h"
#include "scene.h"

namespace {

SceneSettings fault_settings() {
  SceneSettings settings;
  settings.out_width = 256;
  settings.out_height = 64;
  settings.src_width = 384;
  settings.src_height = 160;
  settings.eye_offset_x = 4.0;
  settings.active_start = 40;
  settings.band_lead = 32;
  settings.cycles_per_line = 600;
  return settings;
}

std::vector<Pose> fault_poses(unsigned count) {
  std::vector<Pose> poses;
  for (unsigned k = 0; k < count; ++k) {
    PoseAngles angles;
    angles.yaw = 1.5 - 0.5 * k;
    angles.pitch = -1.0 + 0.25 * k;
    angles.roll = 0.5;
    angles.tz = 3.0;
    poses.push_back(make_pose(angles, 0x40 + k));
  }
  return poses;
}

uint32_t info_band(uint32_t info) {
  return (info & ATW_ERROR_INFO_BAND_MASK) >> ATW_ERROR_INFO_BAND_SHIFT;
}

uint64_t read_address(Harness& harness, uint32_t low, uint32_t high) {
  return read_register(harness, low, "address low") |
         uint64_t(read_register(harness, high, "address high")) << 32;
}

// Poisoned pixels of one eye of a band, per tile
std::vector<unsigned> poisoned_per_tile(const atw::BandResult& band, unsigned eye, unsigned tiles) {
  std::vector<unsigned> counts(tiles, 0);
  for (const atw::PixelWrite& pixel : band.eye[eye].pixels)
    if (pixel.kind == atw::kPoisoned) ++counts[pixel.x / 32];
  return counts;
}

}  // namespace

// READ ERROR IN THE LAST TILE
// A left-eye line that only the band's last tile reads fails with SLVERR on odd seeds and with
// DECERR on the last beat on even seeds.
ATW_TEST(read_error_last_tile, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  Scene scene(harness, fault_settings());
  const std::vector<Pose> poses = fault_poses(2);
  scene.load();

  const unsigned last = scene.tiles() - 1;
  atw::BandResult clean = scene.render(poses[0], 0);
  std::map<uint64_t, unsigned> own = lines_read(scene.config(), clean, 0, int(last));
  std::set<uint64_t> others;
  for (unsigned tx = 0; tx < last; ++tx)
    for (const auto& entry : lines_read(scene.config(), clean, 0, int(tx))) others.insert(entry.first);
  for (const auto& entry : lines_read(scene.config(), scene.render(poses[1], 1), 0))
    others.insert(entry.first);
  uint64_t target = 0;
  unsigned readers = 0;
  for (const auto& entry : own)
    if (!others.count(entry.first) && entry.second > readers) {
      target = entry.first;
      readers = entry.second;
    }
  harness.check(readers > 0, "scenario: no line is read by the last tile alone");
  std::string conflict = slot_conflict(scene.config().eye[0], own);
  harness.check(conflict.empty(), "scenario: lines " + conflict + " of the last tile share a slot");

  const bool slverr = harness.options().seed % 2;
  const uint64_t offset = slverr ? 0 : 64 - kAxiDataBytes;
  harness.memory.add_error(target + offset, 64 - offset, slverr ? AXI_SLVERR : AXI_DECERR, true,
                           false);
  std::printf("%s on line %s, %u readers in tile %u\n", slverr ? "SLVERR" : "DECERR",
              hex64(target).c_str(), readers, last);

  atw::BandResult poisoned = scene.render(poses[0], 0);
  std::vector<unsigned> per_tile = poisoned_per_tile(poisoned, 0, scene.tiles());
  for (unsigned tx = 0; tx < last; ++tx)
    harness.check(per_tile[tx] == 0, "scenario: tile " + std::to_string(tx) + " poisoned");
  harness.check(per_tile[last] > 0 && poisoned.eye[1].poisoned_pixels == 0,
                "scenario: model poisons the wrong eye or tile");
  harness.check(!scene.render(poses[1], 1).read_error, "scenario: band 1 reads the line");

  scene.program();
  scene.start_display(2000);
  scene.run(poses, 2, 400000);
  scene.finish();

  harness.check(scene.done()[0].status & BAND_READ_ERROR, "band 0 not flagged read error");
  harness.check(!(scene.done()[1].status & BAND_READ_ERROR), "band 1 flagged read error");
  uint32_t info = read_register(harness, ATW_REG_READ_ERROR_INFO, "READ_ERROR_INFO");
  harness.check(info == (ATW_ERROR_INFO_VALID_MASK | 0), "READ_ERROR_INFO reads " + hex32(info));
  uint64_t address = read_address(harness, ATW_REG_READ_ERROR_ADDR_LO, ATW_REG_READ_ERROR_ADDR_HI);
  // The specification does not say whether a burst whose later beat fails is logged by its own
  // address or by the beat's, so both are taken
  harness.check(address == target || address == target + offset,
                "READ_ERROR_ADDR " + hex64(address) + ", expected the burst " + hex64(target));
  expect_register(harness, ATW_REG_READ_ERRORS, 1, "READ_ERRORS");
}

// SHARED POISONED LINE (DR2)
// The render camera has 2.5 times the display's field, so one line feeds dozens of pixels. In
// each eye the line with the most readers fails, and every one of them must be poisoned, whether
// it missed the line or hit it. No two lines an eye reads in a band share a cache slot, so each
// eye reads each line once per band.
ATW_TEST(read_error_shared_line, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  SceneSettings settings = fault_settings();
  settings.render_focal = 400.0;
  Scene scene(harness, settings);
  const std::vector<Pose> poses = fault_poses(2);
  scene.load();
  harness.memory.set_record(true);

  std::array<uint64_t, 2> targets{};
  for (unsigned e = 0; e < 2; ++e) {
    std::map<uint64_t, unsigned> lines = lines_read(scene.config(), scene.render(poses[0], 0), e);
    unsigned most = 0;
    for (const auto& entry : lines)
      if (entry.second > most) {
        most = entry.second;
        targets[e] = entry.first;
      }
    harness.check(most >= 16, "scenario: busiest line of eye " + std::to_string(e) + " has " +
                                  std::to_string(most) + " readers");
    std::printf("eye %u: line %s read by %u pixels\n", e, hex64(targets[e]).c_str(), most);
  }

  std::array<std::array<bool, 2>, 2> reads_target{};
  for (unsigned band = 0; band < 2; ++band)
    for (unsigned e = 0; e < 2; ++e) {
      std::map<uint64_t, unsigned> lines =
          lines_read(scene.config(), scene.render(poses[band], band), e);
      std::string conflict = slot_conflict(scene.config().eye[e], lines);
      harness.check(conflict.empty(), "scenario: lines " + conflict + " share a cache slot");
      reads_target[band][e] = lines.count(targets[e]) != 0;
    }

  for (unsigned e = 0; e < 2; ++e)
    harness.memory.add_error(targets[e], 64, e ? AXI_DECERR : AXI_SLVERR, true, false);
  atw::BandResult model = scene.render(poses[0], 0);
  harness.check(model.eye[0].poisoned_pixels >= 16 && model.eye[1].poisoned_pixels >= 16,
                "scenario: model poisons too few pixels");

  scene.program();
  scene.start_display(2000);
  scene.run(poses, 2, 400000);
  harness.check(scene.starts().at(1) > scene.done().at(0).done_cycle,
                "scenario: band 1 started before band 0 retired");
  scene.finish();

  unsigned expected_total = 0;
  for (unsigned band = 0; band < 2; ++band) {
    const uint64_t from = band ? scene.done()[0].done_cycle : 0;
    const uint64_t to = scene.done()[band].done_cycle;
    for (unsigned e = 0; e < 2; ++e) {
      unsigned count = 0;
      for (const AxiBurstRecord& burst : harness.memory.record())
        if (!burst.write && burst.addr == targets[e] && burst.cycle >= from && burst.cycle < to)
          ++count;
      const unsigned expected = reads_target[band][e];
      expected_total += expected;
      harness.check(count == expected, "band " + std::to_string(band) + " eye " +
                                           std::to_string(e) + ": " + std::to_string(count) +
                                           " reads of the failing line, expected " +
                                           std::to_string(expected));
    }
  }
  expect_register(harness, ATW_REG_READ_ERRORS, expected_total, "READ_ERRORS");
}

// ERROR ISOLATION
// Four bands. Band 1 loses one record burst in each eye and band 2 one write row in each eye;
// the logs must keep the first of each pair, and bands 0 and 3 stay clean.
ATW_TEST(error_isolation, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  SceneSettings settings = fault_settings();
  settings.out_height = 128;
  settings.src_height = 224;
  Scene scene(harness, settings);
  const std::vector<Pose> poses = fault_poses(4);
  scene.load();
  const atw::Config& config = scene.config();

  const uint64_t first_record = atw::plane_burst_address(config, 0, 1, 0);
  const uint64_t second_record = atw::plane_burst_address(config, 1, 1, 4);
  harness.memory.add_error(first_record, 64, AXI_SLVERR, true, false);
  harness.memory.add_error(second_record + 32, 16, AXI_DECERR, true, false);
  const uint64_t first_row = atw::output_address(config.eye[0], 64, 64 + 3);
  const uint64_t second_row = atw::output_address(config.eye[1], 192, 64 + 20);
  harness.memory.add_error(first_row, 4, AXI_DECERR, false, true);
  harness.memory.add_error(second_row + 60, 4, AXI_SLVERR, false, true);

  for (unsigned band = 0; band < 4; ++band)
    harness.check(scene.render(poses[band], band).read_error == (band == 1),
                  "scenario: model read error in band " + std::to_string(band));

  scene.program();
  scene.start_display(2000);
  scene.run(poses, 4, 800000);
  scene.finish();

  const unsigned flags[] = {0, BAND_READ_ERROR, BAND_WRITE_ERROR, 0};
  for (unsigned band = 0; band < 4; ++band) {
    unsigned seen = scene.done()[band].status & (BAND_READ_ERROR | BAND_WRITE_ERROR);
    harness.check(seen == flags[band], "band " + std::to_string(band) + " error flags " +
                                           hex32(seen) + ", expected " + hex32(flags[band]));
  }
  uint32_t info = read_register(harness, ATW_REG_READ_ERROR_INFO, "READ_ERROR_INFO");
  harness.check(info == (ATW_ERROR_INFO_VALID_MASK | 1), "READ_ERROR_INFO reads " + hex32(info));
  uint64_t address = read_address(harness, ATW_REG_READ_ERROR_ADDR_LO, ATW_REG_READ_ERROR_ADDR_HI);
  harness.check(address == first_record, "READ_ERROR_ADDR " + hex64(address) + ", expected " +
                                             hex64(first_record));
  info = read_register(harness, ATW_REG_WRITE_ERROR_INFO, "WRITE_ERROR_INFO");
  harness.check(info == (ATW_ERROR_INFO_VALID_MASK | 2), "WRITE_ERROR_INFO reads " + hex32(info));
  address = read_address(harness, ATW_REG_WRITE_ERROR_ADDR_LO, ATW_REG_WRITE_ERROR_ADDR_HI);
  harness.check(address == first_row, "WRITE_ERROR_ADDR " + hex64(address) + ", expected " +
                                          hex64(first_row));
  expect_register(harness, ATW_REG_READ_ERRORS, 2, "READ_ERRORS");
  expect_register(harness, ATW_REG_WRITE_ERRORS, 2, "WRITE_ERRORS");

  // The logs clear one at a time
  harness.apb.write(ATW_REG_ERROR_LOG_CLEAR, ATW_ERROR_LOG_CLEAR_READ_MASK);
  expect_register(harness, ATW_REG_READ_ERROR_INFO, 0, "READ_ERROR_INFO after its clear");
  expect_register(harness, ATW_REG_WRITE_ERROR_INFO, ATW_ERROR_INFO_VALID_MASK | 2,
                  "WRITE_ERROR_INFO after the read log's clear");
  harness.apb.write(ATW_REG_ERROR_LOG_CLEAR, ATW_ERROR_LOG_CLEAR_WRITE_MASK);
  expect_register(harness, ATW_REG_WRITE_ERROR_INFO, 0, "WRITE_ERROR_INFO after its clear");
}
