#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "harness.h"
#include "ldc_mesh.h"
#include "ldc_model.h"
#include "scenario.h"

namespace {

constexpr uint64_t kHigh = kAxiAddrWidth > 38 ? 0x12'0000'0000ull : 0;
constexpr uint64_t kTargetSourceBase = kHigh + 0x0800'0000;
constexpr uint64_t kTargetMeshBase = kHigh + 0x4100'0000;
constexpr uint64_t kChangedMeshBase = kHigh + 0x4200'0fc0;

// TARGET LIMITS
constexpr double kMinPixelsPerClock = 0.85;
constexpr double kMaxReadRatio = 1.25;
constexpr double kMaxFirstPixelCycles = 4000;
constexpr uint64_t kMaxMeshLatency = 64;
constexpr unsigned kTargetReadLatency = 160;

// Target lens profile, 1920x1080 from a 1920x1080 source with a mesh every 16 pixels
LdcConfig target_config() {
  return make_config(1920, 1080, 1920, 1080, 16, kTargetSourceBase, kTargetMeshBase);
}

void require_target_memory(Harness& harness) {
  const AxiMemoryConfig& memory = harness.memory.config();
  if (memory.read_latency != kTargetReadLatency || memory.read_latency_jitter != 0)
    harness.fail("read latency " + std::to_string(memory.read_latency) + " with jitter " +
                 std::to_string(memory.read_latency_jitter) + ", the targets need " +
                 std::to_string(kTargetReadLatency) + " cycles");
}

// Clk edges after a point in time, up to the edge that ends the given cycle
uint64_t clk_edges_after(uint64_t time, uint64_t cycle) { return cycle + 1 - time / kClockPeriod; }

// CACHE WINDOW
// The directory holds CACHE_ROWS rows of each 16-texel column, so a pixel's quads fit when its
// top and bottom channels lie at most CACHE_ROWS - 2 rows apart. At 32 rows the offset fields,
// which put R and B at most 4,095/256 texels apart, are the tighter limit.
constexpr int32_t kFieldSpread = 2047 + 2048;
constexpr int32_t kEnvelopeSpread =
    std::min<int32_t>(256 * (int32_t(kCacheRows) - 2), kFieldSpread);

// G a sub-texel shift from the identity, R above and B below it at the widest spread that fits,
// and R and B swinging 300/256 texel either way from one mesh column to the next
std::vector<LdcMeshPoint> envelope_mesh(const LdcConfig& config) {
  std::vector<LdcMeshPoint> mesh = ldc_mesh_identity(config);
  const unsigned columns = ldc_mesh_columns(config);
  for (size_t k = 0; k < mesh.size(); ++k) {
    const int32_t swing = (k % columns) % 2 ? 300 : -300;
    mesh[k].gx += 0x50;
    mesh[k].gy += 0xa0;
    mesh[k].rx = swing;
    mesh[k].ry = -(kEnvelopeSpread / 2);
    mesh[k].bx = -swing;
    mesh[k].by = kEnvelopeSpread - kEnvelopeSpread / 2;
  }
  return mesh;
}

// Rows of every inside channel of every pixel, from the mesh as written. Fails unless each
// pixel with R and B inside spreads exactly the envelope and no pixel spans more rows than
// the cache holds.
void check_envelope_stimulus(Harness& harness, const LdcConfig& config,
                             const std::vector<LdcMeshPoint>& mesh) {
  const unsigned log2 = ldc_grid_log2(config);
  const unsigned spacing = 1u << log2;
  const unsigned columns = ldc_mesh_columns(config);
  uint64_t at_edge = 0;
  unsigned widest = 0;
  for (unsigned y = 0; y < config.out_height; ++y) {
    for (unsigned x = 0; x < config.out_width; ++x) {
      const unsigned i = x >> log2, j = y >> log2;
      const LdcMeshPoint* corner[4] = {&mesh[size_t(j) * columns + i],
                                       &mesh[size_t(j) * columns + i + 1],
                                       &mesh[size_t(j + 1) * columns + i],
                                       &mesh[size_t(j + 1) * columns + i + 1]};
      auto field = [&](int32_t LdcMeshPoint::*member) {
        return ldc_interpolate(log2, corner[0]->*member, corner[1]->*member, corner[2]->*member,
                               corner[3]->*member, x & (spacing - 1), y & (spacing - 1));
      };
      const int32_t gx = field(&LdcMeshPoint::gx), gy = field(&LdcMeshPoint::gy);
      const int32_t u[3] = {gx + field(&LdcMeshPoint::rx), gx, gx + field(&LdcMeshPoint::bx)};
      const int32_t v[3] = {gy + field(&LdcMeshPoint::ry), gy, gy + field(&LdcMeshPoint::by)};

      int32_t top = INT32_MAX, bottom = INT32_MIN;
      bool inside[3];
      for (unsigned c = 0; c < 3; ++c) {
        inside[c] = ldc_inside(config, u[c], v[c]);
        if (!inside[c]) continue;
        const int32_t row = v[c] >> 8;
        top = std::min(top, row);
        bottom = std::max(bottom, std::min(row + 1, int32_t(config.src_height) - 1));
      }
      if (top > bottom) continue;
      const unsigned rows = unsigned(bottom - top + 1);
      widest = std::max(widest, rows);
      if (rows > kCacheRows)
        harness.fail("stimulus: pixel (" + std::to_string(x) + ", " + std::to_string(y) +
                     ") spans " + std::to_string(rows) + " source rows");
      if (inside[0] && inside[2]) {
        if (v[2] - v[0] != kEnvelopeSpread)
          harness.fail("stimulus: pixel (" + std::to_string(x) + ", " + std::to_string(y) +
                       ") has R and B " + std::to_string(v[2] - v[0]) + "/256 rows apart");
        ++at_edge;
      }
    }
  }
  std::printf("stimulus: R and B %d/256 rows apart in %llu pixels, at most %u rows a pixel\n",
              kEnvelopeSpread, (unsigned long long)at_edge, widest);
  harness.check(at_edge * 10 > 9 * uint64_t(config.out_width) * config.out_height,
                "stimulus: R and B both inside in only " + std::to_string(at_edge) + " pixels");
}

}  // namespace

