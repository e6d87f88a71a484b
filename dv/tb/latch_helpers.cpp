#include "latch_helpers.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <limits>
#include <random>

#include "atw_regs.h"

namespace {

int32_t fixed(double value, int fraction_bits) {
  return int32_t(std::llround(std::ldexp(value, fraction_bits)));
}

uint64_t align_up(uint64_t value, uint64_t alignment) {
  return (value + alignment - 1) / alignment * alignment;
}

uint64_t plane_bytes(const atw::Config& config) {
  return 64ull * ((atw::tiles_per_row(config.out_width) + 3) / 4) *
         atw::bands_per_frame(config.out_height);
}

bool same_pose(const Pose& a, const Pose& b) {
  return a.qw == b.qw && a.qx == b.qx && a.qy == b.qy && a.qz == b.qz && a.tx == b.tx &&
         a.ty == b.ty && a.tz == b.tz && a.timestamp == b.timestamp;
}

}  // namespace

void light_backpressure(AxiMemory& memory, uint64_t seed) {
  AxiMemoryConfig& config = memory.config();
  config.read_latency = 40 + unsigned(seed % 5) * 10;
  config.read_latency_jitter = 16;
  config.write_latency = 2;
  config.arready_gap = 0.1;
  config.rvalid_gap = 0.1;
  config.awready_gap = 0.1;
  config.wready_gap = 0.2;
  config.bvalid_gap = 0.1;
  config.interleave_reads = true;
}

Pose step_pose(unsigned index, uint32_t timestamp) {
  PoseAngles angles;
  angles.yaw = -2.0 + 0.5 * (index % 9);
  angles.pitch = 0.4 * ((index / 9) % 5) - 0.8;
  angles.roll = 0.3 * (index % 3);
  angles.tx = 2.0 * (index % 4);
  return make_pose(angles, timestamp);
}

// CONFIGURATIONS

FrameWatch::FrameWatch(Harness& harness)
    : harness_(harness), cursor_(((kAxiAddrWidth > 33) ? (uint64_t(1) << 32) : 0) + 0x100000) {
  harness_.memory.clear_regions();
  harness_.memory.add_burst_observer([this](const AxiBurstRecord& burst) { observe_burst(burst); });
  harness_.memory.add_write_observer([this](const AxiWriteBeat& beat) { observe_write(beat); });
  harness_.add_monitor([this] {
    while (checked_ < harness_.bands().size()) retire(harness_.bands()[checked_++]);
  });
}

uint64_t FrameWatch::allocate(uint64_t bytes, uint64_t offset) {
  uint64_t base = cursor_ + offset;
  cursor_ = align_up(base + bytes, 0x1000) + 0x1000;
  return base;
}

atw::Config FrameWatch::make_config(const LayoutSettings& s) {
  atw::Config config;
  config.out_width = s.out_width;
  config.out_height = s.out_height;
  config.active_start = s.active_start;
  config.band_lead = s.band_lead;
  config.stale_limit = s.stale_limit;
  for (unsigned e = 0; e < 2; ++e) {
    atw::EyeConfig& eye = config.eye[e];
    double display_cx = s.out_width / 2.0 + s.display_shift_x;
    double display_cy = s.out_height / 2.0;
    double render_cx = s.src_width / 2.0 + (e ? s.eye_offset_x : 0.0);
    double render_cy = s.src_height / 2.0;
    eye.a = {fixed(s.display_focal, 16),
             0,
             fixed(display_cx, 16),
             0,
             fixed(s.display_focal, 16),
             fixed(display_cy, 16),
             0,
             0,
             fixed(1.0, 16)};
    eye.b = {fixed(1.0 / s.render_focal, 28),
             0,
             fixed(-render_cx / s.render_focal, 28),
             0,
             fixed(1.0 / s.render_focal, 28),
             fixed(-render_cy / s.render_focal, 28),
             0,
             0,
             fixed(1.0, 28)};
    eye.src_width = s.src_width;
    eye.src_height = s.src_height;
    eye.src_pitch = uint32_t(256 * ((s.src_width + 7) / 8) + 256 * e);
    eye.out_pitch = uint32_t(align_up(4 * s.out_width, 128) + 128 * e);
  }
  relocate(config);
  return config;
}

