#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "Vatw_top.h"
#include "atw_regs.h"
#include "harness.h"
#include "recovery.h"
#include "scene.h"

namespace {

Pose reset_pose(unsigned index) {
  PoseAngles angles;
  angles.yaw = -2.0 + 1.5 * index;
  angles.pitch = 1.0 - 0.5 * index;
  angles.roll = -1.0;
  angles.ty = 2.0;
  return make_pose(angles, 0x3000 + 0x11 * index);
}

// Registers that hold their reset value after rst_n
void expect_reset_values(Harness& harness) {
  const struct {
    uint32_t offset;
    uint32_t value;
    const char* name;
  } registers[] = {
      {ATW_REG_ID, ATW_ID_VALUE, "ID"},
      {ATW_REG_CTRL, 0, "CTRL"},
      {ATW_REG_STATUS, 0, "STATUS"},
      {ATW_REG_COMMIT_STATUS, 0, "COMMIT_STATUS"},
      {ATW_REG_LAST_BAND, 0, "LAST_BAND"},
      {ATW_REG_LAST_TIMESTAMP, 0, "LAST_TIMESTAMP"},
      {ATW_REG_IRQ_RAW, 0, "IRQ_RAW"},
      {ATW_REG_IRQ_ENABLE, 0, "IRQ_ENABLE"},
      {ATW_REG_BANDS_DONE, 0, "BANDS_DONE"},
      {ATW_REG_POSES_ACCEPTED, 0, "POSES_ACCEPTED"},
      {ATW_REG_OUT_SIZE, 0, "OUT_SIZE"},
      {ATW_REG_STALE_LIMIT, 0, "STALE_LIMIT"},
      {ATW_REG_EYE(0) + ATW_EYE_SRC_BASE_LO, 0, "left SRC_BASE_LO"},
      {ATW_REG_EYE(1) + ATW_EYE_OUT_PITCH, 0, "right OUT_PITCH"},
  };
  for (const auto& reg : registers) expect_register(harness, reg.offset, reg.value, reg.name);
}

void expect_shadow(Harness& harness, const RecoveryBench& bench) {
  for (const atw::RegisterWrite& reg : bench.config().register_writes())
    expect_register(harness, reg.offset, reg.value, "configuration register " + hex32(reg.offset));
}

// rst_n for 16 cycles with the memory reset beside it, which the harness does while rst_n is low
void pulse_reset(Harness& harness, RecoveryBench& bench) {
  harness.check(!harness.apb.busy(), "APB access in progress at rst_n");
  const uint64_t dones = bench.total_dones();
  harness.set_reset(true);
  harness.step(16);
  harness.set_reset(false);
  bench.engine_reset();
  harness.check(bench.total_dones() == dones, "band_done during rst_n");
}

void clean_frame(Harness& harness, RecoveryBench& bench, const Pose& pose) {
  random_backpressure(harness.memory, harness.options().seed + bench.total_dones());
  bench.refresh_outputs();
  bench.write_config();
  bench.commit();
  bench.send_pose(pose);
  bench.start_display(4000);
  bench.enable();
  bench.run_frame(300000);
}

}  // namespace

