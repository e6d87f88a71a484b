#include <algorithm>
#include <cstdio>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vatw_ldc_top.h"
#include "atw_ldc_regs.h"
#include "harness.h"
#include "ldc_mesh.h"
#include "ldc_model.h"
#include "scenario.h"

namespace {

// Buffers above 4 GB, so the high halves of the base registers matter
constexpr uint64_t kHigh = kAxiAddrWidth > 38 ? 0x20'0000'0000ull : 0;
constexpr unsigned kVsyncMargin = 40;  // clk cycles kept between a commit and any vsync

// SETS
// Each set has its own source and mesh, so frames of two sets differ in almost every pixel.

enum class MeshKind { lens, random, stride };

// Pixel (X, Y) reads texel column 16 X + 4 of rows 2 Y and 2 Y + 1, R one texel right and B one
// left. Every pixel misses the same two lines in all three channels, so fill entries are taken
// two at a time and all of them can be in flight together.
std::vector<LdcMeshPoint> stride_mesh(const LdcConfig& config) {
  const unsigned columns = ldc_mesh_columns(config);
  const unsigned rows = ldc_mesh_rows(config);
  const int32_t spacing = int32_t(config.grid_spacing);
  std::vector<LdcMeshPoint> points(size_t(columns) * rows);
  for (unsigned j = 0; j < rows; ++j) {
    for (unsigned i = 0; i < columns; ++i) {
      LdcMeshPoint& point = points[size_t(j) * columns + i];
      point.gx = 256 * (16 * spacing * int32_t(i) + 4) + 100;
      point.gy = 256 * 2 * spacing * int32_t(j) + 64;
      point.rx = 256;
      point.bx = -256;
    }
  }
  return points;
}

struct Set {
  std::string name;
  LdcConfig config;
  std::vector<uint32_t> expected;  // model frame, RGB
};

// The source has the output's size unless given
Set load_set(Harness& harness, const std::string& name, unsigned index, unsigned width,
             unsigned height, unsigned spacing, MeshKind kind = MeshKind::lens,
             unsigned src_width = 0, unsigned src_height = 0) {
  const uint32_t seed = uint32_t(harness.options().seed) * 16 + index;
  const uint64_t source = kHigh + 0x1000'0000ull * (index + 1);
  const uint64_t mesh = source + 0x0800'0000ull;
  src_width = src_width ? src_width : width;
  src_height = src_height ? src_height : height;
  Set set{name, make_config(src_width, src_height, width, height, spacing, source, mesh), {}};
  set.config.error_colour = 0x203040 + 0x0f0f0f * index;
  load_source(harness, set.config, ldc_source_random(src_width, src_height, seed));
  switch (kind) {
    case MeshKind::lens:
      load_mesh(harness, set.config, ldc_mesh_lens(set.config));
      break;
    case MeshKind::random:
      load_mesh(harness, set.config, ldc_mesh_random(set.config, seed, 6 * 256, 4 * 256));
      break;
    case MeshKind::stride:
      load_mesh(harness, set.config, stride_mesh(set.config));
      break;
  }
  for (const LdcPixel& pixel : ldc_frame(set.config, harness.model_memory()))
    set.expected.push_back(pixel.rgb & 0xffffff);
  return set;
}

bool inside(uint64_t addr, uint64_t base, uint64_t size) {
  return addr >= base && addr - base < size;
}

// REGISTERS
ApbResult commit(Harness& harness) {
  ApbResult result = harness.apb.access(true, ATW_LDC_REG_COMMIT, ATW_LDC_COMMIT_GO_MASK, 0xf);
  harness.check(!result.slverr, "PSLVERR on COMMIT");
  return result;
}

void expect_commit_status(Harness& harness, uint32_t result, unsigned rule,
                          const std::string& when) {
  const uint32_t expected = result | rule << ATW_LDC_COMMIT_STATUS_RULE_SHIFT;
  const uint32_t status = read_register(harness, ATW_LDC_REG_COMMIT_STATUS);
  harness.check(status == expected, "COMMIT_STATUS reads " + hex(status) + " " + when +
                                        ", expected " + hex(expected));
}

// A state of -1 leaves STATE unchecked
void expect_status(Harness& harness, int state, bool due, bool pending, const std::string& when) {
  const uint32_t mask = state < 0 ? ~ATW_LDC_STATUS_STATE_MASK : ~0u;
  const uint32_t expected = (state < 0 ? 0 : uint32_t(state)) |
                            (due ? ATW_LDC_STATUS_SET_DUE_MASK : 0) |
                            (pending ? ATW_LDC_STATUS_SET_PENDING_MASK : 0);
  const uint32_t status = read_register(harness, ATW_LDC_REG_STATUS);
  harness.check((status & mask) == expected,
                "STATUS reads " + hex(status) + " " + when + ", expected " + hex(expected) +
                    (state < 0 ? " outside STATE" : ""));
}

void expect_register(Harness& harness, uint32_t addr, const char* name, uint32_t expected,
                     const std::string& when) {
  const uint32_t value = read_register(harness, addr);
  harness.check(value == expected, std::string(name) + " reads " + hex(value) + " " + when +
                                       ", expected " + hex(expected));
}

// Every source is enabled, so irq must be high whenever a raw bit reads set
void expect_irq(Harness& harness, uint32_t mask, uint32_t expected, const std::string& when) {
  const uint32_t raw = read_register(harness, ATW_LDC_REG_IRQ_RAW);
  harness.check((raw & mask) == expected, "IRQ_RAW reads " + hex(raw, 2) + " " + when +
                                              ", expected " + hex(expected, 2) + " under mask " +
                                              hex(mask, 2));
  if (raw != 0) harness.check(harness.irq(), "irq low while IRQ_RAW reads " + hex(raw, 2));
}

void clear_irq(Harness& harness) { write_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_ALL); }

void start_block(Harness& harness, const Set& first) {
  write_register(harness, ATW_LDC_REG_IRQ_ENABLE, ATW_LDC_IRQ_ALL);
  write_shadow(harness, first.config);
  commit(harness);
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "after the first commit");
  enable(harness);
}

// DISPLAY TIMING

// Display frames of about this many clk cycles, stream always ready, the first vsync soon
void start_display(Harness& harness, uint64_t frame_clk) {
  const uint64_t period = harness.display.period();
  DisplayTimingConfig timing;
  timing.h_total = 100;
  timing.v_total = unsigned((frame_clk * kClockPeriod / period + 99) / 100);
  timing.h_active = 0;
  timing.v_active = 0;
  timing.h_start = 0;
  timing.v_start = 0;
  harness.display.configure(timing);
  harness.display.set_mode(StreamMode::always_ready);
  harness.display.start(200);
}

uint64_t frame_time(const Harness& harness) {
  return harness.display.timing().frame_cycles() * harness.display.period();
}

// Time of the display edge after which display_vsync of vsync k (from 1) is high
uint64_t vsync_time(const Harness& harness, uint64_t k) {
  const auto& times = harness.display.vsync_times();
  if (times.empty()) throw TestFailure("vsync time asked before the first vsync");
  return times[0] + (k - 1) * frame_time(harness);
}

void wait_vsync(Harness& harness, uint64_t k) {
  const Display& display = harness.display;
  const uint64_t limit = 4 * frame_time(harness) / kClockPeriod + 4000;
  harness.wait_for([&] { return display.vsyncs() >= k; }, limit, "vsync " + std::to_string(k));
}

void wait_pixels(Harness& harness, unsigned index, uint64_t count) {
  const Display& display = harness.display;
  const uint64_t limit = 4 * frame_time(harness) / kClockPeriod + 4000;
  auto enough = [&] {
    return display.frames().size() > index && display.frames()[index].rgb.size() >= count;
  };
  harness.wait_for(enough, limit, std::to_string(count) + " pixels of frame " +
                                      std::to_string(index));
}

