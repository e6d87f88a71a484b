#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "Vatw_ldc_top.h"
#include "harness.h"
#include "ldc_mesh.h"
#include "ldc_model.h"
#include "scenario.h"

namespace {

// Buffers above 4 GB where the address width allows it
constexpr uint64_t kHigh = kAxiAddrWidth > 38 ? 0x20'0000'0000ull : 0;
constexpr uint64_t kSourceBase = kHigh + 0x0100'0000;
constexpr uint64_t kMeshBase = kHigh + 0x4000'0000;

// SPECIFICATION FIGURES
constexpr double kTargetRate = 0.85;  // pixel per clk into the output FIFO
constexpr double kFillHold = 170;     // clk cycles a fill entry is held
constexpr unsigned kLineBytes = 64;
constexpr unsigned kDirectoryColumns = 128;

std::string fixed(double value, int digits = 3) {
  char text[32];
  std::snprintf(text, sizeof text, "%.*f", digits, value);
  return text;
}

// READS AT THE PINS
// AR and last R beats at each clk edge. A read is in flight from its AR handshake to the
// handshake of its last beat, and one that ends at the edge where another starts makes room
// for it.
struct LineRead {
  uint64_t address;
  uint64_t cycle;
};

class ReadMonitor {
 public:
  ReadMonitor(Harness& harness, const LdcConfig& config)
      : harness_(harness),
        mesh_base_(config.mesh_base),
        mesh_bytes_(uint64_t(config.mesh_pitch) * ldc_mesh_rows(config)) {
    harness.add_monitor([this] { sample(); });
  }

  const std::vector<LineRead>& line_reads() const { return line_reads_; }
  std::set<uint64_t> lines() const {
    std::set<uint64_t> addresses;
    for (const LineRead& read : line_reads_) addresses.insert(read.address);
    return addresses;
  }
  const std::set<uint64_t>& mesh_bursts() const { return mesh_bursts_; }
  uint64_t mesh_reads() const { return mesh_reads_; }
  unsigned peak() const { return peak_; }

 private:
  void sample() {
    if (harness_.in_reset()) return;
    Vatw_ldc_top& top = harness_.dut();
    const bool address = top.m_axi_arvalid && top.m_axi_arready;
    const bool last = top.m_axi_rvalid && top.m_axi_rready && top.m_axi_rlast;

    if (address) {
      const uint64_t addr = uint64_t(top.m_axi_araddr);
      const unsigned id = unsigned(top.m_axi_arid);
      // Unsigned difference, so a buffer that ends at the top of a 64-bit space still matches
      if (addr - mesh_base_ < mesh_bytes_) {
        if (id != kMeshId)
          harness_.fail("mesh burst " + hex(addr, 16) + " with ARID " + std::to_string(id) +
                        ", expected " + std::to_string(kMeshId));
        mesh_bursts_.insert(addr);
        ++mesh_reads_;
      } else {
        if (id >= kMaxReadBursts)
          harness_.fail("line read " + hex(addr, 16) + " with ARID " + std::to_string(id) +
                        ", not a fill entry below " + std::to_string(kMaxReadBursts));
        line_reads_.push_back({addr, harness_.cycle()});
      }
    }

    if (last && in_flight_ == 0) harness_.fail("last R beat with no read in flight");
    in_flight_ = in_flight_ + (address ? 1 : 0) - (last ? 1 : 0);
    peak_ = std::max(peak_, in_flight_);
    if (in_flight_ > kMaxReadBursts)
      harness_.fail(std::to_string(in_flight_) + " reads in flight at cycle " +
                    std::to_string(harness_.cycle()) + ", above MAX_READ_BURSTS " +
                    std::to_string(kMaxReadBursts));
  }