// SOFT RESET UNDER TRAFFIC
// Frame 1 leaves values in the logs and counters. Frame 2 is cut by a soft reset in mid-band,
// with a pose beat waiting through the flush. Frame 3 runs on the kept configuration with no
// new commit (DR9) and must use that pose.
ATW_TEST(soft_reset_traffic, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  RecoveryBench bench(harness, recovery_settings());
  DrainWatch watch(harness, bench.traffic());
  bench.load();
  bench.write_config();
  bench.commit();

  // Frame 1 with one failing line and one failing write row
  const Pose first = reset_pose(0);
  std::map<uint64_t, unsigned> lines = lines_read(bench.config(), bench.render(first, 0), 0);
  harness.check(!lines.empty(), "scenario: band 0 reads no line");
  uint64_t line = lines.begin()->first;
  for (const auto& entry : lines)
    if (entry.second > lines[line]) line = entry.first;
  harness.memory.add_error(line, 64, AXI_SLVERR, true, false);
  harness.memory.add_error(atw::output_address(bench.config().eye[1], 64, 7), 4, AXI_DECERR,
                           false, true);
  bench.send_pose(first);
  bench.start_display(3000);
  bench.enable();
  bench.run_frame(300000);
  harness.memory.clear_errors();

  const uint32_t nonzero[] = {ATW_REG_LAST_BAND,        ATW_REG_LAST_TIMESTAMP,
                              ATW_REG_READ_ERROR_INFO,  ATW_REG_WRITE_ERROR_INFO,
                              ATW_REG_READ_ERROR_ADDR_LO, ATW_REG_WRITE_ERROR_ADDR_LO,
                              ATW_REG_BANDS_DONE,       ATW_REG_READ_ERRORS,
                              ATW_REG_WRITE_ERRORS,     ATW_REG_POSES_ACCEPTED,
                              ATW_REG_COMMIT_STATUS,    ATW_REG_IRQ_RAW};
  for (uint32_t offset : nonzero)
    harness.check(read_register(harness, offset, hex32(offset)) != 0,
                  "scenario: register " + hex32(offset) + " reads 0 before the soft reset");
  harness.apb.write(ATW_REG_IRQ_ENABLE, ATW_IRQ_SOFT_RESET_DONE);

  // Frame 2, cut in mid-band
  bench.start_busy_frame(reset_pose(1), 300000);
  const Pose third = reset_pose(2);
  unsigned packet = 0;
  watch.on_flush = [&](uint64_t cycle) {
    bench.engine_reset();
    packet = bench.send_pose(third, cycle + 1);
  };
  DrainRecord drain = watch.run(ATW_CTRL_ENABLE_MASK | ATW_CTRL_SOFT_RESET_MASK, 200000);
  watch.on_flush = nullptr;

  // The specification has SOFT_RESET self-clear after the rest of the sequence, so reads in the
  // first two cycles of SOFT_RESET_DONE may still show it running
  constexpr uint64_t kSelfClear = 2;
  uint64_t ended = 0;
  for (const DrainRecord::Read& read : drain.reads) {
    const std::string when = " at cycle " + std::to_string(read.cycle) + ", SOFT_RESET_DONE at " +
                             std::to_string(drain.done_cycle);
    const bool running = read.offset == ATW_REG_CTRL
                             ? (read.value & ATW_CTRL_SOFT_RESET_MASK) != 0
                             : (read.value & ATW_STATUS_STATE_MASK) == ATW_STATE_SOFT_RESET;
    if (read.cycle < drain.done_cycle) {
      harness.check(running, (read.offset == ATW_REG_CTRL ? "CTRL reads " : "STATUS reads ") +
                                 hex32(read.value) + when);
    } else if (!running) {
      if (!ended) ended = read.cycle;
      harness.check(read.value == 0, (read.offset == ATW_REG_CTRL ? "CTRL reads " : "STATUS reads ") +
                                         hex32(read.value) + when);
    } else {
      harness.check(!ended && read.cycle < drain.done_cycle + kSelfClear,
                    "soft reset still running" + when);
    }
  }
  std::printf("soft reset: first read showing the end at cycle %llu\n", (unsigned long long)ended);

  // Cleared and kept state
  const struct {
    uint32_t offset;
    const char* name;
  } cleared[] = {
      {ATW_REG_COMMIT_STATUS, "COMMIT_STATUS"},
      {ATW_REG_LAST_BAND, "LAST_BAND"},
      {ATW_REG_LAST_TIMESTAMP, "LAST_TIMESTAMP"},
      {ATW_REG_READ_ERROR_ADDR_LO, "READ_ERROR_ADDR_LO"},
      {ATW_REG_READ_ERROR_ADDR_HI, "READ_ERROR_ADDR_HI"},
      {ATW_REG_READ_ERROR_INFO, "READ_ERROR_INFO"},
      {ATW_REG_WRITE_ERROR_ADDR_LO, "WRITE_ERROR_ADDR_LO"},
      {ATW_REG_WRITE_ERROR_ADDR_HI, "WRITE_ERROR_ADDR_HI"},
      {ATW_REG_WRITE_ERROR_INFO, "WRITE_ERROR_INFO"},
      {ATW_REG_BANDS_DONE, "BANDS_DONE"},
      {ATW_REG_BANDS_STALE, "BANDS_STALE"},
      {ATW_REG_BANDS_LATE, "BANDS_LATE"},
      {ATW_REG_BANDS_DROPPED, "BANDS_DROPPED"},
      {ATW_REG_READ_ERRORS, "READ_ERRORS"},
      {ATW_REG_WRITE_ERRORS, "WRITE_ERRORS"},
      {ATW_REG_POSES_DROPPED, "POSES_DROPPED"},
  };
  for (const auto& reg : cleared) expect_register(harness, reg.offset, 0, reg.name);

  // The waiting pose completes right after the flush, and the specification does not say
  // whether the counter clear comes before or after that cycle
  uint32_t poses = read_register(harness, ATW_REG_POSES_ACCEPTED, "POSES_ACCEPTED");
  harness.check(poses <= 1, "POSES_ACCEPTED reads " + hex32(poses) + " after the soft reset");
  expect_register(harness, ATW_REG_IRQ_RAW, ATW_IRQ_SOFT_RESET_DONE, "IRQ_RAW");
  expect_register(harness, ATW_REG_IRQ_ENABLE, ATW_IRQ_SOFT_RESET_DONE, "IRQ_ENABLE");
  expect_shadow(harness, bench);

  // Frame 3 on the kept configuration, without a commit
  harness.apb.write(ATW_REG_IRQ_RAW, ATW_IRQ_ALL);
  harness.apb.write(ATW_REG_IRQ_ENABLE, 0);
  random_backpressure(harness.memory, harness.options().seed + 7);
  bench.refresh_outputs();
  bench.start_display(4000);
  bench.enable();
  bench.run_frame(300000);
  const Pose* used = bench.latched_pose(UINT64_MAX);
  harness.check(used && used->timestamp == third.timestamp, "frame 3 did not use the pose sent "
                                                            "through the flush");
  harness.step(3000);
  harness.check(harness.memory.idle(), "AXI traffic outstanding after frame 3");
  expect_register(harness, ATW_REG_STATUS, 0, "STATUS");
  expect_register(harness, ATW_REG_COMMIT_STATUS, 0, "COMMIT_STATUS");
  expect_register(harness, ATW_REG_BANDS_DONE, bench.bands(), "BANDS_DONE");
  expect_register(harness, ATW_REG_LAST_TIMESTAMP, third.timestamp, "LAST_TIMESTAMP");

  // The pose beat waited through the flush, so it goes in the first cycle TREADY is high
  const uint64_t accepted = harness.pose.sent_cycle(packet);
  watch.check_flush(drain);
  harness.check(accepted == drain.tready_low.back() + 2,
                "pose packet completed at cycle " + std::to_string(accepted) +
                    ", expected two beats from the first cycle TREADY is high again");
}

