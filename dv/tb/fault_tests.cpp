#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

// The NUM_PE 2 test build has no fault injection module, so no DPI header
#if __has_include("Vozp_pka__Dpi.h")
#include "Vozp_pka__Dpi.h"
#endif
#include "bench.h"
#include "cases.h"
#include "keys.h"
#include "ref_openssl.h"
#include "verilated.h"

namespace {

// MEMORY LAYOUT
using tb::kCqBase;
using tb::kSqBase;
const uint64_t kDataBase = 0x0000000300000000ull;
const uint8_t kResultFill = 0xa5;

// REGISTERS NOT NAMED IN bench.h
const uint32_t R_CNT_ECC_COR = 0x030;
const uint32_t R_CNT_ECC_UNC = 0x034;
const uint32_t R_CNT_RESIDUE = 0x038;
const uint32_t R_CNT_RANGE = 0x03c;
const uint32_t R_CNT_VERIFY = 0x040;
const uint32_t kFaultBit = 1u << 16;

// STORE GEOMETRY AND REGIONS
const unsigned kBanks = 8;
const unsigned kBankWords = 2048;
const unsigned kRegionExp = 0x500;

// ARRAY LIMITS
const unsigned kNumPe = 8;
const uint64_t kScrubMax = 12289;  // scrub_done after scrub_req, at most

using tb::finish;
using tb::hex;

// INJECTION POINTS
// Indices of the register table in ozp_fault_inject. Slot and element
// variants follow their base index.
enum Point : int {
  P_PUSHED_ROWS = 0,
  P_READ_ROWS = 2,
  P_PE_HIGH3 = 4,
  P_WRAP_RUN = 6,
  P_WRAP_LEFT = 7,
  P_PE_META = 8,
  P_PE_QUOTIENT = 10,
  P_PE_WORD = 12,
  P_WRAP_CUT = 14,
  P_RESULT_ROW = 15,
  P_ALL_RESULT_ROWS = 23,
  P_CHECK_ROWS = 24,
  P_WRAP_VALID = 26,
  P_WRAP_READ_POINTER = 27,
  P_RESULT_BUFFER = 28,
  P_ALU_SUM = 30,
  P_ALU_FLAGS = 45,
  P_LOAD_BEATS = 46,
  P_STORE_RESPONSES = 47,
};

enum EventKind : int {
  EV_JOB = 0,
  EV_DET = 1,
  EV_DED = 2,
  EV_AR = 3,
  EV_LOAD = 4,
  EV_FLUSH = 5,
  EV_STOP = 6,
  EV_INIT = 7,
  EV_SLOT_FREE = 8,  // seen by the testbench, not by the bound module
  EV_ALU_DET = 9,
  EV_VERIFY = 10,
  EV_EXPIRE = 11,
  EV_WD_COUNT = 12,  // arg1 the watchdog count, arg2 2 at an expiry, 1 at a release and 3 to 5 before it
};
enum DetCode : int { DET_RESIDUE = 1, DET_RANGE = 2, DET_LENGTH = 3 };

const char* det_name(int code) {
  switch (code) {
    case DET_RESIDUE: return "RESIDUE";
    case DET_RANGE: return "RANGE";
    case DET_LENGTH: return "LENGTH";
    default: return "NONE";
  }
}

struct Event {
  uint64_t cycle;
  int kind, arg0, arg1, arg2;
};

// Slot, ALU and DMA buffers that the bound modules read on request, 128
// words each (64 for the staging buffer)
const unsigned kBuffers = 25;
const unsigned kBufferWords = 128;
const unsigned kSlotBuffers = 11;

std::string buffer_name(unsigned buffer) {
  static const char* slot_names[kSlotBuffers] = {
      "modulus",           "A stage 0",         "A stage 1",          "B stage row 0",
      "B stage row 1",     "result copy A",     "result copy B",      "high result row 0",
      "high result row 1", "low result row 0",  "low result row 1"};
  if (buffer < 2 * kSlotBuffers) return "slot " + std::to_string(buffer / kSlotBuffers) + " " + slot_names[buffer % kSlotBuffers];
  if (buffer == 22) return "ALU working buffer row 0";
  if (buffer == 23) return "ALU working buffer row 1";
  return "DMA staging buffer";
}

// Words of each buffer that belong to the memory. The ALU buffer is 130 words
// deep, so its second macro holds two.
unsigned buffer_depth(unsigned buffer) {
  if (buffer == 23) return 2;
  if (buffer == 24) return 64;
  return kBufferWords;
}

struct StoreFlip {
  unsigned word;
  uint64_t low, high;  // bits of the low and high 39-bit macro
};

// State shared with the bound injection module. Each test installs its own
// callbacks and clears everything when it ends.
struct FaultHub {
  Bench* bench = nullptr;
  std::function<int(unsigned, unsigned)> arm;  // slot contexts, slot_free bits -> point or -1
  std::function<void(int, uint64_t, uint64_t, uint64_t&, uint64_t&)> poll;
  std::function<void(const Event&)> on_event;
  std::vector<Event> events;
  std::array<std::deque<StoreFlip>, kBanks> flips;
  std::array<bool, kBanks> dump_wanted{};
  std::vector<std::array<uint64_t, 2>> dump;
  uint64_t dump_cycle = 0;
  unsigned flips_applied = 0;
  int slot_free = -1;
  unsigned slot_ctx = 0;
  std::map<uint32_t, int> tag_ctx;            // context of each job handed over, by tag
  std::array<uint64_t, 4> last_stop{};        // last cycle of fm_stop per context
  std::array<size_t, 4> stop_event{};         // event of the run of fm_stop in progress
  std::array<bool, 3> peek_wanted{};          // slots, ALU, DMA staging
  std::vector<uint64_t> buffers;
};

FaultHub hub;

// Clears the hub when a test ends, also by an exception.
struct HubScope {
  explicit HubScope(Bench& bench) {
    hub = FaultHub();
    hub.bench = &bench;
  }
  ~HubScope() { hub = FaultHub(); }
};

uint64_t hub_cycle() { return hub.bench ? hub.bench->cycle() : 0; }

}  // namespace

// DPI

extern "C" int ozp_fault_armed(int slot_ctx_bits, int slot_free_bits) {
  // slot_free changes are kept as events of their own
  if (slot_free_bits != hub.slot_free) {
    hub.events.push_back({hub_cycle(), EV_SLOT_FREE, slot_free_bits, slot_ctx_bits, 0});
    hub.slot_free = slot_free_bits;
  }
  hub.slot_ctx = unsigned(slot_ctx_bits);
  return hub.arm ? hub.arm(unsigned(slot_ctx_bits), unsigned(slot_free_bits)) : -1;
}

extern "C" void ozp_fault_poll(int point, long long value_lo, long long value_hi, long long* mask_lo,
                               long long* mask_hi) {
  uint64_t low = 0, high = 0;
  if (hub.poll) hub.poll(point, uint64_t(value_lo), uint64_t(value_hi), low, high);
  *mask_lo = (long long)low;
  *mask_hi = (long long)high;
}

extern "C" void ozp_fault_event(int kind, int arg0, int arg1, int arg2) {
  Event event{hub_cycle(), kind, arg0, arg1, arg2};
  if (kind == EV_JOB) hub.tag_ctx[uint32_t(arg1)] = arg0;
  if (kind == EV_STOP) {
    // fm_stop is a level, so one event holds a run of it, with its length
    const unsigned ctx = unsigned(arg0) & 3;
    const bool continues = hub.last_stop[ctx] && hub.last_stop[ctx] + 1 >= event.cycle;
    hub.last_stop[ctx] = event.cycle;
    if (continues) {
      hub.events[hub.stop_event[ctx]].arg1++;
      return;
    }
    hub.stop_event[ctx] = hub.events.size();
    event.arg1 = 1;
  }
  hub.events.push_back(event);
  if (hub.on_event) hub.on_event(event);
}

extern "C" int ozp_fault_store_cmd(int bank, int* word, long long* mask_lo, long long* mask_hi) {
  if (bank < 0 || unsigned(bank) >= kBanks) return 0;
  std::deque<StoreFlip>& queue = hub.flips[bank];
  if (!queue.empty()) {
    *word = int(queue.front().word);
    *mask_lo = (long long)queue.front().low;
    *mask_hi = (long long)queue.front().high;
    queue.pop_front();
    hub.flips_applied++;
    return 1;
  }
  if (hub.dump_wanted[bank]) {
    hub.dump_wanted[bank] = false;
    hub.dump_cycle = hub_cycle();
    return 2;
  }
  return 0;
}

extern "C" int ozp_fault_peek_wanted(int unit) {
  if (unit < 0 || unit >= 3 || !hub.peek_wanted[unit]) return 0;
  hub.peek_wanted[unit] = false;
  return 1;
}

extern "C" void ozp_fault_buffer_word(int buffer, int word, long long value) {
  if (buffer < 0 || unsigned(buffer) >= kBuffers || word < 0 || unsigned(word) >= kBufferWords) return;
  if (hub.buffers.size() != kBuffers * kBufferWords) return;
  hub.buffers[buffer * kBufferWords + word] = uint64_t(value);
}

extern "C" void ozp_fault_store_word(int bank, int word, long long low_macro, long long high_macro) {
  if (bank < 0 || unsigned(bank) >= kBanks || word < 0 || unsigned(word) >= kBankWords) return;
  if (hub.dump.size() != kBanks * kBankWords) return;
  hub.dump[bank * kBankWords + word] = {uint64_t(low_macro), uint64_t(high_macro)};
}

namespace {

// STORE ACCESS

void request_dump() {
  hub.dump.assign(kBanks * kBankWords, {~0ull, ~0ull});
  hub.dump_wanted.fill(true);
}

bool dump_pending() {
  for (bool wanted : hub.dump_wanted) {
    if (wanted) return true;
  }
  return false;
}

// Reads every store word through the macro models, without the design noticing.
bool dump_store(Bench& bench) {
  request_dump();
  for (unsigned i = 0; i < 4 && dump_pending(); i++) bench.tick();
  if (dump_pending()) {
    bench.fail("store dump never ran");
    return false;
  }
  return true;
}

// Words of a context whose 78 macro bits are not all zero. A word holding zero
// with a valid code is all zero, because the code is linear and the pad bits
// are written as zero.
unsigned nonzero_words(unsigned ctx, std::string* first) {
  unsigned count = 0;
  for (unsigned half = 0; half < 2; half++) {
    unsigned bank = 2 * ctx + half;
    for (unsigned word = 0; word < kBankWords; word++) {
      const std::array<uint64_t, 2>& value = hub.dump[bank * kBankWords + word];
      if ((value[0] & 0x7fffffffffull) == 0 && (value[1] & 0x7fffffffffull) == 0) continue;
      if (!count && first)
        *first = "bank " + std::to_string(half) + " word " + hex(word) + " holds " + hex(value[1]) + ":" + hex(value[0]);
      count++;
    }
  }
  return count;
}

// Flips bits of one store word of a context through its macro model.
void flip_store_word(unsigned ctx, unsigned half, unsigned word, uint64_t low, uint64_t high) {
  hub.flips[2 * ctx + half].push_back({word, low, high});
}

// Every context is released and scrubbed once the engine is idle, the
// faulted job's context included.
void check_idle_scrubbed(Bench& bench) {
  bench.ticks(kScrubMax + 64);
  if (!dump_store(bench)) return;
  for (unsigned ctx = 0; ctx < 4; ctx++) {
    std::string first;
    unsigned dirty = nonzero_words(ctx, &first);
    if (dirty)
      bench.fail("context " + std::to_string(ctx) + " has " + std::to_string(dirty) + " nonzero words when idle, " + first);
  }
}

// Every word of the slot buffers, the ALU working buffer and the DMA staging
// buffer reads zero.
void check_buffers_zero(Bench& bench) {
  hub.buffers.assign(kBuffers * kBufferWords, ~0ull);
  hub.peek_wanted.fill(true);
  for (unsigned i = 0; i < 4; i++) bench.tick();
  for (unsigned unit = 0; unit < 3; unit++) {
    if (hub.peek_wanted[unit]) {
      bench.fail("buffer read of unit " + std::to_string(unit) + " never ran");
      return;
    }
  }
  unsigned dirty_buffers = 0;
  for (unsigned buffer = 0; buffer < kBuffers; buffer++) {
    unsigned dirty = 0, first = 0;
    for (unsigned word = 0; word < buffer_depth(buffer); word++) {
      if (hub.buffers[buffer * kBufferWords + word] && !dirty++) first = word;
    }
    if (!dirty) continue;
    dirty_buffers++;
    bench.fail(buffer_name(buffer) + " has " + std::to_string(dirty) + " nonzero words when idle, word " +
               std::to_string(first) + " holds " + hex(hub.buffers[buffer * kBufferWords + first]));
  }
  if (!dirty_buffers) printf("    slot, ALU and staging buffers read zero\n");
}

// OPERANDS AND DESCRIPTORS

// Places every string at the same offset of a new page, so that equal jobs
// move equal beats.
class Placer {
 public:
  explicit Placer(Bench& bench) : bench_(bench), next_(kDataBase) {}

  uint64_t place(const std::vector<uint8_t>& bytes) {
    uint64_t addr = ((next_ + 4095) & ~4095ull) + 3;
    bench_.mem().write_bytes(addr, bytes);
    next_ = addr + bytes.size();
    return addr;
  }

