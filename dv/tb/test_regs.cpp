#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vatw_top.h"
#include "atw_regs.h"
#include "harness.h"
#include "regs_helpers.h"
#include "scene.h"

namespace {

constexpr unsigned kLineCycles = 200;
constexpr uint64_t kFrameLimit = 200000;

// Expected value of a register after a write with strobes
uint32_t merge(uint32_t old_value, uint32_t data, uint32_t strb, uint32_t writable) {
  uint32_t mask = strobe_mask(strb);
  return ((old_value & ~mask) | (data & mask)) & writable;
}

void quiet_reset(Harness& harness) {
  harness.wait_for([&] { return harness.memory.idle() && !harness.apb.busy(); }, 200000,
                   "idle AXI before rst_n");
  harness.reset();
}

// IRQ_STATUS read with the irq level of the cycle that completed it
uint32_t read_status_checked(Harness& harness, ApbWatch& watch, const std::string& when) {
  ApbResult result = apb_access(harness, false, ATW_REG_IRQ_STATUS, 0);
  harness.check(!result.slverr, "PSLVERR on IRQ_STATUS");
  bool level = watch.irq_at(result.cycle);
  if (level != (result.data != 0))
    harness.fail("irq is " + std::to_string(level) + " while IRQ_STATUS reads " +
                 hex32(result.data) + " " + when);
  return result.data;
}

// IRQ_RAW has the bits, IRQ_STATUS is IRQ_RAW and IRQ_ENABLE, irq follows IRQ_STATUS, and W1C
// clears exactly the bits written. Leaves IRQ_RAW clear.
void check_interrupt(Harness& harness, ApbWatch& watch, uint32_t bits, const std::string& source,
                     bool enabled) {
  const std::string when = "after " + source + (enabled ? " (enabled)" : " (disabled)");
  uint32_t enable = reg_read(harness, ATW_REG_IRQ_ENABLE);
  harness.check(enable == (enabled ? bits : 0u), "IRQ_ENABLE reads " + hex32(enable) + " " + when);
  uint32_t raw = reg_read(harness, ATW_REG_IRQ_RAW);
  if ((raw & bits) != bits)
    harness.fail("IRQ_RAW reads " + hex32(raw) + ", missing " + hex32(bits) + " " + when);
  uint32_t status = read_status_checked(harness, watch, when);
  harness.check(status == (raw & enable),
                "IRQ_STATUS reads " + hex32(status) + " with IRQ_RAW " + hex32(raw) +
                    " and IRQ_ENABLE " + hex32(enable) + " " + when);

  if (!enabled) {
    reg_write(harness, ATW_REG_IRQ_ENABLE, bits);
    status = read_status_checked(harness, watch, when + ", once enabled");
    harness.check(status == bits, "IRQ_STATUS reads " + hex32(status) + " once " + hex32(bits) +
                                      " is enabled " + when);
    enable = bits;
  }

  // Clear the other bits first, then each of these alone
  reg_write(harness, ATW_REG_IRQ_RAW, ATW_IRQ_ALL & ~bits);
  uint32_t expected = raw & bits;
  reg_expect(harness, ATW_REG_IRQ_RAW, expected, "after W1C of every other bit " + when);
  for (unsigned bit = 0; bit < 11; ++bit) {
    if (!(bits & (1u << bit))) continue;
    reg_write(harness, ATW_REG_IRQ_RAW, 1u << bit);
    expected &= ~(1u << bit);
    reg_expect(harness, ATW_REG_IRQ_RAW, expected, "after W1C of bit " + std::to_string(bit) +
                                                       " " + when);
    status = read_status_checked(harness, watch, "after W1C of bit " + std::to_string(bit) + " " +
                                                     when);
    harness.check(status == (expected & enable), "IRQ_STATUS reads " + hex32(status) +
                                                     " after W1C " + when);
  }
  reg_write(harness, ATW_REG_IRQ_ENABLE, 0);
}

// Runs the event twice: once with the source disabled, once enabled, and checks irq rose
// after the second
void check_source(Harness& harness, ApbWatch& watch, uint32_t bits, const std::string& source,
                  const std::function<void(unsigned)>& cause) {
  reg_write(harness, ATW_REG_IRQ_ENABLE, 0);
  reg_write(harness, ATW_REG_IRQ_RAW, ATW_IRQ_ALL);
  cause(0);
  check_interrupt(harness, watch, bits, source, false);

  reg_write(harness, ATW_REG_IRQ_RAW, ATW_IRQ_ALL);
  reg_write(harness, ATW_REG_IRQ_ENABLE, bits);
  ApbResult cleared = apb_access(harness, false, ATW_REG_IRQ_STATUS, 0);
  harness.check(cleared.data == 0 && !watch.irq_at(cleared.cycle),
                "IRQ_STATUS " + hex32(cleared.data) + " before the second " + source);
  cause(1);
  harness.step(2);
  harness.check(watch.irq_rise(cleared.cycle) != UINT64_MAX, "irq never rose for " + source);
  check_interrupt(harness, watch, bits, source, true);
}

void poll_clear(Harness& harness, uint32_t offset, uint32_t mask, const std::string& what) {
  for (unsigned k = 0; k < 20000; ++k)
    if (!(reg_read(harness, offset) & mask)) return;
  harness.fail(what + " never ended");
}

unsigned expected_late(const RegsRig& rig, const BandDone& done, uint64_t epoch) {
  unsigned deadline = atw::band_deadline_line(rig.config(), done.band);
  return atw::band_late(deadline, epoch, done.line, done.vsyncs) ? BAND_LATE : 0u;
}

void check_band_status(Harness& harness, const RegsRig& rig, size_t index, unsigned expected,
                       const std::string& why) {
  const BandDone& done = rig.done(index);
  harness.check(done.status == expected, "scenario: band " + std::to_string(done.band) +
                                             " done with status " + hex32(done.status) +
                                             ", expected " + hex32(expected) + " (" + why + ")");
}

// Starts a frame at the next vsync with the rig's configuration and ENABLE set
void start_frame(RegsRig& rig, unsigned total_lines) {
  rig.write_config();
  rig.commit_valid();
  rig.start_display(kLineCycles, total_lines, 500);
  rig.enable(true);
}

unsigned default_lines(const RegsRig& rig) {
  return rig.config().active_start + rig.config().out_height + 4;
}

}  // namespace

// RESET VALUES AND REFUSED ACCESSES
ATW_TEST(regs_reset_values, harness) {
  ApbWatch watch(harness);
  harness.display.set_running(false);

  auto check_map = [&](const std::string& when) {
    for (const RegisterInfo& reg : register_map()) {
      if (reg.access == Access::kWriteOnly) continue;
      reg_expect(harness, reg.offset, reg.reset, when);
    }
  };
  check_map("after rst_n");

  for (const RegisterInfo& reg : register_map()) {
    if (reg.access == Access::kWriteOnly) {
      ApbResult result = apb_access(harness, false, reg.offset, 0);
      harness.check(result.slverr, "no PSLVERR on a read of write-only " + reg.name);
    } else if (reg.access == Access::kReadOnly) {
      ApbResult result = apb_access(harness, true, reg.offset, 0xffffffffu);
      harness.check(result.slverr, "no PSLVERR on a write of read-only " + reg.name);
      reg_expect(harness, reg.offset, reg.reset, "after a refused write");
    }
  }

  unsigned unmapped = 0;
  for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
    if (find_register(offset)) continue;
    ++unmapped;
    ApbResult read = apb_access(harness, false, offset, 0);
    harness.check(read.slverr, "no PSLVERR on a read of unmapped " + hex32(offset));
    harness.check(read.data == 0, "unmapped " + hex32(offset) + " reads " + hex32(read.data));
    ApbResult write = apb_access(harness, true, offset, 0xffffffffu);
    harness.check(write.slverr, "no PSLVERR on a write of unmapped " + hex32(offset));
  }
  check_map("after writes of all ones to every unmapped and read-only address");
  harness.check(harness.memory.stats().read_bursts == 0 && harness.bands().empty(),
                "engine activity after refused writes");
  watch.check_wait_states();
  std::printf("%zu registers, %u unmapped words\n", register_map().size(), unmapped);
}

