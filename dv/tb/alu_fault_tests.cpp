#include <array>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#if __has_include("Vozp_pka__Dpi.h")
#include "Vozp_pka__Dpi.h"
#endif
#include "bench.h"
#include "cases.h"
#include "keys.h"
#include "verilated.h"

namespace {

using tb::finish;
using tb::hex;

const uint64_t kDataBase = 0x0000000400000000ull;
const uint8_t kResultFill = 0x5a;
const uint32_t R_CNT_ECC_UNC = 0x034;
const uint32_t R_CNT_RESIDUE = 0x038;

// INJECTION POINTS
// Indices 80 to 89 of ozp_fault_inject and its two word counts
enum UnitPoint : int {
  P_ALU_STATE = 80,
  P_ALU_TOP = 81,
  P_ALU_ZERO = 82,
  P_ALU_DONE = 83,
  P_POOL = 84,
  P_CLEAN = 85,
  P_SCRUB_WORD = 86,
  P_BURST = 87,
  P_COUNT_ALU = 98,
  P_COUNT_STORE = 99,
};

// ALU states and operations as the RTL numbers them
enum AluState : unsigned { A_IDLE = 0, A_READ = 1, A_DRAIN = 2, A_WRITE = 4, A_CHECK = 5, A_RESP = 6, A_ZERO = 7 };
enum AluOp : unsigned { OPC_RDBL = 3, OPC_FINSUB = 4 };
enum PoolState : unsigned { POOL_DIRTY = 0, POOL_SCRUB = 1, POOL_CLEAN = 2, POOL_BUSY = 3 };

// ALU fields of points 80 to 83
struct AluView {
  unsigned state, ctx, op, stop;
  bool owned, rsp;
  explicit AluView(uint64_t v)
      : state(unsigned(v & 15)),
        ctx(unsigned((v >> 8) & 3)),
        op(unsigned((v >> 16) & 15)),
        stop(unsigned((v >> 24) & 15)),
        owned((v >> 4) & 1),
        rsp((v >> 28) & 1) {}
};

// Word counts of the ALU buffer (area 0) and the eight store banks
const unsigned kAreas = 9;

struct UnitHub {
  std::function<int()> arm;
  std::function<void(int, uint64_t, uint64_t, uint64_t&, uint64_t&)> poll;
  int request = -1;
  std::array<int, kAreas> nonzero{};
  std::array<int, kAreas> first{};
  std::array<bool, kAreas> counted{};
};

UnitHub unit;

struct UnitScope {
  UnitScope() { unit = UnitHub(); }
  ~UnitScope() {
    unit = UnitHub();
    Verilated::lastContextp()->assertOn(true);
  }
};

}  // namespace

// DPI

extern "C" int ozp_fault_unit_armed() {
  if (unit.request >= 0) {
    const int request = unit.request;
    unit.request = -1;
    return request;
  }
  return unit.arm ? unit.arm() : -1;
}

extern "C" void ozp_fault_unit_poll(int point, long long value_lo, long long value_hi, long long* mask_lo,
                                    long long* mask_hi) {
  uint64_t low = 0, high = 0;
  if (unit.poll) unit.poll(point, uint64_t(value_lo), uint64_t(value_hi), low, high);
  *mask_lo = (long long)low;
  *mask_hi = (long long)high;
}

extern "C" void ozp_fault_unit_count(int area, int nonzero, int first) {
  if (area < 0 || unsigned(area) >= kAreas) return;
  unit.nonzero[area] = nonzero;
  unit.first[area] = first;
  unit.counted[area] = true;
}

