#include <algorithm>
#include <cstdio>
#include <deque>
#include <limits>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vatw_ldc_top.h"
#include "harness.h"
#include "ldc_mesh.h"
#include "ldc_model.h"
#include "scenario.h"

namespace {

// Buffers above 4 GB, so the high halves of the error logs matter
constexpr uint64_t kHigh = kAxiAddrWidth > 38 ? 0x31'0000'0000ull : 0;
constexpr uint64_t kSourceBase = kHigh + 0x0567'8000;
constexpr uint64_t kMeshBase = kHigh + 0x4a00'0c40;
constexpr unsigned kBeats = 64 / kAxiDataBytes;
constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

// ERROR SETS

struct InjectedError {
  uint64_t burst;   // aligned 64-byte address
  uint64_t offset;  // of the error range within the burst
  uint64_t size;
  uint32_t resp;
  bool mesh;
};

struct ErrorSet {
  std::vector<InjectedError> errors;

  std::set<uint64_t> bursts(bool mesh) const {
    std::set<uint64_t> result;
    for (const auto& error : errors)
      if (error.mesh == mesh) result.insert(error.burst);
    return result;
  }
  bool contains(uint64_t burst) const {
    for (const auto& error : errors)
      if (error.burst == burst) return true;
    return false;
  }
};

void apply_errors(Harness& harness, const ErrorSet& set) {
  harness.memory.clear_errors();
  for (const auto& error : set.errors)
    harness.memory.add_error(error.burst + error.offset, error.size, error.resp, true, false);
}

// The memory's bytes with the error set's bursts failing, for a frame checked after the
// memory's own error ranges have moved on
LdcMemory model_view(const Harness& harness, const ErrorSet& set) {
  LdcMemory view = harness.model_memory();
  auto bursts = std::make_shared<std::set<uint64_t>>();
  for (const auto& error : set.errors) bursts->insert(error.burst);
  view.burst_error = [bursts](uint64_t addr) { return bursts->count(addr & ~uint64_t(63)) != 0; };
  return view;
}

// A partial error covers one beat after the first, so the block must take an error from any
// beat of a burst
InjectedError make_error(uint64_t burst, bool mesh, std::mt19937_64& random, bool decerr,
                         bool partial) {
  InjectedError error{burst, 0, 64, decerr ? uint32_t(AXI_DECERR) : uint32_t(AXI_SLVERR), mesh};
  if (partial && kBeats > 1) {
    error.offset = kAxiDataBytes * (1 + random() % (kBeats - 1));
    error.size = kAxiDataBytes;
  }
  return error;
}

template <typename T>
T pick(const std::vector<T>& items, std::mt19937_64& random) {
  return items.at(random() % items.size());
}

// READ CHANNEL TRACE
// Each burst from its AR to its last R beat, and the cycle irq first rose

struct BurstTrace {
  uint64_t addr;
  bool mesh;
  bool error = false;
  bool done = false;
  uint64_t first_error = kNever;  // cycle of its first SLVERR or DECERR beat
  uint64_t last = kNever;         // cycle of its RLAST beat
};

struct ReadTrace {
  std::vector<BurstTrace> bursts;
  std::map<uint32_t, std::deque<size_t>> open;
  uint64_t first_irq = kNever;

  size_t mark() const { return bursts.size(); }

  uint64_t errors(bool mesh, size_t from) const {
    uint64_t count = 0;
    for (size_t i = from; i < bursts.size(); ++i)
      count += bursts[i].mesh == mesh && bursts[i].error;
    return count;
  }

  uint64_t first_error_cycle(bool mesh, size_t from) const {
    uint64_t first = kNever;
    for (size_t i = from; i < bursts.size(); ++i)
      if (bursts[i].mesh == mesh && bursts[i].error) first = std::min(first, bursts[i].first_error);
    return first;
  }

  // The interface does not say whether a burst is logged at its first failing beat or at its
  // last beat, so either is accepted. A failing burst qualifies when its first error came no
  // later than the end of the first failing burst to complete.
  std::set<uint64_t> first_failures(bool mesh, size_t from) const {
    uint64_t first_end = kNever;
    for (size_t i = from; i < bursts.size(); ++i)
      if (bursts[i].mesh == mesh && bursts[i].error)
        first_end = std::min(first_end, bursts[i].last);
    std::set<uint64_t> result;
    for (size_t i = from; i < bursts.size(); ++i)
      if (bursts[i].mesh == mesh && bursts[i].error && bursts[i].first_error <= first_end)
        result.insert(bursts[i].addr);
    return result;
  }