// READ-WRITE FIELDS, STROBES, PPROT AND WAIT STATES
ATW_TEST(regs_access, harness) {
  ApbWatch watch(harness);
  harness.display.set_running(false);
  uint32_t prot = 0;

  // Every PPROT value in turn on every access of the test
  auto write = [&](uint32_t offset, uint32_t data, uint32_t strb) {
    ApbResult result = apb_access(harness, true, offset, data, strb, prot++ & 7);
    harness.check(!result.slverr, "PSLVERR on a write of " + register_name(offset));
  };
  auto read = [&](uint32_t offset) {
    ApbResult result = apb_access(harness, false, offset, 0, 0xf, prot++ & 7);
    harness.check(!result.slverr, "PSLVERR on a read of " + register_name(offset));
    return result.data;
  };

  // Ones and zeros under every PSTRB on every register, a bit walked through every byte at
  // once under every PSTRB on a sample, and a single bit walked with all strobes everywhere
  std::vector<uint32_t> walk;
  for (unsigned bit = 0; bit < 8; ++bit) walk.push_back(0x01010101u << bit);
  const std::set<uint32_t> sample = {
      ATW_REG_CTRL, ATW_REG_IRQ_ENABLE, ATW_REG_OUT_SIZE, ATW_REG_TIMING, ATW_REG_STALE_LIMIT,
      ATW_REG_EYE(0) + ATW_EYE_A(0), ATW_REG_EYE(1) + ATW_EYE_B(8),
      ATW_REG_EYE(0) + ATW_EYE_SRC_SIZE, ATW_REG_EYE(1) + ATW_EYE_SRC_SIZE,
      ATW_REG_EYE(0) + ATW_EYE_SRC_BASE_HI, ATW_REG_EYE(1) + ATW_EYE_OUT_PITCH};
  unsigned checks = 0;
  for (const RegisterInfo& reg : register_map()) {
    if (reg.access != Access::kReadWrite) continue;
    // CTRL keeps ABORT and SOFT_RESET at 0, because a 1 starts a sequence
    const uint32_t allowed =
        reg.offset == ATW_REG_CTRL ? ~(ATW_CTRL_ABORT_MASK | ATW_CTRL_SOFT_RESET_MASK) : ~0u;
    auto check_write = [&](uint32_t background, uint32_t data, uint32_t strb) {
      background &= allowed;
      data &= allowed;
      write(reg.offset, background, 0xf);
      write(reg.offset, data, strb);
      uint32_t expected = merge(background & reg.writable, data, strb, reg.writable);
      uint32_t value = read(reg.offset);
      if (value != expected)
        harness.fail(reg.name + " reads " + hex32(value) + " after " + hex32(background) +
                     " and then " + hex32(data) + " with PSTRB " + std::to_string(strb) +
                     ", expected " + hex32(expected));
      ++checks;
    };
    std::vector<uint32_t> patterns = {0xffffffffu, 0};
    if (sample.count(reg.offset)) patterns.insert(patterns.end(), walk.begin(), walk.end());
    for (uint32_t pattern : patterns)
      for (uint32_t strb = 0; strb < 16; ++strb) check_write(~pattern, pattern, strb);
    for (unsigned bit = 0; bit < 32; ++bit) check_write(0, 1u << bit, 0xf);
  }

  // paddr[1:0] is ignored
  for (uint32_t low = 1; low < 4; ++low) {
    harness.check(read(ATW_REG_ID + low) == ATW_ID_VALUE, "ID at byte offset " +
                                                              std::to_string(low));
    write(ATW_REG_STALE_LIMIT + low, 0x5a000000u | low, 0xf);
    harness.check(read(ATW_REG_STALE_LIMIT) == (0x5a000000u | low),
                  "STALE_LIMIT written at byte offset " + std::to_string(low));
  }

  // Sources for IRQ_RAW: a rejected commit, an abort and a framing error
  write(ATW_REG_OUT_SIZE, 0, 0xf);
  write(ATW_REG_IRQ_RAW, ATW_IRQ_ALL, 0xf);
  write(ATW_REG_COMMIT, ATW_COMMIT_GO_MASK, 0xe);
  harness.check(read(ATW_REG_IRQ_RAW) == 0, "COMMIT with PSTRB 1110 ran a commit");
  harness.check(read(ATW_REG_COMMIT_STATUS) == 0, "COMMIT with PSTRB 1110 changed COMMIT_STATUS");
  write(ATW_REG_COMMIT, ATW_COMMIT_GO_MASK, 0x1);
  write(ATW_REG_CTRL, ATW_CTRL_ABORT_MASK, 0xf);
  poll_clear(harness, ATW_REG_CTRL, ATW_CTRL_ABORT_MASK, "abort");
  harness.pose.send_short(Pose(), harness.cycle());
  harness.pose.send(Pose(), harness.cycle());
  harness.wait_for([&] { return harness.pose.idle(); }, 100, "pose packets");
  harness.step(8);
  const uint32_t sources = ATW_IRQ_COMMIT_REJECTED | ATW_IRQ_ABORT_DONE | ATW_IRQ_POSE_ERROR;
  uint32_t raw = read(ATW_REG_IRQ_RAW);
  harness.check(raw == sources, "IRQ_RAW reads " + hex32(raw) + ", expected " + hex32(sources));

  // W1C under PSTRB
  const struct {
    uint32_t data, strb, expected;
  } clears[] = {
      {ATW_IRQ_ALL, 0x0, sources},
      {ATW_IRQ_ALL, 0xc, sources},
      {ATW_IRQ_ALL, 0x2, sources & 0xffu},
      {ATW_IRQ_COMMIT_REJECTED, 0x1, ATW_IRQ_ABORT_DONE},
      {0, 0xf, ATW_IRQ_ABORT_DONE},
      {ATW_IRQ_ALL, 0x1, 0},
  };
  for (const auto& clear : clears) {
    write(ATW_REG_IRQ_RAW, clear.data, clear.strb);
    raw = read(ATW_REG_IRQ_RAW);
    harness.check(raw == clear.expected, "IRQ_RAW reads " + hex32(raw) + " after W1C of " +
                                             hex32(clear.data) + " with PSTRB " +
                                             std::to_string(clear.strb) + ", expected " +
                                             hex32(clear.expected));
  }

  // COUNTER_CLEAR under PSTRB, and its reserved bits
  const uint32_t dropped_bit = (ATW_REG_POSES_DROPPED - ATW_REG_BANDS_DONE) / 4;
  const uint32_t accepted_bit = (ATW_REG_POSES_ACCEPTED - ATW_REG_BANDS_DONE) / 4;
  harness.check(read(ATW_REG_POSES_DROPPED) == 1 && read(ATW_REG_POSES_ACCEPTED) == 1,
                "pose counters do not read 1 after one good and one short packet");
  write(ATW_REG_COUNTER_CLEAR, 0xffffff00u, 0xf);
  write(ATW_REG_COUNTER_CLEAR, 0xffffffffu, 0xe);
  harness.check(read(ATW_REG_POSES_DROPPED) == 1 && read(ATW_REG_POSES_ACCEPTED) == 1,
                "COUNTER_CLEAR cleared a counter through reserved bits or unselected bytes");
  write(ATW_REG_COUNTER_CLEAR, 1u << dropped_bit, 0x1);
  harness.check(read(ATW_REG_POSES_DROPPED) == 0, "POSES_DROPPED not cleared");
  harness.check(read(ATW_REG_POSES_ACCEPTED) == 1, "POSES_ACCEPTED cleared with POSES_DROPPED");
  write(ATW_REG_COUNTER_CLEAR, 1u << accepted_bit, 0x1);
  harness.check(read(ATW_REG_POSES_ACCEPTED) == 0, "POSES_ACCEPTED not cleared");

  unsigned commit_waits = watch.check_wait_states();
  std::printf("%u strobe checks, %zu transfers, COMMIT took %u wait states at most\n", checks,
              watch.transfers().size(), commit_waits);
}