namespace {

// WORD COUNTS

bool count_words(Bench& bench, int request) {
  unit.counted.fill(false);
  unit.request = request;
  for (unsigned i = 0; i < 4 && unit.request >= 0; i++) bench.tick();
  bench.tick();
  const unsigned area = request == P_COUNT_ALU ? 0 : 1;
  if (!unit.counted[area]) {
    bench.fail("word count " + std::to_string(request) + " never ran");
    return false;
  }
  return true;
}

// Nonzero words of the ALU working buffer, checked when the ALU is idle
void check_alu_buffer_zero(Bench& bench, const std::string& when) {
  if (!count_words(bench, P_COUNT_ALU)) return;
  if (unit.nonzero[0])
    bench.fail("ALU working buffer holds " + std::to_string(unit.nonzero[0]) + " nonzero words " + when +
               ", the first at word " + std::to_string(unit.first[0]));
  else printf("    ALU working buffer reads zero %s\n", when.c_str());
}

// Nonzero words of both banks of a context
void check_context_zero(Bench& bench, unsigned ctx, const std::string& when) {
  if (!count_words(bench, P_COUNT_STORE)) return;
  for (unsigned half = 0; half < 2; half++) {
    const unsigned area = 1 + 2 * ctx + half;
    if (unit.nonzero[area])
      bench.fail("context " + std::to_string(ctx) + " bank " + std::to_string(half) + " holds " +
                 std::to_string(unit.nonzero[area]) + " nonzero words " + when + ", the first at word " +
                 hex(unsigned(unit.first[area])));
  }
  if (!unit.nonzero[1 + 2 * ctx] && !unit.nonzero[2 + 2 * ctx])
    printf("    context %u reads zero %s\n", ctx, when.c_str());
}

// JOBS

class Placer {
 public:
  explicit Placer(Bench& bench) : bench_(bench), next_(kDataBase) {}

  uint64_t place(const std::vector<uint8_t>& bytes) {
    const uint64_t addr = ((next_ + 4095) & ~4095ull) + 5;
    bench_.mem().write_bytes(addr, bytes);
    next_ = addr + bytes.size();
    return addr;
  }