  Harness& harness_;
  uint64_t mesh_base_;
  uint64_t mesh_bytes_;
  std::vector<LineRead> line_reads_;
  std::set<uint64_t> mesh_bursts_;
  uint64_t mesh_reads_ = 0;
  unsigned in_flight_ = 0;
  unsigned peak_ = 0;
};

// The block reads exactly the lines and mesh bursts that the model says the frame needs
void check_read_sets(Harness& harness, const LdcConfig& config, const ReadMonitor& reads) {
  auto compare = [&](const std::set<uint64_t>& expected, const std::set<uint64_t>& seen,
                     const char* what) {
    for (uint64_t addr : seen)
      if (!expected.count(addr))
        harness.fail(std::string(what) + " " + hex(addr, 16) + " read but not needed by the frame");
    for (uint64_t addr : expected)
      if (!seen.count(addr))
        harness.fail(std::string(what) + " " + hex(addr, 16) + " needed but never read");
  };
  compare(ldc_mesh_bursts(config), reads.mesh_bursts(), "mesh burst");
  compare(ldc_source_lines(config, harness.model_memory()), reads.lines(), "source line");
}

// SOURCE LINES OF A PIXEL
struct Line {
  unsigned row;
  unsigned column;
  bool operator==(const Line& other) const { return row == other.row && column == other.column; }
};

bool same_slot_other_tag(const Line& a, const Line& b) {
  return a.row % kCacheRows == b.row % kCacheRows &&
         a.column % kDirectoryColumns == b.column % kDirectoryColumns &&
         a.row / kCacheRows != b.row / kCacheRows;
}

// The lines of each channel's quad, second texels clamped, none for a channel outside
std::vector<Line> channel_lines(const LdcConfig& config, int32_t u, int32_t v) {
  std::vector<Line> lines;
  if (!ldc_inside(config, u, v)) return lines;
  const unsigned x0 = unsigned(u >> 8);
  const unsigned y0 = unsigned(v >> 8);
  const unsigned x1 = std::min(x0 + 1, config.src_width - 1);
  const unsigned y1 = std::min(y0 + 1, config.src_height - 1);
  for (unsigned row : {y0, y1}) {
    for (unsigned column : {x0 >> 4, x1 >> 4}) {
      const Line line{row, column};
      if (std::find(lines.begin(), lines.end(), line) == lines.end()) lines.push_back(line);
    }
  }
  return lines;
}

// CACHE DIRECTORY
// The frame walked through the directory as the specification defines it: direct-mapped on
// (r mod CACHE_ROWS, c mod 128) with tag r / CACHE_ROWS, cleared at frame start, pixels in
// raster order. A pixel is split where two of its lines share a slot under different tags, and
// each entry updates the directory before the next is looked up. Splits for want of free fill
// entries depend on timing and change no fill, so they are not counted.
struct DirectoryCount {
  uint64_t pixels = 0;
  uint64_t fills = 0;
  uint64_t entries = 0;
  std::vector<unsigned> pixel_misses;       // raster order
  std::vector<unsigned> last_entry_misses;  // of each pixel's last entry
};

class MeshGrid {
 public:
  MeshGrid(const LdcConfig& config, const LdcMemory& memory)
      : log2_(ldc_grid_log2(config)), columns_(ldc_mesh_columns(config)) {
    const unsigned rows = ldc_mesh_rows(config);
    points_.reserve(size_t(columns_) * rows);
    for (unsigned j = 0; j < rows; j++)
      for (unsigned i = 0; i < columns_; i++)
        points_.push_back(ldc_read_mesh_point(config, memory, i, j));
  }

  // Source coordinates of R, G and B at output pixel (x, y)
  void coords(unsigned x, unsigned y, int32_t u[3], int32_t v[3]) const {
    const unsigned spacing = 1u << log2_;
    const unsigned i = x >> log2_;
    const unsigned j = y >> log2_;
    const LdcMeshPoint& p00 = points_[size_t(j) * columns_ + i];
    const LdcMeshPoint& p10 = points_[size_t(j) * columns_ + i + 1];
    const LdcMeshPoint& p01 = points_[size_t(j + 1) * columns_ + i];
    const LdcMeshPoint& p11 = points_[size_t(j + 1) * columns_ + i + 1];
    auto field = [&](int32_t LdcMeshPoint::*member) {
      return ldc_interpolate(log2_, p00.*member, p10.*member, p01.*member, p11.*member,
                             x & (spacing - 1), y & (spacing - 1));
    };
    const int32_t gx = field(&LdcMeshPoint::gx);
    const int32_t gy = field(&LdcMeshPoint::gy);
    u[0] = gx + field(&LdcMeshPoint::rx);
    v[0] = gy + field(&LdcMeshPoint::ry);
    u[1] = gx;
    v[1] = gy;
    u[2] = gx + field(&LdcMeshPoint::bx);
    v[2] = gy + field(&LdcMeshPoint::by);
  }