void FrameWatch::relocate(atw::Config& config) {
  for (unsigned e = 0; e < 2; ++e) {
    atw::EyeConfig& eye = config.eye[e];
    eye.src_base = allocate(uint64_t(eye.src_pitch) * ((eye.src_height + 7) / 8), 0);
    eye.plane_base = allocate(plane_bytes(config), 0x40 * (1 + e));
    eye.out_base = allocate(uint64_t(eye.out_pitch) * config.out_height, 0x80 * (1 + 2 * e));
  }
}

unsigned FrameWatch::add_config(const atw::Config& config, const std::string& name) {
  atw::ValidationResult valid = atw::validate(config, kAxiAddrWidth);
  harness_.check(valid.rule == 0,
                 "configuration " + name + " fails validation rule " + std::to_string(valid.rule));

  // Shared record arrays must describe the same bands and outputs
  for (const Entry& other : configs_) {
    if (other.config.eye[0].plane_base != config.eye[0].plane_base) continue;
    bool same =
        other.config.out_width == config.out_width && other.config.out_height == config.out_height;
    for (unsigned e = 0; e < 2; ++e)
      same = same && other.config.eye[e].out_base == config.eye[e].out_base &&
             other.config.eye[e].out_pitch == config.eye[e].out_pitch &&
             other.config.eye[e].plane_base == config.eye[e].plane_base;
    harness_.check(same, "configuration " + name + " shares records with " + other.name +
                             " but not its geometry");
  }

  AxiMemory& memory = harness_.memory;
  atw::MemoryWrite write = [&memory](uint64_t address, const void* data, size_t size) {
    memory.write(address, data, size);
  };
  std::mt19937_64 rng(harness_.options().seed * 0x9e3779b97f4a7c15ull + configs_.size() * 977 + 5);
  auto noise = [&](uint64_t base, uint64_t bytes) {
    std::vector<uint8_t> data(bytes);
    for (auto& byte : data) byte = uint8_t(rng());
    memory.write(base, data.data(), data.size());
  };

  const unsigned tx_count = atw::tiles_per_row(config.out_width);
  const unsigned band_count = atw::bands_per_frame(config.out_height);
  for (unsigned e = 0; e < 2; ++e) {
    const atw::EyeConfig& eye = config.eye[e];
    const std::string label = name + (e ? " right " : " left ");

    uint64_t src_bytes = uint64_t(eye.src_pitch) * ((eye.src_height + 7) / 8);
    if (!loaded_.count(eye.src_base)) {
      loaded_[eye.src_base] = src_bytes;
      memory.add_region(label + "eye buffer", eye.src_base, src_bytes, true, false);
      noise(eye.src_base, src_bytes);
      atw::write_eye_buffer(
          write, eye, atw::random_image(eye.src_width, eye.src_height, rng() ^ ++image_seed_));
    }

    if (!loaded_.count(eye.plane_base)) {
      loaded_[eye.plane_base] = plane_bytes(config);
      memory.add_region(label + "plane records", eye.plane_base, plane_bytes(config), true, false);
      noise(eye.plane_base, plane_bytes(config));
      std::uniform_real_distribution<double> tilt(-0.4, 0.4);
      std::uniform_real_distribution<double> depth(std::log(0.3), std::log(10.0));
      for (unsigned b = 0; b < band_count; ++b) {
        std::vector<atw::PlaneRecord> row;
        for (unsigned tx = 0; tx < tx_count; ++tx) {
          double nx = tilt(rng), ny = tilt(rng);
          row.push_back(make_plane(nx, ny, 1.0, std::exp(depth(rng))));
        }
        atw::write_plane_records(write, config, e, b, row);
      }
    }

    uint64_t out_bytes = uint64_t(eye.out_pitch) * config.out_height;
    if (!loaded_.count(eye.out_base)) {
      loaded_[eye.out_base] = out_bytes;
      memory.add_region(label + "output", eye.out_base, out_bytes, false, true);
      noise(eye.out_base, out_bytes);
    }
  }
  configs_.push_back({name, config});
  return unsigned(configs_.size() - 1);
}