// REGISTER HEADER AGAINST THE BLOCK
ATW_TEST(regs_header, harness) {
  ApbWatch watch(harness);
  harness.display.set_running(false);

  // Offsets and fields of the interface document
  const struct {
    uint32_t header, document;
    const char* name;
  } constants[] = {
      {ATW_REG_ID, 0x000, "ID"},
      {ATW_REG_CTRL, 0x004, "CTRL"},
      {ATW_REG_STATUS, 0x008, "STATUS"},
      {ATW_REG_COMMIT, 0x00c, "COMMIT"},
      {ATW_REG_COMMIT_STATUS, 0x010, "COMMIT_STATUS"},
      {ATW_REG_LAST_BAND, 0x014, "LAST_BAND"},
      {ATW_REG_LAST_TIMESTAMP, 0x018, "LAST_TIMESTAMP"},
      {ATW_REG_IRQ_RAW, 0x020, "IRQ_RAW"},
      {ATW_REG_IRQ_ENABLE, 0x024, "IRQ_ENABLE"},
      {ATW_REG_IRQ_STATUS, 0x028, "IRQ_STATUS"},
      {ATW_REG_READ_ERROR_ADDR_LO, 0x030, "READ_ERROR_ADDR_LO"},
      {ATW_REG_READ_ERROR_ADDR_HI, 0x034, "READ_ERROR_ADDR_HI"},
      {ATW_REG_READ_ERROR_INFO, 0x038, "READ_ERROR_INFO"},
      {ATW_REG_WRITE_ERROR_ADDR_LO, 0x03c, "WRITE_ERROR_ADDR_LO"},
      {ATW_REG_WRITE_ERROR_ADDR_HI, 0x040, "WRITE_ERROR_ADDR_HI"},
      {ATW_REG_WRITE_ERROR_INFO, 0x044, "WRITE_ERROR_INFO"},
      {ATW_REG_ERROR_LOG_CLEAR, 0x048, "ERROR_LOG_CLEAR"},
      {ATW_REG_BANDS_DONE, 0x080, "BANDS_DONE"},
      {ATW_REG_BANDS_STALE, 0x084, "BANDS_STALE"},
      {ATW_REG_BANDS_LATE, 0x088, "BANDS_LATE"},
      {ATW_REG_BANDS_DROPPED, 0x08c, "BANDS_DROPPED"},
      {ATW_REG_READ_ERRORS, 0x090, "READ_ERRORS"},
      {ATW_REG_WRITE_ERRORS, 0x094, "WRITE_ERRORS"},
      {ATW_REG_POSES_ACCEPTED, 0x098, "POSES_ACCEPTED"},
      {ATW_REG_POSES_DROPPED, 0x09c, "POSES_DROPPED"},
      {ATW_REG_COUNTER_CLEAR, 0x0a0, "COUNTER_CLEAR"},
      {ATW_COUNTERS, 8, "ATW_COUNTERS"},
      {ATW_REG_OUT_SIZE, 0x100, "OUT_SIZE"},
      {ATW_REG_TIMING, 0x104, "TIMING"},
      {ATW_REG_STALE_LIMIT, 0x108, "STALE_LIMIT"},
      {ATW_REG_EYE(0), 0x200, "ATW_REG_EYE(0)"},
      {ATW_REG_EYE(1), 0x300, "ATW_REG_EYE(1)"},
      {ATW_EYE_A(8), 0x20, "A22"},
      {ATW_EYE_B(0), 0x24, "B00"},
      {ATW_EYE_B(8), 0x44, "B22"},
      {ATW_EYE_SRC_BASE_LO, 0x48, "SRC_BASE_LO"},
      {ATW_EYE_SRC_BASE_HI, 0x4c, "SRC_BASE_HI"},
      {ATW_EYE_SRC_SIZE, 0x50, "SRC_SIZE"},
      {ATW_EYE_SRC_PITCH, 0x54, "SRC_PITCH"},
      {ATW_EYE_PLANE_BASE_LO, 0x58, "PLANE_BASE_LO"},
      {ATW_EYE_PLANE_BASE_HI, 0x5c, "PLANE_BASE_HI"},
      {ATW_EYE_OUT_BASE_LO, 0x60, "OUT_BASE_LO"},
      {ATW_EYE_OUT_BASE_HI, 0x64, "OUT_BASE_HI"},
      {ATW_EYE_OUT_PITCH, 0x68, "OUT_PITCH"},
      {ATW_ID_VALUE, 0x41545701u, "ATW_ID_VALUE"},
      {ATW_CTRL_ENABLE_MASK, 0x1, "CTRL.ENABLE"},
      {ATW_CTRL_ABORT_MASK, 0x2, "CTRL.ABORT"},
      {ATW_CTRL_SOFT_RESET_MASK, 0x4, "CTRL.SOFT_RESET"},
      {ATW_STATUS_STATE_MASK, 0x3, "STATUS.STATE"},
      {ATW_STATUS_ABORT_DONE_MASK, 0x4, "STATUS.ABORT_DONE"},
      {ATW_STATUS_ARMED_MASK, 0x8, "STATUS.ARMED"},
      {ATW_STATUS_SET_DUE_MASK, 0x10, "STATUS.SET_DUE"},
      {ATW_COMMIT_GO_MASK, 0x1, "COMMIT.GO"},
      {ATW_COMMIT_STATUS_RESULT_MASK, 0x3, "COMMIT_STATUS.RESULT"},
      {ATW_COMMIT_STATUS_RULE_MASK, 0xff00, "COMMIT_STATUS.RULE"},
      {ATW_COMMIT_STATUS_RULE_EYE_MASK, 0x10000, "COMMIT_STATUS.RULE_EYE"},
      {ATW_LAST_BAND_BAND_MASK, 0x3f, "LAST_BAND.BAND"},
      {ATW_LAST_BAND_STATUS_MASK, 0xf00, "LAST_BAND.STATUS"},
      {ATW_LAST_BAND_VALID_MASK, 0x80000000u, "LAST_BAND.VALID"},
      {ATW_ERROR_INFO_BAND_MASK, 0x3f, "ERROR_INFO.BAND"},
      {ATW_ERROR_INFO_VALID_MASK, 0x80000000u, "ERROR_INFO.VALID"},
      {ATW_ERROR_LOG_CLEAR_READ_MASK, 0x1, "ERROR_LOG_CLEAR.READ"},
      {ATW_ERROR_LOG_CLEAR_WRITE_MASK, 0x2, "ERROR_LOG_CLEAR.WRITE"},
      {ATW_SIZE_WIDTH_MASK, 0xfff, "WIDTH"},
      {ATW_SIZE_HEIGHT_MASK, 0xfff0000, "HEIGHT"},
      {ATW_TIMING_ACTIVE_START_MASK, 0xfff, "ACTIVE_START"},
      {ATW_TIMING_BAND_LEAD_MASK, 0x3f0000, "BAND_LEAD"},
      {ATW_IRQ_ALL, 0x7ff, "ATW_IRQ_ALL"},
      {ATW_IRQ_POSE_ERROR, 1u << 10, "ATW_IRQ_POSE_ERROR"},
      {ATW_BAND_STALE_MASK | ATW_BAND_LATE_MASK << 4 | ATW_BAND_READ_ERROR_MASK << 8 |
           ATW_BAND_WRITE_ERROR_MASK << 12,
       0x8421, "band status bits"},
  };
  for (const auto& constant : constants)
    if (constant.header != constant.document)
      harness.fail(std::string("header gives ") + constant.name + " as " + hex32(constant.header) +
                   ", the interface document " + hex32(constant.document));

  // Shifts agree with masks
  const struct {
    uint32_t mask;
    unsigned shift;
    const char* name;
  } fields[] = {
      {ATW_CTRL_ENABLE_MASK, ATW_CTRL_ENABLE_SHIFT, "CTRL.ENABLE"},
      {ATW_CTRL_ABORT_MASK, ATW_CTRL_ABORT_SHIFT, "CTRL.ABORT"},
      {ATW_CTRL_SOFT_RESET_MASK, ATW_CTRL_SOFT_RESET_SHIFT, "CTRL.SOFT_RESET"},
      {ATW_STATUS_STATE_MASK, ATW_STATUS_STATE_SHIFT, "STATUS.STATE"},
      {ATW_STATUS_ABORT_DONE_MASK, ATW_STATUS_ABORT_DONE_SHIFT, "STATUS.ABORT_DONE"},
      {ATW_STATUS_ARMED_MASK, ATW_STATUS_ARMED_SHIFT, "STATUS.ARMED"},
      {ATW_STATUS_SET_DUE_MASK, ATW_STATUS_SET_DUE_SHIFT, "STATUS.SET_DUE"},
      {ATW_COMMIT_GO_MASK, ATW_COMMIT_GO_SHIFT, "COMMIT.GO"},
      {ATW_COMMIT_STATUS_RESULT_MASK, ATW_COMMIT_STATUS_RESULT_SHIFT, "RESULT"},
      {ATW_COMMIT_STATUS_RULE_MASK, ATW_COMMIT_STATUS_RULE_SHIFT, "RULE"},
      {ATW_COMMIT_STATUS_RULE_EYE_MASK, ATW_COMMIT_STATUS_RULE_EYE_SHIFT, "RULE_EYE"},
      {ATW_LAST_BAND_BAND_MASK, ATW_LAST_BAND_BAND_SHIFT, "LAST_BAND.BAND"},
      {ATW_LAST_BAND_STATUS_MASK, ATW_LAST_BAND_STATUS_SHIFT, "LAST_BAND.STATUS"},
      {ATW_LAST_BAND_VALID_MASK, ATW_LAST_BAND_VALID_SHIFT, "LAST_BAND.VALID"},
      {ATW_ERROR_INFO_BAND_MASK, ATW_ERROR_INFO_BAND_SHIFT, "ERROR_INFO.BAND"},
      {ATW_ERROR_INFO_VALID_MASK, ATW_ERROR_INFO_VALID_SHIFT, "ERROR_INFO.VALID"},
      {ATW_SIZE_WIDTH_MASK, ATW_SIZE_WIDTH_SHIFT, "WIDTH"},
      {ATW_SIZE_HEIGHT_MASK, ATW_SIZE_HEIGHT_SHIFT, "HEIGHT"},
      {ATW_TIMING_ACTIVE_START_MASK, ATW_TIMING_ACTIVE_START_SHIFT, "ACTIVE_START"},
      {ATW_TIMING_BAND_LEAD_MASK, ATW_TIMING_BAND_LEAD_SHIFT, "BAND_LEAD"},
  };
  for (const auto& f : fields) {
    uint32_t low = f.mask >> f.shift;
    if (!(low & 1) || (low & (low + 1)) || (low << f.shift) != f.mask)
      harness.fail(std::string("header mask and shift of ") + f.name + " disagree");
  }

  // Every read-write register through the header: distinct values, so two names on one
  // offset show, then all ones, which must read back as the header's fields exactly
  struct Writable {
    uint32_t offset;
    uint32_t fields;
  };
  std::vector<Writable> writable = {
      {ATW_REG_IRQ_ENABLE, ATW_IRQ_ALL},
      {ATW_REG_OUT_SIZE, ATW_SIZE_WIDTH_MASK | ATW_SIZE_HEIGHT_MASK},
      {ATW_REG_TIMING, ATW_TIMING_ACTIVE_START_MASK | ATW_TIMING_BAND_LEAD_MASK},
      {ATW_REG_STALE_LIMIT, 0xffffffffu},
  };
  for (unsigned e = 0; e < 2; ++e) {
    const uint32_t base = ATW_REG_EYE(e);
    for (unsigned k = 0; k < 9; ++k) writable.push_back({base + ATW_EYE_A(k), 0xffffffffu});
    for (unsigned k = 0; k < 9; ++k) writable.push_back({base + ATW_EYE_B(k), 0xffffffffu});
    for (uint32_t offset : {ATW_EYE_SRC_BASE_LO, ATW_EYE_SRC_BASE_HI, ATW_EYE_SRC_PITCH,
                            ATW_EYE_PLANE_BASE_LO, ATW_EYE_PLANE_BASE_HI, ATW_EYE_OUT_BASE_LO,
                            ATW_EYE_OUT_BASE_HI, ATW_EYE_OUT_PITCH})
      writable.push_back({base + offset, 0xffffffffu});
    writable.push_back({base + ATW_EYE_SRC_SIZE, ATW_SIZE_WIDTH_MASK | ATW_SIZE_HEIGHT_MASK});
  }
  auto distinct = [](uint32_t offset) { return (offset * 0x9e3779b1u) ^ 0x5a5a0000u; };
  for (const Writable& reg : writable) reg_write(harness, reg.offset, distinct(reg.offset));
  for (const Writable& reg : writable)
    reg_expect(harness, reg.offset, distinct(reg.offset) & reg.fields, "after distinct writes");
  for (const Writable& reg : writable) {
    reg_write(harness, reg.offset, 0xffffffffu);
    reg_expect(harness, reg.offset, reg.fields, "after all ones, against the header's fields");
  }

  // Field round trip through shifts and masks
  auto size_word = [](unsigned width, unsigned height) {
    return ((width << ATW_SIZE_WIDTH_SHIFT) & ATW_SIZE_WIDTH_MASK) |
           ((height << ATW_SIZE_HEIGHT_SHIFT) & ATW_SIZE_HEIGHT_MASK);
  };
  for (unsigned value : {1u, 0x555u, 0xaaau, 0xfffu}) {
    reg_write(harness, ATW_REG_OUT_SIZE, size_word(value, 0xfffu - value));
    uint32_t size = reg_read(harness, ATW_REG_OUT_SIZE);
    harness.check(field(size, ATW_SIZE_WIDTH_MASK, ATW_SIZE_WIDTH_SHIFT) == value &&
                      field(size, ATW_SIZE_HEIGHT_MASK, ATW_SIZE_HEIGHT_SHIFT) == 0xfffu - value,
                  "OUT_SIZE fields read " + hex32(size));
    unsigned lead = value & 0x3fu;
    reg_write(harness, ATW_REG_TIMING,
              ((value << ATW_TIMING_ACTIVE_START_SHIFT) & ATW_TIMING_ACTIVE_START_MASK) |
                  ((lead << ATW_TIMING_BAND_LEAD_SHIFT) & ATW_TIMING_BAND_LEAD_MASK));
    uint32_t timing = reg_read(harness, ATW_REG_TIMING);
    harness.check(field(timing, ATW_TIMING_ACTIVE_START_MASK, ATW_TIMING_ACTIVE_START_SHIFT) ==
                          value &&
                      field(timing, ATW_TIMING_BAND_LEAD_MASK, ATW_TIMING_BAND_LEAD_SHIFT) == lead,
                  "TIMING fields read " + hex32(timing));
  }

  // ATW_REG_EYE(e): both eyes programmed differently, each reads back its own
  RegsRig rig(harness, RigSettings());
  atw::Config both = rig.config();
  both.eye[1].src_width = 40;
  both.eye[1].src_height = 24;
  for (unsigned k = 0; k < 9; ++k) {
    both.eye[1].a[k] ^= 0x20202 << (k % 4);
    both.eye[1].b[k] ^= 0x10101 << (k % 4);
  }
  both.eye[1].src_base += uint64_t(2) << 32;
  both.eye[1].plane_base += uint64_t(3) << 32;
  both.eye[1].out_base += uint64_t(4) << 32;
  both.eye[1].src_pitch += 256;
  both.eye[1].out_pitch += 128;
  const std::vector<atw::RegisterWrite> writes = both.register_writes();
  for (const atw::RegisterWrite& reg : writes) reg_write(harness, reg.offset, reg.value);
  unsigned differing = 0;
  for (const atw::RegisterWrite& reg : writes) {
    reg_expect(harness, reg.offset, reg.value, "after both eyes were programmed");
    if (reg.offset >= ATW_REG_EYE(0) && reg.offset < ATW_REG_EYE(1)) {
      uint32_t right = reg_read(harness, reg.offset + ATW_REG_EYE(1) - ATW_REG_EYE(0));
      differing += right != reg.value;
    }
  }
  harness.check(differing == 27, "scenario: only " + std::to_string(differing) +
                                     " eye registers differ between the eyes");

  // Field meaning: one field broken through the header, validation names its rule
  const atw::Config valid = rig.config();
  for (const atw::RegisterWrite& reg : valid.register_writes())
    reg_write(harness, reg.offset, reg.value);
  struct Breakage {
    const char* name;
    uint32_t offset;
    uint32_t value;
    unsigned rule;
    std::function<void(atw::Config&)> model;
  };
  std::vector<Breakage> cases = {
      {"OUT_SIZE.WIDTH", ATW_REG_OUT_SIZE, size_word(12, valid.out_height), ATW_RULE_OUT_WIDTH,
       [](atw::Config& c) { c.out_width = 12; }},
      {"OUT_SIZE.HEIGHT", ATW_REG_OUT_SIZE, size_word(valid.out_width, 12), ATW_RULE_OUT_HEIGHT,
       [](atw::Config& c) { c.out_height = 12; }},
      {"TIMING.BAND_LEAD", ATW_REG_TIMING, valid.active_start << ATW_TIMING_ACTIVE_START_SHIFT,
       ATW_RULE_TIMING, [](atw::Config& c) { c.band_lead = 0; }},
      {"TIMING.ACTIVE_START", ATW_REG_TIMING,
       (4090u << ATW_TIMING_ACTIVE_START_SHIFT) | (valid.band_lead << ATW_TIMING_BAND_LEAD_SHIFT),
       ATW_RULE_TIMING, [](atw::Config& c) { c.active_start = 4090; }},
  };
  for (unsigned e = 0; e < 2; ++e) {
    const atw::EyeConfig& eye = valid.eye[e];
    const uint32_t base = ATW_REG_EYE(e);
    cases.push_back({"SRC_SIZE.WIDTH", base + ATW_EYE_SRC_SIZE, size_word(1, eye.src_height),
                     ATW_RULE_SRC_SIZE, [e](atw::Config& c) { c.eye[e].src_width = 1; }});
    cases.push_back({"SRC_SIZE.HEIGHT", base + ATW_EYE_SRC_SIZE, size_word(eye.src_width, 2049),
                     ATW_RULE_SRC_SIZE, [e](atw::Config& c) { c.eye[e].src_height = 2049; }});
    cases.push_back({"SRC_BASE_LO", base + ATW_EYE_SRC_BASE_LO, uint32_t(eye.src_base) + 0x80,
                     ATW_RULE_SRC_ALIGN, [e](atw::Config& c) { c.eye[e].src_base += 0x80; }});
    cases.push_back({"SRC_PITCH", base + ATW_EYE_SRC_PITCH, eye.src_pitch + 0x80,
                     ATW_RULE_SRC_ALIGN, [e](atw::Config& c) { c.eye[e].src_pitch += 0x80; }});
    cases.push_back({"SRC_BASE_HI", base + ATW_EYE_SRC_BASE_HI, 0x100u, ATW_RULE_SRC_EXTENT,
                     [e](atw::Config& c) {
                       c.eye[e].src_base = (uint64_t(0x100) << 32) | uint32_t(c.eye[e].src_base);
                     }});
    cases.push_back({"PLANE_BASE_LO", base + ATW_EYE_PLANE_BASE_LO,
                     uint32_t(eye.plane_base) + 0x20, ATW_RULE_PLANE_ALIGN,
                     [e](atw::Config& c) { c.eye[e].plane_base += 0x20; }});
    cases.push_back({"PLANE_BASE_HI", base + ATW_EYE_PLANE_BASE_HI, 0x100u, ATW_RULE_PLANE_EXTENT,
                     [e](atw::Config& c) {
                       c.eye[e].plane_base = (uint64_t(0x100) << 32) | uint32_t(c.eye[e].plane_base);
                     }});
    cases.push_back({"OUT_BASE_LO", base + ATW_EYE_OUT_BASE_LO, uint32_t(eye.out_base) + 0x40,
                     ATW_RULE_OUT_BUFFER, [e](atw::Config& c) { c.eye[e].out_base += 0x40; }});
    cases.push_back({"OUT_BASE_HI", base + ATW_EYE_OUT_BASE_HI, 0x100u, ATW_RULE_OUT_BUFFER,
                     [e](atw::Config& c) {
                       c.eye[e].out_base = (uint64_t(0x100) << 32) | uint32_t(c.eye[e].out_base);
                     }});
    cases.push_back({"OUT_PITCH", base + ATW_EYE_OUT_PITCH, eye.out_pitch - 128,
                     ATW_RULE_OUT_BUFFER, [e](atw::Config& c) { c.eye[e].out_pitch -= 128; }});
  }
  for (const Breakage& test : cases) {
    atw::Config broken = valid;
    test.model(broken);
    atw::ValidationResult expected = atw::validate(broken, kAxiAddrWidth);
    const unsigned eye = test.offset >= ATW_REG_EYE(1) ? 1 : 0;
    const std::string name = std::string(eye ? "right " : "") + test.name;
    harness.check(expected.rule == test.rule, "scenario: model gives rule " +
                                                  std::to_string(expected.rule) + " for " + name);
    reg_write(harness, test.offset, test.value);
    rig.commit();
    uint32_t status = reg_read(harness, ATW_REG_COMMIT_STATUS);
    uint32_t result = field(status, ATW_COMMIT_STATUS_RESULT_MASK, ATW_COMMIT_STATUS_RESULT_SHIFT);
    uint32_t rule = field(status, ATW_COMMIT_STATUS_RULE_MASK, ATW_COMMIT_STATUS_RULE_SHIFT);
    uint32_t rule_eye =
        field(status, ATW_COMMIT_STATUS_RULE_EYE_MASK, ATW_COMMIT_STATUS_RULE_EYE_SHIFT);
    if (result != ATW_COMMIT_REJECTED || rule != expected.rule || rule_eye != expected.eye)
      harness.fail("COMMIT_STATUS reads " + hex32(status) + " with " + name + " broken, expected " +
                   "rejected by rule " + std::to_string(expected.rule) + " eye " +
                   std::to_string(expected.eye));
    uint32_t outside = status & ~(ATW_COMMIT_STATUS_RESULT_MASK | ATW_COMMIT_STATUS_RULE_MASK |
                                  ATW_COMMIT_STATUS_RULE_EYE_MASK);
    harness.check(outside == 0, "COMMIT_STATUS has bits outside the header's fields: " +
                                    hex32(status));
    for (const atw::RegisterWrite& reg : valid.register_writes())
      reg_write(harness, reg.offset, reg.value);
  }
  rig.commit_valid();

  // STATUS and IRQ_RAW fields of an abort
  reg_write(harness, ATW_REG_IRQ_RAW, ATW_IRQ_ALL);
  reg_write(harness, ATW_REG_CTRL, ATW_CTRL_ABORT_MASK);
  poll_clear(harness, ATW_REG_CTRL, ATW_CTRL_ABORT_MASK, "abort");
  reg_expect(harness, ATW_REG_STATUS,
             (ATW_STATE_IDLE << ATW_STATUS_STATE_SHIFT) | ATW_STATUS_ABORT_DONE_MASK,
             "after an abort");
  reg_expect(harness, ATW_REG_IRQ_RAW, ATW_IRQ_ABORT_DONE, "after an abort");
  watch.check_wait_states();
  std::printf("%zu validation cases through the header\n", cases.size());
}

