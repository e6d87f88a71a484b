#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vatw_setup_math.h"
#include "setup_reference.h"
#include "verilated.h"

using namespace setup_reference;

namespace {

// STIMULUS
struct EyeSetup {
  int32_t a[9];
  int32_t b[9];
};

struct Job {
  unsigned eye;
  unsigned band;
  unsigned tile_x;
  bool new_band_eye;
  Pose pose;
  EyeSetup setup;
  Plane plane;
  int64_t expected[9];
  std::string label;
};

// Corner coverage of the expected results, printed with the summary.
struct Coverage {
  unsigned long negative_det = 0;
  unsigned long rounded_entries = 0;
  unsigned long flushed_entries = 0;
  unsigned long zero_tiles = 0;
};

Coverage coverage;

std::mt19937_64 rng;

double uniform(double low, double high) {
  return std::uniform_real_distribution<double>(low, high)(rng);
}

int16_t q15(double value) {
  double scaled = std::nearbyint(value * 32768.0);
  if (scaled > 32767) scaled = 32767;
  if (scaled < -32768) scaled = -32768;
  return static_cast<int16_t>(scaled);
}

int32_t fixed(double value, int fraction_bits) {
  return static_cast<int32_t>(std::llround(value * std::ldexp(1.0, fraction_bits)));
}

// Display intrinsics A and inverse render intrinsics B around a 1920x1080 eye.
EyeSetup realistic_eye() {
  EyeSetup eye;
  double fx = uniform(900, 1100), fy = fx * uniform(0.98, 1.02);
  double cx = uniform(940, 980), cy = uniform(520, 560), skew = uniform(-2, 2);
  double a[9] = {fx, skew, cx, 0, fy, cy, 0, 0, 1};
  double rfx = uniform(900, 1100), rfy = rfx * uniform(0.98, 1.02);
  double rcx = uniform(940, 1000), rcy = uniform(520, 580);
  double b[9] = {1 / rfx, 0, -rcx / rfx, 0, 1 / rfy, -rcy / rfy, 0, 0, 1};
  for (int i = 0; i < 9; i++) {
    eye.a[i] = fixed(a[i], 16);
    eye.b[i] = fixed(b[i], 28);
  }
  return eye;
}

// Yaw and pitch up to 10 degrees, roll up to 5, translation up to 20 mm.
Pose realistic_pose() {
  const double degree = M_PI / 180.0;
  double yaw = uniform(-10, 10) * degree, pitch = uniform(-10, 10) * degree;
  double roll = uniform(-5, 5) * degree;
  double cy = std::cos(yaw / 2), sy = std::sin(yaw / 2);
  double cp = std::cos(pitch / 2), sp = std::sin(pitch / 2);
  double cr = std::cos(roll / 2), sr = std::sin(roll / 2);
  Pose pose;
  pose.w = q15(std::min(cr * cp * cy + sr * sp * sy, 32767.0 / 32768.0));
  pose.x = q15(cr * sp * cy + sr * cp * sy);
  pose.y = q15(cr * cp * sy - sr * sp * cy);
  pose.z = q15(sr * cp * cy - cr * sp * sy);
  for (int i = 0; i < 3; i++) pose.t[i] = static_cast<int16_t>(std::lround(uniform(-200, 200)));
  return pose;
}

// Planes 0.3 m to 10 m away, normals within 60 degrees of the view axis.
Plane realistic_plane() {
  double nx = uniform(-0.8, 0.8), ny = uniform(-0.8, 0.8), nz = uniform(0.5, 1.0);
  double length = std::sqrt(nx * nx + ny * ny + nz * nz);
  double distance = uniform(3000, 100000);  // 0.1 mm
  Plane plane;
  plane.n[0] = q15(nx / length);
  plane.n[1] = q15(ny / length);
  plane.n[2] = q15(nz / length);
  plane.rho = static_cast<uint32_t>(std::llround(std::ldexp(1.0, 40) / distance));
  return plane;
}

bool exponent_in_range(const TileResult& r) {
  for (int i = 0; i < 9; i++) {
    int64_t e = r.gt[i / 3][i % 3].e;
    if (e < -2048 || e > 2047) return false;
  }
  return true;
}

// DUT ACCESS
void set_wide(uint32_t* words, unsigned word_count, const uint32_t* values) {
  for (unsigned i = 0; i < word_count; i++) words[i] = values[i];
}

void drive_job(Vatw_setup_math& dut, const Job& job) {
  dut.s_job_eye = job.eye;
  dut.s_job_band = job.band;
  dut.s_job_tile_x = job.tile_x;
  dut.s_job_new_band_eye = job.new_band_eye;
  uint32_t pose[4] = {
      static_cast<uint16_t>(job.pose.w) | (static_cast<uint32_t>(static_cast<uint16_t>(job.pose.x)) << 16),
      static_cast<uint16_t>(job.pose.y) | (static_cast<uint32_t>(static_cast<uint16_t>(job.pose.z)) << 16),
      static_cast<uint16_t>(job.pose.t[0]) |
          (static_cast<uint32_t>(static_cast<uint16_t>(job.pose.t[1])) << 16),
      static_cast<uint16_t>(job.pose.t[2])};
  set_wide(dut.s_job_pose.data(), 4, pose);
  uint32_t a[9], b[9];
  for (int i = 0; i < 9; i++) {
    a[i] = static_cast<uint32_t>(job.setup.a[i]);
    b[i] = static_cast<uint32_t>(job.setup.b[i]);
  }
  set_wide(dut.s_job_a.data(), 9, a);
  set_wide(dut.s_job_b.data(), 9, b);
  dut.s_job_normal = static_cast<uint64_t>(static_cast<uint16_t>(job.plane.n[0])) |
                     (static_cast<uint64_t>(static_cast<uint16_t>(job.plane.n[1])) << 16) |
                     (static_cast<uint64_t>(static_cast<uint16_t>(job.plane.n[2])) << 32);
  dut.s_job_rho = job.plane.rho;
}

int64_t tile_entry(const Vatw_setup_math& dut, unsigned index) {
  int64_t value = 0;
  for (unsigned bit = 0; bit < 41; bit++) {
    unsigned position = index * 41 + bit;
    if ((dut.m_tile_g[position / 32] >> (position % 32)) & 1u) value |= int64_t{1} << bit;
  }
  return (value << 23) >> 23;
}

// JOB LISTS
struct Band {
  unsigned band;
  unsigned tiles;
  Pose pose;
  EyeSetup eyes[2];
  std::vector<Plane> planes[2];
  std::string label;
};

// A band-eye whose exponents would leave 12 bits is dropped whole, because
// the specification excludes it and its later tiles need its constants.
void add_band(std::vector<Job>& jobs, const Band& band) {
  for (unsigned eye = 0; eye < 2; eye++) {
    BandConstants constants = band_constants(band.eyes[eye].a, band.eyes[eye].b, band.pose);
    std::vector<Job> eye_jobs;
    bool in_range = true;
    for (unsigned x = 0; x < band.tiles; x++) {
      Job job;
      job.eye = eye;
      job.band = band.band;
      job.tile_x = x;
      job.new_band_eye = x == 0;
      job.pose = band.pose;
      job.setup = band.eyes[eye];
      job.plane = band.planes[eye][x];
      job.label = band.label;
      TileResult result = tile(constants, job.plane, job.tile_x, job.band);
      in_range = in_range && exponent_in_range(result);
      coverage.negative_det += result.det.m < 0;
      bool all_zero = true;
      for (int i = 0; i < 9; i++) {
        const Sf& entry = result.gt[i / 3][i % 3];
        int64_t shift = entry.e - result.emax + 9;
        coverage.rounded_entries += entry.m != 0 && shift < 0 && shift > -32;
        coverage.flushed_entries += entry.m != 0 && shift <= -32;
        all_zero = all_zero && entry.m == 0;
      }
      coverage.zero_tiles += all_zero;
      for (int i = 0; i < 9; i++) job.expected[i] = result.gi[i];
      eye_jobs.push_back(job);
    }
    if (!in_range) {
      std::printf("note: %s, eye %u leaves the exponent range and is left out\n", band.label.c_str(), eye);
      continue;
    }
    jobs.insert(jobs.end(), eye_jobs.begin(), eye_jobs.end());
  }
}

Band random_band(unsigned tiles) {
  Band band;
  band.band = rng() % 34;
  band.tiles = tiles;
  band.pose = realistic_pose();
  band.label = "random";
  for (unsigned eye = 0; eye < 2; eye++) {
    band.eyes[eye] = realistic_eye();
    for (unsigned x = 0; x < tiles; x++) band.planes[eye].push_back(realistic_plane());
  }
  return band;
}

std::vector<Band> directed_bands() {
  std::vector<Band> bands;
  auto base = [](const char* label) {
    Band band = random_band(6);
    band.label = label;
    return band;
  };
  {
    Band band = base("identity pose, zero translation");
    band.pose = Pose{32767, 0, 0, 0, {0, 0, 0}};
    bands.push_back(band);
  }
  {
    Band band = base("zero quaternion");
    band.pose = Pose{0, 0, 0, 0, {0, 0, 0}};
    bands.push_back(band);
  }
  {
    Band band = base("full-scale quaternion");
    band.pose = Pose{-32768, -32768, -32768, -32768, {32767, -32768, 32767}};
    bands.push_back(band);
  }
  {
    Band band = base("mixed full-scale quaternion");
    band.pose = Pose{32767, -32768, 32767, -32768, {-1, 1, 0}};
    bands.push_back(band);
  }
  {
    Band band = base("zero A");
    for (unsigned eye = 0; eye < 2; eye++) std::memset(band.eyes[eye].a, 0, sizeof band.eyes[eye].a);
    bands.push_back(band);
  }
  {
    Band band = base("mirrored display, negative det");
    for (unsigned eye = 0; eye < 2; eye++) {
      band.eyes[eye].a[0] = -band.eyes[eye].a[0];
      band.eyes[eye].a[2] = fixed(1920, 16) - band.eyes[eye].a[2];
    }
    bands.push_back(band);
  }
  {
    Band band = base("unit matrices with zero entries");
    for (unsigned eye = 0; eye < 2; eye++) {
      for (int i = 0; i < 9; i++) {
        band.eyes[eye].a[i] = (i % 4 == 0) ? (1 << 16) : 0;
        band.eyes[eye].b[i] = (i % 4 == 0) ? (1 << 28) : 0;
      }
    }
    band.pose = Pose{32767, 0, 0, 0, {100, -100, 50}};
    bands.push_back(band);
  }
  {
    Band band = base("tiny off-diagonal entries");
    for (unsigned eye = 0; eye < 2; eye++) {
      for (int i = 0; i < 9; i++) {
        band.eyes[eye].a[i] = (i % 4 == 0) ? (1 << 16) : 0;
        band.eyes[eye].b[i] = (i % 4 == 0) ? (1 << 28) : 0;
      }
      band.eyes[eye].b[2] = 1;
      band.eyes[eye].b[7] = -1;
      for (Plane& plane : band.planes[eye]) plane.rho = 0;
    }
    band.pose = Pose{32767, 0, 0, 0, {0, 0, 0}};
    band.band = 0;
    bands.push_back(band);
  }
  {
    Band band = base("corner planes");
    band.band = 33;
    std::vector<Plane> planes = {
        Plane{{0, 0, 0}, 0},
        Plane{{0, 0, 32767}, 0},
        Plane{{0, 0, 0}, 0xffffffffu},
        Plane{{-32768, -32768, -32768}, 0xffffffffu},
        Plane{{32767, 32767, 32767}, 1},
        Plane{{0, 0, -32768}, 366503875u},
    };
    for (unsigned eye = 0; eye < 2; eye++) band.planes[eye] = planes;
    bands.push_back(band);
  }
  {
    Band band = base("extreme matrix entries");
    for (unsigned eye = 0; eye < 2; eye++) {
      band.eyes[eye].a[0] = INT32_MIN;
      band.eyes[eye].a[4] = INT32_MAX;
      band.eyes[eye].b[8] = INT32_MIN;
      band.eyes[eye].b[2] = -1;
    }
    bands.push_back(band);
  }
  {
    Band band = random_band(60);
    band.label = "full row";
    band.band = 0;
    bands.push_back(band);
  }
  return bands;
}

}  // namespace