 private:
  Bench& bench_;
  uint64_t next_;
};

// MODEXP of s words with the top modulus bit set, R² formed by the ALU
// unless r2n is set
Descriptor modexp(Bench& bench, Placer& placer, unsigned s, unsigned window, unsigned x_bits, bool r2n,
                  uint32_t tag) {
  std::mt19937_64& rng = bench.rng();
  BigNum n = BigNum::add(BigNum::random_bits(64 * s - 1, rng), BigNum::power_of_two(64 * s - 1));
  if (!n.is_odd()) n = BigNum::add(n, BigNum(1));
  const BigNum a = BigNum::random_below(n, rng);
  BigNum x = BigNum::random_bits(x_bits, rng);
  if (x.is_zero()) x = BigNum(1);

  Descriptor d;
  d.set(D_OPCODE, 1, OP_MODEXP);
  d.set(D_FLAGS, 1, r2n ? FLAG_R2N : 0);
  d.set(D_WINDOW, 1, window);
  d.set(D_TAG, 4, tag);
  d.set(D_NWORDS, 2, s);
  d.set(D_XBITS, 2, x_bits);
  for (unsigned offset = D_PTR_RESULT; offset < 128; offset += 8) d.set(offset, 8, 0x0000000700000000ull);
  const size_t length = 8ull * s;
  d.set(D_PTR_N, 8, placer.place(n.to_be(length)));
  d.set(D_PTR_A, 8, placer.place(a.to_be(length)));
  d.set(D_PTR_X, 8, placer.place(x.low_bits(x_bits).to_be((x_bits + 7) / 8)));
  if (r2n) d.set(D_PTR_R2N, 8, placer.place(r_squared(n, s).to_be(length)));
  d.set(D_PTR_RESULT, 8, placer.place(std::vector<uint8_t>(length, kResultFill)));
  return d;
}

BenchOptions tb_options(const Case& c) {
  BenchOptions o;
  o.seed = c.seed();
  return o;
}

void start(Bench& bench, unsigned rings) {
  bench.reset(8);
  for (unsigned ring = 0; ring < rings; ring++) bench.setup_ring(ring, tb::ring_at(ring));
  bench.enable(true);
}

void report_job(const Job& job) {
  if (!job.completed) {
    printf("    %s: no completion\n", job.label.c_str());
    return;
  }
  printf("    %s: completion %s flags %u, %u cycles\n", job.label.c_str(), status_name(job.record.status),
         job.record.flags, job.record.cycles);
}

// Cycles after its owner's fm_stop within which the ALU must answer: a
// store request already presented waits for its grant, which the store bounds
// by its port count.
const uint64_t kStopAnswer = 16;

// AN ALU OPERATION OF A STOPPED CONTEXT

// A MODEXP of 32 words forms R² on the ALU, which takes thousands of cycles.
// Its ring is aborted in the middle of it. The ALU must answer within
// kStopAnswer cycles of the context's stop, the job must end ABORTED and the
// ring must run the next job.
unsigned test_alu_stop(const Case& c) {
  Bench bench(tb_options(c));
  UnitScope scope;
  start(bench, 1);
  Placer placer(bench);
  const unsigned s = unsigned(c.get("s", 32));
  const uint64_t into = uint64_t(c.get("into", 300));
  const int victim = bench.add_job(0, modexp(bench, placer, s, 4, 128, false, 0x51), "R² on the ALU");

  uint64_t busy_since = 0, stop_cycle = 0, answer_cycle = 0;
  unsigned owner = 0;
  bool ready = false;
  unit.arm = [] { return P_ALU_STATE; };
  unit.poll = [&](int, uint64_t value, uint64_t, uint64_t&, uint64_t&) {
    const AluView alu(value);
    const bool rdbl = alu.owned && alu.op == OPC_RDBL && alu.state != A_IDLE && alu.state != A_ZERO;
    if (rdbl && !busy_since) {
      busy_since = bench.cycle();
      owner = alu.ctx;
    }
    if (busy_since && bench.cycle() >= busy_since + into) ready = true;
    if (busy_since && !stop_cycle && ((alu.stop >> owner) & 1)) stop_cycle = bench.cycle();
    if (stop_cycle && !answer_cycle && alu.rsp) answer_cycle = bench.cycle();
  };

  bench.run_until([&] { return ready; }, 200000);
  if (!ready) {
    bench.fail("the ALU never ran R² for " + std::to_string(into) + " cycles");
    return finish(bench, false);
  }
  printf("    R² on the ALU from cycle %llu, CMD.ABORT at %llu\n", (unsigned long long)busy_since,
         (unsigned long long)bench.cycle());
  bench.abort_ring(0);
  bench.run_until([&] { return bench.jobs()[victim].completed; }, 200000);
  report_job(bench.jobs()[victim]);
  if (!stop_cycle) bench.fail("context " + std::to_string(owner) + " was never stopped");
  else if (!answer_cycle) bench.fail("the ALU never answered after the stop");
  else {
    printf("    stop at cycle %llu, ALU answer %llu cycles later\n", (unsigned long long)stop_cycle,
           (unsigned long long)(answer_cycle - stop_cycle));
    if (answer_cycle > stop_cycle + kStopAnswer)
      bench.fail("the ALU answered " + std::to_string(answer_cycle - stop_cycle) + " cycles after its owner's stop, over " +
                 std::to_string(kStopAnswer));
  }

  unit.arm = nullptr;
  bench.set_ring_enable(0, true);
  bench.add_job(0, modexp(bench, placer, 4, 3, 64, false, 0x52), "after the abort");
  const bool ran = bench.run_jobs(400000);
  if (ran) check_alu_buffer_zero(bench, "at the end");
  return finish(bench, ran);
}

// ALU FLIPS IN A MODEXP

// Runs one MODEXP whose R² the ALU forms, with a flip made by `decide` from the
// ALU's state. The job must complete OK, with RETRIED and an ALU answer after
// the flip when `retried`. With `check_wipe` the buffer must read zero once
// the ALU is idle again.
unsigned run_alu_flip(const Case& c, int point, bool retried, uint32_t counter,
                      const std::function<uint64_t(const AluView&, uint64_t)>& decide, bool check_wipe) {
  Bench bench(tb_options(c));
  UnitScope scope;
  start(bench, 1);
  Placer placer(bench);
  const unsigned s = unsigned(c.get("s", 8));
  const int id = bench.add_job(0, modexp(bench, placer, s, 4, unsigned(c.get("xbits", 128)), false, 0x61), c.name);
  if (retried) {
    bench.jobs()[id].expected_flags = 1;
    bench.expect_fault(R_CNT_RETRY);
    if (counter) bench.expect_fault(counter);
  }

  // The ALU's checker and the sequencer's checker compare the flipped state
  // with their own copies, so assertions are held off from the flip until two
  // cycles after the ALU's next answer.
  uint64_t flip_cycle = 0, idle_after = 0, answer_cycle = 0;
  unit.arm = [&] { return point; };
  unit.poll = [&](int, uint64_t value, uint64_t high_value, uint64_t& low, uint64_t&) {
    const AluView alu(value);
    if (flip_cycle) {
      if (!answer_cycle && alu.rsp) answer_cycle = bench.cycle();
      if (answer_cycle && bench.cycle() == answer_cycle + 2) Verilated::lastContextp()->assertOn(true);
      if (!idle_after && alu.state == A_IDLE && !alu.owned) idle_after = bench.cycle();
      return;
    }
    const uint64_t mask = decide(alu, high_value);
    if (!mask) return;
    low = mask;
    flip_cycle = bench.cycle();
    if (retried) Verilated::lastContextp()->assertOn(false);
    printf("    flip of point %d (state %u, op %u, value %s) by %s at cycle %llu\n", point, alu.state, alu.op,
           hex(high_value).c_str(), hex(mask).c_str(), (unsigned long long)flip_cycle);
  };

  bench.run_until([&] { return (idle_after != 0 && (answer_cycle != 0 || !retried)) || bench.jobs()[id].completed; },
                  400000);
  if (retried && !answer_cycle) bench.fail("the ALU never answered after the flip");
  if (!flip_cycle) {
    bench.fail("the flip was never made");
    return finish(bench, false);
  }
  if (check_wipe) {
    if (!idle_after) bench.fail("the ALU never went idle after the flip");
    else check_alu_buffer_zero(bench, "after the wipe that followed the flip");
  }
  unit.arm = nullptr;
  const bool ran = bench.run_jobs(800000);
  report_job(bench.jobs()[id]);
  return finish(bench, ran);
}

// IDLE moved to WRITE right after R² is written. The spurious write pass would
// zero R² in the store. The ALU must answer the last owner with a detection
// before any store write, so the job retries and completes OK.
unsigned test_alu_idle(const Case& c) {
  const uint64_t mask = uint64_t(c.get("mask", A_WRITE));
  bool seen_rdbl = false;
  return run_alu_flip(c, P_ALU_STATE, true, R_CNT_RESIDUE,
                      [&](const AluView& alu, uint64_t) -> uint64_t {
                        if (alu.owned && alu.op == OPC_RDBL) seen_rdbl = true;
                        return (seen_rdbl && alu.state == A_IDLE && !alu.owned) ? mask : 0;
                      },
                      false);
}

// An unused state code in the middle of R². The ALU must answer with a
// detection at once, and the job retries.
unsigned test_alu_illegal(const Case& c) {
  const uint64_t mask = uint64_t(c.get("mask", 8));
  return run_alu_flip(c, P_ALU_STATE, true, R_CNT_RESIDUE,
                      [&](const AluView& alu, uint64_t) -> uint64_t {
                        return (alu.owned && alu.op == OPC_RDBL && alu.state == A_READ) ? mask : 0;
                      },
                      false);
}

// The write pass count of R² jumps past its length, so the write pass never
// ends. The ALU's dwell limit must end the operation with a detection, and
// the job retries.
unsigned test_alu_stuck(const Case& c) {
  const uint64_t mask = uint64_t(c.get("mask", 128));
  return run_alu_flip(c, P_ALU_DONE, true, R_CNT_RESIDUE,
                      [&](const AluView& alu, uint64_t done) -> uint64_t {
                        return (alu.owned && alu.op == OPC_RDBL && alu.state == A_WRITE && done >= 2) ? mask : 0;
                      },
                      true);
}

// The highest written word of R² is cleared in its response cycle, so the
// wipe that follows would cover word 0 only. Every buffer word must read zero
// once the ALU is idle again, and the job is not disturbed.
unsigned test_alu_wipe_top(const Case& c) {
  return run_alu_flip(c, P_ALU_TOP, false, 0,
                      [&](const AluView& alu, uint64_t top) -> uint64_t {
                        return (alu.op == OPC_RDBL && alu.state == A_RESP && top >= 2) ? top : 0;
                      },
                      true);
}

// The wipe counter jumps ahead by `mask` early in the wipe after R², which
// would skip the words between. Every buffer word must read zero once the ALU
// is idle again.
unsigned test_alu_wipe_count(const Case& c) {
  const uint64_t mask = uint64_t(c.get("mask", 4));
  return run_alu_flip(c, P_ALU_ZERO, false, 0,
                      [&](const AluView& alu, uint64_t zero) -> uint64_t {
                        return (alu.op == OPC_RDBL && alu.state == A_ZERO && zero == 1) ? mask : 0;
                      },
                      true);
}

// SCRUB

// Rings 1 to 3 hold long jobs, so their contexts stay busy. A short first job
// on ring 0 takes the fourth context, and a second job waits behind it. When
// the first job is released its context is scrubbed, and the flip falls in
// that scrub. The second job can then take no context but the scrubbed one.
struct ScrubJobs {
  int first = -1, second = -1;
};

ScrubJobs submit_scrub_jobs(Bench& bench, Placer& placer) {
  ScrubJobs jobs;
  jobs.first = bench.add_job(0, modexp(bench, placer, 8, 4, 128, true, 0x71), "first job");
  for (unsigned ring = 1; ring < 4; ring++)
    bench.add_job(ring, modexp(bench, placer, 16, 4, 1024, true, 0x70 + 0x100 * ring), "ring " + std::to_string(ring));
  jobs.second = bench.add_job(0, modexp(bench, placer, 8, 4, 128, true, 0x72), "second job");
  auto fetched = [&] {
    for (unsigned id = 0; id < 4; id++) {
      if (!bench.jobs()[id].fetched) return false;
    }
    return true;
  };
  bench.run_until(fetched, 100000);
  if (!fetched()) bench.fail("the four first jobs were never fetched");
  return jobs;
}

// Context whose pool state first reads SCRUB, and the cycle it did
struct ScrubWatch {
  int ctx = -1;
  uint64_t since = 0;
  void see(uint64_t value, uint64_t cycle) {
    for (unsigned c = 0; c < 4 && ctx < 0; c++) {
      if (((value >> (8 * c)) & 3) == POOL_SCRUB) {
        ctx = int(c);
        since = cycle;
      }
    }
  }
  unsigned pool(uint64_t value) const { return unsigned((value >> (8 * ctx)) & 3); }
};

void report_jobs(Bench& bench) {
  for (const Job& job : bench.jobs()) report_job(job);
}

// The scrubbed context's pool state flips from SCRUB to CLEAN. A context must
// not be offered while the store scrubs it, so the second job waits for the
// end of the scrub and completes OK, and the context is zero in between.
unsigned test_scrub_pool(const Case& c) {
  Bench bench(tb_options(c));
  UnitScope scope;
  start(bench, 4);
  Placer placer(bench);
  const uint64_t into = uint64_t(c.get("into", 200));
  submit_scrub_jobs(bench, placer);

  ScrubWatch watch;
  uint64_t flip_cycle = 0, alloc_cycle = 0;
  unit.arm = [] { return P_POOL; };
  unit.poll = [&](int, uint64_t value, uint64_t, uint64_t& low, uint64_t& high) {
    watch.see(value, bench.cycle());
    if (watch.ctx < 0) return;
    if (flip_cycle && !alloc_cycle && ((value >> 36) & 1)) alloc_cycle = bench.cycle();
    if (!flip_cycle && watch.pool(value) == POOL_SCRUB && bench.cycle() >= watch.since + into) {
      low = 3;
      high = uint64_t(watch.ctx);
      flip_cycle = bench.cycle();
    }
  };
  bench.run_until([&] { return alloc_cycle != 0; }, 200000);
  if (!flip_cycle) {
    bench.fail("no context was seen in its scrub");
    return finish(bench, false);
  }
  printf("    scrub of context %d from cycle %llu, pool flipped to CLEAN at %llu, next allocation %llu cycles later\n",
         watch.ctx, (unsigned long long)watch.since, (unsigned long long)flip_cycle,
         (unsigned long long)(alloc_cycle - flip_cycle));
  unit.arm = nullptr;
  const bool ran = bench.run_jobs(2000000);
  report_jobs(bench);
  return finish(bench, ran);
}

// ctx_clean of the scrubbed context is held high for one cycle early in its
// scrub, and the waiting second job is allocated to it. Its store accesses
// during the scrub are detections, and the scrub outlasts the drain and
// restart, so both attempts fail: FAULT_ECC after one retry, nothing written.
unsigned test_scrub_alloc(const Case& c) {
  Bench bench(tb_options(c));
  UnitScope scope;
  start(bench, 4);
  Placer placer(bench);
  const uint64_t into = uint64_t(c.get("into", 20));
  const ScrubJobs jobs = submit_scrub_jobs(bench, placer);
  const uint32_t unc_before = bench.reg_read(R_CNT_ECC_UNC);
  bench.jobs()[jobs.second].forced_status = ST_FAULT_ECC;
  bench.jobs()[jobs.second].expected_flags = 1;
  bench.expect_fault(R_CNT_RETRY);

  ScrubWatch watch;
  uint64_t flip_cycle = 0, alloc_cycle = 0;
  int alloc_ctx = -1;
  unit.arm = [] { return P_CLEAN; };
  unit.poll = [&](int, uint64_t value, uint64_t, uint64_t& low, uint64_t&) {
    watch.see(value, bench.cycle());
    if (watch.ctx < 0) return;
    if (flip_cycle && !alloc_cycle && ((value >> 36) & 1)) {
      alloc_cycle = bench.cycle();
      alloc_ctx = int((value >> 40) & 3);
    }
    if (!flip_cycle && watch.pool(value) == POOL_SCRUB && bench.cycle() >= watch.since + into) {
      // The checkers compare ctx_clean with the scrub, so they are held off
      // around the cycle of the force.
      Verilated::lastContextp()->assertOn(false);
      low = 1ull << watch.ctx;
      flip_cycle = bench.cycle();
    } else if (flip_cycle && bench.cycle() == flip_cycle + 2) {
      Verilated::lastContextp()->assertOn(true);
    }
  };
  bench.run_until([&] { return alloc_cycle != 0; }, 200000);
  if (!flip_cycle) {
    bench.fail("no context was seen in its scrub");
    return finish(bench, false);
  }
  printf("    scrub of context %d from cycle %llu, ctx_clean forced at %llu, second job allocated to context %d at %llu\n",
         watch.ctx, (unsigned long long)watch.since, (unsigned long long)flip_cycle, alloc_ctx,
         (unsigned long long)alloc_cycle);
  if (alloc_ctx != watch.ctx) bench.fail("the second job was not allocated to the context being scrubbed");
  unit.arm = nullptr;
  const bool ran = bench.run_jobs(2000000);
  report_jobs(bench);
  const uint32_t unc = bench.reg_read(R_CNT_ECC_UNC) - unc_before;
  printf("    CNT_ECC_UNC counted %u accesses during the scrub\n", unc);
  if (unc < 2) bench.fail("fewer than two accesses during the scrub were counted, one per attempt at least");
  for (uint32_t i = 0; i < unc; i++) bench.expect_count(R_CNT_ECC_UNC);
  const Job& job = bench.jobs()[jobs.second];
  const uint64_t addr = job.desc.ptr(D_PTR_RESULT), length = 8ull * job.desc.n_words();
  if (bench.mem().read_bytes(addr, length) != std::vector<uint8_t>(length, kResultFill))
    bench.fail("second job's result memory changed");
  return finish(bench, ran);
}

// The scrub address of the first bank jumps ahead by `mask` when it reaches
// word `at` in the scrub after a job, which would skip the words between
// (by default n', N and X of the job).
// Both banks must read zero after the scrub. The restart is reported once as
// an access during the scrub, which counts in CNT_ECC_UNC.
unsigned test_scrub_word(const Case& c) {
  Bench bench(tb_options(c));
  UnitScope scope;
  start(bench, 1);
  Placer placer(bench);
  const uint64_t mask = uint64_t(c.get("mask", 0x100));
  const uint64_t at = uint64_t(c.get("at", 0x410));
  const int first = bench.add_job(0, modexp(bench, placer, 16, 4, 256, true, 0x75), "first job");
  bench.run_until([&] { return bench.jobs()[first].fetched; }, 100000);
  const uint32_t unc_before = bench.reg_read(R_CNT_ECC_UNC);

  // The job runs in context 0, the lowest clean one, so its scrub is the
  // next start of bank 0.
  uint64_t flip_cycle = 0, idle_cycle = 0;
  bool was_busy = false;
  unit.arm = [] { return P_SCRUB_WORD; };
  unit.poll = [&](int, uint64_t value, uint64_t high_value, uint64_t& low, uint64_t& high) {
    const bool busy = (value & 3) != 0;
    if (!flip_cycle && (value & 1) && (high_value & 0x7ff) == at) {
      low = mask;
      high = 0;
      flip_cycle = bench.cycle();
    } else if (flip_cycle && busy) {
      was_busy = true;
    } else if (flip_cycle && was_busy && !busy && !idle_cycle) {
      idle_cycle = bench.cycle();
    }
  };
  bench.run_until([&] { return idle_cycle != 0; }, 400000);
  unit.arm = nullptr;
  if (!flip_cycle) {
    bench.fail("the scrub of context 0 never reached word " + hex(at));
    return finish(bench, false);
  }
  if (!idle_cycle) {
    bench.fail("the scrub of context 0 never ended");
    return finish(bench, false);
  }
  printf("    scrub address flipped at cycle %llu, banks idle %llu cycles later\n", (unsigned long long)flip_cycle,
         (unsigned long long)(idle_cycle - flip_cycle));
  bench.ticks(8);
  check_context_zero(bench, 0, "after its scrub");
  bench.run_jobs(400000);
  report_job(bench.jobs()[first]);
  const uint32_t unc = bench.reg_read(R_CNT_ECC_UNC) - unc_before;
  if (unc != 1) bench.fail("CNT_ECC_UNC counted " + std::to_string(unc) + " for the restart, expected 1");
  for (uint32_t i = 0; i < unc; i++) bench.expect_count(R_CNT_ECC_UNC);

  bench.add_job(0, modexp(bench, placer, 8, 4, 128, true, 0x76), "after the scrub");
  return finish(bench, bench.run_jobs(400000));
}

// WATCHDOG ALLOWANCE

// A DMA burst of the job's context in the cycle of its wd_start. The bound
// must be the architecture note's plus one WD_ALLOW for that burst and one for
// every operand read burst offered before it.
unsigned test_burst_at_start(const Case& c) {
  Bench bench(tb_options(c));
  UnitScope scope;
  start(bench, 1);
  const uint32_t allow = uint32_t(c.get("allow", 1000));
  bench.reg_write(R_WD_ALLOW, allow);
  Placer placer(bench);
  const Descriptor d = modexp(bench, placer, unsigned(c.get("s", 8)), 4, 128, true, 0x81);
  const int id = bench.add_job(0, d, c.name);

  uint64_t start_cycle = 0;
  bool checked = false;
  unsigned ctx = 0;
  unit.arm = [] { return P_BURST; };
  unit.poll = [&](int, uint64_t value, uint64_t bounds, uint64_t& low, uint64_t&) {
    if (!start_cycle && (value & 1)) {
      start_cycle = bench.cycle();
      ctx = unsigned((value >> 8) & 3);
      low = 1ull << ctx;
      return;
    }
    if (start_cycle && !checked && bench.cycle() > start_cycle && ctx < 2) {
      checked = true;
      const uint64_t bound = (bounds >> (32 * ctx)) & 0xffffffffull;
      uint64_t early = 0;
      const uint64_t fetch = bench.jobs()[id].fetch_cycle;
      for (const AddressRecord& r : bench.address_log())
        early += !r.write && r.valid_cycle <= start_cycle && r.accept_cycle != fetch;
      const uint64_t want = tb::watchdog_bound(d) + allow * (early + 1);
      printf("    wd_start of context %u at cycle %llu with a burst after %llu read bursts, bound %llu, expected %llu\n",
             ctx, (unsigned long long)start_cycle, (unsigned long long)early, (unsigned long long)bound,
             (unsigned long long)want);
      if (bound != want) bench.fail("bound " + std::to_string(bound) + " after a burst at wd_start, expected " +
                                    std::to_string(want));
    }
  };
  const bool ran = bench.run_jobs(400000);
  if (!start_cycle) bench.fail("no wd_start seen");
  else if (!checked) bench.fail("the job ran in context " + std::to_string(ctx) + ", whose bound is not polled");
  return finish(bench, ran);
}

}  // namespace

void register_alu_fault_tests() {
  test_registry()["fault_alu_stop"] = test_alu_stop;
  test_registry()["fault_alu_idle"] = test_alu_idle;
  test_registry()["fault_alu_illegal"] = test_alu_illegal;
  test_registry()["fault_alu_stuck"] = test_alu_stuck;
  test_registry()["fault_alu_wipe_top"] = test_alu_wipe_top;
  test_registry()["fault_alu_wipe_count"] = test_alu_wipe_count;
  test_registry()["fault_scrub_pool"] = test_scrub_pool;
  test_registry()["fault_scrub_alloc"] = test_scrub_alloc;
  test_registry()["fault_scrub_word"] = test_scrub_word;
  test_registry()["fault_burst_at_start"] = test_burst_at_start;
}
