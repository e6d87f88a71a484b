#include "scenario.h"

#include <algorithm>
#include <cstdio>
#include <random>

std::string hex(uint64_t value, unsigned digits) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%0*llx", int(digits), (unsigned long long)value);
  return text;
}

// SET-UP

LdcConfig make_config(unsigned src_width, unsigned src_height, unsigned out_width,
                      unsigned out_height, unsigned spacing, uint64_t src_base,
                      uint64_t mesh_base, unsigned pitch_padding) {
  LdcConfig config;
  config.src_base = src_base;
  config.src_width = src_width;
  config.src_height = src_height;
  config.src_pitch = 64 * ((src_width + 15) / 16) + pitch_padding;
  config.out_width = out_width;
  config.out_height = out_height;
  config.grid_spacing = spacing;
  config.mesh_base = mesh_base;
  config.mesh_pitch = 64 * ldc_mesh_row_bursts(config) + pitch_padding;
  config.error_colour = 0xff00ff;
  return config;
}

void load_source(Harness& harness, const LdcConfig& config, const std::vector<uint32_t>& texels) {
  AxiMemory& memory = harness.memory;
  ldc_write_source(config, texels,
                   [&memory](uint64_t addr, uint8_t value) { memory.write(addr, &value, 1); });
  memory.add_region("source", config.src_base, uint64_t(config.src_pitch) * config.src_height,
                    true, false);
}

void load_mesh(Harness& harness, const LdcConfig& config, const std::vector<LdcMeshPoint>& points) {
  AxiMemory& memory = harness.memory;
  ldc_write_mesh(config, points,
                 [&memory](uint64_t addr, uint8_t value) { memory.write(addr, &value, 1); });
  memory.add_region("mesh", config.mesh_base, uint64_t(config.mesh_pitch) * ldc_mesh_rows(config),
                    true, false);
}

uint32_t read_register(Harness& harness, uint32_t addr) {
  bool slverr = false;
  uint32_t value = harness.apb.read(addr, &slverr);
  harness.check(!slverr, "PSLVERR on a read of " + hex(addr, 3));
  return value;
}

void write_register(Harness& harness, uint32_t addr, uint32_t value, uint32_t strobe) {
  bool slverr = false;
  harness.apb.write(addr, value, strobe, &slverr);
  harness.check(!slverr, "PSLVERR on a write to " + hex(addr, 3));
}

void expect_register(Harness& harness, uint32_t addr, uint32_t expected, const std::string& name) {
  uint32_t value = read_register(harness, addr);
  harness.check(value == expected, name + " reads " + hex(value) + ", expected " + hex(expected));
}

void write_shadow(Harness& harness, const LdcConfig& config) {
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
  for (const auto& write : writes) {
    write_register(harness, write.first, write.second);
    uint32_t readback = read_register(harness, write.first);
    harness.check(readback == write.second, "register " + hex(write.first, 3) + " reads " +
                                                 hex(readback) + " after writing " +
                                                 hex(write.second));
  }
}

void commit_set(Harness& harness, const LdcConfig& config) {
  unsigned rule = ldc_validate(config, kAxiAddrWidth);
  if (rule != 0) harness.fail("test set breaks validation rule " + std::to_string(rule));
  write_shadow(harness, config);

  ApbDriver& apb = harness.apb;
  bool slverr = false;
  apb.write(ATW_LDC_REG_COMMIT, 1, 0xf, &slverr);
  harness.check(!slverr, "PSLVERR on COMMIT");
  uint32_t status = apb.read(ATW_LDC_REG_COMMIT_STATUS);
  harness.check((status & ATW_LDC_COMMIT_STATUS_RESULT_MASK) == ATW_LDC_COMMIT_PENDING &&
                    (status & ATW_LDC_COMMIT_STATUS_RULE_MASK) == 0,
                "COMMIT_STATUS reads " + hex(status) + " after a valid commit");
}

void enable(Harness& harness) {
  bool slverr = false;
  harness.apb.write(ATW_LDC_REG_CTRL, 1, 0xf, &slverr);
  harness.check(!slverr, "PSLVERR on CTRL");
}

void run_fast_display(Harness& harness, uint64_t frame_cycles, uint64_t first_vsync) {
  harness.display.set_frame_cycles(frame_cycles);
  harness.display.set_mode(StreamMode::always_ready);
  harness.display.start(first_vsync);
}

uint64_t generous_frame_cycles(const LdcConfig& config, unsigned cycles_per_pixel) {
  uint64_t pixels = uint64_t(config.out_width) * config.out_height;
  uint64_t clk_cycles = cycles_per_pixel * pixels + 20000;
  return clk_cycles * kClockPeriod / kFastDisplayPeriod + 1;
}

uint64_t paced_frame_cycles(const LdcConfig& config, uint64_t display_period, double ready_chance) {
  uint64_t pixels = uint64_t(config.out_width) * config.out_height;
  uint64_t stream = uint64_t(1.5 * double(pixels) / ready_chance);
  uint64_t block = 2 * pixels * kClockPeriod / display_period;
  uint64_t start = 20000 * kClockPeriod / display_period;
  return std::max(stream, block) + start;
}

