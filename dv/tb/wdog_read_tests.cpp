#include <algorithm>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
#include "cases.h"
#include "ref_openssl.h"

namespace {

using tb::finish;
using tb::hex;
using tb::Placer;

const uint64_t kWaitingBase = 0x0000000200000000ull;  // ring 0's operands
const uint64_t kWaitingEnd = 0x0000000280000000ull;
const uint64_t kFetchedBase = 0x0000000280000000ull;  // operands of the other rings
const uint64_t kJobLimit = 600000;
const uint64_t kFollow = 4;  // most cycles from an AR handshake to a queued AR's VALID
const unsigned kLoads = 4;   // N, A, B and R² of a MODMUL
const uint32_t kFaultBit = 1u << 16;

struct Submitted {
  int id = -1;
  BigNum reference;  // from OpenSSL
};

// One-word MODMUL with R² supplied, each string on a page of its own
Submitted submit(Bench& bench, Placer& placer, unsigned ring, unsigned s, const std::string& label) {
  std::mt19937_64& rng = bench.rng();
  const size_t length = 8ull * s;
  BigNum n = BigNum::add(BigNum::random_bits(64 * s - 1, rng), BigNum::power_of_two(64 * s - 1));
  if (!n.is_odd()) n = BigNum::add(n, BigNum(1));
  const BigNum a = BigNum::random_below(n, rng), b = BigNum::random_below(n, rng);
  Descriptor d;
  d.set(D_OPCODE, 1, OP_MODMUL);
  d.set(D_FLAGS, 1, FLAG_R2N);
  d.set(D_WINDOW, 1, 1);
  d.set(D_TAG, 4, rng() & 0xffffffff);
  d.set(D_NWORDS, 2, s);
  d.set(D_PTR_N, 8, placer.place(n.to_be(length), 3));
  d.set(D_PTR_A, 8, placer.place(a.to_be(length), 3));
  d.set(D_PTR_B, 8, placer.place(b.to_be(length), 3));
  d.set(D_PTR_R2N, 8, placer.place(r_squared(n, s).to_be(length), 3));
  d.set(D_PTR_RESULT, 8, placer.reserve(length, 5));
  Submitted job;
  job.id = bench.add_job(ring, d, label + ", MODMUL s=" + std::to_string(s));
  job.reference = ref::mod_mul(a, b, n);
  printf("    %s: watchdog bound %llu cycles before WD_ALLOW\n", bench.jobs()[job.id].label.c_str(),
         (unsigned long long)tb::watchdog_bound(d));
  return job;
}

bool waiting_load(const AddressRecord& record) {
  return !record.write && record.addr >= kWaitingBase && record.addr < kWaitingEnd;
}

// OK with the model's and OpenSSL's result, RETRIED as expected
void check_result(Bench& bench, const Submitted& job, bool retried) {
  const Job& seen = bench.jobs()[job.id];
  if (!seen.completed) {
    bench.fail(seen.label + ": no completion");
    return;
  }
  printf("    %s: %s, flags %u, CYCLES %u\n", seen.label.c_str(), status_name(seen.record.status), seen.record.flags,
         seen.record.cycles);
  if (seen.record.status != ST_OK) bench.fail(seen.label + ": status " + status_name(seen.record.status) + ", expected OK");
  if (bool(seen.record.flags & 1) != retried) bench.fail(seen.label + ": RETRIED " + (retried ? "clear" : "set"));
  const size_t length = 8ull * seen.desc.n_words();
  const std::vector<uint8_t> bytes = bench.mem().read_bytes(seen.desc.ptr(D_PTR_RESULT), length);
  if (bytes != seen.expect.result) bench.fail(seen.label + ": result in memory differs from the model");
  if (bytes != job.reference.to_be(length)) bench.fail(seen.label + ": result in memory differs from OpenSSL");
}

// READ SIDE BEHIND HELD DESCRIPTOR READS

// Ring 0 runs a MODMUL whose operand ARs each meet ARREADY low for hold=
// cycles, so every burst ends just inside WD_ALLOW and the job keeps little
// slack. Rings 1 to rings= each run a MODMUL whose descriptor read meets the
// same hold (or fetch_hold=), and ring 0's loads queue behind those reads on
// the AR channel.
//
// With retry=0 every ring is filled before ENABLE. Ring 0's first load takes
// the AR channel, and each later load of ring 0 waits behind the next ring's
// descriptor read.
//
// With retry=1 the first attempt's N read is answered only after the job's
// whole bound, so that attempt expires with a load outstanding and the retry
// loads again. This one over-long burst is the provoked detection. The other
// rings are submitted lead= cycles before that read's data is due, so ring 1's
// held descriptor read is on the AR channel when the retry's loads are
// requested.
struct Run {
  bool ran = false;
  Submitted waiting;
  std::vector<Submitted> fetched;
  uint64_t anchor = 0;   // ring 0's loads are requested after this cycle
  uint64_t delayed = 0;  // AR handshake of the over-long burst
};

Run run_jobs(Bench& bench, const Case& c, bool with_fetch) {
  const uint32_t allow = uint32_t(c.get("allow", 12000));
  const uint64_t hold = uint64_t(c.get("hold", allow - 300));
  const uint64_t fetch_cycles = uint64_t(c.get("fetch_hold", long(hold)));
  const unsigned rings = with_fetch ? unsigned(c.get("rings", 3)) : 0;
  const bool retry = c.get("retry", 0) != 0;
  bench.reset(8);
  for (unsigned ring = 0; ring <= rings; ring++) bench.setup_ring(ring, tb::ring_at(ring));
  bench.reg_write(R_WD_ALLOW, allow);
  bench.mem().latency = unsigned(c.get("latency", 100));
  Placer waiting_placer(bench, true, kWaitingBase), fetched_placer(bench, true, kFetchedBase);
  auto hold_fetches = [&] {
    bench.mem().hold_address(false, tb::ring_at(1).sq_base, tb::ring_at(rings + 1).sq_base, fetch_cycles, rings);
  };
  auto hold_loads = [&] { bench.mem().hold_address(false, kWaitingBase, kWaitingEnd, hold, kLoads); };
  Run run;
  auto submit_fetched = [&] {
    if (!rings) return;
    hold_fetches();
    for (unsigned ring = 1; ring <= rings; ring++)
      run.fetched.push_back(submit(bench, fetched_placer, ring, 1, "ring " + std::to_string(ring)));
  };

  if (!retry) {
    hold_loads();
    run.waiting = submit(bench, waiting_placer, 0, 1, "ring 0");
    submit_fetched();
    bench.run_until([&] { return bench.backlog_empty() && !bench.host_busy(); }, 20000);
    bench.run_until([&] { return (bench.reg_read(R_STATUS) & 2) != 0; }, 20000);
    bench.enable(true);
    run.ran = bench.run_jobs(kJobLimit);
    for (const AddressRecord& record : bench.address_log()) {
      if (!waiting_load(record)) continue;
      run.anchor = record.accept_cycle;
      break;
    }
    return run;
  }

  // first attempt with one over-long read
  run.waiting = submit(bench, waiting_placer, 0, 1, "ring 0");
  Job& job = bench.jobs()[run.waiting.id];
  job.expected_flags = 1;
  bench.expect_fault(R_CNT_WDOG);
  bench.expect_fault(R_CNT_RETRY);
  const uint64_t n = job.desc.ptr(D_PTR_N);
  const uint64_t over = tb::watchdog_bound(job.desc) + uint64_t(kLoads + 1) * allow;
  bench.mem().add_read_delay({n, n + 8, over, 1});
  bench.enable(true);
  auto loads_accepted = [&] {
    unsigned count = 0;
    for (const AddressRecord& record : bench.address_log()) count += waiting_load(record);
    return count;
  };
  if (!bench.run_until([&] { return loads_accepted() == kLoads; }, kJobLimit)) {
    bench.fail("the first attempt's loads were not all accepted");
    return run;
  }
  hold_loads();
  for (const AddressRecord& record : bench.address_log()) {
    if (waiting_load(record) && record.addr == (n & ~15ull)) run.delayed = record.accept_cycle;
  }
  const uint64_t due = run.delayed + bench.mem().latency + over;
  printf("    first attempt's N read accepted at cycle %llu, its data due at %llu\n", (unsigned long long)run.delayed,
         (unsigned long long)due);

  // other rings just before the retry
  const uint64_t lead = uint64_t(c.get("lead", 300));
  bench.run_until([&] { return bench.cycle() + lead >= due; }, kJobLimit);
  submit_fetched();
  run.ran = bench.run_jobs(kJobLimit);
  run.anchor = bench.mem().last_delayed_beat();
  return run;
}

// Cycles from the anchor to ring 0's next AR VALID, and from each AR
// handshake of ring 0 to its next AR VALID, in a run with nothing ahead of
// ring 0's loads. They bound when a load is requested, which the ports do
// not show.
struct Gaps {
  uint64_t first = 0, next = 0;
};

Gaps request_gaps(Bench& bench, const Run& run) {
  Gaps gaps;
  const AddressRecord* before = nullptr;
  for (const AddressRecord& record : bench.address_log()) {
    if (!waiting_load(record) || record.valid_cycle <= run.anchor) continue;
    if (!before) gaps.first = record.valid_cycle - run.anchor;
    else gaps.next = std::max(gaps.next, record.valid_cycle - before->accept_cycle);
    before = &record;
  }
  if (!before) bench.fail("no operand AR of ring 0 after cycle " + std::to_string(run.anchor));
  printf("    ring 0's loads: first AR VALID %llu cycles after cycle %llu, each later one at most %llu cycles after "
         "the handshake before it\n",
         (unsigned long long)gaps.first, (unsigned long long)run.anchor, (unsigned long long)gaps.next);
  return gaps;
}

// Each held descriptor read is followed at once by a load of ring 0 that was
// requested before the read's hold had gone by 10%.
void check_waits(Bench& bench, const Run& run, const Gaps& gaps, uint64_t hold, unsigned rings) {
  unsigned held = 0;
  uint64_t total = 0;
  for (const AddressRecord& fetch : bench.address_log()) {
    if (fetch.write || fetch.addr < tb::ring_at(1).sq_base || fetch.addr >= tb::ring_at(rings + 1).sq_base) continue;
    held++;
    if (fetch.accept_cycle - fetch.valid_cycle != hold) bench.fail("descriptor read at " + hex(fetch.addr) + " not held as set");
    uint64_t requested = run.anchor + gaps.first;
    const AddressRecord* next = nullptr;
    for (const AddressRecord& record : bench.address_log()) {
      if (!waiting_load(record) || record.accept_cycle < run.anchor) continue;
      if (record.accept_cycle <= fetch.valid_cycle) requested = std::max(requested, record.accept_cycle + gaps.next);
      if (!next && record.valid_cycle > fetch.valid_cycle) next = &record;
    }
    if (!next || next->valid_cycle < fetch.accept_cycle || next->valid_cycle > fetch.accept_cycle + kFollow) {
      bench.fail("no load of ring 0 followed the held descriptor read at " + hex(fetch.addr) + " at once");
      continue;
    }
    const uint64_t waited = fetch.accept_cycle > requested ? fetch.accept_cycle - requested : 0;
    printf("    descriptor read at %s held from cycle %llu to %llu, ring 0's load requested by %llu waited at least %llu\n",
           hex(fetch.addr).c_str(), (unsigned long long)fetch.valid_cycle, (unsigned long long)fetch.accept_cycle,
           (unsigned long long)requested, (unsigned long long)waited);
    if (10 * waited < 9 * hold) bench.fail("ring 0's load waited behind the held read for less than 90% of the hold");
    total += waited;
  }
  printf("    ring 0's loads waited %llu cycles behind %u held descriptor reads\n", (unsigned long long)total, held);
  if (held != rings) bench.fail(std::to_string(held) + " held descriptor reads, expected " + std::to_string(rings));
}

// Every burst the memory answered, except the provoked one, ends within
// WD_ALLOW of its AR VALID.
void check_legal(Bench& bench, const Case& c, uint64_t delayed) {
  const uint64_t allow = uint64_t(c.get("allow", 12000)), latency = uint64_t(c.get("latency", 100));
  uint64_t longest = 0;
  for (const AddressRecord& record : bench.address_log()) {
    if (record.write || (delayed && record.accept_cycle == delayed && waiting_load(record))) continue;
    longest = std::max<uint64_t>(longest, record.accept_cycle - record.valid_cycle + latency + record.beats);
  }
  printf("    longest read from AR VALID to its last beat: %llu cycles\n", (unsigned long long)longest);
  if (longest >= allow) bench.fail("a read burst took " + std::to_string(longest) + " cycles, not within WD_ALLOW");
}

unsigned test_behind_fetch(const Case& c) {
  const bool retry = c.get("retry", 0) != 0;
  const unsigned rings = unsigned(c.get("rings", 3));
  const uint64_t hold = uint64_t(c.get("fetch_hold", c.get("hold", c.get("allow", 12000) - 300)));
  BenchOptions options;
  options.seed = c.seed();
  options.bp = Backpressure();
  options.trace_jobs = c.get("trace", 0);

  // REFERENCE RUN OF RING 0 ALONE
  unsigned errors = 0;
  Gaps gaps;
  {
    printf("  reference run, ring 0 alone\n");
    Bench bench(options);
    Run run = run_jobs(bench, c, false);
    gaps = request_gaps(bench, run);
    check_result(bench, run.waiting, retry);
    errors += finish(bench, run.ran);
  }

  // TARGET RUN
  printf("  target run\n");
  Bench bench(options);
  Run run = run_jobs(bench, c, true);
  check_waits(bench, run, gaps, hold, rings);
  if (retry) {
    unsigned reloads = 0;
    for (const AddressRecord& record : bench.address_log()) reloads += waiting_load(record) && record.valid_cycle > run.anchor;
    printf("    %u operand ARs of ring 0 after the first attempt's last read beat at cycle %llu\n", reloads,
           (unsigned long long)run.anchor);
    if (reloads != kLoads) bench.fail("the retry did not load every operand again");
  }
  check_legal(bench, c, run.delayed);
  check_result(bench, run.waiting, retry);
  for (const Submitted& job : run.fetched) check_result(bench, job, false);

  const uint32_t watchdog = bench.reg_read(R_CNT_WDOG), retries = bench.reg_read(R_CNT_RETRY);
  const uint32_t int_status = bench.reg_read(R_INT_STATUS);
  printf("    CNT_WDOG %u, CNT_RETRY %u, INT_STATUS %s\n", watchdog, retries, hex(int_status).c_str());
  if (watchdog != (retry ? 1u : 0u)) bench.fail("CNT_WDOG is " + std::to_string(watchdog));
  if (retries != (retry ? 1u : 0u)) bench.fail("CNT_RETRY is " + std::to_string(retries));
  if (bool(int_status & kFaultBit) != retry) bench.fail(std::string("INT_STATUS.FAULT ") + (retry ? "clear" : "set"));
  return errors + finish(bench, run.ran);
}

}  // namespace

void register_wdog_read_tests() { test_registry()["wdog_read_behind_fetch"] = test_behind_fetch; }
