#include "pose_driver.h"

#include <limits>

std::vector<PoseBeat> PoseDriver::encode(const Pose& pose) {
  auto half = [](int16_t value) { return uint32_t(uint16_t(value)); };
  PoseBeat first{};
  first[0] = half(pose.qw) | half(pose.qx) << 16;
  first[1] = half(pose.qy) | half(pose.qz) << 16;
  first[2] = half(pose.tx) | half(pose.ty) << 16;
  first[3] = half(pose.tz);
  PoseBeat second{};
  second[0] = pose.timestamp;
  return {first, second};
}

unsigned PoseDriver::send_raw(const std::vector<PoseBeat>& beats, const std::vector<bool>& last,
                              uint64_t at_cycle) {
  unsigned id = next_id_++;
  queue_.push_back({id, at_cycle, beats, last});
  return id;
}

unsigned PoseDriver::send(const Pose& pose, uint64_t at_cycle) {
  return send_raw(encode(pose), {false, true}, at_cycle);
}

unsigned PoseDriver::send_short(const Pose& pose, uint64_t at_cycle) {
  return send_raw({encode(pose)[0]}, {true}, at_cycle);
}

unsigned PoseDriver::send_long(const Pose& pose, uint64_t at_cycle) {
  std::vector<PoseBeat> beats = encode(pose);
  beats.push_back(PoseBeat{});
  return send_raw(beats, {false, false, true}, at_cycle);
}

uint64_t PoseDriver::sent_cycle(unsigned packet) const {
  for (const auto& entry : sent_)
    if (entry.packet == packet) return entry.cycle;
  return std::numeric_limits<uint64_t>::max();
}

// CYCLE INTERFACE

void PoseDriver::sample(uint64_t cycle, bool tready) {
  if (!out_.tvalid || !tready) return;
  Packet& packet = queue_.front();
  out_.tvalid = false;
  if (++beat_ == packet.beats.size()) {
    sent_.push_back({packet.id, cycle});
    queue_.pop_front();
    active_ = false;
    beat_ = 0;
  }
}

void PoseDriver::drive(uint64_t cycle, PoseStreamPins& pins) {
  if (!out_.tvalid && !queue_.empty() && queue_.front().at_cycle <= cycle) {
    bool gap = false;
    if (valid_gap_ > 0.0) gap = double(rng_() >> 11) * (1.0 / 9007199254740992.0) < valid_gap_;
    if (!gap) {
      const Packet& packet = queue_.front();
      active_ = true;
      out_.tvalid = true;
      out_.tdata = packet.beats[beat_];
      out_.tlast = packet.last[beat_];
    }
  }
  pins = out_;
}

void PoseDriver::reset() {
  out_ = PoseStreamPins{};
  active_ = false;
  beat_ = 0;
}