int main(int argc, char** argv) {
  unsigned seed = 1;
  unsigned random_bands = 200;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoul(argv[++i], nullptr, 0);
    if (!std::strcmp(argv[i], "--bands") && i + 1 < argc) {
      random_bands = std::strtoul(argv[++i], nullptr, 0);
    }
  }
  rng.seed(seed);
  Verilated::commandArgs(argc, argv);
  Verilated::randReset(2);
  Verilated::randSeed(seed);

  std::vector<Job> jobs;
  for (const Band& band : directed_bands()) add_band(jobs, band);
  for (unsigned i = 0; i < random_bands; i++) add_band(jobs, random_band(1 + rng() % 8));

  Vatw_setup_math dut;
  dut.clk = 0;
  dut.rst_n = 0;
  dut.s_job_valid = 0;
  dut.m_tile_ready = 0;
  for (int i = 0; i < 5; i++) {
    dut.clk = 1;
    dut.eval();
    dut.clk = 0;
    dut.eval();
  }
  dut.rst_n = 1;

  // Phases: the first half runs with a free output and no gaps, so that the
  // cycle counts are the unit's own; the rest stalls both sides at random.
  size_t next_job = 0;
  size_t checked = 0;
  unsigned long mismatches = 0;
  std::deque<size_t> in_flight;
  bool presenting = false;
  uint64_t cycle = 0;
  uint64_t last_take = 0;
  bool have_last = false;
  uint64_t tile_period_max = 0, tile_period_min = ~uint64_t{0}, band_period_max = 0;
  const uint64_t cycle_limit = 2000ull * (jobs.size() + 10);
  const size_t calm_jobs = jobs.size() / 2;

  while (checked < jobs.size() && cycle < cycle_limit) {
    bool calm = next_job < calm_jobs;
    if (!presenting && next_job < jobs.size() && (calm || rng() % 4 != 0)) presenting = true;
    dut.s_job_valid = presenting;
    if (presenting) drive_job(dut, jobs[next_job]);
    dut.m_tile_ready = calm || (rng() % 3 != 0);
    dut.eval();

    bool job_take = dut.s_job_valid && dut.s_job_ready;
    bool tile_take = dut.m_tile_valid && dut.m_tile_ready;
    // A tile output appears in the cycle its job is taken.
    if (job_take) {
      if (calm && have_last) {
        uint64_t period = cycle - last_take;
        if (jobs[next_job].new_band_eye) {
          band_period_max = std::max(band_period_max, period);
        } else {
          tile_period_max = std::max(tile_period_max, period);
          tile_period_min = std::min(tile_period_min, period);
        }
      }
      last_take = cycle;
      have_last = true;
      in_flight.push_back(next_job);
      next_job++;
      presenting = false;
    }

    if (tile_take) {
      if (in_flight.empty()) {
        std::printf("FAIL setup_math: tile output with no job outstanding at cycle %llu\n",
                    static_cast<unsigned long long>(cycle));
        return 1;
      }
      const Job& job = jobs[in_flight.front()];
      in_flight.pop_front();
      bool match = dut.m_tile_eye == job.eye && dut.m_tile_band == job.band && dut.m_tile_x == job.tile_x;
      for (unsigned i = 0; i < 9; i++) {
        int64_t got = tile_entry(dut, i);
        if (got != job.expected[i]) match = false;
      }
      if (!match) {
        if (mismatches < 10) {
          std::printf("mismatch: %s eye %u band %u tile %u\n", job.label.c_str(), job.eye, job.band,
                      job.tile_x);
          for (unsigned i = 0; i < 9; i++) {
            std::printf("  g%u%u got %lld expected %lld\n", i / 3, i % 3,
                        static_cast<long long>(tile_entry(dut, i)),
                        static_cast<long long>(job.expected[i]));
          }
        }
        mismatches++;
      }
      checked++;
    }
    dut.clk = 1;
    dut.eval();
    dut.clk = 0;
    dut.eval();
    cycle++;
  }
  dut.final();

  std::printf("jobs %zu, tiles checked %zu, mismatches %lu, cycles %llu\n", jobs.size(), checked,
              mismatches, static_cast<unsigned long long>(cycle));
  std::printf("cycles per tile %llu to %llu, per first tile of a band-eye up to %llu\n",
              static_cast<unsigned long long>(tile_period_min),
              static_cast<unsigned long long>(tile_period_max),
              static_cast<unsigned long long>(band_period_max));
  std::printf("tiles with negative det %lu, all-zero tiles %lu, rounded entries %lu, flushed entries %lu\n",
              coverage.negative_det, coverage.zero_tiles, coverage.rounded_entries,
              coverage.flushed_entries);
  if (checked != jobs.size()) {
    std::printf("FAIL setup_math: %zu of %zu tiles came out before the cycle limit\n", checked, jobs.size());
    return 1;
  }
  if (mismatches != 0 || jobs.empty()) {
    std::printf("FAIL setup_math: %lu mismatching tiles\n", mismatches);
    return 1;
  }
  std::printf("seed %u: every tile matches\n", seed);
  return 0;
}