// THROUGHPUT, SOURCE READS AND FIRST PIXEL
// The target counts pixels written into the output FIFO from the frame's start to the write
// of its last pixel. The stream is always ready on a display clock of the clk period, so it
// takes a pixel per clock and never holds the FIFO back. We time from the display_clk edge
// that samples display_vsync, which comes before the frame starts, to the edge that takes the
// last pixel, which comes after its write, so the stream's figure bounds the FIFO's from
// below. The first pixel's time on the stream bounds its write from above for the same reason.

LDC_TEST(target_throughput, harness) {
  require_target_memory(harness);
  LdcConfig config = target_config();
  load_source(harness, config, ldc_source_ramp(1920, 1080));
  load_mesh(harness, config, ldc_mesh_lens(config));

  uint64_t line_reads = 0, mesh_reads = 0;
  harness.memory.add_burst_observer([&](const AxiBurstRecord& burst) {
    if (burst.write) return;
    if (burst.id == kMeshId)
      ++mesh_reads;
    else
      ++line_reads;
  });
  uint64_t irq_cycle = 0;
  harness.add_monitor([&] {
    if (irq_cycle == 0 && harness.irq()) irq_cycle = harness.cycle();
  });

  commit_set(harness, config);
  harness.apb.write(ATW_LDC_REG_IRQ_ENABLE, ATW_LDC_IRQ_FRAME_DONE);
  enable(harness);

  // Frames of two clk cycles per pixel, so that a slow frame is timed rather than cut
  const uint64_t pixels = uint64_t(config.out_width) * config.out_height;
  const uint64_t phase = seeded_display_phase(harness, kClockPeriod);
  harness.set_display_clock(kClockPeriod, phase);
  Display& display = harness.display;
  display.expect_frame(config.out_width, config.out_height);
  uint64_t frame_cycles = 2 * pixels + 20000;
  run_fast_display(harness, frame_cycles);
  harness.set_watchdog(harness.cycle() + frame_cycles + 5000);
  wait_frames(harness, 1, frame_cycles);

  const CapturedFrame& frame = display.frames()[0];
  const uint64_t vsync = display.arrivals().at(0).time;
  harness.check(display.vsyncs() == 1, "second vsync before the counters were read");
  uint32_t source_bytes = harness.apb.read(ATW_LDC_REG_SOURCE_BYTES);
  uint32_t mesh_bytes = harness.apb.read(ATW_LDC_REG_MESH_BYTES);
  uint32_t done = harness.apb.read(ATW_LDC_REG_FRAMES_DONE);
  uint32_t late = harness.apb.read(ATW_LDC_REG_FRAMES_LATE);

  double span = clk_periods_between(vsync, frame.last_time);
  double rate = double(pixels) / span;
  double first = clk_periods_between(vsync, frame.first_time);
  double ratio = double(line_reads * 64) / double(4 * pixels);
  std::printf("display_clk period %llu ps, phase %llu ps, read latency %u cycles\n",
              (unsigned long long)kClockPeriod, (unsigned long long)phase, kTargetReadLatency);
  std::printf("throughput: %.4f pixels per clk, %llu pixels in %.1f clk cycles from vsync to "
              "the last pixel on the stream\n",
              rate, (unsigned long long)pixels, span);
  if (irq_cycle)
    std::printf("FRAME_DONE interrupt %.1f clk cycles after vsync, %.4f pixels per clk\n",
                clk_periods_between(vsync, irq_cycle * kClockPeriod),
                double(pixels) / clk_periods_between(vsync, irq_cycle * kClockPeriod));
  std::printf("source reads: %llu line bursts, %llu bytes, %.4f times the source frame; "
              "SOURCE_BYTES %u, MESH_BYTES %u for %llu mesh bursts\n",
              (unsigned long long)line_reads, (unsigned long long)(line_reads * 64), ratio,
              source_bytes, mesh_bytes, (unsigned long long)mesh_reads);
  std::printf("first pixel: %.1f clk cycles after vsync on the stream\n", first);

  check_frame(harness, 0, config);
  harness.check(done == 1 && late == 0,
                "FRAMES_DONE " + std::to_string(done) + " and FRAMES_LATE " + std::to_string(late));
  harness.check(irq_cycle != 0, "no FRAME_DONE interrupt");
  harness.check(source_bytes == line_reads * 64,
                "SOURCE_BYTES reads " + std::to_string(source_bytes) + " after " +
                    std::to_string(line_reads) + " line bursts");
  harness.check(mesh_bytes == mesh_reads * 64, "MESH_BYTES reads " + std::to_string(mesh_bytes) +
                                                   " after " + std::to_string(mesh_reads) +
                                                   " mesh bursts");
  char text[128];
  std::snprintf(text, sizeof text, "source reads %.4f times the source frame, above %.2f", ratio,
                kMaxReadRatio);
  harness.check(ratio <= kMaxReadRatio, text);
  std::snprintf(text, sizeof text, "first pixel %.1f clk cycles after vsync, above %.0f", first,
                kMaxFirstPixelCycles);
  harness.check(first <= kMaxFirstPixelCycles, text);
  std::snprintf(text, sizeof text, "throughput %.4f pixels per clk, below %.2f", rate,
                kMinPixelsPerClock);
  harness.check(rate >= kMinPixelsPerClock, text);
}