// RST_N UNDER TRAFFIC
// First in mid-traffic with the memory reset beside the block, then after an abort has drained
ATW_TEST(rst_n_traffic, harness) {
  RecoveryBench bench(harness, recovery_settings());
  DrainWatch watch(harness, bench.traffic());
  bench.load();
  bench.write_config();
  bench.commit();

  bench.start_busy_frame(reset_pose(0), 300000);
  std::printf("rst_n with %u fills and %llu writes outstanding\n",
              bench.traffic().fills_outstanding(),
              (unsigned long long)bench.traffic().writes_without_response());
  pulse_reset(harness, bench);
  expect_reset_values(harness);
  const uint64_t reads = bench.traffic().ar_accepted();
  harness.step(2000);
  harness.check(bench.traffic().ar_accepted() == reads && bench.traffic().aw_accepted() == 0,
                "AXI requests after rst_n with no configuration");
  clean_frame(harness, bench, reset_pose(1));

  // rst_n after an abort has drained
  harness.apb.write(ATW_REG_IRQ_ENABLE, ATW_IRQ_ABORT_DONE);
  bench.commit();
  bench.start_busy_frame(reset_pose(2), 300000);
  DrainRecord drain = watch.run(ATW_CTRL_ENABLE_MASK | ATW_CTRL_ABORT_MASK, 200000);
  harness.check(harness.memory.idle(), "memory busy after ABORT_DONE");
  pulse_reset(harness, bench);
  expect_reset_values(harness);
  clean_frame(harness, bench, reset_pose(3));
  harness.step(3000);
  harness.check(harness.memory.idle(), "AXI traffic outstanding after the last frame");
  expect_register(harness, ATW_REG_BANDS_DONE, bench.bands(), "BANDS_DONE");
  watch.check_flush(drain);
}