  bool failed(uint64_t addr) const {
    for (const auto& burst : bursts)
      if (burst.addr == addr && burst.error) return true;
    return false;
  }
};

std::shared_ptr<ReadTrace> trace_reads(Harness& harness) {
  auto trace = std::make_shared<ReadTrace>();
  harness.memory.add_burst_observer([trace](const AxiBurstRecord& burst) {
    if (burst.write) return;
    trace->open[burst.id].push_back(trace->bursts.size());
    trace->bursts.push_back({burst.addr, burst.id == kMeshId});
  });
  Harness* owner = &harness;
  harness.add_monitor([trace, owner] {
    Vatw_ldc_top& top = owner->dut();
    if (owner->in_reset()) return;
    if (top.irq && trace->first_irq == kNever) trace->first_irq = owner->cycle();
    if (!top.m_axi_rvalid || !top.m_axi_rready) return;
    auto& queue = trace->open[top.m_axi_rid];
    if (queue.empty())
      owner->fail("R beat on ID " + std::to_string(unsigned(top.m_axi_rid)) + " with no burst");
    BurstTrace& burst = trace->bursts[queue.front()];
    if (top.m_axi_rresp >= AXI_SLVERR && !burst.error) {
      burst.error = true;
      burst.first_error = owner->cycle();
    }
    if (top.m_axi_rlast) {
      burst.done = true;
      burst.last = owner->cycle();
      queue.pop_front();
    }
  });
  return trace;
}

// ERROR LOGS
// One error log against the first failing burst of its kind since the given trace mark, or
// against an empty log when none failed
void check_log(Harness& harness, const ReadTrace& trace, bool mesh, size_t from) {
  const std::string name = mesh ? "MESH_ERROR" : "READ_ERROR";
  uint32_t low = read_register(harness, mesh ? ATW_LDC_REG_MESH_ERROR_ADDR_LO
                                             : ATW_LDC_REG_READ_ERROR_ADDR_LO);
  uint32_t high = read_register(harness, mesh ? ATW_LDC_REG_MESH_ERROR_ADDR_HI
                                              : ATW_LDC_REG_READ_ERROR_ADDR_HI);
  uint32_t info = read_register(harness, mesh ? ATW_LDC_REG_MESH_ERROR_INFO
                                              : ATW_LDC_REG_READ_ERROR_INFO);
  uint64_t logged = uint64_t(high) << 32 | low;

  std::set<uint64_t> first = trace.first_failures(mesh, from);
  if (first.empty()) {
    harness.check(info == 0 && logged == 0,
                  name + "_INFO reads " + hex(info) + " and its address " + hex(logged, 10) +
                      ", expected 0 with no failing burst since the log was cleared");
    return;
  }
  harness.check(info == ATW_LDC_ERROR_INFO_VALID_MASK,
                name + "_INFO reads " + hex(info) + ", expected VALID alone");
  std::string expected;
  for (uint64_t addr : first) expected += (expected.empty() ? "" : " or ") + hex(addr, 10);
  harness.check(first.count(logged) != 0, name + "_ADDR reads " + hex(logged, 10) +
                                              ", expected the first failing burst " + expected);
  std::printf("%s log %s, %zu bursts could be first\n", name.c_str(), hex(logged, 10).c_str(),
              first.size());
}

void check_counters(Harness& harness, uint64_t line_errors, uint64_t mesh_errors) {
  expect_register(harness, ATW_LDC_REG_READ_ERRORS, uint32_t(line_errors),
                  "READ_ERRORS (line bursts that failed)");
  expect_register(harness, ATW_LDC_REG_MESH_ERRORS, uint32_t(mesh_errors),
                  "MESH_ERRORS (mesh bursts that failed)");
}

void check_last_frame(Harness& harness, bool line_error, bool mesh_error) {
  uint32_t expected = ATW_LDC_LAST_FRAME_VALID_MASK |
                      (line_error ? ATW_LDC_LAST_FRAME_READ_ERROR_MASK : 0) |
                      (mesh_error ? ATW_LDC_LAST_FRAME_MESH_ERROR_MASK : 0);
  expect_register(harness, ATW_LDC_REG_LAST_FRAME, expected, "LAST_FRAME");
}

std::vector<uint32_t> read_counters(Harness& harness) {
  std::vector<uint32_t> values;
  for (unsigned k = 0; k < ATW_LDC_COUNTERS; ++k)
    values.push_back(read_register(harness, ATW_LDC_REG_COUNTER(k)));
  return values;
}

// Clears one counter and checks that it alone went to 0
void clear_counter(Harness& harness, unsigned counter) {
  std::vector<uint32_t> before = read_counters(harness);
  write_register(harness, ATW_LDC_REG_COUNTER_CLEAR, 1u << counter);
  std::vector<uint32_t> after = read_counters(harness);
  for (unsigned k = 0; k < ATW_LDC_COUNTERS; ++k) {
    uint32_t expected = k == counter ? 0 : before[k];
    harness.check(after[k] == expected, "counter " + std::to_string(k) + " reads " +
                                             hex(after[k]) + " after clearing counter " +
                                             std::to_string(counter) + ", expected " +
                                             hex(expected));
  }
}

// FRAMES

LdcConfig error_config(unsigned width, unsigned height, std::mt19937_64& random) {
  LdcConfig config = make_config(width, height, width, height, 16, kSourceBase, kMeshBase);
  config.error_colour = uint32_t(random()) & ATW_LDC_ERROR_COLOUR_MASK;
  return config;
}

// Tests of one frame stop the display at the frame's end, so a long frame time costs nothing
// and leaves room for builds that split many pixels. Tests of several frames simulate every
// frame time whole.
unsigned frame_pace(unsigned frames) { return frames == 1 ? 8 : 2; }

uint64_t frame_clk(const LdcConfig& config, unsigned frames) {
  return generous_frame_cycles(config, frame_pace(frames)) * kFastDisplayPeriod / kClockPeriod;
}

void start_frames(Harness& harness, const LdcConfig& config, unsigned frames) {
  commit_set(harness, config);
  enable(harness);
  harness.display.expect_frame(config.out_width, config.out_height);
  run_fast_display(harness, generous_frame_cycles(config, frame_pace(frames)));
  harness.set_watchdog(harness.cycle() + (frames + 1) * frame_clk(config, frames));
}

// Waits for frame index, which must have started at its own vsync, and for the last read to
// return. The next vsync must still be ahead, since the checks and changes between frames
// rely on it.
void finish_frame(Harness& harness, unsigned index, const LdcConfig& config, unsigned frames) {
  wait_frames(harness, index + 1, 2 * frame_clk(config, frames));
  harness.wait_for([&] { return harness.memory.stats().reads_outstanding == 0; }, 2000,
                   "the end of the frame's reads");
  const CapturedFrame& frame = harness.display.frames().at(index);
  harness.check(frame.vsyncs == index + 1, "frame " + std::to_string(index) +
                                               " began after vsync " +
                                               std::to_string(frame.vsyncs));
}

void before_next_vsync(Harness& harness, unsigned index) {
  harness.check(harness.display.vsyncs() == index + 1,
                "vsync " + std::to_string(index + 2) + " came before the checks of frame " +
                    std::to_string(index) + " were done");
}

// Every pixel of the frame against the model under the error set, and the number of pixels
// the model poisons
uint64_t check_pixels(Harness& harness, unsigned index, const LdcConfig& config,
                      const ErrorSet& set) {
  const CapturedFrame& frame = harness.display.frames().at(index);
  harness.check(frame.complete() && frame.width == config.out_width &&
                    frame.height == config.out_height,
                "frame " + std::to_string(index) + " is not a whole frame of the set");
  std::vector<LdcPixel> expected = ldc_frame(config, model_view(harness, set));

  const uint32_t colour = config.error_colour & ATW_LDC_ERROR_COLOUR_MASK;
  uint64_t poisoned = 0, differ = 0, missed = 0, extra = 0, first = 0;
  for (size_t i = 0; i < expected.size(); ++i) {
    poisoned += expected[i].poisoned;
    if ((expected[i].rgb & 0xffffff) == frame.rgb[i]) continue;
    if (differ++ == 0) first = i;
    if (expected[i].poisoned) ++missed;
    if (!expected[i].poisoned && frame.rgb[i] == colour) ++extra;
  }
  std::printf("frame %u: %llu of %zu pixels poisoned, %zu line and %zu mesh bursts failing\n",
              index, (unsigned long long)poisoned, expected.size(), set.bursts(false).size(),
              set.bursts(true).size());
  if (differ == 0) return poisoned;

  char text[320];
  std::snprintf(text, sizeof text,
                "frame %u pixel (%u, %u): expected %06x (%s), seen %06x; %llu of %zu pixels "
                "differ, %llu poisoned pixels not in the error colour, %llu clean pixels in it",
                index, unsigned(first % frame.width), unsigned(first / frame.width),
                expected[first].rgb & 0xffffff, expected[first].poisoned ? "poisoned" : "clean",
                frame.rgb[first], (unsigned long long)differ, expected.size(),
                (unsigned long long)missed, (unsigned long long)extra);
  harness.fail(text);
}

// Every injected burst of the kind was read and failed
void check_failed(Harness& harness, const ReadTrace& trace, const ErrorSet& set, bool mesh) {
  for (uint64_t addr : set.bursts(mesh))
    harness.check(trace.failed(addr), std::string(mesh ? "mesh burst " : "source line ") +
                                          hex(addr, 10) + " was given an error but never read");
}

// SOURCE LINES
// Lines of one channel's quad by the edge rule, empty for a channel outside

std::set<uint64_t> channel_lines(const LdcConfig& config, const LdcCoords& coords,
                                 unsigned channel) {
  std::set<uint64_t> lines;
  int32_t u = coords.u[channel], v = coords.v[channel];
  if (!ldc_inside(config, u, v)) return lines;
  unsigned x0 = unsigned(u >> 8), y0 = unsigned(v >> 8);
  unsigned x1 = std::min(x0 + 1, config.src_width - 1);
  unsigned y1 = std::min(y0 + 1, config.src_height - 1);
  for (unsigned row : {y0, y1})
    for (unsigned column : {x0 >> 4, x1 >> 4}) lines.insert(ldc_line_address(config, row, column));
  return lines;
}

unsigned line_row(const LdcConfig& config, uint64_t line) {
  return unsigned((line - config.src_base) / config.src_pitch);
}

// A handful of lines read by the frame, one of them in the last source row it reads, with
// both responses, and one error on a single beat
ErrorSet pick_lines(const LdcConfig& config, const std::set<uint64_t>& read, unsigned count,
                    std::mt19937_64& random) {
  unsigned last_row = 0;
  for (uint64_t line : read) last_row = std::max(last_row, line_row(config, line));
  std::vector<uint64_t> last, others;
  for (uint64_t line : read) (line_row(config, line) == last_row ? last : others).push_back(line);

  std::vector<uint64_t> chosen{pick(last, random)};
  std::shuffle(others.begin(), others.end(), random);
  for (uint64_t line : others) {
    if (chosen.size() >= count) break;
    chosen.push_back(line);
  }

  ErrorSet set;
  const unsigned decerr = unsigned(random() % 2), partial = unsigned(random() % chosen.size());
  for (unsigned k = 0; k < chosen.size(); ++k)
    set.errors.push_back(make_error(chosen[k], false, random, k % 2 == decerr, k == partial));
  std::printf("source rows read up to %u\n", last_row);
  return set;
}

}  // namespace

