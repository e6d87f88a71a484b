#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vatw_display_sync.h"
#include "verilated.h"

namespace {

// RUN SETTINGS
struct Settings {
  uint64_t seed = 1;
  int64_t engine_ps = 2353;
  int64_t display_ps = 3001;
  int64_t jitter_ps = 30;
  int line_cycles = 24;
  int frame_lines = 1125;
  int frames = 6;
  int resets = 6;  // per domain
  bool coalesce = false;
  int stages = 2;
};

Settings g_set;
std::mt19937_64 g_rng;
std::unique_ptr<VerilatedContext> g_context;
std::unique_ptr<Vatw_display_sync> g_dut;
long g_failures = 0;

int64_t uniform(int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(g_rng);
}

void fail(const std::string& message, int64_t time_ps) {
  ++g_failures;
  if (g_failures <= 20) std::printf("ERROR at %lld ps: %s\n", (long long)time_ps, message.c_str());
}

// BOUNDS
// One crossing takes more than STAGES and at most STAGES + 2 cycles of the
// receiving clock. A pending event can wait behind one whole handshake.
int64_t g_engine_max = 0;
int64_t g_display_max = 0;
int64_t g_idle_low = 0;
int64_t g_idle_high = 0;
int64_t g_busy_bound = 0;
int g_min_reset = 0;

void set_bounds() {
  int64_t engine_min = g_set.engine_ps - g_set.jitter_ps;
  g_engine_max = g_set.engine_ps + g_set.jitter_ps;
  g_display_max = g_set.display_ps + g_set.jitter_ps;
  int64_t engine_crossing = (g_set.stages + 2) * g_engine_max;
  int64_t display_crossing = (g_set.stages + 2) * g_display_max;
  g_idle_low = g_set.stages * engine_min;
  g_idle_high = engine_crossing;
  g_busy_bound = 3 * engine_crossing + 2 * display_crossing + 2 * g_display_max;
  g_min_reset = g_set.stages + 3;
}

// DISPLAY EVENTS
// The events the display side must see, by the rule of the specification:
// every vsync, every change of display_line, and the first cycle after reset.
struct LineEvent {
  int64_t time;  // display_clk edge that samples it
  int line;
  bool vsync;
  bool optional;  // caught by a display reset before delivery
  int64_t delivered = -1;
};

std::vector<LineEvent> g_events;
bool g_model_valid = false;
int g_model_last = 0;

// ENGINE VIEW
long g_seen = -1;  // newest event delivered
bool g_allow_repeat = false;
int g_shown = 0;
bool g_engine_in_reset = true;
int64_t g_engine_release = 0;
std::vector<std::pair<int64_t, int64_t>> g_reset_windows;

// STATISTICS
long g_deliveries = 0;
long g_vsync_events = 0;
long g_vsync_pulses = 0;
long g_coalesced = 0;
long g_repeats = 0;
long g_quiet_checks = 0;
long g_line_511_512 = 0;
long g_deadline_checks = 0;
long g_recoveries = 0;
int64_t g_quiet_min = INT64_MAX;
int64_t g_quiet_max = 0;
int64_t g_latency_max = 0;

bool near_reset(int64_t from, int64_t to) {
  for (auto& window : g_reset_windows) {
    if (window.first <= to && window.second + g_busy_bound >= from) return true;
  }
  return false;
}

void record_display_sample(int64_t time, bool reset_n, bool vsync, int line) {
  if (!reset_n) {
    g_model_valid = false;
    for (size_t k = g_seen + 1; k < g_events.size(); ++k) g_events[k].optional = true;
    return;
  }
  if (vsync || !g_model_valid || line != g_model_last) {
    g_events.push_back({time, line, vsync, false});
    if (vsync) ++g_vsync_events;
  }
  g_model_last = line;
  g_model_valid = true;
}

// A skipped event needs no delivery when it was lost to a display reset, when
// its line was already on line_number, or when a newer line took its place.
// A reset holds up the handshake, so newer lines can replace older ones there
// even where lines are long.
bool skip_allowed(const LineEvent& event, int shown) {
  if (event.optional) return true;
  if (!event.vsync && event.line == shown) return true;
  return g_set.coalesce || near_reset(event.time, event.time);
}

void check_delivery(int64_t time, bool pulse, int line) {
  long from = g_allow_repeat ? std::max(g_seen, 0L) : g_seen + 1;
  long match = -1;
  for (long k = from; k < (long)g_events.size() && g_events[k].time < time; ++k) {
    if (g_events[k].line == line) {
      match = k;
      break;
    }
  }
  if (match < 0) {
    fail("line_number " + std::to_string(line) + (pulse ? " with vsync" : "") +
             " is no line produced after line " + std::to_string(g_shown),
         time);
    g_shown = line;
    return;
  }

  // vsync carried by this delivery
  bool expected_pulse = false;
  bool optional_pulse = false;
  int vsyncs = 0;
  if (match == g_seen) {
    ++g_repeats;
    optional_pulse = g_events[match].vsync;
  } else {
    for (long j = g_seen + 1; j < match; ++j) {
      const LineEvent& skipped = g_events[j];
      if (!skip_allowed(skipped, g_shown)) {
        fail("line " + std::to_string(skipped.line) + " was skipped", time);
      }
      if (skipped.vsync && !skipped.optional) {
        expected_pulse = true;
        ++vsyncs;
      }
      if (skipped.vsync && skipped.optional) optional_pulse = true;
      ++g_coalesced;
    }
    if (g_events[match].vsync) {
      expected_pulse = true;
      ++vsyncs;
    }
  }
  if (vsyncs > 1) fail("two vsyncs merged into one pulse", time);
  if (pulse && !expected_pulse && !optional_pulse) {
    fail("false line_vsync with line " + std::to_string(line), time);
  }
  if (!pulse && expected_pulse) fail("vsync lost at line " + std::to_string(line), time);
  if (pulse && line != 0 && !g_set.coalesce && !near_reset(g_events[match].time, time)) {
    fail("line_vsync with line_number " + std::to_string(line), time);
  }

  // latency
  const LineEvent& event = g_events[match];
  int64_t base = std::max(event.time, g_engine_release);
  int64_t latency = time - base;
  g_latency_max = std::max(g_latency_max, latency);
  if (latency > g_busy_bound) {
    fail("line " + std::to_string(line) + " took " + std::to_string(latency) + " ps", time);
  }
  bool quiet = match != g_seen && match > 0 && g_events[match - 1].delivered >= 0 &&
               event.time - g_events[match - 1].delivered > g_busy_bound &&
               !near_reset(event.time - g_busy_bound, time);
  if (quiet) {
    ++g_quiet_checks;
    g_quiet_min = std::min(g_quiet_min, latency);
    g_quiet_max = std::max(g_quiet_max, latency);
    if (latency <= g_idle_low || latency > g_idle_high) {
      fail("line " + std::to_string(line) + " latency " + std::to_string(latency) +
               " ps outside the idle range",
           time);
    }
  }

  if (g_shown == 511 && line == 512) ++g_line_511_512;
  if (pulse) ++g_vsync_pulses;
  ++g_deliveries;
  g_events[match].delivered = time;
  g_seen = match;
  g_allow_repeat = false;
  g_shown = line;
}

// Every event is delivered, or replaced by a newer one, within the busy bound.
void check_deadlines(int64_t time) {
  while (g_seen + 1 < (long)g_events.size()) {
    const LineEvent& event = g_events[g_seen + 1];
    int64_t base = std::max(event.time, g_engine_release);
    if (time <= base + g_busy_bound) break;
    bool invisible = !event.vsync && event.line == g_shown;
    if (!event.optional && !invisible) {
      fail("line " + std::to_string(event.line) + (event.vsync ? " with vsync" : "") +
               " not delivered within " + std::to_string(g_busy_bound) + " ps",
           time);
    }
    ++g_deadline_checks;
    ++g_seen;
  }
}

void engine_edge(int64_t time, bool reset_n) {
  bool pulse = g_dut->line_vsync;
  int line = g_dut->line_number;
  if (!reset_n) {
    if (pulse || line != 0) fail("engine outputs not cleared in reset", time);
    if (!g_engine_in_reset) g_allow_repeat = g_seen >= 0;
    g_engine_in_reset = true;
    g_shown = 0;
    return;
  }
  if (g_engine_in_reset) {
    g_engine_in_reset = false;
    g_engine_release = time;
  }
  if (pulse || line != g_shown) check_delivery(time, pulse, line);
  check_deadlines(time);
}

// CLOCKS AND STIMULUS
struct Clock {
  int64_t period;
  int64_t next;
  int64_t step() {
    int64_t edge = next;
    next += period + uniform(-g_set.jitter_ps, g_set.jitter_ps);
    return edge;
  }
};

struct Reset {
  bool engine;
  int64_t time;
  int cycles;
  bool align;  // release together with a line change
};

std::vector<Reset> plan_resets(int64_t start, int64_t end) {
  std::vector<Reset> plan;
  int count = 2 * g_set.resets;
  int64_t gap = 4 * g_busy_bound + 200 * std::max(g_set.engine_ps, g_set.display_ps);
  if (count == 0 || end - start < count * gap) return plan;
  int64_t span = end - start - count * gap;
  std::vector<int64_t> offsets;
  for (int i = 0; i < count; ++i) offsets.push_back(uniform(0, span));
  std::sort(offsets.begin(), offsets.end());
  for (int i = 0; i < count; ++i) {
    Reset reset;
    reset.engine = i % 2 == 0;
    reset.time = start + offsets[i] + i * gap;
    int64_t own = reset.engine ? g_set.engine_ps : g_set.display_ps;
    int64_t other = reset.engine ? g_set.display_ps : g_set.engine_ps;
    int64_t minimum = ((g_min_reset + 1) * (other + g_set.jitter_ps) + own - 1) / own + 1;
    reset.cycles = (int)(minimum + uniform(0, 24));
    reset.align = uniform(0, 1) == 1;
    plan.push_back(reset);
  }
  std::shuffle(plan.begin(), plan.end(), g_rng);
  std::sort(plan.begin(), plan.end(),
            [](const Reset& a, const Reset& b) { return a.time < b.time; });
  return plan;
}

void parse(int argc, char** argv) {
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    auto value = [&](const char* name, int64_t& field) {
      std::string prefix = std::string("+") + name + "=";
      if (arg.rfind(prefix, 0) == 0) field = std::strtoll(arg.c_str() + prefix.size(), nullptr, 0);
    };
    int64_t seed = (int64_t)g_set.seed, line_cycles = g_set.line_cycles;
    int64_t frame_lines = g_set.frame_lines, frames = g_set.frames, resets = g_set.resets;
    int64_t coalesce = g_set.coalesce, stages = g_set.stages;
    value("seed", seed);
    value("engine_ps", g_set.engine_ps);
    value("display_ps", g_set.display_ps);
    value("jitter_ps", g_set.jitter_ps);
    value("line_cycles", line_cycles);
    value("frame_lines", frame_lines);
    value("frames", frames);
    value("resets", resets);
    value("coalesce", coalesce);
    value("stages", stages);
    g_set.seed = (uint64_t)seed;
    g_set.line_cycles = (int)line_cycles;
    g_set.frame_lines = (int)frame_lines;
    g_set.frames = (int)frames;
    g_set.resets = (int)resets;
    g_set.coalesce = coalesce != 0;
    g_set.stages = (int)stages;
  }
}

}  // namespace

