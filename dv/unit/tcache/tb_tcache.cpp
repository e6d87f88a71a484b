#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vatw_tcache.h"
#include "verilated.h"

// BUILD PARAMETERS
#ifndef TB_AXI_DATA_WIDTH
#define TB_AXI_DATA_WIDTH 128
#endif
#ifndef TB_MAX_READ_BURSTS
#define TB_MAX_READ_BURSTS 32
#endif
#ifndef TB_TCACHE_KB
#define TB_TCACHE_KB 32
#endif

namespace {

constexpr int kDataWidth = TB_AXI_DATA_WIDTH;
constexpr int kBeatBytes = kDataWidth / 8;
constexpr int kBeatsPerLine = 64 / kBeatBytes;
constexpr int kFillEntries = TB_MAX_READ_BURSTS;
constexpr int kCacheKb = TB_TCACHE_KB;
constexpr int kWinX = kCacheKb == 16 ? 16 : 32;  // window in lines
constexpr int kWinY = kCacheKb == 64 ? 32 : 16;
constexpr int kQueueDepth = 256;
constexpr int kKindSample = 0;

// MEMORY MODEL
// Texel contents depend on eye and band, so a line kept across a first_of_eye
// boundary reads wrong values.
uint32_t g_salt = 0;

uint32_t mix(uint32_t value) {
  value ^= value >> 16;
  value *= 0x7feb352dU;
  value ^= value >> 15;
  value *= 0x846ca68bU;
  value ^= value >> 16;
  return value;
}

uint32_t texel_value(int eye, int band, int x, int y) {
  return mix(g_salt ^ mix((uint32_t)x * 0x9e3779b1U ^ (uint32_t)y * 0x85ebca77U ^
                          (uint32_t)(eye * 64 + band) * 0xc2b2ae3dU));
}

// Read errors are a function of the line address, so every pixel that reads a
// failed line is known without a model of the cache.
std::map<uint64_t, bool> g_error_lines;
int g_error_band_rate = 0;  // per 1024 lines, in bands marked by band % 8 == 7

uint64_t line_key(int eye, int band, int lx, int ly) {
  return ((uint64_t)eye << 40) | ((uint64_t)band << 32) | ((uint64_t)lx << 16) | (uint64_t)ly;
}

bool line_error(int eye, int band, int lx, int ly) {
  auto found = g_error_lines.find(line_key(eye, band, lx, ly));
  if (found != g_error_lines.end()) return found->second;
  if (band % 8 == 7 && g_error_band_rate > 0) {
    return (mix(g_salt * 3 + (uint32_t)line_key(eye, band, lx, ly) * 7 + (uint32_t)(lx * 131)) %
            1024) < (uint32_t)g_error_band_rate;
  }
  return false;
}

// PAIRS AND EXPECTED ENTRIES
struct Lane {
  int kind = 1;
  int x0 = 0;
  int y0 = 0;
  int fx = 0;
  int fy = 0;
  bool x_clamp = false;
  bool y_clamp = false;
};

struct Pair {
  int eye = 0;
  int band = 0;
  int tile_x = 0;
  int px = 0;
  int py = 0;
  bool first_of_eye = false;
  bool last_of_tile = false;
  bool last_of_band = false;
  bool idle_before = false;  // hold valid low for one cycle before this pair
  Lane lane[2];
};

struct Entry {
  int eye, band, tile_x, px, py;
  bool last_of_tile, last_of_band;
  int lane_valid;
  Lane lane[2];
  bool poison[2];
  uint32_t texel[2][4];
  uint64_t serial;
};

void lane_texels(const Lane& lane, int xs[4], int ys[4]) {
  int x1 = lane.x_clamp ? lane.x0 : lane.x0 + 1;
  int y1 = lane.y_clamp ? lane.y0 : lane.y0 + 1;
  for (int t = 0; t < 4; ++t) {
    xs[t] = (t & 1) ? x1 : lane.x0;
    ys[t] = (t & 2) ? y1 : lane.y0;
  }
}

// The split rule of the specification, evaluated on full line coordinates.
bool pair_must_split(const Pair& pair) {
  if (pair.lane[0].kind != kKindSample || pair.lane[1].kind != kKindSample) return false;
  int min_lx = 1 << 20, max_lx = -1, min_ly = 1 << 20, max_ly = -1;
  long bank_line[8];
  for (int b = 0; b < 8; ++b) bank_line[b] = -1;
  bool conflict = false;
  for (int l = 0; l < 2; ++l) {
    int xs[4], ys[4];
    lane_texels(pair.lane[l], xs, ys);
    for (int t = 0; t < 4; ++t) {
      int lx = xs[t] >> 2, ly = ys[t] >> 2;
      min_lx = std::min(min_lx, lx);
      max_lx = std::max(max_lx, lx);
      min_ly = std::min(min_ly, ly);
      max_ly = std::max(max_ly, ly);
      int bank = (xs[t] & 3) + 4 * (ys[t] & 1);
      long line = ((long)lx << 16) | ly;
      if (bank_line[bank] >= 0 && bank_line[bank] != line) conflict = true;
      bank_line[bank] = line;
    }
  }
  return max_lx - min_lx > 1 || max_ly - min_ly > 1 || conflict;
}

Entry make_entry(const Pair& pair, int lane_valid, bool lasts) {
  Entry entry{};
  entry.eye = pair.eye;
  entry.band = pair.band;
  entry.tile_x = pair.tile_x;
  entry.px = pair.px;
  entry.py = pair.py;
  entry.last_of_tile = lasts && pair.last_of_tile;
  entry.last_of_band = lasts && pair.last_of_band;
  entry.lane_valid = lane_valid;
  for (int l = 0; l < 2; ++l) {
    entry.lane[l] = pair.lane[l];
    entry.poison[l] = false;
    int xs[4], ys[4];
    lane_texels(pair.lane[l], xs, ys);
    for (int t = 0; t < 4; ++t) {
      entry.texel[l][t] = texel_value(pair.eye, pair.band, xs[t], ys[t]);
      if (pair.lane[l].kind == kKindSample &&
          line_error(pair.eye, pair.band, xs[t] >> 2, ys[t] >> 2)) {
        entry.poison[l] = true;
      }
    }
    if (pair.lane[l].kind != kKindSample) entry.poison[l] = false;
  }
  return entry;
}

// STIMULUS
std::mt19937_64 g_rng;

int uniform(int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(g_rng);
}

bool chance(int per_mille) { return uniform(0, 999) < per_mille; }

struct Source {
  int eye = 0;
  int band = 0;
  int width = 1920;
  int height = 1080;
  int tile_x = 0;
  int px = 0;
  int py = 0;
  bool first = true;
};

std::deque<Pair> g_pending;    // pairs not yet accepted
std::deque<Entry> g_expected;  // entries in output order
uint64_t g_serial = 0;
long g_pairs_total = 0;
long g_splits = 0;
long g_poison_lanes = 0;
long g_clamped_lanes = 0;
long g_non_sample_lanes = 0;

Lane sample_lane(const Source& source, int uq, int vq) {
  Lane lane;
  int x = uq >> 8, y = vq >> 8;
  if (uq < 0 || vq < 0 || x > source.width - 1 || y > source.height - 1 ||
      (x == source.width - 1 && (uq & 255)) || (y == source.height - 1 && (vq & 255))) {
    lane.kind = 1;
    return lane;
  }
  lane.kind = kKindSample;
  lane.x0 = x;
  lane.y0 = y;
  lane.fx = uq & 255;
  lane.fy = vq & 255;
  lane.x_clamp = x == source.width - 1;
  lane.y_clamp = y == source.height - 1;
  return lane;
}

// A poison override of 0 or 1 replaces the line-address prediction, for
// directed cases in which successive fills of one line differ.
void emit(Source& source, Lane left, Lane right, bool last_of_band = false,
          int poison_override = -1, bool idle_before = false) {
  Pair pair;
  pair.eye = source.eye;
  pair.band = source.band;
  pair.tile_x = source.tile_x;
  pair.px = source.px;
  pair.py = source.py;
  pair.first_of_eye = source.first;
  pair.last_of_tile = (source.px == 30 && source.py == 31) || last_of_band;
  pair.last_of_band = last_of_band;
  pair.lane[0] = left;
  pair.lane[1] = right;
  pair.idle_before = idle_before;
  source.first = false;
  source.px += 2;
  if (source.px == 32) {
    source.px = 0;
    if (++source.py == 32) {
      source.py = 0;
      source.tile_x = (source.tile_x + 1) & 63;
    }
  }
  for (int l = 0; l < 2; ++l) {
    const Lane& lane = pair.lane[l];
    if (lane.kind == kKindSample) {
      g_clamped_lanes += lane.x_clamp || lane.y_clamp;
    } else {
      ++g_non_sample_lanes;
    }
  }
  ++g_pairs_total;
  if (pair_must_split(pair)) {
    ++g_splits;
    g_expected.push_back(make_entry(pair, 1, false));
    g_expected.back().serial = g_serial++;
    g_expected.push_back(make_entry(pair, 2, true));
    g_expected.back().serial = g_serial++;
  } else {
    g_expected.push_back(make_entry(pair, 3, true));
    g_expected.back().serial = g_serial++;
  }
  if (poison_override >= 0) {
    for (auto entry = g_expected.end() - (pair_must_split(pair) ? 2 : 1); entry != g_expected.end();
         ++entry) {
      for (int l = 0; l < 2; ++l) entry->poison[l] = poison_override && pair.lane[l].kind == kKindSample;
    }
  }
  g_pending.push_back(pair);
}

Lane at(const Source& source, int x, int y) {
  return sample_lane(source, x * 256 + uniform(0, 255), y * 256 + uniform(0, 255));
}

Source new_pass(int eye, int band, int width = 1920, int height = 1080) {
  Source source;
  source.eye = eye;
  source.band = band & 63;
  source.width = width;
  source.height = height;
  return source;
}

// A smooth warp: an affine map walked in tile raster order, two pixels a clock.
void warp_pass(Source source, int pairs, int scale_min, int scale_max) {
  double scale = uniform(scale_min, scale_max) / 100.0;
  double angle = uniform(-30, 30) * 3.14159265 / 180.0;
  double du_i = scale * std::cos(angle), dv_i = scale * std::sin(angle);
  double du_j = -dv_i, dv_j = du_i;
  double u0 = uniform(-8, source.width - 24), v0 = uniform(-8, source.height - 24);
  for (int n = 0; n < pairs; ++n) {
    int i = (n % 16) * 2, j = (n / 16) % 32;
    int tile = n / 512;
    double ub = u0 + tile * 32 * du_i, vb = v0 + tile * 32 * dv_i;
    Lane lanes[2];
    for (int l = 0; l < 2; ++l) {
      double u = ub + (i + l) * du_i + j * du_j, v = vb + (i + l) * dv_i + j * dv_j;
      lanes[l] = sample_lane(source, (int)std::floor(u * 256), (int)std::floor(v * 256));
      if (lanes[l].kind != kKindSample) lanes[l].kind = chance(500) ? 1 : uniform(1, 3);
    }
    emit(source, lanes[0], lanes[1], n == pairs - 1 && source.eye == 1);
  }
}

void random_pass(Source source, int pairs, int spread) {
  int cx = uniform(0, source.width - 1), cy = uniform(0, source.height - 1);
  for (int n = 0; n < pairs; ++n) {
    Lane lanes[2];
    for (int l = 0; l < 2; ++l) {
      int x = std::min(source.width - 1, std::max(0, cx + uniform(-spread, spread)));
      int y = std::min(source.height - 1, std::max(0, cy + uniform(-spread, spread)));
      lanes[l] = at(source, x, y);
      if (chance(100)) lanes[l].kind = uniform(1, 3);
    }
    emit(source, lanes[0], lanes[1], n == pairs - 1 && source.eye == 1);
  }
}

// FILL RESPONDER
// Directed cases can give the successive fills of one line their own fate,
// latency and failing beat, and read back how often and when it was fetched.
std::map<uint64_t, std::deque<bool>> g_line_fates;
std::map<uint64_t, int> g_line_latency;
std::map<uint64_t, int> g_line_error_beat;
std::map<uint64_t, int> g_line_fills;
std::map<uint64_t, long> g_line_request_cycle;
std::map<uint64_t, long> g_line_done_cycle;

struct Burst {
  int id;
  int eye, band, lx, ly;
  long ready_cycle;
  int next_beat = 0;
  bool error;
  int error_beat;
  bool directed;
};

std::vector<Burst> g_bursts;
bool g_id_busy[64];
int g_latency_min = 4;
int g_latency_max = 120;
int g_fill_ready_rate = 800;
int g_beat_rate = 900;
int g_texel_ready_rate = 800;
int g_pair_valid_rate = 900;
long g_fills = 0;
long g_error_fills = 0;
int g_max_outstanding = 0;

template <typename T>
void put_words(T& port, const uint32_t* words) {
  port = (uint64_t)words[0] | ((uint64_t)words[1] << 32);
}

template <std::size_t N>
void put_words(VlWide<N>& port, const uint32_t* words) {
  for (std::size_t i = 0; i < N; ++i) port[i] = words[i];
}

// SIMULATION
std::unique_ptr<VerilatedContext> g_context;
std::unique_ptr<Vatw_tcache> g_dut;
long g_cycle = 0;
long g_failures = 0;
long g_entries_checked = 0;
long g_texels_checked = 0;
long g_stall_cycles = 0;
long g_last_pair_cycle = 0;
bool g_latency_probe = false;
long g_hit_latency = 0;

void fail(const std::string& what) {
  if (g_failures < 20) std::printf("cycle %ld: %s\n", g_cycle, what.c_str());
  ++g_failures;
}

void check_entry(const Entry& want) {
  auto& dut = *g_dut;
  char text[256];
  auto expect = [&](const char* field, long seen, long wanted) {
    if (seen != wanted) {
      std::snprintf(text, sizeof text, "entry %lu: %s is %ld, expected %ld",
                    (unsigned long)want.serial, field, seen, wanted);
      fail(text);
    }
  };
  expect("eye", dut.m_texel_eye, want.eye);
  expect("band", dut.m_texel_band, want.band);
  expect("tile_x", dut.m_texel_tile_x, want.tile_x);
  expect("px", dut.m_texel_px, want.px);
  expect("py", dut.m_texel_py, want.py);
  expect("last_of_tile", dut.m_texel_last_of_tile, want.last_of_tile);
  expect("last_of_band", dut.m_texel_last_of_band, want.last_of_band);
  expect("lane_valid", dut.m_texel_lane_valid, want.lane_valid);
  for (int l = 0; l < 2; ++l) {
    if (!((want.lane_valid >> l) & 1)) continue;
    const Lane& lane = want.lane[l];
    std::string prefix = "lane " + std::to_string(l) + " ";
    expect((prefix + "kind").c_str(), (dut.m_texel_kind >> (2 * l)) & 3, lane.kind);
    expect((prefix + "poison").c_str(), (dut.m_texel_poison >> l) & 1, want.poison[l]);
    if (lane.kind != kKindSample) continue;
    expect((prefix + "fx").c_str(), (dut.m_texel_fx >> (8 * l)) & 255, lane.fx);
    expect((prefix + "fy").c_str(), (dut.m_texel_fy >> (8 * l)) & 255, lane.fy);
    if (want.poison[l]) {
      ++g_poison_lanes;
      continue;
    }
    for (int t = 0; t < 4; ++t) {
      uint32_t seen = dut.m_texel_data[l * 4 + t];
      if (seen != want.texel[l][t]) {
        int xs[4], ys[4];
        lane_texels(lane, xs, ys);
        std::snprintf(text, sizeof text,
                      "entry %lu: lane %d texel %d (%d, %d) eye %d band %d is %08x, expected %08x",
                      (unsigned long)want.serial, l, t, xs[t], ys[t], want.eye, want.band, seen,
                      want.texel[l][t]);
        fail(text);
      }
      ++g_texels_checked;
    }
  }
  ++g_entries_checked;
}

// One clock: drive inputs, sample the registered outputs, apply the edge.
void step() {
  auto& dut = *g_dut;

  // pair
  if (!dut.s_pair_valid && !g_pending.empty() && g_pending.front().idle_before) {
    g_pending.front().idle_before = false;
  } else if (!dut.s_pair_valid && !g_pending.empty() && chance(g_pair_valid_rate)) {
    const Pair& pair = g_pending.front();
    dut.s_pair_valid = 1;
    dut.s_pair_eye = pair.eye;
    dut.s_pair_band = pair.band;
    dut.s_pair_tile_x = pair.tile_x;
    dut.s_pair_px = pair.px;
    dut.s_pair_py = pair.py;
    dut.s_pair_first_of_eye = pair.first_of_eye;
    dut.s_pair_last_of_tile = pair.last_of_tile;
    dut.s_pair_last_of_band = pair.last_of_band;
    dut.s_pair_kind = pair.lane[0].kind | (pair.lane[1].kind << 2);
    dut.s_pair_x0 = pair.lane[0].x0 | (pair.lane[1].x0 << 12);
    dut.s_pair_y0 = pair.lane[0].y0 | (pair.lane[1].y0 << 12);
    dut.s_pair_fx = pair.lane[0].fx | (pair.lane[1].fx << 8);
    dut.s_pair_fy = pair.lane[0].fy | (pair.lane[1].fy << 8);
    dut.s_pair_x_clamp = pair.lane[0].x_clamp | (pair.lane[1].x_clamp << 1);
    dut.s_pair_y_clamp = pair.lane[0].y_clamp | (pair.lane[1].y_clamp << 1);
  }

  // fill beat
  dut.s_beat_valid = 0;
  std::vector<int> due;
  for (int i = 0; i < (int)g_bursts.size(); ++i) {
    if (g_bursts[i].ready_cycle <= g_cycle) due.push_back(i);
  }
  int beat_burst = -1;
  if (!due.empty() && chance(g_beat_rate)) {
    beat_burst = due[uniform(0, (int)due.size() - 1)];
    Burst& burst = g_bursts[beat_burst];
    uint32_t words[8] = {};
    for (int w = 0; w < kBeatBytes / 4; ++w) {
      int byte = burst.next_beat * kBeatBytes + 4 * w;
      int tx = (byte / 4) % 4, ty = byte / 16;
      words[w] = burst.error ? (uint32_t)g_rng()
                             : texel_value(burst.eye, burst.band, 4 * burst.lx + tx,
                                           4 * burst.ly + ty);
    }
    dut.s_beat_valid = 1;
    dut.s_beat_id = burst.id;
    dut.s_beat_index = burst.next_beat;
    put_words(dut.s_beat_data, words);
    dut.s_beat_error = burst.error && (burst.next_beat == burst.error_beat ||
                                       (!burst.directed && chance(200)));
    dut.s_beat_last = burst.next_beat == kBeatsPerLine - 1;
  }

  dut.m_fill_ready = chance(g_fill_ready_rate);
  dut.m_texel_ready = chance(g_texel_ready_rate);

  dut.clk = 0;
  dut.eval();

  bool pair_fire = dut.s_pair_valid && dut.s_pair_ready;
  bool fill_fire = dut.m_fill_valid && dut.m_fill_ready;
  bool texel_fire = dut.m_texel_valid && dut.m_texel_ready;
  if (dut.s_pair_valid && !dut.s_pair_ready) ++g_stall_cycles;
  if (pair_fire) g_last_pair_cycle = g_cycle;
  if (g_latency_probe && dut.m_texel_valid) {
    g_hit_latency = g_cycle - g_last_pair_cycle;
    g_latency_probe = false;
  }

  if (fill_fire) {
    Burst burst;
    burst.id = dut.m_fill_id;
    burst.eye = dut.m_fill_eye;
    burst.band = dut.m_fill_band;
    burst.lx = dut.m_fill_lx;
    burst.ly = dut.m_fill_ly;
    burst.ready_cycle = g_cycle + uniform(g_latency_min, g_latency_max);
    uint64_t key = line_key(burst.eye, burst.band, burst.lx, burst.ly);
    burst.error = line_error(burst.eye, burst.band, burst.lx, burst.ly);
    burst.error_beat = uniform(0, kBeatsPerLine - 1);
    burst.directed = false;
    auto fates = g_line_fates.find(key);
    if (fates != g_line_fates.end() && !fates->second.empty()) {
      burst.error = fates->second.front();
      fates->second.pop_front();
      burst.directed = true;
    }
    if (g_line_error_beat.count(key)) {
      burst.error_beat = std::min(g_line_error_beat[key], kBeatsPerLine - 1);
      burst.directed = true;
    }
    if (g_line_latency.count(key)) burst.ready_cycle = g_cycle + g_line_latency[key];
    ++g_line_fills[key];
    g_line_request_cycle[key] = g_cycle;
    if (burst.id >= kFillEntries || g_id_busy[burst.id]) {
      fail("fill request with an index that is out of range or still in flight");
    }
    g_id_busy[burst.id & 63] = true;
    g_bursts.push_back(burst);
    ++g_fills;
    g_error_fills += burst.error;
    g_max_outstanding = std::max(g_max_outstanding, (int)g_bursts.size());
  }

  if (texel_fire) {
    if (g_expected.empty()) {
      fail("texel entry with none expected");
    } else {
      check_entry(g_expected.front());
      g_expected.pop_front();
    }
  }

  dut.clk = 1;
  dut.eval();
  ++g_cycle;

  if (pair_fire) {
    g_pending.pop_front();
    dut.s_pair_valid = 0;
  }
  if (beat_burst >= 0) {
    Burst& burst = g_bursts[beat_burst];
    if (++burst.next_beat == kBeatsPerLine) {
      g_id_busy[burst.id & 63] = false;
      g_line_done_cycle[line_key(burst.eye, burst.band, burst.lx, burst.ly)] = g_cycle;
      g_bursts.erase(g_bursts.begin() + beat_burst);
    }
  }
}

void reset() {
  auto& dut = *g_dut;
  dut.rst_n = 0;
  dut.s_pair_valid = 0;
  dut.s_beat_valid = 0;
  dut.m_fill_ready = 0;
  dut.m_texel_ready = 0;
  for (int i = 0; i < 4; ++i) {
    dut.clk = 0;
    dut.eval();
    dut.clk = 1;
    dut.eval();
  }
  dut.rst_n = 1;
}

// Runs until every pair is out or the cycle budget is spent.
bool drain(long budget) {
  long limit = g_cycle + budget;
  while ((!g_pending.empty() || !g_expected.empty()) && g_cycle < limit && !Verilated::gotFinish()) {
    step();
  }
  if (!g_pending.empty() || !g_expected.empty()) {
    fail("timeout with " + std::to_string(g_pending.size()) + " pairs unsent and " +
         std::to_string(g_expected.size()) + " entries missing");
    return false;
  }
  for (int i = 0; i < 8; ++i) step();
  return true;
}

void set_rates(int pair_valid, int fill_ready, int beat, int texel_ready, int lat_min,
               int lat_max) {
  g_pair_valid_rate = pair_valid;
  g_fill_ready_rate = fill_ready;
  g_beat_rate = beat;
  g_texel_ready_rate = texel_ready;
  g_latency_min = lat_min;
  g_latency_max = lat_max;
}

// DIRECTED CASES
int g_band = 0;

int next_band() {
  g_band = (g_band + 1) & 63;
  if (g_band % 8 == 7) g_band = (g_band + 1) & 63;
  return g_band;
}

void case_adjacent() {
  Source source = new_pass(0, next_band());
  for (int n = 0; n < 200; ++n) {
    int x = uniform(0, 1900), y = uniform(0, 1070);
    emit(source, at(source, x, y), at(source, x + (n & 1), y));
  }
}

void case_row_offset() {
  Source source = new_pass(1, next_band());
  for (int n = 0; n < 200; ++n) {
    int x = uniform(0, 1900), y = uniform(0, 1060);
    switch (n % 4) {
      case 0: emit(source, at(source, x, y), at(source, x, y + 5)); break;     // rows of lines
      case 1: emit(source, at(source, x, y), at(source, x + 4, y)); break;     // same banks
      case 2: emit(source, at(source, x, y), at(source, x + 1, y + 2)); break;  // bank halves
      default: emit(source, at(source, x, y), at(source, x + 9, y + 1)); break;
    }
  }
}

void case_clamps() {
  int width = uniform(2, 300), height = uniform(2, 300);
  Source source = new_pass(0, next_band(), width, height);
  for (int n = 0; n < 200; ++n) {
    Lane lanes[2];
    for (int l = 0; l < 2; ++l) {
      int x = chance(500) ? width - 1 : uniform(std::max(0, width - 6), width - 1);
      int y = chance(500) ? height - 1 : uniform(std::max(0, height - 6), height - 1);
      Lane lane = sample_lane(source, x * 256 + ((x == width - 1) ? 0 : uniform(0, 255)),
                              y * 256 + ((y == height - 1) ? 0 : uniform(0, 255)));
      lanes[l] = lane;
    }
    emit(source, lanes[0], lanes[1]);
  }
}

void case_slot_conflicts() {
  Source source = new_pass(1, next_band());
  int x = uniform(0, 600), y = uniform(0, 400);
  for (int n = 0; n < 300; ++n) {
    int k = uniform(0, 3);
    int cx = x + (k & 1) * 4 * kWinX, cy = y + (k >> 1) * 4 * kWinY;
    emit(source, at(source, cx, cy), at(source, cx + 1, cy));
  }
}

void case_evict_in_flight() {
  int old_min = g_latency_min, old_max = g_latency_max;
  g_latency_min = 150;
  g_latency_max = 300;
  Source source = new_pass(0, next_band());
  for (int n = 0; n < 40; ++n) {
    int x = uniform(0, 1000) & ~3, y = uniform(0, 900) & ~3;
    Lane a = at(source, x, y), b = at(source, x + 4 * kWinX, y);
    emit(source, a, a);
    emit(source, b, b);
    emit(source, a, a);
    emit(source, b, b);
  }
  drain(200000);
  g_latency_min = old_min;
  g_latency_max = old_max;
}

void case_all_fills_held() {
  int old_min = g_latency_min, old_max = g_latency_max;
  g_latency_min = 400;
  g_latency_max = 600;
  Source source = new_pass(1, next_band());
  for (int n = 0; n < 3 * kFillEntries; ++n) {
    int x = uniform(0, 1900), y = uniform(0, 1070);
    emit(source, at(source, x, y), at(source, x + 1, y));
  }
  drain(400000);
  g_latency_min = old_min;
  g_latency_max = old_max;
}

// Output held back while hits stream in: the queue fills and the tag stage stalls.
long g_queue_peak = 0;

void case_queue_full() {
  Source source = new_pass(0, next_band());
  int x = uniform(0, 1800) & ~7, y = uniform(0, 1000) & ~7;
  for (int n = 0; n < 600; ++n) {
    int cx = x + (n % 4), cy = y + ((n / 4) % 4);
    emit(source, at(source, cx, cy), at(source, cx, cy));
  }
  int old_ready = g_texel_ready_rate;
  int old_valid = g_pair_valid_rate;
  g_texel_ready_rate = 0;
  g_pair_valid_rate = 1000;
  long accepted_before = (long)g_pending.size();
  for (int n = 0; n < 2000; ++n) step();
  g_queue_peak = accepted_before - (long)g_pending.size();
  if (g_queue_peak < kQueueDepth || g_pending.empty()) {
    fail("queue did not hold " + std::to_string(kQueueDepth) + " entries before stalling (" +
         std::to_string(g_queue_peak) + ")");
  }
  g_texel_ready_rate = old_ready;
  g_pair_valid_rate = old_valid;
  drain(100000);
}

// Same coordinates in two eyes and then in the next band, with other contents.
void case_eye_invalidate() {
  int band = next_band();
  int later_band = next_band();
  std::vector<std::pair<int, int>> points;
  for (int n = 0; n < 64; ++n) points.push_back({uniform(0, 200), uniform(0, 200)});
  for (int pass = 0; pass < 4; ++pass) {
    Source source = new_pass(pass & 1, pass < 2 ? band : later_band);
    for (auto& point : points) {
      emit(source, at(source, point.first, point.second),
           at(source, point.first + 1, point.second));
    }
  }
}

// DR2: one pixel misses a failed line, later pixels hit it and must read poison too.
void case_poison_hits() {
  Source source = new_pass(1, next_band());
  for (int n = 0; n < 20; ++n) {
    int x = uniform(0, 1800), y = uniform(0, 1000);
    g_error_lines[line_key(source.eye, source.band, x >> 2, y >> 2)] = true;
    for (int k = 0; k < 6; ++k) {
      emit(source, at(source, x, y), at(source, x + uniform(-3, 3), y + uniform(-3, 3)));
    }
  }
}

// Hit throughput and latency on a warm window, with no backpressure.
double g_hit_rate = 0;

void case_hit_rate() {
  set_rates(1000, 1000, 1000, 1000, 4, 20);
  Source source = new_pass(0, next_band());
  int x = uniform(0, 1800) & ~3, y = uniform(0, 1000) & ~3;
  for (int n = 0; n < 16; ++n) emit(source, at(source, x + n % 4, y + n / 4), at(source, x + n % 4, y + n / 4));
  drain(10000);

  // latency of one hit after idle
  emit(source, at(source, x, y), at(source, x + 1, y));
  g_latency_probe = true;
  drain(1000);
  long start = g_cycle;

  const int count = 2000;
  for (int n = 0; n < count; ++n) {
    int cx = x + uniform(0, 2), cy = y + uniform(0, 2);
    emit(source, at(source, cx, cy), at(source, cx + 1, cy));
  }
  long first_out = -1, last_out = 0, outputs = 0;
  while (!g_expected.empty() && g_cycle < start + 100000) {
    bool fire = g_dut->m_texel_valid && g_dut->m_texel_ready;
    step();
    if (fire) {
      if (first_out < 0) first_out = g_cycle;
      last_out = g_cycle;
      ++outputs;
    }
  }
  g_hit_rate = outputs > 1 ? (double)(outputs - 1) / (double)(last_out - first_out) : 0;
  if (g_hit_rate < 0.99) fail("hit throughput below one entry per clock");
}


// PROTOCOL MODEL CASES
// Each case follows a counterexample or derived test of the fill protocol
// models. Lines A and B conflict in one slot and C sits in another tag bank.
Lane in_line(const Source& source, int lx, int ly) {
  return sample_lane(source, (4 * lx + 1) * 256 + uniform(0, 255), (4 * ly + 1) * 256 + uniform(0, 255));
}

int fills_of(const Source& source, int lx, int ly) {
  return g_line_fills[line_key(source.eye, source.band, lx, ly)];
}

void expect_fills(const char* name, const Source& source, int lx, int ly, int count) {
  int seen = fills_of(source, lx, ly);
  if (seen != count) {
    fail(std::string(name) + ": line fetched " + std::to_string(seen) + " times, expected " +
         std::to_string(count));
  }
}

// Poison on a hit (DR2): the second beat of C's only fill fails.
void case_poison_on_hit() {
  set_rates(1000, 1000, 1000, 1000, 20, 40);
  Source source = new_pass(0, next_band());
  int lx = uniform(0, 400), ly = uniform(0, 200);
  uint64_t key = line_key(source.eye, source.band, lx, ly);
  g_line_fates[key] = {true};
  g_line_error_beat[key] = 1;
  emit(source, in_line(source, lx, ly), in_line(source, lx, ly), false, 1);
  emit(source, in_line(source, lx, ly), in_line(source, lx, ly), false, 1);
  drain(10000);
  expect_fills("poison on a hit", source, lx, ly, 1);
}

// Back-to-back lookups of one uncached line: one fill, the second entry hits.
void case_back_to_back() {
  set_rates(1000, 1000, 1000, 1000, 20, 40);
  Source source = new_pass(1, next_band());
  int lx = uniform(0, 400), ly = uniform(0, 200);
  emit(source, in_line(source, lx, ly), in_line(source, lx, ly));
  emit(source, in_line(source, lx, ly), in_line(source, lx, ly));
  drain(10000);
  expect_fills("back-to-back lookup", source, lx, ly, 1);
}

// A, one idle cycle, B in A's slot, then A directly behind B: three fills.
void case_conflict_behind_miss() {
  set_rates(1000, 1000, 1000, 1000, 20, 40);
  Source source = new_pass(0, next_band());
  int lx = uniform(0, 400), ly = uniform(0, 200);
  emit(source, in_line(source, lx, ly), in_line(source, lx, ly));
  emit(source, in_line(source, lx + kWinX, ly), in_line(source, lx + kWinX, ly), false, -1, true);
  emit(source, in_line(source, lx, ly), in_line(source, lx, ly));
  drain(10000);
  expect_fills("conflict behind a miss", source, lx, ly, 2);
  expect_fills("conflict behind a miss", source, lx + kWinX, ly, 1);
}

// A lookup directly behind a band clear must not hit the old band's line.
void case_clear_bypass() {
  set_rates(1000, 1000, 1000, 1000, 20, 40);
  int lx = uniform(0, 400), ly = uniform(0, 200);
  Source first = new_pass(1, next_band());
  emit(first, in_line(first, lx, ly), in_line(first, lx, ly));
  emit(first, in_line(first, lx, ly), in_line(first, lx, ly));
  Source second = new_pass(1, next_band());
  emit(second, in_line(second, lx + 1, ly), in_line(second, lx + 1, ly));
  emit(second, in_line(second, lx, ly), in_line(second, lx, ly));
  Source third = new_pass(1, next_band());
  emit(third, in_line(third, lx, ly), in_line(third, lx, ly));
  emit(third, in_line(third, lx, ly), in_line(third, lx, ly));
  drain(10000);
  expect_fills("lookup behind a clear", first, lx, ly, 1);
  expect_fills("lookup behind a clear", second, lx, ly, 1);
  expect_fills("lookup behind a clear", third, lx, ly, 1);
}

// Refill after an error: hits after the failed fill read poison, hits after
// the refill read clean data.
void case_refill_after_error() {
  set_rates(1000, 1000, 1000, 1000, 20, 200);
  Source source = new_pass(0, next_band());
  int lx = uniform(0, 400), ly = uniform(0, 200);
  g_line_fates[line_key(source.eye, source.band, lx, ly)] = {true, false};
  for (int n = 0; n < 4; ++n) emit(source, in_line(source, lx, ly), in_line(source, lx, ly), false, 1);
  emit(source, in_line(source, lx + kWinX, ly), in_line(source, lx + kWinX, ly), false, 0);
  for (int n = 0; n < 4; ++n) emit(source, in_line(source, lx, ly), in_line(source, lx, ly), false, 0);
  drain(10000);
  expect_fills("refill after an error", source, lx, ly, 2);
}

// Queue full while the head waits for its fill.
void case_queue_full_behind_miss() {
  set_rates(1000, 1000, 1000, 1000, 10, 20);
  Source source = new_pass(1, next_band());
  int lx = uniform(0, 400), ly = uniform(0, 200);
  emit(source, in_line(source, lx, ly), in_line(source, lx, ly));
  drain(10000);
  g_line_latency[line_key(source.eye, source.band, lx + 1, ly)] = 3000;
  emit(source, in_line(source, lx + 1, ly), in_line(source, lx + 1, ly));
  for (int n = 0; n < 2 * kQueueDepth; ++n) {
    emit(source, in_line(source, lx, ly), in_line(source, lx, ly));
  }
  long stalls_before = g_stall_cycles;
  drain(20000);
  if (g_stall_cycles - stalls_before < 1000) fail("queue full behind a miss: tag stage did not stall");
}

// A two-line entry with every fill entry but one held stalls whole and moves on
// only after a commit.
void case_two_line_stall() {
  set_rates(1000, 1000, 1000, 1000, 10, 20);
  Source source = new_pass(0, next_band());
  int lx = uniform(0, 100) * 2, ly = uniform(0, 100);
  long first_done = 1L << 40;
  std::vector<uint64_t> held;
  for (int n = 0; n < kFillEntries - 1; ++n) {
    int hx = lx + 2 + (n % 16) * 2, hy = ly + 2 + (n / 16);
    held.push_back(line_key(source.eye, source.band, hx, hy));
    g_line_latency[held.back()] = 1500;
    emit(source, in_line(source, hx, hy), in_line(source, hx, hy));
  }
  Lane left = sample_lane(source, (4 * lx + 2) * 256, (4 * ly + 1) * 256);
  Lane right = sample_lane(source, (4 * lx + 4) * 256, (4 * ly + 1) * 256);
  emit(source, left, right);
  drain(20000);
  for (uint64_t key : held) first_done = std::min(first_done, g_line_done_cycle[key]);
  long requested = g_line_request_cycle[line_key(source.eye, source.band, lx, ly)];
  if (requested <= first_done) fail("two-line entry allocated before a fill entry was freed");
  expect_fills("two-line entry", source, lx, ly, 1);
  expect_fills("two-line entry", source, lx + 1, ly, 1);
}

// Abort: requests not yet taken by fetch are dropped, issued reads finish
// (one with DECERR) with nobody waiting, then one cycle of engine reset. The
// cache must start clean, with every fill index free.
void case_abort() {
  set_rates(1000, 1000, 1000, 500, 200, 300);
  Source source = new_pass(1, next_band());
  int lx = uniform(0, 400), ly = uniform(0, 200);
  g_line_fates[line_key(source.eye, source.band, lx, ly)] = {true};
  for (int n = 0; n < 6; ++n) {
    emit(source, in_line(source, lx + 3 * n, ly), in_line(source, lx + 3 * n, ly), false,
         n == 0 ? 1 : 0);
  }
  long fills_before = g_fills;
  while (g_fills < fills_before + 2) step();
  g_fill_ready_rate = 0;
  while (!g_pending.empty()) step();
  for (int n = 0; n < 20; ++n) step();
  g_texel_ready_rate = 1000;
  while (!g_bursts.empty()) step();
  for (int n = 0; n < 10; ++n) step();
  g_dut->rst_n = 0;
  g_dut->s_pair_valid = 0;
  step();
  g_dut->rst_n = 1;
  g_expected.clear();
  case_back_to_back();
  case_refill_after_error();
}

}  // namespace

