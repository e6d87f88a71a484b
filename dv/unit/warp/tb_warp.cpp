// Unit test of atw_warp against the reference pixel evaluation, projection and sampling.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vatw_warp.h"
#include "verilated.h"
#include "warp_model.h"

namespace {

using warp_model::Config;
using warp_model::Descriptor;
using warp_model::Pair;

constexpr int64_t kGiLimit = int64_t{1} << 40;  // entries are signed 41-bit

struct Mat3 {
  double m[3][3];
};

Mat3 multiply(const Mat3& a, const Mat3& b) {
  Mat3 r{};
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j)
      for (int k = 0; k < 3; ++k) r.m[i][j] += a.m[i][k] * b.m[k][j];
  return r;
}

Mat3 adjugate(const Mat3& h) {
  const auto& m = h.m;
  Mat3 c{};
  c.m[0][0] = m[1][1] * m[2][2] - m[1][2] * m[2][1];
  c.m[0][1] = m[0][2] * m[2][1] - m[0][1] * m[2][2];
  c.m[0][2] = m[0][1] * m[1][2] - m[0][2] * m[1][1];
  c.m[1][0] = m[1][2] * m[2][0] - m[1][0] * m[2][2];
  c.m[1][1] = m[0][0] * m[2][2] - m[0][2] * m[2][0];
  c.m[1][2] = m[0][2] * m[1][0] - m[0][0] * m[1][2];
  c.m[2][0] = m[1][0] * m[2][1] - m[1][1] * m[2][0];
  c.m[2][1] = m[0][1] * m[2][0] - m[0][0] * m[2][1];
  c.m[2][2] = m[0][0] * m[1][1] - m[0][1] * m[1][0];
  return c;
}

