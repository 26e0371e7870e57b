#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "axil_drv.h"
#include "keys.h"
#include "model.h"

class VerilatedContext;
class Vozp_pka;

// REGISTER OFFSETS
enum : uint32_t {
  R_ID = 0x000,
  R_CONFIG = 0x004,
  R_CTRL = 0x008,
  R_STATUS = 0x00c,
  R_INT_STATUS = 0x010,
  R_INT_ENABLE = 0x014,
  R_WD_ALLOW = 0x018,
  R_VERSION = 0x01c,
  R_CYCLE_LO = 0x020,
  R_CYCLE_HI = 0x024,
  R_BUSY_LO = 0x028,
  R_BUSY_HI = 0x02c,
  R_CNT_FIRST = 0x030,
  R_CNT_VERIFY = 0x040,
  R_CNT_WDOG = 0x044,
  R_CNT_RETRY = 0x048,
  R_CNT_LAST = 0x048,
  R_RING_BASE = 0x100,
  R_RING_STRIDE = 0x40,
};
enum : uint32_t {
  RR_SQ_BASE_LO = 0x00,
  RR_SQ_BASE_HI = 0x04,
  RR_CQ_BASE_LO = 0x08,
  RR_CQ_BASE_HI = 0x0c,
  RR_SIZE = 0x10,
  RR_CTRL = 0x14,
  RR_CMD = 0x18,
  RR_STATUS = 0x1c,
  RR_SQ_TAIL = 0x20,
  RR_SQ_HEAD = 0x24,
  RR_CQ_HEAD = 0x28,
  RR_CQ_TAIL = 0x2c,
};
inline uint32_t ring_reg(unsigned ring, uint32_t offset) {
  return R_RING_BASE + R_RING_STRIDE * ring + offset;
}

struct RingSetup {
  uint64_t sq_base = 0;
  uint64_t cq_base = 0;
  unsigned sq_log2 = 4;
  unsigned cq_log2 = 4;
  bool high = false;
  bool irq_enable = true;
};

// One job as the testbench tracks it
struct Job {
  std::string label;
  unsigned ring = 0;
  Descriptor desc;
  JobExpect expect;
  unsigned slot = 0;
  bool fetched = false, completed = false, lost = false, desc_error = false;
  bool result_started = false;  // first result AW seen
  uint64_t result_aw_cycle = 0;  // first result AWVALID, the cycle the result is released
  bool no_completion = false;   // ended by a ring reset
  bool completion_optional = false;  // ring reset after the result write began
  uint64_t command_cycle = 0;   // CMD.ABORT or CMD.RESET accepted while in flight
  JobExpect original;           // expectation before the command
  int alternative_status = -1;  // also right when a command met the job's end
  int forced_status = -1;       // fault the test provokes, replaces OK
  uint8_t expected_flags = 0;   // completion FLAGS
  bool flags_either = false;    // RETRIED set or clear are both right
  uint64_t fetch_cycle = 0, cpl_aw_cycle = 0;
  unsigned fetch_wait = 0, cpl_wait = 0;  // memory hold-off of the two handshakes
  Completion record;
  std::vector<uint8_t> result_seen;  // write count per result byte
  unsigned result_bursts_open = 0;
};

// One address handshake as the memory saw it
struct AddressRecord {
  bool write;
  uint64_t addr;
  unsigned beats;
  uint64_t valid_cycle;   // first cycle of AxVALID
  uint64_t accept_cycle;  // handshake
};

struct BenchOptions {
  uint64_t seed = 1;
  Backpressure bp;
  unsigned lite_delay = 3;
  double lite_ready = 0.7;
  bool hold_cq_head = false;  // software consumes completions only when told
  bool trace_jobs = false;
  bool clear_in_traffic = false;  // software clears COMP bits while jobs run
};

class Bench : public MemListener {
 public:
  explicit Bench(const BenchOptions& options);
  ~Bench() override;

  // CLOCK AND RESET
  void tick();
  void ticks(unsigned count) {
    for (unsigned i = 0; i < count; i++) tick();
  }
  void reset(unsigned cycles, bool access_after = false);
  uint64_t cycle() const { return cycle_; }

  // REGISTERS
  void reg_write(uint32_t addr, uint32_t data, uint32_t strb = 0xf);
  uint32_t reg_read(uint32_t addr);
  uint64_t last_read_accept() const { return read_accept_; }

