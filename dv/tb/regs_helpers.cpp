#include "regs_helpers.h"

#include <cmath>
#include <cstdio>

#include "Vatw_top.h"
#include "atw_regs.h"

// REGISTER MAP

namespace {

std::vector<RegisterInfo> build_map() {
  const Access ro = Access::kReadOnly;
  const Access rw = Access::kReadWrite;
  const Access wo = Access::kWriteOnly;
  const uint32_t all = 0xffffffffu;
  const uint32_t size_fields = 0x0fff0fffu;  // 11:0 WIDTH, 27:16 HEIGHT

  // ABORT and SOFT_RESET start sequences when written 1, so only ENABLE is a plain field
  std::vector<RegisterInfo> map = {
      {"ID", ATW_REG_ID, ro, ATW_ID_VALUE, 0},
      {"CTRL", ATW_REG_CTRL, rw, 0, 0x1u},
      {"STATUS", ATW_REG_STATUS, ro, 0, 0},
      {"COMMIT", ATW_REG_COMMIT, wo, 0, 0},
      {"COMMIT_STATUS", ATW_REG_COMMIT_STATUS, ro, 0, 0},
      {"LAST_BAND", ATW_REG_LAST_BAND, ro, 0, 0},
      {"LAST_TIMESTAMP", ATW_REG_LAST_TIMESTAMP, ro, 0, 0},
      {"IRQ_RAW", ATW_REG_IRQ_RAW, Access::kWriteOneToClear, 0, 0x7ffu},
      {"IRQ_ENABLE", ATW_REG_IRQ_ENABLE, rw, 0, 0x7ffu},
      {"IRQ_STATUS", ATW_REG_IRQ_STATUS, ro, 0, 0},
      {"READ_ERROR_ADDR_LO", ATW_REG_READ_ERROR_ADDR_LO, ro, 0, 0},
      {"READ_ERROR_ADDR_HI", ATW_REG_READ_ERROR_ADDR_HI, ro, 0, 0},
      {"READ_ERROR_INFO", ATW_REG_READ_ERROR_INFO, ro, 0, 0},
      {"WRITE_ERROR_ADDR_LO", ATW_REG_WRITE_ERROR_ADDR_LO, ro, 0, 0},
      {"WRITE_ERROR_ADDR_HI", ATW_REG_WRITE_ERROR_ADDR_HI, ro, 0, 0},
      {"WRITE_ERROR_INFO", ATW_REG_WRITE_ERROR_INFO, ro, 0, 0},
      {"ERROR_LOG_CLEAR", ATW_REG_ERROR_LOG_CLEAR, wo, 0, 0},
      {"BANDS_DONE", ATW_REG_BANDS_DONE, ro, 0, 0},
      {"BANDS_STALE", ATW_REG_BANDS_STALE, ro, 0, 0},
      {"BANDS_LATE", ATW_REG_BANDS_LATE, ro, 0, 0},
      {"BANDS_DROPPED", ATW_REG_BANDS_DROPPED, ro, 0, 0},
      {"READ_ERRORS", ATW_REG_READ_ERRORS, ro, 0, 0},
      {"WRITE_ERRORS", ATW_REG_WRITE_ERRORS, ro, 0, 0},
      {"POSES_ACCEPTED", ATW_REG_POSES_ACCEPTED, ro, 0, 0},
      {"POSES_DROPPED", ATW_REG_POSES_DROPPED, ro, 0, 0},
      {"COUNTER_CLEAR", ATW_REG_COUNTER_CLEAR, wo, 0, 0},
      {"OUT_SIZE", ATW_REG_OUT_SIZE, rw, 0, size_fields},
      {"TIMING", ATW_REG_TIMING, rw, 0, 0x003f0fffu},
      {"STALE_LIMIT", ATW_REG_STALE_LIMIT, rw, 0, all},
  };

  for (unsigned e = 0; e < 2; ++e) {
    const std::string side = e ? "right " : "left ";
    const uint32_t base = ATW_REG_EYE(e);
    for (unsigned k = 0; k < 9; ++k)
      map.push_back({side + "A" + std::to_string(k / 3) + std::to_string(k % 3),
                     base + ATW_EYE_A(k), rw, 0, all});
    for (unsigned k = 0; k < 9; ++k)
      map.push_back({side + "B" + std::to_string(k / 3) + std::to_string(k % 3),
                     base + ATW_EYE_B(k), rw, 0, all});
    map.push_back({side + "SRC_BASE_LO", base + ATW_EYE_SRC_BASE_LO, rw, 0, all});
    map.push_back({side + "SRC_BASE_HI", base + ATW_EYE_SRC_BASE_HI, rw, 0, all});
    map.push_back({side + "SRC_SIZE", base + ATW_EYE_SRC_SIZE, rw, 0, size_fields});
    map.push_back({side + "SRC_PITCH", base + ATW_EYE_SRC_PITCH, rw, 0, all});
    map.push_back({side + "PLANE_BASE_LO", base + ATW_EYE_PLANE_BASE_LO, rw, 0, all});
    map.push_back({side + "PLANE_BASE_HI", base + ATW_EYE_PLANE_BASE_HI, rw, 0, all});
    map.push_back({side + "OUT_BASE_LO", base + ATW_EYE_OUT_BASE_LO, rw, 0, all});
    map.push_back({side + "OUT_BASE_HI", base + ATW_EYE_OUT_BASE_HI, rw, 0, all});
    map.push_back({side + "OUT_PITCH", base + ATW_EYE_OUT_PITCH, rw, 0, all});
  }
  return map;
}

}  // namespace

