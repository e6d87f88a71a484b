#include "recovery.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <set>

#include "Vatw_top.h"
#include "atw_regs.h"

namespace {

int32_t fixed(double value, int fraction_bits) {
  return int32_t(std::llround(std::ldexp(value, fraction_bits)));
}

uint64_t align_up(uint64_t value, uint64_t alignment) {
  return (value + alignment - 1) / alignment * alignment;
}

}  // namespace

// SCENARIOS

SceneSettings recovery_settings() {
  SceneSettings settings;
  settings.out_width = 256;
  settings.out_height = 64;
  settings.src_width = 384;
  settings.src_height = 160;
  settings.eye_offset_x = 5.0;
  settings.active_start = 40;
  settings.band_lead = 32;
  settings.cycles_per_line = 600;
  return settings;
}

void congested_memory(AxiMemory& memory) {
  AxiMemoryConfig& config = memory.config();
  config.read_latency = 700;
  config.read_latency_jitter = 40;
  config.interleave_reads = true;
  config.arready_gap = 0.0;
  config.rvalid_gap = 0.2;
  config.awready_gap = 0.3;
  config.wready_gap = 0.8;
  config.bvalid_gap = 0.3;
  config.write_latency = 120;
}

std::map<uint64_t, unsigned> lines_read(const atw::Config& config, const atw::BandResult& band,
                                        unsigned eye, int tile_x) {
  std::map<uint64_t, unsigned> readers;
  const atw::EyeConfig& cfg = config.eye[eye];
  for (const atw::Descriptor& d : band.eye[eye].descriptors) {
    if (d.transparent || d.poison || (tile_x >= 0 && d.tile_x != unsigned(tile_x))) continue;
    const unsigned span = atw::sub_tile_pixels(d.size);
    for (unsigned dj = 0; dj < span; ++dj)
      for (unsigned di = 0; di < span; ++di) {
        const unsigned i = 8 * d.sub_x + di, j = 8 * d.sub_y + dj;
        if (32 * d.tile_x + i >= config.out_width || 32 * band.band + j >= config.out_height)
          continue;
        atw::Sample s = atw::sample(atw::project(atw::evaluate(d.gi, int(i), int(j))),
                                    cfg.src_width, cfg.src_height);
        if (!s.inside) continue;
        std::set<uint64_t> lines;
        for (unsigned k = 0; k < 4; ++k)
          lines.insert(atw::line_of_texel(cfg, unsigned(k & 1 ? s.x1 : s.x0),
                                          unsigned(k & 2 ? s.y1 : s.y0)));
        for (uint64_t line : lines) ++readers[line];
      }
  }
  return readers;
}

uint64_t line_slot(const atw::EyeConfig& eye, uint64_t line) {
  const atw::CacheWindow window = atw::cache_window(kTcacheKb);
  uint64_t offset = line - eye.src_base;
  uint64_t within = offset % eye.src_pitch;
  uint64_t lx = 2 * (within / 256) + ((within / 64) & 1);
  uint64_t ly = 2 * (offset / eye.src_pitch) + ((within / 128) & 1);
  return (lx % window.x) | (ly % window.y) << 32;
}

std::string slot_conflict(const atw::EyeConfig& eye, const std::map<uint64_t, unsigned>& lines) {
  std::map<uint64_t, uint64_t> slots;
  for (const auto& entry : lines) {
    auto inserted = slots.emplace(line_slot(eye, entry.first), entry.first);
    if (!inserted.second) return hex64(inserted.first->second) + " and " + hex64(entry.first);
  }
  return "";
}

uint32_t read_register(Harness& harness, uint32_t offset, const std::string& name) {
  bool slverr = false;
  uint32_t value = harness.apb.read(offset, &slverr);
  harness.check(!slverr, "PSLVERR on a read of " + name);
  return value;
}

void expect_register(Harness& harness, uint32_t offset, uint32_t expected, const std::string& name) {
  uint32_t value = read_register(harness, offset, name);
  harness.check(value == expected,
                name + " reads " + hex32(value) + ", expected " + hex32(expected));
}

// AXI TRAFFIC

AxiTraffic::AxiTraffic(Harness& harness) : harness_(harness), per_id_(kMaxReadBursts + 1, 0) {
  harness_.add_monitor([this] { sample(); });
}