// REGISTERS

void FrameWatch::write_shadow(const atw::Config& config) {
  bool slverr = false;
  for (const atw::RegisterWrite& reg : config.register_writes()) {
    harness_.apb.write(reg.offset, reg.value, 0xf, &slverr);
    harness_.check(!slverr, "PSLVERR on shadow write to " + hex32(reg.offset));
  }
}

ApbResult FrameWatch::commit() {
  ApbResult result = harness_.apb.access(true, ATW_REG_COMMIT, ATW_COMMIT_GO_MASK, 0xf);
  harness_.check(!result.slverr, "PSLVERR on COMMIT");
  return result;
}

uint32_t FrameWatch::read(uint32_t offset) {
  bool slverr = false;
  uint32_t value = harness_.apb.read(offset, &slverr);
  harness_.check(!slverr, "PSLVERR on read of " + hex32(offset));
  return value;
}

void FrameWatch::expect_register(uint32_t offset, uint32_t expected, const std::string& name) {
  uint32_t value = read(offset);
  harness_.check(value == expected,
                 name + " reads " + hex32(value) + ", expected " + hex32(expected));
}

void FrameWatch::expect_commit(uint32_t result, unsigned rule, unsigned eye,
                               const std::string& when) {
  uint32_t expected = (result << ATW_COMMIT_STATUS_RESULT_SHIFT) |
                      (rule << ATW_COMMIT_STATUS_RULE_SHIFT) |
                      (eye << ATW_COMMIT_STATUS_RULE_EYE_SHIFT);
  uint32_t value = read(ATW_REG_COMMIT_STATUS);
  harness_.check(value == expected, "COMMIT_STATUS " + when + " reads " + hex32(value) +
                                        ", expected " + hex32(expected));
}

// DISPLAY

void FrameWatch::start_display(unsigned cycles_per_line, unsigned total_lines,
                               uint64_t cycles_to_vsync) {
  cycles_per_line_ = cycles_per_line;
  DisplayTimingConfig timing;
  timing.cycles_per_line = cycles_per_line;
  timing.total_lines = total_lines;
  uint64_t frame = uint64_t(cycles_per_line) * total_lines;
  harness_.check(cycles_to_vsync > 0 && cycles_to_vsync <= frame, "display start beyond a frame");
  uint64_t position = frame - cycles_to_vsync;
  timing.start_line = unsigned(position / cycles_per_line);
  timing.start_cycle = unsigned(position % cycles_per_line);
  harness_.display.configure(timing);
}

uint64_t FrameWatch::next_vsync() const {
  return harness_.cycle() + harness_.display.cycles_until_line(0);
}

uint64_t FrameWatch::vsync_cycle(uint64_t frame) const {
  const auto& cycles = harness_.display.vsync_cycles();
  if (frame == 0 || frame > cycles.size())
    harness_.fail("vsync " + std::to_string(frame) + " not seen");
  return cycles[frame - 1];
}

uint64_t FrameWatch::frames() const { return harness_.display.vsync_cycles().size(); }

// POSES

unsigned FrameWatch::send_pose(const Pose& pose, uint64_t at_cycle) {
  unsigned packet = harness_.pose.send(pose, at_cycle);
  candidates_.push_back({pose, int(packet)});
  return packet;
}

void FrameWatch::add_decoy(const Pose& pose) { candidates_.push_back({pose, -1}); }

uint64_t FrameWatch::accepted(unsigned packet) const { return harness_.pose.sent_cycle(packet); }

