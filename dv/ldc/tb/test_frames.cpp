#include <cstdio>
#include <filesystem>
#include <set>
#include <string>
#include <vector>

#include "harness.h"
#include "ldc_case.h"
#include "ldc_mesh.h"
#include "ldc_model.h"
#include "scenario.h"

namespace {

// Buffers above 4 GB, so the high halves of the base registers matter
constexpr uint64_t kHigh = kAxiAddrWidth > 38 ? 0x20'0000'0000ull : 0;
constexpr uint64_t kSourceBase = kHigh + 0x0123'4000;
constexpr uint64_t kMeshBase = kHigh + 0x4000'1000;
constexpr uint64_t kSecondSourceBase = kHigh + 0x2000'0000;
constexpr uint64_t kSecondMeshBase = kHigh + 0x4800'0000;

// Every AR of the frame, by kind
struct Traffic {
  std::set<uint64_t> lines;
  std::set<uint64_t> mesh_bursts;
  uint64_t line_reads = 0;
  uint64_t mesh_reads = 0;
};

void record_traffic(Harness& harness, Traffic& traffic) {
  harness.memory.add_burst_observer([&traffic](const AxiBurstRecord& burst) {
    if (burst.write) return;
    if (burst.id == kMeshId) {
      traffic.mesh_bursts.insert(burst.addr);
      ++traffic.mesh_reads;
    } else {
      traffic.lines.insert(burst.addr);
      ++traffic.line_reads;
    }
  });
}

// The block reads exactly the lines and mesh bursts that the model says the frame needs
void check_traffic(Harness& harness, const LdcConfig& config, const Traffic& traffic) {
  auto compare = [&](const std::set<uint64_t>& expected, const std::set<uint64_t>& seen,
                     const char* what) {
    for (uint64_t addr : seen)
      if (!expected.count(addr)) harness.fail(std::string(what) + " " + hex(addr, 10) +
                                              " read but not needed by the frame");
    for (uint64_t addr : expected)
      if (!seen.count(addr))
        harness.fail(std::string(what) + " " + hex(addr, 10) + " needed but never read");
  };
  compare(ldc_mesh_bursts(config), traffic.mesh_bursts, "mesh burst");
  compare(ldc_source_lines(config, harness.model_memory()), traffic.lines, "source line");
}

void report(const Harness& harness, unsigned index, const Traffic* traffic) {
  const CapturedFrame& frame = harness.display.frames().at(index);
  const auto& vsyncs = harness.display.vsync_times();
  uint64_t vsync = frame.vsyncs ? vsyncs.at(frame.vsyncs - 1) : 0;
  std::printf("frame %u: %ux%u, first pixel %llu cycles and last %llu cycles after vsync\n",
              index, frame.width, frame.height,
              (unsigned long long)((frame.first_time - vsync) / kClockPeriod),
              (unsigned long long)((frame.last_time - vsync) / kClockPeriod));
  if (traffic)
    std::printf("reads: %llu line bursts (%zu lines), %llu mesh bursts\n",
                (unsigned long long)traffic->line_reads, traffic->lines.size(),
                (unsigned long long)traffic->mesh_reads);
}

// One frame under one set, the stream always ready and faster than the block
void run_frame(Harness& harness, const LdcConfig& config, const std::vector<uint32_t>& texels,
               const std::vector<LdcMeshPoint>& mesh, unsigned cycles_per_pixel = 2) {
  load_source(harness, config, texels);
  load_mesh(harness, config, mesh);
  Traffic traffic;
  record_traffic(harness, traffic);

  commit_set(harness, config);
  enable(harness);
  harness.display.expect_frame(config.out_width, config.out_height);
  uint64_t frame_cycles = generous_frame_cycles(config, cycles_per_pixel);
  run_fast_display(harness, frame_cycles);

  // Two frame times, so that a frame starting one vsync late is still checked pixel by pixel
  // before its start is
  uint64_t limit = 2 * frame_cycles * kFastDisplayPeriod / kClockPeriod;
  harness.set_watchdog(harness.cycle() + limit + 1000);
  wait_frames(harness, 1, limit);
  report(harness, 0, &traffic);
  check_frame(harness, 0, config);
  check_traffic(harness, config, traffic);
  uint64_t vsyncs = harness.display.frames()[0].vsyncs;
  harness.check(vsyncs == 1, "frame began after vsync " + std::to_string(vsyncs) +
                                 ", not after the first vsync since the commit");
}

LdcConfig lens_config(unsigned width, unsigned height, unsigned spacing) {
  return make_config(width, height, width, height, spacing, kSourceBase, kMeshBase);
}

}  // namespace