void AxiTraffic::sample() {
  const Vatw_top& t = harness_.dut();
  const uint64_t now = harness_.cycle();
  if (harness_.in_reset()) {
    std::fill(per_id_.begin(), per_id_.end(), 0);
    fills_ = plane_reads_ = 0;
    aw_accepted_ = w_last_ = b_accepted_ = 0;
    ar_open_ = aw_open_ = false;
    return;
  }

  // A VALID is new when it rises, or when it stays high after a handshake
  if (t.m_axi_arvalid && !ar_open_) new_ar_.push_back(now);
  if (t.m_axi_awvalid && !aw_open_) new_aw_.push_back(now);
  ar_open_ = t.m_axi_arvalid && !t.m_axi_arready;
  aw_open_ = t.m_axi_awvalid && !t.m_axi_awready;

  if (t.m_axi_arvalid && t.m_axi_arready) {
    unsigned id = t.m_axi_arid;
    if (id > kMaxReadBursts) harness_.fail("ARID " + std::to_string(id) + " beyond the ID range");
    ++per_id_[id];
    ++ar_accepted_;
    if (id == kMaxReadBursts) {
      ++plane_reads_;
    } else {
      ++fills_;
      fills_max_ = std::max(fills_max_, fills_);
    }
    if (reads_outstanding() > kMaxReadBursts)
      harness_.fail(std::to_string(reads_outstanding()) + " reads outstanding, above MAX_READ_BURSTS");
  }
  if (t.m_axi_rvalid && t.m_axi_rready) {
    last_r_ = now;
    unsigned id = t.m_axi_rid;
    if (t.m_axi_rlast) {
      if (id > kMaxReadBursts || per_id_[id] == 0)
        harness_.fail("RLAST for ID " + std::to_string(id) + " with no read outstanding");
      --per_id_[id];
      ++r_last_;
      if (id == kMaxReadBursts) --plane_reads_;
      else --fills_;
    }
  }
  if (t.m_axi_awvalid && t.m_axi_awready) ++aw_accepted_;
  if (t.m_axi_wvalid && t.m_axi_wready && t.m_axi_wlast) ++w_last_;
  if (t.m_axi_bvalid && t.m_axi_bready) {
    last_b_ = now;
    ++b_accepted_;
  }
}

// RECOVERY BENCH

RecoveryBench::RecoveryBench(Harness& harness, const SceneSettings& settings)
    : harness_(harness), settings_(settings), traffic_(harness) {
  build();
  harness_.memory.add_write_observer([this](const AxiWriteBeat& beat) { observe_write(beat); });
  harness_.memory.add_burst_observer([this](const AxiBurstRecord& burst) {
    // The frame's last band has started once its first record burst is read
    if (!checking_ || burst.write || burst.id != kMaxReadBursts) return;
    uint64_t row_bytes = 64ull * ((tiles() + 3) / 4);
    if (burst.addr == config_.eye[0].plane_base + row_bytes * (bands() - 1))
      harness_.apb.post(true, ATW_REG_CTRL, 0);
  });
  harness_.add_monitor([this] {
    const auto& dones = harness_.bands();
    while (seen_dones_ < dones.size()) check_band(dones[seen_dones_++]);
  });
}