class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : rng_(seed) {}

  double uniform(double low, double high) {
    return std::uniform_real_distribution<double>(low, high)(rng_);
  }
  int64_t range(int64_t low, int64_t high) {
    return std::uniform_int_distribution<int64_t>(low, high)(rng_);
  }
  bool chance(double p) { return uniform(0.0, 1.0) < p; }

  // Display-to-render homography of one eye for a random pose, as a double matrix.
  Mat3 pose_homography(const Config& cfg, int eye) {
    const double deg = M_PI / 180.0;
    const double yaw = uniform(-10, 10) * deg;
    const double pitch = uniform(-10, 10) * deg;
    const double roll = uniform(-5, 5) * deg;
    const Mat3 ry{{{std::cos(yaw), 0, std::sin(yaw)}, {0, 1, 0}, {-std::sin(yaw), 0, std::cos(yaw)}}};
    const Mat3 rx{
        {{1, 0, 0}, {0, std::cos(pitch), -std::sin(pitch)}, {0, std::sin(pitch), std::cos(pitch)}}};
    const Mat3 rz{{{std::cos(roll), -std::sin(roll), 0}, {std::sin(roll), std::cos(roll), 0}, {0, 0, 1}}};
    Mat3 r = multiply(rz, multiply(rx, ry));

    // Translation in 0.1 mm and a plane at 0.5 m to 5 m.
    const double t[3] = {uniform(-300, 300), uniform(-300, 300), uniform(-300, 300)};
    double n[3] = {uniform(-0.3, 0.3), uniform(-0.3, 0.3), 1.0};
    const double norm = std::sqrt(n[0] * n[0] + n[1] * n[1] + n[2] * n[2]);
    for (double& value : n) value /= norm;
    const double rho = 1.0 / uniform(5000, 50000);
    for (int i = 0; i < 3; ++i)
      for (int j = 0; j < 3; ++j) r.m[i][j] -= t[i] * n[j] * rho;

    const double fx = uniform(970, 1030);
    const double fy = fx * uniform(0.99, 1.01);
    const Mat3 a{{{fx, 0, cfg.out_width / 2.0 + uniform(-20, 20)},
                  {0, fy, cfg.out_height / 2.0 + uniform(-20, 20)},
                  {0, 0, 1}}};
    const double rf = fx * uniform(0.9, 1.1);
    const double rcx = cfg.src_width[eye] / 2.0;
    const double rcy = cfg.src_height[eye] / 2.0;
    const Mat3 b{{{1 / rf, 0, -rcx / rf}, {0, 1 / rf, -rcy / rf}, {0, 0, 1}}};
    const Mat3 h = multiply(a, multiply(r, b));
    Mat3 g = adjugate(h);
    const double det = h.m[0][0] * g.m[0][0] + h.m[0][1] * g.m[1][0] + h.m[0][2] * g.m[2][0];
    if (det < 0)
      for (auto& row : g.m)
        for (double& value : row) value = -value;
    return g;
  }

  // Tile-local integer matrix with the largest entry between 2^39 and 2^40.
  void to_tile(const Mat3& g, int tile_x, int band, int64_t gi[3][3]) {
    double gt[3][3];
    double largest = 0;
    for (int r = 0; r < 3; ++r) {
      gt[r][0] = g.m[r][0];
      gt[r][1] = g.m[r][1];
      gt[r][2] = g.m[r][0] * 32 * tile_x + g.m[r][1] * 32 * band + g.m[r][2];
      for (double value : gt[r]) largest = std::max(largest, std::fabs(value));
    }
    const double scale = std::ldexp(1.0, 39 - std::ilogb(largest));
    for (int r = 0; r < 3; ++r)
      for (int c = 0; c < 3; ++c)
        gi[r][c] = std::clamp<int64_t>(std::llround(gt[r][c] * scale), -kGiLimit, kGiLimit - 1);
  }

  // Source position = offset + scale (i, j) with w a power of two, to reach the source edges.
  void affine(const Config& cfg, int eye, int64_t gi[3][3]) {
    // Offsets reach 2100 texels, so w stays at or below 2^29 to keep every entry within 2^40.
    const int64_t one = int64_t{1} << range(22, 29);
    const double sx = uniform(0.3, 2.5);
    const double sy = uniform(0.3, 2.5);
    const double shear = uniform(-0.2, 0.2);
    const double ox = cfg.src_width[eye] - 1 - uniform(-4, 40) * sx;
    const double oy = cfg.src_height[eye] - 1 - uniform(-4, 40) * sy;
    const bool right = chance(0.5);
    const bool bottom = chance(0.5);
    gi[0][0] = std::llround(one * sx);
    gi[0][1] = std::llround(one * shear);
    gi[0][2] = std::llround(one * (right ? ox : uniform(-3, 3)));
    gi[1][0] = std::llround(one * -shear);
    gi[1][1] = std::llround(one * sy);
    gi[1][2] = std::llround(one * (bottom ? oy : uniform(-3, 3)));
    gi[2][0] = 0;
    gi[2][1] = 0;
    gi[2][2] = one;
    if (chance(0.3)) gi[2][0] = range(-one / 2048, one / 2048);
    if (chance(0.5)) {
      // One column and one row land within 3/256 texel past the last texel, where the clamp
      // flags and the inside test meet.
      const int64_t ci = range(0, 31);
      const int64_t cj = range(0, 31);
      gi[0][0] = one;
      gi[0][1] = 0;
      gi[0][2] = one * (cfg.src_width[eye] - 1 - ci) + range(0, 3 * one / 256);
      gi[1][0] = 0;
      gi[1][1] = one;
      gi[1][2] = one * (cfg.src_height[eye] - 1 - cj) + range(0, 3 * one / 256);
      gi[2][0] = 0;
    }
    for (int r = 0; r < 3; ++r)
      for (int c = 0; c < 3; ++c) gi[r][c] = std::clamp<int64_t>(gi[r][c], -kGiLimit, kGiLimit - 1);
  }

  std::mt19937_64& engine() { return rng_; }

 private:
  std::mt19937_64 rng_;
};

enum class TileKind { kRealistic, kCrossing, kBehind, kAway, kAffine, kExtreme };

struct Harness {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vatw_warp> dut;
  Config cfg{};
  std::deque<Descriptor> pending;
  std::deque<Pair> expected;
  uint64_t cycle = 0;
  long pairs_checked = 0;
  long lanes_by_kind[4] = {};
  long clamps[2] = {};
  long errors = 0;
  double ready_chance = 0.7;
  double desc_chance = 0.8;
  bool desc_valid = false;
  Descriptor desc_current{};
  std::mt19937_64 rng;
  uint64_t first_pair_cycle = 0;
  uint64_t last_pair_cycle = 0;

  explicit Harness(uint64_t seed) : rng(seed ^ 0x9e3779b97f4a7c15ull) {}

  void apply_config() {
    dut->cfg_out_width = cfg.out_width;
    dut->cfg_out_height = cfg.out_height;
    dut->cfg_src_width = cfg.src_width[0] | (cfg.src_width[1] << 12);
    dut->cfg_src_height = cfg.src_height[0] | (cfg.src_height[1] << 12);
  }

