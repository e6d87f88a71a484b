#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "atw_ldc_regs.h"
#include "harness.h"
#include "ldc_mesh.h"
#include "ldc_model.h"

// SET-UP
// A configuration with the smallest legal pitches plus the given padding, both multiples of 64
LdcConfig make_config(unsigned src_width, unsigned src_height, unsigned out_width,
                      unsigned out_height, unsigned spacing, uint64_t src_base,
                      uint64_t mesh_base, unsigned pitch_padding = 0);
// The memory answers reads of the source buffer and of the mesh array, and flags any other
void load_source(Harness& harness, const LdcConfig& config, const std::vector<uint32_t>& texels);
void load_mesh(Harness& harness, const LdcConfig& config, const std::vector<LdcMeshPoint>& points);

// REGISTERS
// Accesses that fail the test on PSLVERR
uint32_t read_register(Harness& harness, uint32_t addr);
void write_register(Harness& harness, uint32_t addr, uint32_t value, uint32_t strobe = 0xf);
void expect_register(Harness& harness, uint32_t addr, uint32_t expected, const std::string& name);
// The shadow set, valid or not, each register read back after its write
void write_shadow(Harness& harness, const LdcConfig& config);
// Writes the shadow set and commits it, which must leave the commit pending
void commit_set(Harness& harness, const LdcConfig& config);
void enable(Harness& harness);

// Stream always ready, frames long enough for the block and the first vsync soon
void run_fast_display(Harness& harness, uint64_t frame_cycles, uint64_t first_vsync = 200);
// Display cycles of a frame that gives the block this many clk cycles per pixel, and room for
// the first pixel's latency. Two is well below the design's rate on ordinary meshes.
uint64_t generous_frame_cycles(const LdcConfig& config, unsigned cycles_per_pixel = 2);
// Display cycles of a frame on a display clock of this period whose stream takes a pixel with
// the given chance per cycle, with room for the block at two clk cycles per pixel
uint64_t paced_frame_cycles(const LdcConfig& config, uint64_t display_period, double ready_chance);
// A display clock phase drawn from the seed, or +display_phase
uint64_t seeded_display_phase(const Harness& harness, uint64_t period);

// RESULTS
// Waits for count whole frames. A frame cut short fails the test.
void wait_frames(Harness& harness, unsigned count, uint64_t limit);
// Every pixel of captured frame index against the model under config
void check_frame(Harness& harness, unsigned index, const LdcConfig& config);
// The pixels of a frame cut short against the start of the model's frame
void check_partial_frame(Harness& harness, unsigned index, const LdcConfig& config);
// Time between two points in clk periods
double clk_periods_between(uint64_t from, uint64_t to);

std::string hex(uint64_t value, unsigned digits = 8);
