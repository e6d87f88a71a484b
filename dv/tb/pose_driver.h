#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <vector>

struct Pose {
  int16_t qw = 32767;  // Q1.15
  int16_t qx = 0;
  int16_t qy = 0;
  int16_t qz = 0;
  int16_t tx = 0;  // 0.1 mm
  int16_t ty = 0;
  int16_t tz = 0;
  uint32_t timestamp = 0;
};

using PoseBeat = std::array<uint32_t, 4>;  // tdata[127:0], word 0 is bits 31:0

struct PoseStreamPins {
  bool tvalid = false;
  PoseBeat tdata{};
  bool tlast = false;
};

struct PoseSent {
  unsigned packet;
  uint64_t cycle;  // cycle whose edge accepted the last beat
};

class PoseDriver {
 public:
  explicit PoseDriver(uint64_t seed = 1) : rng_(seed ^ 0x504f5345ull) {}

  static std::vector<PoseBeat> encode(const Pose& pose);

  // Each packet starts no earlier than its cycle, and packets go in the order queued
  unsigned send(const Pose& pose, uint64_t at_cycle = 0);
  unsigned send_raw(const std::vector<PoseBeat>& beats, const std::vector<bool>& last,
                    uint64_t at_cycle = 0);
  unsigned send_short(const Pose& pose, uint64_t at_cycle = 0);  // beat 0 alone, with TLAST
  unsigned send_long(const Pose& pose, uint64_t at_cycle = 0);   // three beats, TLAST on the third

  void set_valid_gap(double probability) { valid_gap_ = probability; }
  bool idle() const { return queue_.empty() && !active_; }
  const std::vector<PoseSent>& sent() const { return sent_; }
  uint64_t sent_cycle(unsigned packet) const;

  // CYCLE INTERFACE
  void sample(uint64_t cycle, bool tready);
  void drive(uint64_t cycle, PoseStreamPins& pins);
  void reset();

 private:
  struct Packet {
    unsigned id;
    uint64_t at_cycle;
    std::vector<PoseBeat> beats;
    std::vector<bool> last;
  };

  std::mt19937_64 rng_;
  double valid_gap_ = 0.0;
  std::deque<Packet> queue_;
  unsigned next_id_ = 0;
  bool active_ = false;
  size_t beat_ = 0;
  PoseStreamPins out_;
  std::vector<PoseSent> sent_;
};