 private:
  Bench& bench_;
  uint64_t next_;
};

struct JobSpec {
  uint8_t opcode = OP_MODEXP;
  unsigned s = 8;
  unsigned window = 4;
  unsigned x_bits = 64;
  bool r2n = true;
  uint8_t flags = 0;
  BigNum n, a, b, x;
};

// Odd modulus of exactly s words with the top bit set
BigNum full_modulus(unsigned s, std::mt19937_64& rng) {
  BigNum n = BigNum::random_bits(64 * s - 1, rng);
  n = BigNum::add(n, BigNum::power_of_two(64 * s - 1));
  if (!n.is_odd()) n = BigNum::add(n, BigNum(1));
  return n;
}

BigNum all_ones(unsigned bits) { return BigNum::sub(BigNum::power_of_two(bits), BigNum(1)); }

JobSpec modexp_spec(std::mt19937_64& rng, unsigned s, unsigned window, unsigned x_bits) {
  JobSpec spec;
  spec.s = s;
  spec.window = window;
  spec.x_bits = x_bits;
  spec.n = full_modulus(s, rng);
  spec.a = BigNum::random_below(spec.n, rng);
  spec.x = BigNum::random_bits(x_bits, rng);
  if (spec.x.is_zero()) spec.x = BigNum(1);
  return spec;
}

Descriptor build(Bench& bench, Placer& placer, const JobSpec& spec, uint32_t tag) {
  Descriptor d;
  d.set(D_OPCODE, 1, spec.opcode);
  d.set(D_FLAGS, 1, spec.flags | (spec.r2n ? FLAG_R2N : 0));
  d.set(D_WINDOW, 1, spec.window);
  d.set(D_TAG, 4, tag);
  d.set(D_NWORDS, 2, spec.s);
  if (spec.opcode == OP_MODEXP) d.set(D_XBITS, 2, spec.x_bits);
  for (unsigned offset = D_PTR_RESULT; offset < 128; offset += 8) d.set(offset, 8, 0x0000000700000000ull);

  const size_t length = 8ull * spec.s;
  d.set(D_PTR_N, 8, placer.place(spec.n.to_be(length)));
  d.set(D_PTR_A, 8, placer.place(spec.a.to_be(length)));
  if (spec.opcode == OP_MODMUL) d.set(D_PTR_B, 8, placer.place(spec.b.to_be(length)));
  if (spec.opcode == OP_MODEXP) d.set(D_PTR_X, 8, placer.place(spec.x.low_bits(spec.x_bits).to_be((spec.x_bits + 7) / 8)));
  if (spec.r2n) d.set(D_PTR_R2N, 8, placer.place(r_squared(spec.n, spec.s).to_be(length)));
  d.set(D_PTR_RESULT, 8, placer.place(std::vector<uint8_t>(length, kResultFill)));
  return d;
}

// Operand loads of a MODEXP or MODMUL
unsigned load_count(const Descriptor& d) { return 3 + ((d.flags() & FLAG_R2N) ? 1 : 0); }

// Watchdog bound of the architecture note, without the WD_ALLOW share. For
// CRT a generous count of products stands in, since it only sets time-outs.
uint64_t watchdog_bound(const Descriptor& d) {
  if (d.opcode() != OP_CRT) return tb::watchdog_bound(d);
  const uint64_t length = d.n_words() + 1;
  uint64_t cycles = 200000;
  for (uint64_t half : {uint64_t(d.p_words()), uint64_t(d.q_words())}) {
    const uint64_t products = 2 * (length / (half + 1) + 2) + 32 + (64 * half / d.window() + 1) * (d.window() + 1);
    cycles += products * (half + 1) * (half + 74);
  }
  return cycles + (8 + 3 * (d.e_bits() + 1) / 2 + 64) * length * (length + 73);
}

// RINGS

void setup_rings(Bench& bench, unsigned count, unsigned high_mask) {
  for (unsigned ring = 0; ring < count; ring++) {
    RingSetup setup = tb::ring_at(ring);
    setup.sq_log2 = 4;
    setup.cq_log2 = 4;
    setup.high = (high_mask >> ring) & 1;
    bench.setup_ring(ring, setup);
  }
}

BenchOptions options(const Case& c) {
  BenchOptions o;
  o.seed = c.seed();
  if (c.get("bp", 0) == 1) o.bp = Backpressure{0.7, 0.7, 0.7, 0.7, 0.7, 0.0, 0};
  o.trace_jobs = c.get("trace", 0);
  return o;
}

const char* event_name(int kind) {
  static const char* names[] = {"job",          "detection", "double-bit error", "first AR",
                                "load done",    "flush",     "stop, cycles",     "init done",
                                "slot_free",    "ALU detection", "verify mismatch", "watchdog expiry",
                                "watchdog count"};
  return kind >= 0 && kind < 13 ? names[kind] : "?";
}

// events=1 in a case line prints every observed event
void print_events(const Case& c) {
  if (!c.get("events", 0)) return;
  unsigned shown = 0;
  for (const Event& e : hub.events) {
    if (shown++ > 400) break;
    printf("    event cycle %llu %s %d %d %d\n", (unsigned long long)e.cycle, event_name(e.kind), e.arg0, e.arg1, e.arg2);
  }
}

// End of a case that ran to idle: every context, slot buffer, the ALU working
// buffer and the staging buffer zero, then the common end checks
unsigned finish_idle(const Case& c, Bench& bench, bool ran) {
  if (ran) {
    check_idle_scrubbed(bench);
    check_buffers_zero(bench);
  }
  print_events(c);
  return finish(bench, ran);
}

// The slot, if any, whose chain belongs to a context
int slot_of(int ctx, unsigned slot_ctx, unsigned slot_free) {
  for (int slot = 0; slot < 2; slot++) {
    if (!((slot_free >> slot) & 1) && int((slot_ctx >> (2 * slot)) & 3) == ctx) return slot;
  }
  return -1;
}

// Runs until one job completes, within two attempts of its watchdog bound with
// a generous burst allowance. A stopped context that still holds its slot
// after kDrainLimit cycles ends the case early, because the flush that must
// free it has a bound of a few hundred cycles.
const uint64_t kDrainLimit = 20000;

// A stopped context that has held its array slot for kDrainLimit cycles
int stuck_context(Bench& bench, std::array<uint64_t, 4>& held_since) {
  for (int ctx = 0; ctx < 4; ctx++) {
    const bool stopped = hub.last_stop[ctx] + 2 >= bench.cycle();
    if (!stopped || slot_of(ctx, hub.slot_ctx, unsigned(hub.slot_free)) < 0) {
      held_since[ctx] = 0;
      continue;
    }
    if (!held_since[ctx]) held_since[ctx] = bench.cycle();
    if (bench.cycle() > held_since[ctx] + kDrainLimit) return ctx;
  }
  return -1;
}

// Runs every open job to its completion. The case ends early when a stopped
// context keeps its slot, or when no job completes within two attempts of the
// longest open job's watchdog bound.
bool run_all(Bench& bench) {
  std::array<uint64_t, 4> held_since{};
  uint64_t last_progress = bench.cycle();
  unsigned completed = 0;
  for (;;) {
    unsigned open = 0, done = 0;
    uint64_t longest = 0;
    for (const Job& job : bench.jobs()) {
      if (job.completed) done++;
      else if (!job.lost && !job.no_completion) {
        open++;
        longest = std::max(longest, watchdog_bound(job.desc));
      }
    }
    if (!open) return bench.run_jobs(1000);
    if (done != completed) {
      completed = done;
      last_progress = bench.cycle();
    }
    if (bench.stuck()) return false;
    const uint64_t limit = 2 * (longest + 64ull * 256) + 50000;
    if (bench.cycle() > last_progress + limit) {
      bench.fail(std::to_string(open) + " jobs open and none completed in " + std::to_string(limit) + " cycles");
      return false;
    }
    const int ctx = stuck_context(bench, held_since);
    if (ctx >= 0) {
      bench.fail("context " + std::to_string(ctx) + " stopped at cycle " + std::to_string(held_since[ctx]) +
                 " still holds its array slot " + std::to_string(kDrainLimit) + " cycles later");
      return false;
    }
    bench.run_until([] { return false; }, 256);
  }
}

bool run_target(Bench& bench, int id) {
  const uint64_t limit = 2 * (watchdog_bound(bench.jobs()[id].desc) + 64ull * 256) + 50000;
  const uint64_t start = bench.cycle();
  const uint32_t tag = bench.jobs()[id].desc.tag();
  uint64_t held_since = 0;
  while (!bench.jobs()[id].completed && !bench.stuck() && bench.cycle() < start + limit) {
    bench.run_until([&] { return bench.jobs()[id].completed; }, 256);
    auto found = hub.tag_ctx.find(tag);
    if (found == hub.tag_ctx.end()) continue;
    const int ctx = found->second;
    const bool stopped = hub.last_stop[ctx] + 2 >= bench.cycle();
    if (!stopped || slot_of(ctx, hub.slot_ctx, unsigned(hub.slot_free)) < 0) {
      held_since = 0;
      continue;
    }
    if (!held_since) held_since = bench.cycle();
    if (bench.cycle() > held_since + kDrainLimit) {
      bench.fail(bench.jobs()[id].label + ": context " + std::to_string(ctx) + " stopped at cycle " +
                 std::to_string(held_since) + " still holds its array slot " + std::to_string(kDrainLimit) +
                 " cycles later");
      return false;
    }
  }
  if (bench.jobs()[id].completed) return true;
  bench.fail(bench.jobs()[id].label + ": still open " + std::to_string(limit) + " cycles after the start");
  return false;
}

// A failed job leaves its result bytes as they were. An OK job leaves the
// model's result, which the bench has already compared byte by byte.
void check_result_memory(Bench& bench, int id) {
  const Job& job = bench.jobs()[id];
  const uint64_t addr = job.desc.ptr(D_PTR_RESULT), length = 8ull * job.desc.n_words();
  std::vector<uint8_t> seen = bench.mem().read_bytes(addr, length);
  if (seen == std::vector<uint8_t>(length, kResultFill)) return;
  if (job.completed && job.record.status == ST_OK && seen == job.expect.result) return;
  bench.fail(job.label + ": result memory holds neither the old bytes nor the model's result");
}

struct Counters {
  std::array<uint32_t, 7> value{};
  uint32_t get(uint32_t addr) const { return value[(addr - R_CNT_FIRST) / 4]; }
};

Counters read_counters(Bench& bench) {
  Counters counters;
  for (uint32_t addr = R_CNT_FIRST; addr <= R_CNT_LAST; addr += 4) counters.value[(addr - R_CNT_FIRST) / 4] = bench.reg_read(addr);
  return counters;
}

std::string counter_text(const Counters& c) {
  char text[160];
  snprintf(text, sizeof text, "ECC_COR %u ECC_UNC %u RESIDUE %u RANGE %u VERIFY %u WDOG %u RETRY %u", c.value[0],
           c.value[1], c.value[2], c.value[3], c.value[4], c.value[5], c.value[6]);
  return text;
}

// Tells the bench about counts that the test has checked itself, so that its
// quiescent check agrees, and clears INT_STATUS.FAULT.
void accept_counts(Bench& bench, uint32_t addr, uint32_t count) {
  while (bench.expected_count(addr) < count) bench.expect_fault(addr);
}

void clear_fault_bit(Bench& bench) {
  bench.reg_write(R_INT_STATUS, kFaultBit);
  bench.ticks(4);
}

// The completion a transient fault must give: OK with RETRIED, after one
// counted retry.
void expect_retried_ok(Bench& bench, int id) {
  bench.jobs()[id].expected_flags = 1;
  bench.expect_fault(R_CNT_RETRY);
}

void report_job(const Job& job) {
  if (!job.completed) {
    printf("    %s: no completion\n", job.label.c_str());
    return;
  }
  printf("    %s: completion %s flags %u, %u cycles\n", job.label.c_str(), status_name(job.record.status),
         job.record.flags, job.record.cycles);
}

// Array detections reported for a context after a cycle
std::vector<Event> detections(int ctx, uint64_t after) {
  std::vector<Event> found;
  for (const Event& e : hub.events) {
    if (e.kind == EV_DET && e.arg2 == ctx && e.cycle >= after) found.push_back(e);
  }
  return found;
}

uint32_t counter_address(const std::string& name);

// A PRODUCT THAT ENDS ONE ROW EARLY

// One flip of a slot's row count while a 2,048-bit MODEXP runs. The product
// ends after row 31 and its result is the right value times 2^64 mod N, which
// passes the residue and range checks. The length check must catch it, and the
// job must complete OK with RETRIED.
unsigned test_row_count(const Case& c) {
  Bench bench(options(c));
  HubScope scope(bench);
  bench.reset(8);
  setup_rings(bench, 1, 0);
  bench.enable(true);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();

  const unsigned s = unsigned(c.get("s", 32));
  const int base_point = int(c.get("point", P_PUSHED_ROWS));
  const uint64_t trigger = uint64_t(c.get("value", 30));
  const uint64_t mask = uint64_t(c.get("mask", 1));
  const uint64_t delay = uint64_t(c.get("delay", 20000));
  const uint32_t tag = 0x00c0ffee;

  JobSpec spec = modexp_spec(rng, s, unsigned(c.get("w", 5)), unsigned(c.get("xbits", 64)));
  int id = bench.add_job(0, build(bench, placer, spec, tag), c.name + " target, s=" + std::to_string(s));
  expect_retried_ok(bench, id);
  JobSpec after = modexp_spec(rng, s, spec.window, spec.x_bits);
  int next = bench.add_job(0, build(bench, placer, after, tag + 1), "after the flip");

  int target_ctx = -1, target_slot = -1;
  uint64_t arm_from = ~0ull, flip_cycle = 0;
  bool flipped = false;
  bool asserts_held = false;
  hub.on_event = [&](const Event& e) {
    if (e.kind == EV_JOB && uint32_t(e.arg1) == tag) {
      target_ctx = e.arg0;
      arm_from = e.cycle + delay;
    }
    if (e.kind == EV_DET && asserts_held) {
      Verilated::lastContextp()->assertOn(true);
      asserts_held = false;
    }
  };
  hub.arm = [&](unsigned slot_ctx, unsigned slot_free) {
    if (flipped || target_ctx < 0 || bench.cycle() < arm_from) return -1;
    target_slot = slot_of(target_ctx, slot_ctx, slot_free);
    if (target_slot < 0) return -1;
    return base_point == P_ALL_RESULT_ROWS ? base_point : base_point + target_slot;
  };
  const long probe = c.get("probe", 0);
  uint64_t last_value = ~0ull;
  long changes = 0;
  uint64_t previous_check[2] = {0, 0};
  hub.poll = [&](int point, uint64_t value, uint64_t flags, uint64_t& low, uint64_t& high) {
    // The length check's own counter of either parity is flipped as it
    // reaches the trigger, so a healthy product fails its length check.
    if (point == P_CHECK_ROWS || point == P_CHECK_ROWS + 1) {
      const uint64_t counts[2] = {value, flags};
      for (unsigned parity = 0; parity < 2 && !flipped; parity++) {
        if (counts[parity] == trigger && previous_check[parity] != trigger) {
          (parity ? high : low) = mask;
          flipped = true;
          flip_cycle = bench.cycle();
          // A checker bound to ozp_mont_check models its decisions from its
          // ports, so a flip inside it must make the two disagree. Assertions
          // are held off from the flip until the detection is reported.
          Verilated::lastContextp()->assertOn(false);
          asserts_held = true;
        }
      }
      previous_check[0] = value;
      previous_check[1] = flags;
      return;
    }
    // An element that has just begun row `value` of the product gets its
    // result-row flag set, so the product ends after that row.
    // The element's row index names its row only in the cycle after the
    // row's first beat, and the flag is read for the row's later beats, so
    // the flag is set in exactly that cycle.
    if (point == P_ALL_RESULT_ROWS) {
      for (unsigned pe = 0; pe < kNumPe && !flipped; pe++) {
        const uint64_t row = (value >> (8 * pe)) & 0x7f;
        const bool first_beat = (flags >> (8 + pe)) & 1;
        if (row == trigger && first_beat && !((flags >> pe) & 1)) {
          low = 1ull << pe;
          flipped = true;
          flip_cycle = bench.cycle();
        }
      }
      return;
    }
    // probe=N prints the first N values the point takes, to place the fault
    if (probe && value != last_value && changes++ < probe)
      printf("    cycle %llu value %llu\n", (unsigned long long)bench.cycle(), (unsigned long long)value);
    last_value = value;
    if (probe || value != trigger) return;
    low = mask;
    flipped = true;
    flip_cycle = bench.cycle();
  };

  Counters before = read_counters(bench);
  bool ran = run_target(bench, id) && run_all(bench);
  if (asserts_held) {
    Verilated::lastContextp()->assertOn(true);
    bench.fail("assertions were still held off at the end, because no detection followed the flip");
  }
  report_job(bench.jobs()[id]);
  report_job(bench.jobs()[next]);
  if (!flipped) {
    bench.fail("the row count of the job's slot never held " + std::to_string(trigger));
    return finish(bench, false);
  }
  printf("    point %d slot %d: flip at value %s, cycle %llu\n", base_point, target_slot,
         std::to_string(trigger).c_str(), (unsigned long long)flip_cycle);

  std::vector<Event> found = detections(target_ctx, flip_cycle);
  for (const Event& e : found) printf("    detection %s on slot %d at cycle %llu\n", det_name(e.arg1), e.arg0, (unsigned long long)e.cycle);
  // A product left waiting for a row it will never get is caught by the
  // watchdog instead, which the case accepts unless it asks for LENGTH.
  const bool want_length = c.text("want", "length") == "length";
  const bool expired = read_counters(bench).get(R_CNT_WDOG) != before.get(R_CNT_WDOG);
  if (found.empty() && !(expired && !want_length)) bench.fail("no array detection after the flip");
  else if (found.empty()) printf("    caught by the watchdog\n");
  else if (want_length && found[0].arg1 != DET_LENGTH)
    bench.fail(std::string("first detection after the flip is ") + det_name(found[0].arg1) + ", not LENGTH");
  check_result_memory(bench, id);

  // The interface gives no counter of its own to a length detection, so any
  // one detection count is taken, and exactly one.
  Counters counted = read_counters(bench);
  printf("    counters %s\n", counter_text(counted).c_str());
  unsigned rose = 0;
  const uint32_t detection_counters[] = {R_CNT_RESIDUE, R_CNT_RANGE, R_CNT_VERIFY, R_CNT_ECC_UNC, uint32_t(R_CNT_WDOG)};
  for (uint32_t addr : detection_counters) {
    uint32_t delta = counted.get(addr) - before.get(addr);
    rose += delta;
    if (delta) accept_counts(bench, addr, delta);
  }
  if (rose != 1) bench.fail("detection counters rose by " + std::to_string(rose) + " for one failed attempt");
  // counter=NAME wants that count in the named counter. A LENGTH detection is
  // read as a row-count check failure, so CNT_RESIDUE.
  const uint32_t named = counter_address(c.text("counter", ""));
  if (named && counted.get(named) - before.get(named) != 1)
    bench.fail("the failed attempt is not counted in the counter at " + hex(named));
  if (named && !(bench.reg_read(R_INT_STATUS) & kFaultBit)) bench.fail("INT_STATUS.FAULT clear after the detection");
  if (ran) check_idle_scrubbed(bench);
  print_events(c);
  return finish(bench, ran);
}

// A LOST ROW

// The valid flag of every beat of one row of the target's slot is cleared on
// its way into a processing element (or the wrap FIFO's row is cut short), so
// that row never finishes. The watchdog must expire, the slot must be flushed
// and freed in its bound, the job must be retried to OK, and a second ring must
// keep running. The fault is injected into two jobs in a row.
unsigned test_lost_row(const Case& c) {
  Bench bench(options(c));
  HubScope scope(bench);
  bench.reset(8);
  setup_rings(bench, 2, 0);
  bench.enable(true);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();

  const unsigned s = unsigned(c.get("s", 8));
  const unsigned w = unsigned(c.get("w", 3));
  const unsigned x_bits = unsigned(c.get("xbits", 64));
  const std::string where = c.text("at", "pe");
  const int pe = int(c.get("pe", 1));
  const unsigned faults = unsigned(c.get("faults", 2));
  const uint64_t delay = uint64_t(c.get("delay", 3000));
  const unsigned length = s + 1;
  const uint64_t free_bound = 4 * length + 2 * kNumPe + 300;

  // targets on ring 0, long background jobs on ring 1
  std::vector<int> targets;
  std::vector<uint32_t> tags;
  for (unsigned i = 0; i < faults; i++) {
    JobSpec spec = modexp_spec(rng, s, w, x_bits);
    tags.push_back(0x10000 + i);
    targets.push_back(bench.add_job(0, build(bench, placer, spec, tags.back()), "lost row #" + std::to_string(i)));
    expect_retried_ok(bench, targets.back());
  }
  for (unsigned i = 0; i < 4 * faults + 1; i++) {
    JobSpec spec = modexp_spec(rng, 16, 4, 256);
    bench.add_job(1, build(bench, placer, spec, 0x20000 + i), "background #" + std::to_string(i));
  }

  // the fault in flight
  struct Fault {
    int ctx = -1, slot = -1;
    uint64_t arm_from = ~0ull, first = 0, flush = 0, freed = 0;
    unsigned cleared = 0;
    bool done = false;
  };
  std::vector<Fault> fault(faults);
  int current = -1;
  unsigned last_free = 3;
  hub.on_event = [&](const Event& e) {
    if (e.kind == EV_JOB) {
      for (unsigned i = 0; i < faults; i++) {
        if (uint32_t(e.arg1) == tags[i] && fault[i].ctx < 0) {
          fault[i].ctx = e.arg0;
          fault[i].arm_from = e.cycle + delay;
          current = int(i);
        }
      }
    }
    if (e.kind == EV_FLUSH && current >= 0 && e.arg1 == fault[current].ctx && fault[current].cleared &&
        !fault[current].flush)
      fault[current].flush = e.cycle;
  };
  hub.arm = [&](unsigned slot_ctx, unsigned slot_free) -> int {
    // slot_free rising after the flush
    if (current >= 0) {
      Fault& f = fault[current];
      if (f.flush && !f.freed && f.slot >= 0 && ((slot_free >> f.slot) & 1) && !((last_free >> f.slot) & 1))
        f.freed = bench.cycle();
    }
    last_free = slot_free;
    if (current < 0) return -1;
    Fault& f = fault[current];
    if (f.done || bench.cycle() < f.arm_from) return -1;
    if (f.slot < 0) f.slot = slot_of(f.ctx, slot_ctx, slot_free);
    if (f.slot < 0) return -1;
    if (where == "wrap") return P_WRAP_RUN;
    return P_PE_META + pe;
  };
  hub.poll = [&](int point, uint64_t value, uint64_t value_high, uint64_t& low, uint64_t&) {
    Fault& f = fault[current];
    if (point == P_WRAP_RUN) {
      // a wrap FIFO row of the target's slot is dropped once it has started
      if (!(value & 1) || value_high != uint64_t(f.slot)) return;
      low = 1;
      f.first = bench.cycle();
      f.cleared = 1;
      f.done = true;
      return;
    }
    // beat flags: bit 0 valid, bit 1 slot
    bool valid = value & 1, mine = ((value >> 1) & 1) == unsigned(f.slot);
    if (!f.cleared && !(valid && mine)) return;
    if (valid && mine) {
      if (!f.cleared) f.first = bench.cycle();
      low = 1;
      f.cleared++;
    }
    if (f.cleared >= length || bench.cycle() > f.first + 4 * length) f.done = true;
  };

  // A target that hangs ends the case early, before the background work.
  bool ran = true;
  for (int id : targets) ran = ran && run_target(bench, id);
  if (ran) ran = run_all(bench);
  for (unsigned i = 0; i < faults; i++) {
    const Fault& f = fault[i];
    report_job(bench.jobs()[targets[i]]);
    if (!f.cleared) {
      bench.fail("fault " + std::to_string(i) + " was never injected");
      continue;
    }
    printf("    fault %u: %s, %u beat flags cleared from cycle %llu, flush at %llu, slot_free at %llu\n", i,
           where == "wrap" ? "wrap FIFO row cut" : ("element " + std::to_string(pe)).c_str(), f.cleared,
           (unsigned long long)f.first, (unsigned long long)f.flush, (unsigned long long)f.freed);
    if (!f.flush) bench.fail("fault " + std::to_string(i) + ": the target's slot was never flushed");
    else if (!f.freed || f.freed > f.flush + free_bound)
      bench.fail("fault " + std::to_string(i) + ": slot_free not back within " + std::to_string(free_bound) +
                 " cycles of the flush");
    check_result_memory(bench, targets[i]);
  }
  // A row that never finishes must end in a watchdog expiry. A row cut short
  // may instead trip a check of its product, which is as good.
  Counters counted = read_counters(bench);
  printf("    counters %s\n", counter_text(counted).c_str());
  uint32_t failures = 0;
  const uint32_t detection_counters[] = {R_CNT_RESIDUE, R_CNT_RANGE, uint32_t(R_CNT_WDOG)};
  for (uint32_t addr : detection_counters) {
    failures += counted.get(addr);
    accept_counts(bench, addr, counted.get(addr));
  }
  if (failures < faults)
    bench.fail(std::to_string(faults) + " lost rows gave " + std::to_string(failures) + " watchdog expiries and detections");
  // exact=1: each lost row fails one attempt, which counts once in one
  // detection counter and once in CNT_RETRY, and sets FAULT
  if (c.get("exact", 0)) {
    if (failures != faults)
      bench.fail(std::to_string(faults) + " failed attempts counted " + std::to_string(failures) + " times in the detection counters");
    if (counted.get(R_CNT_RETRY) != faults)
      bench.fail("CNT_RETRY is " + std::to_string(counted.get(R_CNT_RETRY)) + " for " + std::to_string(faults) + " retried jobs");
    if (!(bench.reg_read(R_INT_STATUS) & kFaultBit)) bench.fail("INT_STATUS.FAULT clear after the detections");
  }

  if (!ran) {
    print_events(c);
    return finish(bench, false);
  }

  check_idle_scrubbed(bench);

  // both slots serve new work
  for (unsigned ring = 0; ring < 2; ring++) {
    JobSpec spec = modexp_spec(rng, s, w, x_bits);
    bench.add_job(ring, build(bench, placer, spec, 0x30000 + ring), "after the faults, ring " + std::to_string(ring));
  }
  bool ran_after = run_all(bench);
  print_events(c);
  return finish(bench, ran && ran_after);
}

// STORE SCRUB AFTER A BLOCK RESET

// Four rings run when rst_n is asserted. After reset every word of every
// context must hold zero with a valid code before the first descriptor read,
// STATUS.INIT_DONE must read 0 until the scrub has ended, and no descriptor
// may be read before it reads 1.
unsigned test_reset_scrub(const Case& c) {
  Bench bench(options(c));
  HubScope scope(bench);
  bench.reset(8);
  setup_rings(bench, 4, 0);
  bench.enable(true);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 16));

  std::array<unsigned, 4> loads{};
  bool after_reset = false, ar_seen = false;
  uint64_t ar_cycle = 0;
  hub.on_event = [&](const Event& e) {
    if (e.kind == EV_LOAD && !after_reset) loads[e.arg0 & 3]++;
    if (e.kind == EV_AR && after_reset && !ar_seen) {
      ar_seen = true;
      ar_cycle = e.cycle;
      request_dump();
    }
  };

  for (unsigned i = 0; i < 2; i++) {
    for (unsigned ring = 0; ring < 4; ring++) {
      JobSpec spec = modexp_spec(rng, s, 1 + (ring + i) % 5, 64 * s);
      bench.add_job(ring, build(bench, placer, spec, 0x100 * ring + i), "before reset ring " + std::to_string(ring));
    }
  }

  // reset once every context holds a job's operands
  auto loaded = [&] {
    for (unsigned count : loads) {
      if (count < 3) return false;
    }
    return true;
  };
  bench.run_until(loaded, 400000);
  if (!loaded()) bench.fail("four contexts never held loaded operands before the reset");
  bench.run_until([] { return false; }, 500 + bench.rng()() % 2000);
  if (dump_store(bench)) {
    std::string text = "    before reset, nonzero words per context:";
    for (unsigned ctx = 0; ctx < 4; ctx++) {
      unsigned dirty = nonzero_words(ctx, nullptr);
      text += " " + std::to_string(dirty);
      if (!dirty) bench.fail("context " + std::to_string(ctx) + " holds nothing to scrub at the reset");
    }
    printf("%s\n", text.c_str());
  }
  printf("    reset at cycle %llu\n", (unsigned long long)bench.cycle());
  after_reset = true;
  bench.reset(4 + unsigned(rng() % 8));
  const uint64_t reset_end = bench.cycle();

  // INIT_DONE from the first cycle after reset
  uint64_t last_zero = 0, first_one = 0;
  bool order_broken = false;
  auto sample = [&] {
    uint32_t status = bench.reg_read(R_STATUS);
    uint64_t at = bench.last_read_accept();
    if (status & 2) {
      if (!first_one) first_one = at;
    } else {
      last_zero = at;
      if (first_one) order_broken = true;
    }
  };
  sample();
  if (first_one) bench.fail("STATUS.INIT_DONE reads 1 in the first read after reset, at cycle " + std::to_string(first_one));

  // rings set up and filled at once, so a fetch is possible from the first cycle
  setup_rings(bench, 4, 0);
  bench.enable(true);
  std::vector<int> after;
  for (unsigned ring = 0; ring < 4; ring++) {
    JobSpec spec = modexp_spec(rng, s, 3, 128);
    after.push_back(bench.add_job(ring, build(bench, placer, spec, 0x1000 + ring), "after reset ring " + std::to_string(ring)));
  }
  while (!bench.stuck() && bench.cycle() < reset_end + kScrubMax + 2000 && !(first_one && bench.cycle() > first_one + 200)) {
    bench.service();
    sample();
  }
  if (!first_one) bench.fail("STATUS.INIT_DONE still 0 " + std::to_string(kScrubMax + 2000) + " cycles after reset");
  else printf("    INIT_DONE first read 1 at %llu cycles after reset\n", (unsigned long long)(first_one - reset_end));
  if (order_broken) bench.fail("STATUS.INIT_DONE fell back to 0 after reading 1");

  bool ran = run_all(bench);
  uint64_t first_fetch = ~0ull;
  for (int id : after) {
    if (bench.jobs()[id].fetched) first_fetch = std::min(first_fetch, bench.jobs()[id].fetch_cycle);
  }
  if (first_fetch == ~0ull) bench.fail("no descriptor fetched after reset");
  else {
    printf("    first descriptor AR at %llu cycles after reset, last INIT_DONE 0 read at %llu\n",
           (unsigned long long)(first_fetch - reset_end), (unsigned long long)(last_zero - reset_end));
    if (first_fetch <= last_zero)
      bench.fail("descriptor read at cycle " + std::to_string(first_fetch) + " while INIT_DONE read 0 at " +
                 std::to_string(last_zero));
  }
  if (!ar_seen) bench.fail("no AR after reset, so the store was never inspected");
  else if (hub.dump_cycle < ar_cycle || dump_pending()) bench.fail("store dump at the first AR never ran");
  else {
    for (unsigned ctx = 0; ctx < 4; ctx++) {
      std::string first;
      unsigned dirty = nonzero_words(ctx, &first);
      if (dirty)
        bench.fail("context " + std::to_string(ctx) + " has " + std::to_string(dirty) +
                   " nonzero words at the first descriptor read after reset, " + first);
    }
  }
  print_events(c);
  return finish(bench, ran);
}

