#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "atw_model.h"
#include "harness.h"
#include "scene.h"

namespace {

constexpr unsigned kEyeWidth = 1920;
constexpr unsigned kEyeHeight = 1080;
constexpr unsigned kOutHeight = 64;
constexpr int kFocal = 1024;  // a power of two, so B holds 1 / f exactly
constexpr int kCentreX = 960;
constexpr int kCentreY = 32;

// Source row of output row 0, per eye: the top and the bottom of the eye buffer
constexpr std::array<unsigned, 2> kFirstRow = {0, kEyeHeight - kOutHeight};

using Wide = __int128;

// A B in units of 2^-44, from the raw register words
std::array<Wide, 9> raw_product(const atw::EyeConfig& eye) {
  std::array<Wide, 9> product{};
  for (int r = 0; r < 3; ++r)
    for (int c = 0; c < 3; ++c)
      for (int k = 0; k < 3; ++k)
        product[3 * r + c] += Wide(eye.a[3 * r + k]) * Wide(eye.b[3 * k + c]);
  return product;
}

unsigned channel(uint32_t texel, unsigned c) { return (texel >> (8 * c)) & 0xff; }

unsigned channel_step(uint32_t a, uint32_t b, unsigned c) {
  return unsigned(std::abs(int(channel(a, c)) - int(channel(b, c))));
}

std::string texel_text(unsigned eye, unsigned x, unsigned y, uint32_t source, uint32_t seen) {
  return "eye " + std::to_string(eye) + " pixel (" + std::to_string(x) + ", " +
         std::to_string(y) + ") source texel (" + std::to_string(x) + ", " +
         std::to_string(y + kFirstRow[eye]) + ") " + hex32(source) + ", seen " + hex32(seen);
}

}  // namespace

// IDENTITY COPY
// Zero pose with display and render intrinsics that cancel exactly. The left eye shows the
// top 64 rows of a 1920x1080 eye buffer and the right eye the bottom 64, through a render
// principal point 1016 rows lower.
ATW_TEST(identity_copy, harness) {
  random_backpressure(harness.memory, harness.options().seed);
  SceneSettings settings;
  settings.out_width = kEyeWidth;
  settings.out_height = kOutHeight;
  settings.src_width = kEyeWidth;
  settings.src_height = kEyeHeight;
  settings.display_focal = kFocal;
  settings.render_focal = kFocal;
  settings.display_cx = kCentreX;
  settings.display_cy = kCentreY;
  settings.render_cx = kCentreX;
  settings.render_cy = kCentreY;
  settings.texture = Texture::kRandom;
  settings.random_planes = true;
  settings.active_start = 32;
  settings.band_lead = 32;
  settings.cycles_per_line = 4198;
  Scene scene(harness, settings);

  // Bottom rows for the right eye
  atw::EyeConfig& right = scene.config().eye[1];
  right.b[5] = -int32_t(kCentreY + kFirstRow[1]) * ((1 << 28) / kFocal);
  atw::ValidationResult valid = atw::validate(scene.config(), kAxiAddrWidth);
  harness.check(valid.rule == 0, "bottom-row configuration fails validation rule " +
                                     std::to_string(valid.rule));

  // The register words must cancel to a pure row shift, exactly
  const Wide one = Wide(1) << 44;
  for (unsigned e = 0; e < 2; ++e) {
    std::array<Wide, 9> product = raw_product(scene.config().eye[e]);
    std::array<Wide, 9> shift = {one, 0, 0, 0, one, -Wide(kFirstRow[e]) * one, 0, 0, one};
    harness.check(product == shift,
                  "A B of eye " + std::to_string(e) + " is not an exact shift of the rows");
  }

  // Full-range edges in the rows shown
  std::array<unsigned, 4> steepest{};
  for (unsigned e = 0; e < 2; ++e) {
    const atw::Image& image = scene.image(e);
    for (unsigned y = kFirstRow[e]; y < kFirstRow[e] + kOutHeight; ++y)
      for (unsigned x = 0; x < kEyeWidth; ++x)
        for (unsigned c = 0; c < 4; ++c) {
          uint32_t here = image.at(x, y);
          if (x + 1 < kEyeWidth)
            steepest[c] = std::max(steepest[c], channel_step(here, image.at(x + 1, y), c));
          if (y + 1 < kFirstRow[e] + kOutHeight)
            steepest[c] = std::max(steepest[c], channel_step(here, image.at(x, y + 1), c));
        }
  }
  for (unsigned c = 0; c < 4; ++c)
    harness.check(steepest[c] == 255, "steepest edge of channel " + std::to_string(c) + " is " +
                                          std::to_string(steepest[c]) + " LSB, not 255");

  Pose zero;
  zero.timestamp = 0x100;
  std::vector<Pose> poses{zero, zero};
  poses[1].timestamp = 0x101;
  scene.load();

  // Model against the source
  for (unsigned band = 0; band < scene.bands(); ++band) {
    atw::BandResult model = scene.render(zero, band);
    for (unsigned e = 0; e < 2; ++e) {
      harness.check(model.eye[e].pixels.size() == size_t(32) * kEyeWidth,
                    "model wrote an unexpected number of pixels in band " + std::to_string(band));
      unsigned differ = 0;
      std::string first;
      for (const atw::PixelWrite& pixel : model.eye[e].pixels) {
        uint32_t source = scene.image(e).at(pixel.x, pixel.y + kFirstRow[e]);
        if (pixel.rgba == source) continue;
        if (differ++ == 0) first = texel_text(e, pixel.x, pixel.y, source, pixel.rgba);
      }
      harness.check(differ == 0, "model: " + std::to_string(differ) + " pixels of band " +
                                     std::to_string(band) + " differ from the source, first " +
                                     first);
    }
  }

  // The scene checks every band against the model as it retires
  scene.program();
  scene.start_display(2000);
  scene.run(poses, scene.bands(), 600000);
  scene.finish();

  // Output against the source
  for (unsigned e = 0; e < 2; ++e) {
    const atw::EyeConfig& eye = scene.config().eye[e];
    unsigned differ = 0;
    std::array<unsigned, 4> worst{};
    std::string first;
    for (unsigned y = 0; y < kOutHeight; ++y)
      for (unsigned x = 0; x < kEyeWidth; ++x) {
        uint32_t source = scene.image(e).at(x, y + kFirstRow[e]);
        uint32_t seen = harness.memory.read32(atw::output_address(eye, x, y));
        if (seen == source) continue;
        for (unsigned c = 0; c < 4; ++c)
          worst[c] = std::max(worst[c], channel_step(seen, source, c));
        if (differ++ == 0) first = texel_text(e, x, y, source, seen);
      }
    std::printf("eye %u: source rows %u to %u, %u of %u pixels differ from their texel\n", e,
                kFirstRow[e], kFirstRow[e] + kOutHeight - 1, differ, kEyeWidth * kOutHeight);
    harness.check(differ == 0,
                  "eye " + std::to_string(e) + ": " + std::to_string(differ) +
                      " pixels differ from the source (worst R G B A " + std::to_string(worst[0]) +
                      " " + std::to_string(worst[1]) + " " + std::to_string(worst[2]) + " " +
                      std::to_string(worst[3]) + " LSB), first " + first);
  }
}
