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

const uint64_t kOperandBase = 0x0000000200000000ull;
const uint64_t kOperandEnd = 0x0000000300000000ull;
const uint32_t kFaultBit = 1u << 16;
const uint64_t kJobLimit = 400000;
const uint64_t kQueuedAw = 8;  // most cycles from an AW handshake to a queued AW's VALID

BenchOptions options(const Case& c) {
  BenchOptions o;
  o.seed = c.seed();
  o.bp = Backpressure();
  o.trace_jobs = c.get("trace", 0);
  return o;
}

// Reset, rings 0 to count - 1 and WD_ALLOW. The global ENABLE is left to the
// test, so that it can fill the rings first.
void start(Bench& bench, unsigned rings, uint32_t allow) {
  bench.reset(8);
  for (unsigned ring = 0; ring < rings; ring++) bench.setup_ring(ring, tb::ring_at(ring));
  bench.reg_write(R_WD_ALLOW, allow);
  const uint32_t seen = bench.reg_read(R_WD_ALLOW);
  if (seen != allow) bench.fail("WD_ALLOW reads " + std::to_string(seen) + " after a write of " + std::to_string(allow));
}

// Descriptors answered after `desc` cycles, every operand read burst `read`
// cycles after its AR and every write after `write`
void slow_memory(Bench& bench, const Case& c) {
  const unsigned desc = unsigned(c.get("desc", 30)), read = unsigned(c.get("read", 8000));
  bench.mem().latency = desc;
  bench.mem().write_latency = int(c.get("write", 100));
  bench.mem().add_read_delay({kOperandBase, kOperandEnd, read - desc});
}

// JOBS

struct JobSpec {
  uint8_t opcode = OP_MODMUL;
  unsigned s = 1;
  unsigned window = 1;
  unsigned x_bits = 0;  // MODEXP
  bool r2n = true;
  int align = 3;  // operand byte offset in its beat
};

struct PlacedJob {
  Descriptor desc;
  BigNum reference;  // from OpenSSL
};

// Operands from the bench's generator, each string on a page of its own
PlacedJob place_job(Bench& bench, Placer& placer, const JobSpec& spec) {
  std::mt19937_64& rng = bench.rng();
  const size_t length = 8ull * spec.s;
  BigNum n = BigNum::add(BigNum::random_bits(64 * spec.s - 1, rng), BigNum::power_of_two(64 * spec.s - 1));
  if (!n.is_odd()) n = BigNum::add(n, BigNum(1));
  const BigNum a = BigNum::random_below(n, rng), b = BigNum::random_below(n, rng);
  BigNum x = BigNum::random_bits(spec.x_bits ? spec.x_bits : 1, rng);
  if (x.is_zero()) x = BigNum(1);

  PlacedJob job;
  Descriptor& d = job.desc;
  d.set(D_OPCODE, 1, spec.opcode);
  d.set(D_FLAGS, 1, spec.r2n ? FLAG_R2N : 0);
  d.set(D_WINDOW, 1, spec.window);
  d.set(D_TAG, 4, rng() & 0xffffffff);
  d.set(D_NWORDS, 2, spec.s);
  d.set(D_PTR_N, 8, placer.place(n.to_be(length), spec.align));
  d.set(D_PTR_A, 8, placer.place(a.to_be(length), spec.align));
  if (spec.opcode == OP_MODMUL) {
    d.set(D_PTR_B, 8, placer.place(b.to_be(length), spec.align));
    job.reference = ref::mod_mul(a, b, n);
  } else {
    d.set(D_XBITS, 2, spec.x_bits);
    d.set(D_PTR_X, 8, placer.place(x.to_be((spec.x_bits + 7) / 8), spec.align));
    job.reference = ref::mod_exp(a, x, n);
  }
  if (spec.r2n) d.set(D_PTR_R2N, 8, placer.place(r_squared(n, spec.s).to_be(length), spec.align));
  d.set(D_PTR_RESULT, 8, placer.reserve(length, 5));
  return job;
}

std::string job_text(const JobSpec& spec) {
  std::string text = std::string(spec.opcode == OP_MODMUL ? "MODMUL" : "MODEXP") + " s=" + std::to_string(spec.s);
  if (spec.opcode == OP_MODEXP) text += " w=" + std::to_string(spec.window) + " X_BITS=" + std::to_string(spec.x_bits);
  return text + (spec.r2n ? " R2N" : "");
}

