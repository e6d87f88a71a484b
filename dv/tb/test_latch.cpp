#include <cstdio>
#include <string>
#include <vector>

#include "atw_regs.h"
#include "harness.h"
#include "latch_helpers.h"
#include "scene.h"

namespace {

constexpr unsigned kLineCycles = 150;

// 64x128 output: two tiles per row and four bands, band b may start at line 8 + 32 b
LayoutSettings latch_layout() {
  LayoutSettings layout;
  layout.out_width = 64;
  layout.out_height = 128;
  layout.active_start = 40;
  layout.band_lead = 32;
  return layout;
}

unsigned total_lines(const atw::Config& config) {
  return config.active_start + config.out_height + 4;
}

// Cycles in which the engine may take the start line of band b, in the frame whose vsync is
// launched at the given time
EngineWindow start_window(const Harness& harness, uint64_t vsync_time, const atw::Config& config,
                          unsigned band) {
  unsigned line = atw::band_start_line(config, band);
  EngineWindow window =
      harness.display.engine_window(vsync_time + line * harness.display.line_period());
  if (!line) {
    ++window.first;
    ++window.last;
  }
  return window;
}

// First cycle in which band b may start
uint64_t start_cycle(const Harness& harness, uint64_t vsync_time, const atw::Config& config,
                     unsigned band) {
  return start_window(harness, vsync_time, config, band).first;
}

void wait_starts(Harness& harness, const FrameWatch& watch, size_t count, uint64_t limit) {
  harness.wait_for([&] { return watch.starts().size() >= count; }, limit,
                   std::to_string(count) + " band starts");
}

void wait_retired(Harness& harness, const FrameWatch& watch, size_t count, uint64_t limit) {
  harness.wait_for([&] { return watch.retired().size() >= count; }, limit,
                   std::to_string(count) + " retired bands");
}

}  // namespace

// POSE FRAMING
// Malformed packets carry poses of their own, added as decoys, so a band that used one of them
// is named in the failure.
ATW_TEST(pose_framing, harness) {
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  atw::Config config = watch.make_config(latch_layout());
  watch.add_config(config, "A");
  watch.program_and_enable(config);
  watch.start_display(kLineCycles, total_lines(config), 2000);
  const uint64_t vsync = watch.next_vsync();
  const uint64_t vsync_time = harness.display.next_line_time(0);

  std::vector<Pose> good, bad;
  for (unsigned k = 0; k < 4; ++k) {
    good.push_back(step_pose(2 * k, 0x100 + k));
    bad.push_back(step_pose(2 * k + 1, 0xbad0 + k));
    watch.add_decoy(bad.back());
  }
  std::vector<unsigned> packets;

  // Band 0: good, then one beat with TLAST
  packets.push_back(watch.send_pose(good[0], vsync - 1000));
  harness.pose.send_short(bad[0], vsync - 900);
  harness.wait_for([&] { return harness.pose.idle(); }, 2000, "band 0 packets");
  harness.step(4);
  watch.expect_register(ATW_REG_POSES_DROPPED, 1, "POSES_DROPPED after a one-beat packet");
  uint32_t raw = watch.read(ATW_REG_IRQ_RAW);
  harness.check(raw & ATW_IRQ_POSE_ERROR,
                "POSE_ERROR not raised by a one-beat packet, IRQ_RAW " + hex32(raw));
  harness.apb.write(ATW_REG_IRQ_RAW, ATW_IRQ_POSE_ERROR);

  // Band 1: good, then three beats with TLAST on the third
  wait_starts(harness, watch, 1, 3 * vsync);
  uint64_t latch = start_cycle(harness, vsync_time, config, 1);
  watch.expect_register(ATW_REG_LAST_TIMESTAMP, good[0].timestamp, "LAST_TIMESTAMP after band 0");
  packets.push_back(watch.send_pose(good[1], latch - 1500));
  harness.pose.send_long(bad[1], latch - 1000);
  harness.wait_for([&] { return harness.pose.idle(); }, latch - harness.cycle(), "band 1 packets");
  harness.step(4);
  watch.expect_register(ATW_REG_POSES_DROPPED, 2, "POSES_DROPPED after a three-beat packet");
  raw = watch.read(ATW_REG_IRQ_RAW);
  harness.check(raw & ATW_IRQ_POSE_ERROR,
                "POSE_ERROR not raised by a three-beat packet, IRQ_RAW " + hex32(raw));

  // Band 2: one beat with TLAST directly followed by a good packet
  wait_starts(harness, watch, 2, 20000);
  watch.expect_register(ATW_REG_LAST_TIMESTAMP, good[1].timestamp, "LAST_TIMESTAMP after band 1");
  latch = start_cycle(harness, vsync_time, config, 2);
  harness.pose.send_short(bad[2], latch - 1500);
  packets.push_back(watch.send_pose(good[2], latch - 1500));

  // Band 3: three beats directly followed by a good packet
  wait_starts(harness, watch, 3, 20000);
  watch.expect_register(ATW_REG_LAST_TIMESTAMP, good[2].timestamp, "LAST_TIMESTAMP after band 2");
  latch = start_cycle(harness, vsync_time, config, 3);
  harness.pose.send_long(bad[3], latch - 1500);
  packets.push_back(watch.send_pose(good[3], latch - 1500));
  wait_starts(harness, watch, 4, 20000);
  watch.expect_register(ATW_REG_LAST_TIMESTAMP, good[3].timestamp, "LAST_TIMESTAMP after band 3");

  wait_retired(harness, watch, 4, 20000);
  for (unsigned k = 0; k < 4; ++k)
    watch.expect_pose(k, int(packets[k]), "newest good packet before the latch");
  watch.finish_quiet();
  watch.expect_register(ATW_REG_POSES_ACCEPTED, 4, "POSES_ACCEPTED");
  watch.expect_register(ATW_REG_POSES_DROPPED, 4, "POSES_DROPPED");
}