void RecoveryBench::build() {
  const SceneSettings& s = settings_;
  std::mt19937_64 rng(harness_.options().seed * 0x2545f4914f6cdd1dull + 5);
  noise_seed_ = rng();

  config_.out_width = s.out_width;
  config_.out_height = s.out_height;
  config_.active_start = s.active_start;
  config_.band_lead = s.band_lead;
  config_.stale_limit = s.stale_limit;

  uint64_t cursor = (s.high_addresses && kAxiAddrWidth > 33) ? (uint64_t(1) << 32) : 0;
  cursor += 0x200000;
  auto allocate = [&](uint64_t bytes, uint64_t offset) {
    uint64_t base = cursor + offset;
    cursor = align_up(base + bytes, 0x1000) + 0x1000;
    return base;
  };

  const unsigned band_count = bands();
  for (unsigned e = 0; e < 2; ++e) {
    atw::EyeConfig& eye = config_.eye[e];
    double display_cx = s.display_cx < 0 ? s.out_width / 2.0 : s.display_cx;
    double display_cy = s.display_cy < 0 ? s.out_height / 2.0 : s.display_cy;
    double render_cx =
        (s.render_cx < 0 ? s.src_width / 2.0 : s.render_cx) + (e ? s.eye_offset_x : 0.0);
    double render_cy = s.render_cy < 0 ? s.src_height / 2.0 : s.render_cy;
    eye.a = {fixed(s.display_focal, 16), 0, fixed(display_cx, 16),
             0, fixed(s.display_focal, 16), fixed(display_cy, 16),
             0, 0, fixed(1.0, 16)};
    eye.b = {fixed(1.0 / s.render_focal, 28), 0, fixed(-render_cx / s.render_focal, 28),
             0, fixed(1.0 / s.render_focal, 28), fixed(-render_cy / s.render_focal, 28),
             0, 0, fixed(1.0, 28)};

    eye.src_width = s.src_width;
    eye.src_height = s.src_height;
    eye.src_pitch = uint32_t(256 * ((s.src_width + 7) / 8) + 512 * e);
    eye.src_base = allocate(uint64_t(eye.src_pitch) * ((s.src_height + 7) / 8), 0);
    plane_bytes_[e] = 64ull * ((tiles() + 3) / 4) * band_count;
    eye.plane_base = allocate(plane_bytes_[e], 0xc0 * e);
    eye.out_pitch = uint32_t(align_up(4 * s.out_width, 128) + 256 * e);
    eye.out_base = allocate(uint64_t(eye.out_pitch) * s.out_height, 0x100 * e);

    images_[e] = atw::random_image(s.src_width, s.src_height, rng());
    planes_[e].resize(size_t(tiles()) * band_count);
    std::uniform_real_distribution<double> tilt(-0.4, 0.4);
    std::uniform_real_distribution<double> depth(std::log(0.3), std::log(10.0));
    for (auto& record : planes_[e]) {
      if (!s.random_planes) {
        record = s.plane;
        continue;
      }
      double nx = tilt(rng), ny = tilt(rng);
      record = make_plane(nx, ny, 1.0, std::exp(depth(rng)));
    }
    write_count_[e].assign(size_t(s.out_width) * s.out_height, 0);
  }

  atw::ValidationResult valid = atw::validate(config_, kAxiAddrWidth);
  if (valid.rule != 0)
    harness_.fail("bench configuration fails validation rule " + std::to_string(valid.rule));
}

// SET-UP

void RecoveryBench::load() {
  AxiMemory& memory = harness_.memory;
  memory.clear_regions();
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
    atw::write_eye_buffer(write, eye, images_[e]);
    for (unsigned b = 0; b < bands(); ++b) {
      std::vector<atw::PlaneRecord> row(planes_[e].begin() + size_t(b) * tiles(),
                                        planes_[e].begin() + size_t(b + 1) * tiles());
      atw::write_plane_records(write, config_, e, b, row);
    }
  }
  refresh_outputs();
}

void RecoveryBench::refresh_outputs() {
  std::mt19937_64 rng(noise_seed_++);
  for (unsigned e = 0; e < 2; ++e) {
    const atw::EyeConfig& eye = config_.eye[e];
    std::vector<uint8_t> noise(uint64_t(eye.out_pitch) * config_.out_height);
    for (auto& byte : noise) byte = uint8_t(rng());
    harness_.memory.write(eye.out_base, noise.data(), noise.size());
    std::fill(write_count_[e].begin(), write_count_[e].end(), 0);
  }
}

void RecoveryBench::write_config() {
  ApbDriver& apb = harness_.apb;
  bool slverr = false;
  for (const atw::RegisterWrite& reg : config_.register_writes()) {
    apb.write(reg.offset, reg.value, 0xf, &slverr);
    harness_.check(!slverr, "PSLVERR on configuration write to " + hex32(reg.offset));
  }
  for (const atw::RegisterWrite& reg : config_.register_writes()) {
    uint32_t value = read_register(harness_, reg.offset, hex32(reg.offset));
    harness_.check(value == reg.value, "shadow register " + hex32(reg.offset) + " reads " +
                                           hex32(value) + ", written " + hex32(reg.value));
  }
}