void wait_complete(Harness& harness, unsigned index) {
  const Display& display = harness.display;
  const uint64_t limit = 4 * frame_time(harness) / kClockPeriod + 4000;
  harness.wait_for(
      [&] { return display.frames().size() > index && display.frames()[index].complete(); },
      limit, "the end of frame " + std::to_string(index));
}

// Leaves at least cycles clk cycles before the next vsync, and kVsyncMargin after the last one
void make_room(Harness& harness, uint64_t cycles) {
  const Display& display = harness.display;
  if (display.vsyncs() == 0) return;
  const uint64_t margin = kVsyncMargin * kClockPeriod;
  const uint64_t last = vsync_time(harness, display.vsyncs());
  const uint64_t next = last + frame_time(harness);
  if (harness.time() + (cycles + kVsyncMargin) * kClockPeriod > next) {
    wait_vsync(harness, display.vsyncs() + 1);
    harness.step(kVsyncMargin);
  } else if (harness.time() < last + margin) {
    harness.step(unsigned((last + margin - harness.time()) / kClockPeriod + 1));
  }
}

// FRAMES

// The set of each vsync, as the specification puts it
class Schedule {
 public:
  void apply(uint64_t vsync, const Set& set) { changes_.push_back({vsync, &set}); }
  const Set& at(uint64_t vsync) const {
    const Set* set = nullptr;
    for (const auto& change : changes_)
      if (change.first <= vsync) set = change.second;
    if (!set) throw TestFailure("no set active at vsync " + std::to_string(vsync));
    return *set;
  }

 private:
  std::vector<std::pair<uint64_t, const Set*>> changes_;
};

// Index of the first pixel of rgb that differs from the set's frame, or -1
long long first_difference(const std::vector<uint32_t>& rgb, const Set& set) {
  for (size_t i = 0; i < rgb.size() && i < set.expected.size(); ++i)
    if (rgb[i] != set.expected[i]) return (long long)i;
  return -1;
}

void compare_pixels(Harness& harness, const std::string& what, const std::vector<uint32_t>& rgb,
                    const Set& set) {
  if (rgb.size() > set.expected.size())
    harness.fail(what + " has " + std::to_string(rgb.size()) + " pixels, set " + set.name +
                 " only " + std::to_string(set.expected.size()));
  long long first = first_difference(rgb, set);
  if (first < 0) return;
  const unsigned width = set.config.out_width;
  char text[160];
  std::snprintf(text, sizeof text, " pixel (%u, %u): expected %06x under set %s, seen %06x",
                unsigned(first % width), unsigned(first / width), set.expected[first],
                set.name.c_str(), rgb[first]);
  harness.fail(what + text);
}

// A whole frame, or one cut short by a vsync, against the set the schedule gives its vsync
void check_frame_under(Harness& harness, unsigned index, const Set& set, bool whole) {
  const auto& frames = harness.display.frames();
  if (index >= frames.size()) harness.fail("frame " + std::to_string(index) + " not captured");
  const CapturedFrame& frame = frames[index];
  const std::string what = "frame " + std::to_string(index);
  harness.check(frame.width == set.config.out_width && frame.height == set.config.out_height,
                what + " captured at a size other than set " + set.name + "'s");
  if (whole)
    harness.check(frame.complete(), what + " cut after " + std::to_string(frame.rgb.size()) +
                                        " of " + std::to_string(set.expected.size()) + " pixels");
  else
    harness.check(!frame.complete() && !frame.rgb.empty(),
                  what + " has " + std::to_string(frame.rgb.size()) + " of " +
                      std::to_string(set.expected.size()) + " pixels, not a cut frame");
  compare_pixels(harness, what, frame.rgb, set);
}

void check_frames(Harness& harness, const Schedule& schedule, unsigned count) {
  const auto& frames = harness.display.frames();
  harness.check(frames.size() >= count, std::to_string(frames.size()) + " frames captured, " +
                                            std::to_string(count) + " expected");
  for (unsigned index = 0; index < count; ++index) {
    harness.check(frames[index].vsyncs == index + 1,
                  "frame " + std::to_string(index) + " began after vsync " +
                      std::to_string(frames[index].vsyncs) + ", not its own vsync " +
                      std::to_string(index + 1));
    check_frame_under(harness, index, schedule.at(index + 1), true);
  }
}

// The set whose frame a whole captured frame equals
const Set& classify(Harness& harness, unsigned index, const Set& first, const Set& second) {
  const CapturedFrame& frame = harness.display.frames().at(index);
  harness.check(frame.complete(), "frame " + std::to_string(index) + " is not complete");
  if (first_difference(frame.rgb, first) < 0) return first;
  if (first_difference(frame.rgb, second) < 0) return second;
  long long a = first_difference(frame.rgb, first), b = first_difference(frame.rgb, second);
  compare_pixels(harness, "frame " + std::to_string(index), frame.rgb, a >= b ? first : second);
  return first;
}

// READS IN FLIGHT
// Counted from the ports: AR handshakes against R beats with RLAST

struct ReadCount {
  uint64_t issued = 0;
  uint64_t returned = 0;
  uint64_t observed = 0;  // AR handshakes as the memory reports them
  uint64_t mesh = 0;      // of them mesh bursts
  uint64_t outstanding() const { return issued - returned; }
};

void count_reads(Harness& harness, ReadCount& reads) {
  harness.add_monitor([&harness, &reads] {
    if (harness.in_reset()) return;
    Vatw_ldc_top& top = harness.dut();
    if (top.m_axi_arvalid && top.m_axi_arready) ++reads.issued;
    if (top.m_axi_rvalid && top.m_axi_rready && top.m_axi_rlast) ++reads.returned;
  });
  harness.memory.add_burst_observer([&reads](const AxiBurstRecord& burst) {
    if (burst.write) return;
    ++reads.observed;
    reads.mesh += burst.id == kMeshId;
  });
}

// Makes every read issued from now on return once this many cycles past the given vsync
void hold_reads_past(Harness& harness, uint64_t vsync, uint64_t cycles) {
  const uint64_t until = vsync_time(harness, vsync) / kClockPeriod + cycles;
  harness.check(until > harness.cycle() + 1000, "vsync " + std::to_string(vsync) +
                                                     " too close to hold the reads before it");
  harness.memory.config().read_latency = unsigned(until - harness.cycle());
}

void release_reads(Harness& harness) { harness.memory.config().read_latency = 160; }

// STREAM MONITOR
// The video stream beat by beat at the ports, apart from the display model's capture. It looks
// once per display cycle from the clk side, so the display clock must be slower than clk.

class StreamMonitor {
 public:
  struct Frame {
    uint64_t vsyncs = 0;  // vsyncs sampled before its TUSER
    unsigned width = 0;
    unsigned height = 0;
    std::vector<uint32_t> rgb;
    bool complete() const { return rgb.size() == uint64_t(width) * height; }
  };

  StreamMonitor(Harness& harness, std::vector<std::pair<unsigned, unsigned>> sizes)
      : harness_(harness), sizes_(std::move(sizes)) {
    harness.check(harness.display.period() > kClockPeriod,
                  "stream monitor needs a display clock slower than clk");
    harness.add_monitor([this] { look(); });
  }

  const std::vector<Frame>& frames() const { return frames_; }
  uint64_t vsyncs() const { return vsyncs_; }

 private:
  struct Beat {
    uint32_t data;
    bool user;
    bool last;
    bool operator==(const Beat& other) const {
      return data == other.data && user == other.user && last == other.last;
    }
  };

