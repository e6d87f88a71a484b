#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "atw_model.h"
#include "atw_regs.h"

using namespace atw;

namespace {

// RESULTS
struct Tally {
  unsigned passed = 0;
  unsigned failed = 0;

  void check(bool ok, const std::string& name, const std::string& detail = "") {
    if (ok) {
      passed++;
      std::printf("PASS %s\n", name.c_str());
    } else {
      failed++;
      std::printf("FAIL %s%s%s\n", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
    }
  }
};

// Collects the first failure of a check that runs over many cases
struct Failure {
  unsigned count = 0;
  std::string first;

  void add(const std::string& text) {
    if (count++ == 0) first = text;
  }
  std::string detail() const {
    return count ? std::to_string(count) + " cases, first: " + first : std::string();
  }
};

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* pattern, ...) {
  char text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

std::string str128(int128 x) {
  if (x == 0) return "0";
  bool negative = x < 0;
  unsigned __int128 magnitude = negative ? (unsigned __int128)(-(x + 1)) + 1 : (unsigned __int128)x;
  std::string digits;
  while (magnitude) {
    digits.insert(digits.begin(), char('0' + int(magnitude % 10)));
    magnitude /= 10;
  }
  return negative ? "-" + digits : digits;
}

std::string str(SF a) { return format("(%d, %d)", a.m, a.e); }

// EXACT REFERENCE FOR THE SETUP FLOAT
// floor((x0 2^e0 + x1 2^e1) / 2^r) for |x0|, |x1| < 2^63
int128 floor_sum(int128 x0, int e0, int128 x1, int e1, int r) {
  if (x0 == 0 || (x1 != 0 && e1 > e0)) {
    std::swap(x0, x1);
    std::swap(e0, e1);
  }
  if (x1 == 0) {
    int shift = e0 - r;
    return shift >= 0 ? x0 * (int128(1) << shift) : x0 >> std::min(-shift, 127);
  }
  // Now e0 >= e1 unless x0 is zero
  int low = std::min(e0, e1);
  int gap = std::max(e0, e1) - low;
  if (gap <= 60) {
    int128 sum = x0 * (int128(1) << (e0 - low)) + x1 * (int128(1) << (e1 - low));
    int shift = low - r;
    return shift >= 0 ? sum * (int128(1) << shift) : sum >> std::min(-shift, 127);
  }
  // The smaller term lies far below one unit of the result, so it only matters on a boundary
  if (r < e0) return x0 * (int128(1) << (e0 - r)) + (x1 < 0 ? -1 : 0);
  if (r - e0 > 100) throw std::logic_error("floor_sum: reference outside its range");
  int128 quotient = x0 >> (r - e0);
  bool on_boundary = quotient * (int128(1) << (r - e0)) == x0;
  return quotient - (on_boundary && x1 < 0 ? 1 : 0);
}

// A result is right when it is normalized and equals the floor of the exact value at its exponent
bool floor_exact(SF result, int128 x0, int e0, int128 x1, int e1) {
  if (result.m == 0) {
    if (result.e != 0) return false;
    // Zero only for an exact zero
    if (x0 == 0 && x1 == 0) return true;
    int low = std::min(e0, e1);
    if (std::max(e0, e1) - low > 60) return false;
    return floor_sum(x0, e0, x1, e1, low) == 0;
  }
  if (!sf_normalized(result)) return false;
  return floor_sum(x0, e0, x1, e1, result.e) == result.m;
}

SF random_sf(std::mt19937_64& rng, int e_low, int e_high) {
  std::uniform_int_distribution<int> exponent(e_low, e_high);
  int kind = int(rng() % 16);
  if (kind == 0) return {};
  int32_t m;
  if (kind == 1) {
    m = INT32_MIN;
  } else if (kind == 2) {
    m = 1 << 30;
  } else if (kind == 3) {
    m = -(1 << 30) - 1;
  } else {
    m = int32_t((1u << 30) | uint32_t(rng() & 0x3fffffff));
    if (rng() & 1) m = int32_t(-int64_t(m) + int64_t(rng() % 2 ? 0 : -1));
  }
  SF a{m, exponent(rng)};
  return sf_normalized(a) ? a : sf_norm(m, a.e);
}

void test_sf(Tally& tally, std::mt19937_64& rng) {
  Failure norm_failures, mul_failures, add_failures, sub_failures, neg_failures;

  // norm of integers of every width
  for (int k = 0; k < 200000; ++k) {
    int width = 1 + int(rng() % 120);
    int128 x = int128((unsigned __int128)rng() << 64 | rng());
    x >>= (128 - width);
    int e = int(rng() % 200) - 100;
    SF r = sf_norm(x, e);
    if (!floor_exact(r, x, e, 0, e)) norm_failures.add("norm(" + str128(x) + ") = " + str(r));
  }

  // MUL, ADD, SUB, NEG
  for (int k = 0; k < 400000; ++k) {
    SF a = random_sf(rng, -300, 300);
    int spread = (k % 4 == 0) ? 120 : (k % 4 == 1 ? 40 : 4);
    SF b = random_sf(rng, a.e - spread, a.e + spread);
    if (k % 8 == 7) b = sf_norm(-int128(a.m) + int128(rng() % 64) - 32, a.e);  // cancellation

    SF product = sf_mul(a, b);
    if (!floor_exact(product, int128(int64_t(a.m) * b.m), a.e + b.e, 0, 0))
      mul_failures.add("MUL" + str(a) + str(b) + " = " + str(product));

    SF sum = sf_add(a, b);
    if (!floor_exact(sum, a.m, a.e, b.m, b.e))
      add_failures.add("ADD" + str(a) + str(b) + " = " + str(sum));

    SF difference = sf_sub(a, b);
    if (!floor_exact(difference, a.m, a.e, -int128(b.m), b.e))
      sub_failures.add("SUB" + str(a) + str(b) + " = " + str(difference));

    SF negated = sf_neg(a);
    if (!floor_exact(negated, -int128(a.m), a.e, 0, 0))
      neg_failures.add("NEG" + str(a) + " = " + str(negated));
  }

  tally.check(norm_failures.count == 0, "sf norm floors to a normalized mantissa",
              norm_failures.detail());
  tally.check(mul_failures.count == 0, "sf MUL equals the floor of the exact product",
              mul_failures.detail());
  tally.check(add_failures.count == 0, "sf ADD equals the floor of the exact sum",
              add_failures.detail());
  tally.check(sub_failures.count == 0, "sf SUB equals the floor of the exact difference",
              sub_failures.detail());
  tally.check(neg_failures.count == 0, "sf NEG equals the floor of the exact negation",
              neg_failures.detail());

  // Specified corner values
  bool corners = sf_norm(0, 5) == SF{0, 0} && sf_neg(SF{INT32_MIN, 3}) == SF{1 << 30, 4} &&
                 sf_norm(-1, 0) == SF{INT32_MIN, -31} && sf_norm(1, 0) == SF{1 << 30, -30} &&
                 sf_add(SF{1 << 30, 0}, SF{-(1 << 30), 0}) == SF{0, 0} &&
                 sf_add(SF{}, SF{1 << 30, 7}) == SF{1 << 30, 7} &&
                 sf_sub(SF{}, SF{1 << 30, 7}) == SF{INT32_MIN, 6} &&
                 sf_mul(SF{INT32_MIN, 0}, SF{INT32_MIN, 0}) == SF{1 << 30, 32};
  tally.check(corners, "sf corner values");
}

// PROJECTION
// Second implementation of the projection steps, with the seed divided out in place
Projection reference_project(int64_t u, int64_t v, int64_t w) {
  Projection out;
  if (w <= 0) return out;
  out.front = true;
  int z = 0;
  int128 wn = w;
  while (wn < (int128(1) << 46)) {
    wn *= 2;
    z++;
  }
  int128 d = wn / (int128(1) << 23);
  int128 index = (d / 32768) % 256;
  int128 r0 = ((int128(1) << 26) + 513 + 2 * index) / (1026 + 4 * index);
  int128 e1 = (int128(1) << 40) - d * r0;
  int128 e2 = e1 >= 0 ? e1 / 65536 : -((-e1 + 65535) / 65536);
  int128 f = e2 - 8388608;
  int128 e3 = e2 + f * f / 8388608;
  int128 rc = r0 * e3 / 32768;  // both factors positive
  auto floor_divide = [](int128 x, int128 divisor) {
    int128 quotient = x / divisor;
    return (x % divisor != 0 && x < 0) ? quotient - 1 : quotient;
  };
  auto scale = [&](int64_t x) {
    int128 half_units = floor_divide(int128(x) * rc, int128(1) << (61 - z));
    int128 quotient = floor_divide(half_units + 1, 2);
    if (quotient > (1 << 23) - 1) quotient = (1 << 23) - 1;
    if (quotient < -(1 << 23)) quotient = -(1 << 23);
    return int32_t(quotient);
  };
  out.uq = scale(u);
  out.vq = scale(v);
  return out;
}

void test_projection(Tally& tally, std::mt19937_64& rng) {
  const auto& table = seed_table();
  bool monotonic = true, in_range = true, rounded = true;
  for (unsigned i = 0; i < 256; ++i) {
    if (i && table[i] >= table[i - 1]) monotonic = false;
    int64_t formula = ((int64_t(1) << 26) + 513 + 2 * i) / (1026 + 4 * int64_t(i));
    if (formula < 32768 || formula > 65535 || table[i] != formula) in_range = false;
    double exact = 33554432.0 / (513 + 2 * i);
    if (table[i] != uint16_t(std::floor(exact + 0.5))) rounded = false;
  }
  tally.check(monotonic, "seed table strictly decreasing");
  tally.check(in_range, "seed table within 16 bits, above 2^15",
              format("T[0] %u, T[255] %u", table[0], table[255]));
  tally.check(rounded, "seed table equals the rounding of 2^25 / (513 + 2 i)");

  // Every 24-bit d, at both ends of the W range that shares it
  int128 worst_gap = 0;
  int64_t worst_d = 0;
  Failure rc_failures;
  const int128 one = int128(1) << 70;
  for (int64_t d = int64_t(1) << 23; d < (int64_t(1) << 24); ++d) {
    Reciprocal rec = reciprocal(d << 23);
    if (rec.z != 0 || rec.d != d || rec.rc < (int64_t(1) << 23) || rec.rc >= (int64_t(1) << 24))
      rc_failures.add(format("d %lld: z %d, rc %lld", (long long)d, rec.z, (long long)rec.rc));
    for (int64_t wn : {d << 23, (d << 23) + (int64_t(1) << 23) - 1}) {
      int128 gap = int128(rec.rc) * wn - one;
      if (gap < 0) gap = -gap;
      if (gap > worst_gap) {
        worst_gap = gap;
        worst_d = d;
      }
    }
  }
  double worst = std::ldexp(double(worst_gap), -70);
  std::printf("INFO reciprocal: worst relative error %.3e (2^%.2f) at d %lld\n", worst,
              std::log2(worst), (long long)worst_d);
  tally.check(worst_gap <= (int128(1) << 49), "reciprocal within 2^-21 of 1/W for every d",
              format("%.3e at d %lld", worst, (long long)worst_d));
  tally.check(rc_failures.count == 0, "reciprocal rc in [2^23, 2^24) for every d", rc_failures.detail());

  // Integer coordinates come out exact while k W fits in 48 bits
  Failure integer_failures;
  unsigned integer_cases = 0;
  for (int lead = 0; lead < 36; ++lead)
    for (int draw = 0; draw < 48; ++draw) {
      int64_t w = int64_t(1) << lead;
      if (draw == 1) w = (int64_t(2) << lead) - 1;
      if (draw >= 2) w |= int64_t(rng() & ((uint64_t(1) << lead) - 1));
      for (int64_t k = -2047; k <= 2047; ++k) {
        int64_t j = (k * 1237 + draw * 71) % 2048;
        Projection p = project(k * w, j * w, w);
        integer_cases++;
        if (!p.front || p.uq != 256 * k || p.vq != 256 * j)
          integer_failures.add(format("k %lld j %lld W %lld: uq %d vq %d", (long long)k,
                                      (long long)j, (long long)w, p.uq, p.vq));
      }
    }
  tally.check(integer_failures.count == 0 && integer_cases > 7000000,
              "project(k W, j W, W) gives 256 k and 256 j for |k|, |j| < 2048",
              integer_failures.detail());

  // project against division
  Failure failures;
  for (int k = 0; k < 1000000; ++k) {
    int lead = int(rng() % 47);
    int64_t w = (int64_t(1) << lead) | int64_t(rng() & ((uint64_t(1) << lead) - 1));
    double limit = std::min(std::ldexp(1.0, 15) - 1, std::ldexp(1.0, 47) / double(w) - 1);
    double target_u = (double(rng() % 2000001) / 1000000.0 - 1.0) * limit;
    double target_v = (double(rng() % 2000001) / 1000000.0 - 1.0) * limit;
    int64_t u = int64_t(std::llround(target_u * double(w)));
    int64_t v = int64_t(std::llround(target_v * double(w)));
    u = std::clamp(u, -kLimit48, kLimit48 - 1);
    v = std::clamp(v, -kLimit48, kLimit48 - 1);
    Projection p = project(u, v, w);
    long double exact_u = (long double)u / w, exact_v = (long double)v / w;
    if (!p.front) {
      failures.add("front clear for W > 0");
      continue;
    }
    if (std::fabs(exact_u) >= 32767 || std::fabs(exact_v) >= 32767) continue;
    long double error_u = std::fabs(p.uq / 256.0L - exact_u);
    long double error_v = std::fabs(p.vq / 256.0L - exact_v);
    long double bound_u = std::ldexp(1.0L, -21) * std::fabs(exact_u) + 1.0L / 512;
    long double bound_v = std::ldexp(1.0L, -21) * std::fabs(exact_v) + 1.0L / 512;
    if (error_u > bound_u || error_v > bound_v)
      failures.add(format("U %lld V %lld W %lld: uq %d vq %d", (long long)u, (long long)v,
                          (long long)w, p.uq, p.vq));
  }
  tally.check(failures.count == 0, "project within 2^-21 relative plus 1/512 of U/W",
              failures.detail());

  Failure exact_failures;
  for (int k = 0; k < 1000000; ++k) {
    int lead = int(rng() % 47);
    int64_t w = (int64_t(1) << lead) | int64_t(rng() & ((uint64_t(1) << lead) - 1));
    int64_t u = int64_t(rng() % uint64_t(kLimit48)) * (rng() & 1 ? 1 : -1);
    int64_t v = int64_t(rng() >> (17 + rng() % 40)) * (rng() & 1 ? 1 : -1);
    Projection p = project(u, v, w), q = reference_project(u, v, w);
    if (p.front != q.front || p.uq != q.uq || p.vq != q.vq)
      exact_failures.add(format("U %lld V %lld W %lld: uq %d vq %d, second %d %d", (long long)u,
                                (long long)v, (long long)w, p.uq, p.vq, q.uq, q.vq));
  }
  tally.check(exact_failures.count == 0, "project equals a second implementation bit for bit",
              exact_failures.detail());

  Projection behind = project(1000, -1000, 0);
  Projection negative = project(1000, -1000, -5);
  Projection saturated = project(kLimit48 - 1, -(kLimit48 - 1), 1);
  tally.check(!behind.front && behind.uq == 0 && behind.vq == 0 && !negative.front &&
                  negative.uq == 0 && saturated.front && saturated.uq == (1 << 23) - 1 &&
                  saturated.vq == -(1 << 23),
              "project flags W <= 0 and saturates to 24 bits");
}

// SAMPLING AND BLEND
void test_blend(Tally& tally, std::mt19937_64& rng) {
  Failure failures;
  for (int k = 0; k < 300000; ++k) {
    uint32_t t[4];
    for (auto& texel : t) texel = uint32_t(rng());
    unsigned fx = unsigned(rng() % 256), fy = unsigned(rng() % 256);
    uint32_t out = blend(t[0], t[1], t[2], t[3], fx, fy);
    for (int c = 0; c < 4; ++c) {
      double a = (t[0] >> (8 * c)) & 0xff, b = (t[1] >> (8 * c)) & 0xff;
      double cc = (t[2] >> (8 * c)) & 0xff, d = (t[3] >> (8 * c)) & 0xff;
      double x = fx / 256.0, y = fy / 256.0;
      double bilinear = (a * (1 - x) + b * x) * (1 - y) + (cc * (1 - x) + d * x) * y;
      unsigned expected = unsigned(std::floor(bilinear + 0.5));
      unsigned seen = (out >> (8 * c)) & 0xff;
      if (seen != expected)
        failures.add(format("fx %u fy %u channel %d: %u, double %.4f", fx, fy, c, seen,
                            bilinear));
    }
  }
  tally.check(failures.count == 0, "blend equals the rounded double bilinear", failures.detail());

  // Inside test and clamps at the edges of a 10 x 6 buffer
  Projection edge{true, 256 * 9, 256 * 5};
  Projection past{true, 256 * 9 + 1, 0};
  Projection left{true, -1, 0};
  Projection mid{true, 256 * 3 + 77, 256 * 2 + 200};
  Sample at_edge = sample(edge, 10, 6);
  Sample s_mid = sample(mid, 10, 6);
  tally.check(at_edge.inside && at_edge.clamp_x && at_edge.clamp_y && at_edge.x1 == 9 &&
                  at_edge.y1 == 5 && !sample(past, 10, 6).inside && !sample(left, 10, 6).inside &&
                  s_mid.x0 == 3 && s_mid.fx == 77 && s_mid.y0 == 2 && s_mid.fy == 200 &&
                  s_mid.x1 == 4 && s_mid.y1 == 3 && !s_mid.clamp_x,
              "sample inside test, fractions and clamps");
}

// SCENES
struct Intrinsics {
  double fx = 1000, fy = 1000, cx = 960, cy = 540;
};

RawMatrix raw_matrix(const double m[9], int fraction_bits) {
  RawMatrix raw{};
  for (int k = 0; k < 9; ++k) raw[k] = int32_t(std::llround(std::ldexp(m[k], fraction_bits)));
  return raw;
}

RawMatrix display_matrix(const Intrinsics& k) {
  const double m[9] = {k.fx, 0, k.cx, 0, k.fy, k.cy, 0, 0, 1};
  return raw_matrix(m, 16);
}

RawMatrix render_inverse(const Intrinsics& k) {
  const double m[9] = {1 / k.fx, 0, -k.cx / k.fx, 0, 1 / k.fy, -k.cy / k.fy, 0, 0, 1};
  return raw_matrix(m, 28);
}

Pose make_pose(double yaw_deg, double pitch_deg, double roll_deg, double tx_mm, double ty_mm,
               double tz_mm) {
  const double to_rad = M_PI / 180;
  auto half = [&](double deg) { return deg * to_rad / 2; };
  // Yaw about y, then pitch about x, then roll about z
  double cy = std::cos(half(yaw_deg)), sy = std::sin(half(yaw_deg));
  double cp = std::cos(half(pitch_deg)), sp = std::sin(half(pitch_deg));
  double cr = std::cos(half(roll_deg)), sr = std::sin(half(roll_deg));
  double w1 = cy * cp, x1 = cy * sp, y1 = sy * cp, z1 = -sy * sp;
  double w = w1 * cr - z1 * sr, x = x1 * cr + y1 * sr, y = y1 * cr - x1 * sr, z = z1 * cr + w1 * sr;
  auto q15 = [](double value) {
    return int16_t(std::clamp<long long>(std::llround(value * 32768), -32768, 32767));
  };
  Pose pose;
  pose.qw = q15(w);
  pose.qx = q15(x);
  pose.qy = q15(y);
  pose.qz = q15(z);
  pose.tx = int16_t(std::llround(tx_mm * 10));
  pose.ty = int16_t(std::llround(ty_mm * 10));
  pose.tz = int16_t(std::llround(tz_mm * 10));
  return pose;
}

PlaneRecord make_plane(double tilt_x_deg, double tilt_y_deg, double distance_m) {
  double nx = std::tan(tilt_x_deg * M_PI / 180), ny = std::tan(tilt_y_deg * M_PI / 180), nz = 1;
  double length = std::sqrt(nx * nx + ny * ny + nz * nz);
  PlaneRecord record;
  record.n = {int16_t(std::llround(nx / length * 32767)), int16_t(std::llround(ny / length * 32767)),
              int16_t(std::llround(nz / length * 32767))};
  record.rho = uint32_t(std::llround(std::ldexp(1.0, 40) / (distance_m * 10000)));
  return record;
}

// Double-precision H^-1 of the decoded inputs
struct ExactMap {
  long double g[3][3];

  ExactMap(const EyeConfig& eye, const Pose& pose, const PlaneRecord& record) {
    long double a[3][3], b[3][3], r[3][3], h[3][3], m[3][3], q[3][3];
    std::array<int64_t, 9> rotation = rotation_raw(pose);
    const long double t[3] = {(long double)pose.tx, (long double)pose.ty, (long double)pose.tz};
    const long double n[3] = {std::ldexp((long double)record.n[0], -15),
                              std::ldexp((long double)record.n[1], -15),
                              std::ldexp((long double)record.n[2], -15)};
    const long double rho = std::ldexp((long double)record.rho, -40);
    for (int k = 0; k < 9; ++k) {
      a[k / 3][k % 3] = std::ldexp((long double)eye.a[k], -16);
      b[k / 3][k % 3] = std::ldexp((long double)eye.b[k], -28);
      r[k / 3][k % 3] = std::ldexp((long double)rotation[k], -30);
    }
    for (int i = 0; i < 3; ++i)
      for (int j = 0; j < 3; ++j) m[i][j] = r[i][j] - t[i] * n[j] * rho;
    for (int i = 0; i < 3; ++i)
      for (int j = 0; j < 3; ++j) {
        q[i][j] = 0;
        for (int k = 0; k < 3; ++k) q[i][j] += a[i][k] * m[k][j];
      }
    for (int i = 0; i < 3; ++i)
      for (int j = 0; j < 3; ++j) {
        h[i][j] = 0;
        for (int k = 0; k < 3; ++k) h[i][j] += q[i][k] * b[k][j];
      }
    long double c[3][3];
    c[0][0] = h[1][1] * h[2][2] - h[1][2] * h[2][1];
    c[0][1] = h[0][2] * h[2][1] - h[0][1] * h[2][2];
    c[0][2] = h[0][1] * h[1][2] - h[0][2] * h[1][1];
    c[1][0] = h[1][2] * h[2][0] - h[1][0] * h[2][2];
    c[1][1] = h[0][0] * h[2][2] - h[0][2] * h[2][0];
    c[1][2] = h[0][2] * h[1][0] - h[0][0] * h[1][2];
    c[2][0] = h[1][0] * h[2][1] - h[1][1] * h[2][0];
    c[2][1] = h[0][1] * h[2][0] - h[0][0] * h[2][1];
    c[2][2] = h[0][0] * h[1][1] - h[0][1] * h[1][0];
    long double det = h[0][0] * c[0][0] + h[0][1] * c[1][0] + h[0][2] * c[2][0];
    for (int i = 0; i < 3; ++i)
      for (int j = 0; j < 3; ++j) g[i][j] = c[i][j] / det;
  }

  void apply(double x, double y, long double& u, long double& v, long double& w) const {
    u = g[0][0] * x + g[0][1] * y + g[0][2];
    v = g[1][0] * x + g[1][1] * y + g[1][2];
    w = g[2][0] * x + g[2][1] * y + g[2][2];
  }
  bool near_horizon(double x, double y) const {
    long double u, v, w;
    apply(x, y, u, v, w);
    long double scale = std::fabs(g[2][0] * x) + std::fabs(g[2][1] * y) + std::fabs(g[2][2]);
    return std::fabs(w) <= std::ldexp(scale, -20);
  }
};

Config make_config(unsigned out_width, unsigned out_height, unsigned src_width,
                   unsigned src_height, const Intrinsics& display, const Intrinsics& render) {
  Config config;
  config.out_width = out_width;
  config.out_height = out_height;
  config.active_start = 41;
  config.band_lead = 32;
  config.stale_limit = 100000;
  const unsigned tiles = tiles_per_row(out_width), bands = bands_per_frame(out_height);
  uint64_t base = 0x10000000ull;
  for (unsigned e = 0; e < 2; ++e) {
    EyeConfig& eye = config.eye[e];
    eye.a = display_matrix(display);
    eye.b = render_inverse(render);
    eye.src_width = src_width;
    eye.src_height = src_height;
    eye.src_pitch = 256 * ((src_width + 7) / 8);
    eye.src_base = base;
    base += uint64_t(eye.src_pitch) * ((src_height + 7) / 8);
    base = (base + 0xffff) & ~uint64_t(0xffff);
    eye.plane_base = base;
    base += 64 * ((tiles + 3) / 4) * bands;
    base = (base + 0xffff) & ~uint64_t(0xffff);
    eye.out_pitch = ((4 * out_width + 127) / 128) * 128;
    eye.out_base = base;
    base += uint64_t(eye.out_pitch) * out_height;
    base = (base + 0xffff) & ~uint64_t(0xffff);
  }
  return config;
}

// HOMOGRAPHY ACCURACY
struct AccuracyStats {
  double worst = 0;
  uint64_t compared = 0;
  uint64_t front_mismatch = 0;
  uint64_t horizon = 0;
  std::string worst_case;
};

void measure_tile(AccuracyStats& stats, const EyeConfig& eye, const Pose& pose,
                  const PlaneRecord& record, unsigned tile_x, unsigned band) {
  const Mat3 a = decode_a(eye.a), b = decode_b(eye.b);
  BandConstants constants = band_constants(a, b, pose);
  TileHomography hom = tile_homography(constants, b, record, tile_x, band);
  ExactMap exact(eye, pose, record);
  for (int j = 0; j < 32; ++j)
    for (int i = 0; i < 32; ++i) {
      double x = 32.0 * tile_x + i, y = 32.0 * band + j;
      if (exact.near_horizon(x, y)) {
        stats.horizon++;
        continue;
      }
      long double u, v, w;
      exact.apply(x, y, u, v, w);
      Projection p = project(evaluate(hom.gi, i, j));
      if (p.front != (w > 0)) {
        stats.front_mismatch++;
        continue;
      }
      if (!p.front) continue;
      long double su = u / w, sv = v / w;
      if (std::fabs(su) >= 2048 || std::fabs(sv) >= 2048) continue;
      double error = double(std::max(std::fabs(p.uq / 256.0L - su), std::fabs(p.vq / 256.0L - sv)));
      stats.compared++;
      if (error > stats.worst) {
        stats.worst = error;
        stats.worst_case = format("tile %u band %u pixel (%d, %d): u %.5f v %.5f, uq %d vq %d",
                                  tile_x, band, i, j, double(su), double(sv), p.uq, p.vq);
      }
    }
}

double uniform(std::mt19937_64& rng, double low, double high) {
  return std::uniform_real_distribution<double>(low, high)(rng);
}

void test_homography(Tally& tally, std::mt19937_64& rng) {
  AccuracyStats target, wide;
  for (int k = 0; k < 300; ++k) {
    Intrinsics display{uniform(rng, 950, 1050), uniform(rng, 950, 1050), uniform(rng, 940, 980),
                       uniform(rng, 520, 560)};
    Intrinsics render{uniform(rng, 950, 1050), uniform(rng, 950, 1050), uniform(rng, 980, 1040),
                      uniform(rng, 560, 600)};
    Config config = make_config(1920, 1080, 2048, 1152, display, render);
    Pose pose = make_pose(uniform(rng, -10, 10), uniform(rng, -10, 10), uniform(rng, -5, 5),
                          uniform(rng, -20, 20), uniform(rng, -20, 20), uniform(rng, -20, 20));
    PlaneRecord record = make_plane(uniform(rng, -40, 40), uniform(rng, -40, 40),
                                    std::exp(uniform(rng, std::log(0.3), std::log(10.0))));
    unsigned tiles[6][2] = {{0, 0}, {59, 33}, {0, 33}, {59, 0}};
    for (int t = 4; t < 6; ++t) {
      tiles[t][0] = unsigned(rng() % 60);
      tiles[t][1] = unsigned(rng() % 34);
    }
    for (auto& tile : tiles) measure_tile(target, config.eye[k & 1], pose, record, tile[0], tile[1]);
  }
  std::printf("INFO homography, target poses: %llu pixels, worst error %.5f texel (%s), "
              "%llu front mismatches, %llu near w = 0\n",
              (unsigned long long)target.compared, target.worst, target.worst_case.c_str(),
              (unsigned long long)target.front_mismatch, (unsigned long long)target.horizon);
  tally.check(target.compared > 1000000, "homography compared over a million pixels");
  tally.check(target.worst < 1.0 / 32, "homography within 1/32 texel over the target poses",
              format("%.5f", target.worst));
  tally.check(target.front_mismatch == 0, "front flag agrees with the exact w");

  // Grazing planes and large translations, outside the target range, for information only
  for (int k = 0; k < 100; ++k) {
    Intrinsics display, render{1000, 1000, 1024, 576};
    Config config = make_config(1920, 1080, 2048, 1152, display, render);
    Pose pose = make_pose(uniform(rng, -30, 30), uniform(rng, -30, 30), uniform(rng, -15, 15),
                          uniform(rng, -300, 300), uniform(rng, -300, 300), uniform(rng, -300, 300));
    PlaneRecord record = make_plane(uniform(rng, -85, 85), uniform(rng, -85, 85),
                                    std::exp(uniform(rng, std::log(0.3), std::log(10.0))));
    for (int t = 0; t < 6; ++t)
      measure_tile(wide, config.eye[0], pose, record, unsigned(rng() % 60), unsigned(rng() % 34));
  }
  std::printf("INFO homography, wide poses: %llu pixels, worst error %.5f texel (%s), "
              "%llu front mismatches, %llu near w = 0\n",
              (unsigned long long)wide.compared, wide.worst, wide.worst_case.c_str(),
              (unsigned long long)wide.front_mismatch, (unsigned long long)wide.horizon);
}

// SETUP AND SPLIT
struct SplitCount {
  unsigned tiles = 0, whole = 0, split16 = 0, split8 = 0, transparent = 0;
};

SplitCount count_split(const std::vector<Descriptor>& descriptors) {
  SplitCount count;
  for (const Descriptor& d : descriptors) {
    if (d.last_of_tile) count.tiles++;
    if (d.size == kSize32) count.whole++;
    if (d.size == kSize16) count.split16++;
    if (d.size == kSize8) count.split8++;
    if (d.transparent) count.transparent++;
  }
  return count;
}

// Raster order inside each tile, sizes and origins on their own grid, flags where specified
bool descriptor_order_ok(const BandResult& result, unsigned tiles, std::string& why) {
  std::vector<Descriptor> all = result.descriptors();
  size_t k = 0;
  for (unsigned e = 0; e < 2; ++e)
    for (unsigned tx = 0; tx < tiles; ++tx) {
      unsigned covered = 0;
      int last_key = -1;
      bool first = true;
      while (k < all.size()) {
        const Descriptor& d = all[k];
        if (d.eye != e || d.tile_x != tx) {
          why = format("descriptor %zu out of tile order", k);
          return false;
        }
        if (d.first_of_eye != (tx == 0 && first)) {
          why = format("first_of_eye wrong at eye %u tile %u", e, tx);
          return false;
        }
        unsigned span = 1u << d.size;  // in cells
        if (d.sub_x % span || d.sub_y % span) {
          why = "sub-tile origin off its grid";
          return false;
        }
        // Raster order of 16x16 quadrants, then of cells inside a quadrant
        int quadrant = int((d.sub_y / 2) * 2 + d.sub_x / 2);
        int inner = int((d.sub_y % 2) * 2 + d.sub_x % 2);
        int key = d.size == kSize32 ? 0 : quadrant * 4 + (d.size == kSize16 ? 0 : inner);
        if (key <= last_key && !first) {
          why = format("descriptors of eye %u tile %u not in raster order", e, tx);
          return false;
        }
        last_key = key;
        covered += span * span;
        first = false;
        ++k;
        if (d.last_of_tile) break;
      }
      if (covered != 16) {
        why = format("eye %u tile %u covers %u cells", e, tx, covered);
        return false;
      }
    }
  if (k != all.size() || !all.back().last_of_band) {
    why = "last_of_band missing";
    return false;
  }
  for (size_t i = 0; i + 1 < all.size(); ++i)
    if (all[i].last_of_band) {
      why = "last_of_band early";
      return false;
    }
  return true;
}

struct Scene {
  Config config;
  BuildParams params;
  SparseMemory memory;
  std::array<Image, 2> images;
};

void load_scene(Scene& scene, const std::vector<PlaneRecord>& row_records, unsigned band,
                bool random_texture, uint64_t seed) {
  for (unsigned e = 0; e < 2; ++e) {
    const EyeConfig& eye = scene.config.eye[e];
    scene.images[e] = random_texture ? random_image(eye.src_width, eye.src_height, seed + e)
                                     : ramp_image(eye.src_width, eye.src_height);
    write_eye_buffer(scene.memory.writer(), eye, scene.images[e]);
    write_plane_records(scene.memory.writer(), scene.config, e, band, row_records);
  }
}

// Second implementation of the cell rules, from the grid of a tile
bool cells_match(const TileSetup& tile, const Config& config, std::string& why) {
  const EyeConfig& eye = config.eye[tile.eye];
  const int right = int(eye.src_width) - 1, bottom = int(eye.src_height) - 1;
  for (unsigned cj = 0; cj < 4; ++cj)
    for (unsigned ci = 0; ci < 4; ++ci) {
      const Cell& cell = tile.cells[4 * cj + ci];
      std::vector<Projection> corners;
      for (unsigned dj = 0; dj < 2; ++dj)
        for (unsigned di = 0; di < 2; ++di) corners.push_back(tile.grid[5 * (cj + dj) + ci + di]);
      unsigned front = 0;
      for (const Projection& p : corners) front += p.front;
      bool off = 32 * tile.tile_x + 8 * ci >= config.out_width ||
                 32 * tile.band + 8 * cj >= config.out_height;
      bool transparent = off || front == 0;
      Box box;
      if (!transparent && front == 4) {
        std::vector<int> xs, ys;
        for (const Projection& p : corners) {
          xs.push_back(int(std::floor(p.uq / 256.0)));
          ys.push_back(int(std::floor(p.vq / 256.0)));
        }
        int x0 = *std::min_element(xs.begin(), xs.end()) - 1;
        int x1 = *std::max_element(xs.begin(), xs.end()) + 2;
        int y0 = *std::min_element(ys.begin(), ys.end()) - 1;
        int y1 = *std::max_element(ys.begin(), ys.end()) + 2;
        if (x1 < 0 || y1 < 0 || x0 > right || y0 > bottom)
          transparent = true;
        else
          box = {true, std::max(x0, 0), std::max(y0, 0), std::min(x1, right), std::min(y1, bottom)};
      } else if (!transparent) {
        box = {true, 0, 0, right, bottom};
      }
      bool same = cell.transparent == transparent && cell.box.valid == box.valid &&
                  (!box.valid || (cell.box.x0 == box.x0 && cell.box.y0 == box.y0 &&
                                  cell.box.x1 == box.x1 && cell.box.y1 == box.y1));
      if (!same) {
        why = format("eye %u band %u tile %u cell (%u, %u)", tile.eye, tile.band, tile.tile_x, ci,
                     cj);
        return false;
      }
    }
  return true;
}

void test_split(Tally& tally) {
  // Identity intrinsics and pose: one fitting descriptor per tile
  {
    Scene scene;
    scene.config = make_config(1920, 1080, 2048, 1152, Intrinsics{}, Intrinsics{});
    std::vector<PlaneRecord> records(60, make_plane(0, 0, 2));
    load_scene(scene, records, 5, false, 1);
    BandResult result =
        render_band(scene.config, scene.params, Pose{}, 5, scene.memory.reader(), {});
    SplitCount count = count_split(result.descriptors());
    std::string why;
    tally.check(count.tiles == 120 && count.whole == 120 && count.transparent == 0,
                "identity warp: one 32x32 descriptor per tile",
                format("%u tiles, %u whole, %u transparent", count.tiles, count.whole,
                       count.transparent));
    tally.check(descriptor_order_ok(result, 60, why), "identity warp: descriptor order and flags",
                why);
  }

  // Minification by 4: 16x16 sub-tiles overflow WIN_Y = 16 lines at 32 KB, so 8x8 everywhere
  {
    Scene scene;
    Intrinsics display{250, 250, 960, 540}, render{1000, 1000, 1024, 576};
    scene.config = make_config(1920, 1080, 2048, 1152, display, render);
    std::vector<PlaneRecord> records(60, make_plane(0, 0, 2));
    load_scene(scene, records, 16, false, 1);
    std::map<unsigned, SplitCount> by_size;
    std::map<unsigned, std::vector<PixelWrite>> pixels;
    for (unsigned kb : {16u, 32u, 64u}) {
      scene.params.tcache_kb = kb;
      BandResult result =
          render_band(scene.config, scene.params, Pose{}, 16, scene.memory.reader(), {});
      by_size[kb] = count_split(result.descriptors());
      pixels[kb] = result.eye[0].pixels;
      std::string why;
      tally.check(descriptor_order_ok(result, 60, why),
                  format("minified %u KB: descriptor order and flags", kb), why);
      if (kb == 32) {
        bool cells = true;
        for (unsigned e = 0; e < 2 && cells; ++e)
          for (const TileSetup& tile : result.eye[e].tiles)
            if (!(cells = cells_match(tile, scene.config, why))) break;
        tally.check(cells, "minified: cell boxes equal a second implementation", why);
      }
    }
    std::printf("INFO minified band 16: 8x8 descriptors at 16/32/64 KB: %u %u %u, "
                "16x16: %u %u %u\n",
                by_size[16].split8, by_size[32].split8, by_size[64].split8, by_size[16].split16,
                by_size[32].split16, by_size[64].split16);
    tally.check(by_size[32].split8 > 0 && by_size[64].split16 > 0 &&
                    by_size[16].split8 >= by_size[32].split8 &&
                    by_size[32].split8 >= by_size[64].split8,
                "minified: split grows as the cache shrinks");
    bool same = pixels[16].size() == pixels[64].size();
    for (size_t k = 0; same && k < pixels[16].size(); ++k)
      same = pixels[16][k].rgba == pixels[64][k].rgba && pixels[16][k].kind == pixels[64][k].kind;
    tally.check(same, "split changes no pixel value (16 KB against 64 KB)");
  }

  // A plane seen edge-on: cells with mixed corners take the whole buffer and split to 8x8
  {
    Scene scene;
    scene.config = make_config(1920, 1080, 2048, 1152, Intrinsics{}, Intrinsics{});
    Pose pose = make_pose(0, 0, 0, 0, 0, 60);
    PlaneRecord record;
    record.n = {0, 32767, 0};
    record.rho = uint32_t(std::ldexp(1.0, 40) / 300);  // 3 cm away, so w crosses zero in the frame
    std::vector<PlaneRecord> records(60, record);
    unsigned found_band = 0, mixed = 0;
    for (unsigned band = 0; band < 34 && !mixed; ++band) {
      const Mat3 a = decode_a(scene.config.eye[0].a), b = decode_b(scene.config.eye[0].b);
      BandConstants constants = band_constants(a, b, pose);
      TileSetup tile = setup_tile(scene.config, scene.params, 0, band, 30, constants, b, record);
      for (const Cell& cell : tile.cells)
        if (cell.front_corners > 0 && cell.front_corners < 4) mixed++;
      found_band = band;
    }
    bool whole_buffer = false, split = false;
    if (mixed) {
      const Mat3 a = decode_a(scene.config.eye[0].a), b = decode_b(scene.config.eye[0].b);
      BandConstants constants = band_constants(a, b, pose);
      TileSetup tile =
          setup_tile(scene.config, scene.params, 0, found_band, 30, constants, b, record);
      for (const Cell& cell : tile.cells)
        if (cell.front_corners > 0 && cell.front_corners < 4)
          whole_buffer = cell.box.valid && cell.box.x0 == 0 && cell.box.y0 == 0 &&
                         cell.box.x1 == 2047 && cell.box.y1 == 1151;
      split = count_split(tile.descriptors).split8 > 0;
      std::string why;
      split &= cells_match(tile, scene.config, why);
    }
    tally.check(mixed > 0 && whole_buffer && split,
                "mixed-corner cells box the whole buffer and run as 8x8",
                format("mixed %u in band %u", mixed, found_band));
  }

  // Output width 200: tile 6 has one column of cells in the frame
  {
    Scene scene;
    scene.config = make_config(200, 48, 256, 64, Intrinsics{1000, 1000, 100, 24},
                               Intrinsics{1000, 1000, 128, 32});
    std::vector<PlaneRecord> records(7, make_plane(0, 0, 2));
    load_scene(scene, records, 1, false, 1);
    BandResult result =
        render_band(scene.config, scene.params, Pose{}, 1, scene.memory.reader(), {});
    const TileSetup& last = result.eye[0].tiles[6];
    unsigned off = 0;
    for (const Cell& cell : last.cells) off += cell.off_frame ? 1 : 0;
    // Band 1 of a 48-line frame has rows 32 to 47: cells with cj >= 2 are off-frame too
    tally.check(off == 14 && result.eye[0].pixels.size() == 200 * 16,
                "off-frame cells and clipped band", format("off %u, pixels %zu", off,
                                                           result.eye[0].pixels.size()));
  }
}

// BAND RENDERING
void test_render(Tally& tally, std::mt19937_64& rng) {
  Scene scene;
  scene.config = make_config(320, 64, 384, 96, Intrinsics{1000, 1000, 160, 32},
                             Intrinsics{1000, 1000, 192, 48});
  const unsigned band = 1;
  Pose pose = make_pose(2, -1.5, 1, 5, -3, 2);
  std::vector<PlaneRecord> records;
  for (unsigned tx = 0; tx < 10; ++tx) records.push_back(make_plane(5.0 * tx - 20, 3, 1.5));
  load_scene(scene, records, band, true, 7);
  BandResult clean = render_band(scene.config, scene.params, pose, band, scene.memory.reader(), {});

  // Each pixel against a direct evaluation of the specification's formulas
  Failure pixel_failures;
  unsigned samples = 0, transparent = 0;
  for (unsigned e = 0; e < 2; ++e) {
    const EyeConfig& eye = scene.config.eye[e];
    const Mat3 a = decode_a(eye.a), b = decode_b(eye.b);
    BandConstants constants = band_constants(a, b, pose);
    for (const PixelWrite& p : clean.eye[e].pixels) {
      unsigned tx = p.x / 32;
      TileHomography hom = tile_homography(constants, b, records[tx], tx, band);
      Sample s = sample(project(evaluate(hom.gi, int(p.x % 32), int(p.y % 32))), eye.src_width,
                        eye.src_height);
      uint32_t expected = 0;
      if (s.inside) {
        const Image& image = scene.images[e];
        expected = blend(image.at(s.x0, s.y0), image.at(s.x1, s.y0), image.at(s.x0, s.y1),
                         image.at(s.x1, s.y1), s.fx, s.fy);
        samples++;
      } else {
        transparent++;
      }
      if (p.rgba != expected || p.address != output_address(eye, p.x, p.y) ||
          &clean.pixel(e, p.x, p.y) != &p)
        pixel_failures.add(format("eye %u (%u, %u): 0x%08x, expected 0x%08x", e, p.x, p.y,
                                  p.rgba, expected));
    }
  }
  tally.check(pixel_failures.count == 0 && samples > 0 && transparent > 0,
              "render_band pixels equal the per-pixel formulas",
              pixel_failures.detail() + format(" samples %u transparent %u", samples, transparent));
  tally.check(!clean.read_error && clean.error_bursts.empty(), "clean band has no read error");
  std::string why;
  bool cells = true;
  for (unsigned e = 0; e < 2 && cells; ++e)
    for (const TileSetup& tile : clean.eye[e].tiles)
      if (!(cells = cells_match(tile, scene.config, why))) break;
  tally.check(cells, "warped band: cell boxes equal a second implementation", why);

  // Line errors: every changed pixel is poisoned, and exactly the readers of those lines are
  std::set<uint64_t> bad_lines;
  const EyeConfig& left = scene.config.eye[0];
  for (int k = 0; k < 6; ++k)
    bad_lines.insert(line_of_texel(left, unsigned(rng() % 384), unsigned(32 + rng() % 48)));
  uint32_t which = 2;
  ReadResponse responses = [&](uint64_t address) -> uint32_t {
    return bad_lines.count(address) ? which : 0u;
  };
  BandResult poisoned = render_band(scene.config, scene.params, pose, band, scene.memory.reader(),
                                    responses);
  Failure poison_failures;
  unsigned poisoned_count = 0;
  {
    const Mat3 a = decode_a(left.a), b = decode_b(left.b);
    BandConstants constants = band_constants(a, b, pose);
    for (size_t k = 0; k < poisoned.eye[0].pixels.size(); ++k) {
      const PixelWrite& p = poisoned.eye[0].pixels[k];
      const PixelWrite& c = clean.eye[0].pixels[k];
      unsigned tx = p.x / 32;
      TileHomography hom = tile_homography(constants, b, records[tx], tx, band);
      Sample s = sample(project(evaluate(hom.gi, int(p.x % 32), int(p.y % 32))), left.src_width,
                        left.src_height);
      bool reads_bad = false;
      if (s.inside)
        for (unsigned x : {s.x0, s.x1})
          for (unsigned y : {s.y0, s.y1}) reads_bad |= bad_lines.count(line_of_texel(left, x, y)) > 0;
      if (reads_bad) poisoned_count++;
      bool ok = reads_bad ? (p.kind == kPoisoned && p.rgba == 0) : (p.rgba == c.rgba && p.kind == c.kind);
      if (!ok) poison_failures.add(format("(%u, %u)", p.x, p.y));
    }
    for (size_t k = 0; k < poisoned.eye[1].pixels.size(); ++k)
      if (poisoned.eye[1].pixels[k].rgba != clean.eye[1].pixels[k].rgba)
        poison_failures.add("right eye changed by left-eye errors");
  }
  bool flagged = poisoned.read_error == (poisoned_count > 0);
  for (uint64_t line : poisoned.error_bursts) flagged &= bad_lines.count(line) > 0;
  tally.check(poison_failures.count == 0 && flagged && poisoned_count > 0,
              "line errors poison exactly the pixels that read the lines",
              poison_failures.detail() + format(" poisoned %u", poisoned_count));

  which = 1;  // EXOKAY is no error
  BandResult exokay = render_band(scene.config, scene.params, pose, band, scene.memory.reader(),
                                  responses);
  tally.check(!exokay.read_error && exokay.eye[0].poisoned_pixels == 0, "EXOKAY is not an error");

  // Plane-record error in the right eye: tiles 4 to 7 of the band are zero, the rest unchanged
  uint64_t plane_burst = plane_burst_address(scene.config, 1, band, 5);
  ReadResponse plane_error = [&](uint64_t address) -> uint32_t {
    return address == plane_burst ? 3u : 0u;
  };
  BandResult record_failed = render_band(scene.config, scene.params, pose, band,
                                         scene.memory.reader(), plane_error);
  Failure record_failures;
  for (size_t k = 0; k < record_failed.eye[1].pixels.size(); ++k) {
    const PixelWrite& p = record_failed.eye[1].pixels[k];
    bool in_burst = p.x / 32 >= 4 && p.x / 32 <= 7;
    bool ok = in_burst ? (p.rgba == 0 && p.kind == kPoisoned)
                       : (p.rgba == clean.eye[1].pixels[k].rgba);
    if (!ok) record_failures.add(format("(%u, %u)", p.x, p.y));
  }
  unsigned poisoned_descriptors = 0;
  for (const Descriptor& d : record_failed.descriptors())
    if (d.poison) {
      poisoned_descriptors++;
      if (d.size != kSize32 || d.eye != 1) record_failures.add("poisoned descriptor shape");
    }
  tally.check(record_failures.count == 0 && poisoned_descriptors == 4 && record_failed.read_error &&
                  record_failed.error_bursts == std::vector<uint64_t>{plane_burst},
              "plane-record error poisons the four tiles of its burst",
              record_failures.detail() + format(" descriptors %u", poisoned_descriptors));

  // The last burst of a row holds padding: tiles 8 and 9 only
  uint64_t tail_burst = plane_burst_address(scene.config, 0, band, 9);
  BandResult tail_failed = render_band(scene.config, scene.params, pose, band, scene.memory.reader(),
                                       [&](uint64_t address) -> uint32_t {
                                         return address == tail_burst ? 2u : 0u;
                                       });
  unsigned tail_poisoned = 0;
  for (const Descriptor& d : tail_failed.descriptors()) tail_poisoned += d.poison ? 1 : 0;
  tally.check(tail_poisoned == 2 && tail_failed.read_error, "padded record burst poisons its two tiles");
}

// IDENTITY MAP
void test_identity(Tally& tally) {
  Scene scene;
  Intrinsics unit{1, 1, 0, 0};
  scene.config = make_config(64, 32, 64, 32, unit, unit);
  std::vector<PlaneRecord> records(2, make_plane(0, 0, 1));
  load_scene(scene, records, 0, true, 3);
  BandResult result = render_band(scene.config, scene.params, Pose{}, 0, scene.memory.reader(), {});
  unsigned exact = 0, total = 0;
  int worst = 0;
  for (const PixelWrite& p : result.eye[0].pixels) {
    total++;
    uint32_t source = scene.images[0].at(p.x, p.y);
    if (p.rgba == source) exact++;
    for (int c = 0; c < 32; c += 8)
      worst = std::max(worst, std::abs(int((p.rgba >> c) & 0xff) - int((source >> c) & 0xff)));
  }
  const Mat3 a = decode_a(scene.config.eye[0].a), b = decode_b(scene.config.eye[0].b);
  TileHomography hom = tile_homography(band_constants(a, b, Pose{}), b, records[0], 0, 0);
  Projection at = project(evaluate(hom.gi, 5, 7));
  std::printf("INFO identity map: pixel (5, 7) gives uq %d vq %d; %u of %u pixels copy their "
              "texel, worst %d LSB on a random texture\n",
              at.uq, at.vq, exact, total, worst);
  tally.check(exact == total && total == 64 * 32 && at.uq == 256 * 5 && at.vq == 256 * 7,
              "identity map copies every texel", format("worst %d LSB", worst));
}

// CONFIGURATION
void test_config(Tally& tally) {
  Config good = make_config(1920, 1080, 2048, 1152, Intrinsics{}, Intrinsics{});
  good.eye[1].src_base = 0xff00000000ull - uint64_t(good.eye[1].src_pitch) * 144;
  const unsigned aw = 40;

  std::vector<RegisterWrite> writes = good.register_writes();
  std::map<uint32_t, uint32_t> registers;
  for (const RegisterWrite& w : writes) registers[w.offset] = w.value;
  Config back = Config::from_registers([&](uint32_t offset) { return registers.at(offset); });
  tally.check(writes.size() == 3 + 2 * 27 && registers.size() == writes.size() &&
                  registers[ATW_REG_OUT_SIZE] == (1080u << 16 | 1920u) &&
                  registers[ATW_REG_TIMING] == (32u << 16 | 41u) &&
                  registers[ATW_REG_EYE(1) + ATW_EYE_SRC_BASE_HI] == 0xfe &&
                  registers[ATW_REG_EYE(0) + ATW_EYE_A(0)] == 1000u << 16 &&
                  back.eye[1].src_base == good.eye[1].src_base && back.eye[0].b == good.eye[0].b &&
                  back.out_height == 1080,
              "register writes and read-back",
              format("%zu writes, %zu offsets, OUT_SIZE 0x%08x, TIMING 0x%08x, base high 0x%x",
                     writes.size(), registers.size(), registers[ATW_REG_OUT_SIZE],
                     registers[ATW_REG_TIMING], registers[ATW_REG_EYE(1) + ATW_EYE_SRC_BASE_HI]));

  ValidationResult ok = validate(good, aw);
  tally.check(ok.rule == 0, "a valid set passes", format("rule %u eye %u", ok.rule, ok.eye));

  struct Case {
    const char* name;
    std::function<void(Config&)> change;
    unsigned rule;
    unsigned eye;
  };
  const std::vector<Case> cases = {
      {"width 1928", [](Config& c) { c.out_width = 1928; }, 1, 0},
      {"width 0", [](Config& c) { c.out_width = 0; }, 1, 0},
      {"width 100", [](Config& c) { c.out_width = 100; }, 1, 0},
      {"width 8", [](Config& c) { c.out_width = 8; }, 0, 0},
      {"width 4104 cut to 8", [](Config& c) { c.out_width = 4096 + 8; }, 0, 0},
      {"height 1088", [](Config& c) { c.out_height = 1088; }, 2, 0},
      {"height 4", [](Config& c) { c.out_height = 4; }, 2, 0},
      {"band lead 0", [](Config& c) { c.band_lead = 0; }, 3, 0},
      {"band lead 33", [](Config& c) { c.band_lead = 33; }, 3, 0},
      {"band lead 1", [](Config& c) { c.band_lead = 1; }, 0, 0},
      {"active start 3015", [](Config& c) { c.active_start = 3015; }, 0, 0},
      {"active start 3016", [](Config& c) { c.active_start = 3016; }, 3, 0},
      {"width and lead", [](Config& c) { c.out_width = 12; c.band_lead = 0; }, 1, 0},
      {"src width 1", [](Config& c) { c.eye[0].src_width = 1; }, 4, 0},
      {"src height 2049", [](Config& c) { c.eye[1].src_height = 2049; }, 4, 1},
      {"src 2 x 2", [](Config& c) { c.eye[0].src_width = 2; c.eye[0].src_height = 2; }, 0, 0},
      {"src base 128", [](Config& c) { c.eye[0].src_base += 128; }, 5, 0},
      {"src pitch short", [](Config& c) { c.eye[1].src_pitch -= 256; }, 5, 1},
      {"src pitch odd", [](Config& c) { c.eye[0].src_pitch += 64; }, 5, 0},
      {"src pitch 2^20", [](Config& c) { c.eye[0].src_pitch = 1u << 20; }, 5, 0},
      {"src at the top", [](Config& c) { c.eye[1].src_base += 0x100000000ull - c.eye[1].src_pitch * 0; }, 0, 0},
      {"src past the top", [](Config& c) { c.eye[1].src_base += 0x100000000ull + 256; }, 6, 1},
      {"plane base 32", [](Config& c) { c.eye[0].plane_base += 32; }, 7, 0},
      {"plane past the top", [](Config& c) { c.eye[1].plane_base = (1ull << 40) - 64 * 15 * 34 + 64; }, 8, 1},
      {"plane at the top", [](Config& c) { c.eye[1].plane_base = (1ull << 40) - 64 * 15 * 34; }, 0, 0},
      {"out base 64", [](Config& c) { c.eye[0].out_base += 64; }, 9, 0},
      {"out pitch short", [](Config& c) { c.eye[1].out_pitch = 7552; }, 9, 1},
      {"out pitch 2^20", [](Config& c) { c.eye[1].out_pitch = 1u << 20; }, 9, 1},
      {"out past the top", [](Config& c) { c.eye[0].out_base = (1ull << 40) - 7680ull * 1080 + 128; }, 9, 0},
      {"out at the top", [](Config& c) { c.eye[0].out_base = (1ull << 40) - 7680ull * 1080; }, 0, 0},
      {"left before right", [](Config& c) { c.eye[0].plane_base += 16; c.eye[1].src_width = 0; }, 7, 0},
      {"rule 4 before 5", [](Config& c) { c.eye[0].src_base += 1; c.eye[0].src_width = 3000; }, 4, 0},
  };
  Failure failures;
  for (const Case& c : cases) {
    Config config = good;
    c.change(config);
    ValidationResult result = validate(config, aw);
    if (result.rule != c.rule || (c.rule && result.eye != c.eye))
      failures.add(format("%s: rule %u eye %u, expected rule %u eye %u", c.name, result.rule,
                          result.eye, c.rule, c.eye));
  }
  tally.check(failures.count == 0, "validation rules and their order", failures.detail());

  Config small = good;
  small.eye[1].src_base = make_config(1920, 1080, 2048, 1152, Intrinsics{}, Intrinsics{}).eye[1].src_base;
  small.eye[0].src_base = 0xfff00000ull;
  small.eye[0].src_pitch = 256 * 256;
  small.eye[0].src_height = 128;  // 16 block rows reach 2^32 exactly
  ValidationResult at_32 = validate(small, 32);
  small.eye[0].src_height = 129;
  ValidationResult past_32 = validate(small, 32);
  small.eye[0].src_height = 128;
  ValidationResult wide_64 = validate(good, 64);
  ValidationResult good_32 = validate(good, 32);
  tally.check(at_32.rule == 0 && past_32.rule == 6 && past_32.eye == 0 && wide_64.rule == 0 &&
                  good_32.rule == 6 && good_32.eye == 1,
              "extent rules follow AXI_ADDR_WIDTH",
              format("%u %u %u %u", at_32.rule, past_32.rule, wide_64.rule, good_32.rule));
}

// SCHEDULING AND LAYOUT
void test_layout(Tally& tally) {
  Config config = make_config(1912, 1000, 100, 20, Intrinsics{}, Intrinsics{});
  config.active_start = 20;
  config.band_lead = 25;
  bool geometry = tiles_per_row(1912) == 60 && tiles_per_row(1920) == 60 &&
                  tiles_per_row(8) == 1 && bands_per_frame(1000) == 32 &&
                  bands_per_frame(1080) == 34 && band_start_line(config, 0) == 0 &&
                  band_start_line(config, 1) == 27 && band_deadline_line(config, 0) == 20 &&
                  band_deadline_line(config, 3) == 116;
  bool late = !band_late(116, 5, 115, 5) && band_late(116, 5, 116, 5) && band_late(116, 5, 0, 6) &&
              band_late(116, 5, 117, 5);
  tally.check(geometry, "tiles, bands, start and deadline lines");
  tally.check(late, "late predicate");

  const EyeConfig& eye = config.eye[0];
  bool records = plane_record_address(config, 0, 0, 0) == eye.plane_base &&
                 plane_record_address(config, 0, 2, 5) == eye.plane_base + 64 * 2 * 15 + 80 &&
                 plane_burst_address(config, 0, 2, 5) == eye.plane_base + 64 * 2 * 15 + 64;
  tally.check(records, "plane-record addresses");

  // Block-linear layout: every texel in its own word inside the buffer, lines of 4x4 texels
  std::set<uint64_t> seen;
  bool layout = true;
  const uint64_t end = eye.src_base + uint64_t(eye.src_pitch) * ((eye.src_height + 7) / 8);
  for (unsigned y = 0; y < eye.src_height; ++y)
    for (unsigned x = 0; x < eye.src_width; ++x) {
      uint64_t address = texel_address(eye, x, y);
      layout &= seen.insert(address).second && address >= eye.src_base && address + 4 <= end;
      layout &= (address & ~uint64_t(63)) == line_of_texel(eye, x, y);
      layout &= (address & 63) == 16 * (y & 3) + 4 * (x & 3);
    }
  layout &= texel_address(eye, 9, 13) == eye.src_base + eye.src_pitch + 256 + 128 + 0 + 16 + 4;
  SparseMemory memory;
  Image ramp = ramp_image(eye.src_width, eye.src_height);
  write_eye_buffer(memory.writer(), eye, ramp);
  for (unsigned y = 0; y < eye.src_height; ++y)
    for (unsigned x = 0; x < eye.src_width; ++x)
      layout &= memory.read32(texel_address(eye, x, y)) == ramp.at(x, y);
  tally.check(layout, "block-linear texel and line addresses");

  // Ramp slopes stay within 8 LSB per texel
  Image big = ramp_image(700, 700);
  int steepest = 0;
  for (unsigned y = 0; y + 1 < 700; ++y)
    for (unsigned x = 0; x + 1 < 700; ++x)
      for (int c = 0; c < 24; c += 8) {
        int here = (big.at(x, y) >> c) & 0xff;
        steepest = std::max(steepest, std::abs(here - int((big.at(x + 1, y) >> c) & 0xff)));
        steepest = std::max(steepest, std::abs(here - int((big.at(x, y + 1) >> c) & 0xff)));
      }
  tally.check(steepest <= 8 && (big.at(3, 3) >> 24) == 255, "ramp image slopes at most 8 LSB",
              format("steepest %d", steepest));

  // Output bursts cover each in-frame pixel once, at every data width
  bool bursts = true;
  for (unsigned width : {64u, 128u, 256u}) {
    std::set<uint64_t> words;
    unsigned count = 0;
    for (unsigned band = 0; band < bands_per_frame(config.out_height); ++band)
      for (unsigned tx = 0; tx < tiles_per_row(config.out_width); ++tx)
        for (const WriteBurst& burst : tile_write_bursts(config, 1, band, tx, width)) {
          count++;
          bursts &= burst.bytes == burst.beats * width / 8 && burst.beats >= 1;
          bursts &= (burst.address & 4095) + burst.bytes <= 4096;
          for (unsigned k = 0; k < burst.bytes; k += 4) bursts &= words.insert(burst.address + k).second;
        }
    bursts &= words.size() == size_t(config.out_width) * config.out_height;
    bursts &= count == 60 * 1000;
    bursts &= *words.begin() == config.eye[1].out_base;
  }
  auto last = tile_write_bursts(config, 0, 31, 59, 128);
  bursts &= last.size() == 8 && last[0].bytes == 4 * 24 && last[0].beats == 6 &&
            last[7].address == config.eye[0].out_base + 999ull * config.eye[0].out_pitch + 128 * 59;
  tally.check(bursts, "output row bursts");

  CacheWindow w16 = cache_window(16), w32 = cache_window(32), w64 = cache_window(64);
  Box fits{true, 3, 0, 127, 63}, wide{true, 3, 0, 128, 63};
  tally.check(w16.x == 16 && w16.y == 16 && w32.x == 32 && w32.y == 16 && w64.x == 32 &&
                  w64.y == 32 && box_fits(fits, w32) && !box_fits(wide, w32) &&
                  box_fits(Box{true, 4, 4, 67, 67}, w16) && !box_fits(Box{true, 3, 4, 67, 67}, w16),
              "cache window and fit test");
}

// SCIPY CASE
// Writes bands rendered by the model in the layout that the SciPy comparison reads. Seed 0 is
// a small fixed scene; any other seed draws a full-size scene from the target pose range.
void write_case(const std::string& folder, uint64_t seed) {
  Scene scene;
  std::mt19937_64 rng(seed);
  Pose pose;
  std::vector<unsigned> bands;
  if (seed == 0) {
    scene.config = make_config(320, 128, 400, 160, Intrinsics{1000, 1000, 160, 64},
                               Intrinsics{1000, 1000, 200, 80});
    pose = make_pose(6, -4, 3, 12, -8, 5);
    bands = {0, 1, 3};
  } else {
    scene.config = make_config(1920, 1080, 2048, 1152, Intrinsics{},
                               Intrinsics{1000, 1000, 1024, 576});
    pose = make_pose(uniform(rng, -10, 10), uniform(rng, -10, 10), uniform(rng, -5, 5),
                     uniform(rng, -20, 20), uniform(rng, -20, 20), uniform(rng, -20, 20));
    bands = {0, unsigned(1 + rng() % 32), 33};
  }
  const unsigned width = scene.config.out_width, height = scene.config.out_height;
  const unsigned tiles = tiles_per_row(width);

  std::vector<std::vector<PlaneRecord>> planes;
  for (unsigned band : bands) {
    std::vector<PlaneRecord> records;
    for (unsigned tx = 0; tx < tiles; ++tx)
      records.push_back(seed == 0 ? make_plane(3.0 * tx - 15, 4.0 * band - 6, 0.4 + 0.3 * tx)
                                  : make_plane(uniform(rng, -40, 40), uniform(rng, -40, 40),
                                               std::exp(uniform(rng, std::log(0.3),
                                                                std::log(10.0)))));
    planes.push_back(records);
    load_scene(scene, records, band, false, 1);
  }

  std::vector<std::vector<uint32_t>> out(2, std::vector<uint32_t>(size_t(width) * height, 0));
  for (size_t k = 0; k < bands.size(); ++k) {
    BandResult result =
        render_band(scene.config, scene.params, pose, bands[k], scene.memory.reader(), {});
    for (unsigned e = 0; e < 2; ++e)
      for (const PixelWrite& p : result.eye[e].pixels) out[e][size_t(p.y) * width + p.x] = p.rgba;
  }

  auto write_rgba = [&](const std::string& name, const std::vector<uint32_t>& pixels) {
    std::ofstream file(folder + "/" + name, std::ios::binary);
    for (uint32_t texel : pixels) {
      uint8_t bytes[4] = {uint8_t(texel), uint8_t(texel >> 8), uint8_t(texel >> 16),
                          uint8_t(texel >> 24)};
      file.write(reinterpret_cast<const char*>(bytes), 4);
    }
    if (!file) throw std::runtime_error("cannot write " + name);
  };
  std::ofstream json(folder + "/case.json");
  json << "{\n  \"out_width\": " << width << ",\n  \"out_height\": " << height
       << ",\n  \"eyes\": [\n";
  for (unsigned e = 0; e < 2; ++e) {
    const EyeConfig& eye = scene.config.eye[e];
    json << "    {\"a\": [";
    for (int k = 0; k < 9; ++k) json << eye.a[k] << (k < 8 ? ", " : "");
    json << "], \"b\": [";
    for (int k = 0; k < 9; ++k) json << eye.b[k] << (k < 8 ? ", " : "");
    json << "], \"src_width\": " << eye.src_width << ", \"src_height\": " << eye.src_height
         << "}" << (e ? "\n" : ",\n");
    write_rgba("src_" + std::to_string(e) + ".rgba", scene.images[e].rgba);
    write_rgba("out_" + std::to_string(e) + ".rgba", out[e]);
  }
  json << "  ],\n  \"bands\": [\n";
  for (size_t k = 0; k < bands.size(); ++k) {
    json << "    {\"band\": " << bands[k] << ", \"q\": [" << pose.qw << ", " << pose.qx << ", "
         << pose.qy << ", " << pose.qz << "], \"t\": [" << pose.tx << ", " << pose.ty << ", "
         << pose.tz << "],\n     \"planes\": [";
    for (unsigned e = 0; e < 2; ++e) {
      json << "[";
      for (size_t tx = 0; tx < planes[k].size(); ++tx) {
        const PlaneRecord& r = planes[k][tx];
        json << "[" << r.n[0] << ", " << r.n[1] << ", " << r.n[2] << ", " << r.rho << "]"
             << (tx + 1 < planes[k].size() ? ", " : "");
      }
      json << "]" << (e ? "" : ", ");
    }
    json << "]}" << (k + 1 < bands.size() ? ",\n" : "\n");
  }
  json << "  ]\n}\n";
  if (!json) throw std::runtime_error("cannot write case.json");
}

}  // namespace

int main(int argc, char** argv) {
  if ((argc == 3 || argc == 4) && std::string(argv[1]) == "--write-case") {
    try {
      write_case(argv[2], argc == 4 ? std::stoull(argv[3]) : 0);
    } catch (const std::exception& error) {
      std::fprintf(stderr, "%s\n", error.what());
      return 1;
    }
    return 0;
  }
  if (argc != 1) {
    std::fprintf(stderr, "usage: %s [--write-case FOLDER [SEED]]\n", argv[0]);
    return 2;
  }

  Tally tally;
  std::mt19937_64 rng(0x41545701);
  const std::vector<std::pair<const char*, std::function<void()>>> groups = {
      {"setup float", [&] { test_sf(tally, rng); }},
      {"projection", [&] { test_projection(tally, rng); }},
      {"blend", [&] { test_blend(tally, rng); }},
      {"homography", [&] { test_homography(tally, rng); }},
      {"split", [&] { test_split(tally); }},
      {"render", [&] { test_render(tally, rng); }},
      {"identity", [&] { test_identity(tally); }},
      {"configuration", [&] { test_config(tally); }},
      {"layout", [&] { test_layout(tally); }},
  };
  for (const auto& group : groups) {
    try {
      group.second();
    } catch (const std::exception& error) {
      tally.check(false, std::string(group.first) + " ran to the end", error.what());
    }
  }
  std::printf("%u passed, %u failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