// GRANT WAIT OF A LOW-CLASS JOB IN FLIGHT

// Three high-class rings stay full of long MODEXP jobs while one low-class job
// runs. It must complete OK with no watchdog expiry, within its own watchdog
// bound plus the bounds of three other chains.
unsigned test_grant_wait(const Case& c) {
  Bench bench(options(c));
  HubScope scope(bench);
  bench.reset(8);
  setup_rings(bench, 4, 0x7);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 32));
  const unsigned x_bits = unsigned(c.get("xbits", 128));
  const long high_jobs = c.get("high", 3);
  const uint32_t allow = bench.reg_read(R_WD_ALLOW);

  uint64_t high_bound = 0;
  std::vector<int> high;
  for (long i = 0; i < high_jobs; i++) {
    for (unsigned ring = 0; ring < 3; ring++) {
      JobSpec spec = modexp_spec(rng, s, 5, x_bits);
      int id = bench.add_job(ring, build(bench, placer, spec, 0x100 * ring + unsigned(i)),
                             "high ring " + std::to_string(ring) + " #" + std::to_string(i));
      high.push_back(id);
      high_bound = std::max(high_bound, watchdog_bound(bench.jobs()[id].desc));
    }
  }
  JobSpec spec = modexp_spec(rng, s, 5, x_bits);
  int low = bench.add_job(3, build(bench, placer, spec, 0x300), "low ring 3");

  // rings filled before the engine starts
  bench.run_until([&] { return bench.backlog_empty(); }, 20000);
  bench.ticks(200);
  bench.enable(true);
  bool ran = run_all(bench);

  const Job& job = bench.jobs()[low];
  report_job(job);
  // bursts are few and each adds WD_ALLOW to a bound
  const uint64_t burst_share = 64ull * allow;
  const uint64_t limit = watchdog_bound(job.desc) + 3 * high_bound + 4 * burst_share;
  if (job.completed) {
    printf("    low-class CYCLES %u, limit %llu (own bound %llu, three high-class bounds of %llu)\n", job.record.cycles,
           (unsigned long long)limit, (unsigned long long)watchdog_bound(job.desc), (unsigned long long)high_bound);
    if (job.record.cycles > limit) bench.fail("low-class job took longer than its grant-wait limit");
    // every high ring still had work when the low-class job ended
    for (unsigned ring = 0; ring < 3; ring++) {
      uint64_t last = 0;
      for (int id : high) {
        if (bench.jobs()[id].ring == ring && bench.jobs()[id].completed) last = std::max(last, bench.jobs()[id].cpl_aw_cycle);
      }
      if (last < job.cpl_aw_cycle)
        bench.fail("high ring " + std::to_string(ring) + " ran dry before the low-class job completed, so the case did not load the array");
    }
  }
  Counters counted = read_counters(bench);
  printf("    counters %s\n", counter_text(counted).c_str());
  print_events(c);
  return finish(bench, ran);
}

// WINDOW-INDEPENDENT TIMING UNDER CONTENTION

// A MODEXP job runs beside a fixed background job on another ring, three
// times, with the measured exponent 1, all ones and random. Every run starts
// from the same reset state, so both jobs' CYCLES must be equal across runs.
unsigned test_timing_contention(const Case& c) {
  const unsigned s = unsigned(c.get("s", 64));
  const unsigned w = unsigned(c.get("w", 5));
  const unsigned x_bits = unsigned(c.get("xbits", 64));
  std::mt19937_64 operands(c.seed() ^ 0x5eedull);
  JobSpec measured = modexp_spec(operands, s, w, x_bits);
  JobSpec background = modexp_spec(operands, s, w, x_bits);
  const BigNum random_x = BigNum::random_bits(x_bits, operands);
  const char* names[] = {"exponent 1", "all ones", "random"};

  unsigned errors = 0;
  std::vector<uint32_t> measured_cycles, background_cycles;
  for (unsigned run = 0; run < 3; run++) {
    BenchOptions o = options(c);
    o.bp = Backpressure();
    Bench bench(o);
    HubScope scope(bench);
    bench.reset(8);
    setup_rings(bench, 2, 0);
    Placer placer(bench);
    measured.x = run == 0 ? BigNum(1) : run == 1 ? all_ones(x_bits) : random_x;
    int m = bench.add_job(0, build(bench, placer, measured, 0x500 + run), std::string("measured, ") + names[run]);
    int b = bench.add_job(1, build(bench, placer, background, 0x600 + run), "background");
    bench.run_until([&] { return bench.backlog_empty(); }, 20000);
    bench.ticks(100);
    bench.enable(true);
    bool ran = run_all(bench);
    const Job& mj = bench.jobs()[m];
    const Job& bj = bench.jobs()[b];
    printf("    run %u (%s): measured CYCLES %u, background CYCLES %u\n", run, names[run], mj.record.cycles,
           bj.record.cycles);
    if (mj.completed && bj.completed) {
      measured_cycles.push_back(mj.record.cycles);
      background_cycles.push_back(bj.record.cycles);
    }
    errors += finish(bench, ran);
  }
  if (measured_cycles.size() != 3) {
    printf("    ERROR: not every run completed both jobs\n");
    return errors + 1;
  }
  for (unsigned run = 1; run < 3; run++) {
    if (measured_cycles[run] != measured_cycles[0]) {
      printf("    ERROR: measured job with %s took %u cycles, with %s %u\n", names[run], measured_cycles[run], names[0],
             measured_cycles[0]);
      errors++;
    }
    if (background_cycles[run] != background_cycles[0]) {
      printf("    ERROR: background job beside %s took %u cycles, beside %s %u\n", names[run], background_cycles[run],
             names[0], background_cycles[0]);
      errors++;
    }
  }
  return errors;
}

// STORE ERRORS WHILE OTHER RINGS RUN

// One or two bits of one stored exponent word of the target's context are
// flipped in the macro model once its operands are loaded, while three other
// rings run. A single flip is corrected and counted, and the job completes OK.
// A double flip stays in the store, so both attempts fail and the job
// completes with FAULT_ECC and RETRIED.
unsigned test_store_ecc(const Case& c) {
  Bench bench(options(c));
  HubScope scope(bench);
  bench.reset(8);
  setup_rings(bench, 4, 0);
  bench.enable(true);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 8));
  const unsigned bits = unsigned(c.get("bits", 2));
  const unsigned target_ring = unsigned(c.get("ring", 2));
  const unsigned word = unsigned(c.get("word", 0));
  const uint32_t tag = 0xecc0;

  int target = -1;
  for (unsigned ring = 0; ring < 4; ring++) {
    for (unsigned i = 0; i < 2; i++) {
      JobSpec spec = modexp_spec(rng, s, 1 + (ring + i) % 5, 64 * s);
      bool is_target = ring == target_ring && i == 0;
      int id = bench.add_job(ring, build(bench, placer, spec, is_target ? tag : 0x100 * ring + i),
                             is_target ? "target" : "ring " + std::to_string(ring) + " #" + std::to_string(i));
      if (is_target) target = id;
    }
  }
  if (bits >= 2) {
    bench.jobs()[target].forced_status = ST_FAULT_ECC;
    bench.jobs()[target].expected_flags = 1;
    bench.expect_fault(R_CNT_RETRY);
  }

  int ctx = -1;
  unsigned loads = 0;
  uint64_t flip_cycle = 0;
  const uint64_t mask = bits >= 2 ? 0x3 : 0x1;
  unsigned rings_busy = 0;  // other rings with a job in flight at the flip
  hub.on_event = [&](const Event& e) {
    if (e.kind == EV_JOB && uint32_t(e.arg1) == tag) ctx = e.arg0;
    if (e.kind == EV_LOAD && e.arg0 == ctx && ctx >= 0 && !flip_cycle) {
      if (++loads == load_count(bench.jobs()[target].desc)) {
        flip_store_word(unsigned(ctx), 0, kRegionExp + word, mask, 0);
        flip_cycle = e.cycle;
        for (unsigned ring = 0; ring < 4; ring++) {
          if (ring == target_ring) continue;
          for (const Job& job : bench.jobs()) {
            if (job.ring == ring && job.fetched && !job.completed) {
              rings_busy++;
              break;
            }
          }
        }
      }
    }
  };

  bool ran = run_all(bench);
  report_job(bench.jobs()[target]);
  if (!flip_cycle || !hub.flips_applied) {
    bench.fail("the store flip was never applied");
    return finish(bench, false);
  }
  unsigned ded = 0, other_ded = 0;
  for (const Event& e : hub.events) {
    if (e.kind == EV_DED && e.cycle >= flip_cycle) (e.arg0 == ctx ? ded : other_ded)++;
  }
  printf("    %u bit(s) flipped in context %d exponent word %u at cycle %llu, %u double-error reads of it\n", bits, ctx,
         word, (unsigned long long)flip_cycle, ded);
  if (other_ded) bench.fail("double-bit error reported for another context");
  printf("    %u other rings had a job in flight at the flip\n", rings_busy);
  if (rings_busy != 3) bench.fail("only " + std::to_string(rings_busy) + " other rings had a job in flight at the flip");
  check_result_memory(bench, target);

  Counters counted = read_counters(bench);
  printf("    counters %s\n", counter_text(counted).c_str());
  if (bits >= 2) {
    if (!ded) bench.fail("no double-bit error reported for the flipped word");
    if (!counted.get(R_CNT_ECC_UNC)) bench.fail("CNT_ECC_UNC is 0 after a double-bit error");
    if (counted.get(R_CNT_ECC_COR)) bench.fail("CNT_ECC_COR counts a double-bit error");
    accept_counts(bench, R_CNT_ECC_UNC, counted.get(R_CNT_ECC_UNC));
  } else {
    if (ded) bench.fail("a single flipped bit was reported as a double-bit error");
    if (!counted.get(R_CNT_ECC_COR)) bench.fail("CNT_ECC_COR is 0 after a single-bit error was read");
    if (counted.get(R_CNT_ECC_UNC)) bench.fail("CNT_ECC_UNC counts a single-bit error");
    // A corrected error counts in CNT_ECC_COR alone and sets no FAULT bit.
    const uint32_t int_status = bench.reg_read(R_INT_STATUS);
    if (int_status & kFaultBit) bench.fail("INT_STATUS.FAULT set by a corrected single-bit error, INT_STATUS " + hex(int_status));
    while (bench.expected_count(R_CNT_ECC_COR) < counted.get(R_CNT_ECC_COR)) bench.expect_count(R_CNT_ECC_COR);
  }
  if (bits >= 2) clear_fault_bit(bench);
  return finish_idle(c, bench, ran);
}