// INTERRUPT SOURCES
ATW_TEST(irq_sources, harness) {
  ApbWatch watch(harness);
  harness.display.set_running(false);
  RigSettings settings;
  RegsRig rig(harness, settings);

  check_source(harness, watch, ATW_IRQ_COMMIT_REJECTED, "COMMIT_REJECTED", [&](unsigned) {
    reg_write(harness, ATW_REG_OUT_SIZE, 0);
    rig.commit();
  });
  check_source(harness, watch, ATW_IRQ_ABORT_DONE, "ABORT_DONE", [&](unsigned) {
    reg_write(harness, ATW_REG_CTRL, ATW_CTRL_ABORT_MASK);
    poll_clear(harness, ATW_REG_CTRL, ATW_CTRL_ABORT_MASK, "abort");
  });
  check_source(harness, watch, ATW_IRQ_SOFT_RESET_DONE, "SOFT_RESET_DONE", [&](unsigned) {
    reg_write(harness, ATW_REG_CTRL, ATW_CTRL_SOFT_RESET_MASK);
    poll_clear(harness, ATW_REG_CTRL, ATW_CTRL_SOFT_RESET_MASK, "soft reset");
  });
  check_source(harness, watch, ATW_IRQ_POSE_ERROR, "POSE_ERROR", [&](unsigned k) {
    if (k) harness.pose.send_long(rig.pose(k), harness.cycle());
    else harness.pose.send_short(rig.pose(k), harness.cycle());
    harness.wait_for([&] { return harness.pose.idle(); }, 100, "malformed packet");
    harness.step(8);
  });

  // Commits apply at vsync with ENABLE clear, so no band runs
  rig.write_config();
  rig.start_display(kLineCycles, default_lines(rig), 3000);
  check_source(harness, watch, ATW_IRQ_COMMIT_APPLIED, "COMMIT_APPLIED", [&](unsigned k) {
    rig.commit_valid();
    rig.wait_vsync(k + 1, kFrameLimit);
    harness.step(8);
    reg_expect(harness, ATW_REG_COMMIT_STATUS, ATW_COMMIT_APPLIED << ATW_COMMIT_STATUS_RESULT_SHIFT,
               "after the vsync that follows a commit");
  });
  harness.check(harness.bands().empty(), "band done with ENABLE clear");

  // No pose since rst_n: both bands are stale
  quiet_reset(harness);
  start_frame(rig, default_lines(rig));
  check_source(harness, watch, ATW_IRQ_BAND_DONE | ATW_IRQ_STALE, "BAND_DONE and STALE",
               [&](unsigned k) {
                 size_t before = rig.dones();
                 rig.wait_dones(before + 1, kFrameLimit);
                 check_band_status(harness, rig, before, BAND_STALE, "no pose since rst_n");
                 if (k) rig.enable(false);
               });

  // A lead of 2 lines leaves each band 400 cycles, far less than it needs
  quiet_reset(harness);
  rig.config().band_lead = 2;
  start_frame(rig, default_lines(rig));
  rig.send_pose(0, harness.cycle());
  check_source(harness, watch, ATW_IRQ_LATE, "LATE", [&](unsigned k) {
    size_t before = rig.dones();
    rig.wait_dones(before + 1, kFrameLimit);
    check_band_status(harness, rig, before, expected_late(rig, rig.done(before), 1),
                      "done past the deadline line");
    harness.check(rig.done(before).status == BAND_LATE, "scenario: band not late");
    if (k) rig.enable(false);
  });
  rig.config().band_lead = settings.band_lead;

  // 40-line frames: band 1 would start at line 40, so every vsync drops it
  quiet_reset(harness);
  const size_t dones_before = rig.dones();
  const size_t starts_before = rig.starts().size();
  start_frame(rig, 40);
  rig.send_pose(1, harness.cycle());
  check_source(harness, watch, ATW_IRQ_OVERRUN, "OVERRUN", [&](unsigned k) {
    rig.wait_vsync(k + 2, kFrameLimit);
    harness.step(4);
    harness.check(rig.dones() == dones_before + k + 1,
                  "scenario: band 0 not retired before the vsync");
    if (k) rig.enable(false);
  });
  harness.wait_for([&] { return harness.memory.idle(); }, 100000, "idle AXI");
  harness.check(rig.starts().size() == starts_before + 2 &&
                    rig.starts()[starts_before].band == 0 && rig.starts().back().band == 0,
                "scenario: a band other than band 0 started in 40-line frames");

  // SLVERR on each band's left plane-record burst
  quiet_reset(harness);
  harness.memory.add_error(rig.record_burst(0, 0), 64, AXI_SLVERR, true, false);
  harness.memory.add_error(rig.record_burst(0, 1), 64, AXI_SLVERR, true, false);
  start_frame(rig, default_lines(rig));
  rig.send_pose(2, harness.cycle());
  check_source(harness, watch, ATW_IRQ_READ_ERROR, "READ_ERROR", [&](unsigned k) {
    size_t before = rig.dones();
    rig.wait_dones(before + 1, kFrameLimit);
    check_band_status(harness, rig, before, BAND_READ_ERROR, "plane records failed");
    if (k) rig.enable(false);
  });
  harness.memory.clear_errors();

  // SLVERR on one output row of each band
  quiet_reset(harness);
  harness.memory.add_error(rig.output_row(0, 0, 3), 128, AXI_SLVERR, false, true);
  harness.memory.add_error(rig.output_row(1, 1, 7), 128, AXI_DECERR, false, true);
  start_frame(rig, default_lines(rig));
  rig.send_pose(3, harness.cycle());
  check_source(harness, watch, ATW_IRQ_WRITE_ERROR, "WRITE_ERROR", [&](unsigned k) {
    size_t before = rig.dones();
    rig.wait_dones(before + 1, kFrameLimit);
    check_band_status(harness, rig, before, BAND_WRITE_ERROR, "write burst failed");
    if (k) rig.enable(false);
  });
  harness.memory.clear_errors();

  harness.wait_for([&] { return harness.memory.idle(); }, 100000, "idle AXI");
  watch.check_wait_states();
}

