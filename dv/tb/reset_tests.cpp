#include <algorithm>
#include <array>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
#include "cases.h"
#include "keys.h"
#include "verilated.h"

namespace {

using tb::build_crt;
using tb::crt_spec;
using tb::CrtSpec;
using tb::hex;
using tb::Placer;
using tb::ring_at;

const uint64_t kScrubMax = 12289;  // scrub_done after scrub_req, at most
const uint64_t kInitLimit = kScrubMax + 2000;

// Array size of the model under test, given by make as +num_pe=
unsigned build_num_pe() {
  const std::string match = Verilated::defaultContextp()->commandArgsPlusMatch("num_pe=");
  return match.empty() ? 8 : unsigned(std::stoul(match.substr(std::strlen("+num_pe="))));
}

uint64_t open_cycles(Bench& bench) {
  uint64_t total = 10000;
  for (const Job& job : bench.jobs()) {
    if (!job.completed && !job.lost) total += tb::job_cycles(job.desc);
  }
  return total;
}

// Polls the store until every context reads zero. The NUM_PE 2 build has no
// store access, and there the check is left to the reuse of every context.
void wait_contexts_zero(Bench& bench, const std::string& when) {
  if (build_num_pe() != 8) return;
  const uint64_t start = bench.cycle();
  std::array<unsigned, 4> dirty{};
  for (;;) {
    if (!tb::context_dirty_words(bench, &dirty)) {
      bench.fail("store access module missing from the NUM_PE 8 build");
      return;
    }
    unsigned total = dirty[0] + dirty[1] + dirty[2] + dirty[3];
    if (!total) return;
    if (bench.cycle() > start + kScrubMax || bench.stuck()) {
      bench.fail("contexts still hold " + std::to_string(dirty[0]) + ", " + std::to_string(dirty[1]) + ", " +
                 std::to_string(dirty[2]) + " and " + std::to_string(dirty[3]) + " nonzero words " +
                 std::to_string(kScrubMax) + " cycles " + when);
      return;
    }
    bench.ticks(128);
  }
}

// Register state right after a block reset
void check_reset_values(Bench& bench, uint64_t reset_end) {
  const uint32_t cycles = bench.reg_read(R_CYCLE_LO);
  if (cycles > bench.last_read_accept() - reset_end + 1)
    bench.fail("CYCLE_LO reads " + std::to_string(cycles) + " at " + std::to_string(bench.last_read_accept() - reset_end) +
               " cycles after reset");
  for (unsigned ring = 0; ring < 8; ring++) {
    for (uint32_t offset : {RR_SQ_BASE_LO, RR_SQ_BASE_HI, RR_CQ_BASE_LO, RR_CQ_BASE_HI, RR_SIZE, RR_CTRL, RR_STATUS,
                            RR_SQ_TAIL, RR_SQ_HEAD, RR_CQ_HEAD, RR_CQ_TAIL}) {
      const uint32_t value = bench.reg_read(ring_reg(ring, offset)), expected = offset == RR_SIZE ? 0x0101 : 0;
      if (value != expected)
        bench.fail("ring " + std::to_string(ring) + " register +" + hex(offset) + " is " + hex(value) + " after reset");
    }
  }
  for (uint32_t addr : {R_CTRL, R_INT_STATUS, R_INT_ENABLE}) {
    uint32_t value = bench.reg_read(addr);
    if (value) bench.fail("register " + hex(addr) + " is " + hex(value) + " after reset");
  }
  for (uint32_t addr = R_CNT_FIRST; addr <= R_CNT_LAST; addr += 4) {
    uint32_t value = bench.reg_read(addr);
    if (value) bench.fail("fault counter " + hex(addr) + " is " + std::to_string(value) + " after reset");
  }
}

// Resets the block for `cycles` rising edges of clk with an access in the
// first cycle after, then polls STATUS until INIT_DONE reads 1. It must read
// 0 first.
void reset_and_init(Bench& bench, unsigned cycles) {
  const uint64_t reset_end = bench.cycle() + cycles;
  bench.reset(cycles, true);
  check_reset_values(bench, reset_end);
  const uint64_t start = bench.cycle();
  uint32_t status = bench.reg_read(R_STATUS);
  if (status & 2) bench.fail("STATUS.INIT_DONE reads 1 right after reset, before the scrub");
  while (!(status & 2) && !bench.stuck() && bench.cycle() < start + kInitLimit) {
    bench.ticks(64);
    status = bench.reg_read(R_STATUS);
  }
  if (!(status & 2)) bench.fail("STATUS.INIT_DONE still 0 " + std::to_string(kInitLimit) + " cycles after reset");
  else printf("    INIT_DONE read 1 at %llu cycles after reset\n", (unsigned long long)(bench.last_read_accept() - reset_end));
}

// CRT ABORT SWEEP

struct SweepSetup {
  unsigned ring;
  unsigned latency;
  CrtSpec spec;
  unsigned follow_bits;  // exponent bits of the jobs after the abort
};

const unsigned kFollowRings = 4;

BenchOptions sweep_options(const Case& c) {
  BenchOptions o;
  o.seed = c.seed();
  o.bp = Backpressure();
  o.lite_delay = 0;
  o.lite_ready = 1.0;
  o.trace_jobs = c.get("trace", 0);
  return o;
}

// An aborted job that failed its verification once: RETRIED with one restart
// and one or two verification counts, or neither with at most one count (a
// detection in the abort's cycle is counted).
void accept_abort_counts(Bench& bench, const Job& job, uint32_t* verify, uint32_t* retry) {
  *verify = bench.reg_read(R_CNT_VERIFY);
  *retry = bench.reg_read(R_CNT_RETRY);
  const bool retried = job.record.flags & 1;
  const bool own_status = job.record.status == ST_FAULT_VERIFY;
  bool counts_ok = *retry == (retried ? 1u : 0u);
  if (own_status) counts_ok &= retried && *verify == 2;
  else counts_ok &= retried ? (*verify == 1 || *verify == 2) : *verify <= 1;
  if (!counts_ok) {
    bench.fail(job.label + ": " + status_name(job.record.status) + (retried ? " with" : " without") +
               " RETRIED and CNT_VERIFY " + std::to_string(*verify) + ", CNT_RETRY " + std::to_string(*retry));
    return;
  }
  for (uint32_t i = 0; i < *verify; i++) bench.expect_fault(R_CNT_VERIFY);
  if (*retry) bench.expect_fault(R_CNT_RETRY);
}

// After the abort, the aborted ring is enabled again and rings 0 to 3 take one
// MODEXP each. Four jobs in flight at once hold every context, the aborted one
// included, so its reuse passes the bound checker of clean contexts.
void run_follow_jobs(Bench& bench, const SweepSetup& setup) {
  Placer placer(bench, false, 0x0000000300000000ull);
  std::vector<int> ids;
  for (unsigned ring = 0; ring < kFollowRings; ring++) {
    if (ring != setup.ring) bench.setup_ring(ring, ring_at(ring));
  }
  bench.set_ring_enable(setup.ring, true);
  for (unsigned i = 0; i < kFollowRings; i++) {
    const unsigned ring = (setup.ring + i) % kFollowRings;
    ids.push_back(bench.add_job(ring, tb::random_modexp(bench, placer, 1, 2, setup.follow_bits, true),
                                "MODEXP after the abort, ring " + std::to_string(ring)));
  }
  if (!bench.run_jobs(open_cycles(bench))) return;
  uint64_t last_fetch = 0, first_end = ~0ull;
  for (int id : ids) {
    last_fetch = std::max(last_fetch, bench.jobs()[id].fetch_cycle);
    first_end = std::min(first_end, bench.jobs()[id].cpl_aw_cycle);
  }
  if (last_fetch >= first_end)
    bench.fail("the jobs after the abort were never all in flight together, lengthen their exponents");
}

struct SweepResult {
  uint64_t fetch = 0, span = 0;
  std::string text;
  unsigned errors = 0;
};

// One run of the job from reset. With abort set, CMD.ABORT is handshaken
// command_at cycles after the descriptor's AR handshake.
SweepResult sweep_run(const Case& c, const SweepSetup& setup, bool abort, uint64_t fetch_expected,
                      uint64_t command_at) {
  SweepResult result;
  Bench bench(sweep_options(c));
  bench.mem().latency = setup.latency;
  bench.reset(8);
  bench.setup_ring(setup.ring, ring_at(setup.ring));
  bench.enable(true);
  Placer placer(bench, true);
  const Descriptor d = build_crt(bench, placer, setup.spec);
  const int id = bench.add_job(setup.ring, d, abort ? "aborted CRT job" : "reference CRT job");
  const uint64_t limit = 2 * tb::job_cycles(d) + 20000;

  if (!abort) {
    Job& job = bench.jobs()[id];
    job.expected_flags = 1;
    for (int attempt = 0; attempt < 2; attempt++) bench.expect_fault(R_CNT_VERIFY);
    bench.expect_fault(R_CNT_RETRY);
    const bool ran = bench.run_jobs(limit);
    const Job& done = bench.jobs()[id];
    if (done.fetched && done.expect.status != ST_FAULT_VERIFY)
      bench.fail("the model gives " + std::string(status_name(done.expect.status)) +
                 " for the job with qinv + 1, not FAULT_VERIFY");
    if (done.completed) {
      result.fetch = done.fetch_cycle;
      result.span = done.cpl_aw_cycle - done.fetch_cycle;
    }
    result.errors = tb::finish(bench, ran);
    return result;
  }

  bench.run_until([&] { return bench.jobs()[id].fetched; }, limit);
  const uint64_t fetch = bench.jobs()[id].fetch_cycle;
  if (fetch != fetch_expected)
    bench.fail("descriptor AR at cycle " + std::to_string(fetch) + ", the reference run had it at " +
               std::to_string(fetch_expected));
  const uint64_t target = fetch + command_at;
  bench.run_until([&] { return bench.cycle() >= target; }, limit);
  if (bench.cycle() != target || bench.host_busy()) bench.fail("register driver not idle at the abort cycle");
  bench.abort_ring(setup.ring);
  Job& job = bench.jobs()[id];
  if (job.command_cycle != target)
    bench.fail("CMD.ABORT handshaken at +" + std::to_string(job.command_cycle - fetch) + ", aimed at +" +
               std::to_string(command_at));
  job.flags_either = true;

  bench.run_until([&] { return bench.jobs()[id].completed || bench.stuck(); }, limit);
  const Job& done = bench.jobs()[id];
  uint32_t verify = 0, retry = 0;
  if (!done.completed) {
    bench.fail("no completion within " + std::to_string(limit) + " cycles of the descriptor read");
  } else {
    accept_abort_counts(bench, done, &verify, &retry);
    if (bench.reg_read(ring_reg(setup.ring, RR_CTRL)) & 1) bench.fail("ring CTRL.ENABLE still set after CMD.ABORT");
    wait_contexts_zero(bench, "after the aborted job's completion");
  }
  char text[200];
  snprintf(text, sizeof text, "abort at +%llu: %s%s, CNT_VERIFY %u, CNT_RETRY %u, completion AW at +%llu",
           (unsigned long long)command_at, done.completed ? status_name(done.record.status) : "no completion",
           done.completed && (done.record.flags & 1) ? " RETRIED" : "", verify, retry,
           (unsigned long long)(done.cpl_aw_cycle - fetch));
  result.text = text;
  if (done.completed) run_follow_jobs(bench, setup);
  result.errors = tb::finish(bench, done.completed);
  return result;
}

// A CRT job whose qinv is one too large fails its verification in both
// attempts. A reference run measures the span of its two attempts, and then
// one run from reset per offset writes CMD.ABORT that many cycles before the
// middle of the span.
unsigned test_crt_abort_sweep(const Case& c) {
  SweepSetup setup;
  setup.ring = std::min(unsigned(c.get("ring", 3)), kFollowRings - 1);
  setup.latency = unsigned(c.get("latency", 30));
  const long before_first = c.get("from", 70), before_last = c.get("to", 30);

  // key and message from their own generator, so every run's bench sees the same draws
  std::mt19937_64 operands(c.seed() ^ 0x5eedull);
  KeyRequest request;
  request.p_bits = unsigned(c.get("pbits", 109));
  request.q_bits = unsigned(c.get("qbits", 106));
  request.p_above_q = request.p_bits >= request.q_bits;
  CrtKey key = make_crt_key(operands, request);
  key.qinv = BigNum::mod(BigNum::add(key.qinv, BigNum(1)), key.p);
  setup.spec = crt_spec(key, BigNum::random_below(key.n, operands), unsigned(c.get("w", 3)),
                        FLAG_R2N | FLAG_R2P | FLAG_R2Q);
  setup.follow_bits = unsigned(c.get("followbits", 128));

  SweepResult reference = sweep_run(c, setup, false, 0, 0);
  printf("    reference: p %u bits, q %u bits, descriptor AR at cycle %llu, two attempts span %llu cycles\n",
         key.p.bit_length(), key.q.bit_length(), (unsigned long long)reference.fetch,
         (unsigned long long)reference.span);
  unsigned errors = reference.errors;
  if (!reference.span) {
    printf("    ERROR: the reference run gave no span\n");
    return errors + 1;
  }
  const uint64_t middle = reference.span / 2;
  for (long before = before_first; before >= before_last; before--) {
    SweepResult run = sweep_run(c, setup, true, reference.fetch, middle - uint64_t(before));
    printf("    %ld before the middle, %s%s\n", before, run.text.c_str(), run.errors ? " FAILED" : "");
    errors += run.errors;
  }
  return errors;
}

// ONE-CYCLE RESET

// Jobs checked against the model: a MODEXP and a CRT job on the given rings
void add_checked_jobs(Bench& bench, Placer& placer, unsigned modexp_ring, unsigned crt_ring, const std::string& when) {
  std::mt19937_64& rng = bench.rng();
  bench.add_job(modexp_ring, tb::random_modexp(bench, placer, 4, 3, 200, rng() % 2), "MODEXP " + when);
  KeyRequest request;
  request.p_bits = 100 + unsigned(rng() % 28);
  request.q_bits = 100 + unsigned(rng() % 28);
  request.p_above_q = rng() % 2;
  const CrtKey key = make_crt_key(rng, request);
  CrtSpec spec = crt_spec(key, BigNum::random_below(key.n, rng), 1 + unsigned(rng() % 5), uint8_t((rng() % 8) << 1));
  bench.add_job(crt_ring, build_crt(bench, placer, spec), "CRT " + when);
}

// rst_n low for exactly one rising edge of clk, from random initial state at
// power-up, or with jobs of several rings in flight (at=traffic). Each reset
// is followed by a register read and write in its first cycle.
unsigned test_reset_one_cycle(const Case& c) {
  BenchOptions o;
  o.seed = c.seed();
  o.bp = Backpressure{0.7, 0.7, 0.7, 0.7, 0.7, 0.0, 0};
  o.trace_jobs = c.get("trace", 0);
  Bench bench(o);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const bool in_traffic = c.text("at", "power") == "traffic";

  // The power-up reset of the traffic case is a long one, so that a failure
  // belongs to the reset in mid-traffic.
  reset_and_init(bench, in_traffic ? 8 : 1);

  if (in_traffic) {
    // jobs on four rings, reset once three of them are in flight
    for (unsigned ring = 0; ring < 4; ring++) bench.setup_ring(ring, ring_at(ring));
    bench.enable(true);
    for (unsigned ring = 0; ring < 4; ring += 2) add_checked_jobs(bench, placer, ring, ring + 1, "before reset");
    auto in_flight = [&] {
      unsigned count = 0;
      for (const Job& job : bench.jobs()) count += job.fetched && !job.completed;
      return count;
    };
    bench.run_until([&] { return in_flight() >= 3; }, open_cycles(bench));
    bench.run_until([] { return false; }, 200 + rng() % 6000);
    const unsigned flying = in_flight();
    printf("    one-cycle reset at cycle %llu with %u jobs in flight\n", (unsigned long long)bench.cycle(), flying);
    if (flying < 2) bench.fail("fewer than two jobs in flight at the reset");
    reset_and_init(bench, 1);
  }

  for (unsigned ring = 0; ring < 2; ring++) bench.setup_ring(ring, ring_at(ring));
  bench.enable(true);
  add_checked_jobs(bench, placer, 0, 1, "after reset");
  const bool ran = bench.run_jobs(open_cycles(bench));
  if (ran) wait_contexts_zero(bench, "after the last completion");
  return tb::finish(bench, ran);
}

}  // namespace

void register_reset_tests() {
  test_registry()["crt_abort_sweep"] = test_crt_abort_sweep;
  test_registry()["reset_one_cycle"] = test_reset_one_cycle;
}
