#include "scene.h"

#include <algorithm>
#include <cstdlib>
#include <cmath>
#include <cstdio>
#include <random>
#include <stdexcept>

#include "atw_regs.h"

// FORMATTING

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

std::string hex64(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

namespace {

constexpr double kPi = 3.14159265358979323846;

int32_t fixed(double value, int fraction_bits) {
  return int32_t(std::llround(std::ldexp(value, fraction_bits)));
}

int16_t q15(double value) {
  long long raw = std::llround(value * 32768.0);
  return int16_t(std::max(-32768LL, std::min(32767LL, raw)));
}

uint64_t align_up(uint64_t value, uint64_t alignment) {
  return (value + alignment - 1) / alignment * alignment;
}

}  // namespace

// POSES AND PLANES

Pose make_pose(const PoseAngles& angles, uint32_t timestamp) {
  struct Quaternion {
    double w, x, y, z;
  };
  auto multiply = [](Quaternion a, Quaternion b) {
    return Quaternion{a.w * b.w - a.x * b.x - a.y * b.y - a.z * b.z,
                      a.w * b.x + a.x * b.w + a.y * b.z - a.z * b.y,
                      a.w * b.y - a.x * b.z + a.y * b.w + a.z * b.x,
                      a.w * b.z + a.x * b.y - a.y * b.x + a.z * b.w};
  };
  auto half = [](double degrees) { return degrees * kPi / 360.0; };
  Quaternion yaw{std::cos(half(angles.yaw)), 0, std::sin(half(angles.yaw)), 0};
  Quaternion pitch{std::cos(half(angles.pitch)), std::sin(half(angles.pitch)), 0, 0};
  Quaternion roll{std::cos(half(angles.roll)), 0, 0, std::sin(half(angles.roll))};
  Quaternion q = multiply(multiply(yaw, pitch), roll);
  if (q.w < 0) q = {-q.w, -q.x, -q.y, -q.z};

  Pose pose;
  pose.qw = q15(q.w);
  pose.qx = q15(q.x);
  pose.qy = q15(q.y);
  pose.qz = q15(q.z);
  pose.tx = int16_t(std::lround(angles.tx * 10.0));
  pose.ty = int16_t(std::lround(angles.ty * 10.0));
  pose.tz = int16_t(std::lround(angles.tz * 10.0));
  pose.timestamp = timestamp;
  return pose;
}

atw::Pose model_pose(const Pose& pose) {
  atw::Pose out;
  out.qw = pose.qw;
  out.qx = pose.qx;
  out.qy = pose.qy;
  out.qz = pose.qz;
  out.tx = pose.tx;
  out.ty = pose.ty;
  out.tz = pose.tz;
  out.timestamp = pose.timestamp;
  return out;
}

atw::PlaneRecord make_plane(double nx, double ny, double nz, double distance) {
  double length = std::sqrt(nx * nx + ny * ny + nz * nz);
  atw::PlaneRecord record;
  record.n = {q15(nx / length), q15(ny / length), q15(nz / length)};
  record.rho = uint32_t(std::llround(std::ldexp(1.0, 40) / (distance * 1e4)));
  return record;
}

// AXI BEHAVIOUR

void random_backpressure(AxiMemory& memory, uint64_t seed) {
  std::mt19937_64 rng(seed ^ 0x6261636bull);
  auto pick = [&](double low, double high) {
    return low + (high - low) * double(rng() >> 11) * (1.0 / 9007199254740992.0);
  };
  AxiMemoryConfig& config = memory.config();
  config.read_latency = 20 + unsigned(rng() % 181);
  config.read_latency_jitter = unsigned(rng() % 64);
  config.write_latency = 1 + unsigned(rng() % 16);
  config.arready_gap = pick(0.0, 0.4);
  config.rvalid_gap = pick(0.0, 0.4);
  config.awready_gap = pick(0.0, 0.4);
  config.wready_gap = pick(0.1, 0.5);
  config.bvalid_gap = pick(0.0, 0.4);
  config.interleave_reads = true;
}

void target_backpressure(AxiMemory& memory) {
  AxiMemoryConfig& config = memory.config();
  config.read_latency = 160;
  config.read_latency_jitter = 0;
  config.write_latency = 1;
  config.arready_gap = 0.0;
  config.rvalid_gap = 0.0;
  config.awready_gap = 0.0;
  config.wready_gap = 0.5;
  config.bvalid_gap = 0.0;
  config.interleave_reads = false;
}

// SCENE

Scene::Scene(Harness& harness, const SceneSettings& settings)
    : harness_(harness), settings_(settings) {
  build();

  // Dones, poses and bursts from before the scene belong to an earlier one
  first_done_ = harness_.bands().size();
  poses_before_ = harness_.pose.sent().size();
  stats_before_ = harness_.memory.stats();

  harness_.memory.add_burst_observer([this](const AxiBurstRecord& burst) {
    if (!closed_) observe_burst(burst);
  });
  harness_.memory.add_write_observer([this](const AxiWriteBeat& beat) {
    if (!closed_) observe_write(beat);
  });
  harness_.add_monitor([this] {
    while (!closed_ && first_done_ + checked_ < harness_.bands().size())
      check_band(harness_.bands()[first_done_ + checked_]);
  });
}

void Scene::build() {
  const SceneSettings& s = settings_;
  std::mt19937_64 rng(harness_.options().seed * 0x9e3779b97f4a7c15ull + 17);

  config_.out_width = s.out_width;
  config_.out_height = s.out_height;
  config_.active_start = s.active_start;
  config_.band_lead = s.band_lead;
  config_.stale_limit = s.stale_limit;

  const unsigned tx_count = tiles();
  const unsigned band_count = bands();
  uint64_t cursor = (s.high_addresses && kAxiAddrWidth > 33) ? (uint64_t(1) << 32) : 0;
  cursor += 0x100000;
  auto allocate = [&](uint64_t bytes, uint64_t offset) {
    uint64_t base = cursor + offset;
    cursor = align_up(base + bytes, 0x1000) + 0x1000;
    return base;
  };

  for (unsigned e = 0; e < 2; ++e) {
    atw::EyeConfig& eye = config_.eye[e];
    double display_cx = s.display_cx < 0 ? s.out_width / 2.0 : s.display_cx;
    double display_cy = s.display_cy < 0 ? s.out_height / 2.0 : s.display_cy;
    double render_cx = (s.render_cx < 0 ? s.src_width / 2.0 : s.render_cx) +
                       (e ? s.eye_offset_x : 0.0);
    double render_cy = s.render_cy < 0 ? s.src_height / 2.0 : s.render_cy;

    eye.a = {fixed(s.display_focal, 16), 0, fixed(display_cx, 16),
             0, fixed(s.display_focal, 16), fixed(display_cy, 16),
             0, 0, fixed(1.0, 16)};
    eye.b = {fixed(1.0 / s.render_focal, 28), 0, fixed(-render_cx / s.render_focal, 28),
             0, fixed(1.0 / s.render_focal, 28), fixed(-render_cy / s.render_focal, 28),
             0, 0, fixed(1.0, 28)};

    // Right eye buffers get padding past the minimum pitch
    eye.src_width = s.src_width;
    eye.src_height = s.src_height;
    eye.src_pitch = uint32_t(256 * ((s.src_width + 7) / 8) + 256 * e);
    eye.src_base = allocate(uint64_t(eye.src_pitch) * ((s.src_height + 7) / 8), 0);

    plane_bytes_[e] = 64ull * ((tx_count + 3) / 4) * band_count;
    eye.plane_base = allocate(plane_bytes_[e], 0x40 * (1 + e));

    eye.out_pitch = uint32_t(align_up(4 * s.out_width, 128) + 128 * e);
    eye.out_base = allocate(uint64_t(eye.out_pitch) * s.out_height, 0x80 * (1 + 2 * e));

    if (s.texture == Texture::kRamp) {
      atw::RampSlopes slopes;
      if (e) slopes = {{7, 2, 4}, {1, 6, 8}};
      images_[e] = atw::ramp_image(s.src_width, s.src_height, slopes);
    } else {
      images_[e] = atw::random_image(s.src_width, s.src_height, rng());
    }

    planes_[e].resize(size_t(tx_count) * band_count);
    for (auto& record : planes_[e]) {
      if (!s.random_planes) {
        record = s.plane;
        continue;
      }
      std::uniform_real_distribution<double> tilt(-0.4, 0.4);
      std::uniform_real_distribution<double> depth(std::log(0.3), std::log(10.0));
      double nx = tilt(rng), ny = tilt(rng);
      record = make_plane(nx, ny, 1.0, std::exp(depth(rng)));
    }
  }

  atw::ValidationResult valid = atw::validate(config_, kAxiAddrWidth);
  if (valid.rule != 0)
    harness_.fail("scene configuration fails validation rule " + std::to_string(valid.rule) +
                  " for eye " + std::to_string(valid.eye));
}

void Scene::set_plane(unsigned eye, unsigned band, unsigned tile_x,
                      const atw::PlaneRecord& record) {
  planes_[eye].at(size_t(band) * tiles() + tile_x) = record;
}

// SET-UP

void Scene::load() {
  AxiMemory& memory = harness_.memory;
  memory.clear_regions();
  std::mt19937_64 rng(harness_.options().seed ^ 0x6c6f6164ull);
  atw::MemoryWrite write = [&memory](uint64_t address, const void* data, size_t size) {
    memory.write(address, data, size);
  };

  for (unsigned e = 0; e < 2; ++e) {
    const atw::EyeConfig& eye = config_.eye[e];
    const std::string side = e ? "right " : "left ";
    memory.add_region(side + "eye buffer", eye.src_base,
                      uint64_t(eye.src_pitch) * ((eye.src_height + 7) / 8), true, false);
    memory.add_region(side + "plane records", eye.plane_base, plane_bytes_[e], true, false);
    memory.add_region(side + "output", eye.out_base, uint64_t(eye.out_pitch) * config_.out_height,
                      false, true);

    // Padding of the eye buffer and of the record rows holds noise the engine never uses
    std::vector<uint8_t> noise(uint64_t(eye.src_pitch) * ((eye.src_height + 7) / 8));
    for (auto& byte : noise) byte = uint8_t(rng());
    memory.write(eye.src_base, noise.data(), noise.size());
    atw::write_eye_buffer(write, eye, images_[e]);

    std::vector<uint8_t> rows(plane_bytes_[e]);
    for (auto& byte : rows) byte = uint8_t(rng());
    memory.write(eye.plane_base, rows.data(), rows.size());
    for (unsigned b = 0; b < bands(); ++b) {
      std::vector<atw::PlaneRecord> row(planes_[e].begin() + size_t(b) * tiles(),
                                        planes_[e].begin() + size_t(b + 1) * tiles());
      atw::write_plane_records(write, config_, e, b, row);
    }

    std::vector<uint8_t> canary(uint64_t(eye.out_pitch) * config_.out_height);
    for (auto& byte : canary) byte = uint8_t(rng());
    memory.write(eye.out_base, canary.data(), canary.size());
  }
}

void Scene::program() {
  ApbDriver& apb = harness_.apb;
  bool slverr = false;

  for (const atw::RegisterWrite& reg : config_.register_writes()) {
    apb.write(reg.offset, reg.value, 0xf, &slverr);
    harness_.check(!slverr, "PSLVERR on configuration write to " + hex32(reg.offset));
  }
  for (const atw::RegisterWrite& reg : config_.register_writes()) {
    uint32_t value = apb.read(reg.offset, &slverr);
    harness_.check(!slverr && value == reg.value,
                   "shadow register " + hex32(reg.offset) + " reads " + hex32(value) +
                       ", written " + hex32(reg.value));
  }

  apb.write(ATW_REG_COMMIT, ATW_COMMIT_GO_MASK, 0xf, &slverr);
  harness_.check(!slverr, "PSLVERR on COMMIT");
  uint32_t status = apb.read(ATW_REG_COMMIT_STATUS);
  uint32_t result = (status & ATW_COMMIT_STATUS_RESULT_MASK) >> ATW_COMMIT_STATUS_RESULT_SHIFT;
  harness_.check(result == ATW_COMMIT_PENDING,
                 "COMMIT_STATUS after a valid commit reads " + hex32(status) + ", expected pending");

  apb.write(ATW_REG_CTRL, ATW_CTRL_ENABLE_MASK);
}

void Scene::start_display(uint64_t cycles_to_vsync) {
  DisplayTimingConfig timing;
  timing.cycles_per_line = settings_.cycles_per_line;
  timing.total_lines = settings_.total_lines ? settings_.total_lines
                                             : settings_.active_start + settings_.out_height + 4;
  uint64_t frame = uint64_t(timing.cycles_per_line) * timing.total_lines;
  if (cycles_to_vsync == 0 || cycles_to_vsync > frame)
    harness_.fail("display start beyond one frame");
  uint64_t position = frame - cycles_to_vsync;
  timing.start_line = unsigned(position / timing.cycles_per_line);
  timing.start_cycle = unsigned(position % timing.cycles_per_line);
  harness_.display.configure(timing);
}

atw::BandResult Scene::render(const Pose& pose, unsigned band) const {
  const AxiMemory& memory = harness_.memory;
  atw::MemoryRead read = [&memory](uint64_t address, void* data, size_t size) {
    memory.read(address, data, size);
  };
  atw::ReadResponse response = [this](uint64_t address) { return read_response(address); };
  return atw::render_band(config_, params_, model_pose(pose), band, read, response);
}

uint32_t Scene::read_response(uint64_t burst_address) const {
  return harness_.memory.response(burst_address, 64, false);
}

// RUN

void Scene::send_pose(const Pose& pose) {
  unsigned packet = harness_.pose.send(pose, harness_.cycle());
  poses_.push_back({packet, pose});
}

void Scene::run(const std::vector<Pose>& poses, unsigned band_count, uint64_t limit,
                bool send_first) {
  schedule_ = poses;
  next_pose_ = 1;
  if (send_first && !schedule_.empty()) send_pose(schedule_[0]);
  harness_.wait_for([&] { return done_.size() >= band_count; }, limit,
                    std::to_string(band_count) + " band dones");
}

uint64_t Scene::band_eligible_cycle(unsigned index) const {
  const DisplayTiming& display = harness_.display;
  uint64_t frame = frame_base_ + index / bands();
  unsigned band = index % bands();
  if (frame >= display.frames()) return harness_.cycle();

  // First cycle in which the engine may have seen the start line
  unsigned line = atw::band_start_line(config_, band);
  return display.engine_window(frame + 1, line).first + (line ? 0 : 1);
}

void Scene::align_next_frame() {
  harness_.check(checked_ % bands() == 0 && starts_.size() == checked_,
                 "scene: frame alignment with a frame in progress");
  frame_base_ = harness_.display.frames() - checked_ / bands();
}

// AXI OBSERVERS

void Scene::observe_burst(const AxiBurstRecord& burst) {
  if (burst.write) {
    if (aw_tile_bursts_.empty())
      aw_tile_bursts_ = atw::tile_write_bursts(config_, aw_eye_, aw_band_, aw_tile_, kAxiDataWidth);
    const atw::WriteBurst& expected = aw_tile_bursts_.at(aw_row_);
    if (burst.addr != expected.address || burst.len + 1 != expected.beats)
      harness_.fail("AW " + std::to_string(aw_count_) + " is " + hex64(burst.addr) + " len " +
                    std::to_string(burst.len) + ", expected " + hex64(expected.address) +
                    " len " + std::to_string(expected.beats - 1) + " (band " +
                    std::to_string(aw_band_) + " eye " + std::to_string(aw_eye_) + " tile " +
                    std::to_string(aw_tile_) + " row " + std::to_string(expected.row) + ")");
    if (burst.id != 0) harness_.fail("AWID " + std::to_string(burst.id) + ", expected 0");

    // W data follows AW order, so each beat is counted for the band of its burst
    write_data_.push_back({band_write_error_.size(), expected.beats});
    if (burst.resp != AXI_OKAY) aw_band_error_ = true;
    next_expected_burst();
    return;
  }

  const atw::EyeConfig* eyes = config_.eye.data();
  if (burst.id == kMaxReadBursts) {
    ++plane_reads_;
    for (unsigned e = 0; e < 2; ++e) {
      if (burst.addr < eyes[e].plane_base || burst.addr >= eyes[e].plane_base + plane_bytes_[e])
        continue;
      uint64_t offset = burst.addr - eyes[e].plane_base;
      if (offset % 64) harness_.fail("plane-record read at " + hex64(burst.addr) + " not aligned");
      uint64_t row_bytes = 64ull * ((tiles() + 3) / 4);
      unsigned band = unsigned(offset / row_bytes);
      if (e == 0 && offset % row_bytes == 0) {
        unsigned expected = unsigned(starts_.size() % bands());
        if (band != expected)
          harness_.fail("first plane-record read of band " + std::to_string(band) +
                        " while band " + std::to_string(expected) + " was next");
        starts_.push_back(burst.cycle);
        if (next_pose_ < schedule_.size()) send_pose(schedule_[next_pose_++]);
        if (disable_after_ && starts_.size() == disable_after_ && !disabled_) {
          harness_.apb.post(true, ATW_REG_CTRL, 0);
          disabled_ = true;
        }
      }
      return;
    }
    harness_.fail("plane-record read at " + hex64(burst.addr) + " outside both record arrays");
  }

  if (burst.id > kMaxReadBursts)
    harness_.fail("ARID " + std::to_string(burst.id) + " beyond MAX_READ_BURSTS");
  ++line_fills_;
  for (unsigned e = 0; e < 2; ++e) {
    const atw::EyeConfig& eye = eyes[e];
    if (burst.addr < eye.src_base) continue;
    uint64_t offset = burst.addr - eye.src_base;
    uint64_t block_row = offset / eye.src_pitch;
    uint64_t within = offset % eye.src_pitch;
    if (block_row >= (eye.src_height + 7) / 8) continue;
    if (within % 64) break;
    uint64_t lx = 2 * (within / 256) + ((within / 64) & 1);
    uint64_t ly = 2 * block_row + ((within / 128) & 1);
    if (lx <= (eye.src_width - 1) / 4 && ly <= (eye.src_height - 1) / 4) return;
    break;
  }
  harness_.fail("line fill at " + hex64(burst.addr) + " is not a line of either eye buffer");
}

void Scene::next_expected_burst() {
  ++aw_count_;
  if (++aw_row_ < aw_tile_bursts_.size()) return;
  aw_row_ = 0;
  aw_tile_bursts_.clear();
  if (++aw_tile_ < tiles()) return;
  aw_tile_ = 0;
  if (++aw_eye_ < 2) return;
  aw_eye_ = 0;
  band_write_error_.push_back(aw_band_error_);
  aw_band_error_ = false;
  aw_band_ = (aw_band_ + 1) % bands();
}

bool Scene::locate_output(uint64_t address, unsigned& eye, unsigned& x, unsigned& y) const {
  for (unsigned e = 0; e < 2; ++e) {
    const atw::EyeConfig& out = config_.eye[e];
    if (address < out.out_base) continue;
    uint64_t offset = address - out.out_base;
    uint64_t row = offset / out.out_pitch;
    uint64_t column = offset % out.out_pitch;
    if (row >= config_.out_height || column >= 4ull * config_.out_width) continue;
    eye = e;
    x = unsigned(column / 4);
    y = unsigned(row);
    return true;
  }
  return false;
}

void Scene::observe_write(const AxiWriteBeat& beat) {
  const uint32_t all = kAxiDataBytes >= 32 ? 0xffffffffu : (1u << kAxiDataBytes) - 1;
  if (beat.strb != all) harness_.fail("WSTRB " + hex32(beat.strb) + " not all ones");
  if (write_data_.empty()) harness_.fail("W beat without an AW");
  WriteData& burst = write_data_.front();
  const unsigned band = unsigned(burst.index % bands());
  auto& counts = write_count_[burst.index];
  for (unsigned e = 0; e < 2; ++e)
    if (counts[e].empty()) counts[e].assign(size_t(32) * config_.out_width, 0);

  for (unsigned lane = 0; lane < kAxiDataBytes; lane += 4) {
    unsigned eye, x, y;
    uint64_t address = beat.lane_base + lane;
    if (!locate_output(address, eye, x, y))
      harness_.fail("write at " + hex64(address) + " outside both output frames");
    if (y / 32 != band)
      harness_.fail("write at " + hex64(address) + " (row " + std::to_string(y) +
                    ") in a burst of band " + std::to_string(band));
    uint8_t& count = counts[eye][size_t(y % 32) * config_.out_width + x];
    if (count < 255) ++count;
  }
  if (--burst.beats == 0) write_data_.pop_front();
}

// BAND CHECK

void Scene::check_band(const BandDone& done) {
  const size_t index = checked_++;
  const unsigned band = unsigned(index % bands());
  const std::string name = "band " + std::to_string(band) + " (done " + std::to_string(index) + ")";
  if (done.band != band)
    harness_.fail("band_done_band is " + std::to_string(done.band) + ", expected " +
                  std::to_string(band) + " for done " + std::to_string(index));
  if (index >= starts_.size()) harness_.fail(name + " done before its first plane-record read");
  const uint64_t start = starts_[index];
  const uint64_t eligible = band_eligible_cycle(unsigned(index));

  // Latched pose: the newest packet accepted before the latch, which lies in [eligible, start)
  const Pose* latched = nullptr;
  uint64_t accepted = 0;
  for (const PoseEntry& entry : poses_) {
    uint64_t cycle = harness_.pose.sent_cycle(entry.packet);
    if (cycle >= start) continue;
    if (cycle >= eligible)
      harness_.fail(name + ": pose packet " + std::to_string(entry.packet) + " accepted at cycle " +
                    std::to_string(cycle) + ", inside the latch window [" +
                    std::to_string(eligible) + ", " + std::to_string(start) +
                    "), so the test cannot tell which pose the band used");
    if (!latched || cycle >= accepted) {
      latched = &entry.pose;
      accepted = cycle;
    }
  }
  const Pose identity;
  const Pose& pose = latched ? *latched : identity;

  // Expected status; the stale bit is left out when the limit falls inside the latch window
  unsigned expected = 0;
  unsigned unknown = 0;
  if (!latched) {
    expected |= BAND_STALE;
  } else {
    uint64_t oldest = start - accepted;
    uint64_t youngest = std::max(eligible, accepted + 1) - accepted;
    uint64_t limit = config_.stale_limit;
    if (youngest > limit + 2) expected |= BAND_STALE;
    else if (oldest + 2 > limit) unknown |= BAND_STALE;
  }
  const uint64_t epoch = frame_base_ + index / bands() + 1;
  const unsigned deadline = atw::band_deadline_line(config_, band);
  auto late = [&](unsigned line, uint64_t vsyncs) {
    return vsyncs > epoch || (vsyncs == epoch && line >= deadline);
  };
  if (late(done.line, done.vsyncs)) expected |= BAND_LATE;
  if (late(done.line, done.vsyncs) != late(done.line_next, done.vsyncs_next)) unknown |= BAND_LATE;

  atw::BandResult model = render(pose, band);
  if (model.read_error) expected |= BAND_READ_ERROR;
  if (index >= band_write_error_.size())
    harness_.fail(name + " done before all its write bursts were issued");
  if (band_write_error_[index]) expected |= BAND_WRITE_ERROR;

  if ((done.status & ~unknown) != (expected & ~unknown)) {
    char text[160];
    std::snprintf(text, sizeof text,
                  "%s: band_done_status 0x%x, expected 0x%x (bits stale, late, read error, write "
                  "error; ignored 0x%x)",
                  name.c_str(), done.status, expected, unknown);
    harness_.fail(text);
  }

  // Pixels: every in-frame pixel written once by the band's own bursts, with the model's value
  unsigned mismatches = 0;
  std::string first;
  const unsigned rows = std::min(32u, config_.out_height - 32 * band);
  std::array<std::vector<uint8_t>, 2> counts = std::move(write_count_[index]);
  write_count_.erase(index);
  for (unsigned e = 0; e < 2; ++e) {
    const atw::EyeConfig& eye = config_.eye[e];
    for (const atw::PixelWrite& pixel : model.eye[e].pixels) {
      unsigned count =
          counts[e].empty() ? 0 : counts[e][size_t(pixel.y % 32) * config_.out_width + pixel.x];
      if (count != 1)
        harness_.fail(name + ": eye " + std::to_string(e) + " pixel (" + std::to_string(pixel.x) +
                      ", " + std::to_string(pixel.y) + ") written " + std::to_string(count) +
                      " times");

      // A failed write burst leaves memory as it was, so its pixels cannot be read back
      unsigned tile_x = pixel.x / 32;
      uint64_t row_address = atw::output_address(eye, 32 * tile_x, pixel.y);
      unsigned row_bytes = 4 * std::min(32u, config_.out_width - 32 * tile_x);
      if (harness_.memory.response(row_address, row_bytes, true) != AXI_OKAY) continue;

      uint32_t seen = harness_.memory.read32(pixel.address);
      if (seen == pixel.rgba) continue;
      if (mismatches++ == 0) {
        static const char* kinds[] = {"sample", "transparent", "poisoned"};
        first = "eye " + std::to_string(e) + " pixel (" + std::to_string(pixel.x) + ", " +
                std::to_string(pixel.y) + ") kind " + kinds[pixel.kind % 3] + " expected " +
                hex32(pixel.rgba) + " seen " + hex32(seen);
      }
    }
    if (model.eye[e].pixels.size() != size_t(rows) * config_.out_width)
      harness_.fail(name + ": model wrote an unexpected number of pixels");
  }
  if (mismatches)
    harness_.fail(name + ": " + std::to_string(mismatches) + " pixels differ from the model, first " +
                  first);

  BandRecord record;
  record.band = band;
  record.start_cycle = start;
  record.done_cycle = done.cycle;
  record.status = done.status;
  record.expected_status = expected;
  record.poisoned_pixels = model.eye[0].poisoned_pixels + model.eye[1].poisoned_pixels;
  record.pose = pose;
  std::printf("band %u: latch window [%llu, %llu), done %llu, %llu cycles, status 0x%x, %u "
              "poisoned pixels, %zu descriptors\n",
              band, (unsigned long long)eligible, (unsigned long long)start,
              (unsigned long long)done.cycle, (unsigned long long)(done.cycle - start),
              done.status, record.poisoned_pixels, model.descriptors().size());
  record.model = std::move(model);
  done_.push_back(std::move(record));
}

// FINAL CHECKS

void Scene::finish(unsigned quiet_cycles) {
  // No further frame may arm while the engine is watched for stray bands
  harness_.apb.write(ATW_REG_CTRL, 0);
  harness_.step(quiet_cycles);
  harness_.check(harness_.bands().size() - first_done_ == done_.size(),
                 "band_done after the last expected band");
  harness_.check(harness_.memory.idle(), "AXI traffic outstanding after the last band");

  ApbDriver& apb = harness_.apb;
  const AxiStats& stats = harness_.memory.stats();
  uint32_t state = apb.read(ATW_REG_STATUS);
  harness_.check(state == 0, "STATUS reads " + hex32(state) + " after the run, expected idle");
  unsigned stale = 0, late = 0;
  bool read_error = false, write_error = false;
  for (const BandRecord& record : done_) {
    stale += (record.status & BAND_STALE) != 0;
    late += (record.status & BAND_LATE) != 0;
    read_error |= (record.status & BAND_READ_ERROR) != 0;
    write_error |= (record.status & BAND_WRITE_ERROR) != 0;
  }
  auto expect_register = [&](uint32_t offset, uint32_t expected, const char* name) {
    uint32_t value = apb.read(offset);
    harness_.check(value == expected, std::string(name) + " reads " + hex32(value) +
                                          ", expected " + hex32(expected));
  };
  expect_register(ATW_REG_BANDS_DONE, uint32_t(done_.size()), "BANDS_DONE");
  expect_register(ATW_REG_BANDS_STALE, stale, "BANDS_STALE");
  expect_register(ATW_REG_BANDS_LATE, late, "BANDS_LATE");
  expect_register(ATW_REG_BANDS_DROPPED, 0, "BANDS_DROPPED");
  const uint64_t read_errors = stats.read_error_bursts - stats_before_.read_error_bursts;
  const uint64_t write_errors = stats.write_error_bursts - stats_before_.write_error_bursts;
  expect_register(ATW_REG_READ_ERRORS, uint32_t(read_errors), "READ_ERRORS");
  expect_register(ATW_REG_WRITE_ERRORS, uint32_t(write_errors), "WRITE_ERRORS");
  expect_register(ATW_REG_POSES_ACCEPTED, uint32_t(harness_.pose.sent().size() - poses_before_),
                  "POSES_ACCEPTED");
  expect_register(ATW_REG_POSES_DROPPED, 0, "POSES_DROPPED");

  if (!done_.empty()) {
    const BandRecord& last = done_.back();
    expect_register(ATW_REG_LAST_BAND,
                    ATW_LAST_BAND_VALID_MASK | (last.status << ATW_LAST_BAND_STATUS_SHIFT) |
                        (last.band << ATW_LAST_BAND_BAND_SHIFT),
                    "LAST_BAND");
  }

  uint32_t info = apb.read(ATW_REG_READ_ERROR_INFO);
  harness_.check(((info & ATW_ERROR_INFO_VALID_MASK) != 0) == (read_errors != 0),
                 "READ_ERROR_INFO reads " + hex32(info));
  if (read_errors) {
    uint64_t address = apb.read(ATW_REG_READ_ERROR_ADDR_LO) |
                       uint64_t(apb.read(ATW_REG_READ_ERROR_ADDR_HI)) << 32;
    harness_.check(harness_.memory.response(address & ~uint64_t(63), 64, false) != AXI_OKAY,
                   "READ_ERROR_ADDR " + hex64(address) + " is not a failing burst");
  }
  info = apb.read(ATW_REG_WRITE_ERROR_INFO);
  harness_.check(((info & ATW_ERROR_INFO_VALID_MASK) != 0) == (write_errors != 0),
                 "WRITE_ERROR_INFO reads " + hex32(info));

  uint32_t raw = apb.read(ATW_REG_IRQ_RAW);
  uint32_t expected = ATW_IRQ_COMMIT_APPLIED;
  if (!done_.empty()) expected |= ATW_IRQ_BAND_DONE;
  if (stale) expected |= ATW_IRQ_STALE;
  if (late) expected |= ATW_IRQ_LATE;
  if (read_errors) expected |= ATW_IRQ_READ_ERROR;
  if (write_errors) expected |= ATW_IRQ_WRITE_ERROR;
  harness_.check(raw == expected, "IRQ_RAW reads " + hex32(raw) + ", expected " + hex32(expected));
  harness_.check(!harness_.irq(), "irq high with every source disabled");

  // Read traffic totals, for the log
  std::printf("traffic: %llu line fills, %llu plane-record reads, %llu write bursts, %u reads "
              "in flight at most\n",
              (unsigned long long)line_fills_, (unsigned long long)plane_reads_,
              (unsigned long long)(stats.write_bursts - stats_before_.write_bursts),
              stats.reads_outstanding_max);
}

// CASE FOLDER

void Scene::dump_case(const std::string& folder) const {
  if (std::system(("mkdir -p '" + folder + "'").c_str()) != 0)
    harness_.fail("cannot create case folder " + folder);
  auto open = [&](const std::string& name) {
    std::FILE* file = std::fopen((folder + "/" + name).c_str(), "wb");
    if (!file) harness_.fail("cannot write " + folder + "/" + name);
    return file;
  };
  auto put_image = [&](const std::string& name, const std::vector<uint32_t>& rgba) {
    std::FILE* file = open(name);
    bool ok = std::fwrite(rgba.data(), 4, rgba.size(), file) == rgba.size();
    ok &= std::fclose(file) == 0;
    if (!ok) harness_.fail("short write of " + name);
  };

  std::FILE* json = open("case.json");
  std::fprintf(json, "{\"out_width\": %u, \"out_height\": %u,\n \"eyes\": [", config_.out_width,
               config_.out_height);
  for (unsigned e = 0; e < 2; ++e) {
    const atw::EyeConfig& eye = config_.eye[e];
    std::fprintf(json, "%s\n  {\"a\": [", e ? "," : "");
    for (unsigned k = 0; k < 9; ++k) std::fprintf(json, "%s%d", k ? ", " : "", eye.a[k]);
    std::fprintf(json, "], \"b\": [");
    for (unsigned k = 0; k < 9; ++k) std::fprintf(json, "%s%d", k ? ", " : "", eye.b[k]);
    std::fprintf(json, "], \"src_width\": %u, \"src_height\": %u}", eye.src_width,
                 eye.src_height);
  }
  std::fprintf(json, "],\n \"bands\": [");
  for (size_t k = 0; k < done_.size(); ++k) {
    const Pose& pose = done_[k].pose;
    std::fprintf(json, "%s\n  {\"band\": %u, \"q\": [%d, %d, %d, %d], \"t\": [%d, %d, %d], "
                 "\"planes\": [", k ? "," : "", done_[k].band, pose.qw, pose.qx, pose.qy, pose.qz,
                 pose.tx, pose.ty, pose.tz);
    for (unsigned e = 0; e < 2; ++e) {
      std::fprintf(json, "%s[", e ? ", " : "");
      for (unsigned tx = 0; tx < tiles(); ++tx) {
        const atw::PlaneRecord& record = planes_[e][size_t(done_[k].band) * tiles() + tx];
        std::fprintf(json, "%s[%d, %d, %d, %u]", tx ? ", " : "", record.n[0], record.n[1],
                     record.n[2], record.rho);
      }
      std::fprintf(json, "]");
    }
    std::fprintf(json, "]}");
  }
  std::fprintf(json, "]}\n");
  if (std::fclose(json) != 0) harness_.fail("short write of case.json");

  for (unsigned e = 0; e < 2; ++e) {
    put_image("src_" + std::to_string(e) + ".rgba", images_[e].rgba);
    const atw::EyeConfig& eye = config_.eye[e];
    std::vector<uint32_t> output(size_t(config_.out_width) * config_.out_height);
    for (unsigned y = 0; y < config_.out_height; ++y)
      for (unsigned x = 0; x < config_.out_width; ++x)
        output[size_t(y) * config_.out_width + x] =
            harness_.memory.read32(atw::output_address(eye, x, y));
    put_image("out_" + std::to_string(e) + ".rgba", output);
  }
}