// EVENT AND CLEAR IN ONE CYCLE
// A short pose packet is dropped a fixed number of cycles after its beat is accepted, so the
// W1C of POSE_ERROR is swept over a window around the acceptance. With the source enabled,
// irq shows the cycle in which the raw bit rose: a W1C completing in cycle k acts at the edge
// that ends k, so an event at that same edge first shows irq high in cycle k + 1.
ATW_TEST(irq_clear_same_cycle, harness) {
  ApbWatch watch(harness);
  harness.display.set_running(false);
  reg_write(harness, ATW_REG_IRQ_ENABLE, ATW_IRQ_POSE_ERROR);

  std::map<std::string, unsigned> outcomes;
  std::string sequence;
  for (int offset = -4; offset <= 8; ++offset) {
    reg_write(harness, ATW_REG_IRQ_RAW, ATW_IRQ_ALL);
    reg_expect(harness, ATW_REG_IRQ_RAW, 0, "before a trial");
    const uint64_t accept = harness.cycle() + 12;  // TREADY is high, so the beat goes at once
    unsigned packet = harness.pose.send_short(Pose(), accept);
    const uint64_t trial_start = harness.cycle();

    // Setup in the cycle after the post, completion in the one after that
    step_to(harness, uint64_t(int64_t(accept) + offset - 2));
    unsigned ticket = harness.apb.post(true, ATW_REG_IRQ_RAW, ATW_IRQ_POSE_ERROR);
    harness.wait_for([&] { return harness.apb.done(ticket); }, 20, "W1C");
    const ApbResult clear = harness.apb.result(ticket);
    harness.check(!clear.slverr, "PSLVERR on W1C");
    harness.step(12);
    const uint64_t accepted = harness.pose.sent_cycle(packet);
    harness.check(accepted == accept, "scenario: packet accepted in cycle " +
                                          std::to_string(accepted) + ", planned " +
                                          std::to_string(accept));

    const uint64_t k = clear.cycle;
    const uint64_t rise = watch.irq_rise(trial_start);
    const uint32_t raw = reg_read(harness, ATW_REG_IRQ_RAW);
    const bool set = raw & ATW_IRQ_POSE_ERROR;
    const std::string where = "W1C completing " + std::to_string(int64_t(k) - int64_t(accept)) +
                              " cycles after the acceptance";
    std::string outcome;
    if (rise == UINT64_MAX) {
      harness.fail("POSE_ERROR lost with the " + where + ": irq never rose and IRQ_RAW reads " +
                   hex32(raw));
    } else if (rise <= k) {
      outcome = "before";
      harness.check(!set && !watch.irq_at(k + 1),
                    "event before the clear, yet IRQ_RAW reads " + hex32(raw) + " (" + where + ")");
    } else if (rise == k + 1) {
      outcome = "same";
      harness.check(set, "event in the cycle of its clear left IRQ_RAW " + hex32(raw) + " (" +
                             where + ")");
    } else {
      outcome = "after";
      harness.check(set, "event after the clear left IRQ_RAW " + hex32(raw) + " (" + where + ")");
    }
    ++outcomes[outcome];
    sequence += outcome.substr(0, 1);
    std::printf("%s: irq rose %lld cycles after the completion, outcome %s\n", where.c_str(),
                (long long)(int64_t(rise) - int64_t(k)), outcome.c_str());
  }

  // As the clear moves later the event goes from after it, through its cycle, to before it
  harness.check(outcomes["same"] == 1, "the same-cycle case occurred " +
                                           std::to_string(outcomes["same"]) + " times");
  harness.check(sequence.find_first_of("a", sequence.find('s')) == std::string::npos &&
                    sequence.find_first_of("sa", sequence.find('b')) == std::string::npos,
                "outcomes out of order: " + sequence);
  watch.check_wait_states();
}