// LATCH CYCLE SWEEP
// One frame per offset. Band 0 of every frame may start at line 8, which fixes its latch
// cycle, and the new pose's last beat is accepted at that cycle plus the offset. The display
// clock is locked to clk, so the crossing takes the same time in every frame, and the offsets
// are counted from the first cycle of its latency window.
ATW_TEST(pose_in_latch_cycle, harness) {
  harness.lock_display_clock();
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  LayoutSettings layout = latch_layout();
  layout.out_height = 64;
  atw::Config config = watch.make_config(layout);
  watch.add_config(config, "A");
  watch.program_and_enable(config);
  const unsigned lines = total_lines(config);
  watch.start_display(kLineCycles, lines, 2000);
  const uint64_t first_vsync = watch.next_vsync();
  const uint64_t first_vsync_time = harness.display.next_line_time(0);
  const uint64_t frame_cycles = uint64_t(lines) * kLineCycles;

  // Three cycles either side of the window
  const EngineWindow window = start_window(harness, first_vsync_time, config, 0);
  const int width = int(window.last - window.first);
  std::vector<int> offsets;
  for (int offset = -3; offset <= width + 3; ++offset) offsets.push_back(offset);

  std::vector<unsigned> old_packets, new_packets;
  std::vector<uint64_t> latches;
  for (size_t k = 0; k < offsets.size(); ++k) {
    uint64_t vsync = first_vsync + k * frame_cycles;
    uint64_t latch =
        start_cycle(harness, first_vsync_time + k * harness.display.frame_period(), config, 0);
    latches.push_back(latch);
    old_packets.push_back(
        watch.send_pose(step_pose(unsigned(2 * k), 0x200 + 2 * k), k ? vsync - 5000 : 0));
    new_packets.push_back(
        watch.send_pose(step_pose(unsigned(2 * k + 1), 0x201 + 2 * k), latch + offsets[k] - 1));
  }

  wait_retired(harness, watch, 2 * offsets.size(), frame_cycles * (offsets.size() + 1));
  watch.finish_quiet();

  std::printf("offset  accepted  latch  first AR  band 0 pose\n");
  for (size_t k = 0; k < offsets.size(); ++k) {
    uint64_t accepted = watch.accepted(new_packets[k]);
    harness.check(accepted == latches[k] + offsets[k], "scenario: new pose accepted at " +
                                                           std::to_string(accepted) + ", wanted " +
                                                           std::to_string(latches[k] + offsets[k]));
    const FrameWatch::Retired& band0 = watch.retired()[2 * k];
    bool used_new = band0.candidate == int(new_packets[k]);
    std::printf("%+6d  %8llu  %5llu  %8llu  %s\n", offsets[k], (unsigned long long)accepted,
                (unsigned long long)latches[k], (unsigned long long)band0.start.cycle,
                used_new ? "new" : "old");
  }

  // The latch lies in the window and is the same in every frame: a pose accepted before it is
  // used and one accepted in it or later is not
  int latch = 0;
  while (latch <= width && watch.retired()[2 * size_t(latch + 3)].candidate ==
                               int(new_packets[size_t(latch + 3)]))
    ++latch;
  harness.check(latch <= width, "band 0 latched after the crossing's latency window");
  std::printf("latch at window start %+d (window of %d cycles)\n", latch, width + 1);
  for (size_t k = 0; k < offsets.size(); ++k) {
    std::string why = "new pose accepted at latch cycle " +
                      std::string(offsets[k] >= latch ? "+" : "") +
                      std::to_string(offsets[k] - latch);
    watch.expect_pose(2 * k, int(offsets[k] < latch ? new_packets[k] : old_packets[k]), why);
    watch.expect_pose(2 * k + 1, int(new_packets[k]), "newest pose before band 1");
  }
}