struct Submitted {
  int id;
  BigNum reference;
};

Submitted submit(Bench& bench, Placer& placer, unsigned ring, const JobSpec& spec, const std::string& label) {
  PlacedJob job = place_job(bench, placer, spec);
  const int id = bench.add_job(ring, job.desc, label + ", " + job_text(spec));
  printf("    %s on ring %u: watchdog bound %llu cycles before WD_ALLOW\n", bench.jobs()[id].label.c_str(), ring,
         (unsigned long long)tb::watchdog_bound(job.desc));
  return {id, job.reference};
}

// Every job is in its submission ring and the scrub has ended before ENABLE,
// so the jobs are fetched as soon as contexts allow.
void enable_filled(Bench& bench) {
  bench.run_until([&] { return bench.backlog_empty() && !bench.host_busy(); }, 20000);
  bench.run_until([&] { return (bench.reg_read(R_STATUS) & 2) != 0; }, 20000);
  bench.enable(true);
}

// CHECKS

// OK without RETRIED, and the result bytes in memory equal to the model's
// and to OpenSSL's
void check_ok(Bench& bench, const Submitted& job) {
  const Job& seen = bench.jobs()[job.id];
  if (!seen.completed) {
    bench.fail(seen.label + ": no completion");
    return;
  }
  printf("    %s: %s, flags %u, CYCLES %u\n", seen.label.c_str(), status_name(seen.record.status), seen.record.flags,
         seen.record.cycles);
  if (seen.record.status != ST_OK) bench.fail(seen.label + ": status " + status_name(seen.record.status) + ", expected OK");
  if (seen.record.flags & 1) bench.fail(seen.label + ": RETRIED set");
  const size_t length = 8ull * seen.desc.n_words();
  const std::vector<uint8_t> bytes = bench.mem().read_bytes(seen.desc.ptr(D_PTR_RESULT), length);
  if (bytes != seen.expect.result) bench.fail(seen.label + ": result in memory differs from the model");
  if (bytes != job.reference.to_be(length)) bench.fail(seen.label + ": result in memory differs from OpenSSL");
}

// No watchdog or retry count and INT_STATUS.FAULT clear
void check_no_fault(Bench& bench, const std::string& when) {
  const uint32_t watchdog = bench.reg_read(R_CNT_WDOG), retry = bench.reg_read(R_CNT_RETRY);
  const uint32_t int_status = bench.reg_read(R_INT_STATUS);
  printf("    %s: CNT_WDOG %u, CNT_RETRY %u, INT_STATUS %s\n", when.c_str(), watchdog, retry, hex(int_status).c_str());
  if (watchdog) bench.fail(when + ": CNT_WDOG is " + std::to_string(watchdog) + ", expected 0");
  if (retry) bench.fail(when + ": CNT_RETRY is " + std::to_string(retry) + ", expected 0");
  if (int_status & kFaultBit) bench.fail(when + ": INT_STATUS.FAULT set");
}

bool run_all(Bench& bench) { return bench.run_jobs(kJobLimit); }

// SLOW LOADS

// A one-word MODMUL whose operand reads each answer 8,000 cycles after their
// AR, at each WD_ALLOW of the list
unsigned test_slow_load(const Case& c) {
  Bench bench(options(c));
  const std::vector<long> allowances = c.list("allow", {1000000});
  start(bench, 1, uint32_t(allowances.front()));
  slow_memory(bench, c);
  bench.enable(true);
  Placer placer(bench, true, kOperandBase);
  JobSpec spec;
  spec.s = unsigned(c.get("s", 1));
  bool ran = true;
  for (long allow : allowances) {
    bench.reg_write(R_WD_ALLOW, uint32_t(allow));
    const std::string when = "WD_ALLOW " + std::to_string(allow);
    const unsigned held_before = bench.mem().delayed_reads();
    Submitted job = submit(bench, placer, 0, spec, when);
    ran = run_all(bench) && ran;
    printf("    %u operand read bursts held\n", bench.mem().delayed_reads() - held_before);
    if (bench.mem().delayed_reads() == held_before) bench.fail(when + ": no operand read was slowed");
    check_ok(bench, job);
    check_no_fault(bench, when);
  }
  return finish(bench, ran);
}