int main(int argc, char** argv) {
  g_context = std::make_unique<VerilatedContext>();
  g_context->commandArgs(argc, argv);
  parse(argc, argv);
  g_rng.seed(g_set.seed);
  g_context->randReset(2);
  g_context->randSeed((int)(g_set.seed & 0x7fffffff));
  g_dut = std::make_unique<Vatw_display_sync>(g_context.get());
  set_bounds();
  auto& dut = *g_dut;

  // Both resets start asserted and are released at different points.
  Clock engine{g_set.engine_ps, uniform(0, g_set.engine_ps)};
  Clock display{g_set.display_ps, uniform(0, g_set.display_ps)};
  int engine_reset_left = (int)uniform(8, 40);
  int display_reset_left = (int)uniform(8, 40);
  bool engine_reset_n = false;
  bool display_reset_n = false;
  bool align_release = false;

  // timing generator, starting a few lines before a vsync
  int pixel = (int)uniform(0, g_set.line_cycles - 1);
  int line = g_set.frame_lines - (int)uniform(1, 4);
  bool vsync = false;

  dut.clk = 0;
  dut.display_clk = 0;
  dut.rst_n = 0;
  dut.display_rst_n = 0;
  dut.display_vsync = 0;
  dut.display_line = line;
  dut.eval();

  int64_t frame_ps = (int64_t)g_set.line_cycles * g_set.frame_lines * g_set.display_ps;
  int64_t end = frame_ps * g_set.frames;
  std::vector<Reset> plan = plan_resets(frame_ps + frame_ps / 2, end - frame_ps / 2);
  size_t next_reset = 0;
  int64_t reset_start = 0;

  int64_t now = 0;
  while (now < end) {
    bool engine_edge_now = engine.next <= display.next;
    bool display_edge_now = display.next <= engine.next;
    now = std::min(engine.next, display.next);
    if (engine_edge_now) engine.step();
    if (display_edge_now) display.step();

    // inputs as sampled at this edge
    bool sampled_engine_reset_n = engine_reset_n;
    bool sampled_display_reset_n = display_reset_n;
    bool sampled_vsync = vsync;
    int sampled_line = line;

    if (engine_edge_now) dut.clk = 1;
    if (display_edge_now) dut.display_clk = 1;
    dut.eval();
    g_context->time(now);

    if (display_edge_now) record_display_sample(now, sampled_display_reset_n, sampled_vsync,
                                                sampled_line);
    if (engine_edge_now) engine_edge(now, sampled_engine_reset_n);

    // reset plan
    if (next_reset < plan.size() && engine_reset_n && display_reset_n &&
        now >= plan[next_reset].time) {
      const Reset& reset = plan[next_reset];
      if (reset.engine && engine_edge_now) {
        engine_reset_n = false;
        engine_reset_left = reset.cycles;
        reset_start = now;
        ++next_reset;
      } else if (!reset.engine && display_edge_now) {
        display_reset_n = false;
        display_reset_left = reset.cycles;
        align_release = reset.align;
        reset_start = now;
        ++next_reset;
      }
    } else if (engine_edge_now && !engine_reset_n && --engine_reset_left <= 0) {
      engine_reset_n = true;
      if (reset_start > 0) {
        g_reset_windows.push_back({reset_start, now});
        ++g_recoveries;
      }
    }

    // display timing generator
    if (display_edge_now) {
      ++pixel;
      if (pixel == g_set.line_cycles) {
        pixel = 0;
        line = (line + 1) % g_set.frame_lines;
      }
      vsync = pixel == 0 && line == 0;
      if (!display_reset_n && --display_reset_left <= 0 && (!align_release || pixel == 0)) {
        display_reset_n = true;
        if (reset_start > 0) {
          g_reset_windows.push_back({reset_start, now});
          ++g_recoveries;
        }
      }
    }

    dut.rst_n = engine_reset_n;
    dut.display_rst_n = display_reset_n;
    dut.display_vsync = vsync;
    dut.display_line = line;
    dut.clk = 0;
    dut.display_clk = 0;
    dut.eval();
  }

  // Everything sampled early enough must have arrived by the end.
  check_deadlines(now);
  long undelivered = 0;
  for (size_t k = g_seen + 1; k < g_events.size(); ++k) {
    if (g_events[k].time + g_busy_bound < now && !g_events[k].optional) ++undelivered;
  }
  if (undelivered > 0) fail(std::to_string(undelivered) + " events never delivered", now);
  if (next_reset != plan.size()) fail("reset plan not finished", now);
  if (g_set.resets > 0 && plan.empty()) fail("run too short for its resets", now);
  long vsyncs_due = 0;
  for (auto& event : g_events) {
    vsyncs_due += event.vsync && !event.optional && event.time + g_busy_bound < now;
  }
  if (g_vsync_pulses < vsyncs_due) fail("fewer line_vsync pulses than vsyncs", now);
  if (vsyncs_due < g_set.frames - 1 - g_set.resets) fail("too few vsyncs in the run", now);
  if (!g_set.coalesce && g_quiet_checks == 0) fail("no latency measured", now);

  double engine_ps = (double)g_set.engine_ps;
  std::printf(
      "display_sync engine %lld ps, display %lld ps, %d x %d, seed %llu: %zu events, %ld "
      "deliveries, %ld vsync events, %ld pulses, %ld skipped, %ld repeated after engine reset, "
      "%ld crossings 511 to 512, %ld resets\n",
      (long long)g_set.engine_ps, (long long)g_set.display_ps, g_set.line_cycles,
      g_set.frame_lines, (unsigned long long)g_set.seed, g_events.size(), g_deliveries,
      g_vsync_events, g_vsync_pulses, g_coalesced, g_repeats, g_line_511_512, g_recoveries);
  std::printf(
      "display_sync latency from the sampling edge: idle %.2f to %.2f clk cycles over %ld lines "
      "(bound %.2f to %.2f), worst %.2f (bound %.2f)\n",
      g_quiet_checks ? g_quiet_min / engine_ps : 0.0, g_quiet_max / engine_ps, g_quiet_checks,
      g_idle_low / engine_ps, g_idle_high / engine_ps, g_latency_max / engine_ps,
      g_busy_bound / engine_ps);
  dut.final();
  std::printf("%s\n", g_failures == 0 ? "PASS" : "FAIL");
  return g_failures == 0 ? 0 : 1;
}