// FRESHNESS
// Every band gets an older pose 2000 cycles and a newer one 300 cycles before its setup.
ATW_TEST(pose_freshness, harness) {
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  atw::Config config = watch.make_config(latch_layout());
  watch.add_config(config, "A");
  watch.program_and_enable(config);
  watch.start_display(kLineCycles, total_lines(config), 3000);
  const uint64_t vsync_time = harness.display.next_line_time(0);

  std::vector<unsigned> fresh;
  for (unsigned b = 0; b < 4; ++b) {
    uint64_t latch = start_cycle(harness, vsync_time, config, b);
    watch.send_pose(step_pose(2 * b, 0x300 + 2 * b), latch - 2001);
    fresh.push_back(watch.send_pose(step_pose(2 * b + 1, 0x301 + 2 * b), latch - 301));
  }
  wait_retired(harness, watch, 4, 40000);
  watch.finish_quiet();

  for (unsigned b = 0; b < 4; ++b) {
    uint64_t lead = start_cycle(harness, vsync_time, config, b) - watch.accepted(fresh[b]);
    harness.check(lead == 300, "scenario: pose accepted " + std::to_string(lead) +
                                   " cycles before the setup of band " + std::to_string(b));
    bool met = watch.retired()[b].candidate == int(fresh[b]);
    std::printf("freshness: band %u, pose accepted 300 cycles before setup: %s\n", b,
                met ? "met" : "missed");
    watch.expect_pose(b, int(fresh[b]), "pose accepted 300 cycles before setup");
  }
}

// POSE BETWEEN EYES
// New poses arrive every 250 cycles while band 0 runs, so some arrive after the left eye's
// setup and before the right eye's. Both eyes must still show the band's one pose.
ATW_TEST(pose_between_eyes, harness) {
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  LayoutSettings layout = latch_layout();
  layout.out_width = 256;
  layout.out_height = 64;
  layout.src_width = 448;
  atw::Config config = watch.make_config(layout);
  watch.add_config(config, "A");
  watch.program_and_enable(config);
  watch.start_display(400, total_lines(config), 2000);

  unsigned first = watch.send_pose(step_pose(0, 0x400), 0);
  wait_starts(harness, watch, 1, 20000);
  std::vector<unsigned> packets;
  const uint64_t band_start = watch.starts()[0].cycle;
  for (unsigned k = 1; k < 44 && watch.retired().empty(); ++k) {
    packets.push_back(watch.send_pose(step_pose(k, 0x400 + k), harness.cycle() + 248));
    harness.wait_for([&] { return harness.pose.idle() || !watch.retired().empty(); }, 400,
                     "pose packet");
  }
  harness.check(watch.starts().size() == 1,
                "scenario: band 1 started while poses were still being sent");
  wait_retired(harness, watch, 2, 60000);
  watch.finish_quiet();

  // Poses between the band's first left-eye and first right-eye write bursts
  const FrameWatch::Start& start = watch.starts()[0];
  uint64_t left_write = 0, right_write = 0;
  for (const AxiBurstRecord& write : watch.writes()) {
    bool right = write.addr >= config.eye[1].out_base &&
                 write.addr < config.eye[1].out_base + uint64_t(config.eye[1].out_pitch) * 32;
    bool left = write.addr >= config.eye[0].out_base &&
                write.addr < config.eye[0].out_base + uint64_t(config.eye[0].out_pitch) * 32;
    if (left && !left_write) left_write = write.cycle;
    if (right && !right_write) right_write = write.cycle;
  }
  unsigned between_records = 0, between_writes = 0;
  for (unsigned packet : packets) {
    uint64_t at = watch.accepted(packet);
    between_records += at > start.cycle && at < start.right_cycle;
    between_writes += at > left_write && at < right_write;
  }
  std::printf(
      "band 0: start %llu, right-eye records %llu, writes left %llu right %llu; %zu poses "
      "during the band, %u before the right-eye records, %u between the eyes' writes\n",
      (unsigned long long)band_start, (unsigned long long)start.right_cycle,
      (unsigned long long)left_write, (unsigned long long)right_write, packets.size(),
      between_records, between_writes);
  harness.check(between_writes > 0, "scenario: no pose arrived between the eyes' writes");
  watch.expect_pose(0, int(first), "pose latched before the band");
  watch.expect_pose(1, int(packets.back()), "newest pose before band 1");
}

