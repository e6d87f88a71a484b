// Unit test of atw_filter against a reference bilinear blend.
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vatw_filter.h"
#include "verilated.h"

namespace {

constexpr int kSample = 0;
constexpr int kPoisoned = 2;

struct Entry {
  int eye, band, tile_x, px, py;
  bool last_of_tile, last_of_band;
  int lane_valid;
  int kind[2];
  int poison;
  uint32_t texel[2][4];  // t00, t10, t01, t11
  int fx[2], fy[2];
};

struct Pixel {
  int eye, band, tile_x, px, py;
  bool last_of_tile, last_of_band;
  int lane_valid;
  uint32_t data[2];
  int poison;
};

uint32_t blend(const uint32_t t[4], int fx, int fy) {
  uint32_t out = 0;
  for (int c = 0; c < 4; ++c) {
    const uint32_t t00 = (t[0] >> (8 * c)) & 0xff;
    const uint32_t t10 = (t[1] >> (8 * c)) & 0xff;
    const uint32_t t01 = (t[2] >> (8 * c)) & 0xff;
    const uint32_t t11 = (t[3] >> (8 * c)) & 0xff;
    const uint32_t top = t00 * (256 - fx) + t10 * fx;
    const uint32_t bot = t01 * (256 - fx) + t11 * fx;
    const uint32_t value = (top * (256 - fy) + bot * fy + (1u << 15)) >> 16;
    out |= value << (8 * c);
  }
  return out;
}

Pixel reference(const Entry& e) {
  Pixel p{e.eye, e.band, e.tile_x, e.px, e.py, e.last_of_tile, e.last_of_band, e.lane_valid, {0, 0}, 0};
  for (int l = 0; l < 2; ++l) {
    const bool valid = (e.lane_valid >> l) & 1;
    const bool poisoned_line = (e.poison >> l) & 1;
    if (valid && e.kind[l] == kSample && !poisoned_line) p.data[l] = blend(e.texel[l], e.fx[l], e.fy[l]);
    if (valid && (e.kind[l] == kPoisoned || (e.kind[l] == kSample && poisoned_line))) p.poison |= 1 << l;
  }
  return p;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  long count = 100000;
  for (int a = 1; a < argc; ++a) {
    const std::string arg = argv[a];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+count=", 0) == 0) count = std::stol(arg.substr(7));
  }
  std::mt19937_64 rng(seed);
  auto pick = [&](int n) { return static_cast<int>(rng() % n); };
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  auto dut = std::make_unique<Vatw_filter>(context.get());

  auto fraction = [&]() {
    const int choice = pick(8);
    if (choice == 0) return 0;
    if (choice == 1) return 255;
    if (choice == 2) return 1 + pick(2) * 127;
    return pick(256);
  };
  auto texel = [&]() {
    uint32_t t = 0;
    for (int c = 0; c < 4; ++c) {
      const int choice = pick(6);
      const uint32_t channel = choice == 0 ? 0 : (choice == 1 ? 255 : static_cast<uint32_t>(pick(256)));
      t |= channel << (8 * c);
    }
    return t;
  };
  auto make_entry = [&]() {
    Entry e{};
    e.eye = pick(2);
    e.band = pick(64);
    e.tile_x = pick(64);
    e.px = 2 * pick(16);
    e.py = pick(32);
    e.last_of_tile = pick(4) == 0;
    e.last_of_band = e.last_of_tile && pick(2) == 0;
    const int valid_choice = pick(6);
    e.lane_valid = valid_choice == 0 ? 1 : (valid_choice == 1 ? 2 : 3);
    for (int l = 0; l < 2; ++l) {
      e.kind[l] = pick(3) == 0 ? pick(4) : kSample;
      e.fx[l] = fraction();
      e.fy[l] = fraction();
      for (int k = 0; k < 4; ++k) e.texel[l][k] = texel();
      if (pick(5) == 0) {
        // Flat quads and a single hot corner check the rounding at the extremes.
        const uint32_t flat = texel();
        for (int k = 0; k < 4; ++k) e.texel[l][k] = pick(2) ? flat : 0;
      }
    }
    e.poison = pick(4) == 0 ? pick(4) : 0;
    return e;
  };

  auto drive = [&](const Entry& e) {
    dut->s_texel_eye = e.eye;
    dut->s_texel_band = e.band;
    dut->s_texel_tile_x = e.tile_x;
    dut->s_texel_px = e.px;
    dut->s_texel_py = e.py;
    dut->s_texel_last_of_tile = e.last_of_tile;
    dut->s_texel_last_of_band = e.last_of_band;
    dut->s_texel_lane_valid = e.lane_valid;
    dut->s_texel_kind = e.kind[0] | (e.kind[1] << 2);
    dut->s_texel_poison = e.poison;
    for (int l = 0; l < 2; ++l)
      for (int k = 0; k < 4; ++k) dut->s_texel_data[4 * l + k] = e.texel[l][k];
    dut->s_texel_fx = e.fx[0] | (e.fx[1] << 8);
    dut->s_texel_fy = e.fy[0] | (e.fy[1] << 8);
  };

  std::deque<Pixel> expected;
  long sent = 0, checked = 0, errors = 0, blended = 0, poisoned = 0;
  bool valid = false;
  Entry current{};
  uint64_t cycle = 0, last_progress = 0;
  double ready_chance = 0.6;
  uint64_t full_rate_start = 0, full_rate_end = 0;
  long full_rate_outputs = 0;

  dut->rst_n = 0;
  dut->s_texel_valid = 0;
  dut->m_pixel_ready = 0;
  for (int c = 0; c < 4; ++c) {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
  }
  dut->rst_n = 1;

  while (checked < count && cycle - last_progress < 1000) {
    // The last quarter runs with both sides always ready, which must give one entry per clock.
    const bool full_rate = checked >= count - count / 4;
    ready_chance = full_rate ? 1.0 : 0.6;
    if (!valid && sent < count && (full_rate || pick(5) != 0)) {
      current = make_entry();
      drive(current);
      valid = true;
    }
    dut->s_texel_valid = valid;
    dut->m_pixel_ready = (rng() % 1000) < ready_chance * 1000;
    dut->clk = 0;
    dut->eval();

    if (dut->m_pixel_valid && dut->m_pixel_ready) {
      last_progress = cycle;
      if (expected.empty()) {
        std::printf("FAIL filter: output without input\n");
        return 1;
      }
      const Pixel e = expected.front();
      expected.pop_front();
      ++checked;
      const uint64_t data = dut->m_pixel_data;
      const bool match = dut->m_pixel_eye == e.eye && dut->m_pixel_band == e.band &&
                         dut->m_pixel_tile_x == e.tile_x && dut->m_pixel_px == e.px &&
                         dut->m_pixel_py == e.py && dut->m_pixel_last_of_tile == e.last_of_tile &&
                         dut->m_pixel_last_of_band == e.last_of_band &&
                         dut->m_pixel_lane_valid == e.lane_valid &&
                         static_cast<uint32_t>(data) == e.data[0] &&
                         static_cast<uint32_t>(data >> 32) == e.data[1] && dut->m_pixel_poison == e.poison;
      if (!match) {
        if (errors < 10)
          std::printf("mismatch at output %ld: data %016llx poison %d, expected %08x%08x poison %d\n",
                      checked, static_cast<unsigned long long>(data), dut->m_pixel_poison, e.data[1],
                      e.data[0], e.poison);
        ++errors;
      }
      blended += (e.data[0] != 0) + (e.data[1] != 0);
      poisoned += e.poison != 0;
      if (full_rate) {
        if (full_rate_outputs == 0) full_rate_start = cycle;
        ++full_rate_outputs;
        full_rate_end = cycle;
      }
    }
    if (valid && dut->s_texel_ready) {
      expected.push_back(reference(current));
      ++sent;
      valid = false;
    }

    dut->clk = 1;
    dut->eval();
    ++cycle;
  }

  dut->final();
  const double rate =
      static_cast<double>(full_rate_outputs) / static_cast<double>(full_rate_end - full_rate_start + 1);
  std::printf("filter: %ld entries checked, %ld lanes with colour, %ld with poison, %ld errors, "
              "%.4f entries per clock when always ready\n",
              checked, blended, poisoned, errors, rate);
  if (checked == count && errors == 0 && blended > 0 && poisoned > 0 && rate > 0.999) {
    std::printf("PASS filter\n");
    return 0;
  }
  std::printf("FAIL filter\n");
  return 1;
}