// RESIDUE CHECK

// One bit of a processing element's high column sum of stage 3, its output
// word or its row quotient is flipped for one cycle during a MODEXP. The residue check must catch it, no wrong result may be
// written, and the job must complete OK with RETRIED.
unsigned test_residue(const Case& c) {
  Bench bench(options(c));
  HubScope scope(bench);
  bench.reset(8);
  setup_rings(bench, 1, 0);
  bench.enable(true);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 16));
  const int pe = int(c.get("pe", 1));
  const unsigned bit = unsigned(c.get("bit", 5));
  const uint64_t delay = uint64_t(c.get("delay", 5000));
  const std::string reg = c.text("reg", "high");
  const int point = (reg == "word" ? P_PE_WORD : reg == "quotient" ? P_PE_QUOTIENT : P_PE_HIGH3) + pe;
  const uint32_t tag = 0x7e51;

  JobSpec spec = modexp_spec(rng, s, unsigned(c.get("w", 4)), unsigned(c.get("xbits", 128)));
  int id = bench.add_job(0, build(bench, placer, spec, tag), c.name + " target, s=" + std::to_string(s));
  expect_retried_ok(bench, id);
  bench.expect_fault(R_CNT_RESIDUE);
  JobSpec after = modexp_spec(rng, s, spec.window, spec.x_bits);
  bench.add_job(0, build(bench, placer, after, tag + 1), "after the flip");

  int ctx = -1;
  uint64_t arm_from = ~0ull, flip_cycle = 0;
  const long probe = c.get("probe", 0);
  hub.on_event = [&](const Event& e) {
    if (e.kind == EV_JOB && uint32_t(e.arg1) == tag) {
      ctx = e.arg0;
      arm_from = e.cycle + delay;
    }
  };
  hub.arm = [&](unsigned slot_ctx, unsigned slot_free) {
    if ((flip_cycle && !probe) || ctx < 0 || bench.cycle() < arm_from || slot_of(ctx, slot_ctx, slot_free) < 0) return -1;
    return point;
  };
  long probed = 0;
  uint64_t previous_low = 0, previous_high = 0;
  bool previous_valid = false;
  hub.poll = [&](int, uint64_t low_value, uint64_t high_value, uint64_t& low, uint64_t& high) {
    // probe=N prints the point's value in the N cycles from the flip on
    if (probe && flip_cycle && probed++ < probe)
      printf("    cycle %llu value %s %s\n", (unsigned long long)bench.cycle(), hex(high_value).c_str(), hex(low_value).c_str());
    if (flip_cycle) return;
    // Only a value that changed in the last cycle is live, because the stage
    // recomputes the same sum while its element idles.
    bool live = previous_valid && (low_value != previous_low || high_value != previous_high);
    previous_low = low_value;
    previous_high = high_value;
    previous_valid = true;
    if (!live) return;
    if (bit < 64) low = 1ull << bit;
    else high = 1ull << (bit - 64);
    flip_cycle = bench.cycle();
    if (probe) printf("    cycle %llu value %s %s, flipped\n", (unsigned long long)flip_cycle, hex(high_value).c_str(), hex(low_value).c_str());
  };

  bool ran = run_target(bench, id) && run_all(bench);
  report_job(bench.jobs()[id]);
  if (!flip_cycle) {
    bench.fail("the flip was never applied");
    return finish(bench, false);
  }
  std::vector<Event> found = detections(ctx, flip_cycle);
  printf("    bit %u of element %d %s flipped at cycle %llu\n", bit, pe, reg.c_str(), (unsigned long long)flip_cycle);
  for (const Event& e : found) printf("    detection %s on slot %d at cycle %llu\n", det_name(e.arg1), e.arg0, (unsigned long long)e.cycle);
  if (found.empty()) bench.fail("no array detection after the flip");
  else if (found[0].arg1 != DET_RESIDUE)
    bench.fail(std::string("first detection after the flip is ") + det_name(found[0].arg1) + ", not RESIDUE");
  check_result_memory(bench, id);
  Counters counted = read_counters(bench);
  printf("    counters %s\n", counter_text(counted).c_str());
  if (ran) check_idle_scrubbed(bench);
  print_events(c);
  return finish(bench, ran);
}


// FLIPS AIMED AT A PHASE OF ONE JOB

const uint32_t kTargetTag = 0xfa017;

// Jobs of a flip case: a clean MODMUL on ring 0, so that the staging buffer
// has held and dropped a result, then the target on ring 0 and one long MODEXP
// on each of rings 1 to `others`.
struct FlipJobs {
  int target = -1;
  std::vector<int> others;
};

FlipJobs setup_flip_case(const Case& c, Bench& bench) {
  const unsigned others = unsigned(c.get("others", 0));
  bench.reset(8);
  setup_rings(bench, 1 + others, 0);
  if (c.get("allow", -1) >= 0) bench.reg_write(R_WD_ALLOW, uint32_t(c.get("allow", 0)));
  bench.enable(true);
  Placer placer(bench);
  tb::Placer crt_placer(bench, true, kDataBase + 0x100000000ull);
  std::mt19937_64& rng = bench.rng();
  FlipJobs jobs;

  JobSpec warm = modexp_spec(rng, 2, 1, 8);
  warm.opcode = OP_MODMUL;
  warm.b = BigNum::random_below(warm.n, rng);
  bench.add_job(0, build(bench, placer, warm, kTargetTag - 1), "clean MODMUL before");

  Descriptor d;
  if (c.text("job", "modexp") == "crt") {
    KeyRequest request;
    request.p_bits = unsigned(c.get("pbits", 256));
    request.q_bits = unsigned(c.get("qbits", request.p_bits));
    CrtKey key = make_crt_key(rng, request);
    tb::CrtSpec spec = tb::crt_spec(key, BigNum::random_below(key.n, rng), unsigned(c.get("w", 5)),
                                    FLAG_R2N | FLAG_R2P | FLAG_R2Q);
    spec.align = 3;
    spec.result_align = 3;
    d = tb::build_crt(bench, crt_placer, spec);
    d.set(D_TAG, 4, kTargetTag);
    bench.mem().write_bytes(d.ptr(D_PTR_RESULT), std::vector<uint8_t>(8ull * d.n_words(), kResultFill));
  } else if (c.text("job", "modexp") == "foldmul") {
    // FOLD MODMUL: one plain product, one FOLD and a FINSUB
    const unsigned s = unsigned(c.get("s", 2));
    JobSpec spec = modexp_spec(rng, s, 1, 8);
    spec.opcode = OP_MODMUL;
    spec.flags = FLAG_FOLD;
    spec.r2n = false;
    const uint64_t fold_c = (rng() & 0x7fffffffull) | 1;
    spec.n = BigNum::sub(BigNum::power_of_two(64 * s), BigNum(fold_c));
    spec.a = BigNum::random_below(spec.n, rng);
    spec.b = BigNum::random_below(spec.n, rng);
    d = build(bench, placer, spec, kTargetTag);
  } else if (c.text("job", "modexp") == "modmul") {
    JobSpec spec = modexp_spec(rng, unsigned(c.get("s", 1)), 1, 8);
    spec.opcode = OP_MODMUL;
    spec.b = BigNum::random_below(spec.n, rng);
    d = build(bench, placer, spec, kTargetTag);
  } else {
    JobSpec spec = modexp_spec(rng, unsigned(c.get("s", 8)), unsigned(c.get("w", 5)), unsigned(c.get("xbits", 64)));
    spec.r2n = c.get("r2n", 1) != 0;
    d = build(bench, placer, spec, kTargetTag);
  }
  jobs.target = bench.add_job(0, d, c.name + " target");

  // With read= every operand read burst of the target answers that many
  // cycles after its AR, descriptors after desc= and writes after write=.
  if (c.get("read", 0) && d.opcode() != OP_CRT) {
    const uint64_t desc = uint64_t(c.get("desc", 30));
    bench.mem().latency = unsigned(desc);
    bench.mem().write_latency = int(c.get("write", 100));
    bench.mem().add_read_delay({d.ptr(D_PTR_N) & ~4095ull, kDataBase + 0x100000000ull, uint64_t(c.get("read", 0)) - desc});
  }

  for (unsigned ring = 1; ring <= others; ring++) {
    JobSpec spec = modexp_spec(rng, unsigned(c.get("other_s", 8)), 4, unsigned(c.get("other_xbits", 512)));
    jobs.others.push_back(bench.add_job(ring, build(bench, placer, spec, 0x3000 + ring), "ring " + std::to_string(ring)));
  }
  return jobs;
}

// A chain of the target's context on one slot, in cycles from the job's
// hand-off
struct Chain {
  unsigned slot;
  uint64_t start, end;
};

// Chains of the target context, from the slot_free events of a run
std::vector<Chain> target_chains(int ctx, uint64_t handoff) {
  std::vector<Chain> chains;
  int open[2] = {-1, -1};
  unsigned free_bits = 3, ctx_bits = 0;
  for (const Event& e : hub.events) {
    if (e.kind != EV_SLOT_FREE || e.cycle < handoff) continue;
    for (unsigned slot = 0; slot < 2; slot++) {
      const bool was = (free_bits >> slot) & 1, now = (unsigned(e.arg0) >> slot) & 1;
      const int owner_now = int((unsigned(e.arg1) >> (2 * slot)) & 3), owner_before = int((ctx_bits >> (2 * slot)) & 3);
      if (was && !now) {
        open[slot] = int(chains.size());
        chains.push_back({slot, e.cycle - handoff, 0});
        if (owner_now != ctx) chains.back().end = ~0ull;  // another context, dropped below
      }
      if (!was && now && open[slot] >= 0) {
        Chain& chain = chains[open[slot]];
        chain.end = (chain.end == ~0ull && owner_before != ctx) ? ~0ull : e.cycle - handoff;
        open[slot] = -1;
      }
    }
    free_bits = unsigned(e.arg0);
    ctx_bits = unsigned(e.arg1);
  }
  std::vector<Chain> own;
  for (const Chain& chain : chains) {
    if (chain.end != ~0ull && chain.end > chain.start) own.push_back(chain);
  }
  return own;
}

// Cycle from the hand-off at which a phase of the target is under way. The
// exponentiation is the longest chain, the table its first 2^w − 1 (CRT) or
// 2^w (MODEXP) products, Garner's Montgomery product the third chain from the
// end and the verification the last chain. verify_end aims `back` cycles before
// the verification chain's slot_free.
bool phase_offset(const std::string& phase, const std::vector<Chain>& chains, const Descriptor& d, uint64_t* offset,
                  std::string* why, uint64_t back = 0) {
  if (chains.empty()) {
    *why = "the clean run shows no chain of the target";
    return false;
  }
  size_t longest = 0;
  for (size_t i = 1; i < chains.size(); i++) {
    if (chains[i].end - chains[i].start > chains[longest].end - chains[longest].start) longest = i;
  }
  const bool crt = d.opcode() == OP_CRT;
  const uint64_t w = d.window();
  double products = crt ? double((1u << w) - 1 + ((64 * std::max(d.p_words(), d.q_words()) + w - 1) / w - 1) * (w + 1) + 1)
                        : double(schedule_products(d));
  double table = crt ? double((1u << w) - 1) : double(1u << w);
  const Chain* chain = &chains[longest];
  double fraction = 0.5;
  if (phase == "table") fraction = 0.5 * table / products;
  else if (phase == "exp") fraction = 0.7;
  else if (phase == "garner" || phase == "verify" || phase == "verify_end" || phase == "horner") {
    if (!crt || chains.size() < 5) {
      *why = "phase " + phase + " needs a CRT job with at least five chains";
      return false;
    }
    chain = phase == "verify" || phase == "verify_end" ? &chains.back() : phase == "garner" ? &chains[chains.size() - 3] : &chains[0];
  } else {
    *why = "unknown phase " + phase;
    return false;
  }
  *offset = chain->start + uint64_t(fraction * double(chain->end - chain->start));
  if (phase == "verify_end") *offset = chain->end > back ? chain->end - back : chain->start;
  printf("    phase %s: chain on slot %u from %llu to %llu after the hand-off, aim at %llu\n", phase.c_str(), chain->slot,
         (unsigned long long)chain->start, (unsigned long long)chain->end, (unsigned long long)*offset);
  return true;
}

// A clean run of the same jobs gives the target's chains.
bool clean_run(const Case& c, std::vector<Chain>* chains, uint64_t* handoff, uint64_t* release = nullptr) {
  Bench bench(options(c));
  HubScope scope(bench);
  FlipJobs jobs = setup_flip_case(c, bench);
  int ctx = -1;
  hub.on_event = [&](const Event& e) {
    if (e.kind == EV_JOB && uint32_t(e.arg1) == kTargetTag) {
      ctx = e.arg0;
      *handoff = e.cycle;
    }
  };
  const bool ran = run_target(bench, jobs.target);
  const Job& job = bench.jobs()[jobs.target];
  if (!ran || bench.error_count() || ctx < 0 || job.record.status != ST_OK) {
    printf("    clean run failed\n");
    return false;
  }
  *chains = target_chains(ctx, *handoff);
  if (release) *release = job.result_aw_cycle - *handoff;
  printf("    clean run: hand-off at %llu, %zu chains, completion after %u cycles\n", (unsigned long long)*handoff,
         chains->size(), job.record.cycles);
  for (const Chain& chain : *chains)
    printf("      chain on slot %u from %llu to %llu\n", chain.slot, (unsigned long long)chain.start,
           (unsigned long long)chain.end);
  return true;
}

uint32_t counter_address(const std::string& name) {
  if (name == "residue") return R_CNT_RESIDUE;
  if (name == "range") return R_CNT_RANGE;
  if (name == "verify") return R_CNT_VERIFY;
  if (name == "ecc") return R_CNT_ECC_UNC;
  if (name == "wdog") return uint32_t(R_CNT_WDOG);
  return 0;
}

int det_code(const std::string& name) {
  if (name == "residue") return DET_RESIDUE;
  if (name == "range") return DET_RANGE;
  if (name == "length") return DET_LENGTH;
  return -1;
}

int status_code(const std::string& name) {
  for (int status = 0; status <= ST_ABORTED; status++) {
    if (name == status_name(unsigned(status))) return status;
  }
  return -1;
}

// Checks the end of a flip case: the target's status and flags are checked by
// the bench. Every failed attempt counts once, in the named counter only, and
// each retried completion once in CNT_RETRY.
void check_attempt_counts(Bench& bench, const Counters& before, const std::string& counter_name,
                          unsigned corrected = 0) {
  Counters after = read_counters(bench);
  printf("    counters %s\n", counter_text(after).c_str());
  unsigned failed = 0, retried = 0;
  for (const Job& job : bench.jobs()) {
    if (!job.completed) continue;
    retried += job.record.flags & 1;
    failed += (job.record.flags & 1) + (job.record.status >= ST_FAULT_RESIDUE && job.record.status <= ST_FAULT_WATCHDOG);
  }
  const uint32_t named = counter_address(counter_name);
  const uint32_t detection_counters[] = {R_CNT_RESIDUE, R_CNT_RANGE, R_CNT_VERIFY, R_CNT_ECC_UNC, uint32_t(R_CNT_WDOG)};
  // counter=any takes one count per failed attempt in any one of the array,
  // verification and watchdog counters
  unsigned any_delta = 0;
  for (uint32_t addr : detection_counters) {
    const uint32_t delta = after.get(addr) - before.get(addr);
    if (counter_name == "any" && addr != R_CNT_ECC_UNC) {
      any_delta += delta;
    } else if (addr == named && addr == R_CNT_ECC_UNC) {
      // double-bit errors count store reads, at least one per failed attempt
      if (delta < failed) bench.fail("CNT_ECC_UNC rose by " + std::to_string(delta) + " for " + std::to_string(failed) + " failed attempts");
    } else if (addr == named) {
      if (delta != failed)
        bench.fail("counter at " + hex(addr) + " rose by " + std::to_string(delta) + " for " + std::to_string(failed) + " failed attempts");
    } else if (delta) {
      bench.fail("counter at " + hex(addr) + " rose by " + std::to_string(delta) + ", expected no count there");
    }
    if (delta) accept_counts(bench, addr, bench.expected_count(addr) + delta);
  }
  if (counter_name == "any" && any_delta != failed)
    bench.fail("detection counters rose by " + std::to_string(any_delta) + " for " + std::to_string(failed) + " failed attempts");
  const uint32_t retry_delta = after.get(R_CNT_RETRY) - before.get(R_CNT_RETRY);
  if (retry_delta != retried)
    bench.fail("CNT_RETRY rose by " + std::to_string(retry_delta) + " for " + std::to_string(retried) + " retried completions");
  accept_counts(bench, R_CNT_RETRY, before.get(R_CNT_RETRY) + retried);
  const uint32_t corrected_delta = after.get(R_CNT_ECC_COR) - before.get(R_CNT_ECC_COR);
  if (corrected_delta != corrected)
    bench.fail("CNT_ECC_COR rose by " + std::to_string(corrected_delta) + ", expected " + std::to_string(corrected));
  while (bench.expected_count(R_CNT_ECC_COR) < after.get(R_CNT_ECC_COR)) bench.expect_count(R_CNT_ECC_COR);
}