// STALE LIMIT
// STALE_LIMIT is 2000 cycles. Ages at the latch are kept 100 cycles or more from it.
ATW_TEST(stale_limit, harness) {
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  LayoutSettings layout = latch_layout();
  layout.out_height = 64;
  layout.stale_limit = 2000;
  atw::Config config = watch.make_config(layout);
  watch.add_config(config, "A");
  watch.program_and_enable(config);
  const unsigned lines = total_lines(config);
  watch.start_display(kLineCycles, lines, 2000);
  const uint64_t vsync_time = harness.display.next_line_time(0);
  const uint64_t frame_cycles = uint64_t(lines) * kLineCycles;
  auto latch = [&](unsigned frame, unsigned band) {
    return start_cycle(harness, vsync_time + frame * harness.display.frame_period(), config, band);
  };

  // Frame 1 band 0 has no pose; band 1 a young one. Frame 2 band 0 reuses it, old by then.
  unsigned young = watch.send_pose(step_pose(1, 0x501), latch(0, 1) - 500);
  unsigned fresh = watch.send_pose(step_pose(2, 0x502), latch(1, 1) - 1900);
  unsigned aged = watch.send_pose(step_pose(3, 0x503), latch(2, 0) - 2100);
  wait_retired(harness, watch, 5, 4 * frame_cycles);
  watch.finish_quiet();

  struct Expect {
    int packet;
    bool stale;
    const char* why;
  };
  const Expect expect[] = {{-1, true, "no pose since reset"},
                           {int(young), false, "pose 500 cycles old"},
                           {int(young), true, "same pose, a frame old"},
                           {int(fresh), false, "pose 1900 cycles old"},
                           {int(aged), true, "pose 2100 cycles old"}};
  for (unsigned k = 0; k < 5; ++k) {
    watch.expect_pose(k, expect[k].packet, expect[k].why);
    bool stale = watch.retired()[k].status & BAND_STALE;
    harness.check(stale == expect[k].stale, watch.describe(k) + ": stale flag " +
                                                std::to_string(stale) + " with " + expect[k].why);
  }
  watch.expect_register(ATW_REG_BANDS_STALE, 3, "BANDS_STALE");
  uint32_t raw = watch.read(ATW_REG_IRQ_RAW);
  harness.check(raw & ATW_IRQ_STALE, "STALE not raised in IRQ_RAW " + hex32(raw));
}

