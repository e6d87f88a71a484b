#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "atw_model.h"
#include "harness.h"

// POSES AND PLANES
struct PoseAngles {
  double yaw = 0.0;  // degrees about y
  double pitch = 0.0;  // degrees about x
  double roll = 0.0;   // degrees about z
  double tx = 0.0;     // millimetres
  double ty = 0.0;
  double tz = 0.0;
};

Pose make_pose(const PoseAngles& angles, uint32_t timestamp = 0);
atw::Pose model_pose(const Pose& pose);

// Normal in the render camera with a positive z component, distance in metres
atw::PlaneRecord make_plane(double nx, double ny, double nz, double distance);

// SCENE SETTINGS
enum class Texture { kRandom, kRamp };

struct SceneSettings {
  unsigned out_width = 256;
  unsigned out_height = 64;
  unsigned src_width = 384;
  unsigned src_height = 160;
  double display_focal = 1000.0;
  double render_focal = 1000.0;
  double display_cx = -1.0;  // negative for the centre of the output
  double display_cy = -1.0;
  double render_cx = -1.0;  // negative for the centre of the eye buffer
  double render_cy = -1.0;
  double eye_offset_x = 0.0;  // right eye's principal point shift in render pixels

  Texture texture = Texture::kRandom;
  bool random_planes = true;      // 0.3 m to 10 m, one per tile and band
  atw::PlaneRecord plane = make_plane(0.0, 0.0, 1.0, 2.0);  // otherwise this one everywhere

  unsigned active_start = 40;
  unsigned band_lead = 32;
  uint32_t stale_limit = 0xffffffffu;
  unsigned cycles_per_line = 1000;
  unsigned total_lines = 0;  // 0 for ACTIVE_START + OUT_HEIGHT + 4

  bool high_addresses = true;  // place buffers above 4 GB where the address width allows
};

// AXI behaviour of the memory for functional tests and for throughput runs
void random_backpressure(AxiMemory& memory, uint64_t seed);
void target_backpressure(AxiMemory& memory);

// SCENE
// Builds the configuration, images and plane records, loads them into the AXI memory with
// exact regions, programs the block over APB, drives poses band by band and checks every
// retired band against the model.
class Scene {
 public:
  Scene(Harness& harness, const SceneSettings& settings);

  const SceneSettings& settings() const { return settings_; }
  const atw::Config& config() const { return config_; }
  atw::Config& config() { return config_; }
  const atw::Image& image(unsigned eye) const { return images_[eye]; }
  unsigned tiles() const { return atw::tiles_per_row(config_.out_width); }
  unsigned bands() const { return atw::bands_per_frame(config_.out_height); }

  // Replaces the plane record of one tile before load()
  void set_plane(unsigned eye, unsigned band, unsigned tile_x, const atw::PlaneRecord& record);

  // SET-UP
  void load();     // memory contents and regions
  void program();  // shadow writes, COMMIT and its status, then ENABLE
  void start_display(uint64_t cycles_to_vsync);

  // Model of a band with the memory as it is now
  atw::BandResult render(const Pose& pose, unsigned band) const;
  uint32_t read_response(uint64_t burst_address) const;

  // RUN
  // Sends poses[k] for the k-th band (after the band before it has started) and runs until
  // band_count bands are done. The first pose goes out at once unless send_first is false, in
  // which case band 0 runs without one.
  void run(const std::vector<Pose>& poses, unsigned band_count, uint64_t limit,
           bool send_first = true);
  void send_pose(const Pose& pose);
  void disable_after_start(unsigned band_count) { disable_after_ = band_count; }
  // After rst_n with the engine idle between frames, the next band is band 0 of the frame
  // that the next vsync starts
  void align_next_frame();

  // Checks after the run: quiet engine, counters and logs
  void finish(unsigned quiet_cycles = 2000);

  // Ends every check of this scene, so that a scene built after it can take over the ports
  void close() { closed_ = true; }

  // RESULTS
  struct BandRecord {
    unsigned band = 0;
    uint64_t start_cycle = 0;  // first plane-record AR of the band
    uint64_t done_cycle = 0;
    unsigned status = 0;
    unsigned expected_status = 0;
    unsigned poisoned_pixels = 0;
    Pose pose;
    atw::BandResult model;
  };
  const std::vector<BandRecord>& done() const { return done_; }
  const std::vector<uint64_t>& starts() const { return starts_; }
  uint64_t line_fills() const { return line_fills_; }
  uint64_t plane_reads() const { return plane_reads_; }

  // Case folder for the SciPy comparison: configuration, eye buffers and output images
  void dump_case(const std::string& folder) const;

 private:
  struct PoseEntry {
    unsigned packet;
    Pose pose;
  };

  void build();
  void observe_burst(const AxiBurstRecord& burst);
  void observe_write(const AxiWriteBeat& beat);
  void check_band(const BandDone& done);
  bool locate_output(uint64_t address, unsigned& eye, unsigned& x, unsigned& y) const;
  uint64_t band_eligible_cycle(unsigned index) const;
  void next_expected_burst();

  Harness& harness_;
  SceneSettings settings_;
  atw::Config config_;
  atw::BuildParams params_;
  std::array<atw::Image, 2> images_;
  std::array<std::vector<atw::PlaneRecord>, 2> planes_;  // band-major, TX per band
  std::array<uint64_t, 2> plane_bytes_{};

  std::vector<PoseEntry> poses_;
  std::vector<Pose> schedule_;
  size_t next_pose_ = 0;
  uint64_t frame_base_ = 0;  // display frame of the first band done, counting from 0
  unsigned disable_after_ = 0;
  bool disabled_ = false;

  std::vector<uint64_t> starts_;
  size_t checked_ = 0;
  std::vector<BandRecord> done_;
  uint64_t line_fills_ = 0;
  uint64_t plane_reads_ = 0;

  // Counts from before the scene was built
  size_t first_done_ = 0;
  size_t poses_before_ = 0;
  AxiStats stats_before_;
  bool closed_ = false;

  // Writes per pixel of each band not yet retired, by its done index, rows relative to the band
  struct WriteData {
    size_t index;    // done index of the burst's band
    unsigned beats;  // still to come
  };
  std::deque<WriteData> write_data_;
  std::map<size_t, std::array<std::vector<uint8_t>, 2>> write_count_;
  std::vector<bool> band_write_error_;

  // Expected AW stream, walked band by band
  unsigned aw_band_ = 0;
  unsigned aw_eye_ = 0;
  unsigned aw_tile_ = 0;
  size_t aw_row_ = 0;
  std::vector<atw::WriteBurst> aw_tile_bursts_;
  uint64_t aw_count_ = 0;
  bool aw_band_error_ = false;
};

std::string hex32(uint32_t value);
std::string hex64(uint64_t value);