  void look() {
    const uint64_t edge = harness_.display.next_rise();
    if (edge == last_edge_) return;
    if (last_edge_ != 0 && edge != last_edge_ + harness_.display.period())
      harness_.fail("stream monitor missed the display edge after " + std::to_string(last_edge_));
    last_edge_ = edge;
    if (harness_.in_display_reset()) return;

    Vatw_ldc_top& top = harness_.dut();
    const Beat beat{top.m_axis_video_tdata & 0xffffffu, bool(top.m_axis_video_tuser),
                    bool(top.m_axis_video_tlast)};
    if (top.m_axis_video_tvalid && top.m_axis_video_tready) take(beat);
    // A beat presented at the vsync may still complete
    if (top.display_vsync) {
      ++vsyncs_;
      discarding_ = true;
      held_ = top.m_axis_video_tvalid && !top.m_axis_video_tready;
      held_beat_ = beat;
    }
  }

  void take(const Beat& beat) {
    const std::string at = " at display edge " + std::to_string(last_edge_) + " ps";
    if (discarding_ && !beat.user) {
      if (!(held_ && beat == held_beat_))
        harness_.fail("stream beat without TUSER after vsync " + std::to_string(vsyncs_) + at +
                      ", so the old frame went on past the vsync");
      held_ = false;
      append(beat, at);
      return;
    }
    held_ = false;
    if (beat.user) {
      if (!frames_.empty() && !frames_.back().complete() && !discarding_)
        harness_.fail("TUSER" + at + " cuts frame " + std::to_string(frames_.size() - 1) +
                      " with no vsync");
      discarding_ = false;
      Frame frame;
      frame.vsyncs = vsyncs_;
      const auto& size = sizes_.at(std::min(frames_.size(), sizes_.size() - 1));
      frame.width = size.first;
      frame.height = size.second;
      frames_.push_back(std::move(frame));
    } else if (frames_.empty()) {
      harness_.fail("stream beat before the first TUSER" + at);
    }
    append(beat, at);
  }

  void append(const Beat& beat, const std::string& at) {
    Frame& frame = frames_.back();
    if (frame.complete())
      harness_.fail("stream beat past the last pixel of frame " +
                    std::to_string(frames_.size() - 1) + " without TUSER" + at);
    const bool line_end = (frame.rgb.size() + 1) % frame.width == 0;
    if (beat.last != line_end)
      harness_.fail(std::string("TLAST ") + (beat.last ? "set" : "missing") + " on beat " +
                    std::to_string(frame.rgb.size()) + " of frame " +
                    std::to_string(frames_.size() - 1) + at);
    frame.rgb.push_back(beat.data);
  }

  Harness& harness_;
  std::vector<std::pair<unsigned, unsigned>> sizes_;
  std::vector<Frame> frames_;
  uint64_t last_edge_ = 0;
  uint64_t vsyncs_ = 0;
  bool discarding_ = false;
  bool held_ = false;
  Beat held_beat_{};
};

// INVALID SETS

struct InvalidSet {
  std::string what;
  LdcConfig config;
  unsigned rule;  // first failing rule in the interface's order
};

using Wide = unsigned __int128;

// Base that puts the end of an array of the given size this many bytes past the address space
uint64_t base_ending_past(uint64_t size, uint64_t past) {
  const Wide end = (Wide(1) << kAxiAddrWidth) + past;
  return uint64_t(end - size);
}

std::vector<InvalidSet> invalid_sets(const LdcConfig& valid) {
  const uint64_t source_size = uint64_t(valid.src_pitch) * valid.src_height;
  const uint64_t mesh_size = uint64_t(valid.mesh_pitch) * ldc_mesh_rows(valid);
  const uint32_t least_src_pitch = 64 * ((valid.src_width + 15) / 16);
  const uint32_t least_mesh_pitch = 64 * ldc_mesh_row_bursts(valid);
  std::vector<InvalidSet> sets;
  auto add = [&](const std::string& what, unsigned rule, auto change) {
    InvalidSet set{what, valid, rule};
    change(set.config);
    sets.push_back(set);
  };

  // One rule each
  add("source width 0", 1, [](LdcConfig& c) { c.src_width = 0; });
  add("source height 2049", 1, [](LdcConfig& c) { c.src_height = 2049; });
  add("source width 4095", 1, [](LdcConfig& c) { c.src_width = 4095; });
  add("source base off 64 bytes", 2, [](LdcConfig& c) { c.src_base += 32; });
  add("source pitch off 64 bytes", 2, [](LdcConfig& c) { c.src_pitch += 16; });
  add("source pitch one line short", 2,
      [=](LdcConfig& c) { c.src_pitch = least_src_pitch - 64; });
  add("source end 64 bytes past the address space", 3,
      [=](LdcConfig& c) { c.src_base = base_ending_past(source_size, 64); });
  add("source base beyond the address width", 3,
      [](LdcConfig& c) { c.src_base |= uint64_t(1) << 63; });
  add("source end wrapping 64-bit addresses", 3,
      [](LdcConfig& c) { c.src_base = ~uint64_t(63); });
  add("output width 0", 4, [](LdcConfig& c) { c.out_width = 0; });
  add("output height 2049", 4, [](LdcConfig& c) { c.out_height = 2049; });
  add("spacing 8", 5, [](LdcConfig& c) { c.grid_spacing = 8; });
  add("spacing 0", 5, [](LdcConfig& c) { c.grid_spacing = 0; });
  add("spacing 48", 5, [](LdcConfig& c) { c.grid_spacing = 48; });
  add("spacing 127", 5, [](LdcConfig& c) { c.grid_spacing = 127; });
  add("mesh base off 64 bytes", 6, [](LdcConfig& c) { c.mesh_base += 16; });
  add("mesh pitch off 64 bytes", 6, [](LdcConfig& c) { c.mesh_pitch += 32; });
  add("mesh pitch one burst short", 6,
      [=](LdcConfig& c) { c.mesh_pitch = least_mesh_pitch - 64; });
  add("mesh end 64 bytes past the address space", 7,
      [=](LdcConfig& c) { c.mesh_base = base_ending_past(mesh_size, 64); });
  add("mesh base beyond the address width", 7,
      [](LdcConfig& c) { c.mesh_base |= uint64_t(1) << 63; });

  // Two rules each, the first in the interface's order reported
  add("rules 1 and 2", 1, [](LdcConfig& c) {
    c.src_width = 0;
    c.src_base += 32;
  });
  add("rules 2 and 3", 2, [=](LdcConfig& c) { c.src_base = base_ending_past(source_size, 96); });
  add("rules 3 and 4", 3, [=](LdcConfig& c) {
    c.src_base = base_ending_past(source_size, 64);
    c.out_height = 0;
  });
  add("rules 4 and 5", 4, [](LdcConfig& c) {
    c.out_width = 2049;
    c.grid_spacing = 24;
  });
  add("rules 5 and 6", 5, [](LdcConfig& c) {
    c.grid_spacing = 100;
    c.mesh_base += 16;
  });
  add("rules 6 and 7", 6, [=](LdcConfig& c) { c.mesh_base = base_ending_past(mesh_size, 80); });
  add("rules 1 and 7", 1, [=](LdcConfig& c) {
    c.src_height = 0;
    c.mesh_base = base_ending_past(mesh_size, 64);
  });
  add("rules 2 and 6", 2, [=](LdcConfig& c) {
    c.src_pitch = least_src_pitch - 64;
    c.mesh_pitch = least_mesh_pitch - 64;
  });
  return sets;
}

// VSYNC AND TUSER AT THE PORTS
// Each vsync makes the display side discard up to the next start of frame, so a beat taken after
// it carries TUSER unless it was already presented at the vsync. Each frame on the stream needs
// a vsync of its own, so the n-th TUSER comes after at least n vsyncs.
class TuserWatch {
 public:
  explicit TuserWatch(Harness& harness) : harness_(harness) {
    harness.add_display_monitor([this] { sample(); });
  }

