#include <array>
#include <cstdio>
#include <functional>
#include <random>
#include <string>

#if __has_include("Vozp_pka__Dpi.h")
#include "Vozp_pka__Dpi.h"
#endif
#include "bench.h"
#include "cases.h"
#include "model.h"
#include "verilated.h"

namespace {

using tb::hex;

// MEMORY LAYOUT
const uint64_t kDataBase = 0x0000000400000000ull;
const uint8_t kResultFill = 0x5a;
const uint32_t kTargetTag = 0x7ab1e000;

// REGISTERS NOT NAMED IN bench.h
const uint32_t R_CNT_RESIDUE = 0x038;

// INJECTION POINTS (ozp_fault_inject, table block)
enum Point : int {
  P_QUEUE_ENTRY = 60,
  P_LOAD_ADDR = 61,
  P_STORE_ADDR = 62,
  P_SQUARE_COUNT = 63,
  P_RESULT_COPY = 64,
  P_LOADER_STATE = 65,
  P_WINDOW_BITS = 66,
  P_FOLD_SQUARES = 67,
  P_WINDOW_STATE = 68,
  P_WINDOW_LOW = 69,
};

enum EventKind : int { EV_JOB = 0, EV_DET = 1, EV_STOP = 6 };
enum DetCode : int { DET_RESIDUE = 1, DET_RANGE = 2, DET_LENGTH = 3 };

// Program steps and loader states named by the cases
const unsigned kStepExp = 9;
const unsigned kLoadA = 4;
const unsigned kLoadReady = 3;
const unsigned kBsrcPrev = 1;
const unsigned kFoldSquare = 3;
const unsigned kWindowWait = 3;

// Fields of the polled value
struct Polled {
  unsigned step, squares_left, queue_count, queue0, load_state, load_index;
  uint64_t load_addr;
  bool writer_busy, b_read, slot_free;
  unsigned slot_ctx, window_state, window_engine;
  bool window_answer;
  unsigned b_source;
  uint64_t store_addr;
  unsigned write_index, b_index;
  bool queued;
  unsigned taken, written, fold_step, fold_squares_left;
  bool fold_answer;

  Polled(uint64_t low, uint64_t high)
      : step(unsigned(low & 31)),
        squares_left(unsigned((low >> 5) & 7)),
        queue_count(unsigned((low >> 8) & 3)),
        queue0(unsigned((low >> 10) & 0xfff)),
        load_state(unsigned((low >> 22) & 7)),
        load_index(unsigned((low >> 25) & 127)),
        load_addr((low >> 32) & 0x3fff),
        writer_busy((low >> 46) & 1),
        b_read((low >> 47) & 1),
        slot_free((low >> 48) & 1),
        slot_ctx(unsigned((low >> 49) & 3)),
        window_state(unsigned((low >> 51) & 7)),
        window_engine(unsigned((low >> 54) & 7)),
        window_answer((low >> 57) & 1),
        b_source(unsigned((low >> 58) & 3)),
        store_addr(high & 0x3fff),
        write_index(unsigned((high >> 14) & 255)),
        b_index(unsigned((high >> 22) & 127)),
        queued((high >> 29) & 1),
        taken(unsigned((high >> 30) & 7)),
        written(unsigned((high >> 33) & 7)),
        fold_step(unsigned((high >> 36) & 7)),
        fold_squares_left(unsigned((high >> 39) & 7)),
        fold_answer((high >> 42) & 1) {}
};

struct Event {
  uint64_t cycle;
  int kind, arg0, arg1, arg2;
};

// State shared with the bound module, cleared when a case ends
struct TableHub {
  Bench* bench = nullptr;
  std::function<int()> arm;
  std::function<void(int, uint64_t, uint64_t, uint64_t&, uint64_t&)> poll;
  std::vector<Event> events;
  bool asserts_held = false;  // bound assertions off from the flip to the first detection
};

TableHub hub;

struct HubScope {
  explicit HubScope(Bench& bench) {
    hub = TableHub();
    hub.bench = &bench;
  }
  ~HubScope() {
    if (hub.asserts_held) Verilated::lastContextp()->assertOn(true);
    hub = TableHub();
  }
};

}  // namespace

// DPI

extern "C" int ozp_table_armed() { return hub.arm ? hub.arm() : -1; }

