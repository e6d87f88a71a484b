#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "Vatw_top.h"
#include "harness.h"
#include "scene.h"

namespace {

constexpr double kTargetPixelsPerClock = 1.2;

constexpr bool kDefaultBuild = kAxiDataWidth == 128 && kMaxReadBursts == 32 && kTcacheKb == 32;

std::string build_name() {
  return "AXI_DATA_WIDTH " + std::to_string(kAxiDataWidth) + ", MAX_READ_BURSTS " +
         std::to_string(kMaxReadBursts) + ", TCACHE_KB " + std::to_string(kTcacheKb);
}

}  // namespace

// READ IDS
// Plane records use ARID = MAX_READ_BURSTS, the top code of the ID width at 64, and fills use
// every fill-buffer index below it. The read latency is long enough that every fill entry is
// busy at once.
ATW_TEST(read_ids, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  harness.memory.config().read_latency = 600;
  SceneSettings settings;
  settings.out_width = 256;
  settings.out_height = 64;
  settings.src_width = 384;
  settings.src_height = 160;
  settings.cycles_per_line = 5000;
  Scene scene(harness, settings);
  harness.check(sizeof(harness.dut().m_axi_arid) * 8 >= kAxiIdWidth, "ARID port narrower than IDW");

  std::set<uint32_t> fill_ids;
  unsigned plane_reads = 0;
  harness.memory.add_burst_observer([&](const AxiBurstRecord& burst) {
    if (burst.write) return;
    bool record = false;
    for (unsigned e = 0; e < 2; ++e) {
      const atw::EyeConfig& eye = scene.config().eye[e];
      uint64_t bytes = 64ull * ((scene.tiles() + 3) / 4) * scene.bands();
      record |= burst.addr >= eye.plane_base && burst.addr < eye.plane_base + bytes;
    }
    if (record) {
      ++plane_reads;
      if (burst.id != kMaxReadBursts)
        harness.fail("plane-record read with ARID " + std::to_string(burst.id) + ", expected " +
                     std::to_string(kMaxReadBursts));
    } else {
      if (burst.id >= kMaxReadBursts)
        harness.fail("line fill with ARID " + std::to_string(burst.id));
      fill_ids.insert(burst.id);
    }
  });

  PoseAngles angles;
  angles.yaw = 1.0;
  angles.roll = -2.0;
  std::vector<Pose> poses{make_pose(angles, 1), make_pose(angles, 2)};
  scene.load();
  scene.program();
  scene.start_display(2000);
  scene.run(poses, 2, 1500000);
  scene.finish();

  const AxiStats& stats = harness.memory.stats();
  std::printf("%s: %u plane-record reads, %zu fill IDs, %u reads in flight at most\n",
              build_name().c_str(), plane_reads, fill_ids.size(), stats.reads_outstanding_max);
  harness.check(plane_reads == 2 * 2 * ((scene.tiles() + 3) / 4),
                std::to_string(plane_reads) + " plane-record reads");
  harness.check(stats.reads_outstanding_max <= kMaxReadBursts,
                std::to_string(stats.reads_outstanding_max) + " reads in flight");
  harness.check(fill_ids.size() == kMaxReadBursts,
                "fills used " + std::to_string(fill_ids.size()) + " of the fill IDs");
}

// THROUGHPUT PER BUILD
// The measurement of the throughput test: one two-eye 1920-wide band at the target pose corner,
// 160 cycles of read latency and WREADY low half the time. Only the default build carries the
// 1.2 target, the others report their figure.
ATW_TEST(params_throughput, harness) {
  target_backpressure(harness.memory);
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
  Scene scene(harness, settings);

  PoseAngles angles;
  angles.yaw = 10.0;
  angles.pitch = 10.0;
  angles.roll = 5.0;
  angles.tx = 16.0;
  angles.ty = 9.0;
  angles.tz = 7.5;
  std::vector<Pose> poses{make_pose(angles, 0x100)};
  scene.load();
  scene.program();
  scene.start_display(2000);
  scene.run(poses, 1, 2000000);
  scene.finish();

  const Scene::BandRecord& band = scene.done().front();
  const uint64_t pixels = 2ull * settings.out_width * 32;
  const uint64_t cycles = band.done_cycle - band.start_cycle;
  const double rate = double(pixels) / double(cycles);
  std::printf("throughput %s: %.3f pixels per clock (%llu pixels in %llu cycles, %u reads in "
              "flight at most)\n",
              build_name().c_str(), rate, (unsigned long long)pixels, (unsigned long long)cycles,
              harness.memory.stats().reads_outstanding_max);
  if (kDefaultBuild)
    harness.check(rate >= kTargetPixelsPerClock,
                  "throughput " + std::to_string(rate) + " pixels per clock is below the target");
}