// LINE ERRORS
// A few source lines fail, one in the last row the frame reads. Every pixel that reads one of
// them takes the error colour. Interrupts stay disabled during the frame, so irq must stay
// low until READ_ERROR is enabled afterwards.

LDC_TEST(line_error, harness) {
  std::mt19937_64 random(harness.options().seed * 0x9e3779b97f4a7c15ull);
  LdcConfig config = error_config(160, 120, random);
  load_source(harness, config, ldc_source_random(160, 120, uint32_t(random())));
  load_mesh(harness, config, ldc_mesh_lens(config));
  auto trace = trace_reads(harness);

  ErrorSet set = pick_lines(config, ldc_source_lines(config, harness.model_memory()), 6, random);
  apply_errors(harness, set);
  expect_register(harness, ATW_LDC_REG_IRQ_RAW, 0, "IRQ_RAW after reset");

  start_frames(harness, config, 1);
  finish_frame(harness, 0, config, 1);
  harness.display.stop();

  uint64_t poisoned = check_pixels(harness, 0, config, set);
  harness.check(poisoned > 0, "the failing lines poison no pixel, so the test checks nothing");
  check_failed(harness, *trace, set, false);
  check_log(harness, *trace, false, 0);
  check_log(harness, *trace, true, 0);
  uint64_t line_errors = trace->errors(false, 0);
  check_counters(harness, line_errors, 0);
  check_last_frame(harness, true, false);

  // Raw bit without its enable, then enabled, then cleared
  harness.check(trace->first_irq == kNever,
                "irq rose at cycle " + std::to_string(trace->first_irq) + " with IRQ_ENABLE 0");
  uint32_t raw = read_register(harness, ATW_LDC_REG_IRQ_RAW);
  harness.check((raw & (ATW_LDC_IRQ_READ_ERROR | ATW_LDC_IRQ_MESH_ERROR)) == ATW_LDC_IRQ_READ_ERROR,
                "IRQ_RAW reads " + hex(raw) + " after line errors alone");
  expect_register(harness, ATW_LDC_REG_IRQ_STATUS, 0, "IRQ_STATUS with IRQ_ENABLE 0");
  harness.check(!harness.irq(), "irq high with IRQ_ENABLE 0");

  write_register(harness, ATW_LDC_REG_IRQ_ENABLE, ATW_LDC_IRQ_READ_ERROR);
  expect_register(harness, ATW_LDC_REG_IRQ_STATUS, ATW_LDC_IRQ_READ_ERROR,
                  "IRQ_STATUS with READ_ERROR enabled");
  harness.check(harness.irq(), "irq low with READ_ERROR raised and enabled");

  write_register(harness, ATW_LDC_REG_IRQ_RAW, 0);
  write_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_READ_ERROR, 0xe);
  expect_register(harness, ATW_LDC_REG_IRQ_RAW, raw,
                  "IRQ_RAW after writes of 0 and of READ_ERROR with its byte strobe low");
  write_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_READ_ERROR);
  expect_register(harness, ATW_LDC_REG_IRQ_RAW, raw & ~ATW_LDC_IRQ_READ_ERROR,
                  "IRQ_RAW after writing 1 to READ_ERROR");
  expect_register(harness, ATW_LDC_REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing READ_ERROR");
  harness.check(!harness.irq(), "irq high after READ_ERROR was cleared");
  write_register(harness, ATW_LDC_REG_IRQ_ENABLE, 0);

  // Log clear: the mesh bit leaves the line log alone
  write_register(harness, ATW_LDC_REG_ERROR_LOG_CLEAR, ATW_LDC_ERROR_LOG_CLEAR_MESH_MASK);
  check_log(harness, *trace, false, 0);
  write_register(harness, ATW_LDC_REG_ERROR_LOG_CLEAR, ATW_LDC_ERROR_LOG_CLEAR_READ_MASK);
  check_log(harness, *trace, false, trace->mark());

  // Counter clear, one counter at a time
  clear_counter(harness, ATW_LDC_COUNTER_FRAMES_DONE);
  expect_register(harness, ATW_LDC_REG_READ_ERRORS, uint32_t(line_errors),
                  "READ_ERRORS after clearing FRAMES_DONE");
  clear_counter(harness, ATW_LDC_COUNTER_READ_ERRORS);
  std::printf("%llu line bursts failed\n", (unsigned long long)line_errors);
}