// Cycle from the hand-off at which the case's flip is armed: the phase's aim
// when the case names one, `fallback` cycles otherwise
bool case_offset(const Case& c, Bench& bench, const std::vector<Chain>& chains, const Descriptor& d, uint64_t fallback,
                 uint64_t* offset) {
  *offset = fallback;
  const std::string phase = c.text("phase", "");
  if (phase.empty()) return true;
  std::string why;
  if (phase_offset(phase, chains, d, offset, &why, uint64_t(c.get("back", 0)))) return true;
  bench.fail(why);
  return false;
}

// End of an aimed case: no result unless OK, the counts of every attempt, and
// nothing left in the store or the buffers once idle
unsigned finish_aimed(const Case& c, Bench& bench, int id, const Counters& before, const std::string& counter_name,
                      bool ran) {
  check_result_memory(bench, id);
  // cor= gives the staged words corrected on the way out
  check_attempt_counts(bench, before, counter_name, unsigned(c.get("cor", 0)));
  return finish_idle(c, bench, ran);
}

// Jobs beside the flip. With others_retried=never a detection of the target's
// own chain must leave them alone, so each completes OK without RETRIED, and
// one of them must have held the other array slot at the flip. With
// others_retried=slot a detection that stops both slots (the wrap FIFO check)
// must retry exactly the jobs whose context held a slot at the flip.
void check_others(const Case& c, Bench& bench, const FlipJobs& jobs, int ctx, uint64_t flip_cycle, unsigned slot_ctx,
                  unsigned slot_free) {
  const std::string rule = c.text("others_retried", "either");
  if (rule == "either" || jobs.others.empty()) return;
  int beside = -1;
  for (unsigned slot = 0; slot < 2; slot++) {
    const int owner = int((slot_ctx >> (2 * slot)) & 3);
    if (!((slot_free >> slot) & 1) && owner != ctx) beside = owner;
  }
  printf("    at the flip: slot_free %u, slot contexts %u %u, target context %d\n", slot_free, slot_ctx & 3,
         (slot_ctx >> 2) & 3, ctx);
  if (rule == "never" && beside < 0) bench.fail("no other context held the other array slot at the flip");
  for (int other : jobs.others) {
    const Job& job = bench.jobs()[other];
    if (!job.completed) continue;
    auto found = hub.tag_ctx.find(job.desc.tag());
    const int other_ctx = found == hub.tag_ctx.end() ? -1 : found->second;
    const bool held_slot = other_ctx >= 0 && slot_of(other_ctx, slot_ctx, slot_free) >= 0 &&
                           job.fetch_cycle <= flip_cycle && job.cpl_aw_cycle >= flip_cycle;
    const bool want_retried = rule == "slot" && held_slot;
    if (job.record.status != ST_OK)
      bench.fail(job.label + ": completion " + status_name(job.record.status) + " beside the flip, expected OK");
    if (bool(job.record.flags & 1) != want_retried)
      bench.fail(job.label + (want_retried ? ": not RETRIED, though its context held a slot at the flip"
                                           : ": RETRIED by a detection of another context's chain"));
  }
}

// One register of the array is flipped on the first cycle, from the aim on,
// that meets the case's condition, in each of `attempts` attempts of the
// target. The aim is `delay` cycles after the hand-off, or a phase found by a
// clean run of the same jobs. With one attempt the job must complete OK with
// RETRIED, and with two with the case's status and RETRIED and no result. The
// first array detection after the flip must carry the case's code, every
// failed attempt counts once in the named counter, and every context, slot
// buffer, the ALU working buffer and the staging buffer read zero when idle.
// skip=K flips on the (K + 1)th cycle that meets the condition instead of the
// first, and others_retried sets the rule for the jobs beside the target.
unsigned test_flip(const Case& c) {
  const std::string phase = c.text("phase", "");
  std::vector<Chain> chains;
  uint64_t clean_handoff = 0;
  uint64_t clean_release = 0;
  if (!phase.empty() && !clean_run(c, &chains, &clean_handoff, &clean_release)) return 1;

  Bench bench(options(c));
  HubScope scope(bench);
  FlipJobs jobs = setup_flip_case(c, bench);
  const int id = jobs.target;
  const Descriptor desc = bench.jobs()[id].desc;

  const int base_point = int(c.get("point", P_PE_WORD + 1));
  const bool per_slot = c.get("per_slot", 0);
  const std::string when = c.text("when", "live");
  const uint64_t trigger = uint64_t(c.get("value", 1));
  const uint64_t mask = uint64_t(c.get("mask", 1)) << unsigned(c.get("shift", 0));
  const unsigned count = unsigned(c.get("count", 1));
  const unsigned attempts = unsigned(c.get("attempts", 1));
  const uint64_t delay = uint64_t(c.get("delay", 2000));
  const bool hold_asserts = c.get("asserts_off", 0);
  const std::string want_det = c.text("det", "any");
  const std::string counter_name = c.text("counter", "residue");
  const unsigned skip = unsigned(c.get("skip", 0));
  const int want_status = status_code(c.text("status", "OK"));
  if (want_status < 0) {
    bench.fail("unknown status " + c.text("status", "OK"));
    return finish(bench, false);
  }

  uint64_t offset = 0;
  if (!case_offset(c, bench, chains, desc, delay, &offset)) return finish(bench, false);
  bench.jobs()[id].expected_flags = 1;
  bench.expect_fault(R_CNT_RETRY);
  if (attempts >= 2) bench.jobs()[id].forced_status = want_status;
  // A job beside the flip may be caught too, and then completes RETRIED,
  // unless the case names the rule (others_retried=never or slot).
  for (int other : jobs.others) bench.jobs()[other].flags_either = true;

  int ctx = -1;
  uint64_t handoff = 0, arm_from = ~0ull;
  unsigned attempt = 0, flipped = 0, hits = 0;
  std::vector<uint64_t> flip_cycles;
  unsigned flip_slot_ctx = 0, flip_slot_free = 3;  // slot owners at the first flip
  bool asserts_held = false;
  hub.on_event = [&](const Event& e) {
    if (e.kind == EV_JOB && uint32_t(e.arg1) == kTargetTag) {
      ctx = e.arg0;
      handoff = e.cycle;
      arm_from = e.cycle + offset;
    }
    if ((e.kind == EV_DET || e.kind == EV_STOP) && asserts_held) {
      Verilated::lastContextp()->assertOn(true);
      asserts_held = false;
    }
    // The next attempt gets its flip as far into it as the first one got.
    if (e.kind == EV_STOP && e.arg0 == ctx && attempt < attempts && flipped == count && !flip_cycles.empty() &&
        e.cycle > flip_cycles.back()) {
      flipped = 0;
      hits = 0;
      arm_from = e.cycle + offset;
    }
  };
  hub.arm = [&](unsigned slot_ctx, unsigned slot_free) {
    if (ctx < 0 || bench.cycle() < arm_from || attempt > attempts || (flipped == count && attempt == attempts)) return -1;
    if (flipped == count) return -1;
    if (base_point == P_ALU_SUM) return base_point;
    const int slot = slot_of(ctx, slot_ctx, slot_free);
    if (slot < 0) return -1;
    return per_slot ? base_point + slot : base_point;
  };
  uint64_t previous_low = 0, previous_high = 0, buffer_word = 0;
  bool previous_valid = false;
  hub.poll = [&](int point, uint64_t value, uint64_t high_value, uint64_t& low, uint64_t& high) {
    const bool changed = previous_valid && (value != previous_low || high_value != previous_high);
    const uint64_t before = previous_low;
    const bool had_before = previous_valid;
    previous_low = value;
    previous_high = high_value;
    previous_valid = true;
    bool hit = false;
    const int slot = per_slot ? point - base_point : slot_of(ctx, hub.slot_ctx, unsigned(hub.slot_free));
    if (when == "any") hit = true;
    else if (when == "live") hit = changed;
    else if (when == "top") hit = had_before && before >= (1ull << 32) && value <= trigger;
    else if (when == "zero") hit = had_before && before >= (1ull << 32) && value == 0;
    else if (when == "equal") hit = value == trigger && (!had_before || before != trigger);
    else if (when == "beat") hit = (value & 1) && int((value >> 1) & 1) == slot;
    else if (when == "set") hit = value & 1;
    else if (when == "after") hit = had_before && (before & 1) && !(value & 1);
    else if (when == "write") hit = value & 1;
    else if (when == "alu") hit = (value & 1) && ((value >> 8) & 0xff) == trigger && int((value >> 16) & 0xff) == ctx;
    if (!hit) return;
    // skip=K lets the first K cycles that meet the condition pass
    if (!flipped && hits++ < skip) return;
    if (when == "write") {
      // Three words ahead of the writer's first read, in both rows, since
      // either can hold the product being written.
      if (!flipped) buffer_word = (high_value + 3) % 128;
      high = buffer_word + 128 * (flipped % 2);
      low = mask;
    } else {
      low = mask;
    }
    if (!flipped) {
      attempt++;
      if (flip_cycles.empty()) {
        flip_slot_ctx = hub.slot_ctx;
        flip_slot_free = unsigned(hub.slot_free);
      }
      flip_cycles.push_back(bench.cycle());
      printf("    attempt %u: flip of point %d (value %s) at cycle %llu, %llu after the hand-off\n", attempt, point,
             hex(value).c_str(), (unsigned long long)bench.cycle(), (unsigned long long)(bench.cycle() - handoff));
      if (hold_asserts) {
        // A bound checker that keeps its own copy of the flipped state would
        // report the flip itself, so assertions wait for the detection.
        Verilated::lastContextp()->assertOn(false);
        asserts_held = true;
      }
    }
    flipped++;
  };

  Counters before = read_counters(bench);
  bool ran = run_target(bench, id) && run_all(bench);
  if (asserts_held) {
    Verilated::lastContextp()->assertOn(true);
    bench.fail("assertions were still held off at the end, because no detection followed the flip");
  }
  report_job(bench.jobs()[id]);
  for (int other : jobs.others) report_job(bench.jobs()[other]);
  if (!phase.empty() && handoff != clean_handoff)
    bench.fail("hand-off at cycle " + std::to_string(handoff) + ", in the clean run at " + std::to_string(clean_handoff) +
               ", so the aim is not where the phase was");
  if (attempt < attempts) {
    bench.fail("only " + std::to_string(attempt) + " of " + std::to_string(attempts) + " attempts got their flip");
    print_events(c);
    return finish(bench, false);
  }
  std::vector<Event> found = detections(ctx, flip_cycles.front());
  for (const Event& e : found) printf("    detection %s on slot %d at cycle %llu\n", det_name(e.arg1), e.arg0, (unsigned long long)e.cycle);
  // verify_end wants the detection within `within` cycles of the clean run's
  // release (its first result AW)
  if (phase == "verify_end" && !found.empty()) {
    const uint64_t at = found[0].cycle - handoff, within = uint64_t(c.get("within", 600));
    printf("    detection %llu cycles after the hand-off, clean release at %llu\n", (unsigned long long)at,
           (unsigned long long)clean_release);
    if (at >= clean_release || at + within < clean_release)
      bench.fail("the detection is not within " + std::to_string(within) + " cycles before the clean run's release");
  }
  std::vector<Event> alu_found;
  for (const Event& e : hub.events) {
    if (e.kind == EV_ALU_DET && e.arg0 == ctx && e.cycle >= flip_cycles.front()) alu_found.push_back(e);
  }
  for (const Event& e : alu_found)
    printf("    ALU detection %s at cycle %llu\n", e.arg1 ? "RANGE" : "RESIDUE", (unsigned long long)e.cycle);
  if (want_det == "alu" || want_det == "alu_range") {
    // det=alu wants the ALU's residue check, det=alu_range its range check
    // alone, once per attempt, and no array detection
    const bool want_range = want_det == "alu_range";
    if (alu_found.size() != attempts)
      bench.fail(std::to_string(alu_found.size()) + " ALU detections after the flip for " + std::to_string(attempts) +
                 " flipped attempts");
    for (const Event& e : alu_found) {
      if (bool(e.arg1) != want_range)
        bench.fail(std::string("the ALU detection at cycle ") + std::to_string(e.cycle) + " is the " +
                   (e.arg1 ? "range" : "residue") + " check, not the " + (want_range ? "range" : "residue") + " check");
    }
    if (!found.empty()) bench.fail(std::string("array detection ") + det_name(found[0].arg1) + " after an ALU flip");
  } else if (want_det == "none") {
    if (!found.empty()) bench.fail(std::string("array detection ") + det_name(found[0].arg1) + " where none was expected");
  } else if (found.empty() && want_det != "any") {
    bench.fail("no array detection after the flip");
  } else if (want_det != "any" && found[0].arg1 != det_code(want_det)) {
    bench.fail(std::string("first detection after the flip is ") + det_name(found[0].arg1) + ", not " + want_det);
  }
  check_others(c, bench, jobs, ctx, flip_cycles.front(), flip_slot_ctx, flip_slot_free);
  return finish_aimed(c, bench, id, before, counter_name, ran);
}

// A double-bit store error in a chosen word of the target's context, made at a
// phase found by a clean run, or once the loads have ended. The word stays
// wrong, so both attempts fail and the job completes with FAULT_ECC and
// RETRIED, with no result and a scrubbed context.
unsigned test_store_phase(const Case& c) {
  const std::string phase = c.text("phase", "");
  std::vector<Chain> chains;
  uint64_t clean_handoff = 0;
  if (!phase.empty() && !clean_run(c, &chains, &clean_handoff)) return 1;

  Bench bench(options(c));
  HubScope scope(bench);
  FlipJobs jobs = setup_flip_case(c, bench);
  const int id = jobs.target;
  const Descriptor desc = bench.jobs()[id].desc;
  const unsigned half = unsigned(c.get("half", 0));
  const unsigned word = unsigned(c.get("word", 0x600));
  uint64_t offset = 0;
  if (!case_offset(c, bench, chains, desc, 0, &offset)) return finish(bench, false);
  // A word that the retry writes again gives OK with RETRIED instead.
  if (c.text("expect", "fault") == "fault") bench.jobs()[id].forced_status = ST_FAULT_ECC;
  bench.jobs()[id].expected_flags = 1;
  bench.expect_fault(R_CNT_RETRY);
  for (int other : jobs.others) bench.jobs()[other].flags_either = true;

  int ctx = -1;
  uint64_t handoff = 0, flip_cycle = 0;
  unsigned loads = 0, loads_expected = load_count(desc);
  if (desc.opcode() == OP_CRT) {
    loads_expected = 8;
    for (uint8_t flag : {FLAG_R2N, FLAG_R2P, FLAG_R2Q}) loads_expected += (desc.flags() & flag) != 0;
  }
  hub.on_event = [&](const Event& e) {
    if (e.kind == EV_JOB && uint32_t(e.arg1) == kTargetTag) {
      ctx = e.arg0;
      handoff = e.cycle;
    }
    // without a phase, right after the target's last load
    if (phase.empty() && e.kind == EV_LOAD && e.arg0 == ctx && !flip_cycle && ++loads == loads_expected) {
      flip_store_word(unsigned(ctx), half, word, 0x3, 0);
      flip_cycle = e.cycle;
    }
  };
  Counters before = read_counters(bench);
  bool ran = bench.run_until([&] { return ctx >= 0; }, 100000);
  if (ran && !phase.empty()) {
    ran = bench.run_until([&] { return bench.cycle() >= handoff + offset; }, offset + 10);
    flip_store_word(unsigned(ctx), half, word, 0x3, 0);
    flip_cycle = bench.cycle();
  }
  ran = ran && run_target(bench, id) && run_all(bench);
  report_job(bench.jobs()[id]);
  if (!flip_cycle || !hub.flips_applied) {
    bench.fail("the store flip was never applied");
    return finish(bench, false);
  }
  printf("    two bits of context %d bank %u word %s flipped at cycle %llu, %llu after the hand-off\n", ctx, half,
         hex(word).c_str(), (unsigned long long)flip_cycle, (unsigned long long)(flip_cycle - handoff));
  unsigned ded = 0, other_ded = 0;
  for (const Event& e : hub.events) {
    if (e.kind == EV_DED && e.cycle >= flip_cycle) (e.arg0 == ctx ? ded : other_ded)++;
  }
  if (!ded) bench.fail("no double-bit error reported for the flipped word");
  if (other_ded) bench.fail("double-bit error reported for another context");
  if (!phase.empty() && handoff != clean_handoff)
    bench.fail("hand-off at cycle " + std::to_string(handoff) + ", in the clean run at " + std::to_string(clean_handoff));
  return finish_aimed(c, bench, id, before, "ecc", ran);
}

// AFTER RELEASE