int main(int argc, char** argv) {
  g_context = std::make_unique<VerilatedContext>();
  g_context->commandArgs(argc, argv);
  uint64_t seed = 1;
  long random_passes = 24;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg.rfind("+passes=", 0) == 0) random_passes = std::strtol(arg.c_str() + 8, nullptr, 0);
  }
  g_rng.seed(seed);
  g_salt = (uint32_t)mix((uint32_t)seed * 0x2545F491U);
  g_dut = std::make_unique<Vatw_tcache>(g_context.get());
  reset();

  // directed
  case_hit_rate();
  set_rates(900, 800, 900, 800, 4, 120);
  case_adjacent();
  case_row_offset();
  case_clamps();
  case_slot_conflicts();
  drain(200000);
  case_evict_in_flight();
  case_all_fills_held();
  int held_peak = g_max_outstanding;
  case_queue_full();
  case_eye_invalidate();
  case_poison_hits();
  drain(200000);
  case_poison_on_hit();
  case_back_to_back();
  case_conflict_behind_miss();
  case_clear_bypass();
  case_refill_after_error();
  case_queue_full_behind_miss();
  case_two_line_stall();
  case_abort();

  // random
  g_error_band_rate = 40;
  for (long pass = 0; pass < random_passes && g_failures == 0; ++pass) {
    set_rates(uniform(300, 1000), uniform(200, 1000), uniform(300, 1000), uniform(100, 1000),
              uniform(2, 20), uniform(20, 300));
    int band = (pass % 5 == 4) ? ((g_band | 7) & 63) : next_band();
    for (int eye = 0; eye < 2; ++eye) {
      Source source = new_pass(eye, band, uniform(64, 2048), uniform(64, 1080));
      if (chance(700)) {
        warp_pass(source, uniform(200, 1500), 40, 250);
      } else {
        random_pass(source, uniform(100, 600), uniform(2, 200));
      }
    }
    drain(400000);
  }

  std::printf(
      "tcache AXI %d, fill entries %d, %d KB, seed %lu: %ld pairs, %ld entries, %ld texels, "
      "%ld splits, %ld clamped and %ld non-sample lanes, %ld poisoned lanes, %ld fills "
      "(%ld failed), %ld cycles\n",
      kDataWidth, kFillEntries, kCacheKb, (unsigned long)seed, g_pairs_total, g_entries_checked,
      g_texels_checked, g_splits, g_clamped_lanes, g_non_sample_lanes, g_poison_lanes, g_fills,
      g_error_fills, g_cycle);
  std::printf(
      "tcache hit latency %ld cycles, hit throughput %.3f entries per clock, %d fills in flight "
      "at most, %ld entries taken with the output held\n",
      g_hit_latency, g_hit_rate, held_peak, g_queue_peak);
  if (held_peak < kFillEntries) fail("fill entries were never all held");
  g_dut->final();
  std::printf("%s\n", g_failures == 0 ? "PASS" : "FAIL");
  return g_failures == 0 ? 0 : 1;
}
