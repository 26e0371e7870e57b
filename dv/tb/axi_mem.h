#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

// AXI4 pins seen from the memory, one cycle's values
struct AxiPins {
  // MASTER TO MEMORY
  bool awvalid = false;
  uint32_t awid = 0;
  uint64_t awaddr = 0;
  uint32_t awlen = 0, awsize = 0, awburst = 0, awlock = 0, awcache = 0, awprot = 0, awqos = 0;
  bool wvalid = false;
  std::array<uint8_t, 16> wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  uint32_t arid = 0;
  uint64_t araddr = 0;
  uint32_t arlen = 0, arsize = 0, arburst = 0, arlock = 0, arcache = 0, arprot = 0, arqos = 0;
  bool rready = false;

  // MEMORY TO MASTER
  bool awready = false, wready = false;
  bool bvalid = false;
  uint32_t bid = 0, bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rid = 0, rresp = 0;
  std::array<uint8_t, 16> rdata{};
  bool rlast = false;
};

// Probability that the memory offers READY or VALID in a cycle
struct Backpressure {
  double ar_ready = 1.0;
  double aw_ready = 1.0;
  double w_ready = 1.0;
  double r_valid = 1.0;
  double b_valid = 1.0;
  double stall_chance = 0.0;  // chance per cycle that a channel starts a stall
  unsigned stall_max = 0;     // longest stall in cycles
};

enum : uint32_t { RESP_OKAY = 0, RESP_SLVERR = 2, RESP_DECERR = 3 };

struct ErrorRange {
  uint64_t low, high;  // bytes [low, high)
  uint32_t resp;
  bool on_read, on_write;
};

// Extra latency of every read burst that touches bytes [low, high)
struct ReadDelay {
  uint64_t low, high;
  uint64_t cycles;
  unsigned bursts = 0;  // bursts it still holds, 0 for every burst
};

// AWREADY held low from the first cycle of a chosen AW's VALID, or one
// burst's BVALID withheld from its AW handshake, for a number of cycles
struct WriteHold {
  uint64_t low = 0, high = 0;  // AW addresses [low, high), the next AW when empty
  uint64_t cycles = 0;
  bool armed = false;
  bool started = false;
  uint64_t start = 0;  // cycle the hold began
  bool matches(uint64_t addr) const { return low == high || (addr >= low && addr < high); }
};

class MemListener {
 public:
  virtual ~MemListener() = default;
  virtual void on_ar(uint64_t addr, unsigned beats, uint64_t cycle) = 0;
  virtual void on_aw(uint64_t addr, unsigned beats, uint64_t cycle) = 0;
  virtual void on_w_byte(uint64_t burst_addr, uint64_t addr, uint8_t value, uint64_t cycle) = 0;
  virtual void on_b(uint64_t burst_addr, unsigned beats, uint32_t resp, uint64_t cycle) = 0;
  virtual void on_error(uint64_t cycle, const std::string& text) = 0;
};

class AxiMem {
 public:
  static constexpr unsigned kBeatBytes = 16;

  AxiMem(uint64_t seed, MemListener* listener);

  // BACKDOOR
  uint8_t read_byte(uint64_t addr) const;
  void write_byte(uint64_t addr, uint8_t value);
  void write_bytes(uint64_t addr, const std::vector<uint8_t>& bytes);
  std::vector<uint8_t> read_bytes(uint64_t addr, size_t length) const;