 private:
  void sample() {
    if (harness_.in_display_reset()) return;
    Vatw_ldc_top& top = harness_.dut();
    const uint64_t edge = harness_.display.next_rise();
    const bool valid = top.m_axis_video_tvalid;
    const bool ready = top.m_axis_video_tready;
    const uint32_t data = top.m_axis_video_tdata & 0xffffff;
    if (valid && ready) {
      if (top.m_axis_video_tuser) {
        ++starts_;
        if (starts_ > vsyncs_)
          harness_.fail("TUSER of stream frame " + std::to_string(starts_ - 1) + " at " +
                        std::to_string(edge) + " ps after only " + std::to_string(vsyncs_) +
                        " vsyncs");
        discarding_ = false;
      } else if (discarding_ && !(held_ && data == held_data_)) {
        harness_.fail("beat " + hex(data, 6) + " without TUSER at " + std::to_string(edge) +
                      " ps after vsync " + std::to_string(vsyncs_) +
                      ", which discards up to the next start of frame");
      }
      held_ = false;
    }
    if (top.display_vsync) {
      ++vsyncs_;
      discarding_ = true;
      held_ = valid && !ready;
      held_data_ = data;
    }
  }

  Harness& harness_;
  uint64_t vsyncs_ = 0;
  uint64_t starts_ = 0;
  bool discarding_ = false;
  bool held_ = false;
  uint32_t held_data_ = 0;
};

// VSYNC PAIRS
constexpr uint64_t kPairDisplayPeriod = 4000;  // ps, 250 MHz
constexpr unsigned kPairLatency = 40;
constexpr int kPairFirstOffset = -3;  // V2 in display cycles from the edge before V1's first pixel
constexpr int kPairLastOffset = 12;

// Time of the n-th clk edge after a time
uint64_t clk_edge_after(uint64_t time, unsigned n) {
  return (time / kClockPeriod + n) * kClockPeriod;
}

// Starts the timing generator so that the display edge at the given time takes its vsync
void vsync_at(Harness& harness, uint64_t time) {
  const uint64_t period = harness.display.period();
  const uint64_t next = harness.display.next_rise();
  harness.check(time >= next + period && (time - next) % period == 0,
                "stimulus: vsync edge at " + std::to_string(time) +
                    " ps is not a coming display edge");
  harness.display.start((time - next) / period - 1);
}

// Display edge that takes the latest vsync
uint64_t last_vsync_edge(const Harness& harness) {
  return harness.display.vsync_times().back() + harness.display.period();
}

// A frame that no vsync cuts, under the active set; returns the display cycles from the edge
// that takes its vsync to the one that takes its first pixel
uint64_t lone_frame(Harness& harness, const Set& set) {
  const Display& display = harness.display;
  const unsigned index = unsigned(display.frames().size());
  const uint64_t number = display.vsyncs() + 1;
  harness.display.start(4);
  harness.wait_for([&] { return display.vsyncs() >= number; }, 100, "vsync launch");
  const uint64_t edge = last_vsync_edge(harness);
  harness.wait_for(
      [&] { return display.frames().size() > index && display.frames()[index].complete(); },
      40000, "frame " + std::to_string(index));
  harness.check(display.frames()[index].vsyncs == number,
                "frame " + std::to_string(index) + " began after another vsync");
  check_frame_under(harness, index, set, true);
  return (display.frames()[index].first_time - edge) / display.period();
}

}  // namespace

// COMMIT AT THE NEXT VSYNC
// Set B is committed half way through frame 0. Frame 0 ends under A, and B runs from vsync 2.

LDC_TEST(commit_next_vsync, harness) {
  Set a = load_set(harness, "A", 0, 64, 32, 16);
  Set b = load_set(harness, "B", 1, 48, 40, 32, MeshKind::random);
  Schedule schedule;

  start_block(harness, a);
  expect_status(harness, ATW_LDC_STATE_IDLE, false, true, "with the first set pending");
  harness.display.expect_frame(64, 32);
  harness.display.expect_frame(48, 40);
  start_display(harness, 6000);
  schedule.apply(1, a);

  wait_pixels(harness, 0, 1024);
  expect_commit_status(harness, ATW_LDC_COMMIT_APPLIED, 0, "in frame 0");
  expect_status(harness, ATW_LDC_STATE_RUNNING, false, false, "in frame 0");
  expect_irq(harness, ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_LATE_FRAME,
             ATW_LDC_IRQ_COMMIT_APPLIED, "in frame 0");
  clear_irq(harness);

  write_shadow(harness, b.config);
  commit(harness);
  harness.check(!harness.display.frames()[0].complete() && harness.display.vsyncs() == 1,
                "frame 0 ended before the commit of B, so B was not committed during a frame");
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "after the commit of B");
  expect_status(harness, ATW_LDC_STATE_RUNNING, false, true, "after the commit of B");
  schedule.apply(2, b);

  // Between frame 0's end and vsync 2 nothing has been applied
  wait_complete(harness, 0);
  harness.step(50);
  harness.check(harness.display.vsyncs() == 1, "frame 0 ended too close to vsync 2");
  expect_status(harness, ATW_LDC_STATE_IDLE, false, true, "between frame 0 and vsync 2");
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "between frame 0 and vsync 2");
  expect_irq(harness, ATW_LDC_IRQ_ALL, ATW_LDC_IRQ_FRAME_DONE, "between frame 0 and vsync 2");
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, "FRAMES_DONE", 1, "after frame 0");
  clear_irq(harness);

  wait_complete(harness, 1);
  expect_commit_status(harness, ATW_LDC_COMMIT_APPLIED, 0, "after frame 1");
  expect_status(harness, ATW_LDC_STATE_IDLE, false, false, "after frame 1");
  expect_irq(harness, ATW_LDC_IRQ_ALL, ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_FRAME_DONE,
             "after frame 1");
  clear_irq(harness);

  // B stays, and nothing is applied again
  wait_complete(harness, 2);
  expect_irq(harness, ATW_LDC_IRQ_ALL, ATW_LDC_IRQ_FRAME_DONE, "after frame 2");
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, "FRAMES_DONE", 3, "after frame 2");
  expect_register(harness, ATW_LDC_REG_FRAMES_LATE, "FRAMES_LATE", 0, "after frame 2");
  expect_register(harness, ATW_LDC_REG_LAST_FRAME, "LAST_FRAME", ATW_LDC_LAST_FRAME_VALID_MASK,
                  "after frame 2");
  check_frames(harness, schedule, 3);
}

// COMMIT IN THE CYCLE OF VSYNC
// Each trial commits the other set so that the access completes at a chosen offset from the
// earliest cycle in which the two-flop crossing can deliver the vsync, and then finds from the
// next two frames which vsync applied it. The offsets run in random order, and the phase of
// display_clk follows the seed.