const Pose* FrameWatch::newest_before(uint64_t cycle) const {
  const Pose* newest = nullptr;
  uint64_t newest_cycle = 0;
  for (const Candidate& candidate : candidates_) {
    if (candidate.packet < 0) continue;
    uint64_t at = accepted(unsigned(candidate.packet));
    if (at >= cycle || at < flush_cycle_) continue;
    if (!newest || at >= newest_cycle) {
      newest = &candidate.pose;
      newest_cycle = at;
    }
  }
  return newest;
}

void FrameWatch::flush_poses() { flush_cycle_ = harness_.cycle(); }

// AXI OBSERVERS

void FrameWatch::observe_burst(const AxiBurstRecord& burst) {
  if (burst.write) {
    writes_.push_back(burst);
    if (expected_writes_.empty())
      harness_.fail("AW at " + hex64(burst.addr) + " with no band expecting a write");
    const atw::WriteBurst expected = expected_writes_.front();
    expected_writes_.pop_front();
    if (burst.addr != expected.address || burst.len + 1 != expected.beats)
      harness_.fail("AW at " + hex64(burst.addr) + " len " + std::to_string(burst.len) +
                    ", expected " + hex64(expected.address) + " len " +
                    std::to_string(expected.beats - 1) + " (output row " +
                    std::to_string(expected.row) + ")");
    return;
  }
  if (burst.id != kMaxReadBursts) return;

  for (unsigned e = 0; e < 2; ++e) {
    Start start;
    for (unsigned c = 0; c < configs_.size(); ++c) {
      const atw::Config& config = configs_[c].config;
      uint64_t base = config.eye[e].plane_base;
      if (burst.addr < base || burst.addr >= base + plane_bytes(config)) continue;
      uint64_t row_bytes = 64ull * ((atw::tiles_per_row(config.out_width) + 3) / 4);
      if ((burst.addr - base) % row_bytes) continue;
      start.band = unsigned((burst.addr - base) / row_bytes);
      start.configs.push_back(c);
    }
    if (start.configs.empty()) continue;

    if (e == 1) {
      for (auto it = starts_.rbegin(); it != starts_.rend(); ++it)
        if (it->band == start.band && it->right_cycle == 0) {
          it->right_cycle = burst.cycle;
          break;
        }
      return;
    }

    start.cycle = burst.cycle;
    // A band starts only after the engine has taken its frame's vsync
    start.epoch = harness_.display.newest_view(burst.cycle).vsyncs;
    starts_.push_back(start);
    open_.push_back(starts_.size() - 1);

    const atw::Config& config = configs_[start.configs.front()].config;
    for (unsigned eye = 0; eye < 2; ++eye)
      for (unsigned tx = 0; tx < atw::tiles_per_row(config.out_width); ++tx)
        for (const atw::WriteBurst& write :
             atw::tile_write_bursts(config, eye, start.band, tx, kAxiDataWidth))
          expected_writes_.push_back(write);
    return;
  }
}

void FrameWatch::observe_write(const AxiWriteBeat& beat) {
  for (unsigned lane = 0; lane < kAxiDataBytes; lane += 4) {
    uint8_t& count = written_[beat.lane_base + lane];
    if (count < 255) ++count;
  }
}

void FrameWatch::drop_in_flight() {
  open_.clear();
  expected_writes_.clear();
  written_.clear();
}

// BAND CHECK