 private:
  unsigned log2_;
  unsigned columns_;
  std::vector<LdcMeshPoint> points_;
};

DirectoryCount count_directory(const LdcConfig& config, const LdcMemory& memory) {
  const MeshGrid grid(config, memory);
  std::vector<int64_t> tags(size_t(kCacheRows) * kDirectoryColumns, -1);
  DirectoryCount count;

  for (unsigned y = 0; y < config.out_height; y++) {
    for (unsigned x = 0; x < config.out_width; x++) {
      int32_t u[3], v[3];
      grid.coords(x, y, u, v);
      std::vector<Line> lines[3];
      for (unsigned c = 0; c < 3; c++) lines[c] = channel_lines(config, u[c], v[c]);

      bool left[3] = {true, true, true};
      unsigned misses = 0, entry_misses = 0;
      while (left[0] || left[1] || left[2]) {
        // Entry from the lowest channel left, with each later channel that collides with none
        std::vector<Line> entry;
        for (unsigned c = 0; c < 3; c++) {
          if (!left[c]) continue;
          bool collides = false;
          for (const Line& line : lines[c])
            for (const Line& other : entry) collides = collides || same_slot_other_tag(line, other);
          if (collides) continue;
          entry.insert(entry.end(), lines[c].begin(), lines[c].end());
          left[c] = false;
        }

        entry_misses = 0;
        for (const Line& line : entry) {
          int64_t& tag = tags[size_t(line.row % kCacheRows) * kDirectoryColumns +
                              line.column % kDirectoryColumns];
          if (tag == int64_t(line.row / kCacheRows)) continue;
          tag = line.row / kCacheRows;
          ++entry_misses;
        }
        misses += entry_misses;
        ++count.entries;
      }
      count.fills += misses;
      count.pixel_misses.push_back(misses);
      count.last_entry_misses.push_back(entry_misses);
      ++count.pixels;
    }
  }
  return count;
}

// THROUGHPUT BOUNDS
// Pixel per clk that each resource allows, from the reads, fills and entries of the frame
struct Bound {
  std::string name;
  double rate;
  std::string basis;
};

std::vector<Bound> throughput_bounds(const DirectoryCount& count, uint64_t mesh_reads) {
  const double pixels = double(count.pixels);
  const double fills = double(count.fills) / pixels;
  const double entries = double(count.entries) / pixels;
  const double reads = (double(count.fills) + double(mesh_reads)) / pixels;

  std::vector<Bound> bounds;
  bounds.push_back({"R bandwidth", kAxiDataBytes / (kLineBytes * reads),
                    std::to_string(kAxiDataBytes) + " bytes per clk against " +
                        fixed(kLineBytes * reads, 2) + " per pixel"});
  bounds.push_back({"reads in flight", kMaxReadBursts / kFillHold / reads,
                    std::to_string(kMaxReadBursts) + " reads held " + fixed(kFillHold, 0) +
                        " cycles against " + fixed(reads, 4) + " per pixel"});
  bounds.push_back({"fill commits", 1 / (1 + fills),
                    "one read cycle per pixel and per fill, " + fixed(fills, 4) +
                        " fills per pixel"});
  bounds.push_back({"cache window", 1 / (entries + fills),
                    std::to_string(kCacheRows) + " rows, " + fixed(entries, 4) +
                        " entries per pixel by slot collisions"});
  return bounds;
}

// Prints the rate beside the bounds, and fails a build that the bounds allow to reach the
// target but that stays below it
void check_throughput(Harness& harness, double rate, const std::vector<Bound>& bounds) {
  const Bound* limit = &bounds.front();
  for (const Bound& bound : bounds) {
    std::printf("bound %-16s %s pixel per clk (%s)\n", bound.name.c_str(),
                fixed(bound.rate).c_str(), bound.basis.c_str());
    if (bound.rate < limit->rate) limit = &bound;
  }
  const bool expected = limit->rate >= kTargetRate;
  std::printf("build w%u_a%u_r%u_c%u: %s pixel per clk, limited by %s at %s, target %s%s\n",
              kAxiDataWidth, kAxiAddrWidth, kMaxReadBursts, kCacheRows, fixed(rate).c_str(),
              limit->name.c_str(), fixed(limit->rate).c_str(), fixed(kTargetRate, 2).c_str(),
              expected ? "" : ", which this build cannot reach by the specification");
  if (expected && rate < kTargetRate)
    harness.fail("throughput " + fixed(rate) + " pixel per clk, below the target of " +
                 fixed(kTargetRate, 2) + " that the " + limit->name + " bound of " +
                 fixed(limit->rate) + " allows");
}

// ONE FRAME
// Stream always ready and the first vsync soon. The display frame gives the block this many
// clk cycles per pixel before the next vsync would cut it.
void start_frame(Harness& harness, const LdcConfig& config, unsigned cycles_per_pixel,
                 uint64_t display_period) {
  commit_set(harness, config);
  enable(harness);
  const uint64_t phase = harness.options().seed * 977 % display_period;
  harness.set_display_clock(display_period, phase);
  harness.display.expect_frame(config.out_width, config.out_height);
  const uint64_t pixels = uint64_t(config.out_width) * config.out_height;
  const uint64_t clk_cycles = cycles_per_pixel * pixels + 20000;
  const uint64_t frame_cycles = clk_cycles * kClockPeriod / display_period + 1;
  run_fast_display(harness, frame_cycles);
  harness.set_watchdog(harness.cycle() + clk_cycles + 2000);
  wait_frames(harness, 1, clk_cycles);
}

// clk cycles from the vsync that started the frame to its first and last pixels
uint64_t cycles_to_first(const Harness& harness) {
  const CapturedFrame& frame = harness.display.frames().at(0);
  return (frame.first_time - harness.display.vsync_times().at(frame.vsyncs - 1)) / kClockPeriod;
}

uint64_t cycles_to_last(const Harness& harness) {
  const CapturedFrame& frame = harness.display.frames().at(0);
  return (frame.last_time - harness.display.vsync_times().at(frame.vsyncs - 1)) / kClockPeriod;
}

// Reads of a whole frame against the directory and the model
void check_reads(Harness& harness, const LdcConfig& config, const ReadMonitor& reads,
                 const DirectoryCount& count) {
  check_read_sets(harness, config, reads);
  const uint64_t line_reads = reads.line_reads().size();
  std::printf("reads: %llu line bursts (%zu lines), %llu mesh bursts, at most %u in flight\n",
              (unsigned long long)line_reads, reads.lines().size(),
              (unsigned long long)reads.mesh_reads(), reads.peak());
  harness.check(line_reads == count.fills,
                std::to_string(line_reads) + " line reads, where the directory of " +
                    std::to_string(kCacheRows) + " rows gives " + std::to_string(count.fills) +
                    " fills");
  harness.check(reads.mesh_reads() == reads.mesh_bursts().size(),
                std::to_string(reads.mesh_reads()) + " mesh reads for " +
                    std::to_string(reads.mesh_bursts().size()) + " bursts");
}

// REGISTERS
// The shadow set and a commit that must fail validation with the given rule
void commit_rejected(Harness& harness, const LdcConfig& config, unsigned rule) {
  harness.check(ldc_validate(config, kAxiAddrWidth) == rule,
                "stimulus: the model does not reject the set by rule " + std::to_string(rule));
  ApbDriver& apb = harness.apb;
  const std::pair<uint32_t, uint32_t> writes[] = {
      {ATW_LDC_REG_SRC_BASE_LO, uint32_t(config.src_base)},
      {ATW_LDC_REG_SRC_BASE_HI, uint32_t(config.src_base >> 32)},
      {ATW_LDC_REG_SRC_PITCH, config.src_pitch},
      {ATW_LDC_REG_SRC_SIZE, config.src_width | config.src_height << 16},
      {ATW_LDC_REG_OUT_SIZE, config.out_width | config.out_height << 16},
      {ATW_LDC_REG_MESH_BASE_LO, uint32_t(config.mesh_base)},
      {ATW_LDC_REG_MESH_BASE_HI, uint32_t(config.mesh_base >> 32)},
      {ATW_LDC_REG_MESH_PITCH, config.mesh_pitch},
      {ATW_LDC_REG_MESH_GRID, config.grid_spacing},
      {ATW_LDC_REG_ERROR_COLOUR, config.error_colour},
  };
  for (const auto& write : writes) apb.write(write.first, write.second, 0xf);

  bool slverr = false;
  apb.write(ATW_LDC_REG_COMMIT, 1, 0xf, &slverr);
  harness.check(!slverr, "PSLVERR on COMMIT");
  const uint32_t status = apb.read(ATW_LDC_REG_COMMIT_STATUS);
  const uint32_t expected = ATW_LDC_COMMIT_REJECTED | rule << ATW_LDC_COMMIT_STATUS_RULE_SHIFT;
  harness.check((status & (ATW_LDC_COMMIT_STATUS_RESULT_MASK | ATW_LDC_COMMIT_STATUS_RULE_MASK)) ==
                    expected,
                "COMMIT_STATUS reads " + hex(status) + " for a set beyond the address space, " +
                    "expected " + hex(expected));
}

// A buffer that ends exactly at 2^64 wraps to 0 in the memory's region test, so its last line
// goes in a region of its own, whose end wraps to the same 0 as the burst's.
void add_buffer(Harness& harness, const char* name, uint64_t base, uint64_t bytes) {
  if (base + bytes != 0) {
    harness.memory.add_region(name, base, bytes, true, false);
    return;
  }
  harness.memory.add_region(name, base, bytes - kLineBytes, true, false);
  harness.memory.add_region(name, base + bytes - kLineBytes, kLineBytes, true, false);
}

}  // namespace

