#include "display_timing.h"

void DisplayTiming::configure(const DisplayTimingConfig& config) {
  config_ = config;
  if (config_.cycles_per_line == 0) config_.cycles_per_line = 1;
  if (config_.total_lines == 0) config_.total_lines = 1;
  line_ = config_.start_line % config_.total_lines;
  position_ = config_.start_cycle % config_.cycles_per_line;
  vsync_cycles_.clear();
}

uint64_t DisplayTiming::cycles_until_line(unsigned line) const {
  uint64_t now = uint64_t(line_) * config_.cycles_per_line + position_;
  uint64_t target = uint64_t(line % config_.total_lines) * config_.cycles_per_line;
  if (target <= now) target += cycles_per_frame();
  return target - now;
}

void DisplayTiming::sample(uint64_t cycle) {
  if (!running_) return;
  if (vsync()) vsync_cycles_.push_back(cycle);
  if (++position_ == config_.cycles_per_line) {
    position_ = 0;
    if (++line_ == config_.total_lines) line_ = 0;
  }
}

void DisplayTiming::drive(uint64_t, bool& vsync_pin, uint32_t& line_pin) const {
  vsync_pin = vsync();
  line_pin = line_;
}