// SMALL FRAME

LDC_TEST(smoke, harness) {
  uint32_t id = harness.apb.read(ATW_LDC_REG_ID);
  harness.check(id == ATW_LDC_ID_VALUE, "ID reads " + hex(id));

  LdcConfig config = make_config(64, 48, 64, 48, 16, kSourceBase, kMeshBase);
  run_frame(harness, config, ldc_source_random(64, 48, uint32_t(harness.options().seed)),
            ldc_mesh_identity(config));
}

// IDENTITY AT FULL SIZE
// The identity mesh puts every channel on a texel, so the output is the source itself.

LDC_TEST(identity_1080, harness) {
  LdcConfig config = lens_config(1920, 1080, 16);
  std::vector<uint32_t> texels = ldc_source_random(1920, 1080, uint32_t(harness.options().seed));
  run_frame(harness, config, texels, ldc_mesh_identity(config));

  const CapturedFrame& frame = harness.display.frames().at(0);
  std::vector<LdcPixel> model = ldc_frame(config, harness.model_memory());
  for (size_t i = 0; i < texels.size(); ++i) {
    uint32_t source = texels[i] & 0xffffff;
    if (model[i].rgb != source)
      harness.fail("model differs from the source at pixel " + std::to_string(i));
    if (frame.rgb[i] != source)
      harness.fail("output differs from the source at pixel " + std::to_string(i));
  }
}

// TARGET LENS PROFILE
// The frame and its inputs go to the case folder for the SciPy comparison.

LDC_TEST(lens_profile, harness) {
  LdcConfig config = lens_config(1920, 1080, 16);
  run_frame(harness, config, ldc_source_ramp(1920, 1080), ldc_mesh_lens(config));

  std::string folder = harness.plusarg("case");
  if (!folder.empty()) {
    std::filesystem::create_directories(folder);
    ldc_write_case(folder, config, harness.model_memory(), harness.display.frames().at(0).rgb);
  }
}

// GRID SPACINGS

static void run_grid(Harness& harness, unsigned spacing) {
  LdcConfig config = lens_config(480, 270, spacing);
  run_frame(harness, config, ldc_source_random(480, 270, uint32_t(harness.options().seed)),
            ldc_mesh_lens(config));
}

LDC_TEST(grid_16, harness) { run_grid(harness, 16); }
LDC_TEST(grid_32, harness) { run_grid(harness, 32); }
LDC_TEST(grid_64, harness) { run_grid(harness, 64); }

// OUTPUT SIZE OFF THE GRID
// Neither dimension is a multiple of 64, and both pitches are padded.

LDC_TEST(odd_size, harness) {
  LdcConfig config = make_config(1000, 563, 1000, 563, 64, kSourceBase, kMeshBase, 192);
  run_frame(harness, config, ldc_source_random(1000, 563, uint32_t(harness.options().seed)),
            ldc_mesh_lens(config));
}

// SOURCE EDGES
// Coordinates on, just inside and just outside every edge, and far beyond. The source width
// leaves its last line partly used.

LDC_TEST(edges, harness) {
  LdcConfig config = make_config(100, 70, 128, 96, 16, kSourceBase, kMeshBase);
  run_frame(harness, config, ldc_source_random(100, 70, uint32_t(harness.options().seed)),
            ldc_mesh_edges(config));
}

// SPLIT ENTRIES
// R sits 8 rows above G and B almost 8 below, in the same column, so R's top row and B's
// bottom row are 16 rows apart and fall in one directory slot with different tags. Every
// pixel is split and its entries evict each other's lines, so the frame is small and slow.

static std::vector<LdcMeshPoint> split_mesh(const LdcConfig& config) {
  std::vector<LdcMeshPoint> mesh = ldc_mesh_identity(config);
  for (size_t k = 0; k < mesh.size(); ++k) {
    mesh[k].gx += 128 + 2048;
    mesh[k].gy += 64 + 2048;
    mesh[k].rx = (k % 2) ? 300 : -300;
    mesh[k].ry = -2048;
    mesh[k].bx = (k % 2) ? -300 : 300;
    mesh[k].by = 2047;
  }
  return mesh;
}

