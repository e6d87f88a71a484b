#pragma once

#include <cstdint>

namespace setup_reference {

typedef __int128 Wide;

struct Sf {
  int64_t m;
  int64_t e;
};

inline bool operator==(const Sf& a, const Sf& b) { return a.m == b.m && a.e == b.e; }

// FLOOR SHIFTS
inline Wide shift_right_floor(Wide x, int64_t s) {
  if (s >= 127) return x < 0 ? -1 : 0;
  return x >> s;  // arithmetic shift on the compilers we build with
}

inline Wide shift_left(Wide x, int64_t s) { return x * (static_cast<Wide>(1) << s); }

// NORM
inline Sf norm(Wide x, int64_t e) {
  if (x == 0) return Sf{0, 0};
  int n = 1;
  while (!(x >= -(static_cast<Wide>(1) << (n - 1)) && x < (static_cast<Wide>(1) << (n - 1)))) n++;
  int s = n - 32;
  if (s > 0) return Sf{static_cast<int64_t>(shift_right_floor(x, s)), e + s};
  return Sf{static_cast<int64_t>(shift_left(x, -s)), e + s};
}

// OPERATIONS
inline Sf mul(Sf a, Sf b) {
  if (a.m == 0 || b.m == 0) return Sf{0, 0};
  return norm(static_cast<Wide>(a.m) * b.m, a.e + b.e);
}

inline Sf add_sub(Sf a, Sf b, bool subtract) {
  Wide mb = subtract ? -static_cast<Wide>(b.m) : static_cast<Wide>(b.m);
  if (b.m == 0) return a;
  if (a.m == 0) return norm(mb, b.e);
  int64_t h = a.e > b.e ? a.e : b.e;
  Wide xa = shift_right_floor(shift_left(a.m, 32), h - a.e);
  Wide xb = shift_right_floor(shift_left(mb, 32), h - b.e);
  return norm(xa + xb, h - 32);
}

inline Sf add(Sf a, Sf b) { return add_sub(a, b, false); }
inline Sf sub(Sf a, Sf b) { return add_sub(a, b, true); }
inline Sf neg(Sf a) { return norm(-static_cast<Wide>(a.m), a.e); }

inline Sf dot3(Sf x0, Sf x1, Sf x2, Sf y0, Sf y1, Sf y2) {
  return add(add(mul(x0, y0), mul(x1, y1)), mul(x2, y2));
}

// INPUTS
struct Pose {
  int16_t w, x, y, z;  // Q1.15
  int16_t t[3];        // 0.1 mm
};

struct Plane {
  int16_t n[3];  // Q1.15
  uint32_t rho;  // 2^-40 per 0.1 mm
};

struct BandConstants {
  Sf b[3][3];
  Sf p[3][3];
  Sf a[3];
};

// ROTATION
inline void rotation_raw(const Pose& q, Wide r[3][3]) {
  const Wide one = static_cast<Wide>(1) << 30;
  Wide w = q.w, x = q.x, y = q.y, z = q.z;
  r[0][0] = one - 2 * (y * y + z * z);
  r[0][1] = 2 * (x * y - w * z);
  r[0][2] = 2 * (x * z + w * y);
  r[1][0] = 2 * (x * y + w * z);
  r[1][1] = one - 2 * (x * x + z * z);
  r[1][2] = 2 * (y * z - w * x);
  r[2][0] = 2 * (x * z - w * y);
  r[2][1] = 2 * (y * z + w * x);
  r[2][2] = one - 2 * (x * x + y * y);
}

// BAND CONSTANTS
inline BandConstants band_constants(const int32_t a_raw[9], const int32_t b_raw[9], const Pose& q) {
  Sf a[3][3], r[3][3], m[3][3], t[3];
  BandConstants k;
  Wide r_raw[3][3];
  rotation_raw(q, r_raw);
  for (int row = 0; row < 3; row++) {
    for (int col = 0; col < 3; col++) {
      a[row][col] = norm(a_raw[3 * row + col], -16);
      k.b[row][col] = norm(b_raw[3 * row + col], -28);
      r[row][col] = norm(r_raw[row][col], -30);
    }
    t[row] = norm(q.t[row], 0);
  }
  for (int row = 0; row < 3; row++) {
    for (int col = 0; col < 3; col++) {
      m[row][col] = dot3(a[row][0], a[row][1], a[row][2], r[0][col], r[1][col], r[2][col]);
    }
  }
  for (int row = 0; row < 3; row++) {
    for (int col = 0; col < 3; col++) {
      k.p[row][col] =
          dot3(m[row][0], m[row][1], m[row][2], k.b[0][col], k.b[1][col], k.b[2][col]);
    }
    k.a[row] = dot3(a[row][0], a[row][1], a[row][2], t[0], t[1], t[2]);
  }
  return k;
}

// TILE
struct TileResult {
  Sf h[3][3];
  Sf c[3][3];
  Sf det;
  Sf gt[3][3];
  int64_t gi[9];
  int64_t emax;
};

inline TileResult tile(const BandConstants& k, const Plane& plane, unsigned tile_x, unsigned band) {
  TileResult out;
  Sf n[3], nb[3], kk[3];
  for (int i = 0; i < 3; i++) n[i] = norm(plane.n[i], -15);
  Sf rho = norm(static_cast<Wide>(plane.rho), -40);
  for (int col = 0; col < 3; col++) {
    nb[col] = dot3(n[0], n[1], n[2], k.b[0][col], k.b[1][col], k.b[2][col]);
    kk[col] = mul(rho, nb[col]);
  }
  for (int row = 0; row < 3; row++) {
    for (int col = 0; col < 3; col++) {
      out.h[row][col] = sub(k.p[row][col], mul(k.a[row], kk[col]));
    }
  }
  const Sf(&h)[3][3] = out.h;
  auto pq_rs = [](Sf p, Sf q, Sf r, Sf s) { return sub(mul(p, q), mul(r, s)); };
  Sf(&c)[3][3] = out.c;
  c[0][0] = pq_rs(h[1][1], h[2][2], h[1][2], h[2][1]);
  c[0][1] = pq_rs(h[0][2], h[2][1], h[0][1], h[2][2]);
  c[0][2] = pq_rs(h[0][1], h[1][2], h[0][2], h[1][1]);
  c[1][0] = pq_rs(h[1][2], h[2][0], h[1][0], h[2][2]);
  c[1][1] = pq_rs(h[0][0], h[2][2], h[0][2], h[2][0]);
  c[1][2] = pq_rs(h[0][2], h[1][0], h[0][0], h[1][2]);
  c[2][0] = pq_rs(h[1][0], h[2][1], h[1][1], h[2][0]);
  c[2][1] = pq_rs(h[0][1], h[2][0], h[0][0], h[2][1]);
  c[2][2] = pq_rs(h[0][0], h[1][1], h[0][1], h[1][0]);
  out.det = add(add(mul(h[0][0], c[0][0]), mul(h[0][1], c[1][0])), mul(h[0][2], c[2][0]));
  Sf g[3][3];
  for (int row = 0; row < 3; row++) {
    for (int col = 0; col < 3; col++) {
      g[row][col] = out.det.m < 0 ? neg(c[row][col]) : c[row][col];
    }
  }
  Sf x0 = norm(32 * static_cast<Wide>(tile_x), 0);
  Sf y0 = norm(32 * static_cast<Wide>(band), 0);
  for (int row = 0; row < 3; row++) {
    out.gt[row][0] = g[row][0];
    out.gt[row][1] = g[row][1];
    out.gt[row][2] = add(add(mul(g[row][0], x0), mul(g[row][1], y0)), g[row][2]);
  }
  // NORMALIZATION TO INTEGERS
  bool any = false;
  int64_t emax = 0;
  for (int i = 0; i < 9; i++) {
    const Sf& v = out.gt[i / 3][i % 3];
    if (v.m != 0 && (!any || v.e > emax)) {
      emax = v.e;
      any = true;
    }
  }
  out.emax = emax;
  for (int i = 0; i < 9; i++) {
    const Sf& v = out.gt[i / 3][i % 3];
    int64_t sh = v.e - emax + 9;
    if (v.m == 0) {
      out.gi[i] = 0;
    } else if (sh >= 0) {
      out.gi[i] = static_cast<int64_t>(shift_left(v.m, sh));
    } else {
      int64_t kshift = -sh;
      if (kshift >= 32) {
        out.gi[i] = 0;
      } else {
        Wide rounded = static_cast<Wide>(v.m) + (static_cast<Wide>(1) << (kshift - 1));
        out.gi[i] = static_cast<int64_t>(shift_right_floor(rounded, kshift));
      }
    }
  }
  return out;
}

}  // namespace setup_reference