extern "C" void ozp_table_poll(int point, long long value_lo, long long value_hi, long long* mask_lo,
                               long long* mask_hi) {
  uint64_t low = 0, high = 0;
  if (hub.poll) hub.poll(point, uint64_t(value_lo), uint64_t(value_hi), low, high);
  *mask_lo = (long long)low;
  *mask_hi = (long long)high;
}

extern "C" void ozp_table_event(int kind, int arg0, int arg1, int arg2) {
  if (!hub.bench) return;
  hub.events.push_back({hub.bench->cycle(), kind, arg0, arg1, arg2});
  if (kind == EV_DET && hub.asserts_held) {
    Verilated::lastContextp()->assertOn(true);
    hub.asserts_held = false;
  }
}

namespace {

// OPERANDS

BigNum full_modulus(unsigned s, std::mt19937_64& rng) {
  BigNum n = BigNum::add(BigNum::random_bits(64 * s - 1, rng), BigNum::power_of_two(64 * s - 1));
  if (!n.is_odd()) n = BigNum::add(n, BigNum(1));
  return n;
}

// Residue modulo 2^16 - 1, from the 16-bit digits
unsigned residue(const BigNum& value, unsigned words) {
  const std::vector<uint8_t> bytes = value.to_be(8 * words);
  uint64_t sum = 0;
  for (size_t i = 0; i < bytes.size(); i += 2) sum += (unsigned(bytes[i]) << 8) | bytes[i + 1];
  return unsigned(sum % 65535);
}

uint64_t place(Bench& bench, uint64_t& next, const std::vector<uint8_t>& bytes) {
  const uint64_t addr = ((next + 4095) & ~4095ull) + 5;
  bench.mem().write_bytes(addr, bytes);
  next = addr + bytes.size();
  return addr;
}

// A MODEXP or MODMUL of s words with R² supplied, or a FOLD MODEXP
// (job=foldexp) on N = 2^(64 s) - c. With zero_r2 the modulus is drawn again
// until R² mod N is 0 modulo 2^16 - 1.
Descriptor build_job(const Case& c, Bench& bench) {
  std::mt19937_64& rng = bench.rng();
  const std::string job = c.text("job", "modexp");
  const unsigned s = unsigned(c.get("s", 7));
  const unsigned x_bits = unsigned(c.get("xbits", 128));
  const bool fold = job == "foldexp";
  BigNum n = full_modulus(s, rng);
  if (fold) n = BigNum::sub(BigNum::power_of_two(64 * s), BigNum((rng() & 0x7fffffffull) | 1));
  if (c.get("zero_r2", 0)) {
    while (residue(r_squared(n, s), s) != 0) n = full_modulus(s, rng);
  }
  const BigNum a = BigNum::random_below(n, rng);
  const BigNum b = BigNum::random_below(n, rng);
  BigNum x = c.text("x", "random") == "ones" ? BigNum::sub(BigNum::power_of_two(x_bits), BigNum(1))
                                              : BigNum::random_bits(x_bits, rng);
  if (x.is_zero()) x = BigNum(1);

  Descriptor d;
  uint64_t next = kDataBase;
  const size_t length = 8ull * s;
  d.set(D_OPCODE, 1, job == "modmul" ? OP_MODMUL : OP_MODEXP);
  d.set(D_FLAGS, 1, fold ? FLAG_FOLD : FLAG_R2N);
  d.set(D_WINDOW, 1, unsigned(c.get("w", 4)));
  d.set(D_TAG, 4, kTargetTag);
  d.set(D_NWORDS, 2, s);
  for (unsigned offset = D_PTR_RESULT; offset < 128; offset += 8) d.set(offset, 8, 0x0000000700000000ull);
  d.set(D_PTR_N, 8, place(bench, next, n.to_be(length)));
  d.set(D_PTR_A, 8, place(bench, next, a.to_be(length)));
  if (job == "modmul") {
    d.set(D_PTR_B, 8, place(bench, next, b.to_be(length)));
  } else {
    d.set(D_XBITS, 2, x_bits);
    d.set(D_PTR_X, 8, place(bench, next, x.to_be((x_bits + 7) / 8)));
  }
  if (!fold) d.set(D_PTR_R2N, 8, place(bench, next, r_squared(n, s).to_be(length)));
  d.set(D_PTR_RESULT, 8, place(bench, next, std::vector<uint8_t>(length, kResultFill)));
  return d;
}

std::array<uint32_t, 7> read_counters(Bench& bench) {
  std::array<uint32_t, 7> counts{};
  for (uint32_t addr = R_CNT_FIRST; addr <= R_CNT_LAST; addr += 4) counts[(addr - R_CNT_FIRST) / 4] = bench.reg_read(addr);
  return counts;
}

// FLIP RULES
// Each point flips in the first polled cycle after `delay` that meets its
// rule. The rules aim at a cycle where the flipped register is about to be
// used, so that the old RTL releases a wrong result or waits for the watchdog.
bool flip_due(int point, const Polled& v, const Case& c, uint64_t& low, uint64_t& high, unsigned last_window_state) {
  const uint64_t mask = uint64_t(c.get("mask", 1)) << unsigned(c.get("shift", 0));
  const unsigned len = unsigned(c.get("s", 7)) + 1;
  low = mask;
  high = 0;
  switch (point) {
    case P_QUEUE_ENTRY:
      // an entry held for a multiply still to come
      return v.step == kStepExp && v.queue_count != 0 && v.squares_left != 0;
    case P_LOAD_ADDR:
      // the first cycle of a table entry's A load in the exponent phase
      return v.step == kStepExp && v.load_state == kLoadA && v.load_index == 0 && ((v.load_addr >> 11) & 1);
    case P_STORE_ADDR:
      // the first word of the top table entry, about to be written
      return v.writer_busy && v.write_index == 0 &&
             (v.store_addr & 0xfff) == (0x800 | (((1u << unsigned(c.get("w", 4))) - 1) * len));
    case P_SQUARE_COUNT:
      return v.step == kStepExp && v.squares_left == unsigned(c.get("value", 2));
    case P_RESULT_COPY:
      // word 1 of a PREV operand, in the cycle it is read
      high = 1;
      return v.b_read && v.b_index == 1 && v.b_source == kBsrcPrev;
    case P_LOADER_STATE:
      return v.step == kStepExp && v.load_state == kLoadReady && v.taken != v.written;
    case P_WINDOW_BITS:
      return v.window_answer && v.window_engine == 0 && v.step == kStepExp;
    case P_WINDOW_STATE:
    case P_WINDOW_LOW:
      // the first cycle of the reader's wait for context 0's first engine, before the low word is back
      return v.window_state == kWindowWait && last_window_state != kWindowWait && v.window_engine == 0 &&
             v.step == kStepExp;
    case P_FOLD_SQUARES:
      // in the cycle of the ALU answer that counts the squaring down
      return v.fold_step == kFoldSquare && v.fold_squares_left == unsigned(c.get("value", 2)) && v.fold_answer;
    default:
      return false;
  }
}

// TABLE AND ADDRESS FLIPS

// One flip of a table, window or address register in the target job's
// first attempt, on context 0 and slot 0. The job must complete OK with
// RETRIED and the model's result, the failed attempt counting once in
// CNT_RESIDUE and in CNT_RETRY. With det=length the slot must report LENGTH
// within `within` cycles of the flip, which bounds the entry deadline.
unsigned test_table_flip(const Case& c) {
  BenchOptions options;
  options.seed = c.seed();
  Bench bench(options);
  HubScope scope(bench);
  bench.reset(8);
  RingSetup setup = tb::ring_at(0);
  bench.setup_ring(0, setup);
  bench.enable(true);

  const int point = int(c.get("point", P_QUEUE_ENTRY));
  const uint64_t delay = uint64_t(c.get("delay", 3000));
  const std::string det = c.text("det", "residue");
  const uint64_t within = uint64_t(c.get("within", 0));
  const Descriptor d = build_job(c, bench);
  const int id = bench.add_job(0, d, c.name + " target");
  bench.jobs()[id].expected_flags = 1;
  bench.expect_fault(R_CNT_RETRY);

  uint64_t handoff = 0, flip_cycle = 0;
  int target_ctx = -1;
  bool flipped = false;
  unsigned last_window_state = 0;
  hub.arm = [&]() {
    if (flipped || !handoff || bench.cycle() < handoff + delay) return -1;
    return point;
  };
  hub.poll = [&](int, uint64_t value, uint64_t more, uint64_t& low, uint64_t& high) {
    const Polled v(value, more);
    // FOLD folds on the ALU between one-product chains, with the slot released
    const bool slot_held = !v.slot_free && int(v.slot_ctx) == target_ctx;
    if (target_ctx < 0 || (!slot_held && point != P_FOLD_SQUARES)) return;
    const bool due = flip_due(point, v, c, low, high, last_window_state);
    last_window_state = v.window_state;
    if (!due) {
      low = high = 0;
      return;
    }
    flipped = true;
    flip_cycle = bench.cycle();
    // The bound checkers see the flipped register or the marked command
    // themselves, so they are held off until the design reports it.
    Verilated::lastContextp()->assertOn(false);
    hub.asserts_held = true;
    printf("    flip of point %d, mask %s word %llu, at cycle %llu, %llu after the hand-off\n", point, hex(low).c_str(),
           (unsigned long long)high, (unsigned long long)flip_cycle, (unsigned long long)(flip_cycle - handoff));
  };

  const std::array<uint32_t, 7> before = read_counters(bench);
  const uint64_t limit = 3 * tb::watchdog_bound(d) + 200000;
  bool ran = bench.run_until(
      [&] {
        if (!handoff) {
          for (const Event& e : hub.events) {
            if (e.kind == EV_JOB && uint32_t(e.arg1) == kTargetTag) {
              handoff = e.cycle;
              target_ctx = e.arg0;
            }
          }
        }
        return bench.jobs()[id].completed;
      },
      limit);
  if (hub.asserts_held) {
    Verilated::lastContextp()->assertOn(true);
    hub.asserts_held = false;
  }
  if (!ran) bench.fail("the target did not complete within " + std::to_string(limit) + " cycles");
  ran = ran && bench.run_jobs(2000);

  const Job& job = bench.jobs()[id];
  if (job.completed)
    printf("    completion %s flags %u, %u cycles\n", status_name(job.record.status), job.record.flags, job.record.cycles);
  if (target_ctx != 0) bench.fail("the target ran on context " + std::to_string(target_ctx) + ", the points need 0");
  if (!flipped) bench.fail("the flip was never made");

  // The first detection of the target after the flip
  const Event* first = nullptr;
  for (const Event& e : hub.events) {
    if (flipped && e.kind == EV_DET && e.arg2 == target_ctx && e.cycle >= flip_cycle) {
      first = &e;
      break;
    }
  }
  if (first) {
    printf("    slot %d detection %d at cycle %llu, %llu after the flip\n", first->arg0, first->arg1,
           (unsigned long long)first->cycle, (unsigned long long)(first->cycle - flip_cycle));
  } else if (flipped) {
    bench.fail("no slot detection of the target after the flip");
  }
  const int want_code = det == "length" ? DET_LENGTH : DET_RESIDUE;
  if (first && first->arg1 != want_code)
    bench.fail("detection code " + std::to_string(first->arg1) + ", expected " + std::to_string(want_code));
  if (first && within && first->cycle - flip_cycle > within)
    bench.fail("the detection came " + std::to_string(first->cycle - flip_cycle) + " cycles after the flip, over " +
               std::to_string(within));

  // One failed attempt, counted in CNT_RESIDUE and CNT_RETRY only
  const std::array<uint32_t, 7> after = read_counters(bench);
  for (uint32_t addr = R_CNT_FIRST; addr <= R_CNT_LAST; addr += 4) {
    const unsigned index = (addr - R_CNT_FIRST) / 4;
    const uint32_t rise = after[index] - before[index];
    const uint32_t want = (addr == R_CNT_RESIDUE || addr == R_CNT_RETRY) ? 1 : 0;
    if (rise != want)
      bench.fail("counter at " + hex(addr) + " rose by " + std::to_string(rise) + ", expected " + std::to_string(want));
    if (addr != R_CNT_RETRY) {
      for (uint32_t i = 0; i < rise && bench.expected_count(addr) < after[index]; i++) bench.expect_fault(addr);
    }
  }
  return tb::finish(bench, ran);
}

}  // namespace

void register_table_fault_tests() { test_registry()["fault_table_flip"] = test_table_flip; }