const std::vector<RegisterInfo>& register_map() {
  static const std::vector<RegisterInfo> map = build_map();
  return map;
}

const RegisterInfo* find_register(uint32_t offset) {
  for (const RegisterInfo& info : register_map())
    if (info.offset == (offset & 0xffcu)) return &info;
  return nullptr;
}

std::string register_name(uint32_t offset) {
  const RegisterInfo* info = find_register(offset);
  return info ? info->name + " (" + hex32(offset) + ")" : hex32(offset);
}

uint32_t strobe_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (unsigned byte = 0; byte < 4; ++byte)
    if (strb & (1u << byte)) mask |= 0xffu << (8 * byte);
  return mask;
}

uint32_t field(uint32_t value, uint32_t mask, unsigned shift) { return (value & mask) >> shift; }

// APB ACCESSES

ApbResult apb_access(Harness& harness, bool is_write, uint32_t offset, uint32_t data,
                     uint32_t strb, uint32_t prot) {
  unsigned ticket = harness.apb.post(is_write, offset, data, strb, prot);
  harness.wait_for([&] { return harness.apb.done(ticket); }, 2000,
                   std::string("APB ") + (is_write ? "write of " : "read of ") +
                       register_name(offset));
  ApbResult result = harness.apb.result(ticket);
  if (result.timeout) harness.fail("no PREADY for the access to " + register_name(offset));
  return result;
}

uint32_t reg_read(Harness& harness, uint32_t offset) {
  ApbResult result = apb_access(harness, false, offset, 0);
  if (result.slverr) harness.fail("PSLVERR on a read of " + register_name(offset));
  return result.data;
}

void reg_write(Harness& harness, uint32_t offset, uint32_t data, uint32_t strb) {
  ApbResult result = apb_access(harness, true, offset, data, strb);
  if (result.slverr) harness.fail("PSLVERR on a write of " + register_name(offset));
}

void reg_expect(Harness& harness, uint32_t offset, uint32_t expected, const std::string& what) {
  uint32_t value = reg_read(harness, offset);
  if (value != expected)
    harness.fail(register_name(offset) + " reads " + hex32(value) + ", expected " +
                 hex32(expected) + " " + what);
}

void step_to(Harness& harness, uint64_t cycle) {
  if (harness.cycle() > cycle)
    harness.fail("scenario: cycle " + std::to_string(cycle) + " passed at " +
                 std::to_string(harness.cycle()));
  while (harness.cycle() < cycle) harness.step();
}

// APB WATCH

ApbWatch::ApbWatch(Harness& harness) : harness_(harness) {
  first_cycle_ = harness.cycle();
  harness.add_monitor([this] { sample(); });
}

void ApbWatch::sample() {
  Vatw_top& top = harness_.dut();
  const uint64_t now = harness_.cycle();
  while (first_cycle_ + irq_.size() < now) irq_.push_back(false);
  irq_.push_back(top.irq);

  if (harness_.in_reset()) {
    in_access_ = false;
    return;
  }
  if (top.s_apb_psel && !top.s_apb_penable) {
    current_ = Transfer{now, 0, uint32_t(top.s_apb_paddr), bool(top.s_apb_pwrite), 0, false};
    in_access_ = true;
    return;
  }
  if (!in_access_ || !top.s_apb_psel || !top.s_apb_penable) return;
  if (!top.s_apb_pready) {
    ++current_.waits;
    return;
  }
  current_.done_cycle = now;
  current_.slverr = top.s_apb_pslverr;
  transfers_.push_back(current_);
  in_access_ = false;
}