  void drive_desc(const Descriptor& d) {
    dut->s_desc_eye = d.eye;
    dut->s_desc_band = d.band;
    dut->s_desc_tile_x = d.tile_x;
    dut->s_desc_sub_x = d.sub_x;
    dut->s_desc_sub_y = d.sub_y;
    dut->s_desc_size = d.size;
    dut->s_desc_transparent = d.transparent;
    dut->s_desc_poison = d.poison;
    dut->s_desc_first_of_eye = d.first_of_eye;
    dut->s_desc_last_of_tile = d.last_of_tile;
    dut->s_desc_last_of_band = d.last_of_band;
    for (int word = 0; word < (369 + 31) / 32; ++word) dut->s_desc_g[word] = 0;
    for (int k = 0; k < 9; ++k) {
      const uint64_t entry = static_cast<uint64_t>(d.g[k / 3][k % 3]) & ((uint64_t{1} << 41) - 1);
      for (int bit = 0; bit < 41; ++bit) {
        if ((entry >> bit) & 1) {
          const int position = k * 41 + bit;
          dut->s_desc_g[position / 32] |= 1u << (position % 32);
        }
      }
    }
  }

  void report(const char* what, const Pair& e, long got, long want) {
    if (errors < 12) {
      std::printf("mismatch %s at cycle %llu: eye %d band %d tile %d px %d py %d: got %ld, expected %ld\n",
                  what, static_cast<unsigned long long>(cycle), e.eye, e.band, e.tile_x, e.px, e.py,
                  got, want);
    }
    ++errors;
  }

  void check_pair() {
    if (expected.empty()) {
      std::printf("unexpected pair at cycle %llu\n", static_cast<unsigned long long>(cycle));
      ++errors;
      return;
    }
    const Pair e = expected.front();
    expected.pop_front();
    ++pairs_checked;
    if (first_pair_cycle == 0) first_pair_cycle = cycle;
    last_pair_cycle = cycle;
    auto field = [&](const char* name, long got, long want) {
      if (got != want) report(name, e, got, want);
    };
    field("eye", dut->m_pair_eye, e.eye);
    field("band", dut->m_pair_band, e.band);
    field("tile_x", dut->m_pair_tile_x, e.tile_x);
    field("px", dut->m_pair_px, e.px);
    field("py", dut->m_pair_py, e.py);
    field("first_of_eye", dut->m_pair_first_of_eye, e.first_of_eye);
    field("last_of_tile", dut->m_pair_last_of_tile, e.last_of_tile);
    field("last_of_band", dut->m_pair_last_of_band, e.last_of_band);
    for (int l = 0; l < 2; ++l) {
      const warp_model::Lane& lane = e.lane[l];
      ++lanes_by_kind[lane.kind];
      clamps[0] += lane.x_clamp;
      clamps[1] += lane.y_clamp;
      field(l ? "kind[1]" : "kind[0]", (dut->m_pair_kind >> (2 * l)) & 3, lane.kind);
      field(l ? "x0[1]" : "x0[0]", (dut->m_pair_x0 >> (12 * l)) & 0xfff, lane.x0);
      field(l ? "y0[1]" : "y0[0]", (dut->m_pair_y0 >> (12 * l)) & 0xfff, lane.y0);
      field(l ? "fx[1]" : "fx[0]", (dut->m_pair_fx >> (8 * l)) & 0xff, lane.fx);
      field(l ? "fy[1]" : "fy[0]", (dut->m_pair_fy >> (8 * l)) & 0xff, lane.fy);
      field(l ? "x_clamp[1]" : "x_clamp[0]", (dut->m_pair_x_clamp >> l) & 1, lane.x_clamp);
      field(l ? "y_clamp[1]" : "y_clamp[0]", (dut->m_pair_y_clamp >> l) & 1, lane.y_clamp);
    }
  }

  // One clock: drive, sample the handshakes before the edge, then clock.
  void step() {
    std::uniform_real_distribution<double> coin(0.0, 1.0);
    if (!desc_valid && !pending.empty() && coin(rng) < desc_chance) {
      desc_current = pending.front();
      pending.pop_front();
      desc_valid = true;
      drive_desc(desc_current);
    }
    dut->s_desc_valid = desc_valid;
    dut->m_pair_ready = coin(rng) < ready_chance;
    dut->clk = 0;
    dut->eval();
    context->timeInc(1);

    if (dut->m_pair_valid && dut->m_pair_ready) check_pair();
    if (desc_valid && dut->s_desc_ready) {
      for (const Pair& p : warp_model::walk(cfg, desc_current)) expected.push_back(p);
      desc_valid = false;
    }

    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    ++cycle;
  }