LDC_TEST(commit_vsync_cycle, harness) {
  std::mt19937_64 random(harness.options().seed * 0x9e3779b97f4a7c15ull);
  const uint64_t display_period = harness.display.period();
  harness.set_display_clock(display_period, random() % display_period);

  Set sets[2] = {load_set(harness, "A", 0, 32, 16, 16),
                 load_set(harness, "B", 1, 32, 16, 16, MeshKind::random)};

  // Cycles from queuing the COMMIT write to its completion, from the first commit
  write_register(harness, ATW_LDC_REG_IRQ_ENABLE, ATW_LDC_IRQ_ALL);
  write_shadow(harness, sets[0].config);
  const uint64_t queued = harness.cycle();
  unsigned first = harness.apb.post(true, ATW_LDC_REG_COMMIT, ATW_LDC_COMMIT_GO_MASK);
  harness.wait_for([&] { return harness.apb.done(first); }, 100, "COMMIT completion");
  const uint64_t commit_delay = harness.apb.result(first).cycle - queued;
  std::printf("COMMIT completes %llu cycles after it is queued\n",
              (unsigned long long)commit_delay);
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "after the first commit");
  enable(harness);

  harness.display.expect_frame(32, 16);
  start_display(harness, 3000);
  wait_complete(harness, 0);
  harness.check(classify(harness, 0, sets[0], sets[1]).name == "A", "frame 0 not under set A");

  const int kFirst = -10, kLast = 10;
  std::vector<int> offsets;
  for (int offset = kFirst; offset <= kLast; ++offset) offsets.push_back(offset);
  std::shuffle(offsets.begin(), offsets.end(), random);

  std::vector<std::pair<long long, bool>> trials;  // offset, applied at its own vsync
  unsigned active = 0;
  uint64_t vsync = 2;
  for (int offset : offsets) {
    const unsigned next = 1 - active;
    write_shadow(harness, sets[next].config);
    clear_irq(harness);

    // The toggle flop takes display_vsync at the display edge after it rises, and two clk
    // flops follow it, so the vsync is in clk no earlier than two cycles after that.
    const uint64_t sampled = vsync_time(harness, vsync) + display_period;
    const uint64_t arrival = sampled / kClockPeriod + 2;
    const uint64_t target = arrival + offset;
    harness.check(harness.cycle() + commit_delay + 2 < target,
                  "trial set-up ran past the commit cycle at vsync " + std::to_string(vsync));
    harness.step(unsigned(target - commit_delay - harness.cycle()));
    unsigned ticket = harness.apb.post(true, ATW_LDC_REG_COMMIT, ATW_LDC_COMMIT_GO_MASK);
    harness.wait_for([&] { return harness.apb.done(ticket); }, 100, "COMMIT completion");
    const ApbResult& result = harness.apb.result(ticket);
    harness.check(!result.slverr, "PSLVERR on COMMIT");
    harness.check(result.cycle == target, "COMMIT completed in cycle " +
                                              std::to_string(result.cycle) + ", not in " +
                                              std::to_string(target));

    // Frame of this vsync: old set if the commit waits, new set if it was taken
    const unsigned index = unsigned(vsync - 1);
    wait_complete(harness, index);
    const bool applied = &classify(harness, index, sets[active], sets[next]) == &sets[next];
    const std::string when = "in the frame of vsync " + std::to_string(vsync) +
                             " after a commit at offset " + std::to_string(offset);
    expect_commit_status(harness, applied ? ATW_LDC_COMMIT_APPLIED : ATW_LDC_COMMIT_PENDING, 0,
                         when);
    expect_status(harness, ATW_LDC_STATE_IDLE, false, !applied, when);
    expect_irq(harness, ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_LATE_FRAME,
               applied ? ATW_LDC_IRQ_COMMIT_APPLIED : 0, when);
    clear_irq(harness);

    // The next vsync applies it if this one did not, and never applies it twice
    wait_complete(harness, index + 1);
    harness.check(&classify(harness, index + 1, sets[active], sets[next]) == &sets[next],
                  "frame of vsync " + std::to_string(vsync + 1) + " not under set " +
                      sets[next].name + " after a commit at offset " + std::to_string(offset));
    const std::string after = "in the frame of vsync " + std::to_string(vsync + 1) +
                              " after a commit at offset " + std::to_string(offset);
    expect_commit_status(harness, ATW_LDC_COMMIT_APPLIED, 0, after);
    expect_status(harness, ATW_LDC_STATE_IDLE, false, false, after);
    expect_irq(harness, ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_LATE_FRAME,
               applied ? 0 : ATW_LDC_IRQ_COMMIT_APPLIED, after);

    for (unsigned frame = index; frame <= index + 1; ++frame)
      harness.check(harness.display.frames()[frame].vsyncs == frame + 1,
                    "frame " + std::to_string(frame) + " not in its own vsync");
    trials.push_back({offset, applied});
    active = next;
    vsync += 2;
  }

  // Applied at its own vsync below the boundary, at the next one from it on
  std::sort(trials.begin(), trials.end());
  std::string row;
  long long boundary = kLast + 1;
  unsigned changes = 0;
  for (size_t i = 0; i < trials.size(); ++i) {
    row += trials[i].second ? " A" : " N";
    if (i > 0 && trials[i].second != trials[i - 1].second) ++changes;
    if (!trials[i].second && boundary > kLast) boundary = trials[i].first;
  }
  std::printf("offsets %d to %d from the earliest arrival, A this vsync, N the next:%s\n", kFirst,
              kLast, row.c_str());
  harness.check(changes == 1 && trials.front().second && !trials.back().second,
                "application does not change exactly once across the window:" + row);
  std::printf("boundary at offset %lld, the first commit that waits for the next vsync\n",
              boundary);
  harness.check(boundary >= 0, "commit at offset " + std::to_string(boundary) +
                                   " deferred, before the two-flop crossing can deliver vsync");
  expect_register(harness, ATW_LDC_REG_FRAMES_LATE, "FRAMES_LATE", 0, "after the sweep");
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, "FRAMES_DONE", uint32_t(vsync - 1),
                  "after the sweep");
}

// SECOND COMMIT REPLACES THE FIRST
// B is committed and then replaced by C during frame 0, and later A replaces B in the idle time
// after a frame. B must never run, and no burst of its buffers may be read.

LDC_TEST(commit_replace, harness) {
  Set a = load_set(harness, "A", 0, 64, 32, 16);
  Set b = load_set(harness, "B", 1, 64, 32, 32, MeshKind::random);
  Set c = load_set(harness, "C", 2, 64, 32, 64);
  harness.memory.add_burst_observer([&harness, &b](const AxiBurstRecord& burst) {
    const LdcConfig& config = b.config;
    if (inside(burst.addr, config.src_base, uint64_t(config.src_pitch) * config.src_height) ||
        inside(burst.addr, config.mesh_base,
               uint64_t(config.mesh_pitch) * ldc_mesh_rows(config)))
      harness.fail("read of " + hex(burst.addr, 10) + " in a buffer of the replaced set B");
  });
  Schedule schedule;

  start_block(harness, a);
  harness.display.expect_frame(64, 32);
  start_display(harness, 6000);
  schedule.apply(1, a);

  // Replaced while frame 0 runs
  wait_pixels(harness, 0, 500);
  clear_irq(harness);
  write_shadow(harness, b.config);
  commit(harness);
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "after the commit of B");
  write_shadow(harness, c.config);
  commit(harness);
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "after the commit of C");
  expect_status(harness, ATW_LDC_STATE_RUNNING, false, true, "after the commit of C");
  expect_irq(harness, ATW_LDC_IRQ_COMMIT_APPLIED, 0, "with C pending");
  harness.check(harness.display.vsyncs() == 1 && !harness.display.frames()[0].complete(),
                "frame 0 ended before C was committed");
  schedule.apply(2, c);

  wait_complete(harness, 1);
  expect_commit_status(harness, ATW_LDC_COMMIT_APPLIED, 0, "after frame 1");
  expect_irq(harness, ATW_LDC_IRQ_COMMIT_APPLIED, ATW_LDC_IRQ_COMMIT_APPLIED, "after frame 1");
  clear_irq(harness);

  // Replaced while idle after frame 2
  wait_complete(harness, 2);
  expect_irq(harness, ATW_LDC_IRQ_COMMIT_APPLIED, 0, "after frame 2");
  make_room(harness, 400);
  const uint64_t before = harness.display.vsyncs();
  expect_status(harness, ATW_LDC_STATE_IDLE, false, false, "after frame 2");
  write_shadow(harness, b.config);
  commit(harness);
  write_shadow(harness, a.config);
  commit(harness);
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "after the commit of A");
  expect_status(harness, ATW_LDC_STATE_IDLE, false, true, "after the commit of A");
  harness.check(harness.display.vsyncs() == before, "vsync during the replacement");
  schedule.apply(before + 1, a);

  wait_complete(harness, unsigned(before) + 1);
  expect_commit_status(harness, ATW_LDC_COMMIT_APPLIED, 0, "after the change back to A");
  expect_register(harness, ATW_LDC_REG_FRAMES_LATE, "FRAMES_LATE", 0, "at the end");
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, "FRAMES_DONE", uint32_t(before) + 2,
                  "at the end");
  check_frames(harness, schedule, unsigned(before) + 2);
}

