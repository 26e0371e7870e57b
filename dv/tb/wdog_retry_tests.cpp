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

// MEMORY LAYOUT
const uint64_t kOtherBase = 0x0000000200000000ull;
const uint64_t kSlowBase = 0x0000000500000000ull;  // every read here is held
const uint64_t kSlowEnd = 0x0000000600000000ull;

// REGISTERS NOT NAMED IN bench.h
const uint32_t R_CNT_RESIDUE = 0x038;
const uint32_t kFaultBit = 1u << 16;

// INJECTION MODULE
const int kStoreRequest = 42;  // source address of the sequencer's store request
enum EventKind : int { EV_JOB = 0, EV_LOAD = 4, EV_STOP = 6, EV_EXPIRE = 11, EV_WD_COUNT = 12 };
const int kAtRelease = 1;  // arg2 of EV_WD_COUNT

const uint32_t kTargetTag = 0x5e7a0001;
const uint64_t kQueuedAw = 8;  // most cycles from an AW handshake to a queued AW's VALID
const uint64_t kJobLimit = 400000;
const uint64_t kReleaseSlack = 64;  // counted cycles of a store from its request to its release, at most

struct Target {
  int id = -1;
  BigNum reference;  // from OpenSSL
};

struct TargetSpec {
  uint8_t opcode = OP_MODMUL;
  unsigned s = 1;
  unsigned window = 1;
  unsigned x_bits = 0;  // MODEXP
};

// MODMUL or MODEXP with R² supplied, every string on a page of its own at a
// 16-byte aligned address
Target place_target(Bench& bench, Placer& placer, const TargetSpec& spec) {
  std::mt19937_64& rng = bench.rng();
  const size_t length = 8ull * spec.s;
  BigNum n = BigNum::add(BigNum::random_bits(64 * spec.s - 1, rng), BigNum::power_of_two(64 * spec.s - 1));
  if (!n.is_odd()) n = BigNum::add(n, BigNum(1));
  const BigNum a = BigNum::random_below(n, rng), b = BigNum::random_below(n, rng);
  BigNum x = BigNum::random_bits(spec.x_bits ? spec.x_bits : 1, rng);
  if (x.is_zero()) x = BigNum(1);

  Descriptor d;
  d.set(D_OPCODE, 1, spec.opcode);
  d.set(D_FLAGS, 1, FLAG_R2N);
  d.set(D_WINDOW, 1, spec.window);
  d.set(D_TAG, 4, kTargetTag);
  d.set(D_NWORDS, 2, spec.s);
  d.set(D_PTR_N, 8, placer.place(n.to_be(length), 0));
  d.set(D_PTR_A, 8, placer.place(a.to_be(length), 0));
  Target target;
  if (spec.opcode == OP_MODMUL) {
    d.set(D_PTR_B, 8, placer.place(b.to_be(length), 0));
    target.reference = ref::mod_mul(a, b, n);
  } else {
    d.set(D_XBITS, 2, spec.x_bits);
    d.set(D_PTR_X, 8, placer.place(x.to_be((spec.x_bits + 7) / 8), 0));
    target.reference = ref::mod_exp(a, x, n);
  }
  d.set(D_PTR_R2N, 8, placer.place(r_squared(n, spec.s).to_be(length), 0));
  d.set(D_PTR_RESULT, 8, placer.reserve(length, 0));
  const std::string text = std::string(spec.opcode == OP_MODMUL ? "MODMUL" : "MODEXP") + " s=" + std::to_string(spec.s);
  target.id = bench.add_job(0, d, "A, ring 0 " + text);
  return target;
}

bool in_range(uint64_t addr, uint64_t low, uint64_t length) { return addr >= low && addr < low + length; }

std::string counter_text(const std::vector<uint32_t>& counts) {
  static const char* names[] = {"ECC_COR", "ECC_UNC", "RESIDUE", "RANGE", "VERIFY", "WDOG", "RETRY"};
  std::string text;
  for (size_t i = 0; i < counts.size(); i++)
    text += std::string(i ? " " : "") + names[i] + " " + std::to_string(counts[i]);
  return text;
}

// RETRY BEHIND A HELD COMPLETION WRITE