// TARGET LENS PROFILE ON EACH BUILD
// The frame of test lens_profile, with display_clk at 425 MHz, 160-cycle reads and the stream
// always ready, so the rate into the output FIFO shows at the stream.

LDC_TEST(lens_throughput, harness) {
  const LdcConfig config = make_config(1920, 1080, 1920, 1080, 16, kSourceBase, kMeshBase);
  load_source(harness, config, ldc_source_ramp(1920, 1080));
  load_mesh(harness, config, ldc_mesh_lens(config));
  const DirectoryCount count = count_directory(config, harness.model_memory());
  ReadMonitor reads(harness, config);

  // The bounds hold for 160-cycle reads only
  const AxiMemoryConfig& memory = harness.memory.config();
  harness.check(memory.read_latency == 160 && memory.read_latency_jitter == 0,
                "reads take " + std::to_string(memory.read_latency) + " cycles and up to " +
                    std::to_string(memory.read_latency_jitter) +
                    " more, not the 160 of the target");

  start_frame(harness, config, 4, kClockPeriod);
  check_frame(harness, 0, config);
  check_reads(harness, config, reads, count);

  const uint64_t cycles = cycles_to_last(harness);
  const double rate = double(count.pixels) / double(cycles);
  std::printf("frame: %llu pixels, first %llu and last %llu cycles after vsync\n",
              (unsigned long long)count.pixels, (unsigned long long)cycles_to_first(harness),
              (unsigned long long)cycles);
  std::printf("source bytes read: %llu, %s times the source frame\n",
              (unsigned long long)(kLineBytes * reads.line_reads().size()),
              fixed(double(kLineBytes * reads.line_reads().size()) /
                        (4.0 * config.src_width * config.src_height),
                    2)
                  .c_str());
  check_throughput(harness, rate, throughput_bounds(count, reads.mesh_reads()));
}

