#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "atw_model.h"
#include "harness.h"
#include "scene.h"

// SCENARIOS
// 256x64 output in two bands, with the display scaled so a band has twice the time it needs
SceneSettings recovery_settings();

// Long read latency fills every read slot, and a slow write side keeps bursts open
void congested_memory(AxiMemory& memory);

// Lines read by the sample pixels of one eye of a band (one tile, or all for a negative
// tile), with the number of pixels that read each
std::map<uint64_t, unsigned> lines_read(const atw::Config& config, const atw::BandResult& band,
                                        unsigned eye, int tile_x = -1);

// Cache slot of a line, from its burst address: (lx mod WIN_X, ly mod WIN_Y) packed in one word
uint64_t line_slot(const atw::EyeConfig& eye, uint64_t line);

// First pair of lines in the set that share a slot, as text, or empty when there is none
std::string slot_conflict(const atw::EyeConfig& eye, const std::map<uint64_t, unsigned>& lines);

// AXI TRAFFIC
// Follows every handshake at the ports, so drain checks see the channels as the slave does.
// Counts restart while rst_n is low, because the memory is reset with the block.
class AxiTraffic {
 public:
  explicit AxiTraffic(Harness& harness);

  unsigned fills_outstanding() const { return fills_; }
  unsigned plane_reads_outstanding() const { return plane_reads_; }
  unsigned reads_outstanding() const { return fills_ + plane_reads_; }
  uint64_t writes_without_data() const { return aw_accepted_ - w_last_; }
  uint64_t writes_without_response() const { return aw_accepted_ - b_accepted_; }
  bool quiet() const { return reads_outstanding() == 0 && writes_without_response() == 0; }

  uint64_t ar_accepted() const { return ar_accepted_; }
  uint64_t aw_accepted() const { return aw_accepted_; }
  uint64_t w_last() const { return w_last_; }
  uint64_t b_accepted() const { return b_accepted_; }
  uint64_t r_last() const { return r_last_; }
  unsigned fills_outstanding_max() const { return fills_max_; }

  // Cycles in which ARVALID or AWVALID rose, or stayed high after a handshake
  const std::vector<uint64_t>& new_ar_valids() const { return new_ar_; }
  const std::vector<uint64_t>& new_aw_valids() const { return new_aw_; }
  uint64_t last_r_cycle() const { return last_r_; }
  uint64_t last_b_cycle() const { return last_b_; }

 private:
  void sample();

  Harness& harness_;
  std::vector<unsigned> per_id_;
  unsigned fills_ = 0;
  unsigned plane_reads_ = 0;
  unsigned fills_max_ = 0;
  uint64_t ar_accepted_ = 0;
  uint64_t aw_accepted_ = 0;
  uint64_t w_last_ = 0;
  uint64_t b_accepted_ = 0;
  uint64_t r_last_ = 0;
  uint64_t last_r_ = 0;
  uint64_t last_b_ = 0;
  bool ar_open_ = false;  // ARVALID high and not yet accepted
  bool aw_open_ = false;
  std::vector<uint64_t> new_ar_;
  std::vector<uint64_t> new_aw_;
};

// RECOVERY BENCH
// A scene that survives aborts and resets: it builds and loads the same kind of configuration
// as Scene, but keeps no AXI ordering state across a drain, checks one frame at a time and
// learns of every engine reset from the test.
class RecoveryBench {
 public:
  RecoveryBench(Harness& harness, const SceneSettings& settings);

  const atw::Config& config() const { return config_; }
  unsigned tiles() const { return atw::tiles_per_row(config_.out_width); }
  unsigned bands() const { return atw::bands_per_frame(config_.out_height); }
  AxiTraffic& traffic() { return traffic_; }

  // SET-UP
  void load();
  void refresh_outputs();  // noise in both output images, write counts cleared
  void write_config();     // shadow writes, read back
  void commit();           // COMMIT, then COMMIT_STATUS pending
  void enable();
  void start_display(uint64_t cycles_to_vsync);

  // POSES
  unsigned send_pose(const Pose& pose, uint64_t at_cycle = 0);
  void engine_reset();  // the newest pose is forgotten and partial writes are discarded

  // FRAMES
  // Starts a frame at the display's first vsync and checks every band done against the model.
  // ENABLE is cleared once the last band has started, so no second frame arms.
  void run_frame(uint64_t limit);
  void start_frame();  // as run_frame, without waiting
  void stop_frame() { checking_ = false; }  // any later band done fails the test

  // Starts a frame with the pose on congested memory and returns once at least half the fill
  // IDs are outstanding and a write burst is open, with checking stopped
  void start_busy_frame(const Pose& pose, uint64_t limit);
  unsigned frame_dones() const { return frame_done_; }
  unsigned total_dones() const { return total_done_; }
  bool checking() const { return checking_; }

  atw::BandResult render(const Pose& pose, unsigned band) const;
  const Pose* latched_pose(uint64_t before_cycle) const;

 private:
  struct PoseEntry {
    unsigned packet;
    Pose pose;
  };

  void build();
  void observe_write(const AxiWriteBeat& beat);
  void check_band(const BandDone& done);

  Harness& harness_;
  SceneSettings settings_;
  AxiTraffic traffic_;
  atw::Config config_;
  atw::BuildParams params_;
  std::array<atw::Image, 2> images_;
  std::array<std::vector<atw::PlaneRecord>, 2> planes_;
  std::array<uint64_t, 2> plane_bytes_{};
  std::array<std::vector<uint8_t>, 2> write_count_;

  std::vector<PoseEntry> poses_;
  uint64_t pose_epoch_cycle_ = 0;  // poses accepted before this were forgotten
  uint64_t enable_cycle_ = 0;
  size_t seen_dones_ = 0;
  bool checking_ = false;
  unsigned frame_done_ = 0;
  unsigned total_done_ = 0;
  uint64_t noise_seed_ = 0;
};

// APB read that fails the test on PSLVERR
uint32_t read_register(Harness& harness, uint32_t offset, const std::string& name);
void expect_register(Harness& harness, uint32_t offset, uint32_t expected, const std::string& name);

// DRAIN SEQUENCES
// The specification gives no latency from the CTRL write to the end of new AXI requests. We
// allow this many cycles after the cycle that completes the write.
constexpr uint64_t kDrainGrace = 4;

struct DrainRecord {
  uint64_t request_cycle = 0;  // edge that completed the CTRL write
  uint64_t quiet_cycle = 0;    // first cycle after it with nothing outstanding on AXI
  uint64_t done_cycle = 0;     // first cycle with irq high
  std::vector<uint64_t> tready_low;
  struct Read {
    uint64_t cycle;
    uint32_t offset;
    uint32_t value;
  };
  std::vector<Read> reads;
};

// Writes CTRL, then reads CTRL and STATUS in turn (or leaves APB idle) until irq rises, which the test enables for
// ABORT_DONE or SOFT_RESET_DONE alone. Checks the drain on every cycle: no new AR or AW after
// the grace, and irq only once nothing is outstanding. check_flush() checks afterwards that
// TREADY was low for exactly the two flush cycles, after the drain and before the end.
class DrainWatch {
 public:
  DrainWatch(Harness& harness, AxiTraffic& traffic);
  DrainRecord run(uint32_t ctrl_value, uint64_t limit, bool poll = true);
  void check_flush(const DrainRecord& record);

  // Called in the first cycle TREADY is low, with that cycle
  std::function<void(uint64_t)> on_flush;

 private:
  void sample();

  Harness& harness_;
  AxiTraffic& traffic_;
  bool active_ = false;
  DrainRecord record_;
};