LDC_TEST(split_offsets, harness) {
  LdcConfig config = make_config(128, 72, 96, 48, 16, kSourceBase, kMeshBase);
  run_frame(harness, config, ldc_source_random(128, 72, uint32_t(harness.options().seed)),
            split_mesh(config), 200);
}

// STREAM BACK-PRESSURE

LDC_TEST(backpressure, harness) {
  LdcConfig config = lens_config(320, 180, 16);
  load_source(harness, config, ldc_source_random(320, 180, uint32_t(harness.options().seed)));
  load_mesh(harness, config, ldc_mesh_lens(config));
  commit_set(harness, config);
  enable(harness);

  // TREADY is high in one cycle of three on average, so the stream paces the block
  harness.display.expect_frame(config.out_width, config.out_height);
  uint64_t frame_cycles = 4 * generous_frame_cycles(config);
  harness.display.set_frame_cycles(frame_cycles);
  harness.display.set_mode(StreamMode::random_ready, 0.35);
  harness.display.start(200);

  uint64_t limit = frame_cycles * kFastDisplayPeriod / kClockPeriod + 2000;
  harness.set_watchdog(harness.cycle() + limit + 1000);
  wait_frames(harness, 1, limit);
  report(harness, 0, nullptr);
  check_frame(harness, 0, config);
}

// TREADY LOW FOR LINES
// TREADY is held low for one, three and twenty times a 1080p line (2,200 display cycles): from
// the first vsync, inside a line, with a TLAST beat presented, at the start of a line and late
// in the frame. Between the holds it is random.

LDC_TEST(backpressure_line, harness) {
  LdcConfig config = lens_config(320, 180, 16);
  load_source(harness, config, ldc_source_random(320, 180, uint32_t(harness.options().seed)));
  load_mesh(harness, config, ldc_mesh_lens(config));
  Traffic traffic;
  record_traffic(harness, traffic);
  commit_set(harness, config);
  enable(harness);

  const uint64_t line = DisplayTimingConfig().h_total;
  const uint64_t width = config.out_width;
  struct HoldPoint {
    uint64_t beats;
    uint64_t cycles;
    uint64_t vsync;
  };
  const HoldPoint points[] = {
      {0, 3 * line, 1},
      {5 * width + 160, line, 0},
      {10 * width - 1, line, 0},
      {20 * width, 3 * line, 0},
      {120 * width + 77, 20 * line, 0},
  };
  Display& display = harness.display;
  uint64_t held = 0;
  for (const auto& point : points) {
    display.hold_ready(point.beats, point.cycles, point.vsync);
    held += point.cycles;
  }

  display.expect_frame(config.out_width, config.out_height);
  uint64_t frame_cycles = paced_frame_cycles(config, kFastDisplayPeriod, 0.5) + held;
  display.set_frame_cycles(frame_cycles);
  display.set_mode(StreamMode::random_ready, 0.5);
  display.start(200);

  uint64_t limit = frame_cycles * kFastDisplayPeriod / kClockPeriod + 2000;
  harness.set_watchdog(harness.cycle() + limit + 1000);
  wait_frames(harness, 1, limit);
  report(harness, 0, &traffic);
  check_frame(harness, 0, config);
  check_traffic(harness, config, traffic);
  harness.check(display.frames()[0].vsyncs == 1, "frame did not start at the first vsync");

  // Each hold must have found a pixel waiting, or it tested nothing
  for (size_t i = 0; i < display.holds().size(); ++i) {
    const ReadyHold& hold = display.holds()[i];
    std::printf("hold %zu: %llu cycles after %llu beats, TVALID high in %llu of them\n", i,
                (unsigned long long)hold.cycles, (unsigned long long)hold.after_beats,
                (unsigned long long)hold.valid_cycles);
    harness.check(hold.done, "hold " + std::to_string(i) + " did not end within the frame");
    harness.check(hold.valid_at_end,
                  "TVALID low at the end of hold " + std::to_string(i) + ", so it held nothing");
  }
  uint32_t late = harness.apb.read(ATW_LDC_REG_FRAMES_LATE);
  uint32_t done = harness.apb.read(ATW_LDC_REG_FRAMES_DONE);
  harness.check(late == 0 && done == 1,
                "FRAMES_LATE " + std::to_string(late) + " and FRAMES_DONE " + std::to_string(done));
}

