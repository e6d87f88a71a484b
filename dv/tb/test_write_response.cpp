#include <algorithm>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vatw_top.h"
#include "harness.h"
#include "scene.h"

namespace {

// Fast reads and W, with every B held back from its burst's last W beat
void late_responses(AxiMemory& memory, unsigned latency, unsigned jitter) {
  AxiMemoryConfig& config = memory.config();
  config.read_latency = 8;
  config.read_latency_jitter = 4;
  config.write_latency = latency;
  config.write_latency_jitter = jitter;
  config.arready_gap = 0.0;
  config.rvalid_gap = 0.0;
  config.awready_gap = 0.0;
  config.wready_gap = 0.0;
  config.bvalid_gap = 0.0;
  config.interleave_reads = true;
}

// Outputs one tile wide, so a band is one tile per eye
SceneSettings narrow_settings(unsigned height) {
  SceneSettings settings;
  settings.out_width = 8;
  settings.out_height = height;
  settings.src_width = 64;
  settings.src_height = height + 32;
  settings.eye_offset_x = 3.0;
  settings.active_start = 1;
  settings.band_lead = 32;
  return settings;
}

Pose mild_pose() {
  PoseAngles angles;
  angles.yaw = 1.0;
  angles.pitch = -0.8;
  angles.roll = 0.5;
  angles.tx = 2.0;
  return make_pose(angles, 0x500);
}

// WRITE PATH WATCH
// Follows AW and B at the ports by band, counting bands from the scene's first AW, so the
// index is the scene's done index.
class WritePath {
 public:
  WritePath(Harness& harness, const Scene& scene) : harness_(harness) {
    harness.check(scene.config().out_height % 32 == 0, "write path watch needs whole bands");
    bursts_per_band_ = 2 * scene.tiles() * 32;
    harness.memory.add_burst_observer([this](const AxiBurstRecord& burst) {
      if (active_ && burst.write) issue();
    });
    harness.add_monitor([this] {
      const Vatw_top& top = harness_.dut();
      if (active_ && !harness_.in_reset() && top.m_axi_bvalid && top.m_axi_bready) respond();
    });
  }

  void stop() { active_ = false; }

  // Bands with bursts awaiting B when the band of a done index sent its first AW
  unsigned waiting_at_first_aw(size_t index) const { return waiting_at_first_.at(index); }
  unsigned overlaps_from(size_t first) const {
    unsigned count = 0;
    for (size_t index = first; index < waiting_at_first_.size(); ++index)
      count += waiting_at_first_[index] > 0;
    return count;
  }
  uint64_t last_b(size_t index) const { return last_b_.at(index); }
  size_t bands() const { return last_b_.size(); }

 private:
  void issue() {
    if (issued_ % bursts_per_band_ == 0) {
      waiting_at_first_.push_back(waiting());
      last_b_.push_back(0);
    }
    awaiting_.push_back(issued_++ / bursts_per_band_);
  }

  void respond() {
    harness_.check(!awaiting_.empty(), "B response without an AW");
    size_t index = awaiting_.front();
    awaiting_.pop_front();
    if (++responded_ % bursts_per_band_ == 0) last_b_.at(index) = harness_.cycle();
  }

  unsigned waiting() const {
    return awaiting_.empty() ? 0 : unsigned(awaiting_.back() - awaiting_.front() + 1);
  }

  Harness& harness_;
  bool active_ = true;
  uint64_t bursts_per_band_ = 0;
  uint64_t issued_ = 0;
  uint64_t responded_ = 0;
  std::deque<size_t> awaiting_;  // band index of every burst awaiting B
  std::vector<unsigned> waiting_at_first_;
  std::vector<uint64_t> last_b_;
};

// Done index of the ninth band since reset, which must meet an earlier band in the write path
constexpr size_t kNinthBand = 8;

size_t bands_in_flight_max(const Scene& scene) {
  size_t most = 0;
  for (size_t index = 0; index < scene.done().size(); ++index) {
    size_t count = 0;
    for (size_t other = 0; other <= index; ++other)
      count += scene.done()[other].done_cycle > scene.starts().at(index);
    most = std::max(most, count);
  }
  return most;
}

void check_ninth_band(Harness& harness, const Scene& scene, const WritePath& path,
                      const std::string& what) {
  harness.check(path.bands() > kNinthBand, what + ": scenario has no ninth band");
  unsigned waiting = path.waiting_at_first_aw(kNinthBand);
  std::printf("%s: %zu bands in flight at most, %u with bursts awaiting B at the ninth band's "
              "first AW, %u write bursts outstanding at most\n",
              what.c_str(), bands_in_flight_max(scene), waiting,
              harness.memory.stats().writes_outstanding_max);
  harness.check(waiting > 0, what + ": scenario left the write path empty at the ninth band");
}

}  // namespace

