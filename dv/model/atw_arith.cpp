#include "atw_arith.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>
#include <string>

namespace atw {

namespace {

int bit_length(unsigned __int128 x) {
  uint64_t high = uint64_t(x >> 64);
  uint64_t low = uint64_t(x);
  if (high) return 128 - __builtin_clzll(high);
  if (low) return 64 - __builtin_clzll(low);
  return 0;
}

// Arithmetic right shift that saturates to 0 or -1 for any large count
int128 shift_right(int128 x, int count) {
  return x >> std::min(count, 127);
}

int32_t sat24(int128 x) {
  const int128 low = -(int128(1) << 23);
  const int128 high = (int128(1) << 23) - 1;
  return int32_t(std::clamp(x, low, high));
}

void check48(int64_t x, const char* what) {
  if (x < -kLimit48 || x >= kLimit48) throw std::range_error(std::string(what) + " leaves 48 bits");
}

}  // namespace

// SETUP FLOAT
SF sf_norm(int128 x, int e) {
  if (x == 0) return {};
  unsigned __int128 magnitude = x > 0 ? (unsigned __int128)x : (unsigned __int128)(~x);
  int width = bit_length(magnitude) + 1;
  int s = width - 32;
  int128 m = s > 0 ? x >> s : x * (int128(1) << -s);
  SF result{int32_t(m), e + s};
  if (result.e < -2048 || result.e > 2047) throw std::range_error("SF exponent leaves 12 bits");
  return result;
}

SF sf_mul(SF a, SF b) {
  if (a.m == 0 || b.m == 0) return {};
  return sf_norm(int128(int64_t(a.m) * int64_t(b.m)), a.e + b.e);
}

namespace {

SF add_signed(SF a, int128 mb, int eb) {
  if (mb == 0) return a;
  if (a.m == 0) return sf_norm(mb, eb);
  int h = std::max(a.e, eb);
  int128 xa = shift_right(int128(a.m) * (int128(1) << 32), h - a.e);
  int128 xb = shift_right(mb * (int128(1) << 32), h - eb);
  return sf_norm(xa + xb, h - 32);
}

}  // namespace

SF sf_add(SF a, SF b) { return add_signed(a, b.m, b.e); }
SF sf_sub(SF a, SF b) { return add_signed(a, -int128(b.m), b.e); }
SF sf_neg(SF a) { return sf_norm(-int128(a.m), a.e); }

SF sf_dot3(SF x0, SF x1, SF x2, SF y0, SF y1, SF y2) {
  return sf_add(sf_add(sf_mul(x0, y0), sf_mul(x1, y1)), sf_mul(x2, y2));
}

bool sf_normalized(SF a) {
  if (a.m == 0) return a.e == 0;
  return (a.m >= (1 << 30)) || (a.m < -(1 << 30));
}

long double sf_value(SF a) { return std::ldexp((long double)a.m, a.e); }

// INPUTS
namespace {

Mat3 decode_matrix(const RawMatrix& raw, int exponent) {
  Mat3 out;
  for (int k = 0; k < 9; ++k) out[k / 3][k % 3] = sf_norm(raw[k], exponent);
  return out;
}

}  // namespace

Mat3 decode_a(const RawMatrix& raw) { return decode_matrix(raw, -16); }
Mat3 decode_b(const RawMatrix& raw) { return decode_matrix(raw, -28); }

std::array<int64_t, 9> rotation_raw(const Pose& pose) {
  const int64_t w = pose.qw, x = pose.qx, y = pose.qy, z = pose.qz;
  const int64_t one = int64_t(1) << 30;
  return {one - 2 * (y * y + z * z), 2 * (x * y - w * z),         2 * (x * z + w * y),
          2 * (x * y + w * z),       one - 2 * (x * x + z * z),   2 * (y * z - w * x),
          2 * (x * z - w * y),       2 * (y * z + w * x),         one - 2 * (x * x + y * y)};
}

Mat3 rotation(const Pose& pose) {
  std::array<int64_t, 9> raw = rotation_raw(pose);
  Mat3 out;
  for (int k = 0; k < 9; ++k) out[k / 3][k % 3] = sf_norm(raw[k], -30);
  return out;
}

Vec3 decode_translation(const Pose& pose) {
  return {sf_norm(pose.tx, 0), sf_norm(pose.ty, 0), sf_norm(pose.tz, 0)};
}

Vec3 decode_normal(const PlaneRecord& record) {
  return {sf_norm(record.n[0], -15), sf_norm(record.n[1], -15), sf_norm(record.n[2], -15)};
}

SF decode_rho(const PlaneRecord& record) { return sf_norm(int128(record.rho), -40); }

// BAND CONSTANTS
BandConstants band_constants(const Mat3& a, const Mat3& b, const Pose& pose) {
  BandConstants out;
  out.r = rotation(pose);
  Vec3 t = decode_translation(pose);
  const Mat3& r = out.r;
  for (int row = 0; row < 3; ++row)
    for (int col = 0; col < 3; ++col)
      out.m[row][col] = sf_dot3(a[row][0], a[row][1], a[row][2], r[0][col], r[1][col], r[2][col]);
  for (int row = 0; row < 3; ++row)
    for (int col = 0; col < 3; ++col)
      out.p[row][col] = sf_dot3(out.m[row][0], out.m[row][1], out.m[row][2], b[0][col], b[1][col],
                                b[2][col]);
  for (int row = 0; row < 3; ++row)
    out.a[row] = sf_dot3(a[row][0], a[row][1], a[row][2], t[0], t[1], t[2]);
  return out;
}

// TILE HOMOGRAPHY
GiMatrix gi_from_gt(const Mat3& gt, int* emax_out) {
  bool any = false;
  int emax = 0;
  for (const auto& row : gt)
    for (SF entry : row)
      if (entry.m != 0) {
        emax = any ? std::max(emax, entry.e) : entry.e;
        any = true;
      }

  GiMatrix gi{};
  for (int k = 0; k < 9; ++k) {
    SF entry = gt[k / 3][k % 3];
    if (entry.m == 0) continue;
    int sh = entry.e - emax + 9;
    if (sh >= 0) {
      gi[k] = int64_t(entry.m) * (int64_t(1) << sh);
    } else {
      int k_shift = -sh;
      gi[k] = k_shift >= 32 ? 0 : (int64_t(entry.m) + (int64_t(1) << (k_shift - 1))) >> k_shift;
    }
  }
  if (emax_out) *emax_out = emax;
  return gi;
}

TileHomography tile_homography(const BandConstants& band, const Mat3& b, const PlaneRecord& record,
                               unsigned tile_x, unsigned band_index) {
  TileHomography out;
  Vec3 n = decode_normal(record);
  SF rho = decode_rho(record);

  for (int c = 0; c < 3; ++c) {
    out.nb[c] = sf_dot3(n[0], n[1], n[2], b[0][c], b[1][c], b[2][c]);
    out.k[c] = sf_mul(rho, out.nb[c]);
  }
  for (int r = 0; r < 3; ++r)
    for (int c = 0; c < 3; ++c) out.h[r][c] = sf_sub(band.p[r][c], sf_mul(band.a[r], out.k[c]));

  // Adjugate
  const Mat3& h = out.h;
  auto cross = [](SF p, SF q, SF r, SF s) { return sf_sub(sf_mul(p, q), sf_mul(r, s)); };
  out.c[0][0] = cross(h[1][1], h[2][2], h[1][2], h[2][1]);
  out.c[0][1] = cross(h[0][2], h[2][1], h[0][1], h[2][2]);
  out.c[0][2] = cross(h[0][1], h[1][2], h[0][2], h[1][1]);
  out.c[1][0] = cross(h[1][2], h[2][0], h[1][0], h[2][2]);
  out.c[1][1] = cross(h[0][0], h[2][2], h[0][2], h[2][0]);
  out.c[1][2] = cross(h[0][2], h[1][0], h[0][0], h[1][2]);
  out.c[2][0] = cross(h[1][0], h[2][1], h[1][1], h[2][0]);
  out.c[2][1] = cross(h[0][1], h[2][0], h[0][0], h[2][1]);
  out.c[2][2] = cross(h[0][0], h[1][1], h[0][1], h[1][0]);

  out.det = sf_add(sf_add(sf_mul(h[0][0], out.c[0][0]), sf_mul(h[0][1], out.c[1][0])),
                   sf_mul(h[0][2], out.c[2][0]));
  out.negative = out.det.m < 0;
  for (int r = 0; r < 3; ++r)
    for (int c = 0; c < 3; ++c) out.g[r][c] = out.negative ? sf_neg(out.c[r][c]) : out.c[r][c];

  // Tile origin
  SF x0 = sf_norm(32 * int128(tile_x), 0);
  SF y0 = sf_norm(32 * int128(band_index), 0);
  for (int r = 0; r < 3; ++r) {
    out.gt[r][0] = out.g[r][0];
    out.gt[r][1] = out.g[r][1];
    out.gt[r][2] = sf_add(sf_add(sf_mul(out.g[r][0], x0), sf_mul(out.g[r][1], y0)), out.g[r][2]);
  }
  out.gi = gi_from_gt(out.gt, &out.emax);
  return out;
}

// PIXEL EVALUATION
Uvw evaluate(const GiMatrix& gi, int i, int j) {
  Uvw out;
  int64_t* values[3] = {&out.u, &out.v, &out.w};
  static const char* names[3] = {"U", "V", "W"};
  for (int r = 0; r < 3; ++r) {
    int128 x = int128(gi[3 * r]) * i + int128(gi[3 * r + 1]) * j + gi[3 * r + 2];
    if (x < -int128(kLimit48) || x >= int128(kLimit48))
      throw std::range_error(std::string(names[r]) + " leaves 48 bits");
    *values[r] = int64_t(x);
  }
  return out;
}

// PROJECTION
uint16_t seed_entry(unsigned index) {
  return uint16_t(((int64_t(1) << 26) + 513 + 2 * int64_t(index)) / (1026 + 4 * int64_t(index)));
}

const std::array<uint16_t, 256>& seed_table() {
  static const std::array<uint16_t, 256> table = [] {
    std::array<uint16_t, 256> t{};
    for (unsigned i = 0; i < 256; ++i) t[i] = seed_entry(i);
    return t;
  }();
  return table;
}

Reciprocal reciprocal(int64_t w) {
  if (w <= 0 || w >= kLimit48) throw std::range_error("reciprocal of W out of range");
  Reciprocal out;
  int lead = 63 - __builtin_clzll(uint64_t(w));
  out.z = 46 - lead;
  int64_t wn = w << out.z;
  out.d = wn >> 23;
  out.index = unsigned(out.d >> 15) & 0xff;
  int64_t r0 = seed_table()[out.index];
  int64_t p = out.d * r0;
  int64_t e1 = (int64_t(1) << 40) - p;
  int64_t e2 = e1 >> 16;
  int64_t f = e2 - (int64_t(1) << 23);
  int64_t e3 = e2 + ((f * f) >> 23);
  out.rc = (r0 * e3) >> 15;
  return out;
}

Projection project(int64_t u, int64_t v, int64_t w) {
  check48(u, "U");
  check48(v, "V");
  check48(w, "W");
  Projection out;
  out.front = w > 0;
  if (!out.front) return out;
  Reciprocal rec = reciprocal(w);
  int shift = 61 - rec.z;
  out.uq = sat24(((int128(u) * rec.rc >> shift) + 1) >> 1);
  out.vq = sat24(((int128(v) * rec.rc >> shift) + 1) >> 1);
  return out;
}

// SAMPLING
Sample sample(const Projection& projection, unsigned src_width, unsigned src_height) {
  Sample out;
  const int64_t u_max = 256 * (int64_t(src_width) - 1);
  const int64_t v_max = 256 * (int64_t(src_height) - 1);
  out.inside = projection.front && projection.uq >= 0 && projection.uq <= u_max &&
               projection.vq >= 0 && projection.vq <= v_max;
  if (!out.inside) return out;
  out.x0 = projection.uq >> 8;
  out.y0 = projection.vq >> 8;
  out.fx = unsigned(projection.uq) & 0xff;
  out.fy = unsigned(projection.vq) & 0xff;
  out.x1 = std::min<int32_t>(out.x0 + 1, int32_t(src_width) - 1);
  out.y1 = std::min<int32_t>(out.y0 + 1, int32_t(src_height) - 1);
  out.clamp_x = out.x1 == out.x0;
  out.clamp_y = out.y1 == out.y0;
  return out;
}

uint32_t blend(uint32_t t00, uint32_t t10, uint32_t t01, uint32_t t11, unsigned fx, unsigned fy) {
  uint32_t out = 0;
  for (int shift = 0; shift < 32; shift += 8) {
    uint32_t c00 = (t00 >> shift) & 0xff, c10 = (t10 >> shift) & 0xff;
    uint32_t c01 = (t01 >> shift) & 0xff, c11 = (t11 >> shift) & 0xff;
    uint32_t top = c00 * (256 - fx) + c10 * fx;
    uint32_t bot = c01 * (256 - fx) + c11 * fx;
    uint32_t value = (top * (256 - fy) + bot * fy + (1u << 15)) >> 16;
    out |= value << shift;
  }
  return out;
}

}  // namespace atw