void FrameWatch::retire(const BandDone& done) {
  if (open_.empty())
    harness_.fail("band_done for band " + std::to_string(done.band) + " with no band in flight");
  const Start start = starts_[open_.front()];
  open_.pop_front();
  const std::string name =
      "band " + std::to_string(start.band) + " started at " + std::to_string(start.cycle);
  if (done.band != start.band)
    harness_.fail("band_done_band " + std::to_string(done.band) + " for " + name);

  // Candidates in order of likelihood: poses accepted before the start, newest first
  std::vector<int> order;
  std::vector<std::pair<uint64_t, int>> before;
  for (size_t k = 0; k < candidates_.size(); ++k) {
    const Candidate& candidate = candidates_[k];
    uint64_t at = candidate.packet < 0 ? std::numeric_limits<uint64_t>::max()
                                       : accepted(unsigned(candidate.packet));
    if (at < start.cycle) before.push_back({at, int(k)});
  }
  std::sort(before.rbegin(), before.rend());
  for (const auto& entry : before) order.push_back(entry.second);
  order.push_back(-1);
  for (size_t k = 0; k < candidates_.size(); ++k)
    if (std::find(order.begin(), order.end(), int(k)) == order.end()) order.push_back(int(k));

  AxiMemory& memory = harness_.memory;
  atw::MemoryRead reader = [&memory](uint64_t address, void* data, size_t size) {
    memory.read(address, data, size);
  };
  const Pose identity;
  int match[2] = {-2, -2};
  unsigned match_config[2] = {0, 0};
  unsigned fewest[2] = {~0u, ~0u};
  bool counted = false;
  for (unsigned c : start.configs) {
    for (int k : order) {
      const Pose& pose = k < 0 ? identity : candidates_[size_t(k)].pose;
      atw::BandResult model = atw::render_band(configs_[c].config, atw::BuildParams{},
                                               model_pose(pose), start.band, reader);
      for (unsigned e = 0; e < 2; ++e) {
        unsigned wrong = 0;
        for (const atw::PixelWrite& pixel : model.eye[e].pixels)
          wrong += memory.read32(pixel.address) != pixel.rgba;
        fewest[e] = std::min(fewest[e], wrong);
        if (wrong == 0 && match[e] == -2) {
          match[e] = k;
          match_config[e] = c;
        }
      }

      // Every in-frame pixel written exactly once since it was last retired
      if (!counted) {
        counted = true;
        for (unsigned e = 0; e < 2; ++e)
          for (const atw::PixelWrite& pixel : model.eye[e].pixels) {
            auto it = written_.find(pixel.address);
            unsigned count = it == written_.end() ? 0 : it->second;
            if (count != 1)
              harness_.fail(name + ": eye " + std::to_string(e) + " pixel (" +
                            std::to_string(pixel.x) + ", " + std::to_string(pixel.y) +
                            ") written " + std::to_string(count) + " times");
            written_.erase(it);
          }
      }
      if (match[0] != -2 && match[1] != -2) break;
    }
    if (match[0] != -2 && match[1] != -2) break;
  }

  for (unsigned e = 0; e < 2; ++e)
    if (match[e] == -2)
      harness_.fail(name + ": eye " + std::to_string(e) +
                    " matches no candidate pose and configuration (fewest differing pixels " +
                    std::to_string(fewest[e]) + ")");
  if (match[0] != match[1] || match_config[0] != match_config[1])
    harness_.fail(name + ": left eye used candidate " + std::to_string(match[0]) + " of " +
                  config_name(match_config[0]) + ", right eye candidate " +
                  std::to_string(match[1]) + " of " + config_name(match_config[1]));

  Retired record;
  record.start = start;
  record.done_cycle = done.cycle;
  record.done_line = done.line;
  record.done_epoch = done.vsyncs;
  record.status = done.status;
  record.config = match_config[0];
  record.candidate = match[0] < 0 ? -1 : candidates_[size_t(match[0])].packet;
  record.pose = match[0] < 0 ? identity : candidates_[size_t(match[0])].pose;
  const atw::Config& config = configs_[record.config].config;

  // Late: done at or past the deadline line of the band's own frame, or in a later frame. Within
  // the crossing latency of that line either flag is right.
  const unsigned deadline = atw::band_deadline_line(config, start.band);
  bool late = atw::band_late(deadline, start.epoch, done.line, done.vsyncs);
  bool late_next = atw::band_late(deadline, start.epoch, done.line_next, done.vsyncs_next);
  if (late == late_next && bool(done.status & BAND_LATE) != late)
    harness_.fail(name + ": late flag " + std::to_string((done.status & BAND_LATE) != 0) +
                  ", expected " + std::to_string(late) + " (deadline line " +
                  std::to_string(atw::band_deadline_line(config, start.band)) + ", done at line " +
                  std::to_string(done.line) + ", epochs " + std::to_string(start.epoch) + " and " +
                  std::to_string(done.vsyncs) + ")");
  if (done.status & (BAND_READ_ERROR | BAND_WRITE_ERROR))
    harness_.fail(name + ": error flags in band_done_status " + hex32(done.status));

  // Stale: exact when no pose was latched, bounded by the latch window otherwise
  if (match[0] < 0) {
    record.stale_known = true;
    record.stale_expected = true;
  } else if (record.candidate >= 0) {
    uint64_t at = accepted(unsigned(record.candidate));
    unsigned line = atw::band_start_line(config, start.band);
    uint64_t earliest =
        start.epoch ? harness_.display.engine_window(start.epoch, line).first + (line ? 0 : 1) : 0;
    uint64_t youngest = std::max(earliest, at + 1) - at;
    uint64_t oldest = start.cycle - at;
    uint64_t limit = config.stale_limit;
    if (youngest > limit + 2) {
      record.stale_known = record.stale_expected = true;
    } else if (oldest + 2 <= limit) {
      record.stale_known = true;
    }
  }
  if (record.stale_known && bool(done.status & BAND_STALE) != record.stale_expected)
    harness_.fail(name + ": stale flag " + std::to_string((done.status & BAND_STALE) != 0) +
                  ", expected " + std::to_string(record.stale_expected));

  std::printf("band %u: %s, pose %s, start %llu, done %llu (line %u), status 0x%x\n", start.band,
              config_name(record.config).c_str(),
              record.candidate < 0 ? (match[0] < 0 ? "identity" : "decoy")
                                   : ("packet " + std::to_string(record.candidate)).c_str(),
              (unsigned long long)start.cycle, (unsigned long long)done.cycle, done.line,
              done.status);
  retired_.push_back(record);
}

