#include "display_timing.h"

#include <algorithm>

void DisplayTiming::set_clocks(uint64_t clock_period, uint64_t display_period,
                               uint64_t display_phase, uint64_t now) {
  clock_period_ = clock_period ? clock_period : 1;
  display_period_ = display_period ? display_period : 1;
  now_ = now;

  // First display edge after now on the phase grid
  uint64_t phase = display_phase % display_period_;
  next_edge_ = phase;
  if (next_edge_ <= now) next_edge_ += ((now - phase) / display_period_ + 1) * display_period_;

  // The current line keeps its share of the line done
  unsigned old_length = line_length_;
  line_length_ = unsigned(std::max<uint64_t>(1, to_display_cycles(config_.cycles_per_line)));
  position_ = unsigned(uint64_t(position_) * line_length_ / old_length);
}

uint64_t DisplayTiming::to_display_cycles(uint64_t clk_cycles) const {
  return (clk_cycles * clock_period_ + display_period_ / 2) / display_period_;
}

void DisplayTiming::configure(const DisplayTimingConfig& config) {
  config_ = config;
  if (config_.cycles_per_line == 0) config_.cycles_per_line = 1;
  if (config_.total_lines == 0) config_.total_lines = 1;
  line_length_ = unsigned(std::max<uint64_t>(1, to_display_cycles(config_.cycles_per_line)));
  restart_ = true;

  // Counts start again, from what the pins show now
  vsync_cycles_.clear();
  vsync_times_.clear();
  events_.clear();
  events_.push_back({0, pin_line_, 0});
}

uint64_t DisplayTiming::cycles_per_frame() const {
  return uint64_t(line_length_) * config_.total_lines * display_period_ / clock_period_;
}

uint64_t DisplayTiming::next_line_time(unsigned line) const {
  // A new configuration is shown as if since the edge before the next one
  uint64_t since = restart_ ? next_edge_ - display_period_ : shown_since_;
  uint64_t now = restart_
                     ? uint64_t(config_.start_line % config_.total_lines) * line_length_ +
                           std::min<uint64_t>(to_display_cycles(config_.start_cycle),
                                              line_length_ - 1)
                     : uint64_t(line_) * line_length_ + position_;
  uint64_t frame = uint64_t(line_length_) * config_.total_lines;
  uint64_t target = uint64_t(line % config_.total_lines) * line_length_;
  if (target <= now) target += frame;
  return since + (target - now) * display_period_;
}

uint64_t DisplayTiming::cycles_until_line(unsigned line) const {
  return cycle_of(next_line_time(line)) - cycle_of(now_);
}

uint64_t DisplayTiming::line_time(uint64_t frame, unsigned line) const {
  uint64_t vsync = frame && frame <= vsync_times_.size() ? vsync_times_[frame - 1] : 0;
  return vsync + uint64_t(line) * line_length_ * display_period_;
}

// ENGINE VIEW

EngineWindow DisplayTiming::engine_window(uint64_t launch_time) const {
  uint64_t sampled = launch_time + display_period_;
  return {(sampled + 2 * clock_period_) / clock_period_ + 1,
          (sampled + 4 * clock_period_) / clock_period_};
}

EngineView DisplayTiming::view_before(uint64_t time, bool inclusive) const {
  auto after = inclusive ? std::upper_bound(events_.begin(), events_.end(), time,
                                            [](uint64_t t, const Event& e) { return t < e.time; })
                         : std::lower_bound(events_.begin(), events_.end(), time,
                                            [](const Event& e, uint64_t t) { return e.time < t; });
  if (after == events_.begin()) return {0, 0};
  --after;
  return {after->line, after->vsyncs};
}

EngineView DisplayTiming::newest_view(uint64_t cycle) const {
  uint64_t edge = cycle * clock_period_, delay = display_period_ + 2 * clock_period_;
  if (edge <= delay) return {0, 0};
  return view_before(edge - delay, false);
}

EngineView DisplayTiming::settled_view(uint64_t cycle) const {
  uint64_t edge = cycle * clock_period_, delay = display_period_ + 4 * clock_period_;
  if (edge < delay) return {0, 0};
  return view_before(edge - delay, true);
}

// DISPLAY CLOCK EDGE

void DisplayTiming::edge(uint64_t time) {
  next_edge_ = time + display_period_;
  if (restart_) {
    restart_ = false;
    line_ = config_.start_line % config_.total_lines;
    position_ = unsigned(std::min<uint64_t>(to_display_cycles(config_.start_cycle),
                                            line_length_ - 1));
    shown_since_ = time - display_period_;
  }
  if (running_) {
    if (++position_ >= line_length_) {
      position_ = 0;
      if (++line_ == config_.total_lines) line_ = 0;
    }
    shown_since_ = time;
  }

  bool vsync = running_ && line_ == 0 && position_ == 0;
  if (vsync) {
    vsync_times_.push_back(time);
    vsync_cycles_.push_back(cycle_of(time));
  }
  if (vsync || line_ != pin_line_) events_.push_back({time, line_, vsync_times_.size()});
  pin_line_ = line_;
  pin_vsync_ = vsync;
}