bool ApbWatch::irq_at(uint64_t cycle) const {
  if (cycle < first_cycle_ || cycle - first_cycle_ >= irq_.size())
    harness_.fail("irq level of cycle " + std::to_string(cycle) + " was not recorded");
  return irq_[cycle - first_cycle_];
}

uint64_t ApbWatch::irq_rise(uint64_t from) const {
  for (uint64_t cycle = std::max(from, first_cycle_); cycle - first_cycle_ < irq_.size(); ++cycle)
    if (irq_[cycle - first_cycle_]) return cycle;
  return UINT64_MAX;
}

unsigned ApbWatch::check_wait_states() {
  for (; checked_ < transfers_.size(); ++checked_) {
    const Transfer& transfer = transfers_[checked_];
    const bool commit = transfer.is_write && (transfer.offset & 0xffcu) == ATW_REG_COMMIT;
    const unsigned limit = commit ? 8 : 0;
    if (transfer.waits > limit)
      harness_.fail(std::string(transfer.is_write ? "write of " : "read of ") +
                    register_name(transfer.offset) + " at cycle " +
                    std::to_string(transfer.setup_cycle) + " took " +
                    std::to_string(transfer.waits) + " wait states, at most " +
                    std::to_string(limit) + " allowed");
    if (commit) commit_waits_max_ = std::max(commit_waits_max_, transfer.waits);
  }
  return commit_waits_max_;
}

// FRAME RIG

namespace {

int32_t fixed(double value, int fraction_bits) {
  return int32_t(std::llround(std::ldexp(value, fraction_bits)));
}

}  // namespace

RegsRig::RegsRig(Harness& harness, const RigSettings& settings) : harness_(harness) {
  const RigSettings& s = settings;
  config_.out_width = s.out_width;
  config_.out_height = s.out_height;
  config_.active_start = s.active_start;
  config_.band_lead = s.band_lead;
  config_.stale_limit = s.stale_limit;

  // Buffers above 4 GB, so the high address words matter
  uint64_t cursor = (uint64_t(1) << 32) + 0x200000;
  auto allocate = [&](uint64_t bytes) {
    uint64_t base = cursor;
    cursor = (base + bytes + 0xfff) / 0x1000 * 0x1000 + 0x1000;
    return base;
  };
  const double focal = 1000.0;
  row_bytes_ = 64ull * ((tiles() + 3) / 4);
  for (unsigned e = 0; e < 2; ++e) {
    atw::EyeConfig& eye = config_.eye[e];
    const double out_cx = s.out_width / 2.0, out_cy = s.out_height / 2.0;
    const double src_cx = s.src_width / 2.0 + 2.0 * e, src_cy = s.src_height / 2.0;
    eye.a = {fixed(focal, 16), 0, fixed(out_cx, 16), 0, fixed(focal, 16), fixed(out_cy, 16),
             0, 0, fixed(1.0, 16)};
    eye.b = {fixed(1.0 / focal, 28), 0, fixed(-src_cx / focal, 28),
             0, fixed(1.0 / focal, 28), fixed(-src_cy / focal, 28),
             0, 0, fixed(1.0, 28)};
    eye.src_width = s.src_width;
    eye.src_height = s.src_height;
    eye.src_pitch = 256 * ((s.src_width + 7) / 8);
    eye.src_base = allocate(uint64_t(eye.src_pitch) * ((s.src_height + 7) / 8));
    eye.plane_base = allocate(row_bytes_ * bands());
    eye.out_pitch = (4 * s.out_width + 127) / 128 * 128;
    eye.out_base = allocate(uint64_t(eye.out_pitch) * s.out_height);
  }
  atw::ValidationResult valid = atw::validate(config_, kAxiAddrWidth);
  if (valid.rule != 0)
    harness.fail("scenario: rig configuration breaks rule " + std::to_string(valid.rule));

  load();
  harness.memory.add_burst_observer([this](const AxiBurstRecord& burst) { observe(burst); });
}