// REJECTED SETS
// Sets breaking each validation rule, and pairs of rules, are committed while A runs. Each is
// rejected with its first failing rule and its interrupt, and A runs on pixel for pixel. Sets
// that end exactly at the top of the address space are valid and are replaced before vsync.
// A rejected commit leaves a pending set to apply, and a valid commit afterwards still works.

LDC_TEST(commit_rejected, harness) {
  Set a = load_set(harness, "A", 0, 64, 32, 16);
  Set b = load_set(harness, "B", 1, 64, 32, 32, MeshKind::random);
  Set c = load_set(harness, "C", 2, 64, 32, 16, MeshKind::random);
  Schedule schedule;

  start_block(harness, a);
  harness.display.expect_frame(64, 32);
  start_display(harness, 6000);
  schedule.apply(1, a);
  wait_pixels(harness, 0, 200);
  clear_irq(harness);

  std::vector<InvalidSet> sets = invalid_sets(a.config);
  std::vector<bool> rules_seen(8, false);
  unsigned in_flight = 0;
  for (const InvalidSet& set : sets) {
    const unsigned model_rule = ldc_validate(set.config, kAxiAddrWidth);
    harness.check(model_rule == set.rule, "model reports rule " + std::to_string(model_rule) +
                                              " for " + set.what + ", the test expects " +
                                              std::to_string(set.rule));
    const bool running = !harness.display.frames().back().complete();
    write_shadow(harness, set.config);
    commit(harness);
    const std::string when = "after a commit of " + set.what;
    expect_commit_status(harness, ATW_LDC_COMMIT_REJECTED, set.rule, when);
    expect_irq(harness, ATW_LDC_IRQ_COMMIT_REJECTED | ATW_LDC_IRQ_COMMIT_APPLIED,
               ATW_LDC_IRQ_COMMIT_REJECTED, when);
    clear_irq(harness);
    const uint32_t status = read_register(harness, ATW_LDC_REG_STATUS);
    harness.check((status & (ATW_LDC_STATUS_SET_PENDING_MASK | ATW_LDC_STATUS_SET_DUE_MASK)) == 0,
                  "STATUS reads " + hex(status) + " " + when);
    rules_seen[set.rule] = true;
    in_flight += running;
  }
  for (unsigned rule = 1; rule <= 7; ++rule)
    harness.check(rules_seen[rule], "no set breaks rule " + std::to_string(rule));
  harness.check(in_flight > 0, "no rejected commit while a frame was in flight");

  // Exactly at the top of the address space is valid, so A is committed over it before vsync
  const Wide top = Wide(1) << kAxiAddrWidth;
  LdcConfig edge = a.config;
  edge.src_base = uint64_t(top - Wide(edge.src_pitch) * edge.src_height);
  edge.mesh_base = uint64_t(top - Wide(edge.mesh_pitch) * ldc_mesh_rows(edge));
  harness.check(ldc_validate(edge, kAxiAddrWidth) == 0, "model rejects the set at the top");
  make_room(harness, 400);
  const uint64_t vsyncs = harness.display.vsyncs();
  write_shadow(harness, edge);
  commit(harness);
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "after a set ending at the top");
  write_shadow(harness, a.config);
  commit(harness);
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "after A replaced it");
  harness.check(harness.display.vsyncs() == vsyncs, "vsync before A replaced the top set");
  wait_vsync(harness, vsyncs + 1);
  wait_pixels(harness, unsigned(vsyncs), 200);
  expect_commit_status(harness, ATW_LDC_COMMIT_APPLIED, 0, "after A was applied again");
  clear_irq(harness);

  // A pending set survives a rejected commit
  make_room(harness, 400);
  const uint64_t before_b = harness.display.vsyncs();
  LdcConfig bad = b.config;
  bad.grid_spacing = 8;
  write_shadow(harness, b.config);
  commit(harness);
  write_shadow(harness, bad);
  commit(harness);
  expect_commit_status(harness, ATW_LDC_COMMIT_REJECTED, ATW_LDC_RULE_MESH_GRID,
                       "after a rejected commit with B pending");
  expect_status(harness, -1, false, true, "after a rejected commit with B pending");
  harness.check(harness.display.vsyncs() == before_b, "vsync during the commits of B");
  schedule.apply(before_b + 1, b);
  wait_pixels(harness, unsigned(before_b), 200);
  // COMMIT_STATUS describes the newest commit, which was rejected
  expect_commit_status(harness, ATW_LDC_COMMIT_REJECTED, ATW_LDC_RULE_MESH_GRID,
                       "after B was applied behind a rejected commit");
  expect_irq(harness, ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_COMMIT_REJECTED,
             ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_COMMIT_REJECTED, "after B was applied");
  clear_irq(harness);

  // A valid commit still works
  make_room(harness, 400);
  const uint64_t before_c = harness.display.vsyncs();
  write_shadow(harness, c.config);
  commit(harness);
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "after the commit of C");
  schedule.apply(before_c + 1, c);
  wait_complete(harness, unsigned(before_c));
  expect_commit_status(harness, ATW_LDC_COMMIT_APPLIED, 0, "after C was applied");
  expect_irq(harness, ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_COMMIT_REJECTED,
             ATW_LDC_IRQ_COMMIT_APPLIED, "after C was applied");
  expect_register(harness, ATW_LDC_REG_FRAMES_LATE, "FRAMES_LATE", 0, "at the end");
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, "FRAMES_DONE", uint32_t(before_c) + 1,
                  "at the end");
  check_frames(harness, schedule, unsigned(before_c) + 1);
}

// DUE SET AT A LATE FRAME
// Frame 0 stalls on reads held past vsync 2, which cuts it and moves the pending set A to the
// due set. B is committed during the drain, so frame 1 runs under A and frame 2 under B. Then
// frame 3 is cut the same way with nothing pending, and C committed during that drain waits for
// vsync 5: frame 4 runs under B and frame 5 under C.

