#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "atw_regs.h"
#include "harness.h"
#include "recovery.h"
#include "scene.h"

namespace {

Pose abort_pose(unsigned index) {
  PoseAngles angles;
  angles.yaw = 2.0 + index;
  angles.pitch = -1.0;
  angles.roll = 1.5;
  angles.tx = 3.0;
  return make_pose(angles, 0x200 + index);
}

}  // namespace

// ABORT WITH EVERY READ SLOT IN USE
// The abort is written once 32 fills (every fill ID below 32 read slots) are outstanding and at
// least one write burst is open. The scene never keeps more than about 45 fills in flight, so
// builds with 64 read slots abort at 32 as well. The frame after it runs with no pose, because the abort forgets the newest one.
ATW_TEST(abort_32_in_flight, harness) {
  congested_memory(harness.memory);
  RecoveryBench bench(harness, recovery_settings());
  DrainWatch watch(harness, bench.traffic());
  bench.load();
  bench.write_config();
  bench.commit();
  expect_register(harness, ATW_REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
  harness.apb.write(ATW_REG_IRQ_ENABLE, ATW_IRQ_ABORT_DONE);

  {
    atw::BandResult moved = bench.render(abort_pose(0), 0);
    atw::BandResult still = bench.render(Pose(), 0);
    unsigned differ = 0;
    for (size_t k = 0; k < moved.eye[0].pixels.size(); ++k)
      differ += moved.eye[0].pixels[k].rgba != still.eye[0].pixels[k].rgba;
    harness.check(differ > 1000, "scenario: identity and first pose give the same band");
  }

  bench.send_pose(abort_pose(0));
  bench.start_display(3000);
  bench.enable();
  bench.start_frame();

  AxiTraffic& traffic = bench.traffic();
  const unsigned target = std::min(kMaxReadBursts, 32u);
  harness.wait_for(
      [&] {
        return traffic.fills_outstanding() == target &&
               traffic.writes_without_response() > 0;
      },
      300000, std::to_string(target) + " fills outstanding with a write burst open");
  const unsigned memory_outstanding = harness.memory.stats().reads_outstanding;
  harness.check(memory_outstanding == target + traffic.plane_reads_outstanding(),
                "memory holds " + std::to_string(memory_outstanding) + " reads, expected " +
                    std::to_string(target));
  std::printf("abort with %u fills, %u plane reads, %llu writes without data, %llu without "
              "response\n",
              traffic.fills_outstanding(), traffic.plane_reads_outstanding(),
              (unsigned long long)traffic.writes_without_data(),
              (unsigned long long)traffic.writes_without_response());
  bench.stop_frame();
  const uint64_t aw_before = traffic.aw_accepted();

  DrainRecord drain = watch.run(ATW_CTRL_ENABLE_MASK | ATW_CTRL_ABORT_MASK, 200000);
  harness.check(traffic.w_last() == traffic.aw_accepted(),
                std::to_string(traffic.aw_accepted()) + " AW accepted but " +
                    std::to_string(traffic.w_last()) + " bursts of W data");
  harness.check(traffic.b_accepted() == traffic.aw_accepted(), "B responses missing");
  std::printf("%llu AW accepted after the abort was written\n",
              (unsigned long long)(traffic.aw_accepted() - aw_before));
  harness.check(drain.done_cycle > traffic.last_r_cycle() && drain.done_cycle > traffic.last_b_cycle(),
                "ABORT_DONE before the last R or B handshake");

  // CTRL and STATUS before and after the end. The CTRL and STATUS bits may follow the raw
  // ABORT_DONE bit by up to two cycles, a bound the specification does not give.
  constexpr uint64_t kSettle = 2;
  for (const DrainRecord::Read& read : drain.reads) {
    const std::string when = " at cycle " + std::to_string(read.cycle) + ", ABORT_DONE at " +
                             std::to_string(drain.done_cycle);
    const bool is_ctrl = read.offset == ATW_REG_CTRL;
    const uint32_t mask = is_ctrl ? ~0u
                                  : ATW_STATUS_STATE_MASK | ATW_STATUS_ABORT_DONE_MASK |
                                        ATW_STATUS_ARMED_MASK;
    const uint32_t running = is_ctrl ? ATW_CTRL_ENABLE_MASK | ATW_CTRL_ABORT_MASK : ATW_STATE_ABORTING;
    const uint32_t done = is_ctrl ? 0 : ATW_STATUS_ABORT_DONE_MASK;
    const uint32_t seen = read.value & mask;
    // ARMED is left out while the drain runs, because the specification does not say when
    // the abort disarms the frame
    const uint32_t seen_running = seen & ~ATW_STATUS_ARMED_MASK;
    bool ok = read.cycle < drain.done_cycle ? seen_running == running
              : read.cycle < drain.done_cycle + kSettle ? seen == done || seen_running == running
                                                          : seen == done;
    harness.check(ok, (is_ctrl ? "CTRL reads " : "STATUS reads ") + hex32(read.value) + when);
  }
  expect_register(harness, ATW_REG_IRQ_RAW, ATW_IRQ_ABORT_DONE | ATW_IRQ_COMMIT_APPLIED, "IRQ_RAW");
  expect_register(harness, ATW_REG_BANDS_DONE, 0, "BANDS_DONE");
  expect_register(harness, ATW_REG_BANDS_DROPPED, 0, "BANDS_DROPPED");

  // A commit, ENABLE and a frame at the next vsync
  bench.engine_reset();
  bench.refresh_outputs();
  random_backpressure(harness.memory, harness.options().seed);
  harness.apb.write(ATW_REG_IRQ_RAW, ATW_IRQ_ALL);
  harness.apb.write(ATW_REG_IRQ_ENABLE, 0);
  bench.start_display(4000);
  bench.commit();
  bench.enable();
  uint32_t status = read_register(harness, ATW_REG_STATUS, "STATUS");
  harness.check(!(status & ATW_STATUS_ABORT_DONE_MASK),
                "ABORT_DONE still set after ENABLE was written 1 (STATUS " + hex32(status) + ")");
  bench.run_frame(300000);

  harness.step(3000);
  harness.check(harness.memory.idle(), "AXI traffic outstanding after the frame");
  expect_register(harness, ATW_REG_STATUS, 0, "STATUS");
  expect_register(harness, ATW_REG_BANDS_DONE, bench.bands(), "BANDS_DONE");
  std::printf("drain: %llu cycles from the CTRL write to ABORT_DONE\n",
              (unsigned long long)(drain.done_cycle - drain.request_cycle));
  watch.check_flush(drain);
}