  // CONFIGURATION
  void set_backpressure(const Backpressure& bp) { bp_ = bp; }
  void add_error(const ErrorRange& range) { errors_.push_back(range); }
  void clear_errors() { errors_.clear(); }
  void add_read_delay(const ReadDelay& delay) { delays_.push_back(delay); }
  void clear_read_delays() { delays_.clear(); }
  unsigned delayed_reads() const { return delayed_reads_; }
  uint64_t last_delayed_beat() const { return last_delayed_beat_; }  // cycle of its R handshake
  uint32_t beat_resp(uint64_t beat_addr, bool is_read) const;
  bool range_has_error(uint64_t addr, uint64_t length, bool is_read) const;
  unsigned latency = 100;
  int write_latency = -1;  // AW handshake to BVALID, -1 for latency
  bool one_burst = false;  // next AR or AW only after the last R beat or B of the previous burst
  unsigned ar_ready_wait = 0, aw_ready_wait = 0;  // VALID cycles before every AR or AW handshake, 0 for none
  void hold_aw_ready(uint64_t low, uint64_t high, uint64_t cycles) { aw_hold_ = {low, high, cycles, true}; }
  void hold_b_valid(uint64_t low, uint64_t high, uint64_t cycles) { b_hold_ = {low, high, cycles, true}; }
  const WriteHold& aw_hold() const { return aw_hold_; }
  const WriteHold& b_hold() const { return b_hold_; }
  // READY low for `cycles` from the first VALID cycle of every AR (or AW) to
  // [low, high), or of the next `bursts` of them. While a channel has a hold
  // in force, READY rises only for an address already waiting, so every
  // address of that channel waits at least a cycle.
  struct AddressHold {
    bool write = false;
    uint64_t low = 0, high = 0;
    uint64_t cycles = 0;
    unsigned bursts = 0;      // 0 for every address
    unsigned started = 0;     // addresses held so far
    unsigned accepted = 0;    // of those, handshakes done
    uint64_t last_start = 0;  // first VALID cycle of the latest
    bool in_force() const { return bursts == 0 || accepted < bursts; }
  };
  size_t hold_address(bool write, uint64_t low, uint64_t high, uint64_t cycles, unsigned bursts = 0) {
    address_holds_.push_back({write, low, high, cycles, bursts});
    return address_holds_.size() - 1;
  }
  const AddressHold& address_hold(size_t index) const { return address_holds_[index]; }
  int response_after_last_w = -1;  // last W handshake to BVALID in place of write_latency, -1 for off

  // CYCLE INTERFACE
  void reset();
  void drive(AxiPins& pins);
  void edge(const AxiPins& pins, uint64_t cycle, bool in_reset);
  bool idle() const { return reads_.empty() && writes_.empty(); }
  uint64_t max_reads_outstanding() const { return max_reads_; }
  uint64_t max_bursts_outstanding() const { return max_bursts_; }  // reads and writes together
  unsigned last_ar_wait = 0, last_aw_wait = 0;  // VALID cycles before the handshake

 private:
  struct ReadBurst {
    uint64_t addr;
    unsigned beats;
    uint64_t first_cycle;
    unsigned next_beat;
    bool delayed;
  };
  struct WriteBurst {
    uint64_t addr;
    unsigned beats;
    uint64_t first_cycle;
    unsigned beats_received;
    uint32_t resp;
  };
  struct Held {
    bool pending = false;
    uint64_t addr = 0;
    uint32_t len = 0, other = 0;
    std::array<uint8_t, 16> data{};
    uint32_t strb = 0;
    bool last = false;
  };

  bool chance(double p) { return p >= 1.0 || std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  bool offer(unsigned channel, double p);
  void check_address(const char* channel, uint64_t addr, uint32_t len, uint32_t size,
                     uint32_t burst, uint32_t id, uint32_t lock, uint32_t cache, uint32_t prot,
                     uint32_t qos, uint64_t cycle);
  void error(uint64_t cycle, const std::string& text) { listener_->on_error(cycle, text); }

  std::mt19937_64 rng_;
  MemListener* listener_;
  Backpressure bp_;
  std::vector<ErrorRange> errors_;
  std::vector<ReadDelay> delays_;
  unsigned delayed_reads_ = 0;
  uint64_t last_delayed_beat_ = 0;
  mutable std::unordered_map<uint64_t, std::array<uint8_t, 4096>> pages_;

  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> writes_;
  uint64_t max_reads_ = 0, max_bursts_ = 0;
  WriteHold aw_hold_, b_hold_;
  bool write_turn_ = false;  // one_burst: AW goes first when both wait

  // slave outputs of the current cycle
  bool ar_ready_ = false, aw_ready_ = false, w_ready_ = false;
  bool r_valid_ = false, b_valid_ = false;
  std::array<uint8_t, 16> r_data_{};
  uint32_t r_resp_ = 0, b_resp_ = 0;
  bool r_last_ = false;

  // master payloads waiting for READY
  Held held_ar_, held_aw_, held_w_;
  unsigned ar_wait_ = 0, aw_wait_ = 0;
  unsigned stall_[5] = {0, 0, 0, 0, 0};  // AR, AW, W, R, B
  std::vector<AddressHold> address_holds_;
};