// Four jobs in four contexts at once on the same slow memory
unsigned test_four_slow(const Case& c) {
  Bench bench(options(c));
  start(bench, 4, uint32_t(c.get("allow", 1000000)));
  slow_memory(bench, c);
  Placer placer(bench, true, kOperandBase);
  std::vector<Submitted> jobs;
  for (unsigned ring = 0; ring < 4; ring++) {
    JobSpec spec;
    spec.s = 1 + ring / 2;
    if (ring % 2) {
      spec.opcode = OP_MODEXP;
      spec.x_bits = 2;
    }
    jobs.push_back(submit(bench, placer, ring, spec, "ring " + std::to_string(ring)));
  }
  enable_filled(bench);
  const bool ran = run_all(bench);
  uint64_t last_fetch = 0, first_end = ~0ull;
  for (const Submitted& job : jobs) {
    const Job& seen = bench.jobs()[job.id];
    last_fetch = std::max(last_fetch, seen.fetch_cycle);
    first_end = std::min(first_end, seen.cpl_aw_cycle);
    check_ok(bench, job);
  }
  if (last_fetch >= first_end) bench.fail("the four jobs were not in flight together");
  check_no_fault(bench, "four contexts");
  return finish(bench, ran);
}

// A HELD WRITE AND A BUSY DMA

// Two rings on a memory of latency= cycles. A one-word MODMUL runs on ring 0
// until the hold on its result write begins (AWREADY, or with `response` its
// B), and in that cycle a MODMUL of s= words is queued on ring 1.
struct HeldPair {
  Submitted first, second;
  uint64_t hold_start = 0;
};

bool start_held_pair(Bench& bench, const Case& c, Placer& placer, bool response, uint64_t hold, HeldPair* pair) {
  start(bench, 2, uint32_t(c.get("allow", 1000000)));
  bench.mem().latency = unsigned(c.get("latency", 60));
  bench.enable(true);
  pair->first = submit(bench, placer, 0, JobSpec(), "ring 0");
  const uint64_t result = bench.jobs()[pair->first.id].desc.ptr(D_PTR_RESULT);
  if (response) bench.mem().hold_b_valid(result & ~15ull, result + 8, hold);
  else bench.mem().hold_aw_ready(result & ~15ull, result + 8, hold);
  const WriteHold& state = response ? bench.mem().b_hold() : bench.mem().aw_hold();
  if (!bench.run_until([&] { return state.started; }, kJobLimit)) {
    bench.fail("the hold on ring 0's result write never began");
    return false;
  }
  pair->hold_start = state.start;
  JobSpec spec;
  spec.s = unsigned(c.get("s", 8));
  pair->second = submit(bench, placer, 1, spec, "ring 1");
  printf("    %s held from cycle %llu for %llu cycles, ring 1 job queued at cycle %llu\n", response ? "BVALID" : "AWREADY",
         (unsigned long long)state.start, (unsigned long long)hold, (unsigned long long)bench.cycle());
  return true;
}

// Ring 0's result AW meets AWREADY low for 22,000 cycles, and a MODMUL is
// submitted on ring 1 in that cycle. Its store must wait behind the held AW.
unsigned test_held_write(const Case& c) {
  Bench bench(options(c));
  Placer placer(bench, true, kOperandBase);
  const uint64_t hold = uint64_t(c.get("hold", 22000));
  HeldPair pair;
  if (!start_held_pair(bench, c, placer, false, hold, &pair)) return finish(bench, false);

  const bool ran = run_all(bench);
  const Job& waiting = bench.jobs()[pair.second.id];
  if (!waiting.fetched || waiting.fetch_cycle >= pair.hold_start + hold)
    bench.fail("ring 1's job was not fetched while the AW was held");
  if (waiting.result_started && waiting.result_aw_cycle < pair.hold_start + hold)
    bench.fail("ring 1's result AW rose at cycle " + std::to_string(waiting.result_aw_cycle) + ", inside the hold");
  check_ok(bench, pair.first);
  check_ok(bench, pair.second);
  check_no_fault(bench, "after both jobs");
  return finish(bench, ran);
}