// MESH ERRORS
// Mesh bursts fail in the first row, the last row and one between. Every pixel of a cell with
// a poisoned corner takes the error colour. MESH_ERROR is enabled before the frame, so irq must
// rise only after the first failing mesh beat.

LDC_TEST(mesh_error, harness) {
  std::mt19937_64 random(harness.options().seed * 0xd1b54a32d192ed03ull);
  LdcConfig config = error_config(128, 96, random);
  load_source(harness, config, ldc_source_random(128, 96, uint32_t(random())));
  load_mesh(harness, config, ldc_mesh_lens(config));
  auto trace = trace_reads(harness);

  const unsigned rows = ldc_mesh_rows(config), bursts = ldc_mesh_row_bursts(config);
  const unsigned middle = 1 + unsigned(random() % (rows - 2));
  const unsigned chosen_rows[] = {0, middle, rows - 1};
  ErrorSet set;
  const unsigned partial = unsigned(random() % 3);
  for (unsigned k = 0; k < 3; ++k) {
    uint64_t burst = ldc_mesh_burst_address(config, chosen_rows[k], unsigned(random() % bursts));
    set.errors.push_back(make_error(burst, true, random, k == 1, k == partial));
  }
  apply_errors(harness, set);
  write_register(harness, ATW_LDC_REG_IRQ_ENABLE, ATW_LDC_IRQ_MESH_ERROR);

  start_frames(harness, config, 1);
  finish_frame(harness, 0, config, 1);
  harness.display.stop();

  check_pixels(harness, 0, config, set);

  // The first and last output rows lie in cells of the first and last mesh rows
  std::vector<LdcPixel> expected = ldc_frame(config, model_view(harness, set));
  auto row_poisoned = [&](unsigned y) {
    for (unsigned x = 0; x < config.out_width; ++x)
      if (expected[size_t(y) * config.out_width + x].poisoned) return true;
    return false;
  };
  harness.check(row_poisoned(0) && row_poisoned(config.out_height - 1),
                "the model poisons no pixel of the first or last output row");

  check_failed(harness, *trace, set, true);
  check_log(harness, *trace, true, 0);
  check_log(harness, *trace, false, 0);
  uint64_t mesh_errors = trace->errors(true, 0);
  check_counters(harness, 0, mesh_errors);
  check_last_frame(harness, false, true);

  uint64_t first_error = trace->first_error_cycle(true, 0);
  harness.check(trace->first_irq != kNever && trace->first_irq > first_error,
                "irq first high at cycle " + std::to_string(trace->first_irq) +
                    ", expected after the first failing mesh beat at cycle " +
                    std::to_string(first_error));
  uint32_t raw = read_register(harness, ATW_LDC_REG_IRQ_RAW);
  harness.check((raw & (ATW_LDC_IRQ_READ_ERROR | ATW_LDC_IRQ_MESH_ERROR)) == ATW_LDC_IRQ_MESH_ERROR,
                "IRQ_RAW reads " + hex(raw) + " after mesh errors alone");
  expect_register(harness, ATW_LDC_REG_IRQ_STATUS, ATW_LDC_IRQ_MESH_ERROR,
                  "IRQ_STATUS with MESH_ERROR enabled");
  harness.check(harness.irq(), "irq low with MESH_ERROR raised and enabled");
  write_register(harness, ATW_LDC_REG_IRQ_RAW, ATW_LDC_IRQ_MESH_ERROR);
  expect_register(harness, ATW_LDC_REG_IRQ_RAW, raw & ~ATW_LDC_IRQ_MESH_ERROR,
                  "IRQ_RAW after writing 1 to MESH_ERROR");
  harness.check(!harness.irq(), "irq high after MESH_ERROR was cleared");

  write_register(harness, ATW_LDC_REG_ERROR_LOG_CLEAR, ATW_LDC_ERROR_LOG_CLEAR_MESH_MASK);
  check_log(harness, *trace, true, trace->mark());
  clear_counter(harness, ATW_LDC_COUNTER_MESH_ERRORS);
  std::printf("%llu mesh bursts failed\n", (unsigned long long)mesh_errors);
}