// COUNTERS
// Three bands in 72-line frames with a 2-line lead: band 0 runs with no pose (stale) and late,
// band 1 starts at line 70 and retires after vsync 2 (late), band 2 never starts (dropped).
ATW_TEST(counters, harness) {
  ApbWatch watch(harness);
  harness.display.set_running(false);
  RigSettings settings;
  settings.out_height = 96;
  settings.src_height = 96;
  settings.band_lead = 2;
  RegsRig rig(harness, settings);

  harness.memory.add_error(rig.record_burst(1, 0), 64, AXI_SLVERR, true, false);
  harness.memory.add_error(rig.record_burst(0, 1) + 48, 16, AXI_DECERR, true, false);
  harness.memory.add_error(rig.output_row(0, 0, 1), 128, AXI_SLVERR, false, true);
  harness.memory.add_error(rig.output_row(1, 1, 2), 128, AXI_DECERR, false, true);

  start_frame(rig, 72);
  rig.wait_starts(1, kFrameLimit);
  harness.step(20);
  rig.send_pose(0, harness.cycle());
  harness.pose.send_short(rig.pose(1), harness.cycle());
  harness.pose.send_long(rig.pose(2), harness.cycle());
  rig.send_pose(3, harness.cycle());
  rig.wait_vsync(2, kFrameLimit);
  rig.enable(false);
  rig.wait_dones(2, kFrameLimit);
  harness.wait_for([&] { return harness.memory.idle(); }, 100000, "idle AXI");
  harness.step(200);

  harness.check(rig.starts().size() == 2 && rig.dones() == 2,
                "scenario: " + std::to_string(rig.starts().size()) + " band starts and " +
                    std::to_string(rig.dones()) + " dones, expected 2 of each");
  harness.check(rig.starts()[1].cycle < harness.display.vsync_cycles().at(1),
                "scenario: band 1 started after vsync 2");
  check_band_status(harness, rig, 0, BAND_STALE | BAND_LATE | BAND_READ_ERROR | BAND_WRITE_ERROR,
                    "no pose, lead of 2 lines, failed record and row");
  check_band_status(harness, rig, 1, BAND_LATE | BAND_READ_ERROR | BAND_WRITE_ERROR,
                    "retired after vsync 2, failed record and row");

  const AxiStats& stats = harness.memory.stats();
  const uint32_t expected[ATW_COUNTERS] = {
      2, 1, 2, 1, uint32_t(stats.read_error_bursts), uint32_t(stats.write_error_bursts), 2, 2};
  const char* names[ATW_COUNTERS] = {"BANDS_DONE",   "BANDS_STALE",  "BANDS_LATE",
                                     "BANDS_DROPPED", "READ_ERRORS", "WRITE_ERRORS",
                                     "POSES_ACCEPTED", "POSES_DROPPED"};
  harness.check(stats.read_error_bursts == 2 && stats.write_error_bursts == 2,
                "scenario: memory answered " + std::to_string(stats.read_error_bursts) +
                    " reads and " + std::to_string(stats.write_error_bursts) +
                    " writes with errors, expected 2 of each");
  uint32_t values[ATW_COUNTERS];
  for (unsigned k = 0; k < ATW_COUNTERS; ++k) {
    values[k] = reg_read(harness, ATW_REG_BANDS_DONE + 4 * k);
    if (values[k] != expected[k])
      harness.fail(std::string(names[k]) + " reads " + std::to_string(values[k]) + ", expected " +
                   std::to_string(expected[k]));
  }

  // COUNTER_CLEAR bit k clears counter k alone
  for (unsigned k = 0; k < ATW_COUNTERS; ++k) {
    reg_write(harness, ATW_REG_COUNTER_CLEAR, 1u << k);
    values[k] = 0;
    for (unsigned j = 0; j < ATW_COUNTERS; ++j) {
      uint32_t value = reg_read(harness, ATW_REG_BANDS_DONE + 4 * j);
      if (value != values[j])
        harness.fail(std::string(names[j]) + " reads " + std::to_string(value) +
                     " after COUNTER_CLEAR bit " + std::to_string(k) + ", expected " +
                     std::to_string(values[j]));
    }
  }

  // Clear swept around a pose event. The counter starts at 1 or more, so a lost clear shows
  // as 2 or more; the event's own cycle inside the block cannot be seen from the ports.
  struct Sweep {
    uint32_t offset;
    unsigned bit;
    bool good;
  };
  for (const Sweep& sweep : {Sweep{ATW_REG_POSES_DROPPED, 7, false},
                             Sweep{ATW_REG_POSES_ACCEPTED, 6, true}}) {
    std::string sequence;
    for (int offset = -4; offset <= 8; ++offset) {
      if (reg_read(harness, sweep.offset) == 0) {
        if (sweep.good) rig.send_pose(4, harness.cycle());
        else harness.pose.send_short(rig.pose(4), harness.cycle());
        harness.wait_for([&] { return harness.pose.idle(); }, 100, "packet");
        harness.step(10);
      }
      const uint64_t accept = harness.cycle() + 12;
      unsigned packet = sweep.good ? rig.send_pose(5, accept)
                                   : harness.pose.send_short(rig.pose(5), accept);
      step_to(harness, uint64_t(int64_t(accept) + offset - 2));
      unsigned ticket = harness.apb.post(true, ATW_REG_COUNTER_CLEAR, 1u << sweep.bit);
      harness.wait_for([&] { return harness.apb.done(ticket); }, 20, "COUNTER_CLEAR");
      harness.step(12);
      const uint64_t last_beat = harness.pose.sent_cycle(packet);
      harness.check(last_beat != UINT64_MAX, "scenario: packet not accepted");
      uint32_t value = reg_read(harness, sweep.offset);
      const int64_t distance = int64_t(harness.apb.result(ticket).cycle) - int64_t(last_beat);
      if (value > 1)
        harness.fail(register_name(sweep.offset) + " reads " + std::to_string(value) +
                     " with the clear " + std::to_string(distance) +
                     " cycles after the last beat: clear lost");
      sequence += value ? '1' : '0';
    }
    std::printf("%s after a clear at -4 to +8 cycles from the last beat: %s\n",
                register_name(sweep.offset).c_str(), sequence.c_str());
    harness.check(sequence.find('1') != std::string::npos && sequence.find('0') != std::string::npos,
                  "the sweep of " + register_name(sweep.offset) + " missed the event: " + sequence);
    harness.check(sequence.find('1', sequence.find('0')) == std::string::npos,
                  register_name(sweep.offset) + " outcomes out of order: " + sequence);
  }
  watch.check_wait_states();
}