// One burst at a time with slow reads, eight MODMUL jobs on four rings, each
// ring with a 64-word and a one-word job
unsigned test_dma_queue(const Case& c) {
  Bench bench(options(c));
  start(bench, 4, uint32_t(c.get("allow", 100000)));
  bench.mem().latency = unsigned(c.get("read", 1500));
  bench.mem().write_latency = int(c.get("write", 100));
  bench.mem().one_burst = true;
  Placer placer(bench, true, kOperandBase);
  const unsigned large = unsigned(c.get("large", 64));
  std::vector<Submitted> jobs;
  for (unsigned job = 0; job < 8; job++) {
    const unsigned ring = job % 4;
    JobSpec spec;
    spec.s = (ring + job / 4) % 2 ? 1 : large;
    jobs.push_back(submit(bench, placer, ring, spec, "ring " + std::to_string(ring) + " #" + std::to_string(job / 4)));
  }
  enable_filled(bench);
  const bool ran = run_all(bench);
  if (bench.mem().max_bursts_outstanding() != 1)
    bench.fail(std::to_string(bench.mem().max_bursts_outstanding()) + " bursts open at once in one-burst mode");
  for (const Submitted& job : jobs) check_ok(bench, job);
  check_no_fault(bench, "eight jobs");
  return finish(bench, ran);
}

// SLOW ADDRESS HANDSHAKES

// Every AR (channel=ar) or every AW (channel=aw) waits hold= cycles for READY.
// A one-word MODMUL and then a small MODEXP run on ring 0, one after the other.
unsigned test_slow_address(const Case& c) {
  Bench bench(options(c));
  start(bench, 1, uint32_t(c.get("allow", 100000)));
  const bool write = c.text("channel", "ar") == "aw";
  const uint64_t hold = uint64_t(c.get("hold", 20000));
  bench.mem().latency = unsigned(c.get("read", 100));
  bench.mem().write_latency = int(c.get("write", 100));
  (write ? bench.mem().aw_ready_wait : bench.mem().ar_ready_wait) = unsigned(hold);
  bench.enable(true);
  Placer placer(bench, true, kOperandBase);

  JobSpec modexp;
  modexp.opcode = OP_MODEXP;
  modexp.s = unsigned(c.get("s", 1));
  modexp.window = unsigned(c.get("w", 2));
  modexp.x_bits = unsigned(c.get("xbits", 16));
  const std::string channel = write ? "AW" : "AR";
  bool ran = true;
  for (const JobSpec& spec : {JobSpec(), modexp}) {
    const size_t first = bench.address_log().size();
    Submitted job = submit(bench, placer, 0, spec, channel + " held");
    ran = run_all(bench) && ran;

    // every address on the held channel waited the hold, and no other
    unsigned held = 0, other = 0;
    for (size_t i = first; i < bench.address_log().size(); i++) {
      const AddressRecord& record = bench.address_log()[i];
      if (record.write != write) continue;
      if (record.accept_cycle - record.valid_cycle == hold) held++;
      else other++;
    }
    printf("    %u %s handshakes after %llu cycles of VALID, %u after another wait\n", held, channel.c_str(),
           (unsigned long long)hold, other);
    if (!held || other) bench.fail("not every " + channel + " of the job waited " + std::to_string(hold) + " cycles");
    check_ok(bench, job);
    check_no_fault(bench, "after " + job_text(spec));
  }
  return finish(bench, ran);
}

