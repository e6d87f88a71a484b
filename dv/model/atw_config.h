#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

#include "atw_arith.h"

// BUILD PARAMETERS
// The testbench build passes the top's parameters as defines.
#ifndef ATW_AXI_DATA_WIDTH
#define ATW_AXI_DATA_WIDTH 128
#endif
#ifndef ATW_AXI_ADDR_WIDTH
#define ATW_AXI_ADDR_WIDTH 40
#endif
#ifndef ATW_MAX_READ_BURSTS
#define ATW_MAX_READ_BURSTS 32
#endif
#ifndef ATW_TCACHE_KB
#define ATW_TCACHE_KB 32
#endif

namespace atw {

struct BuildParams {
  unsigned axi_data_width = ATW_AXI_DATA_WIDTH;
  unsigned axi_addr_width = ATW_AXI_ADDR_WIDTH;
  unsigned max_read_bursts = ATW_MAX_READ_BURSTS;
  unsigned tcache_kb = ATW_TCACHE_KB;
};

// CONFIGURATION
// Decoded register fields. Values wider than their field are cut to it on the way to the
// registers, and validation sees the cut values, as the hardware does.
struct EyeConfig {
  RawMatrix a{};  // 16 fraction bits
  RawMatrix b{};  // 28 fraction bits
  uint64_t src_base = 0;
  unsigned src_width = 0;
  unsigned src_height = 0;
  uint32_t src_pitch = 0;
  uint64_t plane_base = 0;
  uint64_t out_base = 0;
  uint32_t out_pitch = 0;
};

struct RegisterWrite {
  uint32_t offset;
  uint32_t value;
};

struct Config {
  unsigned out_width = 0;
  unsigned out_height = 0;
  unsigned active_start = 0;
  unsigned band_lead = 0;
  uint32_t stale_limit = 0;
  std::array<EyeConfig, 2> eye{};

  // Every configuration register at 0x100 and above, in address order
  std::vector<RegisterWrite> register_writes() const;
  static Config from_registers(const std::function<uint32_t(uint32_t offset)>& read);
  Config as_registered() const;  // fields cut to their register widths
};

struct ValidationResult {
  unsigned rule = 0;  // 0 for a valid set
  unsigned eye = 0;
};

ValidationResult validate(const Config& config, unsigned axi_addr_width);

// FRAME GEOMETRY
unsigned tiles_per_row(unsigned out_width);      // TX
unsigned bands_per_frame(unsigned out_height);   // TB
unsigned band_start_line(const Config& config, unsigned band);
unsigned band_deadline_line(const Config& config, unsigned band);

// Late when done at or past the deadline line in the band's own epoch, or in any later epoch
bool band_late(unsigned deadline_line, uint64_t band_epoch, unsigned done_line,
               uint64_t done_epoch);

// ADDRESSES
uint64_t plane_record_address(const Config& config, unsigned eye, unsigned band, unsigned tile_x);
uint64_t plane_burst_address(const Config& config, unsigned eye, unsigned band, unsigned tile_x);
uint64_t texel_address(const EyeConfig& eye, unsigned x, unsigned y);
uint64_t line_fill_address(const EyeConfig& eye, unsigned lx, unsigned ly);
inline uint64_t line_of_texel(const EyeConfig& eye, unsigned x, unsigned y) {
  return line_fill_address(eye, x >> 2, y >> 2);
}
uint64_t output_address(const EyeConfig& eye, unsigned x, unsigned y);

struct WriteBurst {
  uint64_t address;
  unsigned bytes;
  unsigned beats;  // AWLEN + 1
  unsigned row;    // output line
};

// One INCR burst per tile row inside the frame, in row order
std::vector<WriteBurst> tile_write_bursts(const Config& config, unsigned eye, unsigned band,
                                          unsigned tile_x, unsigned axi_data_width);

// TEXEL CACHE GEOMETRY
struct CacheWindow {
  unsigned x;  // WIN_X, lines
  unsigned y;  // WIN_Y, lines
};

CacheWindow cache_window(unsigned tcache_kb);

}  // namespace atw
