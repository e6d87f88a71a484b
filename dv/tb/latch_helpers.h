#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "atw_model.h"
#include "harness.h"
#include "scene.h"

// LAYOUT
struct LayoutSettings {
  unsigned out_width = 64;
  unsigned out_height = 64;
  unsigned src_width = 256;
  unsigned src_height = 160;
  double display_focal = 1000.0;
  double render_focal = 1000.0;
  double display_shift_x = 0.0;  // principal point offset from the output centre
  double eye_offset_x = 5.0;     // right eye's render principal point shift
  unsigned active_start = 40;
  unsigned band_lead = 32;
  uint32_t stale_limit = 0xffffffffu;
};

// Short read latency and light random stalls, so band times stay short
void light_backpressure(AxiMemory& memory, uint64_t seed);

// Yaw steps of half a degree move the image by about nine pixels, so every pose of a test
// renders differently from every other one.
Pose step_pose(unsigned index, uint32_t timestamp);

// FRAME WATCH
// Loads configurations into the AXI memory, sends poses, and identifies the configuration and
// pose of every retired band by rendering it with each candidate in the model until both eyes
// match every pixel.
class FrameWatch {
 public:
  explicit FrameWatch(Harness& harness);

  // CONFIGURATIONS
  atw::Config make_config(const LayoutSettings& settings);
  void relocate(atw::Config& config);  // fresh buffers of every kind for both eyes
  unsigned add_config(const atw::Config& config, const std::string& name);
  const atw::Config& config(unsigned index) const { return configs_.at(index).config; }
  const std::string& config_name(unsigned index) const { return configs_.at(index).name; }

  // REGISTERS
  void write_shadow(const atw::Config& config);
  ApbResult commit();  // blocking, checks PSLVERR
  uint32_t read(uint32_t offset);
  void expect_register(uint32_t offset, uint32_t expected, const std::string& name);
  void expect_commit(uint32_t result, unsigned rule, unsigned eye, const std::string& when);

  // DISPLAY
  void start_display(unsigned cycles_per_line, unsigned total_lines, uint64_t cycles_to_vsync);
  unsigned cycles_per_line() const { return cycles_per_line_; }
  uint64_t next_vsync() const;                 // cycle of the next vsync pulse after now
  uint64_t vsync_cycle(uint64_t frame) const;  // frame counts from 1
  uint64_t frames() const;

  // POSES
  unsigned send_pose(const Pose& pose, uint64_t at_cycle = 0);
  void add_decoy(const Pose& pose);
  uint64_t accepted(unsigned packet) const;  // UINT64_MAX while not accepted
  // Newest good packet accepted before the cycle and after the last flush
  const Pose* newest_before(uint64_t cycle) const;
  void flush_poses();  // abort or soft reset completed

  // BANDS
  struct Start {
    uint64_t cycle = 0;        // first left-eye plane-record AR
    uint64_t right_cycle = 0;  // first right-eye plane-record AR, 0 until seen
    unsigned band = 0;
    uint64_t epoch = 0;             // vsyncs up to the start
    std::vector<unsigned> configs;  // configurations whose record array holds the address
  };
  struct Retired {
    Start start;
    uint64_t done_cycle = 0;
    unsigned done_line = 0;
    uint64_t done_epoch = 0;
    unsigned status = 0;
    unsigned config = 0;
    int candidate = -1;  // -1 for the identity pose
    Pose pose;
    bool stale_known = false;
    bool stale_expected = false;
  };
  const std::vector<Start>& starts() const { return starts_; }
  const std::vector<Retired>& retired() const { return retired_; }
  const std::vector<AxiBurstRecord>& writes() const { return writes_; }
  size_t in_flight() const { return open_.size(); }

  // An aborted band never retires: forget it, its pending writes and its partial pixels
  void drop_in_flight();

  // Expected pose of a retired band: the given packet, or the identity pose for -1
  void expect_pose(size_t index, int packet, const std::string& why);
  void expect_config(size_t index, unsigned config, const std::string& why);
  std::string describe(size_t index) const;

  // Shadow writes, COMMIT (must be pending) and ENABLE
  void program_and_enable(const atw::Config& config);

  // End of run: ENABLE cleared, quiet engine, every counted write consumed by a band
  void finish_quiet(unsigned cycles = 1500);

 private:
  struct Entry {
    std::string name;
    atw::Config config;
  };
  struct Candidate {
    Pose pose;
    int packet;  // -1 for a decoy
  };

  uint64_t allocate(uint64_t bytes, uint64_t offset);
  void observe_burst(const AxiBurstRecord& burst);
  void observe_write(const AxiWriteBeat& beat);
  void retire(const BandDone& done);

  Harness& harness_;
  std::vector<Entry> configs_;
  uint64_t cursor_;
  uint64_t image_seed_ = 0;
  std::map<uint64_t, uint64_t> loaded_;  // base to size, per buffer

  unsigned cycles_per_line_ = 1;
  std::vector<Candidate> candidates_;
  uint64_t flush_cycle_ = 0;

  std::vector<Start> starts_;
  std::deque<size_t> open_;  // started, not yet retired
  std::vector<Retired> retired_;
  size_t checked_ = 0;

  std::deque<atw::WriteBurst> expected_writes_;
  std::vector<AxiBurstRecord> writes_;
  std::unordered_map<uint64_t, uint8_t> written_;  // pixel address to write count
};