// The target's result crosses a 4 KB boundary, so it is written in two bursts.
// Once its first result AW is out, the W channel (or, with stall=completion,
// the AW channel once the result's responses are in) stops for three watchdog
// bounds with WD_ALLOW at 0. A detection after release is not acted on, so the
// job completes with the model's status and result, without RETRIED. With
// slverr=1 the second burst answers SLVERR and the job ends BUS_ERROR after
// every issued beat.
unsigned test_after_release(const Case& c) {
  Bench bench(options(c));
  HubScope scope(bench);
  bench.reset(8);
  setup_rings(bench, 1, 0);
  bench.reg_write(R_WD_ALLOW, 0);
  bench.enable(true);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 2));
  const std::string stall_at = c.text("stall", "result");

  JobSpec spec = modexp_spec(rng, s, unsigned(c.get("w", 2)), unsigned(c.get("xbits", 16)));
  Descriptor d = build(bench, placer, spec, kTargetTag);
  const uint64_t length = 8ull * s;
  const uint64_t result = kDataBase + 0x7fff000ull - length / 2;  // crosses the boundary at 0x...7fff000
  bench.mem().write_bytes(result, std::vector<uint8_t>(length, kResultFill));
  d.set(D_PTR_RESULT, 8, result);
  if (c.get("slverr", 0)) bench.mem().add_error({result + length - 1, result + length, RESP_SLVERR, false, true});
  const int id = bench.add_job(0, d, c.name + " target");
  JobSpec next = modexp_spec(rng, s, spec.window, spec.x_bits);
  const int after = bench.add_job(0, build(bench, placer, next, kTargetTag + 1), "after the stall");

  const uint64_t stall = 3 * watchdog_bound(d) + 5000;
  Counters before = read_counters(bench);
  bool ran = bench.run_until(
      [&] {
        const Job& job = bench.jobs()[id];
        return stall_at == "completion" ? job.result_started && !job.result_bursts_open : job.result_started;
      },
      2 * watchdog_bound(d) + 100000);
  if (!ran) {
    bench.fail(stall_at == "completion" ? "the result write never ended" : "no result AW from the target");
    return finish(bench, false);
  }
  Backpressure stopped = BenchOptions().bp;
  (stall_at == "completion" ? stopped.aw_ready : stopped.w_ready) = 0.0;
  bench.mem().set_backpressure(stopped);
  const uint64_t stall_start = bench.cycle();
  bench.run_until([] { return false; }, stall);
  bench.mem().set_backpressure(BenchOptions().bp);
  printf("    %s channel held from cycle %llu for %llu cycles (watchdog bound %llu)\n",
         stall_at == "completion" ? "AW" : "W", (unsigned long long)stall_start, (unsigned long long)stall,
         (unsigned long long)watchdog_bound(d));
  ran = run_target(bench, id) && run_all(bench);
  report_job(bench.jobs()[id]);
  report_job(bench.jobs()[after]);

  Counters counted = read_counters(bench);
  printf("    counters %s\n", counter_text(counted).c_str());
  for (uint32_t addr = R_CNT_FIRST; addr <= R_CNT_LAST; addr += 4) {
    const uint32_t delta = counted.get(addr) - before.get(addr);
    if (addr == uint32_t(R_CNT_WDOG)) {
      // An expiry after release may be counted, and then it sets FAULT.
      if (delta > 1) bench.fail("CNT_WDOG rose by " + std::to_string(delta) + " during one stall");
      if (delta) {
        printf("    the expiry after release was counted\n");
        accept_counts(bench, addr, bench.expected_count(addr) + delta);
      }
    } else if (delta) {
      bench.fail("counter at " + hex(addr) + " rose by " + std::to_string(delta) + " after release");
    }
  }
  return finish_idle(c, bench, ran);
}

// DETECTIONS MEETING RING COMMANDS

// A residue detection of a MODEXP on ring 0 meets CMD.ABORT or CMD.RESET of
// ring 0 or of ring 1, which runs a MODEXP in another context. The command is
// written `lag` cycles after the flip (at=flip) or after the detection
// (at=det). On ring 0 the job ends ABORTED (or without a completion), RETRIED
// or not, since the interface leaves free which of the two the fault manager
// takes first. A count in CNT_RETRY needs the detection's count, and the two
// must agree with the completion's flag. On ring 1 the detection is that of
// another context, so the target completes OK with RETRIED, with one count in
// CNT_RESIDUE and one in CNT_RETRY, and ring 1's job ends by its command alone.
// Ring 1's job waits for a held operand read meanwhile. drain=1 requires the
// command to land while the target is stopped, and order=abort_first tests
// the plan review's reading for that meeting, which the interface leaves
// open: the command outranks the retry.
unsigned test_meet_command(const Case& c) {
  Bench bench(options(c));
  HubScope scope(bench);
  bench.reset(8);
  setup_rings(bench, 2, 0);
  bench.enable(true);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 16));
  const int pe = int(c.get("pe", 1));
  const unsigned bit = unsigned(c.get("bit", 20));
  const uint64_t delay = uint64_t(c.get("delay", 5000));
  const uint64_t lag = uint64_t(c.get("lag", 0));
  const std::string at = c.text("at", "det");
  const std::string command = c.text("cmd", "abort");
  const unsigned command_ring = unsigned(c.get("ring", 0));
  const bool in_drain = c.get("drain", 0);
  const bool abort_first = c.text("order", "free") == "abort_first";
  const uint32_t tag = 0xa507;

  JobSpec spec = modexp_spec(rng, s, unsigned(c.get("w", 4)), unsigned(c.get("xbits", 128)));
  const int id = bench.add_job(0, build(bench, placer, spec, tag), c.name + " target, s=" + std::to_string(s));
  // Ring 1's exponent read is held, so that its job is in flight but off the
  // array, and every flip lands in a row of the target.
  JobSpec beside_spec = modexp_spec(rng, unsigned(c.get("other_s", 8)), 4, unsigned(c.get("other_xbits", 2048)));
  const Descriptor beside_desc = build(bench, placer, beside_spec, tag + 1);
  const int beside = bench.add_job(1, beside_desc, "ring 1 beside");
  const uint64_t beside_x = beside_desc.ptr(D_PTR_X);
  bench.mem().add_read_delay({beside_x, beside_x + (beside_spec.x_bits + 7) / 8, uint64_t(c.get("hold", 60000)), 1u});
  if (command_ring == 1) expect_retried_ok(bench, id);
  else bench.jobs()[id].flags_either = c.text("order", "free") != "abort_first";

  int ctx = -1;
  uint64_t arm_from = ~0ull, flip_cycle = 0, det_cycle = 0;
  hub.on_event = [&](const Event& e) {
    if (e.kind == EV_JOB && uint32_t(e.arg1) == tag) {
      ctx = e.arg0;
      arm_from = e.cycle + delay;
    }
    if (e.kind == EV_DET && e.arg2 == ctx && flip_cycle && !det_cycle) det_cycle = e.cycle;
  };
  hub.arm = [&](unsigned slot_ctx, unsigned slot_free) {
    if (flip_cycle || ctx < 0 || bench.cycle() < arm_from || slot_of(ctx, slot_ctx, slot_free) < 0) return -1;
    return P_PE_WORD + pe;
  };
  uint64_t previous = 0;
  bool previous_valid = false;
  hub.poll = [&](int, uint64_t value, uint64_t, uint64_t& low, uint64_t&) {
    const bool live = previous_valid && value != previous;
    previous = value;
    previous_valid = true;
    if (flip_cycle || !live) return;
    low = 1ull << bit;
    flip_cycle = bench.cycle();
  };

  Counters before = read_counters(bench);
  const uint64_t limit = 2 * watchdog_bound(bench.jobs()[id].desc) + 100000;
  bool ran = bench.run_until([&] { return at == "flip" ? flip_cycle != 0 : det_cycle != 0; }, limit);
  if (!ran) {
    bench.fail(at == "flip" ? "the flip was never applied" : "no detection of the target's chain after the flip");
    print_events(c);
    return finish(bench, false);
  }
  if (bench.jobs()[beside].completed || !bench.jobs()[beside].fetched)
    bench.fail("ring 1's job was not in flight at the flip, so the case does not meet it");
  bench.run_until([] { return false; }, lag);
  const uint64_t command_cycle = bench.cycle();
  if (command == "reset") bench.reset_ring(command_ring);
  else bench.abort_ring(command_ring);
  // drain=1 wants the command to land while fm_stop of the target is high
  const bool stopped_at_command = ctx >= 0 && hub.last_stop[ctx] + 1 >= bench.cycle() && hub.last_stop[ctx] >= det_cycle;
  if (in_drain && !stopped_at_command)
    bench.fail("fm_stop of the target was not high when the command's write ended at cycle " + std::to_string(bench.cycle()));
  printf("    flip at cycle %llu, %s, CMD.%s of ring %u written from cycle %llu\n", (unsigned long long)flip_cycle,
         det_cycle ? ("detection at cycle " + std::to_string(det_cycle)).c_str() : "no detection yet",
         command == "reset" ? "RESET" : "ABORT", command_ring, (unsigned long long)command_cycle);

  const int commanded = command_ring == 0 ? id : beside;
  if (command == "reset") ran = bench.wait_reset_done(command_ring, limit);
  else ran = bench.run_until([&] { return bench.jobs()[commanded].completed; }, limit);
  if (!ran) bench.fail(bench.jobs()[commanded].label + ": not ended after the command");
  const uint64_t ended = bench.cycle();
  ran = ran && run_all(bench);
  report_job(bench.jobs()[id]);
  report_job(bench.jobs()[beside]);
  if (!det_cycle) {
    for (const Event& e : detections(ctx, flip_cycle)) {
      det_cycle = e.cycle;
      break;
    }
  }
  if (det_cycle) printf("    first detection of the target after the flip at cycle %llu\n", (unsigned long long)det_cycle);
  else printf("    no detection of the target after the flip\n");
  check_result_memory(bench, id);
  check_result_memory(bench, beside);

  Counters after = read_counters(bench);
  printf("    counters %s\n", counter_text(after).c_str());
  const uint32_t residue = after.get(R_CNT_RESIDUE) - before.get(R_CNT_RESIDUE);
  const uint32_t retry = after.get(R_CNT_RETRY) - before.get(R_CNT_RETRY);
  for (uint32_t addr = R_CNT_FIRST; addr <= R_CNT_LAST; addr += 4) {
    if (addr != R_CNT_RESIDUE && addr != uint32_t(R_CNT_RETRY) && after.get(addr) != before.get(addr))
      bench.fail("counter at " + hex(addr) + " moved under a residue flip");
  }
  const Job& target = bench.jobs()[id];
  if (command_ring == 1) {
    if (residue != 1) bench.fail("CNT_RESIDUE rose by " + std::to_string(residue) + " for one failed attempt");
    if (retry != 1) bench.fail("CNT_RETRY rose by " + std::to_string(retry) + " for one retried job");
    if (!det_cycle) bench.fail("no detection of the target's chain after the flip");
  } else if (abort_first) {
    // order=abort_first: the command outranks the retry that the detection
    // asked for. The detection is counted, the job is not restarted, and an
    // aborted job completes without RETRIED.
    if (residue != 1) bench.fail("CNT_RESIDUE rose by " + std::to_string(residue) + " for one detection");
    if (retry) bench.fail("CNT_RETRY rose by " + std::to_string(retry) + " for a job that the command ended");
    if (target.completed && (target.record.flags & 1)) bench.fail("the aborted job completed with RETRIED");
    // after the flush that the detection caused, the context takes no slot
    // again before the command's end
    bool flushed = false;
    for (const Event& e : hub.events) {
      if (e.kind != EV_SLOT_FREE || e.cycle < det_cycle || e.cycle > ended) continue;
      const int slot = slot_of(ctx, unsigned(e.arg1), unsigned(e.arg0));
      if (slot < 0) flushed = true;
      else if (flushed) {
        bench.fail("context " + std::to_string(ctx) + " took array slot " + std::to_string(slot) + " again at cycle " +
                   std::to_string(e.cycle) + ", a second attempt after the command");
        break;
      }
    }
  } else {
    if (residue > 1) bench.fail("CNT_RESIDUE rose by " + std::to_string(residue) + " for one flip");
    if (retry > residue) bench.fail("CNT_RETRY rose with no detection counted");
    if (target.completed && bool(target.record.flags & 1) != bool(retry))
      bench.fail("completion RETRIED flag " + std::to_string(target.record.flags & 1) + " against a CNT_RETRY rise of " +
                 std::to_string(retry));
  }
  // A counted detection is a detection in a job, so it sets FAULT.
  const bool fault_set = bench.reg_read(R_INT_STATUS) & kFaultBit;
  if (bool(residue) != fault_set)
    bench.fail("CNT_RESIDUE rose by " + std::to_string(residue) + " and INT_STATUS.FAULT is " + (fault_set ? "set" : "clear"));
  if (residue) accept_counts(bench, R_CNT_RESIDUE, bench.expected_count(R_CNT_RESIDUE) + residue);
  accept_counts(bench, R_CNT_RETRY, before.get(R_CNT_RETRY) + retry);
  if (!ran) {
    print_events(c);
    return finish(bench, false);
  }

  // the commanded ring and its context serve new work
  bench.set_ring_enable(command_ring, true);
  for (unsigned ring = 0; ring < 2; ring++) {
    JobSpec next = modexp_spec(rng, 4, 3, 64);
    bench.add_job(ring, build(bench, placer, next, 0xb000 + ring), "after the command, ring " + std::to_string(ring));
  }
  ran = run_all(bench);
  return finish_idle(c, bench, ran);
}

// A LOAD THAT ANSWERS AFTER A DETECTION

// With WD_ALLOW at 0, one operand read of a MODEXP is held past its watchdog
// bound, so the watchdog expires while the read is outstanding. The held burst
// then answers SLVERR (error=1): the bus error meets a retry that waits for the
// job's responses. Whether the retry runs, with a new load that meets the same
// error, or the bus error ends the first attempt, the job must complete with
// BUS_ERROR after the held read has answered, with one expiry counted and
// RETRIED matching CNT_RETRY. With error=0 and retry_stall naming an operand,
// the retry's own read of that operand is held too, so a second expiry comes
// during the retry's load and the job ends with FAULT_WATCHDOG and RETRIED.
// With error=0 and no retry_stall the held read answers long after the
// expiry, more than a watchdog bound into the drain, and the retry completes
// OK with RETRIED: the drain adds no second expiry to CNT_WDOG.
unsigned test_load_meets(const Case& c) {
  Bench bench(options(c));
  HubScope scope(bench);
  bench.reset(8);
  setup_rings(bench, 1, 0);
  bench.reg_write(R_WD_ALLOW, 0);
  bench.enable(true);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 2));
  const bool error = c.get("error", 1);
  const std::string retry_stall = c.text("retry_stall", "");
  const uint64_t margin = uint64_t(c.get("margin", 20000));

  JobSpec spec = modexp_spec(rng, s, unsigned(c.get("w", 2)), unsigned(c.get("xbits", 16)));
  Descriptor d = build(bench, placer, spec, kTargetTag);
  const uint64_t bound = watchdog_bound(d);
  const uint64_t hold = bound + margin;
  auto operand = [&](const std::string& name, uint64_t* addr, uint64_t* length) {
    *length = 8ull * s;
    if (name == "n") *addr = d.ptr(D_PTR_N);
    else if (name == "a") *addr = d.ptr(D_PTR_A);
    else if (name == "x") {
      *addr = d.ptr(D_PTR_X);
      *length = (spec.x_bits + 7) / 8;
    } else {
      return false;
    }
    return true;
  };
  uint64_t held_addr = 0, held_length = 0;
  if (!operand(c.text("stall", "x"), &held_addr, &held_length)) {
    bench.fail("stall=" + c.text("stall", "x") + " names no operand of the job");
    return finish(bench, false);
  }
  bench.mem().add_read_delay({held_addr, held_addr + held_length, hold, 1u});
  if (error) bench.mem().add_error({held_addr, held_addr + held_length, RESP_SLVERR, true, false});
  const int id = bench.add_job(0, d, c.name + " target");
  if (error) {
    bench.jobs()[id].flags_either = true;
  } else {
    if (!retry_stall.empty()) bench.jobs()[id].forced_status = ST_FAULT_WATCHDOG;
    expect_retried_ok(bench, id);
  }

  uint64_t expiry = 0;
  hub.on_event = [&](const Event& e) {
    if (e.kind == EV_EXPIRE && !expiry) expiry = e.cycle;
  };
  Counters before = read_counters(bench);
  bool ran = bench.run_until([&] { return expiry != 0; }, 3 * hold);
  if (!ran) {
    bench.fail("no watchdog expiry while the read was held");
    return finish(bench, false);
  }
  uint64_t second_addr = 0, second_length = 0;
  if (!retry_stall.empty()) {
    if (!operand(retry_stall, &second_addr, &second_length)) {
      bench.fail("retry_stall=" + retry_stall + " names no operand of the job");
      return finish(bench, false);
    }
    bench.mem().add_read_delay({second_addr, second_addr + second_length, hold, 1u});
  }
  const unsigned delayed_before = bench.mem().delayed_reads();
  printf("    watchdog bound %llu, read held %llu cycles, first expiry at cycle %llu\n", (unsigned long long)bound,
         (unsigned long long)hold, (unsigned long long)expiry);
  ran = run_target(bench, id) && run_all(bench);
  const Job& job = bench.jobs()[id];
  report_job(job);
  if (!retry_stall.empty() && bench.mem().delayed_reads() == delayed_before)
    bench.fail("the retry issued no read of " + retry_stall + ", so its load was never held");
  if (job.completed && job.cpl_aw_cycle <= bench.mem().last_delayed_beat())
    bench.fail("completion AW at cycle " + std::to_string(job.cpl_aw_cycle) + ", before the held read answered at " +
               std::to_string(bench.mem().last_delayed_beat()));
  check_result_memory(bench, id);

  Counters after = read_counters(bench);
  printf("    counters %s\n", counter_text(after).c_str());
  const uint32_t expiries = after.get(uint32_t(R_CNT_WDOG)) - before.get(uint32_t(R_CNT_WDOG));
  const uint32_t retry = after.get(R_CNT_RETRY) - before.get(R_CNT_RETRY);
  const uint32_t want_expiries = retry_stall.empty() ? 1 : 2;
  if (expiries != want_expiries)
    bench.fail("CNT_WDOG rose by " + std::to_string(expiries) + ", expected " + std::to_string(want_expiries));
  if (job.completed && bool(job.record.flags & 1) != bool(retry))
    bench.fail("completion RETRIED flag " + std::to_string(job.record.flags & 1) + " against a CNT_RETRY rise of " +
               std::to_string(retry));
  if (retry > 1) bench.fail("CNT_RETRY rose by " + std::to_string(retry) + " for one job");
  for (uint32_t addr = R_CNT_FIRST; addr <= R_CNT_LAST; addr += 4) {
    if (addr != uint32_t(R_CNT_WDOG) && addr != uint32_t(R_CNT_RETRY) && after.get(addr) != before.get(addr))
      bench.fail("counter at " + hex(addr) + " moved, expected watchdog and retry counts only");
  }
  accept_counts(bench, uint32_t(R_CNT_WDOG), before.get(uint32_t(R_CNT_WDOG)) + expiries);
  accept_counts(bench, R_CNT_RETRY, before.get(R_CNT_RETRY) + retry);
  if (!ran) {
    print_events(c);
    return finish(bench, false);
  }

  // the ring and the scrubbed context serve a new job
  bench.mem().clear_errors();
  bench.mem().clear_read_delays();
  bench.reg_write(R_WD_ALLOW, 256);
  JobSpec next = modexp_spec(rng, s, spec.window, spec.x_bits);
  bench.add_job(0, build(bench, placer, next, kTargetTag + 1), "after the target");
  ran = run_all(bench);
  return finish_idle(c, bench, ran);
}