// Ring 0 completes a stream of descriptors with a bad opcode, each with a
// completion AW, while ring 1 runs an s= word MODMUL. Every AW waits hold=
// cycles for AWREADY, so ring 1's result AW can wait behind a ring 0 record.
unsigned test_behind_completion(const Case& c) {
  Bench bench(options(c));
  start(bench, 2, uint32_t(c.get("allow", 30000)));
  const uint64_t hold = uint64_t(c.get("hold", 22000));
  bench.mem().latency = unsigned(c.get("read", 100));
  bench.mem().write_latency = int(c.get("write", 100));
  bench.mem().aw_ready_wait = unsigned(hold);
  Placer placer(bench, true, kOperandBase);

  std::vector<int> rejected;
  const unsigned count = unsigned(c.get("bad", 4));
  for (unsigned i = 0; i < count; i++) {
    Descriptor d;
    d.set(D_OPCODE, 1, OP_MODMUL + 1);
    d.set(D_TAG, 4, bench.rng()() & 0xffffffff);
    d.set(D_NWORDS, 2, 1);
    rejected.push_back(bench.add_job(0, d, "ring 0 #" + std::to_string(i) + ", OPCODE 5"));
  }
  JobSpec spec;
  spec.s = unsigned(c.get("s", 8));
  Submitted job = submit(bench, placer, 1, spec, "ring 1");
  enable_filled(bench);
  const bool ran = run_all(bench);

  // ring 1's result AW presented just after a waiting ring 0 record's handshake
  const uint64_t result = bench.jobs()[job.id].desc.ptr(D_PTR_RESULT) & ~15ull;
  const uint64_t records = tb::ring_at(0).cq_base;
  const std::vector<AddressRecord>& log = bench.address_log();
  const AddressRecord* before = nullptr;
  bool behind = false, presented = false;
  for (const AddressRecord& record : log) {
    if (!record.write) continue;
    const bool own = record.addr >= result && record.addr < result + 8ull * spec.s;
    presented |= own;
    if (own && before && before->addr >= records && before->addr < records + (16ull << tb::ring_at(0).cq_log2)) {
      printf("    ring 1 result AW valid from cycle %llu, after ring 0's record AW at %s (valid from %llu, accepted %llu)\n",
             (unsigned long long)record.valid_cycle, hex(before->addr).c_str(),
             (unsigned long long)before->valid_cycle, (unsigned long long)before->accept_cycle);
      behind |= before->accept_cycle - before->valid_cycle >= hold && record.valid_cycle <= before->accept_cycle + kQueuedAw;
    }
    before = &record;
  }
  if (behind) printf("    ring 1's result AW waited behind a held ring 0 record AW\n");
  else if (!presented) bench.fail("ring 1 presented no result AW, so no wait behind a ring 0 record was seen");
  else bench.fail("ring 1's result AW never followed a held ring 0 record AW at once, so the case did not arise");

  check_ok(bench, job);
  unsigned matched = 0;
  for (int id : rejected) {
    const Job& seen = bench.jobs()[id];
    if (seen.expect.status != ST_BAD_OPCODE) bench.fail(seen.label + ": the model expects " + status_name(seen.expect.status));
    if (!seen.completed) continue;
    if (seen.record.status == seen.expect.status && !seen.record.flags) matched++;
    else bench.fail(seen.label + ": " + status_name(seen.record.status) + ", flags " + std::to_string(seen.record.flags));
  }
  printf("    ring 0: %u of %u records %s without RETRIED\n", matched, count, status_name(ST_BAD_OPCODE));
  check_no_fault(bench, "after both rings");
  return finish(bench, ran);
}

// DRAIN BEHIND A HELD WRITE RESPONSE

// Ring 0's result burst has its B withheld for 37,000 cycles from its AW
// handshake. A MODMUL submitted on ring 1 in that cycle is aborted (or its
// ring reset) 3,000 cycles later, before its own result AW. It must end as
// ABORTED (or without a record) and no bound assertion may fail. The ABORTED
// record still waits for the held B, because write responses come in order.
unsigned test_drain_held_write(const Case& c) {
  Bench bench(options(c));
  Placer placer(bench, true, kOperandBase);
  const bool ring_reset = c.text("cmd", "abort") == "reset";
  const uint64_t hold = uint64_t(c.get("hold", 37000)), delay = uint64_t(c.get("delay", 3000));
  HeldPair pair;
  if (!start_held_pair(bench, c, placer, true, hold, &pair)) return finish(bench, false);

  bench.run_until([] { return false; }, pair.hold_start + delay - bench.cycle());
  const Job& victim = bench.jobs()[pair.second.id];
  if (!victim.fetched) bench.fail("ring 1's job not fetched " + std::to_string(delay) + " cycles into the hold");
  if (victim.result_started) bench.fail("ring 1's result AW came before the command");
  if (bench.jobs()[pair.first.id].completed) bench.fail("ring 0's job completed inside the hold");
  printf("    CMD.%s to ring 1 at cycle %llu\n", ring_reset ? "RESET" : "ABORT", (unsigned long long)bench.cycle());
  if (ring_reset) {
    bench.reset_ring(1);
    bench.wait_reset_done(1, hold + kJobLimit);
    if (victim.completed) bench.fail("ring 1's job has a completion record after CMD.RESET");
  } else {
    bench.abort_ring(1);
    bench.run_until([&] { return victim.completed; }, hold + kJobLimit);
    if (!victim.completed) bench.fail("ring 1's job has no completion after CMD.ABORT");
    else if (victim.record.status != ST_ABORTED)
      bench.fail(std::string("ring 1's job ended ") + status_name(victim.record.status) + ", expected ABORTED");
    else printf("    %s: ABORTED, flags %u\n", victim.label.c_str(), victim.record.flags);
    if (victim.record.flags & 1) bench.fail("ring 1's aborted job has RETRIED set");
  }
  printf("    ring 1 stopped job over at cycle %llu\n", (unsigned long long)bench.cycle());
  bool ran = run_all(bench);
  check_ok(bench, pair.first);

  // later jobs on ring 1
  bench.set_ring_enable(1, true);
  std::vector<Submitted> later;
  later.push_back(submit(bench, placer, 1, JobSpec{OP_MODMUL, unsigned(c.get("s", 8))}, "ring 1 after"));
  JobSpec modexp;
  modexp.opcode = OP_MODEXP;
  modexp.s = 2;
  modexp.window = 2;
  modexp.x_bits = 40;
  later.push_back(submit(bench, placer, 1, modexp, "ring 1 after"));
  ran = run_all(bench) && ran;
  for (const Submitted& job : later) check_ok(bench, job);
  check_no_fault(bench, "after the later jobs");
  return finish(bench, ran);
}