// BAND LEAD
// ACTIVE_START 100 and BAND_LEAD 32: band b may start at line 68 + 32 b and no earlier, as the
// engine sees the line through the crossing.
ATW_TEST(band_lead_32, harness) {
  light_backpressure(harness.memory, harness.options().seed);
  FrameWatch watch(harness);
  LayoutSettings layout = latch_layout();
  layout.active_start = 100;
  atw::Config config = watch.make_config(layout);
  watch.add_config(config, "A");
  watch.program_and_enable(config);
  watch.start_display(kLineCycles, total_lines(config), 2000);
  const uint64_t vsync_time = harness.display.next_line_time(0);
  watch.send_pose(step_pose(4, 0x600), 0);

  wait_retired(harness, watch, 4, 60000);
  watch.finish_quiet();

  for (unsigned b = 0; b < 4; ++b) {
    const FrameWatch::Start& start = watch.starts()[b];
    const EngineWindow window = start_window(harness, vsync_time, config, b);
    const uint64_t earliest = window.first;
    std::printf(
        "band %u: may start at %llu, first record read %llu (+%lld), right-eye records "
        "%llu\n",
        b, (unsigned long long)earliest, (unsigned long long)start.cycle,
        (long long)(start.cycle - earliest), (unsigned long long)start.right_cycle);
    harness.check(start.cycle >= earliest,
                  "band " + std::to_string(b) + " read its first record before its start line");
    harness.check(start.cycle < window.last + 64,
                  "band " + std::to_string(b) + " idle engine took over 64 cycles to start");
    harness.check(start.right_cycle > start.cycle,
                  "band " + std::to_string(b) + " read right-eye records first");
  }

  // Output tiles of every band: left eye 0 to TX-1, then right eye 0 to TX-1
  const unsigned tiles = atw::tiles_per_row(config.out_width);
  std::vector<std::pair<unsigned, unsigned>> order;  // eye, tile per band, first burst of a tile
  for (const AxiBurstRecord& write : watch.writes()) {
    for (unsigned e = 0; e < 2; ++e) {
      const atw::EyeConfig& eye = config.eye[e];
      if (write.addr < eye.out_base ||
          write.addr >= eye.out_base + uint64_t(eye.out_pitch) * config.out_height)
        continue;
      uint64_t offset = write.addr - eye.out_base;
      unsigned tile = unsigned((offset % eye.out_pitch) / 128);
      if (order.empty() || order.back() != std::make_pair(e, tile)) order.push_back({e, tile});
    }
  }
  harness.check(order.size() == 4 * 2 * tiles,
                "output tiles written in " + std::to_string(order.size()) + " runs, expected " +
                    std::to_string(4 * 2 * tiles));
  for (size_t k = 0; k < order.size(); ++k) {
    unsigned eye = unsigned((k / tiles) % 2), tile = unsigned(k % tiles);
    harness.check(order[k] == std::make_pair(eye, tile),
                  "tile run " + std::to_string(k) + " is eye " + std::to_string(order[k].first) +
                      " tile " + std::to_string(order[k].second));
  }
}

// 1080P TIMING
// 1125 lines with ACTIVE_START 41 and BAND_LEAD 32, at a 256-pixel width with the line scaled
// to 4198 x 256 / 1920 = 560 cycles, so band 0 has the same 32 lines and the same share of
// them (24.4 lines at 1.2 pixels per clock). Bands 0 and 1 run, then ENABLE is cleared.
ATW_TEST(timing_1080p, harness) {
  target_backpressure(harness.memory);
  SceneSettings settings;
  settings.out_width = 256;
  settings.out_height = 1080;
  settings.display_cy = 32.0;
  settings.src_width = 384;
  settings.src_height = 160;
  settings.active_start = 41;
  settings.band_lead = 32;
  settings.cycles_per_line = 560;
  settings.total_lines = 1125;
  Scene scene(harness, settings);
  PoseAngles angles;
  angles.yaw = 2.0;
  angles.pitch = -1.0;
  std::vector<Pose> poses{make_pose(angles, 0x700), make_pose(angles, 0x701)};
  scene.load();
  scene.program();
  scene.start_display(2000);
  scene.disable_after_start(2);
  scene.run(poses, 2, 80000);
  scene.finish();

  const Scene::BandRecord& band = scene.done().front();
  const uint64_t vsync = harness.display.vsync_cycles().front();
  double lines = double(band.done_cycle - vsync) / settings.cycles_per_line;
  double rate = 2.0 * settings.out_width * 32 / double(band.done_cycle - band.start_cycle);
  std::printf("band 0: start line %u, done at line %.1f, deadline line %u, %.2f pixels per clock\n",
              atw::band_start_line(scene.config(), 0), lines, settings.active_start, rate);
  harness.check(!(band.status & BAND_LATE), "band 0 flagged late under 1080p timing");
  harness.check(lines < settings.active_start, "band 0 done after its deadline line");
}