// 1080P AT 90 HZ
// Two frames of the panel's timing, one pixel taken per display clock in active video. No
// active cycle may find the stream empty, and both frames are checked pixel for pixel.

LDC_TEST(target_panel_1080p90, harness) {
  require_target_memory(harness);
  LdcConfig config = target_config();
  load_source(harness, config, ldc_source_random(1920, 1080, uint32_t(harness.options().seed)));
  load_mesh(harness, config, ldc_mesh_lens(config));
  commit_set(harness, config);
  enable(harness);

  DisplayTimingConfig timing;
  const uint64_t phase = seeded_display_phase(harness, kPanelDisplayPeriod);
  harness.set_display_clock(kPanelDisplayPeriod, phase);
  Display& display = harness.display;
  display.configure(timing);
  display.set_mode(StreamMode::panel);
  display.expect_frame(config.out_width, config.out_height);
  display.start(100);
  std::printf("display_clk period %llu ps, phase %llu ps, %ux%u total, %ux%u active\n",
              (unsigned long long)kPanelDisplayPeriod, (unsigned long long)phase, timing.h_total,
              timing.v_total, timing.h_active, timing.v_active);

  // The second frame ends in the last active line, before the front porch
  uint64_t frame_clk = timing.frame_cycles() * kPanelDisplayPeriod / kClockPeriod;
  uint64_t limit = 2 * frame_clk + 2000;
  harness.set_watchdog(harness.cycle() + limit + 1000);
  wait_frames(harness, 2, limit);

  for (unsigned index = 0; index < 2; ++index) {
    const CapturedFrame& frame = display.frames()[index];
    uint64_t vsync = display.arrivals().at(index).time;
    std::printf("frame %u: first pixel %.0f and last %.0f clk cycles after vsync, %llu "
                "underruns\n",
                index, clk_periods_between(vsync, frame.first_time),
                clk_periods_between(vsync, frame.last_time),
                (unsigned long long)display.underruns().at(index));
  }
  for (unsigned index = 0; index < 2; ++index) {
    harness.check(display.frames()[index].vsyncs == index + 1,
                  "frame " + std::to_string(index) + " not in its own panel frame");
    check_frame(harness, index, config);
    uint64_t underruns = display.underruns().at(index);
    harness.check(underruns == 0, std::to_string(underruns) +
                                      " active-video cycles found the stream empty in frame " +
                                      std::to_string(index));
  }
}