void RegsRig::load() {
  AxiMemory& memory = harness_.memory;
  atw::MemoryWrite write = [&memory](uint64_t address, const void* data, size_t size) {
    memory.write(address, data, size);
  };
  for (unsigned e = 0; e < 2; ++e) {
    const atw::EyeConfig& eye = config_.eye[e];
    const std::string side = e ? "right " : "left ";
    memory.add_region(side + "eye buffer", eye.src_base,
                      uint64_t(eye.src_pitch) * ((eye.src_height + 7) / 8), true, false);
    memory.add_region(side + "plane records", eye.plane_base, row_bytes_ * bands(), true, false);
    memory.add_region(side + "output", eye.out_base, uint64_t(eye.out_pitch) * config_.out_height,
                      false, true);
    atw::write_eye_buffer(write, eye,
                          atw::random_image(eye.src_width, eye.src_height, 0x5eed + e));
    std::vector<atw::PlaneRecord> row(tiles(), make_plane(0.0, 0.0, 1.0, 2.0));
    for (unsigned b = 0; b < bands(); ++b) atw::write_plane_records(write, config_, e, b, row);
  }
}

void RegsRig::observe(const AxiBurstRecord& burst) {
  if (burst.write || burst.id != kMaxReadBursts) return;
  const uint64_t base = config_.eye[0].plane_base;
  if (burst.addr < base || burst.addr >= base + row_bytes_ * bands()) return;
  if ((burst.addr - base) % row_bytes_ == 0)
    starts_.push_back({burst.cycle, unsigned((burst.addr - base) / row_bytes_)});
}

void RegsRig::write_config() {
  for (const atw::RegisterWrite& reg : config_.register_writes())
    reg_write(harness_, reg.offset, reg.value);
}

ApbResult RegsRig::commit() {
  ApbResult result = apb_access(harness_, true, ATW_REG_COMMIT, ATW_COMMIT_GO_MASK);
  if (result.slverr) harness_.fail("PSLVERR on COMMIT");
  return result;
}

void RegsRig::commit_valid() {
  commit();
  uint32_t status = reg_read(harness_, ATW_REG_COMMIT_STATUS);
  uint32_t result = field(status, ATW_COMMIT_STATUS_RESULT_MASK, ATW_COMMIT_STATUS_RESULT_SHIFT);
  if (result != ATW_COMMIT_PENDING)
    harness_.fail("COMMIT_STATUS reads " + hex32(status) + " after a valid commit");
}

void RegsRig::enable(bool on) { reg_write(harness_, ATW_REG_CTRL, on ? ATW_CTRL_ENABLE_MASK : 0); }

void RegsRig::start_display(unsigned cycles_per_line, unsigned total_lines,
                            uint64_t cycles_to_vsync) {
  DisplayTimingConfig timing;
  timing.cycles_per_line = cycles_per_line;
  timing.total_lines = total_lines;
  uint64_t frame = uint64_t(cycles_per_line) * total_lines;
  if (cycles_to_vsync == 0 || cycles_to_vsync > frame)
    harness_.fail("scenario: display start beyond one frame");
  uint64_t position = frame - cycles_to_vsync;
  timing.start_line = unsigned(position / cycles_per_line);
  timing.start_cycle = unsigned(position % cycles_per_line);
  harness_.display.configure(timing);
  harness_.display.set_running(true);
}

// Returns in the cycle after the last one in which the crossing may deliver the vsync
void RegsRig::wait_vsync(uint64_t count, uint64_t limit) {
  const DisplayTiming& display = harness_.display;
  harness_.wait_for(
      [&] {
        return display.frames() >= count &&
               harness_.cycle() > display.engine_window(count, 0).last;
      },
      limit, "vsync " + std::to_string(count));
}

Pose RegsRig::pose(unsigned index) const {
  PoseAngles angles;
  angles.yaw = 0.5 * (index % 5);
  angles.pitch = -0.25 * (index % 3);
  return make_pose(angles, 0x1000u + 0x101u * index);
}

unsigned RegsRig::send_pose(unsigned index, uint64_t at_cycle) {
  return harness_.pose.send(pose(index), at_cycle);
}

void RegsRig::wait_dones(size_t count, uint64_t limit) {
  harness_.wait_for([&] { return dones() >= count; }, limit,
                    std::to_string(count) + " band dones");
}

void RegsRig::wait_starts(size_t count, uint64_t limit) {
  harness_.wait_for([&] { return starts_.size() >= count; }, limit,
                    std::to_string(count) + " band starts");
}

uint64_t RegsRig::record_burst(unsigned eye, unsigned band) const {
  return atw::plane_burst_address(config_, eye, band, 0);
}

uint64_t RegsRig::output_row(unsigned eye, unsigned band, unsigned row) const {
  return atw::output_address(config_.eye[eye], 0, 32 * band + row);
}