  // A write and a read in flight together; the read's and write's accept
  // cycles and the write's B cycle come back for ordering checks.
  struct Overlap {
    uint32_t read_data;
    uint64_t read_accept, write_accept, write_done;
  };
  Overlap write_and_read(uint32_t write_addr, uint32_t data, uint32_t read_addr);

  // RINGS AND JOBS
  void setup_ring(unsigned ring, const RingSetup& setup);
  void enable(bool on);
  int add_job(unsigned ring, const Descriptor& desc, const std::string& label);
  bool run_jobs(uint64_t cycle_limit);
  void service() { host_step(); }  // software submits and consumes, no clock
  bool run_until(const std::function<bool()>& done, uint64_t cycle_limit);
  void release_cq(unsigned ring);
  bool backlog_empty() const {
    for (const Ring& r : rings_) {
      if (!r.backlog.empty()) return false;
    }
    return true;
  }
  void abort_ring(unsigned ring);
  void reset_ring(unsigned ring);
  bool wait_reset_done(unsigned ring, uint64_t cycle_limit);
  void set_ring_enable(unsigned ring, bool on);
  void check_quiescent();
  void clear_interrupts();
  bool host_busy() const;
  bool irq() const;

  // Provoked detection: one count and INT_STATUS.FAULT
  void expect_fault(uint32_t counter_addr);
  // A count that sets no interrupt bit (a corrected store error)
  void expect_count(uint32_t counter_addr);
  uint32_t expected_count(uint32_t counter_addr) const { return fault_counts_[(counter_addr - R_CNT_FIRST) / 4]; }

  std::vector<Job>& jobs() { return jobs_; }
  const std::vector<AddressRecord>& address_log() const { return address_log_; }
  AxiMem& mem() { return mem_; }
  std::mt19937_64& rng() { return rng_; }

  // ERRORS
  void fail(const std::string& text) { on_error(cycle_, text); }
  unsigned error_count() const { return errors_; }
  bool stuck() const { return stuck_; }

  // MemListener
  void on_ar(uint64_t addr, unsigned beats, uint64_t cycle) override;
  void on_aw(uint64_t addr, unsigned beats, uint64_t cycle) override;
  void on_w_byte(uint64_t burst_addr, uint64_t addr, uint8_t value, uint64_t cycle) override;
  void on_b(uint64_t burst_addr, unsigned beats, uint32_t resp, uint64_t cycle) override;
  void on_error(uint64_t cycle, const std::string& text) override;

 private:
  struct Ring {
    bool configured = false;
    RingSetup setup;
    bool enabled = false;
    unsigned sq_tail_visible = 0;   // SQ_TAIL as the block has it
    unsigned cq_head_visible = 0;   // CQ_HEAD as the block has it
    uint64_t submitted = 0, fetched = 0, completed = 0, released = 0;
    std::deque<int> backlog;        // jobs not yet in the submission ring
    std::vector<int> slot_job;      // job in each submission slot
    int in_flight = -1;
    bool comp_pending = false;      // COMP bit expected set
    bool err_pending = false;       // ERR bit expected set
    bool comp_uncertain = false;    // a W1C met a completion, either value is right
    bool halted = false;            // completion write failed
    bool resetting = false;         // CMD.RESET issued, RESET_DONE not yet seen
    uint64_t disable_cycle = 0;     // ENABLE last cleared
    std::array<uint8_t, 16> cq_bytes{};
    unsigned cq_byte_count = 0;
    uint64_t last_cpl_b = 0;
  };
  struct WriteBurst {
    enum Kind { RESULT, COMPLETION, STRAY } kind;
    int job;
    unsigned ring;
  };

  void apply_write(uint32_t addr, uint32_t data);
  void copy_inputs();
  void copy_outputs();
  void host_step();
  void check_reset_outputs();
  void complete(unsigned ring, uint32_t resp, uint64_t cycle);
  int job_writing(uint64_t addr) const;
  unsigned sq_size(const Ring& r) const { return 1u << r.setup.sq_log2; }
  unsigned cq_size(const Ring& r) const { return 1u << r.setup.cq_log2; }

