// Reference arithmetic of pixel evaluation, projection and sampling.
#pragma once

#include <cstdint>
#include <vector>

namespace warp_model {

constexpr int kSample = 0;
constexpr int kTransparent = 1;
constexpr int kPoisoned = 2;
constexpr int kOffFrame = 3;

struct Projection {
  bool front;
  int32_t uq;
  int32_t vq;
};

inline int64_t seed_of(int index) {
  return ((int64_t{1} << 26) + 513 + 2 * index) / (1026 + 4 * index);
}

inline int32_t sat24(__int128 value) {
  const __int128 low = -(__int128{1} << 23);
  const __int128 high = (__int128{1} << 23) - 1;
  if (value < low) return static_cast<int32_t>(low);
  if (value > high) return static_cast<int32_t>(high);
  return static_cast<int32_t>(value);
}

inline Projection project(int64_t u, int64_t v, int64_t w) {
  if (w <= 0) return {false, 0, 0};
  int z = 0;
  while (((w << z) >> 46) == 0) ++z;
  const int64_t normalized = w << z;
  const int64_t d = normalized >> 23;
  const int index = static_cast<int>((d >> 15) & 0xff);
  const int64_t r0 = seed_of(index);
  const int64_t p = d * r0;
  const int64_t e1 = (int64_t{1} << 40) - p;
  const int64_t e2 = e1 >> 16;
  const int64_t f = e2 - (int64_t{1} << 23);
  const int64_t e3 = e2 + ((f * f) >> 23);
  const int64_t rc = (r0 * e3) >> 15;
  const __int128 pu = static_cast<__int128>(u) * rc;
  const __int128 pv = static_cast<__int128>(v) * rc;
  return {true, sat24(((pu >> (61 - z)) + 1) >> 1), sat24(((pv >> (61 - z)) + 1) >> 1)};
}

struct Lane {
  int kind;
  int x0;
  int y0;
  int fx;
  int fy;
  bool x_clamp;
  bool y_clamp;
};

struct Config {
  int out_width;
  int out_height;
  int src_width[2];
  int src_height[2];
};

struct Descriptor {
  int eye;
  int band;
  int tile_x;
  int sub_x;
  int sub_y;
  int size;  // 0, 1 or 2 for 8, 16 or 32 pixels
  bool transparent;
  bool poison;
  bool first_of_eye;
  bool last_of_tile;
  bool last_of_band;
  int64_t g[3][3];
};

struct Pair {
  int eye;
  int band;
  int tile_x;
  int px;
  int py;
  bool first_of_eye;
  bool last_of_tile;
  bool last_of_band;
  Lane lane[2];
};

inline Lane evaluate(const Config& cfg, const Descriptor& desc, int i, int j) {
  Lane lane{};
  if (32 * desc.tile_x + i >= cfg.out_width || 32 * desc.band + j >= cfg.out_height) {
    lane.kind = kOffFrame;
    return lane;
  }
  if (desc.poison) {
    lane.kind = kPoisoned;
    return lane;
  }
  if (desc.transparent) {
    lane.kind = kTransparent;
    return lane;
  }
  const int64_t u = desc.g[0][0] * i + desc.g[0][1] * j + desc.g[0][2];
  const int64_t v = desc.g[1][0] * i + desc.g[1][1] * j + desc.g[1][2];
  const int64_t w = desc.g[2][0] * i + desc.g[2][1] * j + desc.g[2][2];
  const Projection p = project(u, v, w);
  const int width = cfg.src_width[desc.eye];
  const int height = cfg.src_height[desc.eye];
  const bool inside = p.front && p.uq >= 0 && p.uq <= 256 * (width - 1) && p.vq >= 0 &&
                      p.vq <= 256 * (height - 1);
  if (!inside) {
    lane.kind = kTransparent;
    return lane;
  }
  lane.kind = kSample;
  lane.x0 = p.uq >> 8;
  lane.y0 = p.vq >> 8;
  lane.fx = p.uq & 0xff;
  lane.fy = p.vq & 0xff;
  lane.x_clamp = lane.x0 + 1 > width - 1;
  lane.y_clamp = lane.y0 + 1 > height - 1;
  return lane;
}

inline std::vector<Pair> walk(const Config& cfg, const Descriptor& desc) {
  std::vector<Pair> pairs;
  const int n = 8 << desc.size;
  for (int row = 0; row < n; ++row) {
    for (int column = 0; column < n; column += 2) {
      Pair pair{};
      pair.eye = desc.eye;
      pair.band = desc.band;
      pair.tile_x = desc.tile_x;
      pair.px = 8 * desc.sub_x + column;
      pair.py = 8 * desc.sub_y + row;
      const bool first = row == 0 && column == 0;
      const bool last = row == n - 1 && column == n - 2;
      pair.first_of_eye = first && desc.first_of_eye;
      pair.last_of_tile = last && desc.last_of_tile;
      pair.last_of_band = last && desc.last_of_band;
      for (int l = 0; l < 2; ++l) pair.lane[l] = evaluate(cfg, desc, pair.px + l, pair.py);
      pairs.push_back(pair);
    }
  }
  return pairs;
}

}  // namespace warp_model