// MESH REQUESTS AFTER A CHANGE
// Three frames: the first set, then a new mesh base, then a new grid spacing at that base.
// Each latency is counted in clk edges from the display_clk edge that samples display_vsync to
// the edge of the first mesh AR, so it includes the vsync crossing (two clk flops after up to
// one clk period of phase) and the three cycles to the frame's start.

LDC_TEST(target_mesh_latency, harness) {
  const uint32_t seed = uint32_t(harness.options().seed);
  LdcConfig first = make_config(128, 64, 128, 64, 16, kTargetSourceBase, kTargetMeshBase);
  LdcConfig second = first;
  second.mesh_base = kChangedMeshBase;
  LdcConfig third = second;
  third.grid_spacing = 32;
  load_source(harness, first, ldc_source_random(128, 64, seed));
  load_mesh(harness, first, ldc_mesh_lens(first));
  load_mesh(harness, second, ldc_mesh_random(second, seed, 4 * 256, 3 * 256));

  struct MeshRead {
    uint64_t cycle;
    uint64_t addr;
  };
  std::vector<MeshRead> mesh_reads;
  harness.memory.add_burst_observer([&](const AxiBurstRecord& burst) {
    if (!burst.write && burst.id == kMeshId) mesh_reads.push_back({burst.cycle, burst.addr});
  });

  commit_set(harness, first);
  enable(harness);
  Display& display = harness.display;
  display.expect_frame(first.out_width, first.out_height);
  uint64_t frame_cycles = generous_frame_cycles(first);
  run_fast_display(harness, frame_cycles);
  uint64_t frame_clk = frame_cycles * kFastDisplayPeriod / kClockPeriod;
  harness.set_watchdog(harness.cycle() + 4 * frame_clk);

  const LdcConfig* sets[] = {&first, &second, &third};
  std::vector<uint64_t> latencies;
  for (unsigned index = 0; index < 3; ++index) {
    const LdcConfig& config = *sets[index];
    harness.wait_for(
        [&] { return display.frames().size() > index && display.frames()[index].complete(); },
        2 * frame_clk, "frame " + std::to_string(index));
    harness.check(display.frames()[index].vsyncs == index + 1,
                  "frame " + std::to_string(index) + " did not start at its own vsync");
    check_frame(harness, index, config);

    // First mesh AR after the vsync, which must read row 0 or 1 of the new set
    uint64_t vsync = display.arrivals().at(index).time;
    auto read = std::find_if(mesh_reads.begin(), mesh_reads.end(), [&](const MeshRead& entry) {
      return (entry.cycle + 1) * kClockPeriod > vsync;
    });
    if (read == mesh_reads.end())
      harness.fail("no mesh read after vsync " + std::to_string(index + 1));
    bool leading = false;
    for (unsigned row = 0; row < 2; ++row)
      for (unsigned burst = 0; burst < ldc_mesh_row_bursts(config); ++burst)
        leading |= read->addr == ldc_mesh_burst_address(config, row, burst);
    harness.check(leading, "first mesh read after vsync " + std::to_string(index + 1) + " at " +
                               hex(read->addr, 10) + " is not in row 0 or 1 of the new set");
    latencies.push_back(clk_edges_after(vsync, read->cycle));
    std::printf("vsync %u: first mesh AR at %s, %llu clk cycles after vsync\n", index + 1,
                hex(read->addr, 10).c_str(), (unsigned long long)latencies.back());

    // The next set, committed before the next vsync. The third reuses the second's mesh base.
    if (index == 2) break;
    if (index == 1) load_mesh(harness, third, ldc_mesh_lens(third));
    commit_set(harness, *sets[index + 1]);
    harness.check(display.vsyncs() == index + 1,
                  "vsync " + std::to_string(index + 2) + " came before the commit completed");
  }

  for (unsigned index = 0; index < latencies.size(); ++index)
    harness.check(latencies[index] <= kMaxMeshLatency,
                  "first mesh AR " + std::to_string(latencies[index]) +
                      " clk cycles after vsync " + std::to_string(index + 1) + ", above " +
                      std::to_string(kMaxMeshLatency));
}