// TREADY LOW ACROSS VSYNC
// TREADY goes low after 20,000 pixels and stays low until 10,000 display cycles after the
// second vsync, so the frame is not done when that vsync comes and must be cut. The beat
// presented at the vsync completes when TREADY returns, the rest of the cut frame is
// discarded, and the next frame follows whole from its TUSER.

LDC_TEST(backpressure_vsync, harness) {
  LdcConfig config = lens_config(320, 180, 16);
  load_source(harness, config, ldc_source_random(320, 180, uint32_t(harness.options().seed)));
  load_mesh(harness, config, ldc_mesh_lens(config));
  commit_set(harness, config);
  enable(harness);

  const uint64_t held_beats = 20000;
  Display& display = harness.display;
  display.hold_ready(held_beats, 10000, 2);
  display.expect_frame(config.out_width, config.out_height);
  uint64_t frame_cycles = paced_frame_cycles(config, kFastDisplayPeriod, 0.7);
  display.set_frame_cycles(frame_cycles);
  display.set_mode(StreamMode::random_ready, 0.7);
  display.start(200);
  uint64_t frame_clk = frame_cycles * kFastDisplayPeriod / kClockPeriod;
  harness.set_watchdog(harness.cycle() + 3 * frame_clk);

  // Stream stalled with a pixel presented when the block sees the second vsync
  harness.wait_for([&] { return display.arrivals().size() >= 2; }, 2 * frame_clk,
                   "the second vsync");
  const VsyncArrival arrival = display.arrivals()[1];
  harness.check(arrival.beats == held_beats && arrival.tvalid && !arrival.tready,
                "at the second vsync " + std::to_string(arrival.beats) +
                    " beats were taken, TVALID " + std::to_string(arrival.tvalid) +
                    " and TREADY " + std::to_string(arrival.tready) +
                    ", so the test did not reach its case");

  // The cut is counted and reported while TREADY is still held
  uint32_t late = 0;
  while (display.holding() && late == 0) late = harness.apb.read(ATW_LDC_REG_FRAMES_LATE);
  harness.check(late == 1, "FRAMES_LATE reads " + std::to_string(late) +
                               " at the end of the hold after the second vsync");
  uint32_t last = harness.apb.read(ATW_LDC_REG_LAST_FRAME);
  harness.check(last == (ATW_LDC_LAST_FRAME_VALID_MASK | ATW_LDC_LAST_FRAME_LATE_MASK),
                "LAST_FRAME reads " + hex(last) + " after the cut");
  uint32_t raw = harness.apb.read(ATW_LDC_REG_IRQ_RAW);
  harness.check(raw & ATW_LDC_IRQ_LATE_FRAME, "IRQ_RAW reads " + hex(raw) + " after the cut");
  harness.check(display.holding(), "TREADY returned before the cut was read");

  harness.wait_for([&] { return display.frames().size() >= 2 && display.frames()[1].complete(); },
                   2 * frame_clk, "the frame after the cut");
  report(harness, 1, nullptr);
  const CapturedFrame& cut = display.frames()[0];
  std::printf("cut frame: %zu of %u pixels\n", cut.rgb.size(),
              config.out_width * config.out_height);
  harness.check(cut.rgb.size() == held_beats + 1,
                "cut frame has " + std::to_string(cut.rgb.size()) + " pixels, expected " +
                    std::to_string(held_beats + 1) + " (the beat presented at vsync, then none)");
  check_partial_frame(harness, 0, config);
  harness.check(display.frames()[1].vsyncs == 2, "frame after the cut did not start at vsync 2");
  check_frame(harness, 1, config);

  late = harness.apb.read(ATW_LDC_REG_FRAMES_LATE);
  uint32_t done = harness.apb.read(ATW_LDC_REG_FRAMES_DONE);
  last = harness.apb.read(ATW_LDC_REG_LAST_FRAME);
  harness.check(late == 1 && done == 1,
                "FRAMES_LATE " + std::to_string(late) + " and FRAMES_DONE " + std::to_string(done));
  harness.check(last == ATW_LDC_LAST_FRAME_VALID_MASK,
                "LAST_FRAME reads " + hex(last) + " after the frame that followed the cut");
}