// STATUS REGISTERS
ATW_TEST(status_registers, harness) {
  ApbWatch watch(harness);
  harness.display.set_running(false);
  RegsRig rig(harness, RigSettings());
  const uint32_t state_mask = ATW_STATUS_STATE_MASK;
  auto state = [&] { return field(reg_read(harness, ATW_REG_STATUS), state_mask, 0); };
  auto commit_word = [](uint32_t result, uint32_t rule, uint32_t eye) {
    return (result << ATW_COMMIT_STATUS_RESULT_SHIFT) | (rule << ATW_COMMIT_STATUS_RULE_SHIFT) |
           (eye << ATW_COMMIT_STATUS_RULE_EYE_SHIFT);
  };
  auto commit_result = [&] {
    return field(reg_read(harness, ATW_REG_COMMIT_STATUS), ATW_COMMIT_STATUS_RESULT_MASK,
                 ATW_COMMIT_STATUS_RESULT_SHIFT);
  };

  reg_expect(harness, ATW_REG_STATUS, 0, "after rst_n");
  reg_expect(harness, ATW_REG_COMMIT_STATUS, 0, "after rst_n");

  // COMMIT_STATUS: rejected with its rule and eye, then pending
  rig.commit();
  reg_expect(harness, ATW_REG_COMMIT_STATUS, commit_word(ATW_COMMIT_REJECTED, ATW_RULE_OUT_WIDTH, 0),
             "after a commit of the reset set");
  atw::Config broken = rig.config();
  broken.eye[1].src_width = 1;
  for (const atw::RegisterWrite& reg : broken.register_writes())
    reg_write(harness, reg.offset, reg.value);
  rig.commit();
  reg_expect(harness, ATW_REG_COMMIT_STATUS, commit_word(ATW_COMMIT_REJECTED, ATW_RULE_SRC_SIZE, 1),
             "with the right eye's SRC_SIZE.WIDTH at 1");
  rig.write_config();
  rig.commit();
  harness.check(commit_result() == ATW_COMMIT_PENDING, "COMMIT_STATUS not pending after a valid commit");
  reg_expect(harness, ATW_REG_STATUS, 0, "with a pending set and no vsync");

  // Frame 1: applied, running and armed after vsync; LAST_BAND and LAST_TIMESTAMP per band
  rig.enable(true);
  rig.start_display(kLineCycles, default_lines(rig), 1000);
  rig.wait_vsync(1, 10000);
  harness.step(4);
  harness.check(commit_result() == ATW_COMMIT_APPLIED, "COMMIT_STATUS not applied after vsync");
  uint32_t status = reg_read(harness, ATW_REG_STATUS);
  harness.check(status == (ATW_STATE_RUNNING | ATW_STATUS_ARMED_MASK),
                "STATUS reads " + hex32(status) + " after vsync with ENABLE set, expected running "
                "and armed");
  rig.send_pose(0, harness.cycle());
  rig.wait_dones(1, kFrameLimit);
  check_band_status(harness, rig, 0, 0, "fresh pose, on time");
  reg_expect(harness, ATW_REG_LAST_BAND, ATW_LAST_BAND_VALID_MASK, "after band 0");
  reg_expect(harness, ATW_REG_LAST_TIMESTAMP, rig.pose(0).timestamp, "after band 0");
  harness.check(state() == ATW_STATE_RUNNING, "STATE not running between bands of a frame");
  rig.send_pose(1, harness.cycle());
  rig.wait_starts(2, kFrameLimit);
  rig.enable(false);
  status = reg_read(harness, ATW_REG_STATUS);
  harness.check(!(status & ATW_STATUS_ARMED_MASK), "ARMED still set after ENABLE was cleared");
  rig.wait_dones(2, kFrameLimit);
  check_band_status(harness, rig, 1, 0, "fresh pose, on time");
  reg_expect(harness, ATW_REG_LAST_BAND, ATW_LAST_BAND_VALID_MASK | (1u << ATW_LAST_BAND_BAND_SHIFT),
             "after band 1");
  reg_expect(harness, ATW_REG_LAST_TIMESTAMP, rig.pose(1).timestamp, "after band 1");
  harness.wait_for([&] { return harness.memory.idle(); }, 10000, "idle AXI");
  harness.step(20);
  reg_expect(harness, ATW_REG_STATUS, 0, "after the frame with ENABLE clear");
  reg_expect(harness, ATW_REG_READ_ERROR_INFO, 0, "after a frame without errors");
  reg_expect(harness, ATW_REG_WRITE_ERROR_INFO, 0, "after a frame without errors");

  // Frame 2: errors in both bands, the logs keep band 0's
  const uint64_t read_fail[2] = {rig.record_burst(0, 0), rig.record_burst(1, 1)};
  const uint64_t write_fail[2] = {rig.output_row(1, 0, 5), rig.output_row(0, 1, 9)};
  for (unsigned b = 0; b < 2; ++b) {
    harness.memory.add_error(read_fail[b], 64, AXI_SLVERR, true, false);
    harness.memory.add_error(write_fail[b], 128, AXI_DECERR, false, true);
  }
  auto expect_log = [&](bool read_log, uint64_t address, int band, const std::string& when) {
    const uint32_t lo = read_log ? ATW_REG_READ_ERROR_ADDR_LO : ATW_REG_WRITE_ERROR_ADDR_LO;
    const uint32_t hi = read_log ? ATW_REG_READ_ERROR_ADDR_HI : ATW_REG_WRITE_ERROR_ADDR_HI;
    const uint32_t info = read_log ? ATW_REG_READ_ERROR_INFO : ATW_REG_WRITE_ERROR_INFO;
    reg_expect(harness, lo, uint32_t(address), when);
    reg_expect(harness, hi, uint32_t(address >> 32), when);
    reg_expect(harness, info, band < 0 ? 0u : ATW_ERROR_INFO_VALID_MASK | uint32_t(band), when);
  };
  auto run_frame = [&](size_t first_done, unsigned pose_index) {
    rig.enable(true);
    harness.wait_for([&] { return rig.starts().size() > first_done; }, kFrameLimit, "band 0");
    rig.send_pose(pose_index, harness.cycle() + 20);
    rig.wait_starts(first_done + 2, kFrameLimit);
    rig.enable(false);
    rig.wait_dones(first_done + 2, kFrameLimit);
    harness.wait_for([&] { return harness.memory.idle(); }, 10000, "idle AXI");
  };
  run_frame(2, 2);
  check_band_status(harness, rig, 2, BAND_READ_ERROR | BAND_WRITE_ERROR, "failed record and row");
  expect_log(true, read_fail[0], 0, "after errors in bands 0 and 1");
  expect_log(false, write_fail[0], 0, "after errors in bands 0 and 1");
  reg_write(harness, ATW_REG_ERROR_LOG_CLEAR, 0xffffffffu, 0x0);
  expect_log(true, read_fail[0], 0, "after ERROR_LOG_CLEAR with no strobe");
  reg_write(harness, ATW_REG_ERROR_LOG_CLEAR, ATW_ERROR_LOG_CLEAR_WRITE_MASK);
  expect_log(false, 0, -1, "after ERROR_LOG_CLEAR.WRITE");
  expect_log(true, read_fail[0], 0, "after ERROR_LOG_CLEAR.WRITE");
  reg_write(harness, ATW_REG_ERROR_LOG_CLEAR, ATW_ERROR_LOG_CLEAR_READ_MASK);
  expect_log(true, 0, -1, "after ERROR_LOG_CLEAR.READ");

  // Frame 3: band 1 alone fails, and the cleared logs take it
  harness.memory.clear_errors();
  harness.memory.add_error(read_fail[1], 64, AXI_SLVERR, true, false);
  harness.memory.add_error(write_fail[1], 128, AXI_DECERR, false, true);
  run_frame(4, 3);
  check_band_status(harness, rig, 4, 0, "no error in band 0");
  expect_log(true, read_fail[1], 1, "after an error in band 1 alone");
  expect_log(false, write_fail[1], 1, "after an error in band 1 alone");
  harness.memory.clear_errors();

  // SET_DUE: 12-line frames keep band 0 in flight across vsync, with a new set pending
  rig.start_display(kLineCycles, 12, 500);
  rig.enable(true);
  rig.wait_starts(7, kFrameLimit);
  rig.commit_valid();
  const uint64_t frames = rig.vsyncs();
  rig.wait_vsync(frames + 1, kFrameLimit);
  harness.step(4);
  harness.check(rig.dones() == 6, "scenario: band 0 retired before the vsync");
  status = reg_read(harness, ATW_REG_STATUS);
  rig.enable(false);
  harness.check(status & ATW_STATUS_SET_DUE_MASK, "SET_DUE clear with a band in flight at vsync "
                "and a set pending, STATUS " + hex32(status));
  harness.check(commit_result() == ATW_COMMIT_PENDING, "COMMIT_STATUS not pending while due");
  rig.wait_dones(7, kFrameLimit);
  harness.step(20);
  status = reg_read(harness, ATW_REG_STATUS);
  harness.check(!(status & ATW_STATUS_SET_DUE_MASK), "SET_DUE still set after the band retired, "
                "STATUS " + hex32(status));
  harness.check(commit_result() == ATW_COMMIT_APPLIED, "COMMIT_STATUS not applied after the band");

  // Aborting and soft reset, each with reads held up by slow memory
  rig.start_display(kLineCycles, default_lines(rig), 500);
  harness.memory.config().read_latency = 3000;
  auto busy_frame = [&] {
    size_t starts = rig.starts().size();
    rig.enable(true);
    harness.wait_for([&] { return rig.starts().size() > starts; }, kFrameLimit, "band start");
    harness.wait_for([&] { return harness.memory.stats().reads_outstanding > 4; }, 5000,
                     "reads outstanding");
  };
  busy_frame();
  reg_write(harness, ATW_REG_CTRL, ATW_CTRL_ENABLE_MASK | ATW_CTRL_ABORT_MASK);
  status = reg_read(harness, ATW_REG_STATUS);
  harness.check(field(status, state_mask, 0) == ATW_STATE_ABORTING && !(status & ATW_STATUS_ABORT_DONE_MASK),
                "STATUS reads " + hex32(status) + " while the abort drains");
  reg_expect(harness, ATW_REG_CTRL, ATW_CTRL_ENABLE_MASK | ATW_CTRL_ABORT_MASK, "while aborting");
  poll_clear(harness, ATW_REG_CTRL, ATW_CTRL_ABORT_MASK, "abort");
  reg_expect(harness, ATW_REG_CTRL, 0, "after the abort");
  reg_expect(harness, ATW_REG_STATUS, ATW_STATUS_ABORT_DONE_MASK, "after the abort");
  reg_write(harness, ATW_REG_CTRL, 0);
  reg_expect(harness, ATW_REG_STATUS, ATW_STATUS_ABORT_DONE_MASK, "after ENABLE was written 0");
  reg_write(harness, ATW_REG_CTRL, ATW_CTRL_ENABLE_MASK);
  status = reg_read(harness, ATW_REG_STATUS);
  harness.check(!(status & ATW_STATUS_ABORT_DONE_MASK), "ABORT_DONE still set after ENABLE was "
                "written 1, STATUS " + hex32(status));
  rig.enable(false);

  reg_write(harness, ATW_REG_IRQ_ENABLE, ATW_IRQ_SOFT_RESET_DONE | ATW_IRQ_BAND_DONE);
  busy_frame();
  reg_write(harness, ATW_REG_CTRL, ATW_CTRL_ENABLE_MASK | ATW_CTRL_SOFT_RESET_MASK);
  reg_expect(harness, ATW_REG_STATUS, ATW_STATE_SOFT_RESET, "while the soft reset drains");
  poll_clear(harness, ATW_REG_CTRL, ATW_CTRL_SOFT_RESET_MASK, "soft reset");
  reg_expect(harness, ATW_REG_CTRL, 0, "after the soft reset");
  reg_expect(harness, ATW_REG_STATUS, 0, "after the soft reset");
  reg_expect(harness, ATW_REG_COMMIT_STATUS, 0, "after the soft reset");
  reg_expect(harness, ATW_REG_LAST_BAND, 0, "after the soft reset");
  reg_expect(harness, ATW_REG_LAST_TIMESTAMP, 0, "after the soft reset");
  reg_expect(harness, ATW_REG_IRQ_RAW, ATW_IRQ_SOFT_RESET_DONE, "after the soft reset");
  reg_expect(harness, ATW_REG_IRQ_ENABLE, ATW_IRQ_SOFT_RESET_DONE | ATW_IRQ_BAND_DONE,
             "after the soft reset");
  for (unsigned k = 0; k < ATW_COUNTERS; ++k)
    reg_expect(harness, ATW_REG_BANDS_DONE + 4 * k, 0, "after the soft reset");
  for (const atw::RegisterWrite& reg : rig.config().register_writes())
    reg_expect(harness, reg.offset, reg.value, "after the soft reset");
  expect_log(true, 0, -1, "after the soft reset");
  expect_log(false, 0, -1, "after the soft reset");
  harness.check(harness.irq(), "irq low with SOFT_RESET_DONE raised and enabled");
  watch.check_wait_states();
}