// AN IDLE WRITE SIDE AND A HELD RECORD

// Job B (ring 1) is a long MODEXP and job A (ring 0) a one-word MODMUL whose
// operand ARs each wait hold= cycles for ARREADY, as does every AW to ring 1's
// completion ring. Ring 1 is aborted lead= cycles before A's last operand AR
// is accepted, so that B's ABORTED record AW is held just ahead of A's result
// store. No write has been made before that AW, and A's wait behind it must
// not count toward A's watchdog.
unsigned test_idle_held_record(const Case& c) {
  Bench bench(options(c));
  const uint32_t allow = uint32_t(c.get("allow", 20000));
  const uint64_t hold = uint64_t(c.get("hold", 19700)), lead = uint64_t(c.get("lead", 3888));
  const uint64_t start_a = uint64_t(c.get("start", 3000));
  start(bench, 2, allow);
  AxiMem& mem = bench.mem();
  mem.latency = unsigned(c.get("read", 100));
  mem.response_after_last_w = int(c.get("write", 100));
  const RingSetup ring_1 = tb::ring_at(1);
  const uint64_t records_end = ring_1.cq_base + (16ull << ring_1.cq_log2);
  mem.hold_address(true, ring_1.cq_base, records_end, hold);
  if (!bench.run_until([&] { return (bench.reg_read(R_STATUS) & 2) != 0; }, 20000)) bench.fail("INIT_DONE never set");
  bench.enable(true);
  Placer placer(bench, true, kOperandBase);

  // job B at cycle 0
  const uint64_t origin = bench.cycle();
  JobSpec modexp;
  modexp.opcode = OP_MODEXP;
  modexp.s = 32;
  modexp.window = 4;
  modexp.x_bits = 2048;
  Submitted job_b = submit(bench, placer, 1, modexp, "job B");
  bench.run_until([] { return false; }, origin + start_a - bench.cycle());

  // job A with every operand AR held
  JobSpec modmul;
  modmul.align = 0;
  Submitted job_a = submit(bench, placer, 0, modmul, "job A");
  const Descriptor& desc = bench.jobs()[job_a.id].desc;
  const std::vector<unsigned> pointers = {D_PTR_N, D_PTR_A, D_PTR_B, D_PTR_R2N};
  uint64_t low = ~0ull, high = 0;
  for (unsigned pointer : pointers) {
    low = std::min<uint64_t>(low, desc.ptr(pointer) & ~15ull);
    high = std::max<uint64_t>(high, desc.ptr(pointer) + 8);
  }
  const size_t loads = mem.hold_address(false, low, high, hold);
  bench.run_until([&] { return bench.backlog_empty() && !bench.host_busy(); }, 1000);
  const uint64_t doorbell = bench.cycle();
  printf("    job B submitted at cycle %llu, job A's doorbell done at cycle %llu\n", (unsigned long long)origin,
         (unsigned long long)doorbell);

  // aim from the last operand AR of the first attempt
  if (!bench.run_until([&] { return mem.address_hold(loads).started >= pointers.size(); }, kJobLimit)) {
    bench.fail("job A's operand ARs never all began");
    return finish(bench, false);
  }
  const uint64_t last_ar = mem.address_hold(loads).last_start;
  if (last_ar + hold < lead + bench.cycle()) bench.fail("lead= reaches back before job A's last operand AR");
  else bench.run_until([] { return false; }, last_ar + hold - lead - bench.cycle());
  const Job& seen_b = bench.jobs()[job_b.id];
  if (seen_b.completed || seen_b.result_started) bench.fail("job B ended before the abort");
  bench.abort_ring(1);
  printf("    last operand AR of job A valid at doorbell + %llu, CMD.ABORT to ring 1 at doorbell + %llu\n",
         (unsigned long long)(last_ar - doorbell), (unsigned long long)(bench.cycle() - doorbell));
  const bool ran = run_all(bench);

  // job B
  if (!seen_b.completed) bench.fail("job B has no completion after CMD.ABORT");
  else if (seen_b.record.status != ST_ABORTED)
    bench.fail(std::string("job B ended ") + status_name(seen_b.record.status) + ", expected ABORTED");
  else printf("    %s: ABORTED, flags %u\n", seen_b.label.c_str(), seen_b.record.flags);

  // job A
  check_ok(bench, job_a);
  check_no_fault(bench, "after both jobs");

  // B's record was the first write, held in full ahead of A's result AW
  const uint64_t result = desc.ptr(D_PTR_RESULT) & ~15ull;
  const AddressRecord* record = nullptr;
  const AddressRecord* store = nullptr;
  bool earlier_write = false;
  uint64_t loaded = 0;
  unsigned operand_reads = 0, short_reads = 0;
  for (const AddressRecord& entry : bench.address_log()) {
    if (!entry.write && entry.addr >= low && entry.addr < high) {
      if (operand_reads++ < pointers.size()) loaded = entry.accept_cycle + mem.latency;
      short_reads += entry.accept_cycle - entry.valid_cycle != hold;
    }
    if (!entry.write) continue;
    if (!record && entry.addr >= ring_1.cq_base && entry.addr < records_end) record = &entry;
    else if (!store && entry.addr >= result && entry.addr < result + 8ull * desc.n_words()) store = &entry;
    if (!record && !store) earlier_write = true;
  }
  if (!record) {
    bench.fail("job B's record AW never came");
    return finish(bench, ran);
  }
  const auto after = [&](uint64_t cycle) { return std::to_string(int64_t(cycle - doorbell)); };
  printf("    job B record AW valid at doorbell + %s, accepted at + %s, job A operands in at + %s\n",
         after(record->valid_cycle).c_str(), after(record->accept_cycle).c_str(), after(loaded).c_str());
  if (short_reads) bench.fail(std::to_string(short_reads) + " of job A's operand ARs not held for the full hold");
  if (earlier_write) bench.fail("a write came before job B's record AW");
  if (record->valid_cycle < origin + allow) bench.fail("job B's record AW came within WD_ALLOW cycles of cycle 0");
  if (record->accept_cycle - record->valid_cycle != hold) bench.fail("job B's record AW was not held in full");
  if (!store) {
    bench.fail("job A presented no result AW, so no wait behind job B's record was seen");
  } else {
    const uint64_t waited = record->accept_cycle > loaded ? record->accept_cycle - loaded : 0;
    printf("    job A result AW valid at doorbell + %s, %lld cycles after its operands\n", after(store->valid_cycle).c_str(),
           (long long)(store->valid_cycle - loaded));
    if (record->valid_cycle >= loaded || store->valid_cycle > record->accept_cycle + kQueuedAw || 2 * waited < hold)
      bench.fail("job A's result AW did not wait behind B's held record for most of the hold, so the aim was missed");
  }
  return finish(bench, ran);
}

}  // namespace

void register_wdog_tests() {
  test_registry()["wdog_slow_load"] = test_slow_load;
  test_registry()["wdog_four_slow"] = test_four_slow;
  test_registry()["wdog_held_write"] = test_held_write;
  test_registry()["wdog_dma_queue"] = test_dma_queue;
  test_registry()["drain_held_write"] = test_drain_held_write;
  test_registry()["wdog_slow_address"] = test_slow_address;
  test_registry()["wdog_behind_completion"] = test_behind_completion;
  test_registry()["wdog_idle_held_record"] = test_idle_held_record;
}