// CHANGE OF SET BETWEEN FRAMES
// The second set is committed while the first frame runs. It must wait for the next vsync,
// so the first frame ends under the old set and the second runs under the new one.

LDC_TEST(two_frames, harness) {
  const uint32_t seed = uint32_t(harness.options().seed);
  LdcConfig first = lens_config(320, 240, 16);
  LdcConfig second = make_config(320, 240, 320, 240, 32, kSecondSourceBase, kSecondMeshBase, 128);
  second.error_colour = 0x00ff00;
  load_source(harness, first, ldc_source_random(320, 240, seed));
  load_mesh(harness, first, ldc_mesh_lens(first));
  load_source(harness, second, ldc_source_random(320, 240, seed + 1000));
  load_mesh(harness, second, ldc_mesh_random(second, seed, 6 * 256, 4 * 256));

  commit_set(harness, first);
  enable(harness);
  harness.display.expect_frame(320, 240);
  uint64_t frame_cycles = generous_frame_cycles(first);
  run_fast_display(harness, frame_cycles);

  uint64_t frame_clk = frame_cycles * kFastDisplayPeriod / kClockPeriod;
  harness.set_watchdog(harness.cycle() + 2 * frame_clk + 5000);
  const Display& display = harness.display;
  auto started = [&] {
    return !display.frames().empty() && display.frames()[0].rgb.size() >= 2000;
  };
  harness.wait_for(started, frame_clk, "2000 pixels of the first frame");
  harness.check(display.vsyncs() == 1, "second vsync before the commit");
  commit_set(harness, second);

  wait_frames(harness, 2, 2 * frame_clk + 2000);
  report(harness, 0, nullptr);
  report(harness, 1, nullptr);
  harness.check(harness.display.frames()[1].vsyncs == 2, "second frame did not start at vsync 2");
  uint32_t status = harness.apb.read(ATW_LDC_REG_COMMIT_STATUS);
  harness.check((status & ATW_LDC_COMMIT_STATUS_RESULT_MASK) == ATW_LDC_COMMIT_APPLIED,
                "COMMIT_STATUS reads " + hex(status) + " after the change");
  check_frame(harness, 0, first);
  check_frame(harness, 1, second);
}

// LATE FRAME
// The first frame needs far more than a frame time, so the second vsync cuts it. The pixels it
// sent must still be right, and the next frame runs whole under the set committed meanwhile.

LDC_TEST(late_frame, harness) {
  const uint32_t seed = uint32_t(harness.options().seed);
  LdcConfig slow = make_config(160, 80, 128, 64, 16, kSourceBase, kMeshBase);
  LdcConfig fast = make_config(128, 64, 128, 64, 16, kSecondSourceBase, kSecondMeshBase);
  load_source(harness, slow, ldc_source_random(160, 80, seed));
  load_mesh(harness, slow, split_mesh(slow));
  load_source(harness, fast, ldc_source_random(128, 64, seed + 1000));
  load_mesh(harness, fast, ldc_mesh_lens(fast));

  commit_set(harness, slow);
  enable(harness);
  harness.display.expect_frame(128, 64);
  uint64_t frame_cycles = generous_frame_cycles(slow, 3);
  run_fast_display(harness, frame_cycles);
  uint64_t frame_clk = frame_cycles * kFastDisplayPeriod / kClockPeriod;
  harness.set_watchdog(harness.cycle() + 3 * frame_clk);

  const Display& display = harness.display;
  auto started = [&] {
    return !display.frames().empty() && display.frames()[0].rgb.size() >= 100;
  };
  harness.wait_for(started, frame_clk, "100 pixels of the first frame");
  commit_set(harness, fast);
  harness.wait_for([&] { return display.frames().size() >= 2 && display.frames()[1].complete(); },
                   2 * frame_clk + 2000, "the frame after the cut");

  const CapturedFrame& cut = display.frames()[0];
  harness.check(!cut.complete(), "first frame was not cut, so the test did not run its case");
  check_partial_frame(harness, 0, slow);
  std::printf("cut frame: %zu of %u pixels\n", cut.rgb.size(), slow.out_width * slow.out_height);
  harness.check(display.frames()[1].vsyncs == 2, "frame after the cut did not start at vsync 2");
  check_frame(harness, 1, fast);

  uint32_t late = harness.apb.read(ATW_LDC_REG_FRAMES_LATE);
  uint32_t done = harness.apb.read(ATW_LDC_REG_FRAMES_DONE);
  harness.check(late == 1 && done == 1,
                "FRAMES_LATE " + std::to_string(late) + " and FRAMES_DONE " + std::to_string(done));
}