LDC_TEST(commit_due_set, harness) {
  Set initial = load_set(harness, "S", 0, 64, 48, 16);
  Set a = load_set(harness, "A", 1, 64, 48, 32, MeshKind::random);
  Set b = load_set(harness, "B", 2, 64, 48, 16, MeshKind::random);
  Set c = load_set(harness, "C", 3, 64, 48, 64);
  ReadCount reads;
  count_reads(harness, reads);

  start_block(harness, initial);
  harness.display.expect_frame(64, 48);
  start_display(harness, 10000);

  // Cut of frame 0 with A pending
  wait_pixels(harness, 0, 300);
  write_shadow(harness, a.config);
  commit(harness);
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "after the commit of A");
  write_shadow(harness, b.config);
  hold_reads_past(harness, 2, 2000);
  clear_irq(harness);

  auto drain_commit = [&](uint64_t vsync, bool due, const std::string& set) {
    wait_vsync(harness, vsync);
    release_reads(harness);
    harness.check(reads.outstanding() > 0, "no read outstanding at vsync " +
                                               std::to_string(vsync) + ", so no drain to meet");
    uint32_t status = 0;
    harness.wait_for(
        [&] {
          status = read_register(harness, ATW_LDC_REG_STATUS);
          return (status & ATW_LDC_STATUS_STATE_MASK) == ATW_LDC_STATE_DRAINING;
        },
        200, "STATE draining after vsync " + std::to_string(vsync));
    const std::string when = "in the drain after vsync " + std::to_string(vsync);
    expect_status(harness, ATW_LDC_STATE_DRAINING, due, false, when);
    commit(harness);
    expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "after the commit of " + set);
    expect_status(harness, ATW_LDC_STATE_DRAINING, due, true,
                  "after the commit of " + set + " " + when);
  };
  drain_commit(2, true, "B");

  wait_pixels(harness, 1, 200);
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "in frame 1 with B pending");
  expect_status(harness, ATW_LDC_STATE_RUNNING, false, true, "in frame 1");
  expect_irq(harness, ATW_LDC_IRQ_ALL, ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_LATE_FRAME,
             "in frame 1");
  expect_register(harness, ATW_LDC_REG_FRAMES_LATE, "FRAMES_LATE", 1, "in frame 1");
  expect_register(harness, ATW_LDC_REG_LAST_FRAME, "LAST_FRAME",
                  ATW_LDC_LAST_FRAME_VALID_MASK | ATW_LDC_LAST_FRAME_LATE_MASK, "in frame 1");
  clear_irq(harness);

  wait_pixels(harness, 2, 200);
  expect_commit_status(harness, ATW_LDC_COMMIT_APPLIED, 0, "in frame 2");
  expect_irq(harness, ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_LATE_FRAME,
             ATW_LDC_IRQ_COMMIT_APPLIED, "in frame 2");

  // Cut of frame 3 with nothing pending
  wait_pixels(harness, 3, 300);
  write_shadow(harness, c.config);
  hold_reads_past(harness, 5, 2000);
  clear_irq(harness);
  drain_commit(5, false, "C");

  wait_pixels(harness, 4, 200);
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "in frame 4 with C pending");
  expect_status(harness, ATW_LDC_STATE_RUNNING, false, true, "in frame 4");
  expect_irq(harness, ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_LATE_FRAME,
             ATW_LDC_IRQ_LATE_FRAME, "in frame 4");
  clear_irq(harness);

  wait_complete(harness, 5);
  expect_commit_status(harness, ATW_LDC_COMMIT_APPLIED, 0, "after frame 5");
  expect_irq(harness, ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_LATE_FRAME,
             ATW_LDC_IRQ_COMMIT_APPLIED, "after frame 5");
  expect_register(harness, ATW_LDC_REG_FRAMES_LATE, "FRAMES_LATE", 2, "after frame 5");
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, "FRAMES_DONE", 4, "after frame 5");

  const Set* expected[] = {&initial, &a, &b, &b, &b, &c};
  for (unsigned index = 0; index < 6; ++index) {
    harness.check(harness.display.frames()[index].vsyncs == index + 1,
                  "frame " + std::to_string(index) + " not in its own vsync");
    check_frame_under(harness, index, *expected[index], index != 0 && index != 3);
  }
  std::printf("cut frames: %zu and %zu of %zu pixels\n", harness.display.frames()[0].rgb.size(),
              harness.display.frames()[3].rgb.size(), initial.expected.size());
}

// LATE FRAME WITH EVERY READ IN FLIGHT
// Reads issued in the last 2,000 cycles before vsync 2 are held until 2,000 cycles after it, so
// the cut meets MAX_READ_BURSTS reads in flight. The display clock is slower than clk, so that
// the stream monitor sees every display cycle.

LDC_TEST(late_frame_inflight, harness) {
  std::mt19937_64 random(harness.options().seed * 0x2545f4914f6cdd1dull);
  const uint64_t display_period = 2600;
  harness.set_display_clock(display_period, random() % display_period);

  Set a = load_set(harness, "A", 0, 128, 64, 16, MeshKind::stride, 2048, 128);
  Set b = load_set(harness, "B", 1, 64, 48, 32, MeshKind::random);
  ReadCount reads;
  count_reads(harness, reads);
  StreamMonitor stream(harness, {{128, 64}, {64, 48}});

  start_block(harness, a);
  harness.display.expect_frame(128, 64);
  harness.display.expect_frame(64, 48);
  start_display(harness, 10000);
  wait_pixels(harness, 0, 200);
  write_shadow(harness, b.config);
  commit(harness);
  expect_commit_status(harness, ATW_LDC_COMMIT_PENDING, 0, "after the commit of B");

  wait_vsync(harness, 1);
  const uint64_t hold = vsync_time(harness, 2) / kClockPeriod - 2000;
  harness.wait_for([&] { return harness.cycle() >= hold; }, 20000, "the cycle to hold reads");
  hold_reads_past(harness, 2, 2000);
  clear_irq(harness);

  // Every read in flight from the display vsync until well after it has crossed
  wait_vsync(harness, 2);
  for (unsigned cycle = 0; cycle < 12; ++cycle) {
    harness.check(reads.outstanding() == kMaxReadBursts,
                  std::to_string(reads.outstanding()) + " reads outstanding " +
                      std::to_string(cycle) + " cycles after vsync 2, not " +
                      std::to_string(kMaxReadBursts));
    harness.check(harness.memory.stats().reads_outstanding == kMaxReadBursts,
                  "memory counts " + std::to_string(harness.memory.stats().reads_outstanding) +
                      " reads outstanding at vsync 2");
    harness.step();
  }
  release_reads(harness);
  harness.check(reads.observed == reads.issued, "memory saw " + std::to_string(reads.observed) +
                                                    " AR handshakes, the ports " +
                                                    std::to_string(reads.issued));
  std::printf("%llu reads outstanding at vsync 2, %zu of %zu pixels of frame 0 sent\n",
              (unsigned long long)reads.outstanding(), harness.display.frames()[0].rgb.size(),
              a.expected.size());
  expect_status(harness, ATW_LDC_STATE_DRAINING, true, false, "after vsync 2");

  // After the drain, B runs, and the cut is counted and reported
  wait_pixels(harness, 1, 200);
  expect_status(harness, ATW_LDC_STATE_RUNNING, false, false, "in frame 1");
  expect_irq(harness, ATW_LDC_IRQ_ALL, ATW_LDC_IRQ_LATE_FRAME | ATW_LDC_IRQ_COMMIT_APPLIED,
             "in frame 1");
  expect_register(harness, ATW_LDC_REG_FRAMES_LATE, "FRAMES_LATE", 1, "in frame 1");
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, "FRAMES_DONE", 0, "in frame 1");
  expect_register(harness, ATW_LDC_REG_LAST_FRAME, "LAST_FRAME",
                  ATW_LDC_LAST_FRAME_VALID_MASK | ATW_LDC_LAST_FRAME_LATE_MASK, "in frame 1");
  expect_commit_status(harness, ATW_LDC_COMMIT_APPLIED, 0, "in frame 1");
  clear_irq(harness);

  wait_complete(harness, 1);
  expect_irq(harness, ATW_LDC_IRQ_ALL, ATW_LDC_IRQ_FRAME_DONE, "after frame 1");
  expect_register(harness, ATW_LDC_REG_FRAMES_DONE, "FRAMES_DONE", 1, "after frame 1");
  expect_register(harness, ATW_LDC_REG_LAST_FRAME, "LAST_FRAME", ATW_LDC_LAST_FRAME_VALID_MASK,
                  "after frame 1");

  // Fills cancelled in the drain never reached AR, so they are not counted
  const uint64_t lines = reads.observed - reads.mesh, mesh = reads.mesh;
  expect_register(harness, ATW_LDC_REG_SOURCE_BYTES, "SOURCE_BYTES",
                  uint32_t(ATW_LDC_BYTES_PER_BURST * lines), "after frame 1");
  expect_register(harness, ATW_LDC_REG_MESH_BYTES, "MESH_BYTES",
                  uint32_t(ATW_LDC_BYTES_PER_BURST * mesh), "after frame 1");

  // Nothing but the next frame follows frame 1
  wait_complete(harness, 2);
  harness.check(harness.display.frames()[1].vsyncs == 2, "frame 1 not in vsync 2");
  check_frame_under(harness, 0, a, false);
  check_frame_under(harness, 1, b, true);
  check_frame_under(harness, 2, b, true);

  // The monitor's own view of the stream
  const auto& seen = stream.frames();
  harness.check(seen.size() == 3, "stream monitor saw " + std::to_string(seen.size()) +
                                      " frames, the display model 3");
  const Set* sets[] = {&a, &b, &b};
  for (unsigned index = 0; index < 3; ++index) {
    harness.check(seen[index].vsyncs == index + 1,
                  "stream monitor: TUSER of frame " + std::to_string(index) + " after vsync " +
                      std::to_string(seen[index].vsyncs));
    harness.check(seen[index].rgb == harness.display.frames()[index].rgb,
                  "stream monitor and display model differ on frame " + std::to_string(index));
    compare_pixels(harness, "stream monitor frame " + std::to_string(index), seen[index].rgb,
                   *sets[index]);
  }
  harness.check(!seen[0].complete() && seen[1].complete() && seen[2].complete(),
                "stream monitor: frame 0 whole or frame 1 or 2 cut");
}

