#include "atw_model.h"

#include <algorithm>
#include <cstring>
#include <random>
#include <set>
#include <stdexcept>

namespace atw {

// BOXES
Box box_union(const Box& a, const Box& b) {
  if (!a.valid) return b;
  if (!b.valid) return a;
  return {true, std::min(a.x0, b.x0), std::min(a.y0, b.y0), std::max(a.x1, b.x1),
          std::max(a.y1, b.y1)};
}

bool box_fits(const Box& box, const CacheWindow& window) {
  return (box.x1 >> 2) - (box.x0 >> 2) < int(window.x) &&
         (box.y1 >> 2) - (box.y0 >> 2) < int(window.y);
}

// PLANE RECORDS
PlaneRecord decode_plane_record(const uint8_t bytes[16]) {
  PlaneRecord record;
  for (int c = 0; c < 3; ++c)
    record.n[c] = int16_t(uint16_t(bytes[2 * c] | (bytes[2 * c + 1] << 8)));
  record.rho = uint32_t(bytes[8]) | (uint32_t(bytes[9]) << 8) | (uint32_t(bytes[10]) << 16) |
               (uint32_t(bytes[11]) << 24);
  return record;
}

void encode_plane_record(const PlaneRecord& record, uint8_t bytes[16]) {
  std::memset(bytes, 0, 16);
  for (int c = 0; c < 3; ++c) {
    bytes[2 * c] = uint8_t(uint16_t(record.n[c]));
    bytes[2 * c + 1] = uint8_t(uint16_t(record.n[c]) >> 8);
  }
  for (int k = 0; k < 4; ++k) bytes[8 + k] = uint8_t(record.rho >> (8 * k));
}

// SETUP
namespace {

Descriptor make_descriptor(const TileSetup& tile, unsigned sub_x, unsigned sub_y, unsigned size,
                           bool transparent) {
  Descriptor d;
  d.eye = tile.eye;
  d.band = tile.band;
  d.tile_x = tile.tile_x;
  d.sub_x = sub_x;
  d.sub_y = sub_y;
  d.size = size;
  d.transparent = transparent;
  d.poison = tile.poison;
  d.gi = tile.homography.gi;
  return d;
}

Cell make_cell(const TileSetup& tile, const Config& config, unsigned ci, unsigned cj) {
  Cell cell;
  const EyeConfig& eye = config.eye[tile.eye];
  cell.off_frame = 32 * tile.tile_x + 8 * ci >= config.out_width ||
                   32 * tile.band + 8 * cj >= config.out_height;
  const Projection* corners[4] = {&tile.grid[5 * cj + ci], &tile.grid[5 * cj + ci + 1],
                                  &tile.grid[5 * (cj + 1) + ci], &tile.grid[5 * (cj + 1) + ci + 1]};
  for (const Projection* corner : corners) cell.front_corners += corner->front ? 1 : 0;

  const int x_last = int(eye.src_width) - 1;
  const int y_last = int(eye.src_height) - 1;
  if (cell.off_frame || cell.front_corners == 0) {
    cell.transparent = true;
  } else if (cell.front_corners == 4) {
    int x_min = corners[0]->uq >> 8, x_max = x_min;
    int y_min = corners[0]->vq >> 8, y_max = y_min;
    for (const Projection* corner : corners) {
      x_min = std::min(x_min, corner->uq >> 8);
      x_max = std::max(x_max, corner->uq >> 8);
      y_min = std::min(y_min, corner->vq >> 8);
      y_max = std::max(y_max, corner->vq >> 8);
    }
    Box box{true, x_min - 1, y_min - 1, x_max + 2, y_max + 2};
    if (box.x1 < 0 || box.y1 < 0 || box.x0 > x_last || box.y0 > y_last) {
      cell.transparent = true;
    } else {
      box.x0 = std::max(box.x0, 0);
      box.y0 = std::max(box.y0, 0);
      box.x1 = std::min(box.x1, x_last);
      box.y1 = std::min(box.y1, y_last);
      cell.box = box;
    }
  } else {
    cell.box = {true, 0, 0, x_last, y_last};
  }
  return cell;
}

}  // namespace

TileSetup poisoned_tile(unsigned eye, unsigned band, unsigned tile_x) {
  TileSetup tile;
  tile.eye = eye;
  tile.band = band;
  tile.tile_x = tile_x;
  tile.poison = true;
  tile.descriptors.push_back(make_descriptor(tile, 0, 0, kSize32, false));
  return tile;
}

TileSetup setup_tile(const Config& config, const BuildParams& params, unsigned eye,
                     unsigned band, unsigned tile_x, const BandConstants& constants,
                     const Mat3& b, const PlaneRecord& record) {
  TileSetup tile;
  tile.eye = eye;
  tile.band = band;
  tile.tile_x = tile_x;
  tile.record = record;
  tile.homography = tile_homography(constants, b, record, tile_x, band);

  // Grid
  for (unsigned gj = 0; gj < 5; ++gj)
    for (unsigned gi = 0; gi < 5; ++gi) {
      Uvw point = evaluate(tile.homography.gi, int(8 * gi), int(8 * gj));
      tile.grid_uvw[5 * gj + gi] = point;
      tile.grid[5 * gj + gi] = project(point);
    }

  // Cells and tile box
  tile.transparent = true;
  for (unsigned cj = 0; cj < 4; ++cj)
    for (unsigned ci = 0; ci < 4; ++ci) {
      Cell cell = make_cell(tile, config, ci, cj);
      tile.cells[4 * cj + ci] = cell;
      if (!cell.transparent) {
        tile.transparent = false;
        tile.box = box_union(tile.box, cell.box);
      }
    }

  // Split
  const CacheWindow window = cache_window(params.tcache_kb);
  if (tile.transparent || box_fits(tile.box, window)) {
    tile.descriptors.push_back(make_descriptor(tile, 0, 0, kSize32, tile.transparent));
    return tile;
  }
  for (unsigned sy = 0; sy < 2; ++sy)
    for (unsigned sx = 0; sx < 2; ++sx) {
      Box box;
      bool transparent = true;
      for (unsigned dy = 0; dy < 2; ++dy)
        for (unsigned dx = 0; dx < 2; ++dx) {
          const Cell& cell = tile.cells[4 * (2 * sy + dy) + 2 * sx + dx];
          if (cell.transparent) continue;
          transparent = false;
          box = box_union(box, cell.box);
        }
      if (transparent || box_fits(box, window)) {
        tile.descriptors.push_back(make_descriptor(tile, 2 * sx, 2 * sy, kSize16, transparent));
        continue;
      }
      for (unsigned dy = 0; dy < 2; ++dy)
        for (unsigned dx = 0; dx < 2; ++dx) {
          unsigned ci = 2 * sx + dx, cj = 2 * sy + dy;
          tile.descriptors.push_back(
              make_descriptor(tile, ci, cj, kSize8, tile.cells[4 * cj + ci].transparent));
        }
    }
  return tile;
}

// BAND RENDERING
std::vector<Descriptor> BandResult::descriptors() const {
  std::vector<Descriptor> all = eye[0].descriptors;
  all.insert(all.end(), eye[1].descriptors.begin(), eye[1].descriptors.end());
  return all;
}

const PixelWrite& BandResult::pixel(unsigned eye_index, unsigned x, unsigned y) const {
  const std::vector<PixelWrite>& pixels = eye[eye_index].pixels;
  size_t index = size_t(y - 32 * band) * width + x;
  if (y < 32 * band || x >= width || index >= pixels.size())
    throw std::out_of_range("pixel not written in this band");
  return pixels[index];
}

BandResult render_band(const Config& config, const BuildParams& params, const Pose& pose,
                       unsigned band, const MemoryRead& read, const ReadResponse& response) {
  BandResult result;
  result.band = band;
  result.width = config.out_width;
  const unsigned tiles = tiles_per_row(config.out_width);
  if (band >= bands_per_frame(config.out_height)) throw std::out_of_range("band beyond the frame");
  const unsigned rows = std::min(32u, config.out_height - 32 * band);

  // Responses depend on the address alone, so a line refilled after an eviction is poisoned
  // again and a slot's poison bit can be looked up by the line's address.
  std::set<uint64_t> error_bursts;
  std::unordered_map<uint64_t, bool> line_errors;
  auto burst_failed = [&](uint64_t address) {
    if (!response) return false;
    auto found = line_errors.find(address);
    if (found != line_errors.end()) return found->second;
    bool failed = is_error(response(address));
    line_errors.emplace(address, failed);
    return failed;
  };

  for (unsigned e = 0; e < 2; ++e) {
    const EyeConfig& eye = config.eye[e];
    EyeBand& out = result.eye[e];
    const Mat3 a = decode_a(eye.a);
    const Mat3 b = decode_b(eye.b);
    const BandConstants constants = band_constants(a, b, pose);

    // Plane records and setup
    for (unsigned tx = 0; tx < tiles; ++tx) {
      uint64_t burst = plane_burst_address(config, e, band, tx);
      if (burst_failed(burst)) {
        error_bursts.insert(burst);
        out.tiles.push_back(poisoned_tile(e, band, tx));
        continue;
      }
      uint8_t bytes[16];
      read(plane_record_address(config, e, band, tx), bytes, sizeof bytes);
      out.tiles.push_back(setup_tile(config, params, e, band, tx, constants, b,
                                     decode_plane_record(bytes)));
    }
    for (TileSetup& tile : out.tiles) {
      tile.descriptors.back().last_of_tile = true;
      out.descriptors.insert(out.descriptors.end(), tile.descriptors.begin(),
                             tile.descriptors.end());
    }
    out.descriptors.front().first_of_eye = true;
    if (e == 1) out.descriptors.back().last_of_band = true;

    // Pixels
    const size_t frame_pixels = size_t(rows) * config.out_width;
    out.pixels.assign(frame_pixels, PixelWrite{0, 0, 0, 0, kTransparent});
    std::vector<uint8_t> written(frame_pixels, 0);

    for (const Descriptor& d : out.descriptors) {
      const unsigned span = sub_tile_pixels(d.size);
      for (unsigned dj = 0; dj < span; ++dj)
        for (unsigned di = 0; di < span; ++di) {
          const unsigned i = 8 * d.sub_x + di, j = 8 * d.sub_y + dj;
          const unsigned x = 32 * d.tile_x + i, y = 32 * band + j;
          if (x >= config.out_width || y >= config.out_height) continue;

          uint32_t rgba = 0;
          uint8_t kind = kTransparent;
          if (d.poison) {
            kind = kPoisoned;
          } else if (!d.transparent) {
            Sample s = sample(project(evaluate(d.gi, int(i), int(j))), eye.src_width,
                              eye.src_height);
            if (s.inside) {
              const int32_t xs[4] = {s.x0, s.x1, s.x0, s.x1};
              const int32_t ys[4] = {s.y0, s.y0, s.y1, s.y1};
              uint32_t texels[4];
              bool poisoned = false;
              for (int k = 0; k < 4; ++k) {
                uint64_t line = line_of_texel(eye, unsigned(xs[k]), unsigned(ys[k]));
                if (burst_failed(line)) {
                  poisoned = true;
                  error_bursts.insert(line);
                }
                uint8_t bytes[4];
                read(texel_address(eye, unsigned(xs[k]), unsigned(ys[k])), bytes, 4);
                texels[k] = uint32_t(bytes[0]) | (uint32_t(bytes[1]) << 8) |
                            (uint32_t(bytes[2]) << 16) | (uint32_t(bytes[3]) << 24);
              }
              if (poisoned) {
                kind = kPoisoned;
              } else {
                kind = kSample;
                rgba = blend(texels[0], texels[1], texels[2], texels[3], s.fx, s.fy);
              }
            }
          }

          size_t index = size_t(j) * config.out_width + x;
          if (written[index]++) throw std::logic_error("pixel covered by two descriptors");
          out.pixels[index] = {output_address(eye, x, y), rgba, uint16_t(x), uint16_t(y), kind};
          if (kind == kPoisoned) out.poisoned_pixels++;
        }
    }
    if (std::find(written.begin(), written.end(), 0) != written.end())
      throw std::logic_error("in-frame pixel covered by no descriptor");
  }

  result.read_error = !error_bursts.empty();
  result.error_bursts.assign(error_bursts.begin(), error_bursts.end());
  return result;
}

// MEMORY
void SparseMemory::write(uint64_t address, const void* data, size_t size) {
  const uint8_t* bytes = static_cast<const uint8_t*>(data);
  while (size) {
    size_t offset = size_t(address & 4095);
    size_t chunk = std::min(size, size_t(4096) - offset);
    std::unique_ptr<Page>& page = pages_[address >> 12];
    if (!page) {
      page.reset(new Page);
      page->fill(0);
    }
    std::memcpy(page->data() + offset, bytes, chunk);
    address += chunk;
    bytes += chunk;
    size -= chunk;
  }
}

void SparseMemory::read(uint64_t address, void* data, size_t size) const {
  uint8_t* bytes = static_cast<uint8_t*>(data);
  while (size) {
    size_t offset = size_t(address & 4095);
    size_t chunk = std::min(size, size_t(4096) - offset);
    auto found = pages_.find(address >> 12);
    if (found == pages_.end())
      std::memset(bytes, 0, chunk);
    else
      std::memcpy(bytes, found->second->data() + offset, chunk);
    address += chunk;
    bytes += chunk;
    size -= chunk;
  }
}

uint32_t SparseMemory::read32(uint64_t address) const {
  uint8_t bytes[4];
  read(address, bytes, 4);
  return uint32_t(bytes[0]) | (uint32_t(bytes[1]) << 8) | (uint32_t(bytes[2]) << 16) |
         (uint32_t(bytes[3]) << 24);
}

MemoryRead SparseMemory::reader() const {
  return [this](uint64_t address, void* data, size_t size) { read(address, data, size); };
}

MemoryWrite SparseMemory::writer() {
  return [this](uint64_t address, const void* data, size_t size) { write(address, data, size); };
}

// IMAGES
namespace {

unsigned triangle(long long position) {
  long long phase = ((position % 510) + 510) % 510;
  return unsigned(phase < 256 ? phase : 510 - phase);
}

}  // namespace

Image ramp_image(unsigned width, unsigned height, const RampSlopes& slopes) {
  Image image{width, height, std::vector<uint32_t>(size_t(width) * height)};
  for (unsigned y = 0; y < height; ++y)
    for (unsigned x = 0; x < width; ++x) {
      uint32_t texel = 0xff000000u;
      for (int c = 0; c < 3; ++c)
        texel |= triangle((long long)slopes.x[c] * x + (long long)slopes.y[c] * y) << (8 * c);
      image.rgba[size_t(y) * width + x] = texel;
    }
  return image;
}

Image random_image(unsigned width, unsigned height, uint64_t seed) {
  std::mt19937_64 rng(seed);
  Image image{width, height, std::vector<uint32_t>(size_t(width) * height)};
  for (uint32_t& texel : image.rgba) texel = uint32_t(rng());
  return image;
}

void write_eye_buffer(const MemoryWrite& write, const EyeConfig& eye, const Image& image) {
  if (image.width != eye.src_width || image.height != eye.src_height)
    throw std::invalid_argument("image size differs from SRC_SIZE");
  const unsigned lines_x = (image.width + 3) / 4;
  const unsigned lines_y = (image.height + 3) / 4;
  for (unsigned ly = 0; ly < lines_y; ++ly)
    for (unsigned lx = 0; lx < lines_x; ++lx) {
      uint8_t line[64] = {};
      for (unsigned r = 0; r < 4; ++r)
        for (unsigned c = 0; c < 4; ++c) {
          unsigned x = 4 * lx + c, y = 4 * ly + r;
          if (x >= image.width || y >= image.height) continue;
          uint32_t texel = image.at(x, y);
          for (unsigned k = 0; k < 4; ++k) line[16 * r + 4 * c + k] = uint8_t(texel >> (8 * k));
        }
      write(line_fill_address(eye, lx, ly), line, sizeof line);
    }
}

void write_plane_records(const MemoryWrite& write, const Config& config, unsigned eye,
                         unsigned band, const std::vector<PlaneRecord>& records) {
  if (records.size() != tiles_per_row(config.out_width))
    throw std::invalid_argument("one plane record per tile column expected");
  for (unsigned tx = 0; tx < records.size(); ++tx) {
    uint8_t bytes[16];
    encode_plane_record(records[tx], bytes);
    write(plane_record_address(config, eye, band, tx), bytes, sizeof bytes);
  }
}

}  // namespace atw