// ERRORS IN TWO FRAMES
// Frame 0 and frame 2 fail on different lines and mesh bursts under different error colours,
// with a clean frame between them. The logs keep frame 0's first failure, the counters add up,
// and the clean frame shows that no poison outlives its frame. After the line log is cleared,
// frame 3 logs its own line failure while the mesh log still holds frame 0's.

LDC_TEST(errors_two_frames, harness) {
  std::mt19937_64 random(harness.options().seed * 0xa0761d6478bd642full);
  LdcConfig config = error_config(96, 72, random);
  load_source(harness, config, ldc_source_random(96, 72, uint32_t(random())));
  load_mesh(harness, config, ldc_mesh_lens(config));
  auto trace = trace_reads(harness);

  // Disjoint error sets, each with both responses
  std::vector<uint64_t> lines;
  for (uint64_t line : ldc_source_lines(config, harness.model_memory())) lines.push_back(line);
  std::vector<uint64_t> mesh_bursts;
  for (uint64_t burst : ldc_mesh_bursts(config)) mesh_bursts.push_back(burst);
  std::shuffle(lines.begin(), lines.end(), random);
  std::shuffle(mesh_bursts.begin(), mesh_bursts.end(), random);
  const unsigned line_counts[] = {3, 0, 3, 1};
  ErrorSet sets[4];
  size_t next_line = 0, next_burst = 0;
  for (unsigned frame = 0; frame < 4; ++frame) {
    for (unsigned k = 0; k < line_counts[frame]; ++k)
      sets[frame].errors.push_back(make_error(lines.at(next_line++), false, random, k == 1, false));
    if (line_counts[frame] > 0)
      sets[frame].errors.push_back(
          make_error(mesh_bursts.at(next_burst++), true, random, frame == 2, false));
  }
  LdcConfig second = config;
  second.error_colour = (config.error_colour ^ 0x5a5a5a) & ATW_LDC_ERROR_COLOUR_MASK;
  const LdcConfig* configs[] = {&config, &config, &second, &second};

  apply_errors(harness, sets[0]);
  start_frames(harness, config, 4);

  uint64_t line_errors = 0, mesh_errors = 0;
  size_t read_log_from = 0;
  for (unsigned frame = 0; frame < 4; ++frame) {
    size_t frame_start = frame == 0 ? 0 : trace->mark();
    finish_frame(harness, frame, config, 4);
    const ErrorSet& set = sets[frame];
    uint64_t poisoned = check_pixels(harness, frame, *configs[frame], set);
    bool failing = !set.errors.empty();
    harness.check(failing ? poisoned > 0 : poisoned == 0,
                  "the model poisons " + std::to_string(poisoned) + " pixels of frame " +
                      std::to_string(frame));
    check_failed(harness, *trace, set, false);
    check_failed(harness, *trace, set, true);

    check_log(harness, *trace, false, read_log_from);
    check_log(harness, *trace, true, 0);
    line_errors += trace->errors(false, frame_start);
    mesh_errors += trace->errors(true, frame_start);
    check_counters(harness, line_errors, mesh_errors);
    check_last_frame(harness, failing, failing);

    const uint32_t both = ATW_LDC_IRQ_READ_ERROR | ATW_LDC_IRQ_MESH_ERROR;
    uint32_t raw = read_register(harness, ATW_LDC_REG_IRQ_RAW);
    harness.check((raw & both) == (failing ? both : 0),
                  "IRQ_RAW reads " + hex(raw) + " after frame " + std::to_string(frame));
    write_register(harness, ATW_LDC_REG_IRQ_RAW, both);

    // Set-up of the next frame, before its vsync
    if (frame == 0) {
      apply_errors(harness, sets[1]);
    } else if (frame == 1) {
      apply_errors(harness, sets[2]);
      commit_set(harness, second);
    } else if (frame == 2) {
      write_register(harness, ATW_LDC_REG_ERROR_LOG_CLEAR, ATW_LDC_ERROR_LOG_CLEAR_READ_MASK);
      read_log_from = trace->mark();
      check_log(harness, *trace, false, read_log_from);
      apply_errors(harness, sets[3]);
    } else {
      harness.display.stop();
    }
    before_next_vsync(harness, frame);
  }

  write_register(harness, ATW_LDC_REG_COUNTER_CLEAR,
                 1u << ATW_LDC_COUNTER_READ_ERRORS | 1u << ATW_LDC_COUNTER_MESH_ERRORS);
  check_counters(harness, 0, 0);
}

