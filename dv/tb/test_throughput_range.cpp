#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "Vatw_top.h"
#include "harness.h"
#include "scene.h"

namespace {

constexpr double kTargetPixelsPerClock = 1.2;
constexpr double kYawPitchDegrees = 10.0;
constexpr double kRollDegrees = 5.0;
constexpr double kTranslationTenthsMm = 200.0;

constexpr unsigned kOutWidth = 1920;
constexpr unsigned kBandLines = 32;
constexpr double kDisplayCentreY = 540.0;  // 1080-line display
constexpr unsigned kCyclesPerLine = 4198;  // 1125 lines at 90 Hz
constexpr unsigned kFrameLines = 28;
constexpr uint64_t kBandPixels = 2ull * kOutWidth * kBandLines;

struct BandPlace {
  const char* name;
  unsigned band;  // band of the 1080-line display
};

// Band 33 holds only 24 lines, so the bottom band is the last full one
constexpr BandPlace kTop{"top", 0};
constexpr BandPlace kMiddle{"middle", 16};
constexpr BandPlace kBottom{"bottom", 32};

// PORT STATISTICS
struct PortCounters {
  uint64_t cycles = 0;
  uint64_t reads_full = 0;  // MAX_READ_BURSTS or more reads in flight
  uint64_t reads_idle = 0;
  uint64_t write_beats = 0;
  uint64_t write_stalled = 0;  // WVALID without WREADY
  uint64_t write_idle = 0;
  uint64_t line_fills = 0;