// A WATCHDOG EXPIRY IN THE CYCLE OF RELEASE

// With WD_ALLOW at 0 the exponent read of a MODEXP is held so long that the
// watchdog count reaches its bound close to the cycle in which the result's
// first AW rises (st_released). `aim` is the wanted cycle of the expiry from
// st_released. The interface leaves free which side of the release the expiry
// falls on. Before it, the job is stopped and retried (OK with RETRIED, or in
// the second attempt FAULT_WATCHDOG and no result). After it, nothing is acted
// on (OK, the result written once). With attempts=2 the first attempt meets
// an expiry during its load, and the hold applies to the retry's read.
//
// The hold is found by two reference runs of the same job. One holds the read
// past the bound and gives the watchdog count in the first cycle of the
// expiry, so the count one less ends the cycle before an expiry. The other
// holds it kHoldProbe cycles and gives the cycle of the release and the counts
// just before it. Every held cycle is counted, and the job's later waits for
// a slot or the ALU, which the watchdog does not count, stay the same, so a
// longer hold moves the release and those counts cycle for cycle. The count
// need not run in the release cycle itself. The target run checks that the
// release came where this puts it.

const uint64_t kHoldProbe = 4000;

struct MeetRun {
  int id = -1;
  uint64_t bound = 0;
  uint64_t first_hold = 0;
  uint64_t first_ar = 0;                 // by the memory's count
  uint64_t release = 0;                  // first result AW from the first AR, 0 when none
  uint64_t released = 0;                 // st_released from the first AR by the bound module, 0 when none
  std::vector<uint64_t> expiries;        // from the first AR
  std::vector<uint64_t> expiry_counts;   // watchdog count in the first cycle of each expiry
  std::array<uint64_t, 4> release_counts{};  // watchdog count at the release and 1 to 3 cycles before
  std::vector<uint8_t> result_before;
  Counters before;
  bool ran = false;
};

// Runs the meeting job with its last attempt's exponent read held `hold`
// cycles (past its watchdog bound when past_bound is set), until it
// completes, or with past_bound until that attempt's expiry.
MeetRun run_meet(const Case& c, Bench& bench, uint64_t hold, const std::string& role, bool past_bound) {
  MeetRun run;
  bench.reset(8);
  setup_rings(bench, 1, 0);
  bench.reg_write(R_WD_ALLOW, 0);
  bench.enable(true);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 2));
  const unsigned attempts = unsigned(c.get("attempts", 1));

  JobSpec spec = modexp_spec(rng, s, unsigned(c.get("w", 2)), unsigned(c.get("xbits", 16)));
  Descriptor d = build(bench, placer, spec, kTargetTag);
  run.bound = watchdog_bound(d);
  if (past_bound) hold = run.bound + 20000;
  const uint64_t x_addr = d.ptr(D_PTR_X), x_length = (spec.x_bits + 7) / 8;
  run.first_hold = attempts > 1 ? run.bound + 20000 : hold;
  bench.mem().add_read_delay({x_addr, x_addr + x_length, run.first_hold, 1u});
  run.id = bench.add_job(0, d, c.name + " " + role);
  Job& job = bench.jobs()[run.id];
  job.flags_either = attempts == 1;
  if (attempts > 1) job.expected_flags = 1;
  run.result_before = bench.mem().read_bytes(d.ptr(D_PTR_RESULT), 8ull * s);

  std::vector<uint64_t> expiries;
  uint64_t first_ar_event = 0;
  hub.on_event = [&](const Event& e) {
    if (e.kind == EV_EXPIRE && (expiries.empty() || e.cycle > expiries.back() + 1)) expiries.push_back(e.cycle);
    if (e.kind == EV_AR && !first_ar_event) first_ar_event = e.cycle;
    if (e.kind == EV_WD_COUNT && e.arg2 == 1) {
      run.release_counts[0] = uint64_t(e.arg1);
      run.released = e.cycle;
    }
    if (e.kind == EV_WD_COUNT && e.arg2 >= 3) run.release_counts[e.arg2 - 2] = uint64_t(e.arg1);
    if (e.kind == EV_WD_COUNT && e.arg2 == 2) run.expiry_counts.push_back(uint64_t(e.arg1));
  };
  run.before = read_counters(bench);
  bool ran = true;
  if (attempts > 1) {
    ran = bench.run_until([&] { return !expiries.empty(); }, 3 * run.first_hold);
    if (!ran) bench.fail("no watchdog expiry in the first attempt's load");
    else bench.mem().add_read_delay({x_addr, x_addr + x_length, hold, 1u});
  }

  // A second attempt whose expiry comes before its release ends with
  // FAULT_WATCHDOG and no result. Once that expiry is seen with no result AW
  // yet, either status is taken, and the result bytes are judged later.
  const uint64_t limit = 4 * run.bound + 3 * std::max(run.first_hold, hold) + 100000;
  ran = ran && bench.run_until([&] { return expiries.size() >= attempts || job.result_started || job.completed; }, limit);
  if (ran && attempts > 1 && !job.result_started && !job.completed) {
    job.expect.status = ST_FAULT_WATCHDOG;
    job.alternative_status = ST_OK;
  }
  if (!past_bound) {
    ran = ran && bench.run_until([&] { return job.completed; }, limit);
    if (!ran) bench.fail("the " + role + " never completed");
  }

  // The bound module and the memory number cycles apart, so both counts are
  // taken from the first descriptor AR, which both see. The aim is judged on
  // the bound module's count alone, where st_released and the expiry are
  // sampled by the same clock edge.
  run.first_ar = job.fetch_cycle - job.fetch_wait;
  for (uint64_t cycle : expiries) run.expiries.push_back(cycle - first_ar_event);
  if (run.released) run.released -= first_ar_event;
  if (job.result_started) run.release = job.result_aw_cycle - run.first_ar;
  run.ran = ran;
  printf("    %s: exponent read held %llu cycles, expiries at", role.c_str(),
         (unsigned long long)(attempts > 1 ? hold : run.first_hold));
  for (uint64_t cycle : run.expiries) printf(" %llu", (unsigned long long)cycle);
  if (run.released) printf(", st_released at %llu", (unsigned long long)run.released);
  if (run.release)
    printf(", first result AW at %llu with counts %llu %llu %llu %llu back to 3 cycles before",
           (unsigned long long)run.release, (unsigned long long)run.release_counts[0],
           (unsigned long long)run.release_counts[1], (unsigned long long)run.release_counts[2],
           (unsigned long long)run.release_counts[3]);
  printf(" from the first descriptor AR at %llu\n", (unsigned long long)run.first_ar);
  return run;
}

unsigned test_release_meets(const Case& c) {
  const unsigned attempts = unsigned(c.get("attempts", 1));
  const long aim = c.get("aim", 0);

  // REFERENCE RUNS
  uint64_t count_at_expiry = 0, probe_release = 0, probe_released = 0, count_at_release = 0;
  {
    Bench bench(options(c));
    HubScope scope(bench);
    MeetRun late = run_meet(c, bench, 0, "expiry reference", true);
    if (!late.ran || late.expiry_counts.size() < attempts) {
      printf("    expiry reference: no expiry in attempt %u\n", attempts);
      return 1;
    }
    count_at_expiry = late.expiry_counts[attempts - 1];
    printf("    expiry reference: count %llu in the first cycle of the expiry\n", (unsigned long long)count_at_expiry);
  }
  {
    Bench bench(options(c));
    HubScope scope(bench);
    MeetRun probe = run_meet(c, bench, kHoldProbe, "release reference", false);
    const Job& job = bench.jobs()[probe.id];
    if (!probe.ran || bench.error_count() || job.record.status != ST_OK || probe.expiries.size() >= attempts ||
        !probe.release) {
      printf("    release reference failed\n");
      return 1;
    }
    probe_release = probe.release;
    probe_released = probe.released;
    // counts in the cycle before the aimed expiry and in the cycle before that
    const long back = 1 - aim;
    if (aim > 0 || aim < -1) {
      printf("    aim must be 0 or -1\n");
      return 1;
    }
    count_at_release = probe.release_counts[back];
    if (probe.release_counts[back + 1] + 1 != count_at_release) {
      printf("    the watchdog does not count in the cycle %ld before the release, so no hold meets aim %ld\n", back,
             aim);
      return 1;
    }
  }
  if (count_at_expiry <= count_at_release + 1) {
    printf("    the release reference's count %llu is already at the expiry's %llu\n", (unsigned long long)count_at_release,
           (unsigned long long)count_at_expiry);
    return 1;
  }
  const uint64_t hold = kHoldProbe + (count_at_expiry - 1 - count_at_release);
  const uint64_t release_aim = probe_release + (hold - kHoldProbe);
  const uint64_t released_aim = probe_released + (hold - kHoldProbe);

  // TARGET RUN
  Bench bench(options(c));
  HubScope scope(bench);
  MeetRun run = run_meet(c, bench, hold, "target", false);
  Job& job = bench.jobs()[run.id];
  bool ran = run.ran;
  report_job(job);
  printf("    watchdog bound %llu, exponent read held %llu cycles to put st_released at %llu\n",
         (unsigned long long)run.bound, (unsigned long long)hold, (unsigned long long)released_aim);

  // The expiry must meet the release as aimed. A release that went ahead in
  // the aimed attempt must fall on the reference's cycle moved by the extra
  // hold. An expiry before it stops that attempt, so any result comes later.
  const uint64_t last_expiry = run.expiries.empty() ? 0 : run.expiries.back();
  if (run.expiries.size() < attempts) {
    bench.fail("no watchdog expiry near the release");
  } else if (long(last_expiry) - long(released_aim) != aim) {
    bench.fail("the last expiry came " + std::to_string(long(last_expiry) - long(released_aim)) +
               " cycles from the aimed st_released, not " + std::to_string(aim));
  }
  if (!job.result_started) {
    printf("    no result written\n");
  } else if (aim < 0) {
    if (run.released <= released_aim) bench.fail("st_released at " + std::to_string(run.released) + " after an expiry before it");
  } else if (run.release != release_aim || run.released != released_aim) {
    bench.fail("st_released at " + std::to_string(run.released) + " and first result AW at " +
               std::to_string(run.release) + ", not at the aimed " + std::to_string(released_aim) + " and " +
               std::to_string(release_aim) + ", so the hold did not move the release cycle for cycle");
  }

  // Both sides of the release are right, each with its own counts.
  const Counters& before = run.before;
  Counters after = read_counters(bench);
  printf("    counters %s\n", counter_text(after).c_str());
  const uint32_t expiry_count = after.get(uint32_t(R_CNT_WDOG)) - before.get(uint32_t(R_CNT_WDOG));
  const uint32_t retry = after.get(R_CNT_RETRY) - before.get(R_CNT_RETRY);
  const bool retried = job.completed && (job.record.flags & 1);
  const unsigned s = unsigned(c.get("s", 2));
  const std::vector<uint8_t> result_after = bench.mem().read_bytes(job.desc.ptr(D_PTR_RESULT), 8ull * s);
  if (job.completed) {
    const bool ok = job.record.status == ST_OK;
    if (!ok && !(attempts > 1 && job.record.status == ST_FAULT_WATCHDOG))
      bench.fail(std::string("completion ") + status_name(job.record.status) + ", expected OK" +
                 (attempts > 1 ? " or FAULT_WATCHDOG" : ""));
    if (!ok && result_after != run.result_before) bench.fail("result bytes written for a job that ended with a fault");
    if (ok && result_after != job.expect.result) bench.fail("result memory does not hold the model's result");
    if (bool(retry) != retried)
      bench.fail("CNT_RETRY rose by " + std::to_string(retry) + " against RETRIED " + std::to_string(retried));
    if (attempts == 1 && retried && expiry_count != 1) bench.fail("RETRIED with no expiry counted");
  }
  if (expiry_count > attempts) bench.fail("CNT_WDOG rose by " + std::to_string(expiry_count));
  for (uint32_t addr = R_CNT_FIRST; addr <= R_CNT_LAST; addr += 4) {
    if (addr != uint32_t(R_CNT_WDOG) && addr != uint32_t(R_CNT_RETRY) && after.get(addr) != before.get(addr))
      bench.fail("counter at " + hex(addr) + " moved, expected watchdog and retry counts only");
  }
  accept_counts(bench, uint32_t(R_CNT_WDOG), before.get(uint32_t(R_CNT_WDOG)) + expiry_count);
  accept_counts(bench, R_CNT_RETRY, before.get(R_CNT_RETRY) + retry);
  ran = ran && run_all(bench);
  return finish_idle(c, bench, ran);
}

// RELEASE PATH

// Points 70, 71 and 79 flip the DMA's load realignment and split registers
// with when=load, in the first beat cycle of the target's load number `load`
// (counted from 0 in the order the loads answer), or once `left` data words
// of it are left to write. `half`=1 moves the mask to
// the upper 64 bits of a 128-bit register, or for 71 onto the shift. Point 72
// holds the DMA's store port for `mask` cycles at `when` as for 70, and the
// case fails unless the DMA's skid register fills. Points 73 to 77 flip the store's
// realignment and command registers at `when` as for 40, or with when=check
// in the residue check step and with when=wbeat while a W beat is held.
// Point 78 flips the target's held PTR_RESULT `delay` cycles after the
// hand-off, or with channel=1 the host address of its store request while the
// request waits in the sequencer's channel register. With expect=fault the job completes with `status` (FAULT_RESIDUE
// unless named) and RETRIED, and writes nothing.
//
// One flip on the result's way out in the target's first attempt: the
// staging read address (point 40), a staged word (41, `word` 0 to 7 from the
// buffer's head) or the source address of the store request (42). `when`
// picks the DMA store step (fill, once word `word` is filled for 41; ready;
// send) or, for 42, the cycle the request is offered. Point 43 flips the
// target context's job state in the fault manager `delay` cycles after the
// hand-off, while the job runs. Point 44 moves the target's program step from
// `from` to `to` at the first cycle in step `from` after `delay`. With
// expect=retried the
// job completes OK with RETRIED and the model's result and the failed attempt
// counts once in `counter`. With expect=clean it completes OK without RETRIED
// and nothing is counted. With expect=late the job completes FAULT_ECC without
// RETRIED, every result byte written is the model's, at least one is left
// unwritten, and CNT_ECC_UNC counts the word.
unsigned test_release_flip(const Case& c) {
  Bench bench(options(c));
  HubScope scope(bench);
  FlipJobs jobs = setup_flip_case(c, bench);
  const int id = jobs.target;
  const int point = int(c.get("point", 40));
  const std::string when = c.text("when", point == 42 ? "valid" : "fill");
  const std::string expect = c.text("expect", "retried");
  const uint64_t mask = uint64_t(c.get("mask", 1)) << unsigned(c.get("shift", 0));
  const unsigned word = unsigned(c.get("word", 0));
  const uint64_t delay = uint64_t(c.get("delay", 2000));
  const std::string counter_name =
      c.text("counter", expect == "late" ? "ecc" : expect == "clean" ? "none" : "residue");
  if (expect == "fault") {
    bench.jobs()[id].forced_status = status_code(c.text("status", "FAULT_RESIDUE"));
    expect_retried_ok(bench, id);
  }
  if (expect != "retried" && expect != "clean" && expect != "late" && expect != "fault") {
    bench.fail("unknown expect=" + expect);
    return finish(bench, false);
  }
  if (expect == "retried") {
    bench.jobs()[id].expected_flags = 1;
    bench.expect_fault(R_CNT_RETRY);
  }
  if (expect == "late") bench.jobs()[id].forced_status = ST_FAULT_ECC;
  for (int other : jobs.others) bench.jobs()[other].flags_either = true;

  int ctx = -1;
  uint64_t handoff = 0, flip_cycle = 0;
  bool flipped = false, store_over = false, skid_seen = false;
  unsigned answered = 0;
  const unsigned load_index = unsigned(c.get("load", 0));
  hub.on_event = [&](const Event& e) {
    if (e.kind == EV_LOAD && e.arg0 == ctx && ctx >= 0) answered++;
    if (e.kind == EV_JOB && uint32_t(e.arg1) == kTargetTag) {
      ctx = e.arg0;
      handoff = e.cycle;
      // The burst that is under way when the word is found still writes the
      // bytes before it.
      if (expect == "late") bench.jobs()[id].expect.result_may_write = true;
    }
  };
  // After the flip the point stays armed with an empty mask, to see the store end.
  hub.arm = [&](unsigned, unsigned) { return ctx < 0 || store_over ? -1 : point; };
  hub.poll = [&](int, uint64_t value, uint64_t, uint64_t& low, uint64_t& high) {
    const unsigned state = unsigned(value & 7), dma_ctx = unsigned((value >> 8) & 3);
    const unsigned filled = unsigned((value >> 16) & 0xff);
    bool hit = false;
    const uint64_t step_from = uint64_t(c.get("from", 11)), step_to = uint64_t(c.get("to", 14));
    if (point == 44) hit = ((value >> (8 * ctx)) & 31) == step_from && bench.cycle() >= handoff + delay;
    else if (point == 43) hit = ((value >> (8 * ctx)) & 7) == 1 && bench.cycle() >= handoff + delay;
    else if (point == 42) hit = (value & 1) && int((value >> 8) & 0xff) == ctx;
    else if (point == 78 && c.get("channel", 0)) hit = (value & 1) && int((value >> 8) & 0xff) == ctx;
    else if (point == 78) hit = bench.cycle() >= handoff + delay;
    else if (int(dma_ctx) != ctx) hit = false;
    else if (when == "load")
      hit = state == 1 && ((value >> 4) & 1) && answered == load_index &&
            (c.get("left", -1) < 0 || long((value >> 16) & 0xff) == c.get("left", -1));
    else if (when == "port") hit = value & 1;
    else if (when == "check") hit = state == 2;
    else if (when == "wbeat") hit = state == 4 && ((value >> 5) & 1);
    else if (when == "fill") hit = state == 1 && (point == 40 || filled > word);
    else if (when == "ready") hit = state == 3;
    else if (when == "send") hit = state == 4;
    if (flipped) {
      if (point == 72 && ((value >> 5) & 1)) skid_seen = true;
      if (point != 42 && state == 0 && !store_over) {
        store_over = true;
        if (expect == "late") bench.jobs()[id].expect.result_may_write = false;
      }
      if (point >= 42 && (point < 72 || point > 77)) store_over = true;
      return;
    }
    if (!hit) return;
    low = point == 44 ? (step_from ^ step_to) : mask;
    high = point == 41 ? word : ((point >= 43 && point < 70) || point == 78 || point == 80) ? uint64_t(ctx) : 0;
    if (point == 78 && c.get("channel", 0)) high = 0x100;
    if (point >= 70 && c.get("half", 0)) {
      high = mask;
      low = 0;
    }
    flipped = true;
    flip_cycle = bench.cycle();
    printf("    flip of point %d (mask %s, word %u) at cycle %llu, %llu after the hand-off, DMA state %u\n", point,
           hex(mask).c_str(), word, (unsigned long long)flip_cycle, (unsigned long long)(flip_cycle - handoff),
           state);
  };

  Counters before = read_counters(bench);
  bool ran = run_target(bench, id) && run_all(bench);
  const Job& job = bench.jobs()[id];
  report_job(job);
  for (int other : jobs.others) report_job(bench.jobs()[other]);
  if (!flipped) {
    bench.fail("the flip was never made");
    return finish(bench, false);
  }
  if (point == 72 && !skid_seen) bench.fail("the DMA's skid register never filled while its port was held");
  if (expect == "late") {
    const uint64_t addr = job.desc.ptr(D_PTR_RESULT), length = 8ull * job.desc.n_words();
    std::vector<uint8_t> seen = bench.mem().read_bytes(addr, length);
    unsigned written = 0;
    for (size_t i = 0; i < length; i++) {
      if (job.result_seen.size() == length && job.result_seen[i]) {
        written++;
        if (seen[i] != job.expect.result[i]) bench.fail("result byte " + std::to_string(i) + " is not the model's");
      } else if (seen[i] != kResultFill) {
        bench.fail("result byte " + std::to_string(i) + " changed without a write");
      }
    }
    printf("    %u of %llu result bytes written\n", written, (unsigned long long)length);
    if (!job.result_started) bench.fail("no result AW, so the flip was not after release");
    if (written == length) bench.fail("every result byte was written after an uncorrectable staged word");
    check_attempt_counts(bench, before, counter_name);
    return finish_idle(c, bench, ran);
  }
  return finish_aimed(c, bench, id, before, counter_name, ran);
}