// FIRST ACCESS AFTER A RESET ENDS
ATW_TEST(first_access_after_reset, harness) {
  ApbWatch watch(harness);
  harness.display.set_running(false);
  RegsRig rig(harness, RigSettings());
  const uint32_t out_size = rig.config().register_writes().front().value;
  harness.check(rig.config().register_writes().front().offset == ATW_REG_OUT_SIZE,
                "scenario: OUT_SIZE is not the first configuration register");

  // rst_n: the setup phase goes out in the first cycle with rst_n high
  for (bool write_first : {false, true}) {
    rig.write_config();
    harness.set_reset(true);
    for (unsigned k = 0; k < 16; ++k) {
      harness.step();
      harness.check(!harness.dut().s_apb_pready, "PREADY high during rst_n");
    }
    unsigned ticket = write_first
                          ? harness.apb.post(true, ATW_REG_STALE_LIMIT, 0x00c0ffeeu)
                          : harness.apb.post(false, ATW_REG_ID);
    harness.set_reset(false);
    const uint64_t first = harness.cycle();
    harness.wait_for([&] { return harness.apb.done(ticket); }, 20, "first access after rst_n");
    const ApbResult& result = harness.apb.result(ticket);
    harness.check(!result.timeout && !result.slverr, "first access after rst_n failed");
    const ApbWatch::Transfer& transfer = watch.transfers().back();
    harness.check(transfer.setup_cycle == first, "scenario: setup phase not in the first cycle");
    if (write_first) {
      reg_expect(harness, ATW_REG_STALE_LIMIT, 0x00c0ffeeu, "after a write in the first cycle");
    } else {
      harness.check(result.data == ATW_ID_VALUE, "ID reads " + hex32(result.data) +
                                                     " in the first access after rst_n");
    }
    reg_expect(harness, ATW_REG_OUT_SIZE, 0, "after rst_n");
  }

  // Soft reset and abort: back-to-back reads from the request to past the end, started at
  // every phase of the read pattern, so each register is read in the cycle the end shows
  struct Case {
    const char* name;
    uint32_t ctrl;
    uint32_t irq;
  };
  for (const Case& c : {Case{"soft reset", ATW_CTRL_SOFT_RESET_MASK, ATW_IRQ_SOFT_RESET_DONE},
                        Case{"abort", ATW_CTRL_ABORT_MASK, ATW_IRQ_ABORT_DONE}}) {
    const bool soft = c.ctrl == ATW_CTRL_SOFT_RESET_MASK;
    const uint32_t pattern[3] = {ATW_REG_OUT_SIZE, soft ? ATW_REG_POSES_ACCEPTED : ATW_REG_STATUS,
                                 ATW_REG_CTRL};
    std::set<std::pair<uint32_t, bool>> seen;  // register and phase at the first cycle
    for (unsigned delay = 0; delay < 6; ++delay) {
      rig.write_config();
      rig.send_pose(delay, harness.cycle());
      harness.wait_for([&] { return harness.pose.idle(); }, 100, "pose");
      harness.step(4);
      reg_write(harness, ATW_REG_IRQ_ENABLE, c.irq);
      reg_write(harness, ATW_REG_IRQ_RAW, ATW_IRQ_ALL);
      if (soft) harness.check(reg_read(harness, ATW_REG_POSES_ACCEPTED) > 0, "scenario: no pose");

      reg_write(harness, ATW_REG_CTRL, c.ctrl);
      const uint64_t request = harness.cycle();
      harness.step(delay);
      // Two reads stay queued, so the transfers follow each other with no idle cycle
      std::vector<unsigned> tickets;
      uint64_t end = UINT64_MAX;
      while (end == UINT64_MAX || harness.cycle() < end + 12) {
        unsigned pending = 0;
        for (size_t k = tickets.size(); k-- > 0 && !harness.apb.done(tickets[k]);) ++pending;
        for (; pending < 2; ++pending)
          tickets.push_back(harness.apb.post(false, pattern[tickets.size() % 3]));
        harness.step();
        if (end == UINT64_MAX) end = watch.irq_rise(request);
        if (harness.cycle() > request + 20000) harness.fail(std::string(c.name) + " never ended");
      }
      harness.wait_for([&] { return !harness.apb.busy(); }, 20, "queued reads");

      // Transfers of this run, in order, with their setup cycles
      const auto& transfers = watch.transfers();
      const size_t first = transfers.size() - tickets.size();
      for (size_t k = 0; k < tickets.size(); ++k) {
        const ApbWatch::Transfer& transfer = transfers[first + k];
        const ApbResult& result = harness.apb.result(tickets[k]);
        const uint32_t offset = pattern[k % 3];
        const std::string when = std::string(c.name) + " read " + std::to_string(k) + " at " +
                                 std::to_string(int64_t(transfer.setup_cycle) - int64_t(end)) +
                                 " cycles from the end";
        harness.check(!result.slverr && transfer.waits == 0, "access stalled or refused: " + when);
        if (offset == ATW_REG_OUT_SIZE)
          harness.check(result.data == out_size, "OUT_SIZE reads " + hex32(result.data) + ", " + when);
        if (transfer.setup_cycle < end) continue;
        if (transfer.setup_cycle <= end + 1) seen.insert({offset, transfer.setup_cycle == end});
        if (offset == ATW_REG_CTRL)
          harness.check(result.data == 0, "CTRL reads " + hex32(result.data) + ", " + when);
        if (offset == ATW_REG_POSES_ACCEPTED)
          harness.check(result.data == 0, "POSES_ACCEPTED reads " + hex32(result.data) + ", " + when);
        if (offset == ATW_REG_STATUS)
          harness.check(result.data == ATW_STATUS_ABORT_DONE_MASK,
                        "STATUS reads " + hex32(result.data) + ", " + when);
      }
    }
    harness.check(seen.size() == 6, std::string("scenario: the ") + c.name +
                                        " runs covered only " + std::to_string(seen.size()) +
                                        " of 6 register and phase cases at the end");
  }
  watch.check_wait_states();
}
