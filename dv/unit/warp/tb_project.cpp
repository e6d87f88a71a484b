// Unit test of atw_project against the reference projection.
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vatw_project.h"
#include "verilated.h"
#include "warp_model.h"

namespace {

constexpr int kLatency = 15;
constexpr int64_t kAccMax = (int64_t{1} << 47) - 1;

struct Expected {
  uint64_t enabled_edge;
  int64_t u, v, w;
  warp_model::Projection result;
};

int64_t wrap48(int64_t value) { return (value << 16) >> 16; }

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  long count = 200000;
  for (int a = 1; a < argc; ++a) {
    const std::string arg = argv[a];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+count=", 0) == 0) count = std::stol(arg.substr(7));
  }
  std::mt19937_64 rng(seed);
  auto dut = std::make_unique<Vatw_project>(context.get());

  auto tick = [&]() {
    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
  };

  dut->rst_n = 0;
  dut->enable = 0;
  dut->in_valid = 0;
  for (int c = 0; c < 4; ++c) tick();
  dut->rst_n = 1;

  // Edge values of w first, then random magnitudes at every exponent.
  const int64_t edge_w[] = {1, 2, 3, int64_t{1} << 46, kAccMax, kAccMax - 1, (int64_t{1} << 23),
                            (int64_t{1} << 23) - 1, 0, -1, -kAccMax - 1, -(int64_t{1} << 46),
                            (int64_t{1} << 46) - 1, (int64_t{1} << 38) + (int64_t{1} << 37)};
  const int edge_count = sizeof(edge_w) / sizeof(edge_w[0]);

  // Coordinates at the top of the range, where the rounding carry meets the saturation
  const int64_t carry_w[] = {1, 3, int64_t{1} << 20, (int64_t{1} << 31) - 1};
  const int carry_count = sizeof(carry_w) / sizeof(carry_w[0]);
  const long directed = 3L * edge_count + carry_count;

  std::deque<Expected> expected;
  uint64_t enabled_edges = 0;
  long sent = 0, checked = 0, errors = 0, fronts = 0, saturated = 0;
  bool index_seen[256] = {};
  const long total = count + directed;

  while (checked < total) {
    dut->clk = 0;
    const bool enable = (rng() % 8) != 0;
    const bool valid = sent < total && (rng() % 4) != 0;
    int64_t u = 0, v = 0, w = 0;
    if (valid) {
      if (sent < 3L * edge_count) {
        w = edge_w[sent % edge_count];
        const int mode = static_cast<int>(sent / edge_count);
        u = mode == 0 ? w : (mode == 1 ? -kAccMax - 1 : kAccMax);
        v = mode == 0 ? 0 : wrap48(static_cast<int64_t>(rng()));
      } else if (sent < directed) {
        w = carry_w[sent - 3L * edge_count];
        u = 32768 * w;
        v = -32768 * w - w / 2 - 1;
      } else {
        const int shift = static_cast<int>(rng() % 48);
        w = wrap48(static_cast<int64_t>(rng())) >> shift;
        if (rng() % 8 == 0) w = static_cast<int64_t>(rng() % 4096) - 2048;
        const int64_t magnitude = w < 0 ? -w : w;
        if (rng() % 3 == 0) {
          u = wrap48(static_cast<int64_t>(rng())) >> (rng() % 48);
          v = wrap48(static_cast<int64_t>(rng())) >> (rng() % 48);
        } else {
          // Coordinates of a realistic source: up to about 2100 texels.
          const int64_t ku = static_cast<int64_t>(rng() % 2200) - 50;
          const int64_t kv = static_cast<int64_t>(rng() % 2200) - 50;
          const int64_t fu = static_cast<int64_t>(rng() % 256);
          const int64_t fv = static_cast<int64_t>(rng() % 256);
          u = wrap48(static_cast<int64_t>((static_cast<__int128>(magnitude) * (256 * ku + fu)) >> 8));
          v = wrap48(static_cast<int64_t>((static_cast<__int128>(magnitude) * (256 * kv + fv)) >> 8));
        }
      }
    }
    dut->enable = enable;
    dut->in_valid = valid;
    dut->in_u = static_cast<uint64_t>(u) & ((uint64_t{1} << 48) - 1);
    dut->in_v = static_cast<uint64_t>(v) & ((uint64_t{1} << 48) - 1);
    dut->in_w = static_cast<uint64_t>(w) & ((uint64_t{1} << 48) - 1);
    dut->eval();
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    if (!enable) continue;

    ++enabled_edges;
    if (valid) {
      const warp_model::Projection p = warp_model::project(u, v, w);
      expected.push_back({enabled_edges, u, v, w, p});
      ++sent;
      if (w > 0) {
        int z = 0;
        while (((w << z) >> 46) == 0) ++z;
        index_seen[((w << z) >> 38) & 0xff] = true;
      }
    }
    if (dut->out_valid) {
      if (expected.empty()) {
        std::printf("FAIL project: output without input\n");
        return 1;
      }
      const Expected e = expected.front();
      expected.pop_front();
      ++checked;
      const int32_t uq = static_cast<int32_t>(dut->out_uq << 8) >> 8;
      const int32_t vq = static_cast<int32_t>(dut->out_vq << 8) >> 8;
      const bool front = dut->out_front;
      // Sampled after the edge that registers the input, so the last stage is kLatency - 1 edges on.
      const bool latency_ok = enabled_edges == e.enabled_edge + kLatency - 1;
      if (front != e.result.front || uq != e.result.uq || vq != e.result.vq || !latency_ok) {
        if (errors < 10) {
          std::printf("mismatch u=%lld v=%lld w=%lld: front %d uq %d vq %d, expected %d %d %d%s\n",
                      static_cast<long long>(e.u), static_cast<long long>(e.v),
                      static_cast<long long>(e.w), front, uq, vq, e.result.front, e.result.uq,
                      e.result.vq, latency_ok ? "" : " (latency)");
        }
        ++errors;
      }
      fronts += e.result.front;
      saturated += e.result.uq == 8388607 || e.result.uq == -8388608;
    }
  }

  int indices = 0;
  for (bool seen : index_seen) indices += seen;
  dut->final();
  std::printf("project: %ld checked, %ld front, %ld saturated, %d of 256 seed indices, %ld errors\n",
              checked, fronts, saturated, indices, errors);
  if (errors == 0 && indices == 256 && fronts > 0 && saturated > 0) {
    std::printf("PASS project\n");
    return 0;
  }
  std::printf("FAIL project\n");
  return 1;
}
