#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "Vatw_top.h"
#include "harness.h"
#include "scene.h"

namespace {

// Band of the output row that a write burst starts in
bool write_band(const atw::Config& config, uint64_t address, unsigned& band) {
  for (const atw::EyeConfig& eye : config.eye) {
    if (address < eye.out_base) continue;
    uint64_t row = (address - eye.out_base) / eye.out_pitch;
    if (row >= config.out_height) continue;
    band = unsigned(row / 32);
    return true;
  }
  return false;
}

}  // namespace

// BANDS OVERLAPPING ON THE WRITE CHANNEL
// Lines of 100 cycles put every band's start line behind it long before the band ahead is done,
// so each band latches as soon as setup takes it. A slow W channel then holds the next band's
// first tile complete in the other tile buffer while the band ahead writes its last tile, and
// the next band's first AW goes out before the last B of the band ahead.
ATW_TEST(write_band_overlap, harness) {
  AxiMemoryConfig& memory = harness.memory.config();
  memory.read_latency = 100;
  memory.read_latency_jitter = 32;
  memory.write_latency = 24;
  memory.arready_gap = 0.1;
  memory.rvalid_gap = 0.1;
  memory.awready_gap = 0.2;
  memory.wready_gap = 0.75;
  memory.bvalid_gap = 0.3;
  memory.interleave_reads = true;

  SceneSettings settings;
  settings.out_width = 256;
  settings.out_height = 128;
  settings.src_width = 384;
  settings.src_height = 224;
  settings.eye_offset_x = 6.0;
  settings.active_start = 40;
  settings.band_lead = 32;
  settings.cycles_per_line = 100;
  settings.total_lines = 1200;
  Scene scene(harness, settings);

  // One pose for every band, accepted before the first latch window opens, because later
  // windows open long before their bands start
  PoseAngles angles;
  angles.yaw = 2.0;
  angles.pitch = -1.5;
  angles.roll = 1.0;
  angles.tx = 4.0;
  std::vector<Pose> poses{make_pose(angles, 0x300)};

  // Bands of the bursts awaiting B, with the B of each edge taken before its AW
  std::deque<unsigned> awaiting;
  unsigned overlaps = 0;
  harness.add_monitor([&] {
    const Vatw_top& top = harness.dut();
    if (harness.in_reset()) return;
    if (top.m_axi_bvalid && top.m_axi_bready) {
      harness.check(!awaiting.empty(), "B response without an AW");
      unsigned band = awaiting.front();
      awaiting.pop_front();
      if (!awaiting.empty() && awaiting.front() != band) {
        if (overlaps++ == 0)
          std::printf("last B of band %u at cycle %llu, after band %u's first AW\n", band,
                      (unsigned long long)harness.cycle(), awaiting.front());
      }
    }
    if (top.m_axi_awvalid && top.m_axi_awready) {
      unsigned band = 0;
      harness.check(write_band(scene.config(), top.m_axi_awaddr, band),
                    "AW at " + hex64(top.m_axi_awaddr) + " outside both output images");
      awaiting.push_back(band);
    }
  });

  scene.load();
  scene.program();
  scene.start_display(2000);
  scene.run(poses, scene.bands(), 800000);
  scene.finish();

  for (size_t k = 1; k < scene.done().size(); ++k)
    harness.check(scene.done()[k].start_cycle < scene.done()[k - 1].done_cycle,
                  "band " + std::to_string(k) + " started after the band before it was done");
  harness.check(awaiting.empty(), std::to_string(awaiting.size()) + " write bursts without B");
  std::printf("%u of %u band boundaries with the last B after the next band's first AW\n",
              overlaps, scene.bands() - 1);
  harness.check(overlaps > 0, "no band's last B came after the next band's first AW");
}
