#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

// Signals driven by the AXI master, as sampled before a rising edge
struct AxiMasterPins {
  bool arvalid = false;
  uint32_t arid = 0;
  uint64_t araddr = 0;
  uint32_t arlen = 0;
  uint32_t arsize = 0;
  uint32_t arburst = 0;
  uint32_t arcache = 0;
  uint32_t arprot = 0;
  bool rready = false;

  bool awvalid = false;
  uint32_t awid = 0;
  uint64_t awaddr = 0;
  uint32_t awlen = 0;
  uint32_t awsize = 0;
  uint32_t awburst = 0;
  uint32_t awcache = 0;
  uint32_t awprot = 0;

  bool wvalid = false;
  std::array<uint8_t, 32> wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;

  bool bready = false;
};

// Signals driven by the memory
struct AxiSlavePins {
  bool arready = false;
  bool rvalid = false;
  uint32_t rid = 0;
  std::array<uint8_t, 32> rdata{};
  uint32_t rresp = 0;
  bool rlast = false;

  bool awready = false;
  bool wready = false;

  bool bvalid = false;
  uint32_t bid = 0;
  uint32_t bresp = 0;
};

enum AxiResp : uint32_t { AXI_OKAY = 0, AXI_EXOKAY = 1, AXI_SLVERR = 2, AXI_DECERR = 3 };

struct AxiMemoryConfig {
  unsigned data_bytes = 16;
  unsigned read_burst_bytes = 64;  // 0 accepts any read length
  unsigned read_latency = 160;     // AR handshake to first R beat
  unsigned read_latency_jitter = 0;  // extra random latency per burst, up to this
  unsigned write_latency = 1;      // last W beat to B
  unsigned write_latency_jitter = 0;  // extra random latency per burst, up to this
  double arready_gap = 0.0;        // chance per cycle that the channel stalls
  double rvalid_gap = 0.0;
  double awready_gap = 0.0;
  double wready_gap = 0.0;
  double bvalid_gap = 0.0;
  bool interleave_reads = false;
  uint8_t fill_byte = 0;  // value of bytes never written
};

struct AxiRegion {
  std::string name;
  uint64_t base;
  uint64_t size;
  bool read;
  bool write;
};

struct AxiErrorRange {
  uint64_t base;
  uint64_t size;
  uint32_t resp;
  bool read;
  bool write;
};

// One accepted W beat; bytes [lane_base, lane_base + data_bytes) under the strobe mask
struct AxiWriteBeat {
  uint64_t cycle;
  uint64_t lane_base;
  uint32_t strb;
  uint32_t resp;  // of the burst the beat belongs to
  uint64_t burst_addr;
};

struct AxiStats {
  uint64_t read_bursts = 0;
  uint64_t read_beats = 0;
  uint64_t write_bursts = 0;
  uint64_t write_beats = 0;
  uint64_t read_error_bursts = 0;
  uint64_t write_error_bursts = 0;
  unsigned reads_outstanding = 0;
  unsigned reads_outstanding_max = 0;
  unsigned writes_outstanding = 0;
  unsigned writes_outstanding_max = 0;
  uint64_t first_read_cycle = 0;
  uint64_t last_read_cycle = 0;
};

// Record of one completed burst, for tests that check traffic
struct AxiBurstRecord {
  bool write;
  uint32_t id;
  uint64_t addr;
  uint32_t len;
  uint32_t resp;
  uint64_t cycle;  // address handshake
};

class AxiMemory {
 public:
  explicit AxiMemory(const AxiMemoryConfig& config, uint64_t seed = 1);

  // BACKING STORE
  void write(uint64_t addr, const void* data, size_t size);
  void read(uint64_t addr, void* data, size_t size) const;
  void write32(uint64_t addr, uint32_t value);
  uint32_t read32(uint64_t addr) const;
  uint8_t byte(uint64_t addr) const;
  void clear();

  // TEST SET-UP
  void add_region(const std::string& name, uint64_t base, uint64_t size, bool read = true,
                  bool write = true);
  void clear_regions() { regions_.clear(); }
  void add_error(uint64_t base, uint64_t size, uint32_t resp, bool read = true, bool write = true);
  void clear_errors() { error_ranges_.clear(); }
  // Response that an error range gives to the bytes [addr, addr + bytes)
  uint32_t response(uint64_t addr, uint64_t bytes, bool is_write) const {
    return error_response(addr, bytes, is_write);
  }
  AxiMemoryConfig& config() { return config_; }
  void set_record(bool on) { record_ = on; }

  // Called at every AR and AW handshake and at every accepted W beat
  using BurstObserver = std::function<void(const AxiBurstRecord&)>;
  using WriteObserver = std::function<void(const AxiWriteBeat&)>;
  void add_burst_observer(BurstObserver observer) { burst_observers_.push_back(observer); }
  void add_write_observer(WriteObserver observer) { write_observers_.push_back(observer); }

  // CYCLE INTERFACE
  // sample() sees the pins just before a rising edge and completes the handshakes of that
  // edge; drive() then gives the pins for the next cycle.
  void sample(uint64_t cycle, const AxiMasterPins& master);
  void drive(uint64_t cycle, AxiSlavePins& slave);
  void reset();

  // RESULTS
  const std::vector<std::string>& violations() const { return violations_; }
  const AxiStats& stats() const { return stats_; }
  const std::vector<AxiBurstRecord>& record() const { return records_; }
  bool idle() const;
  void clear_stats();

 private:
  struct ReadBurst {
    uint32_t id;
    uint64_t addr;
    uint32_t len;
    uint32_t size;
    uint32_t resp;
    uint64_t ready_cycle;
    uint32_t beat = 0;
  };
  struct WriteBurst {
    uint32_t id;
    uint64_t addr;
    uint32_t len;
    uint32_t size;
    uint32_t resp;
    uint32_t beat = 0;
  };
  struct Response {
    uint32_t id;
    uint32_t resp;
    uint64_t ready_cycle;
  };

  using Page = std::array<uint8_t, 4096>;

  bool chance(double probability);
  void violation(uint64_t cycle, const std::string& text);
  void check_address(uint64_t cycle, const char* channel, uint32_t id, uint64_t addr,
                     uint32_t len, uint32_t size, uint32_t burst, bool is_write);
  uint32_t error_response(uint64_t addr, uint64_t bytes, bool is_write) const;
  uint64_t beat_address(uint64_t addr, uint32_t size, uint32_t beat) const;
  void check_stable(uint64_t cycle, const AxiMasterPins& master);

  AxiMemoryConfig config_;
  std::mt19937_64 rng_;
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
  std::vector<AxiRegion> regions_;
  std::vector<AxiErrorRange> error_ranges_;

  std::map<uint32_t, std::deque<ReadBurst>> reads_;  // per ID, in order
  std::deque<WriteBurst> writes_;                    // AW accepted, W not complete
  std::deque<Response> responses_;

  AxiSlavePins out_;
  AxiMasterPins previous_;  // both sides of the cycle before, for the stability checks
  AxiSlavePins previous_slave_;
  bool have_previous_ = false;
  bool read_active_ = false;
  uint32_t read_active_id_ = 0;

  AxiStats stats_;
  bool record_ = false;
  std::vector<AxiBurstRecord> records_;
  std::vector<BurstObserver> burst_observers_;
  std::vector<WriteObserver> write_observers_;
  std::vector<std::string> violations_;
};
