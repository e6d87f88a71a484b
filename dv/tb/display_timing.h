#pragma once

#include <cstdint>
#include <vector>

struct DisplayTimingConfig {
  unsigned cycles_per_line = 4198;
  unsigned total_lines = 1125;
  unsigned start_line = 0;
  unsigned start_cycle = 0;  // cycle within the start line
};

// A frame starts with a one-cycle vsync pulse in the first cycle of line 0
class DisplayTiming {
 public:
  explicit DisplayTiming(const DisplayTimingConfig& config = {}) { configure(config); }

  void configure(const DisplayTimingConfig& config);
  void set_running(bool running) { running_ = running; }
  bool running() const { return running_; }

  unsigned line() const { return line_; }
  bool vsync() const { return running_ && line_ == 0 && position_ == 0; }
  uint64_t frames() const { return vsync_cycles_.size(); }
  const std::vector<uint64_t>& vsync_cycles() const { return vsync_cycles_; }
  uint64_t cycles_per_frame() const {
    return uint64_t(config_.cycles_per_line) * config_.total_lines;
  }

  // Cycles from now until the given line next starts
  uint64_t cycles_until_line(unsigned line) const;

  // CYCLE INTERFACE
  void sample(uint64_t cycle);
  void drive(uint64_t cycle, bool& vsync_pin, uint32_t& line_pin) const;

 private:
  DisplayTimingConfig config_;
  bool running_ = true;
  unsigned line_ = 0;
  unsigned position_ = 0;
  std::vector<uint64_t> vsync_cycles_;
};