uint64_t seeded_display_phase(const Harness& harness, uint64_t period) {
  std::mt19937_64 random(harness.options().seed * 0x9e3779b97f4a7c15ull + period);
  return uint64_t(harness.plusarg_int("display_phase", (long long)(random() % period))) % period;
}

// RESULTS

void wait_frames(Harness& harness, unsigned count, uint64_t limit) {
  const Display& display = harness.display;
  auto cut = [&]() -> std::string {
    const auto& frames = display.frames();
    for (size_t i = 0; i + 1 < frames.size(); ++i) {
      if (frames[i].complete()) continue;
      return "frame " + std::to_string(i) + " cut after " + std::to_string(frames[i].rgb.size()) +
             " of " + std::to_string(uint64_t(frames[i].width) * frames[i].height) + " pixels";
    }
    return "";
  };
  // A stream that stops inside a frame fails early rather than at the limit
  const uint64_t stall_cycles = 400000;
  uint64_t beats = display.beats(), last_beat = harness.cycle();
  auto stalled = [&] {
    const auto& frames = display.frames();
    if (display.beats() != beats || frames.empty() || frames.back().complete()) {
      beats = display.beats();
      last_beat = harness.cycle();
    }
    return harness.cycle() - last_beat > stall_cycles;
  };
  bool done = harness.run_until(
      [&] { return display.complete_frames() >= count || !cut().empty() || stalled(); }, limit);
  std::string reason = cut();
  if (!reason.empty()) harness.fail(reason);
  if (stalled())
    harness.fail("stream stalled for " + std::to_string(stall_cycles) + " cycles after " +
                 std::to_string(display.frames().back().rgb.size()) + " pixels of frame " +
                 std::to_string(display.frames().size() - 1));
  if (!done) {
    const auto& frames = display.frames();
    std::string seen = frames.empty() ? "no pixel"
                                      : std::to_string(frames.back().rgb.size()) +
                                            " pixels of frame " + std::to_string(frames.size() - 1);
    const AxiStats& stats = harness.memory.stats();
    harness.fail(std::to_string(count) + " frames not complete within " + std::to_string(limit) +
                 " cycles (" + seen + ", " + std::to_string(stats.read_bursts) + " reads, " +
                 std::to_string(stats.reads_outstanding) + " outstanding)");
  }
}

void check_frame(Harness& harness, unsigned index, const LdcConfig& config) {
  const auto& frames = harness.display.frames();
  if (index >= frames.size()) harness.fail("frame " + std::to_string(index) + " not captured");
  const CapturedFrame& frame = frames[index];
  if (frame.width != config.out_width || frame.height != config.out_height)
    harness.fail("frame " + std::to_string(index) + " captured with the wrong size");
  if (!frame.complete()) harness.fail("frame " + std::to_string(index) + " is not complete");

  std::vector<LdcPixel> expected = ldc_frame(config, harness.model_memory());
  if (expected.size() != frame.rgb.size()) harness.fail("model frame has the wrong size");

  uint64_t differ = 0, first = 0;
  for (uint64_t i = 0; i < expected.size(); ++i) {
    if ((expected[i].rgb & 0xffffff) == frame.rgb[i]) continue;
    if (differ++ == 0) first = i;
  }
  if (differ == 0) return;
  unsigned x = unsigned(first % frame.width), y = unsigned(first / frame.width);
  LdcCoords coords = ldc_coords(config, harness.model_memory(), x, y);
  char text[256];
  std::snprintf(text, sizeof text,
                "frame %u pixel (%u, %u): expected %06x, seen %06x (G source %d, %d in 1/256; "
                "%llu of %zu pixels differ)",
                index, x, y, expected[first].rgb & 0xffffff, frame.rgb[first], coords.u[1],
                coords.v[1], (unsigned long long)differ, expected.size());
  harness.fail(text);
}

void check_partial_frame(Harness& harness, unsigned index, const LdcConfig& config) {
  const auto& frames = harness.display.frames();
  if (index >= frames.size()) harness.fail("frame " + std::to_string(index) + " not captured");
  const CapturedFrame& frame = frames[index];
  std::vector<LdcPixel> expected = ldc_frame(config, harness.model_memory());
  if (frame.rgb.size() > expected.size())
    harness.fail("frame " + std::to_string(index) + " has more pixels than the model's frame");
  for (size_t i = 0; i < frame.rgb.size(); ++i) {
    if ((expected[i].rgb & 0xffffff) == frame.rgb[i]) continue;
    char text[160];
    std::snprintf(text, sizeof text, "cut frame %u pixel (%zu, %zu): expected %06x, seen %06x",
                  index, i % frame.width, i / frame.width, expected[i].rgb & 0xffffff,
                  frame.rgb[i]);
    harness.fail(text);
  }
}

double clk_periods_between(uint64_t from, uint64_t to) {
  return (double(to) - double(from)) / double(kClockPeriod);
}