  BenchOptions options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vozp_pka> top_;
  std::mt19937_64 rng_;
  AxiMem mem_;
  AxilDriver lite_;
  AxiPins pins_;
  AxilPins lite_pins_;
  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  unsigned reset_cycles_ = 0;
  bool global_enable_ = false;
  uint64_t global_disable_cycle_ = 0;
  uint64_t irq_due_ = 0;  // irq must be high from this cycle, 0 when not expected
  uint64_t irq_enables_clear_since_ = 0;
  bool any_irq_enable_ = false;
  std::vector<Ring> rings_;
  std::vector<Job> jobs_;
  std::deque<WriteBurst> write_bursts_;
  std::vector<AddressRecord> address_log_;
  unsigned errors_ = 0;
  bool stuck_ = false;
  int assertion_errors_ = 0;
  uint64_t read_accept_ = 0;  // a register access timed out or errors piled up
  bool fault_ie_ = false;
  std::array<uint32_t, 7> fault_counts_{};
  bool fault_pending_ = false;  // INT_STATUS.FAULT expected set
  bool pending_effect_ready_ = false;
  uint32_t pending_addr_ = 0, pending_data_ = 0;
};

// SHARED TEST HELPERS
// Used by the top-level and fault tests alike.
namespace tb {

const uint64_t kSqBase = 0x0000000100000000ull;
const uint64_t kCqBase = 0x0000000100800000ull;

std::string hex(uint64_t value);

// Ring r at its own bases, 64 KB apart
RingSetup ring_at(unsigned ring);

// Watchdog bound of a MODEXP or MODMUL job from the architecture note, without
// the WD_ALLOW share
uint64_t watchdog_bound(const Descriptor& d);

// End checks of a case: quiescent state and interrupts when the jobs ran,
// and a completion for every job that was not lost
unsigned finish(Bench& bench, bool ran);

// Places operand strings at chosen byte alignments with random gaps, or with
// `fixed` at the same offset of a new page each, so that equal jobs move equal
// beats.
class Placer {
 public:
  Placer(Bench& bench, bool fixed = false, uint64_t base = 0x0000000200000000ull)
      : bench_(bench), next_(base), fixed_(fixed) {}
  uint64_t place(const std::vector<uint8_t>& bytes, int align);
  uint64_t reserve(size_t length, int align);

 private:
  Bench& bench_;
  uint64_t next_;
  bool fixed_;
};

struct CrtSpec {
  CrtKey key;
  BigNum c;
  unsigned window = 5;
  uint8_t flags = 0;      // R2N, R2P, R2Q
  unsigned e_bits = 17;
  unsigned p_words = 0, q_words = 0, s = 0;  // from the key when 0
  int align = -1;
  int result_align = -1;
  bool junk_sizes = false;  // X_BITS and Y_BITS are unused by CRT
  bool wrong_r2p = false;   // supply R^2 mod p plus one
};

CrtSpec crt_spec(const CrtKey& key, const BigNum& c, unsigned window, uint8_t flags);

// Writes the key, the message and the R² values that the flags ask for, and
// builds the descriptor.
Descriptor build_crt(Bench& bench, Placer& placer, const CrtSpec& spec);

// MODEXP of s full words with a random odd modulus, base and x_bits exponent
Descriptor random_modexp(Bench& bench, Placer& placer, unsigned s, unsigned window, unsigned x_bits, bool r2n);

// Cycle allowance of one job from its sizes
uint64_t job_cycles(const Descriptor& d);

// Nonzero words of each context, read through the store access module. Only
// the NUM_PE 8 build has that module, and elsewhere this returns false.
bool context_dirty_words(Bench& bench, std::array<unsigned, 4>* dirty);

// Callbacks of the injection module for tests outside fault_tests.cpp. `arm`
// names the point to poll in the coming cycle (or -1), `poll` gets its value
// and sets the flip masks, and `event` gets every event the module reports.
struct FaultHooks {
  std::function<int()> arm;
  std::function<void(int point, uint64_t value_low, uint64_t value_high, uint64_t& mask_low, uint64_t& mask_high)> poll;
  std::function<void(int kind, int arg0, int arg1, int arg2)> event;
};

// Attaches the hooks until the scope ends. Only the NUM_PE 8 build calls them.
class FaultHookScope {
 public:
  FaultHookScope(Bench& bench, const FaultHooks& hooks);
  ~FaultHookScope();
};

}  // namespace tb