// A CHECK OR CMP ANSWER UPSET

// One flip of an argument check's answer flag (op=1 for CMP, 0 for CHECK) in
// a valid job. The check fails, its rerun passes, and the disagreement is a
// detection: one VERIFY count, a retry from the stored operands and OK with
// RETRIED. An argument status here would end a valid job.
unsigned test_check_flip(const Case& c) {
  Bench bench(options(c));
  HubScope scope(bench);
  FlipJobs jobs = setup_flip_case(c, bench);
  const int id = jobs.target;
  const unsigned op = unsigned(c.get("op", 1));
  const unsigned nth = unsigned(c.get("nth", 1));
  const uint64_t mask = uint64_t(c.get("mask", 1));
  expect_retried_ok(bench, id);
  for (int other : jobs.others) bench.jobs()[other].flags_either = true;

  int ctx = -1;
  unsigned answers = 0;
  bool flipped = false;
  hub.on_event = [&](const Event& e) {
    if (e.kind == EV_JOB && uint32_t(e.arg1) == kTargetTag) ctx = e.arg0;
  };
  hub.arm = [&](unsigned, unsigned) { return ctx < 0 || flipped ? -1 : int(P_ALU_FLAGS); };
  hub.poll = [&](int, uint64_t value, uint64_t, uint64_t& low, uint64_t&) {
    const bool valid = value & 1;
    const unsigned answer_op = unsigned((value >> 8) & 0xff), answer_ctx = unsigned((value >> 16) & 0xff);
    if (!valid || answer_op != op || int(answer_ctx) != ctx) return;
    if (++answers != nth) return;
    low = mask;
    flipped = true;
    printf("    flip of the ALU answer flags (mask %s) of context %d at cycle %llu, answer %u of op %u\n",
           hex(mask).c_str(), ctx, (unsigned long long)bench.cycle(), answers, op);
  };

  Counters before = read_counters(bench);
  bool ran = run_target(bench, id) && run_all(bench);
  report_job(bench.jobs()[id]);
  if (!flipped) {
    bench.fail("the flip was never made");
    return finish(bench, false);
  }
  return finish_aimed(c, bench, id, before, "verify", ran);
}

// A TRANSFER STUCK IN THE DMA

// Wait from a hand-off to wd_start, with the registered count enable and the
// expiry register after it
const uint64_t kStuckSlack = 512;

// AXI bursts of a MODEXP or MODMUL, its operand reads and its result, each
// string on a page of its own
uint64_t job_bursts(const Descriptor& d) {
  const uint64_t length = 8ull * d.n_words();
  std::vector<std::pair<uint64_t, uint64_t>> strings = {{d.ptr(D_PTR_N), length}, {d.ptr(D_PTR_A), length},
                                                        {d.ptr(D_PTR_RESULT), length}};
  if (d.opcode() == OP_MODMUL) strings.push_back({d.ptr(D_PTR_B), length});
  if (d.opcode() == OP_MODEXP) strings.push_back({d.ptr(D_PTR_X), (d.x_bits() + 7) / 8});
  if (d.flags() & FLAG_R2N) strings.push_back({d.ptr(D_PTR_R2N), length});
  uint64_t bursts = 0;
  for (const auto& string : strings) bursts += (((string.first & 15) + string.second + 15) / 16 + 15) / 16;
  return bursts;
}

BigNum reference_result(const JobSpec& spec) {
  if (spec.opcode == OP_MODMUL) return ref::mod_mul(spec.a, spec.b, spec.n);
  return ref::mod_exp(spec.a, spec.x.low_bits(spec.x_bits), spec.n);
}

// One flip leaves a transfer of ring 0's job stuck in the DMA while ring 1's
// job waits behind it. With side=load, the unpacker's beat count of the first
// load of a MODMUL is raised by mask=, so it waits for beats that never come,
// and ring 1's MODMUL loads behind it. With side=store, the store engine's
// count of staging reads to answer is raised as ring 0's result is staged,
// and ring 1's MODEXP then stores behind it. Both contexts must expire within
// their bounds once that side of the bus has gone WD_ALLOW cycles without a
// handshake, and no result may be written. A block reset then brings the
// engine back, and a new job on each ring ends with the model's and
// OpenSSL's result.
unsigned test_dma_stuck(const Case& c) {
  Bench bench(options(c));
  HubScope scope(bench);
  const bool store = c.text("side", "load") == "store";
  const uint32_t allow = uint32_t(c.get("allow", 2000));
  const uint64_t mask = uint64_t(c.get("mask", 64));
  const int point = store ? P_STORE_RESPONSES : P_LOAD_BEATS;
  bench.reset(8);
  setup_rings(bench, 2, 0);
  bench.reg_write(R_WD_ALLOW, allow);
  bench.enable(true);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();

  // ring 0's MODMUL and ring 1's MODMUL or MODEXP
  std::array<JobSpec, 2> specs;
  specs[0] = modexp_spec(rng, unsigned(c.get("s", 4)), 1, 8);
  specs[0].opcode = OP_MODMUL;
  specs[0].b = BigNum::random_below(specs[0].n, rng);
  if (store) {
    specs[1] = modexp_spec(rng, unsigned(c.get("other_s", 4)), unsigned(c.get("w", 4)), unsigned(c.get("xbits", 256)));
  } else {
    specs[1] = modexp_spec(rng, unsigned(c.get("other_s", 1)), 1, 8);
    specs[1].opcode = OP_MODMUL;
    specs[1].b = BigNum::random_below(specs[1].n, rng);
  }
  std::array<int, 2> ids;
  std::array<uint64_t, 2> bound;
  for (unsigned ring = 0; ring < 2; ring++) {
    const Descriptor d = build(bench, placer, specs[ring], kTargetTag + ring);
    ids[ring] = bench.add_job(ring, d, "ring " + std::to_string(ring) + (ring ? " waiting" : " stuck"));
    bench.jobs()[ids[ring]].forced_status = ST_FAULT_WATCHDOG;
    bench.jobs()[ids[ring]].flags_either = true;
    bound[ring] = watchdog_bound(d) + allow * job_bursts(d);
    printf("    %s: bound %llu cycles with WD_ALLOW %u for %llu bursts\n", bench.jobs()[ids[ring]].label.c_str(),
           (unsigned long long)bound[ring], allow, (unsigned long long)job_bursts(d));
  }

  std::array<int, 2> ctx{-1, -1};
  std::array<uint64_t, 2> handoff{}, expiry{}, expiry_count{};
  std::array<unsigned, 2> answered{};
  bool flipped = false, behind = false, over = false;
  uint64_t flip_cycle = 0;
  hub.on_event = [&](const Event& e) {
    for (unsigned ring = 0; ring < 2; ring++) {
      if (e.kind == EV_JOB && uint32_t(e.arg1) == kTargetTag + ring) {
        ctx[ring] = e.arg0;
        handoff[ring] = e.cycle;
      }
      if (e.arg0 != ctx[ring]) continue;
      if (e.kind == EV_LOAD) answered[ring]++;
      if (e.kind == EV_EXPIRE && !expiry[ring]) expiry[ring] = e.cycle;
      if (e.kind == EV_WD_COUNT && e.arg2 == 2 && !expiry_count[ring]) expiry_count[ring] = uint64_t(e.arg1);
    }
  };
  hub.arm = [&](unsigned, unsigned) { return ctx[0] < 0 || over ? -1 : point; };
  hub.poll = [&](int, uint64_t value, uint64_t waiting, uint64_t& low, uint64_t&) {
    const unsigned state = unsigned(value & 7), unit_ctx = unsigned((value >> 8) & 3);
    if (flipped) {
      // ring 1's request at the port, or a load of it held in the DMA
      if (ctx[1] < 0) return;
      if (store) behind |= ((waiting >> 8) & 1) && int((waiting >> 16) & 3) == ctx[1];
      else behind |= ((waiting & 1) && int((waiting >> 8) & 3) == ctx[1]) || ((waiting >> (16 + 4 * ctx[1])) & 7);
      return;
    }
    if (int(unit_ctx) != ctx[0] || state != 1) return;
    if (!store && (!((value >> 4) & 1) || answered[0])) return;
    low = mask;
    flipped = true;
    flip_cycle = bench.cycle();
    printf("    flip of point %d (mask %s) at cycle %llu, %llu after the hand-off, count %llu before it\n", point,
           hex(mask).c_str(), (unsigned long long)flip_cycle, (unsigned long long)(flip_cycle - handoff[0]),
           (unsigned long long)(store ? waiting & 127 : (value >> 24) & 127));
  };

  // The count of each context runs from the latest of the flip, its
  // watchdog start and the end of the quiet limit after the last burst
  // the memory held, so it must have expired by its bound after that.
  uint64_t last_busy = 0;
  std::array<bool, 2> checked{};
  const uint64_t give_up = 4 * (bound[0] + bound[1]) + 200000;
  bench.run_until([&] {
    if (!bench.mem().idle()) last_busy = bench.cycle();
    if (!flipped) return false;
    for (unsigned ring = 0; ring < 2; ring++) {
      if (checked[ring] || ctx[ring] < 0) continue;
      const uint64_t start = std::max({flip_cycle, handoff[ring] + kStuckSlack, last_busy + 1 + allow});
      const uint64_t limit = start + bound[ring] + kStuckSlack;
      if (bench.cycle() < limit) continue;
      checked[ring] = true;
      const std::string& label = bench.jobs()[ids[ring]].label;
      if (!expiry[ring]) {
        bench.fail(label + ": context " + std::to_string(ctx[ring]) + " has not expired by cycle " +
                   std::to_string(limit) + ", its bound after cycle " + std::to_string(start));
      } else {
        printf("    %s: context %d handed off at cycle %llu, expired at %llu with count %llu, limit %llu\n",
               label.c_str(), ctx[ring], (unsigned long long)handoff[ring], (unsigned long long)expiry[ring],
               (unsigned long long)expiry_count[ring], (unsigned long long)limit);
      }
    }
    return checked[0] && checked[1];
  }, give_up);
  over = true;
  const uint64_t stop_cycle = bench.cycle();

  if (!flipped) {
    bench.fail("the flip was never made");
    return finish(bench, false);
  }
  if (!checked[0] || !checked[1]) bench.fail("the limits were not reached in " + std::to_string(give_up) + " cycles");
  printf("    last burst held by the memory at cycle %llu\n", (unsigned long long)last_busy);
  if (!behind) bench.fail(std::string("ring 1's ") + (store ? "store" : "load") + " never waited behind the stuck one");
  const uint32_t watchdog = bench.reg_read(R_CNT_WDOG), int_status = bench.reg_read(R_INT_STATUS);
  printf("    cycle %llu: CNT_WDOG %u, INT_STATUS %s\n", (unsigned long long)stop_cycle, watchdog,
         hex(int_status).c_str());
  if (watchdog < 2) bench.fail("CNT_WDOG is " + std::to_string(watchdog) + " at the limit, expected one count per context");
  if (!(int_status & kFaultBit)) bench.fail("INT_STATUS.FAULT clear at the limit");
  for (int id : ids) {
    const Job& job = bench.jobs()[id];
    report_job(job);
    if (job.result_started) bench.fail(job.label + ": a result AW was issued");
    const uint64_t length = 8ull * job.desc.n_words();
    if (bench.mem().read_bytes(job.desc.ptr(D_PTR_RESULT), length) != std::vector<uint8_t>(length, kResultFill))
      bench.fail(job.label + ": result memory changed");
  }

  // block reset, then a new job on each ring
  bench.reset(8);
  setup_rings(bench, 2, 0);
  bench.reg_write(R_WD_ALLOW, allow);
  bench.enable(true);
  std::array<int, 2> after;
  for (unsigned ring = 0; ring < 2; ring++) {
    JobSpec spec = specs[ring];
    spec.a = BigNum::random_below(spec.n, rng);
    const Descriptor d = build(bench, placer, spec, 0x4000 + ring);
    after[ring] = bench.add_job(ring, d, "ring " + std::to_string(ring) + " after the reset");
    specs[ring] = spec;
  }
  const bool ran = run_all(bench);
  for (unsigned ring = 0; ring < 2; ring++) {
    const Job& job = bench.jobs()[after[ring]];
    report_job(job);
    const uint64_t length = 8ull * job.desc.n_words();
    if (bench.mem().read_bytes(job.desc.ptr(D_PTR_RESULT), length) != reference_result(specs[ring]).to_be(length))
      bench.fail(job.label + ": result in memory differs from OpenSSL");
  }
  return finish_idle(c, bench, ran);
}

}  // namespace

namespace tb {

bool context_dirty_words(Bench& bench, std::array<unsigned, 4>* dirty) {
  request_dump();
  for (unsigned i = 0; i < 4 && dump_pending(); i++) bench.tick();
  if (dump_pending()) {
    hub.dump_wanted.fill(false);
    return false;
  }
  for (unsigned ctx = 0; ctx < 4; ctx++) (*dirty)[ctx] = nonzero_words(ctx, nullptr);
  return true;
}

FaultHookScope::FaultHookScope(Bench& bench, const FaultHooks& hooks) {
  hub = FaultHub();
  hub.bench = &bench;
  if (hooks.arm) hub.arm = [arm = hooks.arm](unsigned, unsigned) { return arm(); };
  hub.poll = hooks.poll;
  if (hooks.event) hub.on_event = [event = hooks.event](const Event& e) { event(e.kind, e.arg0, e.arg1, e.arg2); };
}

FaultHookScope::~FaultHookScope() { hub = FaultHub(); }

}  // namespace tb

void register_fault_tests() {
  test_registry()["fault_row_count"] = test_row_count;
  test_registry()["fault_lost_row"] = test_lost_row;
  test_registry()["fault_reset_scrub"] = test_reset_scrub;
  test_registry()["fault_grant_wait"] = test_grant_wait;
  test_registry()["fault_timing"] = test_timing_contention;
  test_registry()["fault_store_ecc"] = test_store_ecc;
  test_registry()["fault_residue"] = test_residue;
  test_registry()["fault_flip"] = test_flip;
  test_registry()["fault_store_phase"] = test_store_phase;
  test_registry()["fault_after_release"] = test_after_release;
  test_registry()["fault_meet_command"] = test_meet_command;
  test_registry()["fault_load_meets"] = test_load_meets;
  test_registry()["fault_release_meets"] = test_release_meets;
  test_registry()["fault_release_flip"] = test_release_flip;
  test_registry()["fault_check_flip"] = test_check_flip;
  test_registry()["fault_dma_stuck"] = test_dma_stuck;
}