// ADDRESS SPACE
// The mesh ends exactly at the top of the address space and the source ends where the mesh
// begins, so the top address bits of every read are ones. Each buffer ending one line past the
// top must fail its extent rule.

LDC_TEST(high_addresses, harness) {
  const unsigned width = 320, height = 180;
  const uint64_t space_end = kAxiAddrWidth == 64 ? 0 : uint64_t(1) << kAxiAddrWidth;
  LdcConfig config = make_config(width, height, width, height, 16, 0, 0);
  const uint64_t mesh_bytes = uint64_t(config.mesh_pitch) * ldc_mesh_rows(config);
  const uint64_t source_bytes = uint64_t(config.src_pitch) * height;
  config.mesh_base = space_end - mesh_bytes;
  config.src_base = config.mesh_base - source_bytes;

  LdcConfig beyond = config;
  beyond.mesh_base += kLineBytes;
  commit_rejected(harness, beyond, ATW_LDC_RULE_MESH_EXTENT);
  beyond = config;
  beyond.src_base = space_end - source_bytes + kLineBytes;
  commit_rejected(harness, beyond, ATW_LDC_RULE_SRC_EXTENT);

  AxiMemory& memory = harness.memory;
  auto write_byte = [&memory](uint64_t addr, uint8_t value) { memory.write(addr, &value, 1); };
  ldc_write_source(config, ldc_source_random(width, height, uint32_t(harness.options().seed)),
                   write_byte);
  ldc_write_mesh(config, ldc_mesh_lens(config), write_byte);
  add_buffer(harness, "source", config.src_base, source_bytes);
  add_buffer(harness, "mesh", config.mesh_base, mesh_bytes);
  const DirectoryCount count = count_directory(config, harness.model_memory());
  ReadMonitor reads(harness, config);

  std::printf("source at %s, mesh at %s, ending at 2^%u\n", hex(config.src_base, 16).c_str(),
              hex(config.mesh_base, 16).c_str(), kAxiAddrWidth);
  start_frame(harness, config, 2, kFastDisplayPeriod);
  check_frame(harness, 0, config);
  check_reads(harness, config, reads, count);
  const uint64_t top_burst = space_end - kLineBytes;
  harness.check(reads.mesh_bursts().count(top_burst) == 1,
                "the mesh burst at " + hex(top_burst, 16) + " was never read");
}

