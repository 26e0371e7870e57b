#include <cstdio>
#include <functional>
#include <random>
#include <string>

#if __has_include("Vozp_pka__Dpi.h")
#include "Vozp_pka__Dpi.h"
#endif
#include "bench.h"
#include "cases.h"
#include "verilated.h"

namespace {

using tb::finish;

const uint8_t kResultFill = 0x5a;

// INJECTION POINTS
enum FmPoint : int { P_ABORT_PENDING = 88, P_SCRUB_REQ = 89 };

enum JobState : unsigned { JOB_RUN = 1 };
enum PoolState : unsigned { POOL_BUSY = 3 };

struct FmHub {
  std::function<int()> arm;
  std::function<void(int, uint64_t, uint64_t&, uint64_t&)> poll;
};

FmHub fm;

struct FmScope {
  FmScope() { fm = FmHub(); }
  ~FmScope() { fm = FmHub(); }
};

}  // namespace

// DPI

extern "C" int ozp_fault_fm_armed() { return fm.arm ? fm.arm() : -1; }

extern "C" void ozp_fault_fm_poll(int point, long long value_lo, long long* mask_lo, long long* mask_hi) {
  uint64_t low = 0, high = 0;
  if (fm.poll) fm.poll(point, uint64_t(value_lo), low, high);
  *mask_lo = (long long)low;
  *mask_hi = (long long)high;
}

namespace {

// MODEXP of s words with the top modulus bit set, R² formed by the ALU
Descriptor modexp(Bench& bench, tb::Placer& placer, unsigned s, unsigned window, unsigned x_bits, uint32_t tag) {
  std::mt19937_64& rng = bench.rng();
  BigNum n = BigNum::add(BigNum::random_bits(64 * s - 1, rng), BigNum::power_of_two(64 * s - 1));
  if (!n.is_odd()) n = BigNum::add(n, BigNum(1));
  const BigNum a = BigNum::random_below(n, rng);
  BigNum x = BigNum::random_bits(x_bits, rng);
  if (x.is_zero()) x = BigNum(1);

  Descriptor d;
  d.set(D_OPCODE, 1, OP_MODEXP);
  d.set(D_FLAGS, 1, 0);
  d.set(D_WINDOW, 1, window);
  d.set(D_TAG, 4, tag);
  d.set(D_NWORDS, 2, s);
  d.set(D_XBITS, 2, x_bits);
  for (unsigned offset = D_PTR_RESULT; offset < 128; offset += 8) d.set(offset, 8, 0x0000000700000000ull);
  const size_t length = 8ull * s;
  d.set(D_PTR_N, 8, placer.place(n.to_be(length), -1));
  d.set(D_PTR_A, 8, placer.place(a.to_be(length), -1));
  d.set(D_PTR_X, 8, placer.place(x.low_bits(x_bits).to_be((x_bits + 7) / 8), -1));
  d.set(D_PTR_RESULT, 8, placer.place(std::vector<uint8_t>(length, kResultFill), -1));
  return d;
}

void report_job(const Job& job) {
  if (!job.completed) {
    printf("    %s: no completion\n", job.label.c_str());
    return;
  }
  printf("    %s: completion %s flags %u, %u cycles\n", job.label.c_str(), status_name(job.record.status),
         job.record.flags, job.record.cycles);
}

// ONE FLIP IN THE FAULT MANAGER

// One MODEXP on one ring. The held abort (point 88) or the scrub request (89)
// of the job's context is flipped `delay` cycles after the context turns
// busy, at the first cycle from there in which the job state is RUN when
// `state` is run, or at once when it is any. The job must complete OK with
// RETRIED and the model's result, and the failed attempt counts once in
// CNT_WDOG and CNT_RETRY.
unsigned test_fm_flip(const Case& c) {
  BenchOptions options;
  options.seed = c.seed();
  Bench bench(options);
  FmScope scope;
  bench.reset(8);
  bench.setup_ring(0, tb::ring_at(0));
  bench.enable(true);
  tb::Placer placer(bench);

  const int point = int(c.get("point", P_ABORT_PENDING));
  const unsigned s = unsigned(c.get("s", 8));
  const uint64_t delay = uint64_t(c.get("delay", 800));
  const std::string state = c.text("state", "run");
  if (point != P_ABORT_PENDING && point != P_SCRUB_REQ) {
    bench.fail("unknown point=" + std::to_string(point));
    return finish(bench, false);
  }
  if (state != "run" && state != "any") {
    bench.fail("unknown state=" + state);
    return finish(bench, false);
  }

  const Descriptor d = modexp(bench, placer, s, unsigned(c.get("w", 4)), unsigned(c.get("xbits", 128)), 0x71);
  const int id = bench.add_job(0, d, c.name);
  bench.jobs()[id].expected_flags = 1;
  bench.expect_fault(R_CNT_WDOG);
  bench.expect_fault(R_CNT_RETRY);

  int ctx = -1;
  uint64_t busy_cycle = 0, flip_cycle = 0;
  fm.arm = [&] { return flip_cycle ? -1 : point; };
  fm.poll = [&](int, uint64_t value, uint64_t& low, uint64_t& high) {
    if (ctx < 0) {
      for (unsigned i = 0; i < 4; i++) {
        if (((value >> (8 * i + 4)) & 3) == POOL_BUSY) {
          ctx = int(i);
          busy_cycle = bench.cycle();
          break;
        }
      }
      return;
    }
    const unsigned job_state = unsigned((value >> (8 * ctx)) & 7);
    if (bench.cycle() < busy_cycle + delay) return;
    if (state == "run" && job_state != JOB_RUN) return;
    low = 1;
    high = uint64_t(ctx);
    flip_cycle = bench.cycle();
    printf("    flip of point %d in context %d at cycle %llu, %llu after it turned busy, job state %u\n", point, ctx,
           (unsigned long long)flip_cycle, (unsigned long long)(flip_cycle - busy_cycle), job_state);
  };

  const bool ran = bench.run_jobs(1000000);
  report_job(bench.jobs()[id]);
  if (!flip_cycle) {
    bench.fail("the flip was never made");
    return finish(bench, false);
  }
  return finish(bench, ran);
}

}  // namespace

void register_fm_fault_tests() { test_registry()["fault_fm_flip"] = test_fm_flip; }