// THROUGHPUT AT THE EDGE OF THE CACHE WINDOW
// A 1920x1080 frame whose R and B lie the largest vertical distance apart at which a pixel's
// rows still fit the directory, measured as target_throughput measures it. Inside the window
// no line is evicted while a pixel still needs it, so each source line is read once.

LDC_TEST(envelope_throughput, harness) {
  require_target_memory(harness);
  LdcConfig config = target_config();
  const std::vector<LdcMeshPoint> mesh = envelope_mesh(config);
  check_envelope_stimulus(harness, config, mesh);
  load_source(harness, config, ldc_source_random(1920, 1080, uint32_t(harness.options().seed)));
  load_mesh(harness, config, mesh);

  std::map<uint64_t, unsigned> line_reads;
  uint64_t reads = 0;
  harness.memory.add_burst_observer([&](const AxiBurstRecord& burst) {
    if (burst.write || burst.id == kMeshId) return;
    ++line_reads[burst.addr];
    ++reads;
  });

  commit_set(harness, config);
  enable(harness);
  const uint64_t pixels = uint64_t(config.out_width) * config.out_height;
  const uint64_t phase = seeded_display_phase(harness, kClockPeriod);
  harness.set_display_clock(kClockPeriod, phase);
  Display& display = harness.display;
  display.expect_frame(config.out_width, config.out_height);
  const uint64_t frame_cycles = 2 * pixels + 20000;
  run_fast_display(harness, frame_cycles);
  harness.set_watchdog(harness.cycle() + frame_cycles + 5000);
  wait_frames(harness, 1, frame_cycles);
  harness.check(display.frames()[0].vsyncs == 1, "frame did not start at the first vsync");

  const CapturedFrame& frame = display.frames()[0];
  const uint64_t vsync = display.arrivals().at(0).time;
  const double span = clk_periods_between(vsync, frame.last_time);
  const double rate = double(pixels) / span;
  std::printf("display_clk period %llu ps, phase %llu ps, read latency %u cycles\n",
              (unsigned long long)kClockPeriod, (unsigned long long)phase, kTargetReadLatency);
  std::printf("throughput: %.4f pixels per clk, %llu pixels in %.1f clk cycles from vsync to "
              "the last pixel on the stream\n",
              rate, (unsigned long long)pixels, span);
  std::printf("source reads: %llu line bursts of %zu lines, %.4f times the source frame\n",
              (unsigned long long)reads, line_reads.size(),
              double(reads * 64) / double(4 * pixels));

  check_frame(harness, 0, config);
  const std::set<uint64_t> needed = ldc_source_lines(config, harness.model_memory());
  for (const auto& line : line_reads) {
    harness.check(needed.count(line.first) == 1,
                  "source line " + hex(line.first, 10) + " read but not needed by the frame");
    harness.check(line.second == 1, "source line " + hex(line.first, 10) + " read " +
                                        std::to_string(line.second) + " times");
  }
  harness.check(line_reads.size() == needed.size(),
                std::to_string(needed.size() - line_reads.size()) +
                    " source lines needed but never read");
  char text[128];
  std::snprintf(text, sizeof text, "throughput %.4f pixels per clk, below %.2f", rate,
                kMinPixelsPerClock);
  harness.check(rate >= kMinPixelsPerClock, text);
}
