#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

// Display timing in display clock cycles. A frame starts with a one-cycle vsync in its first
// cycle, and active video is the window of lines and pixels below, counted from the vsync.
struct DisplayTimingConfig {
  unsigned h_total = 2200;
  unsigned v_total = 1125;
  unsigned h_active = 1920;
  unsigned v_active = 1080;
  unsigned h_start = 192;  // sync and back porch
  unsigned v_start = 41;
  uint64_t frame_cycles() const { return uint64_t(h_total) * v_total; }
};

enum class StreamMode {
  always_ready,
  random_ready,
  panel,  // one pixel per display clock in active video
};

struct StreamPins {
  bool tvalid = false;
  uint32_t tdata = 0;
  bool tuser = false;
  bool tlast = false;
};

struct CapturedFrame {
  unsigned width = 0;
  unsigned height = 0;
  std::vector<uint32_t> rgb;
  uint64_t vsyncs = 0;          // vsyncs launched before its first pixel
  uint64_t first_time = 0;      // ps
  uint64_t last_time = 0;
  bool complete() const { return rgb.size() == uint64_t(width) * height; }
};

// A vsync as the block sees it, at the display_clk edge that samples display_vsync high
struct VsyncArrival {
  uint64_t time = 0;   // ps
  uint64_t beats = 0;  // taken before this edge
  bool tvalid = false;
  bool tready = false;
};

// TREADY held low, whatever the mode, from the moment after_beats beats have been taken until
// cycles display cycles have passed since then, or since vsync after_vsync if that comes later
struct ReadyHold {
  uint64_t after_beats = 0;
  uint64_t cycles = 0;
  uint64_t after_vsync = 0;
  uint64_t counted = 0;
  bool started = false;
  bool done = false;
  uint64_t valid_cycles = 0;  // held cycles with TVALID high
  bool valid_at_end = false;
};

// Panel side on display_clk, with the timing generator that drives display_vsync and the
// consumer of the video stream. Pins change just after a rising display_clk edge.
class Display {
 public:
  explicit Display(uint64_t seed) : rng_(seed ^ 0x4c44435344ull) {}

  // CLOCK
  // Times in picoseconds. The next rising edge is the first point of the phase grid after now.
  void set_clock(uint64_t period, uint64_t phase, uint64_t now);
  uint64_t period() const { return period_; }
  uint64_t next_rise() const { return next_rise_; }
  bool high() const { return high_; }
  void fall() { high_ = false; }

  // TIMING
  void configure(const DisplayTimingConfig& timing) { timing_ = timing; }
  const DisplayTimingConfig& timing() const { return timing_; }
  // Frames with this many display cycles, for tests that the panel does not pace
  void set_frame_cycles(uint64_t cycles);
  // The first vsync comes this many display cycles after the next edge
  void start(uint64_t delay_cycles = 0);
  void stop() { running_ = false; }
  uint64_t vsyncs() const { return vsync_times_.size(); }
  const std::vector<uint64_t>& vsync_times() const { return vsync_times_; }  // edges driving it
  const std::vector<VsyncArrival>& arrivals() const { return arrivals_; }

  // STREAM CONSUMER
  void set_mode(StreamMode mode, double ready_chance = 0.5);
  void hold_ready(uint64_t after_beats, uint64_t cycles, uint64_t after_vsync = 0);
  const std::vector<ReadyHold>& holds() const { return holds_; }
  bool holding() const;
  // Frames take these sizes in order, and the last one stays for every later frame
  void expect_frame(unsigned width, unsigned height) { sizes_.push_back({width, height}); }
  const std::vector<CapturedFrame>& frames() const { return frames_; }
  unsigned complete_frames() const;
  // Active-video cycles that found TVALID low, per frame of the panel (index = vsync count - 1)
  const std::vector<uint64_t>& underruns() const { return underruns_; }
  uint64_t beats() const { return beats_; }
  const std::string& error() const { return error_; }

  // HARNESS INTERFACE
  void sample(const StreamPins& pins);  // just before a rising edge
  void rise(uint64_t time);             // at the edge; then read the pins below
  void reset_stream();                  // display_rst_n asserted at this edge
  bool vsync() const { return vsync_pin_; }
  bool tready() const { return tready_pin_; }

 private:
  struct Size {
    unsigned width;
    unsigned height;
  };
  bool active() const;
  void capture(const StreamPins& pins);
  void set_error(const std::string& text);

  std::mt19937_64 rng_;
  uint64_t period_ = 2353;
  uint64_t next_rise_ = 2353;
  bool high_ = false;
  uint64_t now_ = 0;

  DisplayTimingConfig timing_;
  bool running_ = false;
  uint64_t start_delay_ = 0;
  uint64_t position_ = 0;  // display cycle within the frame
  std::vector<uint64_t> vsync_times_;
  std::vector<VsyncArrival> arrivals_;

  StreamMode mode_ = StreamMode::always_ready;
  double ready_chance_ = 0.5;
  std::vector<ReadyHold> holds_;
  bool vsync_pin_ = false;
  bool tready_pin_ = false;
  StreamPins previous_;
  bool previous_tready_ = false;
  bool have_previous_ = false;

  std::vector<Size> sizes_;
  std::vector<CapturedFrame> frames_;
  std::vector<uint64_t> underruns_;
  uint64_t beats_ = 0;
  std::string error_;
};
