#pragma once

#include <array>
#include <cstdint>

namespace atw {

using int128 = __int128;

// SETUP FLOAT
// Value m * 2^e. Every operation rounds once, by floor, to a normalized 32-bit mantissa.
struct SF {
  int32_t m = 0;
  int e = 0;
};

SF sf_norm(int128 x, int e);
SF sf_mul(SF a, SF b);
SF sf_add(SF a, SF b);
SF sf_sub(SF a, SF b);
SF sf_neg(SF a);
SF sf_dot3(SF x0, SF x1, SF x2, SF y0, SF y1, SF y2);
bool sf_normalized(SF a);
long double sf_value(SF a);  // exact for every SF

inline bool operator==(SF a, SF b) { return a.m == b.m && a.e == b.e; }
inline bool operator!=(SF a, SF b) { return !(a == b); }

using Mat3 = std::array<std::array<SF, 3>, 3>;
using Vec3 = std::array<SF, 3>;
using RawMatrix = std::array<int32_t, 9>;  // row-major register words
using GiMatrix = std::array<int64_t, 9>;   // Gi[r][c] at 3 r + c

// INPUTS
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

struct PlaneRecord {
  std::array<int16_t, 3> n{};  // Q1.15
  uint32_t rho = 0;            // 2^-40 per 0.1 mm
};

Mat3 decode_a(const RawMatrix& raw);
Mat3 decode_b(const RawMatrix& raw);
std::array<int64_t, 9> rotation_raw(const Pose& pose);  // scaled by 2^30
Mat3 rotation(const Pose& pose);
Vec3 decode_translation(const Pose& pose);
Vec3 decode_normal(const PlaneRecord& record);
SF decode_rho(const PlaneRecord& record);

// BAND CONSTANTS
struct BandConstants {
  Mat3 r;
  Mat3 m;
  Mat3 p;
  Vec3 a;
};

BandConstants band_constants(const Mat3& a, const Mat3& b, const Pose& pose);

// TILE HOMOGRAPHY
struct TileHomography {
  Vec3 nb;
  Vec3 k;
  Mat3 h;
  Mat3 c;  // adjugate of h
  SF det;
  bool negative = false;  // det mantissa below zero, so G = -C
  Mat3 g;
  Mat3 gt;  // translated to the tile origin
  int emax = 0;
  GiMatrix gi{};
};

TileHomography tile_homography(const BandConstants& band, const Mat3& b, const PlaneRecord& record,
                               unsigned tile_x, unsigned band_index);
GiMatrix gi_from_gt(const Mat3& gt, int* emax = nullptr);

// PIXEL EVALUATION
struct Uvw {
  int64_t u = 0;
  int64_t v = 0;
  int64_t w = 0;
};

constexpr int64_t kLimit48 = int64_t(1) << 47;

// Throws std::range_error when a value leaves 48 bits, which the specification rules out.
Uvw evaluate(const GiMatrix& gi, int i, int j);

// PROJECTION
uint16_t seed_entry(unsigned index);  // from the formula
const std::array<uint16_t, 256>& seed_table();

struct Reciprocal {
  int z = 0;        // Wn = W 2^z
  int64_t d = 0;    // Wn >>> 23
  unsigned index = 0;
  int64_t rc = 0;   // 2^(70 - z) / W
};

Reciprocal reciprocal(int64_t w);  // w > 0

struct Projection {
  bool front = false;
  int32_t uq = 0;  // texels, 8 fraction bits
  int32_t vq = 0;
};

Projection project(int64_t u, int64_t v, int64_t w);
inline Projection project(const Uvw& p) { return project(p.u, p.v, p.w); }

// SAMPLING
struct Sample {
  bool inside = false;
  int32_t x0 = 0;
  int32_t y0 = 0;
  int32_t x1 = 0;
  int32_t y1 = 0;
  unsigned fx = 0;
  unsigned fy = 0;
  bool clamp_x = false;  // x1 = x0
  bool clamp_y = false;  // y1 = y0
};

Sample sample(const Projection& projection, unsigned src_width, unsigned src_height);

// Texels are RGBA8 with R in bits 7:0
uint32_t blend(uint32_t t00, uint32_t t10, uint32_t t01, uint32_t t11, unsigned fx, unsigned fy);

}  // namespace atw