  PortCounters operator-(const PortCounters& other) const {
    PortCounters out;
    out.cycles = cycles - other.cycles;
    out.reads_full = reads_full - other.reads_full;
    out.reads_idle = reads_idle - other.reads_idle;
    out.write_beats = write_beats - other.write_beats;
    out.write_stalled = write_stalled - other.write_stalled;
    out.write_idle = write_idle - other.write_idle;
    out.line_fills = line_fills - other.line_fills;
    return out;
  }
};

struct Corner {
  int yaw;
  int pitch;
  int roll;
};

std::vector<Corner> corners(int yaw) {
  std::vector<Corner> list;
  for (int pitch : {1, -1})
    for (int roll : {1, -1}) list.push_back({yaw, pitch, roll});
  return list;
}

// POSES
// A plane point X of the render camera lies at R X - t in the display camera. For a plane
// facing the render camera at distance D, the render area under one display pixel scales by
// ((D - (R e_z) . t) / D)^2, so it grows fastest for t = -|t| R e_z, which moves the display
// camera straight back. The scene's plane normals lean about that axis both ways.
Pose corner_pose(const Corner& corner, uint32_t timestamp) {
  PoseAngles angles;
  angles.yaw = kYawPitchDegrees * corner.yaw;
  angles.pitch = kYawPitchDegrees * corner.pitch;
  angles.roll = kRollDegrees * corner.roll;
  Pose pose = make_pose(angles, timestamp);

  // Third column of R from the quantized quaternion, as the engine forms it
  const double w = pose.qw, x = pose.qx, y = pose.qy, z = pose.qz;
  const double scale = std::ldexp(1.0, 30);
  const double axis[3] = {2.0 * (x * z + w * y) / scale, 2.0 * (y * z - w * x) / scale,
                          1.0 - 2.0 * (x * x + y * y) / scale};
  pose.tx = int16_t(std::lround(-kTranslationTenthsMm * axis[0]));
  pose.ty = int16_t(std::lround(-kTranslationTenthsMm * axis[1]));
  pose.tz = int16_t(std::lround(-kTranslationTenthsMm * axis[2]));
  return pose;
}

std::string describe(const Corner& corner, const Pose& pose) {
  char text[120];
  std::snprintf(text, sizeof text, "yaw %+d pitch %+d roll %+d, t (%+.1f, %+.1f, %+.1f) mm",
                int(kYawPitchDegrees) * corner.yaw, int(kYawPitchDegrees) * corner.pitch,
                int(kRollDegrees) * corner.roll, pose.tx / 10.0, pose.ty / 10.0, pose.tz / 10.0);
  return text;
}

// SCENE
// The eye buffer is the largest the validation rules allow, so every corner keeps the band
// inside the rendered view vertically. A 1280-line buffer leaves the top band entirely
// transparent at a pitch of -10 degrees.
SceneSettings band_settings() {
  SceneSettings settings;
  settings.out_width = kOutWidth;
  settings.out_height = kBandLines;
  settings.src_width = 2048;
  settings.src_height = 2048;
  settings.active_start = 32;
  settings.band_lead = 32;
  settings.cycles_per_line = kCyclesPerLine;
  settings.total_lines = kFrameLines;
  return settings;
}

// The scene takes a negative principal point for its default, so the bottom band's offset is
// written into A directly.
void place_band(Harness& harness, Scene& scene, const BandPlace& place) {
  const double centre = kDisplayCentreY - double(kBandLines * place.band);
  for (unsigned e = 0; e < 2; ++e)
    scene.config().eye[e].a[5] = int32_t(std::llround(std::ldexp(centre, 16)));
  atw::ValidationResult valid = atw::validate(scene.config(), kAxiAddrWidth);
  harness.check(valid.rule == 0, "band placement fails validation rule " +
                                     std::to_string(valid.rule));
}

// MEASUREMENT
// One frame per corner with one band each. Frames are cut to 28 lines to keep the idle time
// short, which puts the deadline line past the end of the frame. A band slower than 1.05 pixels
// per clock runs into the next frame and delays the next band's start, so that overlap fails
// the test rather than lowering the next figure.
void run_corners(Harness& harness, const BandPlace& place, int yaw) {
  target_backpressure(harness.memory);
  Scene scene(harness, band_settings());
  place_band(harness, scene, place);

  const std::vector<Corner> list = corners(yaw);
  std::vector<Pose> poses;
  for (unsigned k = 0; k < list.size(); ++k) poses.push_back(corner_pose(list[k], 0x200 + k));

  PortCounters counters;
  std::vector<PortCounters> at_start;
  std::vector<PortCounters> at_done;
  harness.add_monitor([&] {
    Vatw_top& top = harness.dut();
    const AxiStats& stats = harness.memory.stats();
    ++counters.cycles;
    if (stats.reads_outstanding >= kMaxReadBursts) ++counters.reads_full;
    if (stats.reads_outstanding == 0 && !top.m_axi_arvalid) ++counters.reads_idle;
    if (top.m_axi_wvalid && top.m_axi_wready) ++counters.write_beats;
    else if (top.m_axi_wvalid) ++counters.write_stalled;
    else ++counters.write_idle;
    counters.line_fills = scene.line_fills();

    if (at_start.size() < scene.starts().size()) at_start.push_back(counters);
    if (at_done.size() < scene.done().size()) at_done.push_back(counters);
  });

  scene.load();
  scene.program();
  scene.start_display(2000);
  scene.run(poses, unsigned(list.size()), list.size() * (kFrameLines + 4ull) * kCyclesPerLine);
  scene.finish();

  // Figures per corner
  double minimum = 0.0;
  std::string minimum_case;
  std::string overlap;
  std::string sparse;
  for (unsigned k = 0; k < list.size(); ++k) {
    const Scene::BandRecord& band = scene.done().at(k);
    const bool early = k + 1 < scene.starts().size() && scene.starts()[k + 1] <= band.done_cycle;
    if (early && overlap.empty())
      overlap = "corner " + std::to_string(k + 1) + " started before corner " +
                std::to_string(k) + " was done";

    const uint64_t cycles = band.done_cycle - band.start_cycle;
    const double rate = double(kBandPixels) / double(cycles);
    const PortCounters window = at_done.at(k) - at_start.at(k);
    unsigned sizes[3] = {0, 0, 0};
    unsigned transparent = 0;
    for (const atw::Descriptor& descriptor : band.model.descriptors()) {
      if (descriptor.transparent) ++transparent;
      else ++sizes[descriptor.size];
    }
    const unsigned sampled = sizes[atw::kSize32] + sizes[atw::kSize16] + sizes[atw::kSize8];
    if (transparent > sampled && sparse.empty())
      sparse = "corner " + std::to_string(k) + " is mostly transparent, so it measures little";
    auto percent = [&](uint64_t count) { return 100.0 * double(count) / double(window.cycles); };

    const std::string name = describe(list[k], poses[k]) + ", " + place.name + " band " +
                             std::to_string(place.band);
    std::printf("case %s: %.3f pixels per clock (%llu pixels in %llu cycles)%s\n", name.c_str(),
                rate, (unsigned long long)kBandPixels, (unsigned long long)cycles,
                rate < kTargetPixelsPerClock ? ", below target" : "");
    std::printf("  descriptors 32x32 %u, 16x16 %u, 8x8 %u, transparent %u; %llu line fills; "
                "reads full %.1f%%, idle %.1f%%; W beats %.1f%%, stalled %.1f%%, idle %.1f%%\n",
                sizes[atw::kSize32], sizes[atw::kSize16], sizes[atw::kSize8], transparent,
                (unsigned long long)window.line_fills, percent(window.reads_full),
                percent(window.reads_idle), percent(window.write_beats),
                percent(window.write_stalled), percent(window.write_idle));
    if (minimum_case.empty() || rate < minimum) {
      minimum = rate;
      minimum_case = name;
    }
  }

  std::printf("minimum %.3f pixels per clock at %s (target %.1f)\n", minimum, minimum_case.c_str(),
              kTargetPixelsPerClock);
  harness.check(overlap.empty(), overlap);
  harness.check(sparse.empty(), sparse);
  harness.check(minimum >= kTargetPixelsPerClock,
                "throughput " + std::to_string(minimum) + " pixels per clock at " + minimum_case +
                    " is below the target");
}

}  // namespace

// THROUGHPUT OVER THE POSE RANGE
// Four corners a run, split by the sign of yaw
ATW_TEST(throughput_range_top_yaw_plus, harness) { run_corners(harness, kTop, 1); }

ATW_TEST(throughput_range_top_yaw_minus, harness) { run_corners(harness, kTop, -1); }

ATW_TEST(throughput_range_middle_yaw_plus, harness) { run_corners(harness, kMiddle, 1); }

ATW_TEST(throughput_range_middle_yaw_minus, harness) { run_corners(harness, kMiddle, -1); }

ATW_TEST(throughput_range_bottom_yaw_plus, harness) { run_corners(harness, kBottom, 1); }

ATW_TEST(throughput_range_bottom_yaw_minus, harness) { run_corners(harness, kBottom, -1); }
