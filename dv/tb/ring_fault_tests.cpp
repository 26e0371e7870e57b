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
#include "model.h"

namespace {

using tb::finish;
using tb::hex;

const uint64_t kDataBase = 0x0000000500000000ull;
const uint8_t kResultFill = 0x5a;
const uint32_t kIntErrRing0 = 1u << 8;

// INJECTION POINTS
// Indices 90 to 94 of ozp_fault_inject
enum RingPoint : int {
  P_CPL_STATE = 90,
  P_CQ_TAIL = 91,
  P_DROP = 92,
};

// Completion engine and ring states as the RTL numbers them
enum CplState : unsigned { CS_IDLE = 0, CS_LOAD = 1, CS_ADDR = 2, CS_REQ = 3, CS_WAIT = 4, CS_FIN = 5 };
enum RingState : unsigned { RS_IDLE = 0, RS_FETCH = 1, RS_RUN = 2, RS_CPL = 3 };

// Fields of the polled word
struct RingView {
  unsigned cpl_state, cpl_ring, ring_state, cq_tail;
  explicit RingView(uint64_t v)
      : cpl_state(unsigned(v & 7)),
        cpl_ring(unsigned((v >> 8) & 7)),
        ring_state(unsigned((v >> 16) & 7)),
        cq_tail(unsigned((v >> 32) & 0xfff)) {}
};

struct RingHub {
  std::function<int()> arm;
  std::function<void(int, uint64_t, uint64_t&)> poll;
};

RingHub ring_hub;

struct RingScope {
  RingScope() { ring_hub = RingHub(); }
  ~RingScope() { ring_hub = RingHub(); }
};

}  // namespace

// DPI

extern "C" int ozp_fault_ring_armed() { return ring_hub.arm ? ring_hub.arm() : -1; }

extern "C" void ozp_fault_ring_poll(int point, long long value_lo, long long* mask_lo) {
  uint64_t mask = 0;
  if (ring_hub.poll) ring_hub.poll(point, uint64_t(value_lo), mask);
  *mask_lo = (long long)mask;
}