void FrameWatch::expect_pose(size_t index, int packet, const std::string& why) {
  harness_.check(index < retired_.size(), "band " + std::to_string(index) + " never retired");
  const Retired& record = retired_[index];
  if (record.candidate == packet && (packet >= 0 || same_pose(record.pose, Pose{}))) return;
  harness_.fail(
      describe(index) + " used " +
      (record.candidate < 0
           ? std::string(same_pose(record.pose, Pose{}) ? "the identity pose" : "a decoy")
           : "packet " + std::to_string(record.candidate)) +
      ", expected " +
      (packet < 0 ? std::string("the identity pose") : "packet " + std::to_string(packet)) + " (" +
      why + ")");
}

void FrameWatch::expect_config(size_t index, unsigned config, const std::string& why) {
  harness_.check(index < retired_.size(), "band " + std::to_string(index) + " never retired");
  if (retired_[index].config == config) return;
  harness_.fail(describe(index) + " ran under " + config_name(retired_[index].config) +
                ", expected " + config_name(config) + " (" + why + ")");
}

std::string FrameWatch::describe(size_t index) const {
  const Retired& record = retired_.at(index);
  return "retired band " + std::to_string(index) + " (band " + std::to_string(record.start.band) +
         " of frame " + std::to_string(record.start.epoch) + ")";
}

void FrameWatch::finish_quiet(unsigned cycles) {
  harness_.apb.write(ATW_REG_CTRL, 0);
  size_t dones = harness_.bands().size();
  harness_.step(cycles);
  harness_.check(harness_.bands().size() == dones, "band_done after ENABLE was cleared and idle");
  harness_.check(open_.empty(), std::to_string(open_.size()) + " started bands never retired");
  harness_.check(harness_.memory.idle(), "AXI traffic outstanding at the end of the run");
  harness_.check(expected_writes_.empty(), "write bursts of started bands never issued");
  harness_.check(written_.empty(),
                 std::to_string(written_.size()) + " written pixels belong to no retired band");
}

void FrameWatch::program_and_enable(const atw::Config& config) {
  write_shadow(config);
  commit();
  expect_commit(ATW_COMMIT_PENDING, 0, 0, "after a valid commit");
  harness_.apb.write(ATW_REG_CTRL, ATW_CTRL_ENABLE_MASK);
}
