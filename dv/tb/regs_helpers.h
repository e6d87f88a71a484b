#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "atw_model.h"
#include "harness.h"
#include "scene.h"

// REGISTER MAP
// Every register of the interface document, with its offset taken from the register header
enum class Access { kReadOnly, kReadWrite, kWriteOneToClear, kWriteOnly };

struct RegisterInfo {
  std::string name;
  uint32_t offset;
  Access access;
  uint32_t reset;
  uint32_t writable;  // bits that hold what is written (RW), or that a 1 clears (RW1C)
};

const std::vector<RegisterInfo>& register_map();
const RegisterInfo* find_register(uint32_t offset);

// Bytes of a word selected by PSTRB
uint32_t strobe_mask(uint32_t strb);

// APB ACCESSES
// Blocking access with PPROT, which fails the test only on a timeout
ApbResult apb_access(Harness& harness, bool is_write, uint32_t offset, uint32_t data,
                     uint32_t strb = 0xf, uint32_t prot = 0);

// Accesses that fail the test on PSLVERR
uint32_t reg_read(Harness& harness, uint32_t offset);
void reg_write(Harness& harness, uint32_t offset, uint32_t data, uint32_t strb = 0xf);
void reg_expect(Harness& harness, uint32_t offset, uint32_t expected, const std::string& what);
uint32_t field(uint32_t value, uint32_t mask, unsigned shift);
std::string register_name(uint32_t offset);

// Steps until the given cycle, which must not have passed
void step_to(Harness& harness, uint64_t cycle);

// APB WATCH
// Follows the APB pins every cycle: counts the cycles with PREADY low in the access phase of
// each transfer and keeps the irq level of every cycle.
class ApbWatch {
 public:
  struct Transfer {
    uint64_t setup_cycle;
    uint64_t done_cycle;
    uint32_t offset;
    bool is_write;
    unsigned waits;
    bool slverr;
  };

  explicit ApbWatch(Harness& harness);

  const std::vector<Transfer>& transfers() const { return transfers_; }
  bool irq_at(uint64_t cycle) const;
  // First cycle from the given one on in which irq is high, or UINT64_MAX
  uint64_t irq_rise(uint64_t from) const;

  // Every access completes in its first access cycle, except COMMIT writes with at most 8
  // wait states. Returns the largest COMMIT wait seen.
  unsigned check_wait_states();

 private:
  void sample();

  Harness& harness_;
  std::vector<Transfer> transfers_;
  bool in_access_ = false;
  Transfer current_{};
  uint64_t first_cycle_ = 0;
  std::vector<bool> irq_;
  size_t checked_ = 0;
  unsigned commit_waits_max_ = 0;
};

// FRAME RIG
// A small two-eye configuration with its buffers loaded into the AXI memory once. The rig
// survives rst_n and soft resets, because it keeps no state about the engine beyond the band
// starts it sees on the AR channel.
struct RigSettings {
  unsigned out_width = 64;
  unsigned out_height = 64;
  unsigned src_width = 96;
  unsigned src_height = 64;
  unsigned active_start = 40;
  unsigned band_lead = 32;
  uint32_t stale_limit = 0xffffffffu;
};

class RegsRig {
 public:
  RegsRig(Harness& harness, const RigSettings& settings);

  atw::Config& config() { return config_; }
  const atw::Config& config() const { return config_; }
  unsigned tiles() const { return atw::tiles_per_row(config_.out_width); }
  unsigned bands() const { return atw::bands_per_frame(config_.out_height); }

  // REGISTERS
  void write_config();
  ApbResult commit();  // COMMIT with GO set, any result
  void commit_valid();  // COMMIT that must read pending
  void enable(bool on);

  // DISPLAY
  // Lines of the given length, the first vsync after the given number of cycles
  void start_display(unsigned cycles_per_line, unsigned total_lines, uint64_t cycles_to_vsync);
  uint64_t vsyncs() const { return harness_.display.frames(); }
  void wait_vsync(uint64_t count, uint64_t limit);  // until the engine has taken count vsyncs

  // POSES
  Pose pose(unsigned index) const;
  unsigned send_pose(unsigned index, uint64_t at_cycle = 0);

  // BANDS
  struct Start {
    uint64_t cycle;
    unsigned band;
  };
  const std::vector<Start>& starts() const { return starts_; }
  size_t dones() const { return harness_.bands().size(); }
  const BandDone& done(size_t index) const { return harness_.bands().at(index); }
  void wait_dones(size_t count, uint64_t limit);
  void wait_starts(size_t count, uint64_t limit);

  // ADDRESSES
  uint64_t record_burst(unsigned eye, unsigned band) const;
  uint64_t output_row(unsigned eye, unsigned band, unsigned row) const;

 private:
  void load();
  void observe(const AxiBurstRecord& burst);

  Harness& harness_;
  atw::Config config_;
  std::vector<Start> starts_;
  uint64_t row_bytes_ = 0;
};