// PANEL TIMING
// A small panel at 222.75 MHz takes one pixel per display clock in active video. The block
// must keep ahead of it in both frames, so no active cycle may find the stream empty.

LDC_TEST(panel_small, harness) {
  LdcConfig config = lens_config(320, 180, 16);
  load_source(harness, config, ldc_source_random(320, 180, uint32_t(harness.options().seed)));
  load_mesh(harness, config, ldc_mesh_lens(config));
  commit_set(harness, config);
  enable(harness);

  DisplayTimingConfig timing;
  timing.h_total = 400;
  timing.v_total = 200;
  timing.h_active = 320;
  timing.v_active = 180;
  timing.h_start = 60;
  timing.v_start = 12;
  const uint64_t phase = harness.options().seed * 977 % kPanelDisplayPeriod;
  harness.set_display_clock(kPanelDisplayPeriod, phase);
  harness.display.configure(timing);
  harness.display.set_mode(StreamMode::panel);
  harness.display.expect_frame(320, 180);
  harness.display.start(100);

  uint64_t frame_clk = timing.frame_cycles() * kPanelDisplayPeriod / kClockPeriod;
  harness.set_watchdog(harness.cycle() + 3 * frame_clk);
  wait_frames(harness, 2, 3 * frame_clk);
  report(harness, 0, nullptr);
  report(harness, 1, nullptr);
  for (unsigned frame = 0; frame < 2; ++frame) {
    uint64_t underruns = harness.display.underruns().at(frame);
    harness.check(underruns == 0, std::to_string(underruns) + " underruns in frame " +
                                      std::to_string(frame));
    harness.check(harness.display.frames()[frame].vsyncs == frame + 1,
                  "frame " + std::to_string(frame) + " not in its own panel frame");
    check_frame(harness, frame, config);
  }
}

// DISPLAY CLOCK AGAINST CLK
// One frame with random TREADY on a display clock slower than clk, equal to it at a phase
// drawn from the seed, and faster. The low ready chance keeps the output FIFO full and the
// high one runs it empty.

static void run_clock(Harness& harness, uint64_t period, double ready_chance) {
  LdcConfig config = lens_config(256, 144, 16);
  load_source(harness, config, ldc_source_random(256, 144, uint32_t(harness.options().seed)));
  load_mesh(harness, config, ldc_mesh_lens(config));
  Traffic traffic;
  record_traffic(harness, traffic);
  commit_set(harness, config);
  enable(harness);

  uint64_t phase = seeded_display_phase(harness, period);
  harness.set_display_clock(period, phase);
  std::printf("display_clk period %llu ps, phase %llu ps, TREADY chance %.2f\n",
              (unsigned long long)period, (unsigned long long)phase, ready_chance);
  Display& display = harness.display;
  display.expect_frame(config.out_width, config.out_height);
  uint64_t frame_cycles = paced_frame_cycles(config, period, ready_chance);
  display.set_frame_cycles(frame_cycles);
  display.set_mode(StreamMode::random_ready, ready_chance);
  display.start(200);

  uint64_t limit = frame_cycles * period / kClockPeriod + 2000;
  harness.set_watchdog(harness.cycle() + limit + 1000);
  wait_frames(harness, 1, limit);
  report(harness, 0, &traffic);
  check_frame(harness, 0, config);
  check_traffic(harness, config, traffic);
  harness.check(display.frames()[0].vsyncs == 1, "frame did not start at the first vsync");
}

LDC_TEST(clock_slow, harness) { run_clock(harness, kPanelDisplayPeriod, 0.5); }
LDC_TEST(clock_equal, harness) { run_clock(harness, kClockPeriod, 0.8); }
LDC_TEST(clock_fast, harness) { run_clock(harness, 2000, 0.9); }  // 500 MHz