// LATE WRITE RESPONSES PAST THE EIGHTH BAND
// First a frame of nine bands that all may start at once, with every B 1,000 cycles after its
// burst's last W beat, so that several bands await their responses together. Then, after
// rst_n, seven back-to-back frames of two bands with B 1,500 to 3,000 cycles late, so that band
// b of a frame still awaits B when band b of the next frame starts. Every band must retire in
// order, written once and exact against the model.
ATW_TEST(late_b, harness) {
  const std::vector<Pose> poses{mild_pose()};

  // Nine bands in one frame. Lines of 48 cycles on a fast display clock pass band 8's start
  // line 225 long before the engine can take the band, while a line still outlasts the
  // crossing's handshake.
  late_responses(harness.memory, 1000, 0);
  harness.set_display_clock(1201, harness.options().seed * 397 % 1201);
  SceneSettings tall = narrow_settings(288);
  tall.cycles_per_line = 48;
  tall.total_lines = 1000;
  Scene frame(harness, tall);
  harness.check(frame.tiles() == 1 && frame.bands() == 9, "scene geometry of the tall frame");
  WritePath tall_path(harness, frame);
  frame.disable_after_start(9);
  frame.load();
  frame.program();
  frame.start_display(2000);
  frame.run(poses, 9, 400000);
  frame.finish();
  check_ninth_band(harness, frame, tall_path, "tall frame");
  frame.close();
  tall_path.stop();

  // Seven frames of two bands after rst_n. A frame of 17,200 cycles is shorter than the write
  // path takes for two bands at this latency, so the bands queue behind it, yet long enough that
  // every band starts before the next vsync.
  harness.reset();
  late_responses(harness.memory, 1500, 1500);
  SceneSettings short_frames = narrow_settings(64);
  short_frames.cycles_per_line = 1075;
  short_frames.total_lines = 16;
  Scene frames(harness, short_frames);
  harness.check(frames.tiles() == 1 && frames.bands() == 2, "scene geometry of the short frames");
  WritePath short_path(harness, frames);
  frames.disable_after_start(14);
  frames.load();
  frames.program();
  frames.start_display(1000);
  frames.run(poses, 14, 400000);
  frames.finish();
  check_ninth_band(harness, frames, short_path, "short frames");

  // Band b of the frame before still awaits B when band b starts
  unsigned behind = 0;
  for (size_t index = 2; index < frames.done().size(); ++index)
    behind += short_path.last_b(index - 2) > frames.starts().at(index);
  std::printf("short frames: %u of 12 bands started with the same band of the frame before "
              "awaiting B\n",
              behind);
  harness.check(short_path.last_b(kNinthBand - 2) > frames.starts().at(kNinthBand),
                "short frames: scenario let the seventh band retire before the ninth started");
}

// Random backpressure on every channel and B latencies from the seed, over two frames of ten
// bands on one pose, so that bands past the eighth and the sixteenth meet late responses
ATW_TEST(late_b_random, harness) {
  const uint64_t seed = harness.options().seed;
  std::mt19937_64 rng(seed ^ 0x6c617465ull);
  random_backpressure(harness.memory, seed);
  AxiMemoryConfig& memory = harness.memory.config();
  memory.write_latency = 1 + unsigned(rng() % 600);
  memory.write_latency_jitter = unsigned(rng() % 1200);
  std::printf("B %u to %u cycles after the last W beat\n", memory.write_latency,
              memory.write_latency + memory.write_latency_jitter);

  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  PoseAngles angles;
  angles.yaw = 2.0 * unit(rng);
  angles.pitch = 2.0 * unit(rng);
  angles.roll = 1.0 * unit(rng);
  angles.tx = 4.0 * unit(rng);
  const std::vector<Pose> poses{make_pose(angles, 0x600)};

  harness.set_display_clock(1201, seed * 397 % 1201);
  SceneSettings settings;
  settings.out_width = 32;
  settings.out_height = 320;
  settings.src_width = 128;
  settings.src_height = 384;
  settings.eye_offset_x = 4.0;
  settings.active_start = 1;
  settings.band_lead = 32;
  settings.cycles_per_line = 48;
  settings.total_lines = 1600;
  Scene scene(harness, settings);
  harness.check(scene.bands() == 10, "scene geometry");
  WritePath path(harness, scene);
  scene.disable_after_start(20);
  scene.load();
  scene.program();
  scene.start_display(2000);
  scene.run(poses, 20, 1000000);
  scene.finish();

  unsigned overlaps = path.overlaps_from(kNinthBand);
  std::printf("%zu bands in flight at most, %u of 12 bands past the eighth sent their first AW "
              "with an earlier band awaiting B, %u write bursts outstanding at most\n",
              bands_in_flight_max(scene), overlaps, harness.memory.stats().writes_outstanding_max);
  harness.check(overlaps > 0, "scenario: no band past the eighth met an earlier one awaiting B");
}
