#include "atw_config.h"

#include <algorithm>
#include <stdexcept>

#include "atw_regs.h"

namespace atw {

namespace {

using uint128 = unsigned __int128;

uint32_t size_word(unsigned width, unsigned height) {
  return ((width << ATW_SIZE_WIDTH_SHIFT) & ATW_SIZE_WIDTH_MASK) |
         ((height << ATW_SIZE_HEIGHT_SHIFT) & ATW_SIZE_HEIGHT_MASK);
}

unsigned ceil_div(unsigned value, unsigned divisor) { return (value + divisor - 1) / divisor; }

}  // namespace

// REGISTERS
std::vector<RegisterWrite> Config::register_writes() const {
  std::vector<RegisterWrite> writes;
  writes.push_back({ATW_REG_OUT_SIZE, size_word(out_width, out_height)});
  writes.push_back({ATW_REG_TIMING,
                    ((active_start << ATW_TIMING_ACTIVE_START_SHIFT) & ATW_TIMING_ACTIVE_START_MASK) |
                        ((band_lead << ATW_TIMING_BAND_LEAD_SHIFT) & ATW_TIMING_BAND_LEAD_MASK)});
  writes.push_back({ATW_REG_STALE_LIMIT, stale_limit});

  for (unsigned e = 0; e < 2; ++e) {
    const EyeConfig& cfg = eye[e];
    const uint32_t base = ATW_REG_EYE(e);
    for (unsigned k = 0; k < 9; ++k) writes.push_back({base + ATW_EYE_A(k), uint32_t(cfg.a[k])});
    for (unsigned k = 0; k < 9; ++k) writes.push_back({base + ATW_EYE_B(k), uint32_t(cfg.b[k])});
    writes.push_back({base + ATW_EYE_SRC_BASE_LO, uint32_t(cfg.src_base)});
    writes.push_back({base + ATW_EYE_SRC_BASE_HI, uint32_t(cfg.src_base >> 32)});
    writes.push_back({base + ATW_EYE_SRC_SIZE, size_word(cfg.src_width, cfg.src_height)});
    writes.push_back({base + ATW_EYE_SRC_PITCH, cfg.src_pitch});
    writes.push_back({base + ATW_EYE_PLANE_BASE_LO, uint32_t(cfg.plane_base)});
    writes.push_back({base + ATW_EYE_PLANE_BASE_HI, uint32_t(cfg.plane_base >> 32)});
    writes.push_back({base + ATW_EYE_OUT_BASE_LO, uint32_t(cfg.out_base)});
    writes.push_back({base + ATW_EYE_OUT_BASE_HI, uint32_t(cfg.out_base >> 32)});
    writes.push_back({base + ATW_EYE_OUT_PITCH, cfg.out_pitch});
  }
  return writes;
}

Config Config::from_registers(const std::function<uint32_t(uint32_t offset)>& read) {
  Config config;
  uint32_t size = read(ATW_REG_OUT_SIZE);
  config.out_width = (size & ATW_SIZE_WIDTH_MASK) >> ATW_SIZE_WIDTH_SHIFT;
  config.out_height = (size & ATW_SIZE_HEIGHT_MASK) >> ATW_SIZE_HEIGHT_SHIFT;
  uint32_t timing = read(ATW_REG_TIMING);
  config.active_start = (timing & ATW_TIMING_ACTIVE_START_MASK) >> ATW_TIMING_ACTIVE_START_SHIFT;
  config.band_lead = (timing & ATW_TIMING_BAND_LEAD_MASK) >> ATW_TIMING_BAND_LEAD_SHIFT;
  config.stale_limit = read(ATW_REG_STALE_LIMIT);

  for (unsigned e = 0; e < 2; ++e) {
    EyeConfig& cfg = config.eye[e];
    const uint32_t base = ATW_REG_EYE(e);
    auto wide = [&](uint32_t low) {
      return uint64_t(read(base + low)) | (uint64_t(read(base + low + 4)) << 32);
    };
    for (unsigned k = 0; k < 9; ++k) cfg.a[k] = int32_t(read(base + ATW_EYE_A(k)));
    for (unsigned k = 0; k < 9; ++k) cfg.b[k] = int32_t(read(base + ATW_EYE_B(k)));
    cfg.src_base = wide(ATW_EYE_SRC_BASE_LO);
    uint32_t src_size = read(base + ATW_EYE_SRC_SIZE);
    cfg.src_width = (src_size & ATW_SIZE_WIDTH_MASK) >> ATW_SIZE_WIDTH_SHIFT;
    cfg.src_height = (src_size & ATW_SIZE_HEIGHT_MASK) >> ATW_SIZE_HEIGHT_SHIFT;
    cfg.src_pitch = read(base + ATW_EYE_SRC_PITCH);
    cfg.plane_base = wide(ATW_EYE_PLANE_BASE_LO);
    cfg.out_base = wide(ATW_EYE_OUT_BASE_LO);
    cfg.out_pitch = read(base + ATW_EYE_OUT_PITCH);
  }
  return config;
}

Config Config::as_registered() const {
  std::vector<RegisterWrite> writes = register_writes();
  return from_registers([&](uint32_t offset) {
    for (const RegisterWrite& write : writes)
      if (write.offset == offset) return write.value;
    throw std::logic_error("configuration register missing from the write list");
  });
}

// VALIDATION
ValidationResult validate(const Config& shadow, unsigned axi_addr_width) {
  const Config config = shadow.as_registered();
  const uint128 limit = uint128(1) << axi_addr_width;

  if (config.out_width % 8 != 0 || config.out_width < 8 || config.out_width > 1920)
    return {ATW_RULE_OUT_WIDTH, 0};
  if (config.out_height % 8 != 0 || config.out_height < 8 || config.out_height > 1080)
    return {ATW_RULE_OUT_HEIGHT, 0};
  if (config.band_lead < 1 || config.band_lead > 32 ||
      config.active_start + config.out_height > 4095)
    return {ATW_RULE_TIMING, 0};

  const unsigned tx = tiles_per_row(config.out_width);
  const unsigned tb = bands_per_frame(config.out_height);
  for (unsigned e = 0; e < 2; ++e) {
    const EyeConfig& eye = config.eye[e];
    if (eye.src_width < 2 || eye.src_width > 2048 || eye.src_height < 2 || eye.src_height > 2048)
      return {ATW_RULE_SRC_SIZE, e};
    if (eye.src_base % 256 != 0 || eye.src_pitch % 256 != 0 ||
        eye.src_pitch < 256 * ceil_div(eye.src_width, 8) || eye.src_pitch >= (1u << 20))
      return {ATW_RULE_SRC_ALIGN, e};
    if (uint128(eye.src_base) + uint128(eye.src_pitch) * ceil_div(eye.src_height, 8) > limit)
      return {ATW_RULE_SRC_EXTENT, e};
    if (eye.plane_base % 64 != 0) return {ATW_RULE_PLANE_ALIGN, e};
    if (uint128(eye.plane_base) + uint128(64) * ceil_div(tx, 4) * tb > limit)
      return {ATW_RULE_PLANE_EXTENT, e};
    if (eye.out_base % 128 != 0 || eye.out_pitch % 128 != 0 ||
        eye.out_pitch < 4 * config.out_width || eye.out_pitch >= (1u << 20) ||
        uint128(eye.out_base) + uint128(eye.out_pitch) * config.out_height > limit)
      return {ATW_RULE_OUT_BUFFER, e};
  }
  return {};
}

// FRAME GEOMETRY
unsigned tiles_per_row(unsigned out_width) { return ceil_div(out_width, 32); }
unsigned bands_per_frame(unsigned out_height) { return ceil_div(out_height, 32); }

unsigned band_start_line(const Config& config, unsigned band) {
  int line = int(config.active_start) + 32 * int(band) - int(config.band_lead);
  return unsigned(std::max(0, line));
}

unsigned band_deadline_line(const Config& config, unsigned band) {
  return config.active_start + 32 * band;
}

bool band_late(unsigned deadline_line, uint64_t band_epoch, unsigned done_line,
               uint64_t done_epoch) {
  return done_epoch != band_epoch || done_line >= deadline_line;
}

// ADDRESSES
uint64_t plane_record_address(const Config& config, unsigned eye, unsigned band, unsigned tile_x) {
  const uint64_t row_bursts = ceil_div(tiles_per_row(config.out_width), 4);
  return config.eye[eye].plane_base + 64 * band * row_bursts + 16 * uint64_t(tile_x);
}

uint64_t plane_burst_address(const Config& config, unsigned eye, unsigned band, unsigned tile_x) {
  return plane_record_address(config, eye, band, tile_x) & ~uint64_t(63);
}

uint64_t texel_address(const EyeConfig& eye, unsigned x, unsigned y) {
  return eye.src_base + uint64_t(y >> 3) * eye.src_pitch + uint64_t(x >> 3) * 256 +
         ((y >> 2) & 1) * 128 + ((x >> 2) & 1) * 64 + (y & 3) * 16 + (x & 3) * 4;
}

uint64_t line_fill_address(const EyeConfig& eye, unsigned lx, unsigned ly) {
  return eye.src_base + uint64_t(ly >> 1) * eye.src_pitch + uint64_t(lx >> 1) * 256 +
         (ly & 1) * 128 + (lx & 1) * 64;
}

uint64_t output_address(const EyeConfig& eye, unsigned x, unsigned y) {
  return eye.out_base + uint64_t(y) * eye.out_pitch + 4 * uint64_t(x);
}

std::vector<WriteBurst> tile_write_bursts(const Config& config, unsigned eye, unsigned band,
                                          unsigned tile_x, unsigned axi_data_width) {
  std::vector<WriteBurst> bursts;
  const unsigned columns = std::min(32u, config.out_width - 32 * tile_x);
  const unsigned bytes = 4 * columns;
  const unsigned data_bytes = axi_data_width / 8;
  for (unsigned r = 0; r < 32; ++r) {
    unsigned line = 32 * band + r;
    if (line >= config.out_height) break;
    uint64_t address = config.eye[eye].out_base + uint64_t(line) * config.eye[eye].out_pitch +
                       128 * uint64_t(tile_x);
    bursts.push_back({address, bytes, bytes / data_bytes, line});
  }
  return bursts;
}

CacheWindow cache_window(unsigned tcache_kb) {
  switch (tcache_kb) {
    case 16: return {16, 16};
    case 32: return {32, 16};
    case 64: return {32, 32};
    default: throw std::invalid_argument("TCACHE_KB must be 16, 32 or 64");
  }
}

}  // namespace atw