// MISSES BEYOND THE FILL BUFFER
// G of pixel (0, 0) sits at (15.5, 100.5), R 4 rows above and B 4 rows below, so each quad
// straddles columns 0 and 1 and the first pixel after the directory clear misses 12 lines in 12
// different slots, more than the 8 fill entries of this build.

static std::vector<LdcMeshPoint> twelve_miss_mesh(const LdcConfig& config) {
  std::vector<LdcMeshPoint> mesh = ldc_mesh_identity(config);
  for (LdcMeshPoint& point : mesh) {
    point.gx += 15 * 256 + 128;
    point.gy += 100 * 256 + 128;
    point.ry = -4 * 256;
    point.by = 4 * 256;
  }
  return mesh;
}

LDC_TEST(r8_twelve_miss, harness) {
  LdcConfig config = make_config(96, 144, 64, 32, 16, kSourceBase, kMeshBase);
  load_source(harness, config, ldc_source_random(96, 144, uint32_t(harness.options().seed)));
  load_mesh(harness, config, twelve_miss_mesh(config));
  const DirectoryCount count = count_directory(config, harness.model_memory());

  // Stimulus: the lines of pixel (0, 0)
  const LdcCoords coords = ldc_coords(config, harness.model_memory(), 0, 0);
  std::vector<Line> lines;
  for (unsigned c = 0; c < 3; c++) {
    for (const Line& line : channel_lines(config, coords.u[c], coords.v[c])) {
      for (const Line& other : lines)
        harness.check(!(line == other) && !same_slot_other_tag(line, other),
                      "stimulus: two lines of pixel (0, 0) share a directory slot");
      lines.push_back(line);
    }
  }
  harness.check(lines.size() == 12 && count.pixel_misses.at(0) == 12,
                "stimulus: pixel (0, 0) needs " + std::to_string(lines.size()) + " lines");
  harness.check(kMaxReadBursts < 12, "stimulus: the build has enough fill entries for 12 lines");

  ReadMonitor reads(harness, config);
  start_frame(harness, config, 20, kFastDisplayPeriod);
  check_frame(harness, 0, config);
  check_reads(harness, config, reads, count);

  // Every line of the first pixel went out on AR before the pixel came out
  const CapturedFrame& frame = harness.display.frames().at(0);
  const uint64_t first_cycle = frame.first_time / kClockPeriod;
  for (const Line& line : lines) {
    const uint64_t address = ldc_line_address(config, line.row, line.column);
    auto read = std::find_if(reads.line_reads().begin(), reads.line_reads().end(),
                             [&](const LineRead& entry) { return entry.address == address; });
    harness.check(read != reads.line_reads().end() && read->cycle < first_cycle,
                  "line " + hex(address, 10) + " of pixel (0, 0) not read before the pixel");
  }
  std::printf("first pixel %llu cycles after vsync, at most %u reads in flight\n",
              (unsigned long long)cycles_to_first(harness), reads.peak());
}