// SECOND VSYNC AS THE FIRST PIXEL LEAVES
// Vsync V1 starts a frame, the other set is committed once V1 has crossed, and vsync V2 comes at
// each display edge from four before to eleven after the one that took the first pixel of a
// lone frame of the same set. V2 makes the display side discard up to the next start of frame,
// which is V1's first pixel whenever it is in the FIFO or still to come, so the stream carries
// V1's frame cut short from its TUSER and then V2's frame whole under the other set. A frame cut
// on the clk side before its first pixel was written does not appear at all.

LDC_TEST(vsync_before_first_pixel, harness) {
  std::mt19937_64 random(harness.options().seed * 0x9e3779b97f4a7c15ull + 5);
  harness.set_display_clock(kPairDisplayPeriod, random() % kPairDisplayPeriod);
  harness.memory.config().read_latency = kPairLatency;
  Set a = load_set(harness, "A", 0, 48, 24, 16);
  Set b = load_set(harness, "B", 1, 48, 24, 16);
  TuserWatch watch(harness);
  Display& display = harness.display;
  display.expect_frame(48, 24);
  DisplayTimingConfig timing;
  timing.h_total = 100;
  timing.v_total = 10'000'000;
  timing.h_active = 0;
  timing.v_active = 0;
  timing.h_start = 0;
  timing.v_start = 0;
  display.configure(timing);
  display.set_mode(StreamMode::always_ready);
  harness.set_watchdog(harness.cycle() + 2'000'000);
  const uint64_t period = display.period();

  // First-pixel time of each set, on a frame whose vsync changes nothing
  start_block(harness, a);
  lone_frame(harness, a);
  const uint64_t first_a = lone_frame(harness, a);
  write_shadow(harness, b.config);
  commit(harness);
  lone_frame(harness, b);
  const uint64_t first_b = lone_frame(harness, b);
  std::printf("first pixel %llu display cycles after its vsync under A, %llu under B\n",
              (unsigned long long)first_a, (unsigned long long)first_b);

  const Set* active = &b;
  const Set* other = &a;
  unsigned cut_shown = 0, v2_first = 0;
  for (int offset = kPairFirstOffset; offset <= kPairLastOffset; ++offset) {
    const uint64_t first_pixel = active == &a ? first_a : first_b;
    const std::string when = "V2 " + std::to_string(offset) +
                             " display cycles from the edge before V1's first pixel";
    write_shadow(harness, other->config);
    clear_irq(harness);
    const uint32_t late = read_register(harness, ATW_LDC_REG_FRAMES_LATE);
    const uint32_t done = read_register(harness, ATW_LDC_REG_FRAMES_DONE);
    const size_t before = display.frames().size();

    // V1, the commit after its pulse, then V2
    const uint64_t v1_number = display.vsyncs() + 1;
    display.start(4);
    harness.wait_for([&] { return display.vsyncs() >= v1_number; }, 100, "V1 launch");
    const uint64_t v1 = last_vsync_edge(harness);
    const uint64_t v2 = v1 + uint64_t(int64_t(first_pixel) - 1 + offset) * period;
    harness.wait_for([&] { return harness.time() > clk_edge_after(v1, 3) + 4 * kClockPeriod; },
                     50, "V1's pulse");
    commit(harness);
    harness.check(harness.time() + 2 * period < v2,
                  "stimulus: the commit after V1 ended at " + std::to_string(harness.time()) +
                      " ps, too close to V2 at " + std::to_string(v2) + " ps");
    vsync_at(harness, v2);
    harness.wait_for([&] { return display.vsyncs() > v1_number; }, 1000, "V2 launch");
    harness.check(last_vsync_edge(harness) == v2, "stimulus: V2 taken at " +
                                                      std::to_string(last_vsync_edge(harness)) +
                                                      " ps, not " + std::to_string(v2) + " ps");

    // V1's frame cut short, if any of it was written, then V2's frame whole
    harness.wait_for(
        [&] { return display.frames().size() > before && display.frames().back().complete(); },
        40000, "a whole frame after V2, " + when);
    harness.step(300);
    const size_t count = display.frames().size() - before;
    harness.check(count == 1 || count == 2, std::to_string(count) +
                                                " frames on the stream after V1, expected V1's "
                                                "cut short and V2's, or V2's alone, " + when);
    const unsigned last = unsigned(display.frames().size() - 1);
    harness.check(display.frames()[last].vsyncs == v1_number + 1,
                  "whole frame " + std::to_string(last) + " began after vsync " +
                      std::to_string(display.frames()[last].vsyncs) + ", expected V2, " + when);
    check_frame_under(harness, last, *other, true);
    uint64_t cut_first = 0;
    if (count == 2) {
      check_frame_under(harness, unsigned(before), *active, false);
      cut_first = display.frames()[before].first_time;
      ++cut_shown;
      if (cut_first > v2) ++v2_first;
    }

    // One late frame, the other set applied and its frame done
    expect_status(harness, ATW_LDC_STATE_IDLE, false, false, "after " + when);
    expect_commit_status(harness, ATW_LDC_COMMIT_APPLIED, 0, "after " + when);
    expect_register(harness, ATW_LDC_REG_FRAMES_LATE, "FRAMES_LATE", late + 1, "after " + when);
    expect_register(harness, ATW_LDC_REG_FRAMES_DONE, "FRAMES_DONE", done + 1, "after " + when);
    expect_register(harness, ATW_LDC_REG_LAST_FRAME, "LAST_FRAME", ATW_LDC_LAST_FRAME_VALID_MASK,
                    "after " + when);
    expect_irq(harness, ATW_LDC_IRQ_ALL,
               ATW_LDC_IRQ_LATE_FRAME | ATW_LDC_IRQ_COMMIT_APPLIED | ATW_LDC_IRQ_FRAME_DONE,
               "after " + when);
    if (count == 2)
      std::printf("%s: V1's frame cut after %zu pixels, its TUSER %lld display cycles after V2\n",
                  when.c_str(), display.frames()[before].rgb.size(),
                  (long long)(int64_t(cut_first) - int64_t(v2)) / int64_t(period));
    else
      std::printf("%s: V1's frame not on the stream\n", when.c_str());
    std::swap(active, other);
  }
  harness.check(v2_first > 0, "stimulus: no point had V1's TUSER taken after V2 (" +
                                  std::to_string(cut_shown) + " showed V1's frame)");
}