// LINE AND MESH ERRORS WITH CHANNEL OFFSETS
// R sits 5 texels left of G and 3 rows up, and B as far right and down, so a failing line can
// poison a pixel through R or B alone. R and B rows stay less than 8 apart, so no pixel splits
// on a build with 8 cached rows. Line errors are chosen among lines read by pixels outside the
// poisoned cells, including one that only R reads for some pixel and one that only B reads.

LDC_TEST(error_mixed, harness) {
  std::mt19937_64 random(harness.options().seed * 0xe7037ed1a0b428dbull);
  LdcConfig config = error_config(128, 96, random);
  std::vector<LdcMeshPoint> mesh = ldc_mesh_lens(config);
  for (auto& point : mesh) {
    point.rx = std::clamp(point.rx - 5 * 256, -2048, 2047);
    point.ry = std::clamp(point.ry - 3 * 256, -2048, 2047);
    point.bx = std::clamp(point.bx + 5 * 256, -2048, 2047);
    point.by = std::clamp(point.by + 3 * 256, -2048, 2047);
  }
  load_source(harness, config, ldc_source_random(128, 96, uint32_t(random())));
  load_mesh(harness, config, mesh);
  auto trace = trace_reads(harness);

  ErrorSet set;
  std::vector<uint64_t> mesh_bursts;
  for (uint64_t burst : ldc_mesh_bursts(config)) mesh_bursts.push_back(burst);
  std::shuffle(mesh_bursts.begin(), mesh_bursts.end(), random);
  for (unsigned k = 0; k < 2; ++k)
    set.errors.push_back(make_error(mesh_bursts[k], true, random, k == 0, k == 1));

  // Lines of the pixels outside poisoned cells, by the channels that read them
  LdcMemory view = model_view(harness, set);
  std::set<uint64_t> read, red_only, blue_only;
  for (unsigned y = 0; y < config.out_height; ++y) {
    for (unsigned x = 0; x < config.out_width; ++x) {
      LdcCoords coords = ldc_coords(config, view, x, y);
      if (coords.mesh_poison) continue;
      std::set<uint64_t> lines[3];
      for (unsigned c = 0; c < 3; ++c) lines[c] = channel_lines(config, coords, c);
      for (unsigned c = 0; c < 3; ++c) read.insert(lines[c].begin(), lines[c].end());
      for (uint64_t line : lines[0])
        if (!lines[1].count(line) && !lines[2].count(line)) red_only.insert(line);
      for (uint64_t line : lines[2])
        if (!lines[0].count(line) && !lines[1].count(line)) blue_only.insert(line);
    }
  }
  harness.check(!red_only.empty() && !blue_only.empty(),
                "no line is read by R or by B alone, so the mesh does not separate the channels");
  std::vector<uint64_t> red(red_only.begin(), red_only.end());
  std::vector<uint64_t> chosen{pick(red, random)};
  std::vector<uint64_t> blue(blue_only.begin(), blue_only.end());
  std::shuffle(blue.begin(), blue.end(), random);
  for (uint64_t line : blue)
    if (line != chosen[0]) {
      chosen.push_back(line);
      break;
    }
  std::vector<uint64_t> others(read.begin(), read.end());
  std::shuffle(others.begin(), others.end(), random);
  for (uint64_t line : others) {
    if (chosen.size() >= 4) break;
    if (std::find(chosen.begin(), chosen.end(), line) == chosen.end()) chosen.push_back(line);
  }
  for (unsigned k = 0; k < chosen.size(); ++k)
    set.errors.push_back(make_error(chosen[k], false, random, k % 2 == 1, k == 2));

  // Some pixels must be poisoned through R alone and some through B alone
  view = model_view(harness, set);
  uint64_t through[3] = {0, 0, 0};
  for (unsigned y = 0; y < config.out_height; ++y) {
    for (unsigned x = 0; x < config.out_width; ++x) {
      LdcCoords coords = ldc_coords(config, view, x, y);
      if (coords.mesh_poison) continue;
      bool hit[3];
      for (unsigned c = 0; c < 3; ++c) {
        hit[c] = false;
        for (uint64_t line : channel_lines(config, coords, c))
          hit[c] = hit[c] || set.contains(line);
      }
      for (unsigned c = 0; c < 3; ++c)
        through[c] += hit[c] && !hit[(c + 1) % 3] && !hit[(c + 2) % 3];
    }
  }
  std::printf("pixels poisoned through one channel alone: R %llu, G %llu, B %llu\n",
              (unsigned long long)through[0], (unsigned long long)through[1],
              (unsigned long long)through[2]);
  harness.check(through[0] > 0 && through[2] > 0,
                "no pixel is poisoned through R or B alone, so the channel poison is not tested");

  apply_errors(harness, set);
  write_register(harness, ATW_LDC_REG_IRQ_ENABLE, ATW_LDC_IRQ_READ_ERROR | ATW_LDC_IRQ_MESH_ERROR);
  start_frames(harness, config, 1);
  finish_frame(harness, 0, config, 1);
  harness.display.stop();

  check_pixels(harness, 0, config, set);
  check_failed(harness, *trace, set, false);
  check_failed(harness, *trace, set, true);
  check_log(harness, *trace, false, 0);
  check_log(harness, *trace, true, 0);
  check_counters(harness, trace->errors(false, 0), trace->errors(true, 0));
  check_last_frame(harness, true, true);

  uint64_t first_error =
      std::min(trace->first_error_cycle(false, 0), trace->first_error_cycle(true, 0));
  harness.check(trace->first_irq != kNever && trace->first_irq > first_error,
                "irq first high at cycle " + std::to_string(trace->first_irq) +
                    ", expected after the first failing beat at cycle " +
                    std::to_string(first_error));
  uint32_t status = read_register(harness, ATW_LDC_REG_IRQ_STATUS);
  harness.check(status == (ATW_LDC_IRQ_READ_ERROR | ATW_LDC_IRQ_MESH_ERROR),
                "IRQ_STATUS reads " + hex(status) + " with both error sources enabled");
  harness.check(harness.irq(), "irq low with both error sources raised and enabled");
}