namespace {

// JOBS

uint64_t place(Bench& bench, uint64_t& next, const std::vector<uint8_t>& bytes) {
  const uint64_t addr = ((next + 4095) & ~4095ull) + 3;
  bench.mem().write_bytes(addr, bytes);
  next = addr + bytes.size();
  return addr;
}

// MODEXP of s words with R² supplied
Descriptor modexp(Bench& bench, uint64_t& next, unsigned s, uint32_t tag) {
  std::mt19937_64& rng = bench.rng();
  BigNum n = BigNum::add(BigNum::random_bits(64 * s - 1, rng), BigNum::power_of_two(64 * s - 1));
  if (!n.is_odd()) n = BigNum::add(n, BigNum(1));
  const BigNum a = BigNum::random_below(n, rng);
  const unsigned x_bits = 64;
  BigNum x = BigNum::random_bits(x_bits, rng);
  if (x.is_zero()) x = BigNum(1);

  Descriptor d;
  d.set(D_OPCODE, 1, OP_MODEXP);
  d.set(D_FLAGS, 1, FLAG_R2N);
  d.set(D_WINDOW, 1, 2);
  d.set(D_TAG, 4, tag);
  d.set(D_NWORDS, 2, s);
  d.set(D_XBITS, 2, x_bits);
  for (unsigned offset = D_PTR_RESULT; offset < 128; offset += 8) d.set(offset, 8, 0x0000000700000000ull);
  const size_t length = 8ull * s;
  d.set(D_PTR_N, 8, place(bench, next, n.to_be(length)));
  d.set(D_PTR_A, 8, place(bench, next, a.to_be(length)));
  d.set(D_PTR_X, 8, place(bench, next, x.to_be(x_bits / 8)));
  d.set(D_PTR_R2N, 8, place(bench, next, r_squared(n, s).to_be(length)));
  d.set(D_PTR_RESULT, 8, place(bench, next, std::vector<uint8_t>(length, kResultFill)));
  return d;
}

// ONE FLIP IN THE COMPLETION PATH

// One job runs on ring 0 and a single register of the completion path is
// flipped once. Point 90 flips `mask` into cpl_state_reg at the first cycle in
// state `from` while ring 0 is in state `ring`. Point 91 flips `mask` into
// cq_tail_reg of ring 0 in the cycle its record is picked. Point 92 sets
// drop_reg of ring 0 at the first cycle in state `ring`. With expect=halt
// the record must not be written, ring 0 must halt with ERR set and CQ_TAIL
// unchanged, and after CMD.RESET and ENABLE the ring must run a second job.
// With expect=clean the job completes as the model says.
unsigned test_ring_flip(const Case& c) {
  BenchOptions o;
  o.seed = c.seed();
  Bench bench(o);
  RingScope scope;
  bench.reset(8);
  bench.setup_ring(0, tb::ring_at(0));
  bench.enable(true);

  const int point = int(c.get("point", P_CPL_STATE));
  const unsigned from = unsigned(c.get("from", CS_LOAD));
  const unsigned ring_state = unsigned(c.get("ring", RS_CPL));
  const uint64_t mask = uint64_t(c.get("mask", 2));
  const std::string expect = c.text("expect", "halt");
  if (expect != "halt" && expect != "clean") {
    bench.fail("unknown expect=" + expect);
    return finish(bench, false);
  }

  uint64_t next = kDataBase;
  const unsigned s = unsigned(c.get("s", 2));
  const int id = bench.add_job(0, modexp(bench, next, s, 0x90), c.name);

  uint64_t flip_cycle = 0;
  unsigned tail_before = 0;
  ring_hub.arm = [&] { return flip_cycle ? -1 : point; };
  ring_hub.poll = [&](int, uint64_t value, uint64_t& low) {
    const RingView view(value);
    bool hit = false;
    if (point == P_CPL_STATE) hit = view.cpl_state == from && view.ring_state == ring_state;
    else if (point == P_DROP) hit = view.ring_state == ring_state;
    else hit = view.cpl_state == CS_IDLE && view.ring_state == RS_CPL;
    if (!hit) return;
    low = mask;
    flip_cycle = bench.cycle();
    tail_before = view.cq_tail;
    printf("    flip of point %d (mask %s) at cycle %llu, engine state %u, ring 0 state %u\n", point,
           hex(mask).c_str(), (unsigned long long)flip_cycle, view.cpl_state, view.ring_state);
  };

  // Run until the record is written, or well past the flip
  const uint64_t settle = uint64_t(c.get("settle", 2000));
  Job& job = bench.jobs()[id];
  bench.run_until([&] { return job.completed || (flip_cycle && bench.cycle() > flip_cycle + settle); }, 400000);
  if (!flip_cycle) {
    bench.fail("the flip was never made");
    return finish(bench, false);
  }

  if (expect == "clean") return finish(bench, bench.run_jobs(400000));

  // Halted with ERR, nothing written
  if (job.completed) bench.fail(job.label + ": completion written after the flip, expected none");
  const uint32_t status = bench.reg_read(ring_reg(0, RR_STATUS));
  const uint32_t tail = bench.reg_read(ring_reg(0, RR_CQ_TAIL));
  const uint32_t int_status = bench.reg_read(R_INT_STATUS);
  printf("    ring 0 STATUS %s, CQ_TAIL %u, INT_STATUS %s\n", hex(status).c_str(), tail, hex(int_status).c_str());
  if ((status & 3) != 2) bench.fail("ring 0 STATUS " + hex(status) + ", expected HALTED and not BUSY");
  if (!(int_status & kIntErrRing0)) bench.fail("INT_STATUS " + hex(int_status) + " without ERR of ring 0");
  if (point != P_CQ_TAIL && tail != tail_before)
    bench.fail("CQ_TAIL " + std::to_string(tail) + ", expected " + std::to_string(tail_before));
  bench.clear_interrupts();

  // Recovery by ring reset
  job.no_completion = true;
  bench.reset_ring(0);
  bool ran = bench.wait_reset_done(0, 10000);
  bench.set_ring_enable(0, true);
  bench.add_job(0, modexp(bench, next, s, 0x91), c.name + " after the reset");
  ran = ran && bench.run_jobs(400000);
  return finish(bench, ran);
}

}  // namespace

void register_ring_fault_tests() { test_registry()["fault_ring_flip"] = test_ring_flip; }