// FIRST CYCLE AFTER EACH RESET
// An APB read and a pose beat are presented in the first cycle after rst_n, after the flush
// of a soft reset and after the flush of an abort. The specification resets the engine for
// two cycles, so the first cycle after a flush is two cycles after TREADY falls.
ATW_TEST(first_cycle_after_reset, harness) {
  RecoveryBench bench(harness, recovery_settings());
  DrainWatch watch(harness, bench.traffic());
  bench.load();

  std::map<uint64_t, bool> tready;
  harness.add_monitor([&] { tready[harness.cycle()] = harness.dut().s_axis_pose_tready; });
  std::vector<std::string> late_accepts;

  // rst_n
  harness.apb.write(ATW_REG_STALE_LIMIT, 0x12345u);
  harness.set_reset(true);
  harness.step(16);
  const Pose first = reset_pose(0);
  unsigned ticket = harness.apb.post(false, ATW_REG_STALE_LIMIT);
  unsigned packet = bench.send_pose(first);
  const uint64_t start = harness.cycle();
  harness.set_reset(false);
  bench.engine_reset();
  harness.wait_for([&] { return harness.apb.done(ticket); }, 50, "APB read after rst_n");
  const ApbResult& result = harness.apb.result(ticket);
  harness.check(!result.slverr && !result.timeout && result.data == 0,
                "STALE_LIMIT read in the first cycle after rst_n returns " + hex32(result.data));
  harness.check(result.cycle == start + 1, "APB read after rst_n took wait states");
  harness.wait_for([&] { return harness.pose.idle(); }, 50, "pose packet after rst_n");
  if (!tready.at(start) || harness.pose.sent_cycle(packet) != start + 1)
    late_accepts.push_back(std::string("rst_n: TREADY ") + (tready.at(start) ? "high" : "low") +
                           " in the first cycle after it, packet completed at cycle " +
                           std::to_string(harness.pose.sent_cycle(packet)) + ", expected " +
                           std::to_string(start + 1));
  random_backpressure(harness.memory, harness.options().seed);
  bench.write_config();
  bench.commit();
  bench.start_display(4000);
  bench.enable();
  bench.run_frame(300000);

  // Soft reset, then abort
  const uint32_t sequences[] = {ATW_CTRL_SOFT_RESET_MASK, ATW_CTRL_ABORT_MASK};
  const uint32_t sources[] = {ATW_IRQ_SOFT_RESET_DONE, ATW_IRQ_ABORT_DONE};
  const char* names[] = {"soft reset", "abort"};
  const uint32_t out_size = bench.config().register_writes().front().value;
  uint64_t post_cycle = 0;
  bool posted = false;
  harness.add_monitor([&] {
    if (post_cycle && harness.cycle() == post_cycle && !posted) {
      ticket = harness.apb.post(false, ATW_REG_OUT_SIZE);
      posted = true;
    }
  });
  for (unsigned k = 0; k < 2; ++k) {
    const std::string name = names[k];
    harness.apb.write(ATW_REG_IRQ_RAW, ATW_IRQ_ALL);
    harness.apb.write(ATW_REG_IRQ_ENABLE, sources[k]);
    bench.start_busy_frame(reset_pose(1 + 2 * k), 300000);

    const Pose next = reset_pose(2 + 2 * k);
    uint64_t flush = 0;
    posted = false;
    packet = 0;
    watch.on_flush = [&](uint64_t cycle) {
      flush = cycle;
      post_cycle = cycle + 1;
      bench.engine_reset();
      packet = bench.send_pose(next, cycle + 2);
    };
    watch.run(ATW_CTRL_ENABLE_MASK | sequences[k], 200000, false);
    watch.on_flush = nullptr;
    harness.wait_for([&] { return posted && harness.apb.done(ticket); }, 100,
                     "APB read after the " + name);
    const ApbResult& read = harness.apb.result(ticket);
    harness.check(!read.slverr && read.data == out_size,
                  "OUT_SIZE read after the " + name + " returns " + hex32(read.data));
    harness.check(read.cycle == flush + 3, "APB read after the " + name + " took wait states");
    harness.wait_for([&] { return harness.pose.idle(); }, 100, "pose packet after the " + name);
    if (!tready.at(flush + 2) || harness.pose.sent_cycle(packet) != flush + 3)
      late_accepts.push_back(name + ": TREADY " + (tready.at(flush + 2) ? "high" : "low") +
                             " in the first cycle after the flush, packet completed at cycle " +
                             std::to_string(harness.pose.sent_cycle(packet)) + ", expected " +
                             std::to_string(flush + 3));
    post_cycle = 0;

    // The packet is the band's pose in the next frame
    harness.apb.write(ATW_REG_IRQ_ENABLE, 0);
    random_backpressure(harness.memory, harness.options().seed + 1 + k);
    bench.refresh_outputs();
    bench.start_display(4000);
    bench.enable();
    bench.run_frame(300000);
    const Pose* used = bench.latched_pose(UINT64_MAX);
    harness.check(used && used->timestamp == next.timestamp,
                  "frame after the " + name + " did not use the pose presented after it");
  }
  harness.step(3000);
  harness.check(harness.memory.idle(), "AXI traffic outstanding after the last frame");
  for (const std::string& text : late_accepts) std::printf("%s\n", text.c_str());
  harness.check(late_accepts.empty(), late_accepts.empty() ? "" : late_accepts.front());
}
