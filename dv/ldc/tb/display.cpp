#include "display.h"

#include <algorithm>
#include <cstdio>

// CLOCK

void Display::set_clock(uint64_t period, uint64_t phase, uint64_t now) {
  period_ = std::max<uint64_t>(period, 2);
  uint64_t offset = phase % period_;
  next_rise_ = offset;
  if (next_rise_ <= now) next_rise_ += ((now - offset) / period_ + 1) * period_;
}

// TIMING

void Display::set_frame_cycles(uint64_t cycles) {
  DisplayTimingConfig timing;
  timing.h_total = 2200;
  timing.v_total = unsigned(std::max<uint64_t>(1, (cycles + timing.h_total - 1) / timing.h_total));
  timing.h_active = 0;
  timing.v_active = 0;
  timing.h_start = 0;
  timing.v_start = 0;
  timing_ = timing;
}

void Display::start(uint64_t delay_cycles) {
  running_ = true;
  start_delay_ = delay_cycles + 1;
  position_ = 0;
}

bool Display::active() const {
  if (!running_ || start_delay_ > 0 || vsync_times_.empty()) return false;
  uint64_t line = position_ / timing_.h_total;
  uint64_t pixel = position_ % timing_.h_total;
  return line >= timing_.v_start && line < uint64_t(timing_.v_start) + timing_.v_active &&
         pixel >= timing_.h_start && pixel < uint64_t(timing_.h_start) + timing_.h_active;
}

// STREAM CONSUMER

void Display::set_mode(StreamMode mode, double ready_chance) {
  mode_ = mode;
  ready_chance_ = ready_chance;
}

void Display::hold_ready(uint64_t after_beats, uint64_t cycles, uint64_t after_vsync) {
  ReadyHold hold;
  hold.after_beats = after_beats;
  hold.cycles = cycles;
  hold.after_vsync = after_vsync;
  holds_.push_back(hold);
}

bool Display::holding() const {
  for (const auto& hold : holds_)
    if (hold.started && !hold.done) return true;
  return false;
}

unsigned Display::complete_frames() const {
  unsigned count = 0;
  for (const auto& frame : frames_) count += frame.complete();
  return count;
}

void Display::set_error(const std::string& text) {
  if (error_.empty()) error_ = text;
}

void Display::capture(const StreamPins& pins) {
  ++beats_;
  if (pins.tuser) {
    if (sizes_.empty()) {
      set_error("stream frame started with no frame size expected");
      return;
    }
    const Size& size = sizes_[std::min(frames_.size(), sizes_.size() - 1)];
    CapturedFrame frame;
    frame.width = size.width;
    frame.height = size.height;
    frame.vsyncs = vsyncs();
    frame.first_time = now_ + period_;
    frame.rgb.reserve(uint64_t(size.width) * size.height);
    frames_.push_back(std::move(frame));
  } else if (frames_.empty()) {
    set_error("stream pixel without a TUSER before it");
    return;
  } else if (frames_.back().complete()) {
    char text[96];
    std::snprintf(text, sizeof text, "stream pixel after the last of frame %zu without TUSER",
                  frames_.size() - 1);
    set_error(text);
    return;
  }

  CapturedFrame& frame = frames_.back();
  uint64_t index = frame.rgb.size();
  unsigned x = unsigned(index % frame.width);
  unsigned y = unsigned(index / frame.width);
  if (pins.tlast != (x + 1 == frame.width)) {
    char text[128];
    std::snprintf(text, sizeof text, "TLAST %s at pixel (%u, %u) of frame %zu, width %u",
                  pins.tlast ? "set" : "missing", x, y, frames_.size() - 1, frame.width);
    set_error(text);
  }
  frame.rgb.push_back(pins.tdata & 0xffffff);
  frame.last_time = now_ + period_;
}

// HARNESS INTERFACE

void Display::sample(const StreamPins& pins) {
  if (have_previous_ && previous_.tvalid && !previous_tready_) {
    if (!pins.tvalid)
      set_error("TVALID dropped before TREADY");
    else if (pins.tdata != previous_.tdata || pins.tuser != previous_.tuser ||
             pins.tlast != previous_.tlast)
      set_error("TDATA, TUSER or TLAST changed while TVALID and not TREADY");
  }
  if (vsync_pin_) arrivals_.push_back({next_rise_, beats_, pins.tvalid, tready_pin_});
  for (auto& hold : holds_) {
    if (!hold.started || hold.done) continue;
    hold.valid_cycles += pins.tvalid;
    hold.valid_at_end = pins.tvalid;
  }
  if (mode_ == StreamMode::panel && active() && !pins.tvalid) ++underruns_.back();
  if (pins.tvalid && tready_pin_) capture(pins);
  previous_ = pins;
  previous_tready_ = tready_pin_;
  have_previous_ = true;
}

void Display::rise(uint64_t time) {
  now_ = time;
  next_rise_ = time + period_;
  high_ = true;

  // Timing generator
  vsync_pin_ = false;
  if (running_) {
    if (start_delay_ > 0 && --start_delay_ == 0) {
      position_ = 0;
      vsync_pin_ = true;
    } else if (start_delay_ == 0) {
      if (++position_ >= timing_.frame_cycles()) position_ = 0;
      vsync_pin_ = position_ == 0;
    }
    if (vsync_pin_) {
      vsync_times_.push_back(time);
      underruns_.push_back(0);
    }
  }

  // Ready for the coming cycle
  switch (mode_) {
    case StreamMode::always_ready:
      tready_pin_ = true;
      break;
    case StreamMode::random_ready:
      tready_pin_ = double(rng_() >> 11) * (1.0 / 9007199254740992.0) < ready_chance_;
      break;
    case StreamMode::panel:
      tready_pin_ = active();
      break;
  }

  for (auto& hold : holds_) {
    if (hold.done) continue;
    if (!hold.started && beats_ >= hold.after_beats) hold.started = true;
    if (!hold.started) continue;
    if (vsyncs() >= hold.after_vsync) {
      if (hold.counted == hold.cycles) {
        hold.done = true;
        continue;
      }
      ++hold.counted;
    }
    tready_pin_ = false;
  }
}

void Display::reset_stream() { have_previous_ = false; }