  bool drain(uint64_t limit) {
    const uint64_t stop = cycle + limit;
    while ((!pending.empty() || desc_valid || !expected.empty()) && cycle < stop) step();
    for (int c = 0; c < 40; ++c) step();  // nothing more may come out
    return pending.empty() && !desc_valid && expected.empty();
  }
};

// Descriptors of one tile in raster order of their sub-tiles.
std::vector<Descriptor> split_tile(Stimulus& stim, const Descriptor& tile) {
  std::vector<Descriptor> out;
  auto sub = [&](int size, int sx, int sy) {
    Descriptor d = tile;
    d.size = size;
    d.sub_x = sx;
    d.sub_y = sy;
    d.first_of_eye = false;
    d.last_of_tile = false;
    d.last_of_band = false;
    out.push_back(d);
  };
  const int mode = static_cast<int>(stim.range(0, 2));
  if (mode == 0 || tile.poison) {
    sub(2, 0, 0);
  } else {
    for (int quadrant = 0; quadrant < 4; ++quadrant) {
      const int qx = 2 * (quadrant & 1);
      const int qy = 2 * (quadrant >> 1);
      if (mode == 1 || stim.chance(0.5)) {
        sub(1, qx, qy);
      } else {
        for (int k = 0; k < 4; ++k) sub(0, qx + (k & 1), qy + (k >> 1));
      }
    }
  }
  out.front().first_of_eye = tile.first_of_eye;
  out.back().last_of_tile = true;
  out.back().last_of_band = tile.last_of_band;
  return out;
}

Config random_config(Stimulus& stim, int round) {
  Config cfg{};
  const int widths[] = {1920, 1440, 1448, 1432, 8 * static_cast<int>(stim.range(1, 240))};
  const int heights[] = {1080, 1080, 1200, 8 * static_cast<int>(stim.range(1, 135))};
  cfg.out_width = widths[round % 5];
  cfg.out_height = heights[stim.range(0, 3)];
  for (int eye = 0; eye < 2; ++eye) {
    if (stim.chance(0.25)) {
      cfg.src_width[eye] = static_cast<int>(stim.range(2, 200));
      cfg.src_height[eye] = static_cast<int>(stim.range(2, 200));
    } else {
      cfg.src_width[eye] = static_cast<int>(stim.range(1600, 2048));
      cfg.src_height[eye] = static_cast<int>(stim.range(900, 2048));
    }
  }
  return cfg;
}

