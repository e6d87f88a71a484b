#pragma once

#include <cstdint>
#include <vector>

// Line length and start position are given in clk cycles and converted to whole display cycles,
// so a line lasts the same time whatever the display clock.
struct DisplayTimingConfig {
  unsigned cycles_per_line = 4198;
  unsigned total_lines = 1125;
  unsigned start_line = 0;
  unsigned start_cycle = 0;  // cycle within the start line
};

// Window of clk cycles in which the engine takes a display event
struct EngineWindow {
  uint64_t first;
  uint64_t last;
};

// What the engine's copy of the display timing may hold in one clk cycle
struct EngineView {
  unsigned line;
  uint64_t vsyncs;
};

// Display controller on its own clock. A frame starts with a one-cycle vsync pulse in the first
// display cycle of line 0. The pins change just after a display_clk edge (the launch edge).
class DisplayTiming {
 public:
  DisplayTiming() { configure({}); }

  // CLOCKS
  // Times are in picoseconds. The clk edge of cycle n is at n times the clk period.
  void set_clocks(uint64_t clock_period, uint64_t display_period, uint64_t display_phase,
                  uint64_t now);
  uint64_t clock_period() const { return clock_period_; }
  uint64_t display_period() const { return display_period_; }
  uint64_t next_edge() const { return next_edge_; }

  // TIMING
  // Takes effect at the next display_clk edge.
  void configure(const DisplayTimingConfig& config);
  void set_running(bool running) { running_ = running; }
  bool running() const { return running_; }
  unsigned display_cycles_per_line() const { return line_length_; }
  uint64_t line_period() const { return uint64_t(line_length_) * display_period_; }
  uint64_t frame_period() const { return line_period() * config_.total_lines; }

  // Pins as the display drives them now
  unsigned line() const { return pin_line_; }
  bool vsync() const { return pin_vsync_; }

  // Vsyncs launched so far, and the clk cycle in which each was launched
  uint64_t frames() const { return vsync_cycles_.size(); }
  const std::vector<uint64_t>& vsync_cycles() const { return vsync_cycles_; }
  uint64_t cycles_per_frame() const;

  // Launch of the next start of a line: clk cycles from now, and the time
  uint64_t cycles_until_line(unsigned line) const;
  uint64_t next_line_time(unsigned line) const;
  // Launch time of a line of a frame whose vsync has been launched (frames count from 1),
  // for a display that ran without a stop or new configuration since
  uint64_t line_time(uint64_t frame, unsigned line) const;

  // ENGINE VIEW
  // The crossing delivers an event one display cycle after its launch edge, then on a clk
  // edge over 2 and at most 4 clk cycles later (handshake idle).
  EngineWindow engine_window(uint64_t launch_time) const;
  EngineWindow engine_window(uint64_t frame, unsigned line) const {
    return engine_window(line_time(frame, line));
  }
  // Newest event that may have reached the engine by the given cycle, and newest that has
  EngineView newest_view(uint64_t cycle) const;
  EngineView settled_view(uint64_t cycle) const;
  uint64_t cycle_of(uint64_t time) const { return time / clock_period_; }

  // HARNESS INTERFACE
  void set_time(uint64_t now) { now_ = now; }  // at every clk edge
  void edge(uint64_t time);

 private:
  struct Event {
    uint64_t time;
    unsigned line;
    uint64_t vsyncs;
  };
  EngineView view_before(uint64_t time, bool inclusive) const;
  uint64_t to_display_cycles(uint64_t clk_cycles) const;

  uint64_t clock_period_ = 2353;
  uint64_t display_period_ = 2353;
  uint64_t next_edge_ = 2353;

  DisplayTimingConfig config_;
  unsigned line_length_ = 1;
  bool restart_ = false;
  bool running_ = true;
  unsigned line_ = 0;
  unsigned position_ = 0;
  uint64_t shown_since_ = 0;  // launch time of the current line and position

  unsigned pin_line_ = 0;
  bool pin_vsync_ = false;
  uint64_t now_ = 0;
  std::vector<uint64_t> vsync_cycles_;
  std::vector<uint64_t> vsync_times_;
  std::vector<Event> events_;
};