// Job A (a small MODEXP or MODMUL on ring 0) has its operand reads answered
// `hold` cycles after AR and one injected release residue detection in its
// first attempt, after every load has answered. Every AW waits `hold` cycles
// for AWREADY. Job B (a long MODEXP on ring 1) is aborted once A's context
// stops, so that B's record is the first write of the run, after more than
// WD_ALLOW cycles without one, and A's retry store waits behind it. A must end
// OK with RETRIED and one residue count, and B ABORTED.
unsigned test_retry_idle_record(const Case& c) {
  BenchOptions options;
  options.seed = c.seed();
  options.trace_jobs = c.get("trace", 0);
  Bench bench(options);

  const uint32_t allow = uint32_t(c.get("allow", 20000));
  const uint64_t hold = uint64_t(c.get("hold", allow - 300));
  const uint64_t submit_delay = uint64_t(c.get("submit", 3000));
  const uint64_t mask = uint64_t(c.get("mask", 1)) << unsigned(c.get("shift", 8));
  const double most = double(c.get("most", 90)) / 100.0;

  // SETUP
  bench.reset(8);
  const uint64_t reset_end = bench.cycle();
  bench.setup_ring(0, tb::ring_at(0));
  bench.setup_ring(1, tb::ring_at(1));
  bench.reg_write(R_WD_ALLOW, allow);
  bench.mem().latency = unsigned(c.get("read", 100));
  bench.mem().write_latency = int(c.get("write", 100));
  bench.mem().aw_ready_wait = unsigned(hold);
  bench.mem().add_read_delay({kSlowBase, kSlowEnd, hold - bench.mem().latency});
  if (hold + uint64_t(bench.mem().write_latency) + 16 >= allow)
    bench.fail("a burst held " + std::to_string(hold) + " cycles does not end within WD_ALLOW");

  // injection and observation
  int ctx = -1;
  unsigned loads_answered = 0, loads_at_flip = 0;
  uint64_t flip_cycle = 0, stop_cycle = 0, retry_request = 0, release_count = 0, expiry = 0;
  bool request_gone = false;
  tb::FaultHooks hooks;
  const bool print_events = c.get("events", 0);
  hooks.event = [&](int kind, int arg0, int arg1, int arg2) {
    if (print_events)
      printf("    event %d (%d, %d, %d) at cycle %llu\n", kind, arg0, arg1, arg2, (unsigned long long)bench.cycle());
    if (kind == EV_JOB && uint32_t(arg1) == kTargetTag) ctx = arg0;
    if (ctx < 0 || arg0 != ctx) return;
    if (kind == EV_LOAD) loads_answered++;
    if (kind == EV_STOP && flip_cycle && !stop_cycle) stop_cycle = bench.cycle();
    if (kind == EV_EXPIRE && !expiry) expiry = bench.cycle();
    if (kind == EV_WD_COUNT && arg2 == kAtRelease && stop_cycle) release_count = uint64_t(arg1);
  };
  hooks.arm = [&] { return ctx < 0 || retry_request ? -1 : kStoreRequest; };
  hooks.poll = [&](int, uint64_t value, uint64_t, uint64_t& low, uint64_t&) {
    const bool own = (value & 1) && int((value >> 8) & 0xff) == ctx;
    if (!flip_cycle) {
      if (!own) return;
      low = mask;
      flip_cycle = bench.cycle();
      loads_at_flip = loads_answered;
      return;
    }
    if (!stop_cycle) return;
    if (!own) request_gone = true;
    else if (request_gone) retry_request = bench.cycle();
  };
  tb::FaultHookScope scope(bench, hooks);

  // JOBS
  Placer other_placer(bench, false, kOtherBase);
  const Descriptor other_desc =
      tb::random_modexp(bench, other_placer, unsigned(c.get("other_s", 32)), unsigned(c.get("other_w", 4)),
                        unsigned(c.get("other_xbits", 2048)), true);
  const int other = bench.add_job(1, other_desc, "B, ring 1 MODEXP");
  bench.enable(true);
  bench.run_until([] { return false; }, submit_delay);
  Placer placer(bench, true, kSlowBase);
  TargetSpec spec;
  spec.opcode = c.text("job", "modmul") == "modexp" ? OP_MODEXP : OP_MODMUL;
  spec.s = unsigned(c.get("s", 1));
  spec.window = unsigned(c.get("w", 1));
  spec.x_bits = unsigned(c.get("xbits", 16));
  const Target target = place_target(bench, placer, spec);
  Job& job = bench.jobs()[target.id];
  job.expected_flags = 1;
  bench.expect_fault(R_CNT_RESIDUE);
  bench.expect_fault(R_CNT_RETRY);
  printf("    A submitted at cycle %llu, watchdog bound %llu cycles before WD_ALLOW\n",
         (unsigned long long)bench.cycle(), (unsigned long long)tb::watchdog_bound(job.desc));

  // The abort is written as soon as the bench sees A's context stop on the
  // injected detection, so B's record comes out during A's retry.
  bool ran = bench.run_until([&] { return stop_cycle != 0 || job.completed; }, kJobLimit);
  if (job.fetched && job.expect.status != ST_OK)
    bench.fail(std::string("the model expects ") + status_name(job.expect.status) + " for A, so A is not a valid job");
  if (!flip_cycle) {
    bench.fail("A's store request was never seen, so no flip was made");
    return finish(bench, false);
  }
  if (!stop_cycle) {
    bench.fail("A's context never stopped after the flip");
    return finish(bench, false);
  }
  const uint64_t abort_cycle = bench.cycle();
  bench.abort_ring(1);
  ran = bench.run_jobs(kJobLimit) && ran;

  // OBSERVED TIMELINE
  const Job& record_job = bench.jobs()[other];
  const uint64_t cq_base = tb::ring_at(1).cq_base, result = job.desc.ptr(D_PTR_RESULT) & ~15ull;
  const AddressRecord* record = nullptr;
  const AddressRecord* result_aw = nullptr;
  const AddressRecord* first_write = nullptr;
  unsigned reads_after_flip = 0;
  for (const AddressRecord& entry : bench.address_log()) {
    if (!entry.write) {
      reads_after_flip += in_range(entry.addr, kSlowBase, kSlowEnd - kSlowBase) && entry.valid_cycle > flip_cycle;
      continue;
    }
    if (!first_write) first_write = &entry;
    if (!record && in_range(entry.addr, cq_base, 16ull << tb::ring_at(1).cq_log2)) record = &entry;
    if (!result_aw && in_range(entry.addr, result, 8ull * spec.s)) result_aw = &entry;
  }
  printf("    flip at cycle %llu after %u of A's loads answered, context stop at %llu, CMD.ABORT of ring 1 at %llu\n",
         (unsigned long long)flip_cycle, loads_at_flip, (unsigned long long)stop_cycle,
         (unsigned long long)abort_cycle);
  printf("    %u of A's operand reads held %llu cycles, %u after the flip\n", bench.mem().delayed_reads(),
         (unsigned long long)hold, reads_after_flip);
  if (bench.mem().delayed_reads() < 4) bench.fail("fewer than four of A's operand reads were held");
  if (loads_at_flip < 4) bench.fail("the flip came before all four of A's loads had answered");
  if (reads_after_flip) bench.fail("A read its operands again after the flip, so the retry did not run from the store");

  // B's record is the first write after an idle spell longer than WD_ALLOW
  if (!record) {
    bench.fail("B's completion record AW was never seen");
  } else {
    printf("    B's record AW valid at %llu, taken at %llu, %llu cycles after the reset with no write before it\n",
           (unsigned long long)record->valid_cycle, (unsigned long long)record->accept_cycle,
           (unsigned long long)(record->valid_cycle - reset_end));
    if (first_write != record) bench.fail("B's record was not the first write of the run");
    if (record->valid_cycle <= stop_cycle) bench.fail("B's record AW rose before A's first attempt had stopped");
    if (record->valid_cycle - reset_end <= allow) bench.fail("B's record came within WD_ALLOW cycles of the reset");
    if (record->accept_cycle - record->valid_cycle < hold) bench.fail("B's record AW was not held for the hold");
  }

  // A's retry store was requested while the record waited, and waited for
  // most of the hold
  if (!retry_request) {
    bench.fail("A's retry store request was never seen");
  } else if (record) {
    const bool behind = retry_request > record->valid_cycle && record->accept_cycle > retry_request;
    const uint64_t wait = behind ? record->accept_cycle - retry_request : 0;
    printf("    A's retry store requested at %llu, %llu cycles after its stop and %lld after B's record AW rose, then "
           "waited %llu of the %llu\n",
           (unsigned long long)retry_request, (unsigned long long)(retry_request - stop_cycle),
           (long long)(retry_request - record->valid_cycle), (unsigned long long)wait, (unsigned long long)hold);
    if (retry_request <= record->valid_cycle) bench.fail("A's retry store was requested before B's record AW rose");
    if (double(wait) < most * double(hold))
      bench.fail("A's retry store waited " + std::to_string(wait) + " cycles behind B's record, less than " +
                 std::to_string(int(most * 100)) + " % of the hold");
  }
  if (result_aw) {
    printf("    A's result AW valid at %llu, taken at %llu, watchdog count %llu at release\n",
           (unsigned long long)result_aw->valid_cycle, (unsigned long long)result_aw->accept_cycle,
           (unsigned long long)release_count);
    if (record && (result_aw->valid_cycle < record->accept_cycle ||
                   result_aw->valid_cycle > record->accept_cycle + kQueuedAw))
      bench.fail("A's result AW did not follow B's record AW at once");
    if (result_aw->accept_cycle - result_aw->valid_cycle < hold) bench.fail("A's result AW was not held for the hold");
    if (retry_request && release_count > retry_request - stop_cycle + kReleaseSlack)
      bench.fail("A's watchdog counted " + std::to_string(release_count) + " cycles up to its release, more than the " +
                 std::to_string(retry_request - stop_cycle + kReleaseSlack) +
                 " from its stop to its store request and the release, so part of the wait was counted");
  } else {
    printf("    A wrote no result\n");
  }
  if (expiry) printf("    watchdog expiry of A's context at %llu\n", (unsigned long long)expiry);

  // OUTCOME
  if (!job.completed) {
    bench.fail("A has no completion");
  } else {
    printf("    %s: %s, flags %u, CYCLES %u\n", job.label.c_str(), status_name(job.record.status), job.record.flags,
           job.record.cycles);
    if (job.record.status != ST_OK)
      bench.fail(std::string("A completed ") + status_name(job.record.status) + ", expected OK");
    if (!(job.record.flags & 1)) bench.fail("A completed without RETRIED");
    const std::vector<uint8_t> bytes = bench.mem().read_bytes(job.desc.ptr(D_PTR_RESULT), 8ull * spec.s);
    if (bytes != job.expect.result) bench.fail("A's result in memory differs from the model");
    if (bytes != target.reference.to_be(8ull * spec.s)) bench.fail("A's result in memory differs from OpenSSL");
  }
  if (!record_job.completed) {
    bench.fail("B has no completion");
  } else {
    printf("    %s: %s, flags %u\n", record_job.label.c_str(), status_name(record_job.record.status),
           record_job.record.flags);
    if (record_job.record.status != ST_ABORTED)
      bench.fail(std::string("B completed ") + status_name(record_job.record.status) + ", expected ABORTED");
  }

  // exactly the injected detection and its retry
  std::vector<uint32_t> counts;
  for (uint32_t addr = R_CNT_FIRST; addr <= R_CNT_LAST; addr += 4) counts.push_back(bench.reg_read(addr));
  printf("    counters %s\n", counter_text(counts).c_str());
  for (uint32_t addr = R_CNT_FIRST; addr <= R_CNT_LAST; addr += 4) {
    const uint32_t want = addr == R_CNT_RESIDUE || addr == R_CNT_RETRY ? 1 : 0;
    if (counts[(addr - R_CNT_FIRST) / 4] != want)
      bench.fail("counter at " + hex(addr) + " is " + std::to_string(counts[(addr - R_CNT_FIRST) / 4]) + ", expected " +
                 std::to_string(want));
  }
  if (!(bench.reg_read(R_INT_STATUS) & kFaultBit)) bench.fail("INT_STATUS.FAULT clear after the detection");
  return finish(bench, ran);
}

}  // namespace

void register_wdog_retry_tests() { test_registry()["wdog_retry_idle_record"] = test_retry_idle_record; }