void make_tile(Stimulus& stim, const Config& cfg, TileKind kind, Descriptor& tile) {
  const int tx = cfg.out_width / 32 + 1;
  const int tb = (cfg.out_height + 31) / 32;
  tile.tile_x = static_cast<int>(stim.range(0, std::min(63, tx - 1)));
  tile.band = static_cast<int>(stim.range(0, std::min(63, tb - 1)));
  if (stim.chance(0.2)) tile.tile_x = std::min(63, tx - 1 - static_cast<int>(stim.range(0, 1)));
  if (stim.chance(0.2)) tile.band = std::min(63, tb - 1);
  tile.transparent = false;
  tile.poison = false;
  switch (kind) {
    case TileKind::kAffine:
      stim.affine(cfg, tile.eye, tile.g);
      break;
    case TileKind::kExtreme:
      for (auto& row : tile.g)
        for (int64_t& value : row) value = stim.range(-kGiLimit, kGiLimit - 1);
      break;
    default:
      stim.to_tile(stim.pose_homography(cfg, tile.eye), tile.tile_x, tile.band, tile.g);
      break;
  }
  if (kind == TileKind::kCrossing) {
    // w = 0 on a line through a random point of the tile.
    const int64_t ci = stim.range(0, 31);
    const int64_t cj = stim.range(0, 31);
    tile.g[2][0] = stim.range(-(int64_t{1} << 34), int64_t{1} << 34);
    tile.g[2][1] = stim.range(-(int64_t{1} << 34), int64_t{1} << 34);
    tile.g[2][2] = -(tile.g[2][0] * ci + tile.g[2][1] * cj) + stim.range(-1000, 1000);
  } else if (kind == TileKind::kBehind) {
    for (int c = 0; c < 3; ++c) tile.g[2][c] = -tile.g[2][c];
  } else if (kind == TileKind::kAway) {
    // Mirror u or v, which puts the whole tile left of or above the source.
    const int row = static_cast<int>(stim.range(0, 1));
    for (int c = 0; c < 3; ++c) tile.g[row][c] = -tile.g[row][c];
  }
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int rounds = 12;
  int tiles = 40;
  for (int a = 1; a < argc; ++a) {
    const std::string arg = argv[a];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+rounds=", 0) == 0) rounds = std::stoi(arg.substr(10));
    if (arg.rfind("+tiles=", 0) == 0) tiles = std::stoi(arg.substr(7));
  }
  Stimulus stim(seed);
  Harness h(seed);
  h.context = std::make_unique<VerilatedContext>();
  h.context->commandArgs(argc, argv);
  h.context->randReset(2);
  h.dut = std::make_unique<Vatw_warp>(h.context.get());

  bool ok = true;
  long descriptors = 0;
  const TileKind kinds[] = {TileKind::kRealistic, TileKind::kRealistic, TileKind::kRealistic,
                            TileKind::kAffine,    TileKind::kAffine,    TileKind::kCrossing,
                            TileKind::kBehind,    TileKind::kAway,      TileKind::kExtreme};

  // Random rounds, each under its own configuration with random stalls on both sides.
  for (int round = 0; round < rounds; ++round) {
    h.cfg = random_config(stim, round);
    h.apply_config();
    h.dut->rst_n = round == 0 ? 0 : 1;
    if (round == 0) {
      h.dut->s_desc_valid = 0;
      for (int c = 0; c < 5; ++c) h.step();
      h.dut->rst_n = 1;
    }
    h.ready_chance = round % 3 == 2 ? 1.0 : stim.uniform(0.3, 0.95);
    h.desc_chance = stim.uniform(0.3, 1.0);
    for (int t = 0; t < tiles; ++t) {
      Descriptor tile{};
      tile.eye = static_cast<int>(stim.range(0, 1));
      tile.first_of_eye = stim.chance(0.2);
      tile.last_of_band = stim.chance(0.2);
      const TileKind kind = kinds[stim.range(0, 8)];
      make_tile(stim, h.cfg, kind, tile);
      if (stim.chance(0.08)) tile.transparent = true;
      if (stim.chance(0.08)) tile.poison = true;
      for (const Descriptor& d : split_tile(stim, tile)) {
        h.pending.push_back(d);
        ++descriptors;
      }
    }
    if (!h.drain(2000000)) {
      std::printf("round %d did not drain: %zu pairs outstanding\n", round, h.expected.size());
      ok = false;
      break;
    }
  }

  // Throughput: back-to-back 32x32 descriptors with the output always ready.
  double pairs_per_clock = 0;
  if (ok) {
    h.ready_chance = 1.0;
    h.desc_chance = 1.0;
    const int count = 8;
    for (int k = 0; k < count; ++k) {
      Descriptor tile{};
      tile.eye = 0;
      make_tile(stim, h.cfg, TileKind::kRealistic, tile);
      tile.size = 2;
      tile.last_of_tile = true;
      h.pending.push_back(tile);
      ++descriptors;
    }
    const long before = h.pairs_checked;
    h.first_pair_cycle = 0;
    ok = h.drain(100000);
    const long pairs = h.pairs_checked - before;
    pairs_per_clock = static_cast<double>(pairs) / (h.last_pair_cycle - h.first_pair_cycle + 1);
    std::printf("throughput: %ld pairs of %d 32x32 descriptors in %llu cycles, %.4f pairs per clock\n",
                pairs, count, static_cast<unsigned long long>(h.last_pair_cycle - h.first_pair_cycle + 1),
                pairs_per_clock);
    if (pairs != 512L * count || pairs_per_clock < 0.999) ok = false;
  }

  h.dut->final();
  std::printf("warp: %ld descriptors, %ld pairs, lanes sample %ld transparent %ld poisoned %ld "
              "off-frame %ld, x clamp %ld, y clamp %ld, %ld errors\n",
              descriptors, h.pairs_checked, h.lanes_by_kind[0], h.lanes_by_kind[1], h.lanes_by_kind[2],
              h.lanes_by_kind[3], h.clamps[0], h.clamps[1], h.errors);
  const bool covered = h.lanes_by_kind[0] > 0 && h.lanes_by_kind[1] > 0 && h.lanes_by_kind[2] > 0 &&
                       h.lanes_by_kind[3] > 0 && h.clamps[0] > 0 && h.clamps[1] > 0;
  if (ok && h.errors == 0 && covered) {
    std::printf("PASS warp\n");
    return 0;
  }
  std::printf("FAIL warp\n");
  return 1;
}