void RecoveryBench::commit() {
  bool slverr = false;
  harness_.apb.write(ATW_REG_COMMIT, ATW_COMMIT_GO_MASK, 0xf, &slverr);
  harness_.check(!slverr, "PSLVERR on COMMIT");
  uint32_t status = read_register(harness_, ATW_REG_COMMIT_STATUS, "COMMIT_STATUS");
  harness_.check((status & ATW_COMMIT_STATUS_RESULT_MASK) == ATW_COMMIT_PENDING,
                 "COMMIT_STATUS reads " + hex32(status) + " after a valid commit, expected pending");
}

void RecoveryBench::enable() {
  harness_.apb.write(ATW_REG_CTRL, ATW_CTRL_ENABLE_MASK);
  enable_cycle_ = harness_.cycle();
}

void RecoveryBench::start_display(uint64_t cycles_to_vsync) {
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

// POSES

unsigned RecoveryBench::send_pose(const Pose& pose, uint64_t at_cycle) {
  unsigned packet = harness_.pose.send(pose, at_cycle);
  poses_.push_back({packet, pose});
  return packet;
}

void RecoveryBench::engine_reset() {
  pose_epoch_cycle_ = harness_.cycle();
  for (auto& counts : write_count_) std::fill(counts.begin(), counts.end(), 0);
}

const Pose* RecoveryBench::latched_pose(uint64_t before_cycle) const {
  const Pose* newest = nullptr;
  uint64_t newest_cycle = 0;
  for (const PoseEntry& entry : poses_) {
    uint64_t cycle = harness_.pose.sent_cycle(entry.packet);
    if (cycle < pose_epoch_cycle_ || cycle >= before_cycle) continue;
    if (!newest || cycle >= newest_cycle) {
      newest = &entry.pose;
      newest_cycle = cycle;
    }
  }
  return newest;
}

// FRAMES

void RecoveryBench::start_frame() {
  harness_.check(harness_.display.frames() == 0 && enable_cycle_ > 0,
                 "frame set-up: ENABLE must be written before the display's first vsync");
  checking_ = true;
  frame_done_ = 0;
}

void RecoveryBench::run_frame(uint64_t limit) {
  start_frame();
  harness_.wait_for([&] { return frame_done_ >= bands(); }, limit,
                    std::to_string(bands()) + " band dones of the frame");
  harness_.wait_for([&] { return !harness_.apb.busy(); }, 100, "ENABLE cleared");
  checking_ = false;
}

void RecoveryBench::start_busy_frame(const Pose& pose, uint64_t limit) {
  congested_memory(harness_.memory);
  send_pose(pose);
  start_display(3000);
  enable();
  start_frame();
  harness_.wait_for(
      [&] {
        return traffic_.fills_outstanding() >= kMaxReadBursts / 2 &&
               traffic_.writes_without_response() > 0;
      },
      limit, "half the fill IDs outstanding with a write burst open");
  stop_frame();
}

atw::BandResult RecoveryBench::render(const Pose& pose, unsigned band) const {
  const AxiMemory& memory = harness_.memory;
  atw::MemoryRead read = [&memory](uint64_t address, void* data, size_t size) {
    memory.read(address, data, size);
  };
  atw::ReadResponse response = [&memory](uint64_t address) {
    return memory.response(address, 64, false);
  };
  return atw::render_band(config_, params_, model_pose(pose), band, read, response);
}

void RecoveryBench::observe_write(const AxiWriteBeat& beat) {
  for (unsigned lane = 0; lane < kAxiDataBytes; lane += 4) {
    uint64_t address = beat.lane_base + lane;
    for (unsigned e = 0; e < 2; ++e) {
      const atw::EyeConfig& out = config_.eye[e];
      if (address < out.out_base) continue;
      uint64_t offset = address - out.out_base;
      uint64_t row = offset / out.out_pitch, column = offset % out.out_pitch;
      if (row >= config_.out_height || column >= 4ull * config_.out_width) continue;
      uint8_t& count = write_count_[e][size_t(row) * config_.out_width + column / 4];
      if (count < 255) ++count;
    }
  }
}

void RecoveryBench::check_band(const BandDone& done) {
  ++total_done_;
  if (!checking_)
    harness_.fail("band_done for band " + std::to_string(done.band) + " at cycle " +
                  std::to_string(done.cycle) + " while no frame was expected");
  const unsigned band = frame_done_++;
  const std::string name = "band " + std::to_string(band);
  harness_.check(done.band == band, "band_done_band is " + std::to_string(done.band) +
                                        ", expected " + std::to_string(band));
  harness_.check(done.vsyncs >= 1, name + " done before the frame's vsync");
  const uint64_t vsync = harness_.display.vsync_cycles().front();

  // Poses are sent outside the latch windows, so the newest one before the vsync is the band's
  for (const PoseEntry& entry : poses_) {
    uint64_t cycle = harness_.pose.sent_cycle(entry.packet);
    harness_.check(cycle < vsync || cycle == UINT64_MAX || cycle > done.cycle,
                   name + ": a pose was accepted inside the frame, so its latch is ambiguous");
  }
  const Pose* latched = latched_pose(vsync);
  const Pose identity;
  const Pose& pose = latched ? *latched : identity;

  atw::BandResult model = render(pose, band);
  unsigned expected = latched ? 0 : BAND_STALE;
  const unsigned deadline = atw::band_deadline_line(config_, band);
  const bool late = done.vsyncs > 1 || done.line >= deadline;
  if (late) expected |= BAND_LATE;
  // Within the crossing latency of the deadline either flag is right
  const bool late_next = done.vsyncs_next > 1 || done.line_next >= deadline;
  const unsigned unknown = late != late_next ? BAND_LATE : 0u;
  if (model.read_error) expected |= BAND_READ_ERROR;
  for (unsigned e = 0; e < 2; ++e)
    for (unsigned tx = 0; tx < tiles(); ++tx)
      for (const atw::WriteBurst& burst : atw::tile_write_bursts(config_, e, band, tx, kAxiDataWidth))
        if (harness_.memory.response(burst.address, burst.bytes, true) != AXI_OKAY)
          expected |= BAND_WRITE_ERROR;
  if ((done.status & ~unknown) != (expected & ~unknown))
    harness_.fail(name + ": band_done_status " + hex32(done.status) + ", expected " +
                  hex32(expected) + " (bits stale, late, read error, write error)");

  unsigned mismatches = 0;
  std::string first;
  for (unsigned e = 0; e < 2; ++e) {
    const atw::EyeConfig& eye = config_.eye[e];
    for (const atw::PixelWrite& pixel : model.eye[e].pixels) {
      uint8_t& count = write_count_[e][size_t(pixel.y) * config_.out_width + pixel.x];
      if (count != 1)
        harness_.fail(name + ": eye " + std::to_string(e) + " pixel (" + std::to_string(pixel.x) +
                      ", " + std::to_string(pixel.y) + ") written " + std::to_string(count) +
                      " times");
      count = 0;
      unsigned tile_x = pixel.x / 32;
      uint64_t row_address = atw::output_address(eye, 32 * tile_x, pixel.y);
      unsigned row_bytes = 4 * std::min(32u, config_.out_width - 32 * tile_x);
      if (harness_.memory.response(row_address, row_bytes, true) != AXI_OKAY) continue;
      uint32_t seen = harness_.memory.read32(pixel.address);
      if (seen == pixel.rgba) continue;
      if (mismatches++ == 0)
        first = "eye " + std::to_string(e) + " pixel (" + std::to_string(pixel.x) + ", " +
                std::to_string(pixel.y) + ") expected " + hex32(pixel.rgba) + " seen " + hex32(seen);
    }
  }
  if (mismatches)
    harness_.fail(name + ": " + std::to_string(mismatches) + " pixels differ from the model, first " +
                  first);
  std::printf("band %u: done %llu, status 0x%x, %s pose, %u poisoned pixels\n", band,
              (unsigned long long)done.cycle, done.status, latched ? "latched" : "identity",
              model.eye[0].poisoned_pixels + model.eye[1].poisoned_pixels);
}

// DRAIN SEQUENCES

DrainWatch::DrainWatch(Harness& harness, AxiTraffic& traffic)
    : harness_(harness), traffic_(traffic) {
  harness_.add_monitor([this] { sample(); });
}

void DrainWatch::sample() {
  if (!active_ || harness_.in_reset()) return;
  const Vatw_top& t = harness_.dut();
  const uint64_t now = harness_.cycle();
  if (!record_.quiet_cycle && traffic_.quiet()) record_.quiet_cycle = now;
  if (!t.s_axis_pose_tready) {
    if (record_.tready_low.empty() && on_flush) on_flush(now);
    record_.tready_low.push_back(now);
  }
  if (t.irq && !record_.done_cycle) {
    record_.done_cycle = now;
    if (!traffic_.quiet())
      harness_.fail("sequence done at cycle " + std::to_string(now) + " with " +
                    std::to_string(traffic_.reads_outstanding()) + " reads and " +
                    std::to_string(traffic_.writes_without_response()) +
                    " writes outstanding on AXI");
    harness_.check(harness_.memory.idle(), "sequence done while the memory holds open bursts");
  }
}

DrainRecord DrainWatch::run(uint32_t ctrl_value, uint64_t limit, bool poll) {
  record_ = DrainRecord{};
  bool slverr = false;
  harness_.check(!harness_.irq(), "irq already high before the sequence");
  ApbResult result = harness_.apb.access(true, ATW_REG_CTRL, ctrl_value, 0xf);
  slverr = result.slverr;
  harness_.check(!slverr, "PSLVERR on the CTRL write");
  record_.request_cycle = result.cycle;
  active_ = true;

  // Two reads after the end show the settled values
  const uint64_t end = harness_.cycle() + limit;
  unsigned after = 0;
  bool ctrl = true;
  while (after < 2) {
    if (harness_.cycle() > end)
      harness_.fail("sequence not done within " + std::to_string(limit) + " cycles");
    if (!poll) {
      harness_.step();
      if (record_.done_cycle && harness_.cycle() > record_.done_cycle + 4) break;
      continue;
    }
    uint32_t offset = ctrl ? ATW_REG_CTRL : ATW_REG_STATUS;
    ApbResult read = harness_.apb.access(false, offset, 0, 0);
    harness_.check(!read.slverr, "PSLVERR on a read during the sequence");
    record_.reads.push_back({read.cycle, offset, read.data});
    ctrl = !ctrl;
    if (record_.done_cycle && read.cycle >= record_.done_cycle) ++after;
  }
  harness_.step(8);
  active_ = false;

  // New requests after the grace
  for (uint64_t cycle : traffic_.new_ar_valids())
    if (cycle > record_.request_cycle + kDrainGrace)
      harness_.fail("new ARVALID at cycle " + std::to_string(cycle) + ", " +
                    std::to_string(cycle - record_.request_cycle) + " cycles after the CTRL write");
  for (uint64_t cycle : traffic_.new_aw_valids())
    if (cycle > record_.request_cycle + kDrainGrace)
      harness_.fail("new AWVALID at cycle " + std::to_string(cycle) + ", " +
                    std::to_string(cycle - record_.request_cycle) + " cycles after the CTRL write");

  const auto& low = record_.tready_low;
  std::string window = low.empty() ? "none"
                                   : std::to_string(low.front()) + " to " + std::to_string(low.back());
  std::printf("sequence: CTRL write at %llu, AXI quiet at %llu, TREADY low %s, irq at %llu\n",
              (unsigned long long)record_.request_cycle, (unsigned long long)record_.quiet_cycle,
              window.c_str(), (unsigned long long)record_.done_cycle);
  return record_;
}

void DrainWatch::check_flush(const DrainRecord& record) {
  const auto& low = record.tready_low;
  harness_.check(!low.empty(), "TREADY never low during the sequence");
  const std::string window = "TREADY low in cycles " + std::to_string(low.front()) + " to " +
                             std::to_string(low.back()) + ", AXI quiet from " +
                             std::to_string(record.quiet_cycle) + ", irq from " +
                             std::to_string(record.done_cycle);
  harness_.check(low.back() - low.front() + 1 == low.size(), window + ", in more than one stretch");
  harness_.check(record.quiet_cycle && low.front() >= record.quiet_cycle,
                 window + ": low before the AXI drain ended");
  harness_.check(low.size() == 2, window + ": expected the two flush cycles");
  harness_.check(low.back() < record.done_cycle, window + ": still low when the sequence ended");
}