// MISSES BEYOND THE FREE FILL ENTRIES
// Each pixel steps 16 texels right and 3 rows down from the one before, and each line 9 rows
// down, with R on G and B 4 rows below it. A pixel then misses about 7 lines of two channels,
// fewer than the fill buffer holds, while the pixel before it still holds as many entries.

static std::vector<LdcMeshPoint> stepping_mesh(const LdcConfig& config) {
  std::vector<LdcMeshPoint> mesh(size_t(ldc_mesh_columns(config)) * ldc_mesh_rows(config));
  const int32_t spacing = int32_t(config.grid_spacing);
  for (unsigned j = 0; j < ldc_mesh_rows(config); j++) {
    for (unsigned i = 0; i < ldc_mesh_columns(config); i++) {
      LdcMeshPoint& point = mesh[size_t(j) * ldc_mesh_columns(config) + i];
      const int32_t x = spacing * int32_t(i), y = spacing * int32_t(j);
      point.gx = (16 * x + 15) * 256 + 128;
      point.gy = (3 * x + 9 * y + 100) * 256 + 128;
      point.by = 4 * 256;
    }
  }
  return mesh;
}

LDC_TEST(r8_free_entries, harness) {
  LdcConfig config = make_config(784, 320, 48, 8, 16, kSourceBase, kMeshBase);
  load_source(harness, config, ldc_source_random(784, 320, uint32_t(harness.options().seed)));
  load_mesh(harness, config, stepping_mesh(config));
  const DirectoryCount count = count_directory(config, harness.model_memory());

  // Stimulus: pixels past the first whose misses fit the fill buffer but not what the pixel
  // before leaves free, since no fill returns within the read latency
  uint64_t short_pixels = 0;
  for (size_t i = 1; i < count.pixel_misses.size(); i++) {
    const unsigned free_entries = kMaxReadBursts - count.last_entry_misses[i - 1];
    if (count.pixel_misses[i] <= kMaxReadBursts && count.pixel_misses[i] > free_entries)
      ++short_pixels;
  }
  std::printf("%llu of %llu pixels miss more lines than the pixel before leaves free\n",
              (unsigned long long)short_pixels, (unsigned long long)count.pixels);
  harness.check(short_pixels >= count.pixels / 2,
                "stimulus: only " + std::to_string(short_pixels) +
                    " pixels miss more lines than the entries left free");

  ReadMonitor reads(harness, config);
  start_frame(harness, config, 400, kFastDisplayPeriod);
  check_frame(harness, 0, config);
  check_reads(harness, config, reads, count);
  std::printf("frame: first pixel %llu and last %llu cycles after vsync\n",
              (unsigned long long)cycles_to_first(harness),
              (unsigned long long)cycles_to_last(harness));
}
