#pragma once

// Transaction-level model of Itaipu-ATW, bit exact at the memory interface.
//
// A test builds an atw::Config, writes config.register_writes() over APB, and loads the eye
// buffers (write_eye_buffer) and plane records (write_plane_records) into memory. For each
// band it calls render_band() with the pose the band latched, a reader of that memory and,
// for error tests, the response of each 64-byte read burst. The result lists every output
// pixel the engine writes for each eye, with its address, and the band's read-error flag.
// Setup alone (grid, cells, split) is setup_tile(); the arithmetic is in atw_arith.h and the
// addresses and validation in atw_config.h. Everything lives in namespace atw.

#include <array>
#include <cstddef>
#include <cstdint>
#include <functional>
#include <memory>
#include <unordered_map>
#include <vector>

#include "atw_arith.h"
#include "atw_config.h"

namespace atw {

using MemoryRead = std::function<void(uint64_t address, void* data, size_t size)>;
using MemoryWrite = std::function<void(uint64_t address, const void* data, size_t size)>;

// AXI response (0 OKAY, 1 EXOKAY, 2 SLVERR, 3 DECERR) of the aligned 64-byte burst at an address
using ReadResponse = std::function<uint32_t(uint64_t burst_address)>;

inline bool is_error(uint32_t response) { return response >= 2; }

// SETUP
enum SubTileSize : unsigned { kSize8 = 0, kSize16 = 1, kSize32 = 2 };

inline unsigned sub_tile_pixels(unsigned size) { return 8u << size; }

struct Descriptor {
  unsigned eye = 0;
  unsigned band = 0;
  unsigned tile_x = 0;
  unsigned sub_x = 0;  // origin in units of 8 pixels
  unsigned sub_y = 0;
  unsigned size = kSize32;
  bool transparent = false;
  bool poison = false;
  bool first_of_eye = false;
  bool last_of_tile = false;
  bool last_of_band = false;
  GiMatrix gi{};
};

struct Box {
  bool valid = false;  // false when empty
  int x0 = 0;
  int y0 = 0;
  int x1 = 0;
  int y1 = 0;
};

Box box_union(const Box& a, const Box& b);
bool box_fits(const Box& box, const CacheWindow& window);

struct Cell {
  bool off_frame = false;
  unsigned front_corners = 0;
  bool transparent = false;
  Box box;  // clamped to the eye buffer, invalid when transparent
};

struct TileSetup {
  unsigned eye = 0;
  unsigned band = 0;
  unsigned tile_x = 0;
  bool poison = false;  // plane record failed
  PlaneRecord record;
  TileHomography homography;
  std::array<Uvw, 25> grid_uvw{};  // point (i, j) = (8 gi, 8 gj) at 5 gj + gi
  std::array<Projection, 25> grid{};
  std::array<Cell, 16> cells{};  // cell (ci, cj) at 4 cj + ci
  Box box;
  bool transparent = false;
  std::vector<Descriptor> descriptors;
};

TileSetup setup_tile(const Config& config, const BuildParams& params, unsigned eye,
                     unsigned band, unsigned tile_x, const BandConstants& constants,
                     const Mat3& b, const PlaneRecord& record);
TileSetup poisoned_tile(unsigned eye, unsigned band, unsigned tile_x);

PlaneRecord decode_plane_record(const uint8_t bytes[16]);
void encode_plane_record(const PlaneRecord& record, uint8_t bytes[16]);

// BAND RENDERING
enum PixelKind : uint8_t { kSample = 0, kTransparent = 1, kPoisoned = 2 };

struct PixelWrite {
  uint64_t address;
  uint32_t rgba;  // R in bits 7:0
  uint16_t x;
  uint16_t y;
  uint8_t kind;
};

struct EyeBand {
  std::vector<PixelWrite> pixels;  // row-major over the band's in-frame pixels
  std::vector<TileSetup> tiles;
  std::vector<Descriptor> descriptors;  // in issue order
  unsigned poisoned_pixels = 0;
};

struct BandResult {
  unsigned band = 0;
  unsigned width = 0;  // OUT_SIZE.WIDTH
  std::array<EyeBand, 2> eye;
  bool read_error = false;

  // Distinct failing bursts the band reads, sorted. READ_ERRORS counts refills as well, so it
  // can exceed this count when a poisoned line is evicted and read again.
  std::vector<uint64_t> error_bursts;

  std::vector<Descriptor> descriptors() const;  // left eye then right, as issued
  const PixelWrite& pixel(unsigned eye_index, unsigned x, unsigned y) const;
};

// A missing response function reads every burst as OKAY.
BandResult render_band(const Config& config, const BuildParams& params, const Pose& pose,
                       unsigned band, const MemoryRead& read, const ReadResponse& response = {});

// MEMORY AND IMAGES
class SparseMemory {
 public:
  void write(uint64_t address, const void* data, size_t size);
  void read(uint64_t address, void* data, size_t size) const;
  uint32_t read32(uint64_t address) const;
  MemoryRead reader() const;
  MemoryWrite writer();

 private:
  using Page = std::array<uint8_t, 4096>;
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
};

struct Image {
  unsigned width = 0;
  unsigned height = 0;
  std::vector<uint32_t> rgba;  // row-major
  uint32_t at(unsigned x, unsigned y) const { return rgba[size_t(y) * width + x]; }
};

struct RampSlopes {
  std::array<int, 3> x{3, 1, 7};  // R, G, B per texel in x
  std::array<int, 3> y{5, 8, 2};
};

// Triangle waves in each colour channel, so no step is larger than its slope; A is 255
Image ramp_image(unsigned width, unsigned height, const RampSlopes& slopes = {});
Image random_image(unsigned width, unsigned height, uint64_t seed);

void write_eye_buffer(const MemoryWrite& write, const EyeConfig& eye, const Image& image);
void write_plane_records(const MemoryWrite& write, const Config& config, unsigned eye,
                         unsigned band, const std::vector<PlaneRecord>& records);

}  // namespace atw
