#include <cstdio>
#include <cstring>
#include <map>
#include <random>

#include "bench.h"
#include "cases.h"
#include "keys.h"
#include "ref_openssl.h"
#include "verilated.h"

namespace {

using tb::build_crt;
using tb::crt_spec;
using tb::CrtSpec;
using tb::finish;
using tb::hex;
using tb::kCqBase;
using tb::kSqBase;
using tb::Placer;
using tb::ring_at;
using tb::watchdog_bound;

Backpressure backpressure(long level) {
  if (level <= 0) return Backpressure();
  if (level == 1) return Backpressure{0.7, 0.7, 0.7, 0.7, 0.7, 0.0, 0};
  if (level == 2) return Backpressure{0.3, 0.4, 0.3, 0.3, 0.3, 0.0, 0};
  // mostly ready, with stalls of up to 60 cycles
  return Backpressure{0.9, 0.9, 0.9, 0.9, 0.9, 0.01, 60};
}

BenchOptions options(const Case& c) {
  BenchOptions o;
  o.seed = c.seed();
  o.bp = backpressure(c.get("bp", 1));
  o.trace_jobs = c.get("trace", 0);
  o.clear_in_traffic = c.get("clear", 0);
  return o;
}

// Random odd modulus of exactly s words, top word nonzero
BigNum random_modulus(unsigned s, std::mt19937_64& rng, bool full_top) {
  unsigned bits = full_top ? 64 * s : 64 * (s - 1) + 1 + unsigned(rng() % 64);
  if (s == 1 && bits < 2) bits = 2;
  BigNum n = BigNum::random_bits(bits, rng);
  n = BigNum::add(n, BigNum::power_of_two(bits - 1));
  if (n.bit_length() > bits) n = BigNum::sub(n, BigNum::power_of_two(bits - 1));
  if (!n.is_odd()) n = BigNum::add(n, BigNum(1));
  if (n.bit_length() > 64 * s) n = BigNum::sub(n, BigNum(2));
  if (n < BigNum(3)) n = BigNum(3);
  return n;
}

struct JobSpec {
  uint8_t opcode = OP_MODEXP;
  uint8_t flags = 0;
  unsigned window = 1;
  unsigned s = 1;
  BigNum n, a, b, x, y;
  unsigned x_bits = 1;
  unsigned y_bits = 1;  // MULTIEXP
  int align = -1;         // operand alignment mod 16, -1 random
  int result_align = -1;  // result alignment mod 16, -1 random
  bool r2n = false;
  bool garbage_above = true;  // set exponent bits above X_BITS
};

JobSpec long_job(std::mt19937_64& rng, unsigned s, unsigned x_bits);
Descriptor random_any(Bench& bench, Placer& placer, unsigned s_min, unsigned s_max, unsigned x_max,
                      unsigned crt_min, unsigned crt_max, std::string* label);

// Writes the operands to memory and builds the descriptor.
Descriptor build(Bench& bench, Placer& placer, const JobSpec& spec) {
  std::mt19937_64& rng = bench.rng();
  Descriptor d;
  d.set(D_OPCODE, 1, spec.opcode);
  d.set(D_FLAGS, 1, spec.flags | (spec.r2n ? FLAG_R2N : 0));
  d.set(D_WINDOW, 1, spec.window);
  d.set(D_TAG, 4, rng() & 0xffffffff);
  d.set(D_NWORDS, 2, spec.s);
  d.set(D_XBITS, 2, spec.x_bits);

  // unused pointers aim at memory that no job owns
  for (unsigned offset = D_PTR_RESULT; offset < 128; offset += 8) d.set(offset, 8, 0x0000000700000000ull + rng() % 0x100000);

  const size_t length = 8ull * spec.s;
  d.set(D_PTR_N, 8, placer.place(spec.n.to_be(length), spec.align));
  d.set(D_PTR_A, 8, placer.place(spec.a.to_be(length), spec.align));
  if (spec.opcode == OP_MODMUL || spec.opcode == OP_MULTIEXP)
    d.set(D_PTR_B, 8, placer.place(spec.b.to_be(length), spec.align));
  if (spec.opcode == OP_MODEXP || spec.opcode == OP_MULTIEXP) {
    size_t x_length = (spec.x_bits + 7) / 8;
    std::vector<uint8_t> x_bytes = spec.x.low_bits(spec.x_bits).to_be(x_length);
    if (spec.garbage_above && spec.x_bits % 8) x_bytes[0] |= uint8_t(0xff << (spec.x_bits % 8));
    d.set(D_PTR_X, 8, placer.place(x_bytes, spec.align));
  }
  if (spec.opcode == OP_MULTIEXP) {
    d.set(D_YBITS, 2, spec.y_bits);
    std::vector<uint8_t> y_bytes = spec.y.low_bits(spec.y_bits).to_be((spec.y_bits + 7) / 8);
    if (spec.garbage_above && spec.y_bits % 8) y_bytes[0] |= uint8_t(0xfe << (spec.y_bits % 8));
    d.set(D_PTR_Y, 8, placer.place(y_bytes, spec.align));
  }
  if (spec.r2n) d.set(D_PTR_R2N, 8, placer.place(r_squared(spec.n, spec.s).to_be(length), spec.align));
  d.set(D_PTR_RESULT, 8, placer.reserve(length, spec.result_align));
  return d;
}

// CRT JOBS

// Key whose halves have the given bit lengths, from the case's generator
CrtKey key_for(std::mt19937_64& rng, unsigned p_bits, unsigned q_bits, KeyForm form, bool p_above_q,
               const BigNum& e = BigNum(65537)) {
  KeyRequest request;
  request.p_bits = p_bits;
  request.q_bits = q_bits;
  request.form = form;
  request.p_above_q = p_above_q;
  request.e = e;
  return make_crt_key(rng, request);
}

// Cycle allowance for a job. The architecture note gives the schedule of
// MODEXP and MODMUL only, so the other jobs get a generous count of products:
// two full-length windowed chains and a w = 2 verification for CRT, the joint
// two-bit window for MULTIEXP, and three word-serial folds per FOLD product.
uint64_t job_allowance(const Descriptor& d) {
  const uint64_t s = std::min<uint64_t>(std::max<uint64_t>(d.n_words(), 1), 64), length = s + 1;
  const uint64_t w = std::min<uint64_t>(std::max<uint64_t>(d.window(), 1), 5);
  auto array_cycles = [](uint64_t products, uint64_t l) { return 2 * products * l * (l + 73); };
  uint64_t cycles = 16 * 8 * (length + 8) + 200 * 8 * (length + 8) + 20000;
  uint64_t products = 4;
  switch (d.opcode()) {
    case OP_MODEXP:
    case OP_MODMUL:
      if (d.n_words() >= 1 && d.n_words() <= 64 && d.window() >= 1 && d.window() <= 5 && d.x_bits() >= 1)
        products = schedule_products(d);
      break;
    case OP_MULTIEXP: {
      const uint64_t v = std::min<uint64_t>(w, 2);
      const uint64_t bits = std::max<uint64_t>(std::max(d.x_bits(), d.y_bits()), 1);
      products = (1u << (2 * v)) + 8 + (bits + v - 1) / v * (v + 1) + 16;
      break;
    }
    case OP_CRT: {
      const uint64_t pw = std::min(std::max(d.p_words(), 1u), 32u), qw = std::min(std::max(d.q_words(), 1u), 32u);
      for (uint64_t half : {pw, qw}) {
        const uint64_t half_products = 32 + (64 * half + w - 1) / w * (w + 1) + 4 * (length / (half + 1) + 3) + 32;
        cycles += array_cycles(half_products, half + 1) / 2;
      }
      const uint64_t e_bits = std::min(std::max(d.e_bits(), 1u), 4096u);
      products = 8 + (e_bits + 1) / 2 * 3 + 24;
      cycles += 64 * 8 * (length + 8);
      break;
    }
  }
  cycles += array_cycles(products, length);
  if (d.flags() & FLAG_FOLD) cycles += 2 * products * (1000 + 24 * length);
  return cycles;
}

uint64_t allowance(Bench& bench) {
  uint64_t total = 10000;
  for (const Job& job : bench.jobs()) total += job_allowance(job.desc);
  return total;
}

// Runs every job to its completion within the allowance, then the end checks
unsigned run_and_finish(Bench& bench) { return finish(bench, bench.run_jobs(allowance(bench))); }

void start(Bench& bench, unsigned sq_log2 = 5, unsigned cq_log2 = 5, bool irq_enable = true) {
  bench.reset(8);
  RingSetup ring;
  ring.sq_base = kSqBase;
  ring.cq_base = kCqBase;
  ring.sq_log2 = sq_log2;
  ring.cq_log2 = cq_log2;
  ring.irq_enable = irq_enable;
  bench.setup_ring(0, ring);
  bench.enable(true);
}

BigNum all_ones(unsigned bits) { return BigNum::sub(BigNum::power_of_two(bits), BigNum(1)); }

// Rings 0 to count - 1 with their class chosen per ring
void setup_rings(Bench& bench, unsigned count, const std::function<bool(unsigned)>& high = nullptr) {
  for (unsigned ring = 0; ring < count; ring++) {
    RingSetup setup = ring_at(ring);
    setup.high = high && high(ring);
    bench.setup_ring(ring, setup);
  }
}

// Ring sizes, classes and, with draw_irq, interrupt enables from the seed
void setup_random_rings(Bench& bench, unsigned count, bool draw_irq) {
  std::mt19937_64& rng = bench.rng();
  for (unsigned ring = 0; ring < count; ring++) {
    RingSetup setup = ring_at(ring);
    setup.sq_log2 = 1 + unsigned(rng() % 4);
    setup.cq_log2 = 1 + unsigned(rng() % 4);
    setup.high = rng() % 2;
    if (draw_irq) setup.irq_enable = rng() % 2;
    bench.setup_ring(ring, setup);
  }
}

// Every job is in its submission ring and the scrub has ended, so the first
// pick after ENABLE sees every ring with work.
void wait_filled(Bench& bench) {
  bench.run_until([&] { return bench.backlog_empty(); }, 20000);
  bench.run_until([&] { return (bench.reg_read(R_STATUS) & 2) != 0; }, 20000);
  bench.ticks(200);
}

// Exponent of x_bits bits whose top window is not the last table entry
BigNum top_window_differs(unsigned x_bits, unsigned w, std::mt19937_64& rng) {
  BigNum x = BigNum::random_bits(x_bits, rng);
  unsigned windows = (x_bits + w - 1) / w, shift = (windows - 1) * w;
  unsigned top = 0;
  for (unsigned i = 0; i < w; i++) top |= unsigned(x.bit(shift + i)) << i;
  if (top == (1u << w) - 1) x = BigNum::sub(x, BigNum::power_of_two(shift));
  if (x.is_zero()) x = BigNum(1);
  return x;
}

// Every product of L words processes at least L columns in each of its L rows.
void check_busy(Bench& bench, uint32_t before) {
  uint64_t low_bound = 0;
  for (const Job& job : bench.jobs()) {
    if (!job.completed || job.record.status != ST_OK) continue;
    uint64_t length = job.desc.n_words() + 1;
    low_bound += uint64_t(schedule_products(job.desc)) * length * length;
  }
  uint32_t after = bench.reg_read(R_BUSY_LO);
  uint64_t busy = uint32_t(after - before);
  if (low_bound < (1ull << 32) && busy < low_bound)
    bench.fail("BUSY_LO advanced " + std::to_string(busy) + ", below the " + std::to_string(low_bound) +
               " column cycles of the jobs' products");
}

// REGISTERS

// Array size of the model under test, given by make as +num_pe=
unsigned build_num_pe(const Case& c) {
  const std::string match = Verilated::defaultContextp()->commandArgsPlusMatch("num_pe=");
  if (!match.empty()) return unsigned(std::stoul(match.substr(std::strlen("+num_pe="))));
  return unsigned(c.get("num_pe", 8));
}

unsigned test_registers(const Case& c) {
  Bench bench(options(c));
  bench.reset(8);
  auto expect = [&](uint32_t addr, uint32_t want, const char* what) {
    uint32_t got = bench.reg_read(addr);
    if (got != want) bench.fail(std::string(what) + " reads " + hex(got) + ", expected " + hex(want));
  };
  uint32_t first_status = bench.reg_read(R_STATUS);
  if (first_status & 2) bench.fail("INIT_DONE set right after reset, before the scrub");
  expect(R_ID, 0x4f5a5031, "ID");
  const uint32_t num_pe = build_num_pe(c);
  expect(R_CONFIG, 8 | (4 << 8) | (num_pe << 16), "CONFIG");
  expect(R_CTRL, 0, "CTRL");
  expect(R_INT_STATUS, 0, "INT_STATUS");
  expect(R_INT_ENABLE, 0, "INT_ENABLE");
  expect(R_WD_ALLOW, 256, "WD_ALLOW");
  const uint32_t version = (1u << 24) | (0u << 16) | (8u << 12) | (4u << 8) | num_pe;
  expect(R_VERSION, version, "VERSION");
  for (uint32_t addr = R_CNT_FIRST; addr <= R_CNT_LAST; addr += 4) expect(addr, 0, "fault counter");
  expect(0x04c, 0, "unmapped 0x04c");
  expect(0x0fc, 0, "unmapped 0x0fc");
  expect(0x130, 0, "unmapped ring offset 0x130");
  expect(0x33c, 0, "unmapped ring gap 0x33c");
  expect(0xffc, 0, "unmapped 0xffc");
  for (unsigned ring = 0; ring < 8; ring++) {
    for (uint32_t offset = 0; offset < 0x30; offset += 4) expect(ring_reg(ring, offset), offset == RR_SIZE ? 0x0101 : 0, "ring register");
  }

  // read-only fields, strobes and clamps
  bench.reg_write(R_ID, 0);
  expect(R_ID, 0x4f5a5031, "ID after write");
  bench.reg_write(R_VERSION, ~version);
  expect(R_VERSION, version, "VERSION after write");
  bench.reg_write(R_WD_ALLOW, 0xaabbccdd, 0x2);
  expect(R_WD_ALLOW, 0x0000cc00, "WD_ALLOW after a one-byte write");
  bench.reg_write(R_WD_ALLOW, 256);
  bench.reg_write(R_INT_ENABLE, 0xffffffff);
  expect(R_INT_ENABLE, 0x10000, "INT_ENABLE");
  bench.reg_write(R_INT_ENABLE, 0);
  bench.reg_write(ring_reg(3, RR_SIZE), 0x0d00);
  expect(ring_reg(3, RR_SIZE), 0x0c01, "SIZE clamped to 1..12");
  bench.reg_write(ring_reg(3, RR_CQ_HEAD), 0xffff);
  expect(ring_reg(3, RR_CQ_HEAD), 0xfff, "CQ_HEAD with 4,096 entries");
  bench.reg_write(ring_reg(3, RR_CQ_HEAD), 0);
  bench.reg_write(ring_reg(3, RR_SIZE), 0x0102);
  bench.reg_write(ring_reg(3, RR_SQ_TAIL), 0xfff);
  expect(ring_reg(3, RR_SQ_TAIL), 3, "SQ_TAIL above SQ_LOG2");
  bench.reg_write(ring_reg(3, RR_SQ_TAIL), 0);
  bench.reg_write(ring_reg(3, RR_SQ_BASE_LO), 0xffffffff);
  expect(ring_reg(3, RR_SQ_BASE_LO), 0xffffff80, "SQ_BASE_LO");
  bench.reg_write(ring_reg(3, RR_CQ_BASE_LO), 0xffffffff);
  expect(ring_reg(3, RR_CQ_BASE_LO), 0xfffffff0, "CQ_BASE_LO");
  bench.reg_write(ring_reg(3, RR_CQ_BASE_LO), 0);
  bench.reg_write(ring_reg(3, RR_SQ_BASE_LO), 0);
  expect(ring_reg(3, RR_CMD), 0, "CMD");

  // base and size are locked while the ring is enabled (global ENABLE stays 0)
  bench.reg_write(ring_reg(5, RR_CTRL), 1);
  bench.reg_write(ring_reg(5, RR_SQ_BASE_HI), 0x1234);
  bench.reg_write(ring_reg(5, RR_SIZE), 0x0303);
  expect(ring_reg(5, RR_SQ_BASE_HI), 0, "SQ_BASE_HI written while enabled");
  expect(ring_reg(5, RR_SIZE), 0x0101, "SIZE written while enabled");
  bench.reg_write(ring_reg(5, RR_CTRL), 0);

  // A read that meets a write of the same register returns the old value. Reads
  // accepted after the write's response return the new one.
  uint32_t value = 0x100;
  unsigned same_cycle = 0;
  for (int i = 0; i < 40; i++) {
    uint32_t next = 0x1000 + uint32_t(i);
    Bench::Overlap o = bench.write_and_read(R_WD_ALLOW, next, R_WD_ALLOW);
    if (o.read_accept <= o.write_accept && o.read_data != value)
      bench.fail("WD_ALLOW read with the write gives " + hex(o.read_data) + ", expected the old " + hex(value));
    if (o.read_accept > o.write_done && o.read_data != next)
      bench.fail("WD_ALLOW read after the write's response gives " + hex(o.read_data));
    same_cycle += o.read_accept == o.write_accept;
    value = next;
  }
  if (!same_cycle) bench.fail("no read met a write in the same cycle; the overlap case was not reached");
  bench.reg_write(R_WD_ALLOW, 256);

  // the cycle counter follows the clock
  uint32_t low0 = bench.reg_read(R_CYCLE_LO);
  uint64_t at0 = bench.last_read_accept();
  bench.ticks(1000);
  uint32_t low1 = bench.reg_read(R_CYCLE_LO);
  uint64_t at1 = bench.last_read_accept();
  int64_t drift = int64_t(low1 - low0) - int64_t(at1 - at0);
  if (drift < -2 || drift > 2)
    bench.fail("CYCLE_LO advanced " + std::to_string(low1 - low0) + " over " + std::to_string(at1 - at0) + " cycles");
  expect(R_CYCLE_HI, 0, "CYCLE_HI");
  expect(R_BUSY_LO, 0, "BUSY_LO with no job");

  // INIT_DONE within the scrub time
  uint64_t start = bench.cycle();
  while (!(bench.reg_read(R_STATUS) & 2) && bench.cycle() < start + 6000) bench.ticks(50);
  uint32_t status = bench.reg_read(R_STATUS);
  if (status != 3) bench.fail("STATUS " + hex(status) + " after the scrub, expected IDLE and INIT_DONE");
  return bench.error_count();
}

// MODEXP AND MODMUL

// Directed values at one size: special bases and exponents, each w
unsigned test_modexp(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 1));
  const std::vector<long> windows = c.list("w", {1, 2, 3, 4, 5});
  const unsigned x_bits = unsigned(c.get("xbits", std::min(64 * s, 256u)));
  const long r2n = c.get("r2n", 2);  // 0 absent, 1 supplied, 2 both
  const std::string mix = c.text("mix", "special");
  const long random_jobs = c.get("random", 1);

  unsigned index = 0;
  auto add = [&](JobSpec spec, const std::string& what) {
    spec.s = s;
    spec.r2n = r2n == 2 ? (index % 2) : r2n == 1;
    std::string label = what + " s=" + std::to_string(s) + " w=" + std::to_string(spec.window) +
                        (spec.r2n ? " r2n" : "") + " #" + std::to_string(index++);
    bench.add_job(0, build(bench, placer, spec), label);
  };
  for (long w : windows) {
    BigNum n = random_modulus(s, rng, rng() % 2);
    JobSpec spec;
    spec.window = unsigned(w);
    spec.n = n;
    spec.x_bits = x_bits;
    if (mix == "special") {
      spec.a = BigNum::random_below(n, rng);
      spec.x = top_window_differs(x_bits, unsigned(w), rng);
      add(spec, "modexp top-window");
      spec.a = BigNum(0);
      add(spec, "modexp base-0");
      spec.a = BigNum::sub(n, BigNum(1));
      spec.x = all_ones(x_bits);
      add(spec, "modexp base-N-1 ones");
      spec.a = BigNum::random_below(n, rng);
      spec.x = BigNum(1);
      add(spec, "modexp exp-1 padded");
      spec.x_bits = 1;
      add(spec, "modexp exp-1 short");
      spec.x_bits = x_bits;
    }
    for (long i = 0; i < random_jobs; i++) {
      spec.n = random_modulus(s, rng, rng() % 2);
      spec.a = BigNum::random_below(spec.n, rng);
      spec.x = BigNum::random_bits(x_bits, rng);
      if (spec.x.is_zero()) spec.x = BigNum(1);
      add(spec, "modexp random");
    }
  }
  uint32_t busy_before = bench.reg_read(R_BUSY_LO);
  bool ran = bench.run_jobs(allowance(bench));
  check_busy(bench, busy_before);
  return finish(bench, ran);
}

unsigned test_modmul(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const std::vector<long> sizes = c.list("s", {1, 2, 3});
  const long count = c.get("count", 3);
  unsigned index = 0;
  for (long s : sizes) {
    for (long i = 0; i < count; i++) {
      JobSpec spec;
      spec.opcode = OP_MODMUL;
      spec.s = unsigned(s);
      spec.window = 1 + unsigned(rng() % 5);
      spec.n = random_modulus(spec.s, rng, i % 2);
      spec.a = i == 0 ? BigNum(0) : BigNum::random_below(spec.n, rng);
      spec.b = i == 1 ? BigNum::sub(spec.n, BigNum(1)) : BigNum::random_below(spec.n, rng);
      if (i == 2) spec.a = BigNum::sub(spec.n, BigNum(1));
      spec.r2n = index % 2;
      bench.add_job(0, build(bench, placer, spec), "modmul s=" + std::to_string(s) + " #" + std::to_string(index++));
    }
  }
  return run_and_finish(bench);
}

// Operands and results at every byte alignment mod 16
unsigned test_align(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 3));
  const std::string opcode = c.text("op", "modmul");
  for (int align = 0; align < 16; align++) {
    JobSpec spec;
    spec.opcode = opcode == "modexp" ? OP_MODEXP : OP_MODMUL;
    spec.s = s;
    spec.window = 2;
    spec.n = random_modulus(s, rng, true);
    spec.a = BigNum::random_below(spec.n, rng);
    spec.b = BigNum::random_below(spec.n, rng);
    spec.x_bits = 8 + unsigned(rng() % 24);
    spec.x = BigNum::random_bits(spec.x_bits, rng);
    if (spec.x.is_zero()) spec.x = BigNum(3);
    spec.align = align;
    spec.result_align = (align * 7 + 3) % 16;
    spec.r2n = align % 2;
    bench.add_job(0, build(bench, placer, spec), opcode + " align=" + std::to_string(align));
  }
  return run_and_finish(bench);
}

// ARGUMENT CHECKS

unsigned test_args(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 2));
  const bool modmul_window = c.get("modmul_window", 1);

  auto good = [&](uint8_t opcode) {
    JobSpec spec;
    spec.opcode = opcode;
    spec.s = s;
    spec.window = 2;
    spec.n = random_modulus(s, rng, true);
    spec.a = BigNum::random_below(spec.n, rng);
    spec.b = BigNum::random_below(spec.n, rng);
    spec.x_bits = 20;
    spec.x = BigNum(0x9a5b3);
    return spec;
  };
  auto add = [&](const JobSpec& spec, std::function<void(Descriptor&)> change, const std::string& what) {
    Descriptor d = build(bench, placer, spec);
    change(d);
    bench.add_job(0, d, what);
  };
  auto same = [](Descriptor&) {};
  auto set = [](unsigned offset, unsigned width, uint64_t value) {
    return [=](Descriptor& d) { d.set(offset, width, value); };
  };

  // check 1
  add(good(OP_MODEXP), set(D_OPCODE, 1, 0), "opcode 0");
  add(good(OP_MODEXP), set(D_OPCODE, 1, 5), "opcode 5");
  add(good(OP_MODEXP), set(D_OPCODE, 1, 0xff), "opcode 0xff");
  for (unsigned bit = 4; bit < 8; bit++) add(good(OP_MODEXP), set(D_FLAGS, 1, 1u << bit), "reserved flag " + std::to_string(bit));
  add(good(OP_MODEXP), set(D_RSVD0, 1, 0x01), "reserved byte 3");
  add(good(OP_MODEXP), set(D_RSVD1, 2, 0x8000), "reserved bytes 14-15");
  add(good(OP_MODEXP), set(D_RSVD2, 2, 0x0001), "reserved bytes 22-23");
  add(good(OP_MODEXP), [](Descriptor& d) {
        d.set(D_OPCODE, 1, OP_CRT);
        d.set(D_FLAGS, 1, FLAG_FOLD);
      }, "CRT with FOLD");
  add(good(OP_MODEXP), [](Descriptor& d) {
        d.set(D_OPCODE, 1, 7);
        d.set(D_WINDOW, 1, 0);
      }, "bad opcode before bad window");
  add(good(OP_MODEXP), same, "clean after check 1");

  // check 2
  add(good(OP_MODEXP), set(D_WINDOW, 1, 0), "window 0");
  add(good(OP_MODEXP), set(D_WINDOW, 1, 6), "window 6");
  add(good(OP_MODEXP), set(D_NWORDS, 2, 0), "N_WORDS 0");
  add(good(OP_MODEXP), set(D_NWORDS, 2, 65), "N_WORDS 65");
  add(good(OP_MODEXP), set(D_XBITS, 2, 0), "X_BITS 0");
  add(good(OP_MODEXP), set(D_XBITS, 2, 4097), "X_BITS 4097");
  add(good(OP_MODMUL), set(D_NWORDS, 2, 0), "MODMUL N_WORDS 0");
  add(good(OP_MODMUL), set(D_NWORDS, 2, 65), "MODMUL N_WORDS 65");
  if (modmul_window) add(good(OP_MODMUL), set(D_WINDOW, 1, 0), "MODMUL window 0 [reading: WINDOW checked for every opcode]");
  add(good(OP_MODEXP), [](Descriptor& d) {
        d.set(D_PWORDS, 2, 77);
        d.set(D_YBITS, 2, 9999);
        d.set(D_EBITS, 2, 1);
      }, "unused size fields ignored");
  add(good(OP_MODEXP), same, "clean after check 2");

  // checks 4 to 7 on loaded operands
  {
    JobSpec spec = good(OP_MODEXP);
    spec.n = s > 1 ? BigNum::add(BigNum::power_of_two(64 * (s - 1) - 1), BigNum(1)) : BigNum(0);
    spec.a = BigNum(0);
    add(spec, same, "zero top word of N");
  }
  {
    JobSpec spec = good(OP_MODEXP);
    spec.n = BigNum::add(BigNum::power_of_two(64 * s - 1), BigNum(2));
    add(spec, same, "even N");
    spec.x = BigNum(0);
    add(spec, same, "even N before zero exponent");
  }
  {
    JobSpec spec = good(OP_MODEXP);
    spec.x = BigNum(0);
    add(spec, same, "zero exponent with bits above X_BITS");
    spec.a = spec.n;
    add(spec, same, "zero exponent before base range");
  }
  {
    JobSpec spec = good(OP_MODEXP);
    spec.a = spec.n;
    add(spec, same, "base equal to N");
    spec.a = BigNum::add(spec.n, BigNum(5));
    add(spec, same, "base above N");
  }
  {
    JobSpec spec = good(OP_MODMUL);
    spec.b = spec.n;
    add(spec, same, "MODMUL B equal to N");
  }
  {
    JobSpec spec = good(OP_MODEXP);
    spec.s = 1;
    spec.n = BigNum(1);
    spec.a = BigNum(0);
    add(spec, same, "N = 1");
    spec.n = BigNum(2);
    add(spec, same, "N = 2 before even");
    spec.n = BigNum(3);
    spec.a = BigNum(2);
    add(spec, same, "N = 3");
  }
  add(good(OP_MODEXP), same, "clean at the end");
  return run_and_finish(bench);
}

// BUS ERRORS

unsigned test_bus_errors(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 16));
  const unsigned x_bits = unsigned(c.get("xbits", std::min(64 * s, 256u)));

  auto spec_for = [&](uint8_t opcode) {
    JobSpec spec;
    spec.opcode = opcode;
    spec.s = s;
    spec.window = 3;
    spec.n = random_modulus(s, rng, true);
    spec.a = BigNum::random_below(spec.n, rng);
    spec.b = BigNum::random_below(spec.n, rng);
    spec.x_bits = x_bits;
    spec.x = BigNum::random_bits(spec.x_bits, rng);
    spec.r2n = true;
    return spec;
  };
  auto middle_error = [&](const Descriptor& d, unsigned pointer, uint64_t length, uint32_t resp) {
    uint64_t middle = d.ptr(pointer) + length / 2;
    bench.mem().add_error({middle, middle + 1, resp, true, false});
  };

  Descriptor d;
  d = build(bench, placer, spec_for(OP_MODEXP));
  middle_error(d, D_PTR_N, 8 * s, RESP_SLVERR);
  bench.add_job(0, d, "SLVERR in the middle of N");
  bench.add_job(0, build(bench, placer, spec_for(OP_MODEXP)), "clean after SLVERR");

  d = build(bench, placer, spec_for(OP_MODEXP));
  middle_error(d, D_PTR_X, (x_bits + 7) / 8, RESP_DECERR);
  bench.add_job(0, d, "DECERR in the middle of X");
  bench.add_job(0, build(bench, placer, spec_for(OP_MODMUL)), "clean after DECERR");

  d = build(bench, placer, spec_for(OP_MODEXP));
  middle_error(d, D_PTR_R2N, 8 * s, RESP_SLVERR);
  bench.add_job(0, d, "SLVERR in the middle of R2N");

  {
    JobSpec spec = spec_for(OP_MODEXP);
    spec.a = spec.n;
    d = build(bench, placer, spec);
    middle_error(d, D_PTR_N, 8 * s, RESP_DECERR);
    bench.add_job(0, d, "bus error before base range");
  }
  d = build(bench, placer, spec_for(OP_MODEXP));
  d.set(D_WINDOW, 1, 0);
  middle_error(d, D_PTR_N, 8 * s, RESP_SLVERR);
  bench.add_job(0, d, "bad window before bus error, no operand read");

  // SLVERR on a middle beat of a result write
  {
    JobSpec spec = spec_for(OP_MODMUL);
    d = build(bench, placer, spec);
    uint64_t middle = d.ptr(D_PTR_RESULT) + 4 * s;
    bench.mem().add_error({middle, middle + 1, RESP_SLVERR, false, true});
    bench.add_job(0, d, "SLVERR on the result write");
  }
  bench.add_job(0, build(bench, placer, spec_for(OP_MODEXP)), "clean after result error");
  {
    // error in the first burst of a result that needs several
    JobSpec spec = spec_for(OP_MODMUL);
    spec.s = 64;
    spec.n = random_modulus(64, rng, true);
    spec.a = BigNum::random_below(spec.n, rng);
    spec.b = BigNum::random_below(spec.n, rng);
    spec.r2n = false;
    d = build(bench, placer, spec);
    uint64_t first_beat = d.ptr(D_PTR_RESULT) + 20;
    bench.mem().add_error({first_beat, first_beat + 1, RESP_DECERR, false, true});
    bench.add_job(0, d, "DECERR in the first burst of a 512-byte result");
  }

  // descriptor read error on the next submission slot
  unsigned desc_slot = unsigned(bench.jobs().size());
  bench.mem().add_error({kSqBase + 128ull * desc_slot + 70, kSqBase + 128ull * desc_slot + 71, RESP_DECERR, true, false});
  bench.add_job(0, build(bench, placer, spec_for(OP_MODEXP)), "descriptor read DECERR");
  bench.add_job(0, build(bench, placer, spec_for(OP_MODEXP)), "clean after descriptor error");

  return run_and_finish(bench);
}

// TIMING EQUALITY

BigNum fold_modulus(unsigned k, uint64_t c) { return BigNum::sub(BigNum::power_of_two(k), BigNum(c)); }

// Largest bit length of c that FOLD accepts at a modulus of k bits
unsigned fold_c_bits(unsigned k) { return std::min(32u, (k - 2) / 2); }

// Random odd c of at most `bits` bits
uint64_t random_fold_c(std::mt19937_64& rng, unsigned bits) {
  uint64_t c = bits >= 64 ? rng() : rng() & ((1ull << bits) - 1);
  return c | 1;
}

// Jobs of equal opcode, sizes, w and flags whose exponents and bases differ
// must take equal CYCLES.
unsigned test_timing(const Case& c) {
  BenchOptions o = options(c);
  o.bp = Backpressure();
  Bench bench(o);
  start(bench);
  Placer placer(bench, true);
  std::mt19937_64& rng = bench.rng();
  const std::string op = c.text("op", "modexp");
  const bool fold = c.get("fold", 0);
  const unsigned s = unsigned(c.get("s", 4));
  const std::vector<long> windows = c.list("w", {1, 2, 3, 4, 5});
  const unsigned x_bits = unsigned(c.get("xbits", 64 * s));
  const bool r2n = c.get("r2n", 1);
  const unsigned half_words = unsigned(c.get("half", 2));
  const unsigned k = unsigned(c.get("k", 64 * s));

  std::vector<std::vector<int>> groups;
  for (long w : windows) {
    std::vector<int> group;
    auto add = [&](const Descriptor& d, const std::string& name) {
      group.push_back(bench.add_job(0, d, "timing " + op + (fold ? " fold " : " ") + name + " w=" + std::to_string(w)));
    };
    if (op == "crt") {
      // exponents 1, all ones and random, e from 1 to all ones, c from 0 to N - 1
      const unsigned bits = 64 * half_words, e_bits = 2 * bits;
      const uint8_t flags = r2n ? (FLAG_R2N | FLAG_R2P | FLAG_R2Q) : 0;
      BigNum e_ones = all_ones(e_bits);
      BigNum e_random = BigNum::add(BigNum::random_bits(e_bits, rng), BigNum::power_of_two(e_bits - 1));
      if (e_random.bit_length() > e_bits) e_random = BigNum::sub(e_random, BigNum::power_of_two(e_bits - 1));
      if (!e_random.is_odd()) e_random = BigNum::add(e_random, BigNum(1));
      struct Member {
        KeyForm form;
        BigNum e;
        int base;  // 0, 1 for N - 1, 2 random
        const char* name;
      };
      const Member members[] = {
          {KeyForm::ONE, BigNum(1), 2, "dp=dq=e=1"},
          {KeyForm::ONES, BigNum(0), 2, "dp=dq all ones"},
          {KeyForm::STANDARD, BigNum(65537), 0, "e=65537 c=0"},
          {KeyForm::STANDARD, e_ones, 1, "e all ones c=N-1"},
          {KeyForm::STANDARD, e_random, 2, "e random"},
      };
      for (const Member& member : members) {
        CrtKey key = key_for(rng, bits, bits, member.form, rng() % 2, member.e);
        BigNum base = member.base == 0 ? BigNum(0)
                      : member.base == 1 ? BigNum::sub(key.n, BigNum(1))
                                         : BigNum::random_below(key.n, rng);
        CrtSpec spec = crt_spec(key, base, unsigned(w), flags);
        spec.e_bits = e_bits;
        spec.align = 5;
        spec.result_align = 11;
        add(build_crt(bench, placer, spec), member.name);
      }
    } else {
      for (int kind = 0; kind < 5; kind++) {
        JobSpec spec;
        spec.s = s;
        spec.window = unsigned(w);
        spec.r2n = r2n;
        spec.x_bits = x_bits;
        spec.y_bits = unsigned(c.get("ybits", x_bits));
        spec.align = 5;
        spec.result_align = 11;
        spec.opcode = op == "modmul" ? OP_MODMUL : op == "multiexp" ? OP_MULTIEXP : OP_MODEXP;
        if (fold) {
          // c and the bit length of N vary, the word count does not
          unsigned bits = kind == 4 && k > 64 * (s - 1) + 8 ? k - 5 : k;
          uint64_t cc = kind == 0 ? 1 : kind == 1 ? (1ull << fold_c_bits(bits)) - 1 : random_fold_c(rng, fold_c_bits(bits));
          spec.flags = FLAG_FOLD;
          spec.n = fold_modulus(bits, cc);
        } else {
          spec.n = random_modulus(s, rng, kind % 2);
        }
        spec.a = kind == 3 ? BigNum(0) : kind == 1 ? BigNum::sub(spec.n, BigNum(1)) : BigNum::random_below(spec.n, rng);
        spec.b = kind == 1 ? BigNum::sub(spec.n, BigNum(1)) : kind == 3 ? BigNum(0) : BigNum::random_below(spec.n, rng);
        const char* names[] = {"exp-1 padded", "all ones", "random", "random base-0", "random"};
        spec.x = kind == 0 ? BigNum(1) : kind == 1 ? all_ones(x_bits) : BigNum::random_bits(x_bits, rng);
        spec.y = kind == 0 ? all_ones(spec.y_bits) : kind == 1 ? BigNum(1) : BigNum::random_bits(spec.y_bits, rng);
        if (spec.x.is_zero()) spec.x = BigNum(2);
        if (spec.y.is_zero()) spec.y = BigNum(2);
        add(build(bench, placer, spec), names[kind]);
      }
    }
    groups.push_back(group);
  }
  bool ran = bench.run_jobs(allowance(bench));
  for (const auto& group : groups) {
    const Job& first = bench.jobs()[group[0]];
    std::string line = "    w=" + std::to_string(first.desc.window()) + " CYCLES:";
    for (int id : group) {
      const Job& job = bench.jobs()[id];
      line += " " + (job.completed ? std::to_string(job.record.cycles) + "/" + status_name(job.record.status) : std::string("none"));
      if (job.completed && first.completed && job.record.cycles != first.record.cycles)
        bench.fail(job.label + ": CYCLES " + std::to_string(job.record.cycles) + " differs from " +
                   std::to_string(first.record.cycles) + " of " + first.label);
    }
    printf("%s\n", line.c_str());
  }
  return finish(bench, ran);
}

// WINDOW-INDEPENDENT TIMING BESIDE ANOTHER JOB

// A CRT job on ring 0 beside the same background MODEXP on ring 1, run three
// times from reset with dp = dq = 1, dp and dq all ones, and random dp and dq
// of equal length. Both jobs' CYCLES must repeat exactly across the runs,
// because no table read may depend on a window value.
unsigned test_timing_beside(const Case& c) {
  const unsigned half_words = unsigned(c.get("half", 4));
  const unsigned w = unsigned(c.get("w", 5));
  const unsigned background_w = unsigned(c.get("bgw", 3));
  const unsigned bits = 64 * half_words, s = 2 * half_words;
  const unsigned e_bits = 2 * bits;
  const uint8_t flags = c.get("r2n", 1) ? (FLAG_R2N | FLAG_R2P | FLAG_R2Q) : 0;

  // Operands come from their own generator, so every run's bench sees the same draws.
  std::mt19937_64 operands(c.seed() ^ 0xc47ull);
  struct Member {
    KeyForm form;
    BigNum e;
    const char* name;
  };
  const Member members[] = {
      {KeyForm::ONE, BigNum(1), "dp=dq=1"},
      {KeyForm::ONES, BigNum(0), "dp=dq all ones"},
      {KeyForm::STANDARD, BigNum(65537), "dp, dq random"},
  };
  std::vector<CrtSpec> measured;
  for (const Member& member : members) {
    CrtKey key = key_for(operands, bits, bits, member.form, true, member.e);
    CrtSpec spec = crt_spec(key, BigNum::random_below(key.n, operands), w, flags);
    spec.e_bits = e_bits;
    spec.align = 5;
    spec.result_align = 11;
    measured.push_back(spec);
  }
  // long enough by default to run beside both exponent chains
  JobSpec background = long_job(operands, s, unsigned(c.get("bgx", 64 * s)));
  background.window = background_w;
  background.align = 3;
  background.result_align = 7;

  unsigned errors = 0;
  std::vector<uint32_t> measured_cycles, background_cycles;
  for (unsigned run = 0; run < 3; run++) {
    BenchOptions o = options(c);
    o.bp = Backpressure();
    Bench bench(o);
    bench.reset(8);
    setup_rings(bench, 2);
    Placer placer(bench, true);
    const int m = bench.add_job(0, build_crt(bench, placer, measured[run]), std::string("measured CRT, ") + members[run].name);
    const int b = bench.add_job(1, build(bench, placer, background), "background MODEXP");
    wait_filled(bench);
    bench.enable(true);
    const bool ran = bench.run_jobs(allowance(bench));
    const Job& measured_job = bench.jobs()[m];
    const Job& background_job = bench.jobs()[b];
    printf("    run %u (%s): measured CYCLES %u, background CYCLES %u\n", run, members[run].name,
           measured_job.record.cycles, background_job.record.cycles);
    if (measured_job.completed && background_job.completed) {
      measured_cycles.push_back(measured_job.record.cycles);
      background_cycles.push_back(background_job.record.cycles);
    }
    errors += finish(bench, ran);
  }
  if (measured_cycles.size() != 3) {
    printf("    ERROR: not every run completed both jobs\n");
    return errors + 1;
  }
  for (unsigned run = 1; run < 3; run++) {
    if (measured_cycles[run] != measured_cycles[0]) {
      printf("    ERROR: CRT job with %s took %u cycles, with %s %u\n", members[run].name, measured_cycles[run],
             members[0].name, measured_cycles[0]);
      errors++;
    }
    if (background_cycles[run] != background_cycles[0]) {
      printf("    ERROR: background job beside %s took %u cycles, beside %s %u\n", members[run].name,
             background_cycles[run], members[0].name, background_cycles[0]);
      errors++;
    }
  }
  return errors;
}

// COMPLETION RING FULL

unsigned test_cq_full(const Case& c) {
  BenchOptions o = options(c);
  o.hold_cq_head = true;
  Bench bench(o);
  const unsigned full = unsigned(c.get("ring", 0)) % 8;
  const unsigned beside = (full + 1) % 8;
  bench.reset(8);
  RingSetup held = ring_at(full);
  held.sq_log2 = 3;
  held.cq_log2 = 1;
  bench.setup_ring(full, held);
  bench.enable(true);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  for (int i = 0; i < 4; i++) {
    JobSpec spec;
    spec.opcode = OP_MODMUL;
    spec.s = 2;
    spec.window = 1;
    spec.n = random_modulus(2, rng, true);
    spec.a = BigNum::random_below(spec.n, rng);
    spec.b = BigNum::random_below(spec.n, rng);
    bench.add_job(full, build(bench, placer, spec), "cq-full modmul #" + std::to_string(i));
  }
  // The next ring runs beside it and must not be held by the full completion ring.
  bench.setup_ring(beside, ring_at(beside));
  for (int i = 0; i < 3; i++) {
    JobSpec spec = long_job(rng, 2, 20);
    bench.add_job(beside, build(bench, placer, spec), "beside #" + std::to_string(i));
  }

  // A two-entry completion ring holds one record, so the held ring stops after each job.
  auto count = [&](unsigned ring, bool fetched) {
    unsigned n = 0;
    for (const Job& job : bench.jobs()) n += job.ring == ring && (fetched ? job.fetched : job.completed);
    return n;
  };
  unsigned done = 0;
  uint64_t limit = bench.cycle() + allowance(bench);
  while (done < 4 && bench.cycle() < limit && !bench.stuck()) {
    bench.service();
    bench.tick();
    if (count(full, false) > done) {
      done = count(full, false);
      bench.run_until([] { return false; }, 3000);
      if (count(full, true) != done) bench.fail("a descriptor was fetched while the completion ring was full");
      bench.release_cq(full);
    }
  }
  if (done < 4) bench.fail("cq-full jobs did not all complete");
  if (count(beside, false) != 3) bench.fail("the ring beside did not finish while the held ring waited for completion room");
  bench.release_cq(beside);
  return finish(bench, done == 4);
}

// RESET IN MID-TRAFFIC

unsigned test_reset(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 8));
  auto spec_for = [&](unsigned w) {
    JobSpec spec;
    spec.s = s;
    spec.window = w;
    spec.n = random_modulus(s, rng, true);
    spec.a = BigNum::random_below(spec.n, rng);
    spec.x_bits = 64 * s;
    spec.x = BigNum::random_bits(spec.x_bits, rng);
    spec.r2n = true;
    return spec;
  };
  for (unsigned i = 0; i < 4; i++) bench.add_job(0, build(bench, placer, spec_for(1 + i)), "before reset #" + std::to_string(i));

  // let the first job finish and the second start, then reset somewhere in it
  uint64_t delay = 200 + rng() % uint64_t(c.get("spread", 4000));
  uint64_t limit = bench.cycle() + allowance(bench);
  while (bench.cycle() < limit && !bench.jobs()[1].fetched && !bench.stuck()) {
    bench.service();
    bench.tick();
  }
  if (!bench.jobs()[1].fetched) bench.fail("second job never fetched before the reset");
  if (c.text("at", "delay") == "result") {
    // reset while the second job's result is being written
    delay = rng() % 8;
    bench.run_until([&] { return bench.jobs()[1].result_started; }, allowance(bench));
    if (!bench.jobs()[1].result_started) bench.fail("second job never started its result write");
  }
  for (uint64_t i = 0; i < delay && !bench.stuck(); i++) {
    bench.service();
    bench.tick();
  }
  printf("    reset at cycle %llu\n", (unsigned long long)bench.cycle());
  bench.reset(3 + unsigned(rng() % 10), true);

  // everything back to reset values
  for (uint32_t offset : {RR_SQ_TAIL, RR_SQ_HEAD, RR_CQ_HEAD, RR_CQ_TAIL, RR_CTRL}) {
    uint32_t value = bench.reg_read(ring_reg(0, offset));
    if (value) bench.fail("ring 0 register +" + hex(offset) + " is " + hex(value) + " after reset");
  }
  if (bench.reg_read(R_CTRL)) bench.fail("CTRL not 0 after reset");
  if (bench.reg_read(R_INT_STATUS)) bench.fail("INT_STATUS not 0 after reset");

  // a clean job afterwards, from slot 0
  RingSetup ring;
  ring.sq_base = kSqBase;
  ring.cq_base = kCqBase;
  ring.sq_log2 = 5;
  ring.cq_log2 = 5;
  bench.setup_ring(0, ring);
  bench.enable(true);
  bench.add_job(0, build(bench, placer, spec_for(4)), "after reset");
  JobSpec mul = spec_for(2);
  mul.opcode = OP_MODMUL;
  mul.b = BigNum::random_below(mul.n, rng);
  bench.add_job(0, build(bench, placer, mul), "after reset modmul");
  return run_and_finish(bench);
}

// RANDOM MIX

// Random MODEXP or MODMUL job with special values now and then
JobSpec random_spec(std::mt19937_64& rng, unsigned s_min, unsigned s_max, unsigned x_max) {
  JobSpec spec;
  spec.opcode = rng() % 3 ? OP_MODEXP : OP_MODMUL;
  spec.s = s_min + unsigned(rng() % (s_max - s_min + 1));
  spec.window = 1 + unsigned(rng() % 5);
  spec.n = random_modulus(spec.s, rng, rng() % 2);
  spec.x_bits = 1 + unsigned(rng() % std::min(64 * spec.s, x_max));
  switch (rng() % 8) {
    case 0: spec.a = BigNum(0); break;
    case 1: spec.a = BigNum::sub(spec.n, BigNum(1)); break;
    default: spec.a = BigNum::random_below(spec.n, rng);
  }
  spec.b = rng() % 8 ? BigNum::random_below(spec.n, rng) : BigNum::sub(spec.n, BigNum(1));
  switch (rng() % 6) {
    case 0: spec.x = BigNum(1); break;
    case 1: spec.x = all_ones(spec.x_bits); break;
    case 2: spec.x = top_window_differs(spec.x_bits, spec.window, rng); break;
    default: spec.x = BigNum::random_bits(spec.x_bits, rng);
  }
  if (spec.x.is_zero()) spec.x = BigNum(1);
  spec.r2n = rng() % 2;
  return spec;
}

// Random jobs over several rings: sizes, windows, exponent lengths, special
// values, R2N and alignments drawn from the seed. MODEXP and MODMUL only, or
// every opcode with FOLD now and then (types=all).
unsigned test_random(const Case& c) {
  Bench bench(options(c));
  bench.reset(8);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned rings = unsigned(c.get("rings", 1));
  const long count = c.get("jobs", 20);
  const unsigned s_min = unsigned(c.get("smin", 1)), s_max = unsigned(c.get("smax", 8));
  const unsigned x_max = unsigned(c.get("xmax", 512));
  setup_random_rings(bench, rings, true);
  bench.enable(true);
  const bool all_types = c.text("types", "modexp,modmul") == "all";
  const unsigned crt_max = unsigned(std::min(c.get("crtmax", s_max), 64l));
  const unsigned crt_min = unsigned(std::min(c.get("crtmin", s_min), long(crt_max)));
  for (long i = 0; i < count; i++) {
    if (all_types) {
      std::string what;
      Descriptor d = random_any(bench, placer, s_min, s_max, x_max, crt_min, crt_max, &what);
      unsigned ring = unsigned(rng() % rings);
      bench.add_job(ring, d, "random #" + std::to_string(i) + " ring " + std::to_string(ring) + " " + what);
      continue;
    }
    JobSpec spec = random_spec(rng, s_min, s_max, x_max);
    unsigned ring = unsigned(rng() % rings);
    char label[96];
    snprintf(label, sizeof label, "random #%ld ring %u %s s=%u w=%u xbits=%u%s", i, ring,
             spec.opcode == OP_MODEXP ? "modexp" : "modmul", spec.s, spec.window, spec.x_bits, spec.r2n ? " r2n" : "");
    bench.add_job(ring, build(bench, placer, spec), label);
  }
  // Optionally quiesce in the middle: clear ENABLE, wait for IDLE, check, resume.
  const long pause_after = c.get("pause", 0);
  if (pause_after) {
    bench.run_until([&] {
      unsigned done = 0;
      for (const Job& job : bench.jobs()) done += job.completed;
      return long(done) >= pause_after;
    }, allowance(bench));
    bench.enable(false);
    bool idle = bench.run_until([&] { return (bench.reg_read(R_STATUS) & 1) != 0; }, allowance(bench));
    if (!idle) bench.fail("STATUS.IDLE never set after CTRL.ENABLE was cleared");
    for (const Job& job : bench.jobs()) {
      if (job.fetched && !job.completed) bench.fail(job.label + ": in flight while STATUS.IDLE is set");
    }
    if (!bench.mem().idle()) bench.fail("AXI transactions outstanding while STATUS.IDLE is set");
    bench.run_until([] { return false; }, 2000);
    bench.enable(true);
  }
  return run_and_finish(bench);
}

// Block resets at random points of random traffic on several rings
unsigned test_reset_random(const Case& c) {
  Bench bench(options(c));
  bench.reset(8);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const long rounds = c.get("rounds", 4);
  for (long round = 0; round <= rounds && !bench.stuck(); round++) {
    unsigned rings = 1 + unsigned(rng() % 4);
    setup_random_rings(bench, rings, false);
    bench.enable(true);
    for (int i = 0; i < 8; i++) {
      unsigned ring = unsigned(rng() % rings);
      bench.add_job(ring, build(bench, placer, random_spec(rng, 1, 10, 200)),
                    "round " + std::to_string(round) + " job " + std::to_string(i) + " ring " + std::to_string(ring));
    }
    if (round == rounds) break;  // the last round runs to the end
    uint64_t delay = 2100 + rng() % 30000;
    bench.run_until([] { return false; }, delay);
    printf("    round %ld: reset at cycle %llu\n", round, (unsigned long long)bench.cycle());
    bench.reset(1 + unsigned(rng() % 12), true);
    for (unsigned ring = 0; ring < 8; ring++) {
      for (uint32_t offset : {RR_SQ_TAIL, RR_SQ_HEAD, RR_CQ_HEAD, RR_CQ_TAIL, RR_CTRL, RR_STATUS}) {
        uint32_t value = bench.reg_read(ring_reg(ring, offset));
        if (value) bench.fail("ring " + std::to_string(ring) + " register +" + hex(offset) + " is " + hex(value) + " after reset");
      }
    }
    if (bench.reg_read(R_INT_STATUS)) bench.fail("INT_STATUS not 0 after reset");
    if (bench.reg_read(R_STATUS) & 2) bench.fail("INIT_DONE set right after reset");
  }
  return run_and_finish(bench);
}

// ARRAY UTILIZATION

// Four rings kept full of equal MODEXP jobs. Prints the busy share of the
// array between the first descriptor read and the last completion.
unsigned test_utilization(const Case& c) {
  BenchOptions o = options(c);
  o.bp = Backpressure();
  Bench bench(o);
  bench.reset(8);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 32));
  const unsigned x_bits = unsigned(c.get("xbits", 64 * s));
  const long per_ring = c.get("jobs", 2);
  const unsigned num_pe = unsigned(c.get("num_pe", 8));
  setup_rings(bench, 4);
  for (long i = 0; i < per_ring; i++) {
    for (unsigned ring = 0; ring < 4; ring++) {
      JobSpec spec = long_job(rng, s, x_bits);
      spec.window = 5;
      bench.add_job(ring, build(bench, placer, spec), "ring " + std::to_string(ring) + " job " + std::to_string(i));
    }
  }
  wait_filled(bench);
  uint32_t busy_start = bench.reg_read(R_BUSY_LO);
  uint64_t cycle_start = bench.cycle();
  bench.enable(true);
  bool ran = bench.run_jobs(allowance(bench));
  uint32_t busy_end = bench.reg_read(R_BUSY_LO);
  uint64_t first = ~0ull, last = 0;
  for (const Job& job : bench.jobs()) {
    first = std::min(first, job.fetch_cycle);
    last = std::max(last, job.cpl_aw_cycle);
  }
  double share = double(uint32_t(busy_end - busy_start)) / double(num_pe) / double(last - first);
  printf("    array busy %.1f%% of %llu cycles (%ld x %u-bit MODEXP, w=5, X_BITS=%u, on 4 rings; %llu cycles before the first fetch)\n",
         100.0 * share, (unsigned long long)(last - first), 4 * per_ring, 64 * s, x_bits,
         (unsigned long long)(first - cycle_start));
  if (share > 1.0) bench.fail("busy count above the processing-element cycles");
  return finish(bench, ran);
}

// SEVERAL RINGS

// Jobs on several rings of both classes, completions checked per ring. With
// errors=1 a third of the jobs carry an argument or bus error.
unsigned test_rings(const Case& c) {
  Bench bench(options(c));
  bench.reset(8);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned rings = unsigned(c.get("rings", 4));
  const long per_ring = c.get("jobs", 3);
  const bool errors = c.get("errors", 0);
  for (unsigned ring = 0; ring < rings; ring++) {
    RingSetup setup = ring_at(ring);
    setup.sq_log2 = 2 + ring % 3;
    setup.cq_log2 = 2 + (ring + 1) % 3;
    setup.high = ring % 2;
    setup.irq_enable = ring != 1;
    bench.setup_ring(ring, setup);
  }
  for (long i = 0; i < per_ring; i++) {
    for (unsigned ring = 0; ring < rings; ring++) {
      JobSpec spec;
      spec.opcode = (i + ring) % 2 ? OP_MODMUL : OP_MODEXP;
      spec.s = 1 + unsigned(rng() % 6);
      spec.window = 1 + unsigned(rng() % 5);
      spec.n = random_modulus(spec.s, rng, false);
      spec.a = BigNum::random_below(spec.n, rng);
      spec.b = BigNum::random_below(spec.n, rng);
      spec.x_bits = 1 + unsigned(rng() % (64 * spec.s));
      spec.x = BigNum::random_bits(spec.x_bits, rng);
      if (spec.x.is_zero()) spec.x = BigNum(1);
      spec.r2n = rng() % 2;
      std::string label = "ring " + std::to_string(ring) + " job " + std::to_string(i);
      if (!errors || rng() % 3) {
        bench.add_job(ring, build(bench, placer, spec), label);
        continue;
      }
      // an argument error, or a bus error on an operand read or the result write
      const unsigned kind = unsigned(rng() % 5);
      if (kind == 0) spec.a = spec.n;
      if (kind == 1) spec.n = BigNum::sub(spec.n, BigNum(1));
      if (kind == 2) spec.x = BigNum(0);
      Descriptor d = build(bench, placer, spec);
      const uint64_t length = 8ull * spec.s;
      const uint32_t resp = rng() % 2 ? RESP_SLVERR : RESP_DECERR;
      if (kind == 3) {
        const uint64_t middle = d.ptr(D_PTR_A) + rng() % length;
        bench.mem().add_error({middle, middle + 1, resp, true, false});
      }
      if (kind == 4) {
        const uint64_t middle = d.ptr(D_PTR_RESULT) + rng() % length;
        bench.mem().add_error({middle, middle + 1, resp, false, true});
      }
      const char* names[] = {" base N", " even N", " zero X", " read error", " write error"};
      bench.add_job(ring, d, label + names[kind]);
    }
  }
  bench.enable(true);
  return run_and_finish(bench);
}

// PRIORITY CLASSES

// All rings are filled before the engine is enabled, so every pick sees a
// high-class ring with work until the high class is empty.
unsigned test_priority(const Case& c) {
  Bench bench(options(c));
  bench.reset(8);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const long per_ring = c.get("jobs", 2);
  setup_rings(bench, 8, [&](unsigned ring) { return ring >= 4; });
  for (long i = 0; i < per_ring; i++) {
    for (unsigned ring = 0; ring < 8; ring++) {
      JobSpec spec;
      spec.opcode = OP_MODMUL;
      spec.s = 2;
      spec.window = 1;
      spec.n = random_modulus(2, rng, true);
      spec.a = BigNum::random_below(spec.n, rng);
      spec.b = BigNum::random_below(spec.n, rng);
      bench.add_job(ring, build(bench, placer, spec), "ring " + std::to_string(ring) + " job " + std::to_string(i));
    }
  }
  wait_filled(bench);
  bench.enable(true);
  bool ran = bench.run_jobs(allowance(bench));

  uint64_t last_high = 0, first_low = ~0ull;
  for (const Job& job : bench.jobs()) {
    if (!job.fetched) continue;
    if (job.ring >= 4) last_high = std::max(last_high, job.fetch_cycle);
    else first_low = std::min(first_low, job.fetch_cycle);
  }
  if (first_low < last_high)
    bench.fail("a low-class descriptor was fetched at cycle " + std::to_string(first_low) +
               " before the last high-class one at " + std::to_string(last_high));
  return finish(bench, ran);
}

// A low-class job that holds a context must get a slot in its turn. Two
// high-class jobs take both slots, the low-class job is then fetched, and only
// then do three high-class rings fill up. Priority picks only the ring that
// gets a free context, so the low-class job must end before the high-class
// rings drain. With fold=1 every job is a FOLD job and the ALU queue is
// contended as well.
unsigned test_priority_slots(const Case& c) {
  Bench bench(options(c));
  bench.reset(8);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 4));
  const unsigned x_bits = unsigned(c.get("xbits", 256));
  const long per_ring = c.get("jobs", 3);
  setup_rings(bench, 4, [](unsigned ring) { return ring > 0; });
  const bool fold = c.get("fold", 0);
  auto job = [&](unsigned ring, const std::string& name) {
    JobSpec spec = long_job(rng, s, x_bits);
    spec.window = 1 + unsigned(rng() % 5);
    if (fold) {
      // every product waits for a FOLD on the ALU, so the ALU queue decides the order
      spec.flags = FLAG_FOLD;
      spec.r2n = false;
      spec.n = fold_modulus(64 * s, random_fold_c(rng, fold_c_bits(64 * s)));
      spec.a = BigNum::random_below(spec.n, rng);
    }
    return bench.add_job(ring, build(bench, placer, spec), "ring " + std::to_string(ring) + " " + name);
  };
  const int first = job(1, "high, first");
  const int second = job(2, "high, second");
  wait_filled(bench);
  bench.enable(true);
  bench.run_until([&] { return bench.jobs()[first].fetched && bench.jobs()[second].fetched; }, 50000);
  const int low = job(0, "low");
  bench.run_until([&] { return bench.jobs()[low].fetched; }, 50000);
  if (!bench.jobs()[low].fetched) bench.fail("the low-class job was not fetched while no high-class ring had work");
  for (long i = 0; i < per_ring; i++) {
    for (unsigned ring = 1; ring < 4; ring++) job(ring, "high #" + std::to_string(i));
  }
  const bool ran = bench.run_jobs(allowance(bench));

  const Job& low_job = bench.jobs()[low];
  unsigned high_after = 0;
  for (const Job& other : bench.jobs()) high_after += other.ring > 0 && other.completed && other.cpl_aw_cycle > low_job.cpl_aw_cycle;
  printf("    low-class job CYCLES %u, %u high-class jobs completed after it\n", low_job.record.cycles, high_after);
  if (ran && high_after == 0) bench.fail("the low-class job in flight ended only after every high-class job");
  return finish(bench, ran);
}

// ABORT AND RING RESET

JobSpec long_job(std::mt19937_64& rng, unsigned s, unsigned x_bits) {
  JobSpec spec;
  spec.s = s;
  spec.window = 4;
  spec.n = random_modulus(s, rng, true);
  spec.a = BigNum::random_below(spec.n, rng);
  spec.x_bits = x_bits;
  spec.x = BigNum::random_bits(x_bits, rng);
  if (spec.x.is_zero()) spec.x = BigNum(1);
  spec.r2n = true;
  return spec;
}

unsigned test_abort(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const bool ring_reset = c.text("cmd", "abort") == "reset";
  const uint64_t delay = uint64_t(c.get("delay", 3000));
  int victim = bench.add_job(0, build(bench, placer, long_job(rng, 16, 1024)), "long job");
  int queued = bench.add_job(0, build(bench, placer, long_job(rng, 2, 64)), "queued behind");

  bench.run_until([&] { return bench.jobs()[victim].fetched; }, 50000);
  bench.run_until([] { return false; }, delay);
  if (bench.jobs()[victim].completed) bench.fail("long job ended before the command; raise its size");
  if (ring_reset) {
    bench.reset_ring(0);
    bench.wait_reset_done(0, 200000);
    if (bench.jobs()[queued].fetched) bench.fail("queued job fetched after CMD.RESET");
  } else {
    bench.abort_ring(0);
    bench.run_until([&] { return bench.jobs()[victim].completed; }, 200000);
    bench.ticks(3000);
    if (bench.jobs()[queued].fetched) bench.fail("queued job fetched from a ring that CMD.ABORT disabled");
    uint32_t ctrl = bench.reg_read(ring_reg(0, RR_CTRL));
    if (ctrl & 1) bench.fail("ring CTRL.ENABLE still set after CMD.ABORT");
  }

  // the ring works again once software enables it
  bench.set_ring_enable(0, true);
  bench.add_job(0, build(bench, placer, long_job(rng, 3, 100)), "after the command");
  return run_and_finish(bench);
}

// Commands at random points of random jobs: in the loads, the products, the
// result write and after the completion. With rings above 1 the command goes
// to each ring in turn while the other rings keep running random jobs.
unsigned test_abort_random(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const long rounds = c.get("rounds", 10);
  const std::string command = c.text("cmd", "mix");
  const unsigned rings = unsigned(std::min(std::max(c.get("rings", 1), 1l), 8l));
  for (unsigned ring = 1; ring < rings; ring++) {
    RingSetup setup = ring_at(ring);
    setup.high = ring % 2;
    bench.setup_ring(ring, setup);
  }
  auto open_jobs = [&](unsigned ring) {
    unsigned open = 0;
    for (const Job& job : bench.jobs()) open += job.ring == ring && !job.completed && !job.lost;
    return open;
  };
  for (long round = 0; round < rounds && !bench.stuck(); round++) {
    const unsigned target = unsigned(round % rings);
    for (unsigned ring = 0; ring < rings; ring++) {
      if (ring == target) continue;
      while (open_jobs(ring) < 2)
        bench.add_job(ring, build(bench, placer, random_spec(rng, 1, 8, 200)),
                      "round " + std::to_string(round) + " beside, ring " + std::to_string(ring));
    }
    JobSpec spec = long_job(rng, 1 + unsigned(rng() % 12), 8 + unsigned(rng() % 300));
    spec.window = 1 + unsigned(rng() % 5);
    if (rng() % 3 == 0) {
      spec.opcode = OP_MODMUL;
      spec.b = BigNum::random_below(spec.n, rng);
    }
    if (rng() % 5 == 0) spec.a = spec.n;  // fails its checks
    spec.r2n = rng() % 2;
    int id = bench.add_job(target, build(bench, placer, spec), "round " + std::to_string(round));
    bench.run_until([&] { return bench.jobs()[id].fetched; }, 50000 + allowance(bench) * (rings > 1));

    // a delay spread over the job's life, past its end now and then
    const Descriptor& d = bench.jobs()[id].desc;
    uint64_t length = d.n_words() + 1;
    uint64_t span = schedule_products(d) * length * std::max<uint64_t>(4, length / 8) * 3 / 2 + 1500;
    uint64_t delay = rng() % (span + 1);
    bench.run_until([] { return false; }, delay);
    bool reset = command == "reset" || (command == "mix" && rng() % 2);
    // a job of another ring may hold the array, so the wait allows for it
    const uint64_t limit = job_allowance(bench.jobs()[id].desc) + (rings > 1 ? allowance(bench) : 0);
    if (reset) {
      bench.reset_ring(target);
      bench.wait_reset_done(target, limit);
    } else {
      bench.abort_ring(target);
      bench.run_until([&] { return bench.jobs()[id].completed; }, limit);
      if (!bench.jobs()[id].completed) bench.fail(bench.jobs()[id].label + ": no completion after CMD.ABORT");
      uint32_t ctrl = bench.reg_read(ring_reg(target, RR_CTRL));
      if (ctrl & 1) bench.fail("ring CTRL.ENABLE still set after CMD.ABORT");
    }
    const Job& job = bench.jobs()[id];
    printf("    round %ld ring %u %s after %llu cycles at cycle %llu: %s, completion AW at %llu\n", round, target,
           reset ? "reset" : "abort", (unsigned long long)delay, (unsigned long long)job.command_cycle,
           job.completed ? status_name(job.record.status) : "no completion", (unsigned long long)job.cpl_aw_cycle);
    bench.set_ring_enable(target, true);
  }
  bench.add_job(0, build(bench, placer, long_job(rng, 3, 100)), "after the commands");
  return run_and_finish(bench);
}

// Completion write error halts the ring until CMD.RESET.
unsigned test_cq_error(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  bench.mem().add_error({kCqBase + 16 * 2, kCqBase + 16 * 3, RESP_SLVERR, false, true});
  for (int i = 0; i < 5; i++) bench.add_job(0, build(bench, placer, long_job(rng, 2, 40)), "cq-error #" + std::to_string(i));
  bench.run_until([&] { return bench.jobs()[2].completed; }, allowance(bench));
  bench.ticks(3000);
  if (bench.jobs()[3].fetched) bench.fail("descriptor fetched from a halted ring");
  bench.check_quiescent();
  bench.clear_interrupts();
  bench.mem().clear_errors();
  bench.reset_ring(0);
  bench.wait_reset_done(0, 50000);
  bench.set_ring_enable(0, true);
  for (int i = 0; i < 2; i++) bench.add_job(0, build(bench, placer, long_job(rng, 2, 40)), "after ring reset #" + std::to_string(i));
  return run_and_finish(bench);
}


// WATCHDOG

// One operand read of a MODEXP is held back far past the job's watchdog bound
// with WD_ALLOW at 0. The expiry restarts the job with a new load. When the
// memory holds that read again the job ends with FAULT_WATCHDOG, RETRIED and
// no result (attempts=2), and when it held only the first read the retry
// completes OK with RETRIED (once=1). Later jobs on the ring must run normally.
unsigned test_watchdog(const Case& c) {
  Bench bench(options(c));
  start(bench, 5, 5, false);  // ring CTRL.IE clear, so only FAULT can raise irq
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 1));
  const std::string operand = c.text("stall", "x");
  const unsigned attempts = unsigned(c.get("attempts", 1));
  const uint64_t margin = uint64_t(c.get("margin", 20000));
  // Job start, grant waits and the register read all fit in this many cycles.
  const uint64_t expiry_slack = 4000;
  const uint32_t fault_bit = 1u << 16;

  bench.reg_write(R_WD_ALLOW, 0);
  if (bench.reg_read(R_WD_ALLOW) != 0) bench.fail("WD_ALLOW does not read back 0");

  JobSpec spec;
  spec.s = s;
  spec.window = unsigned(c.get("w", 1));
  spec.n = random_modulus(s, rng, true);
  spec.a = BigNum::random_below(spec.n, rng);
  spec.x_bits = unsigned(c.get("xbits", 8));
  spec.x = top_window_differs(spec.x_bits, spec.window, rng);
  spec.r2n = c.get("r2n", 1);
  Descriptor d = build(bench, placer, spec);
  const uint64_t bound = watchdog_bound(d);

  uint64_t held_addr = 0, held_length = 8ull * s;
  if (operand == "n") held_addr = d.ptr(D_PTR_N);
  else if (operand == "a") held_addr = d.ptr(D_PTR_A);
  else if (operand == "r2n" && spec.r2n) held_addr = d.ptr(D_PTR_R2N);
  else if (operand == "x") {
    held_addr = d.ptr(D_PTR_X);
    held_length = (spec.x_bits + 7) / 8;
  } else {
    bench.fail("stall=" + operand + " names no operand this job reads");
    return bench.error_count();
  }
  // once=1 holds only the first attempt's read, so the retry completes OK
  const bool once = c.get("once", 0);
  const uint64_t hold = bound + margin;
  bench.mem().add_read_delay({held_addr, held_addr + held_length, hold, once ? 1u : 0u});
  const uint64_t result_addr = d.ptr(D_PTR_RESULT);
  const std::vector<uint8_t> result_before = bench.mem().read_bytes(result_addr, 8ull * s);

  int id = bench.add_job(0, d, "stalled modexp");
  if (!once) bench.jobs()[id].forced_status = ST_FAULT_WATCHDOG;
  bench.jobs()[id].expected_flags = attempts > 1 ? 1 : 0;  // RETRIED
  printf("    s=%u w=%u X_BITS=%u%s: watchdog bound %llu cycles, reads of %s held %llu cycles\n", s, spec.window,
         spec.x_bits, spec.r2n ? " R2N" : "", (unsigned long long)bound, operand.c_str(), (unsigned long long)hold);

  if (!bench.run_until([&] { return bench.jobs()[id].fetched; }, 50000)) {
    bench.fail("stalled job never fetched");
    return finish(bench, false);
  }
  const uint64_t fetch = bench.jobs()[id].fetch_cycle;

  // no expiry before the bound, one soon after it
  uint64_t expiry_seen = 0;
  while (!bench.stuck() && !expiry_seen && bench.cycle() < fetch + bound + expiry_slack) {
    uint32_t count = bench.reg_read(R_CNT_WDOG);
    uint64_t at = bench.last_read_accept();
    if (count) {
      expiry_seen = at;
      if (at <= fetch + bound)
        bench.fail("CNT_WDOG is " + std::to_string(count) + " at cycle " + std::to_string(at) +
                   ", before the bound ends at " + std::to_string(fetch + bound));
    }
    bench.run_until([] { return false; }, 50);
  }
  if (!bench.mem().delayed_reads()) bench.fail("no read of the held operand was issued");
  if (!expiry_seen)
    bench.fail("CNT_WDOG still 0 " + std::to_string(expiry_slack) + " cycles after the watchdog bound " +
               "[reading: an expiry is counted when it happens]");
  else
    printf("    CNT_WDOG set %llu cycles after the descriptor read\n", (unsigned long long)(expiry_seen - fetch));
  bench.expect_fault(R_CNT_WDOG);

  if (expiry_seen) {
    for (uint32_t addr = R_CNT_FIRST; addr <= R_CNT_LAST; addr += 4) {
      uint32_t count = bench.reg_read(addr);
      if (count != bench.expected_count(addr))
        bench.fail("fault counter at " + hex(addr) + " is " + std::to_string(count) + " after the expiry, expected " +
                   std::to_string(bench.expected_count(addr)));
    }
    uint32_t int_status = bench.reg_read(R_INT_STATUS);
    if (int_status != fault_bit)
      bench.fail("INT_STATUS " + hex(int_status) + " after the expiry, expected " + hex(fault_bit) +
                 " [reading: FAULT is set at the detection]");
  }

  // irq follows FAULT_IE
  bench.ticks(8);
  if (bench.irq()) bench.fail("irq high with FAULT_IE and every ring IE clear");
  bench.reg_write(R_INT_ENABLE, fault_bit);
  bench.ticks(8);
  if (expiry_seen && !bench.irq()) bench.fail("irq low with INT_STATUS.FAULT and FAULT_IE set");
  bench.reg_write(R_INT_ENABLE, 0);
  bench.ticks(8);
  if (bench.irq()) bench.fail("irq still high after FAULT_IE was cleared");

  // W1C with bit 16 clear leaves FAULT set
  bench.reg_write(R_INT_STATUS, 0xffff);
  uint32_t kept = bench.reg_read(R_INT_STATUS);
  if (expiry_seen && !(kept & fault_bit)) bench.fail("INT_STATUS.FAULT cleared by a write of 0 to bit 16");
  bench.reg_write(R_INT_ENABLE, fault_bit);

  // the job ends once its held read has answered
  bench.run_until([&] { return bench.jobs()[id].completed; }, hold * attempts + allowance(bench));
  const Job& job = bench.jobs()[id];
  if (!job.completed) {
    bench.fail("stalled job has no completion");
    return finish(bench, false);
  }
  if (job.cpl_aw_cycle <= bench.mem().last_delayed_beat())
    bench.fail("completion AW at cycle " + std::to_string(job.cpl_aw_cycle) + ", before the held read answered at " +
               std::to_string(bench.mem().last_delayed_beat()));
  if (!once && bench.mem().read_bytes(result_addr, 8ull * s) != result_before)
    bench.fail("result bytes of the failed job changed in memory");
  printf("    completion %s after %u cycles, held read answered at cycle %llu, completion AW at %llu\n",
         status_name(job.record.status), job.record.cycles, (unsigned long long)bench.mem().last_delayed_beat(),
         (unsigned long long)job.cpl_aw_cycle);
  for (unsigned attempt = 1; attempt < attempts; attempt++) {
    if (!once) bench.expect_fault(R_CNT_WDOG);
    bench.expect_fault(R_CNT_RETRY);
  }
  while (bench.host_busy()) bench.tick();
  bench.check_quiescent();

  // W1C of FAULT alone
  bench.reg_write(R_INT_STATUS, fault_bit);
  bench.ticks(8);
  uint32_t after_clear = bench.reg_read(R_INT_STATUS);
  if (after_clear != 1) bench.fail("INT_STATUS " + hex(after_clear) + " after W1C of FAULT, expected 0x1 (COMP of ring 0)");
  if (bench.irq()) bench.fail("irq high after INT_STATUS.FAULT was cleared");
  bench.clear_interrupts();

  // later jobs on the ring reuse the scrubbed context
  bench.mem().clear_read_delays();
  bench.reg_write(R_WD_ALLOW, 256);
  const long later = c.get("after", 4);
  for (long i = 0; i < later; i++) {
    JobSpec next = long_job(rng, s, spec.x_bits);
    next.window = spec.window;
    next.r2n = spec.r2n;
    if (i % 2) {
      next.opcode = OP_MODMUL;
      next.b = BigNum::random_below(next.n, rng);
    }
    bench.add_job(0, build(bench, placer, next), "after the expiry #" + std::to_string(i));
  }
  return run_and_finish(bench);
}

// CRT

// R^2 flags of the three moduli, all eight combinations by index
uint8_t r2_flags(unsigned index) {
  return uint8_t(((index & 1) ? FLAG_R2N : 0) | ((index & 2) ? FLAG_R2P : 0) | ((index & 4) ? FLAG_R2Q : 0));
}

std::string flag_text(uint8_t flags) {
  std::string text;
  if (flags & FLAG_FOLD) text += " fold";
  if (flags & FLAG_R2N) text += " r2n";
  if (flags & FLAG_R2P) text += " r2p";
  if (flags & FLAG_R2Q) text += " r2q";
  return text;
}

// CRT jobs against OpenSSL's RSA private operation. Each pair of pbits and
// qbits runs at every listed w, with c, the R^2 flags, the order of p and q
// and the exponent form changing from job to job.
unsigned test_crt(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const std::vector<long> p_bits = c.list("pbits", {128});
  const std::vector<long> q_bits = c.list("qbits", p_bits);
  const std::vector<long> windows = c.list("w", {1, 2, 3, 4, 5});
  const long first = c.get("first", 0);  // index offset, so short cases still reach every combination
  unsigned index = unsigned(first);
  for (size_t shape = 0; shape < p_bits.size(); shape++) {
    const unsigned pb = unsigned(p_bits[shape]), qb = unsigned(q_bits[std::min(shape, q_bits.size() - 1)]);
    for (long w : windows) {
      const bool equal_words = (pb + 63) / 64 == (qb + 63) / 64;
      KeyForm form = KeyForm::STANDARD;
      BigNum e(65537);
      const char* form_name = "e=65537";
      if (index % 5 == 3) {
        form = KeyForm::ONE;
        form_name = "dp=dq=e=1";
      } else if (index % 5 == 4 && equal_words) {
        form = KeyForm::ONES;
        form_name = "dp=dq all ones";
      } else if (index % 5 == 2) {
        e = BigNum(131071);
        form_name = "e=2^17-1";
      }
      CrtKey key = key_for(rng, pb, qb, form, index % 2, e);
      const unsigned kind = (index / 2) % 4;
      BigNum base = kind == 0 ? BigNum(0)
                    : kind == 1 ? BigNum(1)
                    : kind == 2 ? BigNum::sub(key.n, BigNum(1))
                                : BigNum::random_below(key.n, rng);
      const char* base_names[] = {"c=0", "c=1", "c=N-1", "c random"};
      CrtSpec spec = crt_spec(key, base, unsigned(w), r2_flags(index));
      spec.junk_sizes = index % 3 == 0;
      char label[160];
      snprintf(label, sizeof label, "crt #%u p=%u q=%u bits%s N_WORDS=%u w=%ld %s %s%s", index, key.p.bit_length(),
               key.q.bit_length(), key.p < key.q ? " p<q" : " p>q", (key.n.bit_length() + 63) / 64, w, form_name,
               base_names[kind], flag_text(spec.flags).c_str());
      bench.add_job(0, build_crt(bench, placer, spec), label);
      index++;
    }
  }
  return run_and_finish(bench);
}

// CRT argument checks in their order, bus errors in the middle of key loads
unsigned test_crt_args(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned pb = unsigned(c.get("pbits", 128)), qb = unsigned(c.get("qbits", 192));
  const CrtKey key = key_for(rng, pb, qb, KeyForm::STANDARD, false);
  const unsigned pw = (key.p.bit_length() + 63) / 64, qw = (key.q.bit_length() + 63) / 64;
  const unsigned s = (key.n.bit_length() + 63) / 64;

  typedef std::function<void(CrtSpec&)> SpecChange;
  typedef std::function<void(Descriptor&)> DescChange;
  auto add = [&](const std::string& what, SpecChange spec_change, DescChange desc_change) {
    CrtSpec spec = crt_spec(key, BigNum::random_below(key.n, rng), 3, 0);
    spec.p_words = pw;
    spec.q_words = qw;
    spec.s = s;
    spec_change(spec);
    Descriptor d = build_crt(bench, placer, spec);
    desc_change(d);
    return bench.add_job(0, d, "crt args: " + what);
  };
  auto none_spec = [](CrtSpec&) {};
  auto none_desc = [](Descriptor&) {};
  auto field = [&](const std::string& what, unsigned offset, unsigned width, uint64_t value) {
    add(what, none_spec, [=](Descriptor& d) { d.set(offset, width, value); });
  };
  auto value = [&](const std::string& what, SpecChange change) { add(what, change, none_desc); };
  auto middle_error = [&](const std::string& what, unsigned pointer, uint64_t length, uint32_t resp, uint8_t flags) {
    add(what, [=](CrtSpec& spec) { spec.flags = flags; }, [&, pointer, length, resp](Descriptor& d) {
      uint64_t middle = d.ptr(pointer) + length / 2;
      bench.mem().add_error({middle, middle + 1, resp, true, false});
    });
  };

  // check 1
  field("FOLD with CRT", D_FLAGS, 1, FLAG_FOLD);
  field("FOLD with CRT and R2P", D_FLAGS, 1, FLAG_FOLD | FLAG_R2P);
  field("reserved flag 4", D_FLAGS, 1, 0x10);
  field("reserved bytes 22-23", D_RSVD2, 2, 0x40);
  add("FOLD before P_WORDS 33", none_spec, [](Descriptor& d) {
    d.set(D_FLAGS, 1, FLAG_FOLD);
    d.set(D_PWORDS, 2, 33);
  });
  value("clean after check 1", none_spec);

  // check 2
  field("window 0", D_WINDOW, 1, 0);
  field("window 6", D_WINDOW, 1, 6);
  field("P_WORDS 0", D_PWORDS, 2, 0);
  field("P_WORDS 33", D_PWORDS, 2, 33);
  field("Q_WORDS 0", D_QWORDS, 2, 0);
  field("Q_WORDS 33", D_QWORDS, 2, 33);
  field("N_WORDS P+Q+1", D_NWORDS, 2, pw + qw + 1);
  field("N_WORDS P+Q-2", D_NWORDS, 2, pw + qw - 2);
  field("N_WORDS 0", D_NWORDS, 2, 0);
  field("E_BITS 0", D_EBITS, 2, 0);
  field("E_BITS 4097", D_EBITS, 2, 4097);
  value("clean after check 2 with junk X_BITS and Y_BITS", [](CrtSpec& spec) { spec.junk_sizes = true; });

  // check 3: SLVERR halfway through a key fetch
  middle_error("SLVERR halfway through dp", D_PTR_X, 8ull * pw, RESP_SLVERR, 0);
  middle_error("DECERR halfway through qinv", D_PTR_QINV, 8ull * pw, RESP_DECERR, 0);
  middle_error("SLVERR halfway through q", D_PTR_Q, 8ull * qw, RESP_SLVERR, FLAG_R2N);
  middle_error("SLVERR halfway through R2 mod q", D_PTR_R2Q, 8ull * qw, RESP_SLVERR, FLAG_R2Q | FLAG_R2P);
  add("bus error in c before even p", [](CrtSpec& spec) { spec.key.p = BigNum::add(spec.key.p, BigNum(1)); },
      [&](Descriptor& d) {
        uint64_t middle = d.ptr(D_PTR_A) + 4 * s;
        bench.mem().add_error({middle, middle + 1, RESP_DECERR, true, false});
      });
  value("clean after bus errors", [](CrtSpec& spec) { spec.flags = FLAG_R2P | FLAG_R2Q | FLAG_R2N; });

  // checks 4 to 7
  value("top word of p zero", [](CrtSpec& spec) { spec.key.p = BigNum(0xffffffffffffffc5ull); });
  value("top word of N zero", [&](CrtSpec& spec) { spec.key.n = spec.key.n.low_bits(64 * (s - 1) - 3); });
  value("q = 1 in one word", [&](CrtSpec& spec) {
    spec.key.q = BigNum(1);
    spec.key.dq = BigNum(3);
    spec.c = BigNum(5);
    spec.q_words = 1;
    spec.s = pw + 1;
    spec.key.n = BigNum::add(spec.key.n.low_bits(64 * spec.s - 1), BigNum::power_of_two(64 * spec.s - 1));
  });
  value("even p", [](CrtSpec& spec) { spec.key.p = BigNum::add(spec.key.p, BigNum(1)); });
  value("even q", [](CrtSpec& spec) { spec.key.q = BigNum::add(spec.key.q, BigNum(1)); });
  value("even N", [](CrtSpec& spec) { spec.key.n = BigNum::add(spec.key.n, BigNum(1)); });
  value("zero dp", [](CrtSpec& spec) { spec.key.dp = BigNum(0); });
  value("zero dq", [](CrtSpec& spec) { spec.key.dq = BigNum(0); });
  value("zero e", [](CrtSpec& spec) { spec.key.e = BigNum(0); });
  value("e zero within E_BITS, bits above set", [](CrtSpec& spec) { spec.key.e = BigNum(0x20000); });
  value("c = N", [](CrtSpec& spec) { spec.c = spec.key.n; });
  value("c all ones", [&](CrtSpec& spec) { spec.c = all_ones(64 * s); });
  value("even q before zero dq", [](CrtSpec& spec) {
    spec.key.q = BigNum::add(spec.key.q, BigNum(1));
    spec.key.dq = BigNum(0);
  });
  value("zero e before c = N", [](CrtSpec& spec) {
    spec.key.e = BigNum(0);
    spec.c = spec.key.n;
  });
  value("clean at the end", none_spec);
  return run_and_finish(bench);
}

// Key parts that do not belong together fail the verification in both
// attempts: FAULT_VERIFY, RETRIED, no result, and a clean job afterwards.
unsigned test_crt_verify(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned pb = unsigned(c.get("pbits", 256)), qb = unsigned(c.get("qbits", 256));
  const CrtKey key = key_for(rng, pb, qb, KeyForm::STANDARD, false);
  auto add = [&](const std::string& what, std::function<void(CrtSpec&)> change, int forced) {
    CrtSpec spec = crt_spec(key, BigNum::random_below(key.n, rng), 4, FLAG_R2N | FLAG_R2P | FLAG_R2Q);
    change(spec);
    int id = bench.add_job(0, build_crt(bench, placer, spec), "crt verify: " + what);
    Job& job = bench.jobs()[id];
    job.forced_status = forced;
    if (what != "clean") {
      job.expected_flags = 1;  // RETRIED
      for (int attempt = 0; attempt < 2; attempt++) bench.expect_fault(R_CNT_VERIFY);
      bench.expect_fault(R_CNT_RETRY);
    }
  };
  add("dp off by two", [](CrtSpec& spec) { spec.key.dp = BigNum::add(spec.key.dp, BigNum(2)); }, -1);
  add("clean", [](CrtSpec&) {}, -1);
  add("qinv off by one", [](CrtSpec& spec) { spec.key.qinv = BigNum::add(spec.key.qinv, BigNum(1)); }, -1);
  // The model ignores R^2 values, so this expectation is set here: a wrong R^2
  // mod p gives a wrong m_p for any c other than 0, and the check catches it.
  add("R2 mod p off by one", [](CrtSpec& spec) { spec.wrong_r2p = true; }, ST_FAULT_VERIFY);
  add("clean", [](CrtSpec&) {}, -1);
  return run_and_finish(bench);
}

// CRT PHASES
// Job states and CRT program steps, as numbered in the sequencer
enum : int {
  JS_LOAD = 5,
  JS_CHECK = 7,
  JS_CRT = 20,
  CS_EXP = 11,
  CS_FIN_Q = 13,
  CS_VERIFY = 21,
  CS_END = 24,
};

struct PhaseStep {
  uint64_t cycle;
  int ctx, state, step;
};

struct PhaseLog {
  Bench* bench = nullptr;
  std::vector<PhaseStep> steps;
};

PhaseLog phase_log;

// First cycle in [from, to] at which a context enters the given state or step
uint64_t phase_entry(uint64_t from, uint64_t to, int state, int step) {
  for (const PhaseStep& entry : phase_log.steps) {
    if (entry.cycle < from || entry.cycle > to) continue;
    if (state >= 0 && entry.state != state) continue;
    if (step >= 0 && (entry.state != JS_CRT || entry.step != step)) continue;
    return entry.cycle;
  }
  return 0;
}

// One line per phase, from the descriptor fetch, with the cycles since the
// phase before it
void print_phases(const Job& job) {
  const uint64_t from = job.fetch_cycle, to = job.cpl_aw_cycle;
  const struct {
    const char* name;
    uint64_t cycle;
  } phases[] = {
      {"first load issued", phase_entry(from, to, JS_LOAD, -1)},
      {"last load done", phase_entry(from, to, JS_CHECK, -1)},
      {"checks done", phase_entry(from, to, JS_CRT, -1)},
      {"Horner done", phase_entry(from, to, -1, CS_EXP)},
      {"exponent chains done", phase_entry(from, to, -1, CS_FIN_Q)},
      {"Garner done", phase_entry(from, to, -1, CS_VERIFY)},
      {"verification done", phase_entry(from, to, -1, CS_END)},
      {"first result AW", job.result_started ? job.result_aw_cycle : 0},
      {"completion AW", to},
  };
  uint64_t last = from;
  for (const auto& phase : phases) {
    if (!phase.cycle) {
      printf("      %-22s not seen\n", phase.name);
      continue;
    }
    printf("      %-22s %8llu  (+%llu)\n", phase.name, (unsigned long long)(phase.cycle - from),
           (unsigned long long)(phase.cycle - last));
    last = phase.cycle;
  }
}

// RSA-2048 and RSA-4096 CRT targets with e = 65537, w = 5 and the 100-cycle
// memory, counted from the descriptor's AR to the completion's AW. Only the
// figure with R^2 supplied is held to the target.
unsigned test_crt_target(const Case& c) {
  BenchOptions o = options(c);
  o.bp = Backpressure();
  Bench bench(o);
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned bits = unsigned(c.get("bits", 2048));
  const uint64_t target = uint64_t(c.get("target", 100000));
  const CrtKey key = key_for(rng, bits / 2, bits / 2, KeyForm::STANDARD, rng() % 2);
  const BigNum base = BigNum::random_below(key.n, rng);
  int supplied = bench.add_job(0, build_crt(bench, placer, crt_spec(key, base, 5, FLAG_R2N | FLAG_R2P | FLAG_R2Q)),
                               "RSA-" + std::to_string(bits) + " CRT, R2 supplied");
  int absent = bench.add_job(0, build_crt(bench, placer, crt_spec(key, base, 5, 0)),
                             "RSA-" + std::to_string(bits) + " CRT, R2 absent");
  phase_log = PhaseLog();
  phase_log.bench = &bench;
  bool ran = bench.run_jobs(allowance(bench));
  phase_log.bench = nullptr;
  for (int id : {supplied, absent}) {
    const Job& job = bench.jobs()[id];
    if (!job.completed) {
      printf("    %s: no completion, target %llu not measured\n", job.label.c_str(), (unsigned long long)target);
      continue;
    }
    const uint64_t span = job.cpl_aw_cycle - job.fetch_cycle;
    const bool ok = job.record.status == ST_OK;
    const bool met = ok && span <= target;
    printf("    %s, e = 65537, w = 5: %llu cycles from descriptor fetch to completion write (CYCLES %u, %s), "
           "target %llu: %s\n",
           job.label.c_str(), (unsigned long long)span, job.record.cycles, status_name(job.record.status),
           (unsigned long long)target, met ? "met" : id == supplied ? "MISSED" : "missed, an expected miss");
    print_phases(job);
    if (id == supplied && !met)
      bench.fail(job.label + ": target of " + std::to_string(target) + " cycles missed");
  }
  return finish(bench, ran);
}

// MULTIEXP

unsigned test_multiexp(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 4));
  const std::vector<long> windows = c.list("w", {1, 2, 3, 4, 5});
  const unsigned x_bits = unsigned(c.get("xbits", std::min(64 * s, 256u)));
  const unsigned y_bits = unsigned(c.get("ybits", x_bits));
  const long r2n = c.get("r2n", 2);
  const bool fold = c.get("fold", 0);
  unsigned index = 0;
  for (long w : windows) {
    for (int kind = 0; kind < 5; kind++) {
      JobSpec spec;
      spec.opcode = OP_MULTIEXP;
      spec.s = s;
      spec.window = unsigned(w);
      spec.r2n = r2n == 2 ? index % 2 : r2n == 1;
      spec.x_bits = x_bits;
      spec.y_bits = y_bits;
      if (fold) {
        unsigned k = 64 * s - unsigned(rng() % 16);
        spec.flags = FLAG_FOLD;
        spec.n = fold_modulus(k, random_fold_c(rng, fold_c_bits(k)));
      } else {
        spec.n = random_modulus(s, rng, index % 2);
      }
      spec.a = BigNum::random_below(spec.n, rng);
      spec.b = BigNum::random_below(spec.n, rng);
      spec.x = BigNum::random_bits(x_bits, rng);
      spec.y = BigNum::random_bits(y_bits, rng);
      std::string name = "random";
      switch (kind) {
        case 1:
          // only the top bit and bit 0 set, so nearly every window is zero
          spec.x = BigNum::add(BigNum::power_of_two(x_bits - 1), BigNum(x_bits > 1 ? 1 : 0));
          spec.y = BigNum::power_of_two(y_bits - 1);
          name = "zero windows";
          break;
        case 2:
          spec.x = BigNum(1);
          spec.y = all_ones(y_bits);
          spec.a = BigNum(0);
          spec.b = BigNum::sub(spec.n, BigNum(1));
          name = "X=1 padded, Y all ones, A=0, B=N-1";
          break;
        case 3:
          spec.x = all_ones(x_bits);
          spec.y = BigNum(1);
          spec.y_bits = 1;
          spec.a = BigNum::sub(spec.n, BigNum(1));
          spec.b = BigNum(0);
          name = "X all ones, Y=1 short, A=N-1, B=0";
          break;
        case 4:
          spec.y_bits = 1 + unsigned(rng() % std::max(1u, y_bits / 3));
          spec.y = BigNum::random_bits(spec.y_bits, rng);
          name = "Y shorter than X";
          break;
      }
      if (spec.x.is_zero()) spec.x = BigNum(1);
      if (spec.y.is_zero()) spec.y = BigNum(1);
      char label[160];
      snprintf(label, sizeof label, "multiexp #%u s=%u w=%ld X_BITS=%u Y_BITS=%u %s%s", index, s, w, spec.x_bits,
               spec.y_bits, name.c_str(), flag_text(spec.flags | (spec.r2n ? FLAG_R2N : 0)).c_str());
      bench.add_job(0, build(bench, placer, spec), label);
      index++;
    }
  }
  return run_and_finish(bench);
}

// FOLD

// MODEXP, MULTIEXP and MODMUL with folding reduction for N = 2^k - c at each
// listed k and w, with c = 1, c at its largest accepted value and random c.
// With edges=1 each k also gets c one past the accepted range (FOLD_FORM).
unsigned test_fold(const Case& c) {
  Bench bench(options(c));
  start(bench);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const std::vector<long> bit_lengths = c.list("k", {64});
  const std::vector<long> windows = c.list("w", {1, 2, 3, 4, 5});
  const std::string ops = c.text("ops", "modexp,multiexp,modmul");
  const unsigned x_max = unsigned(c.get("xbits", 128));
  const bool edges = c.get("edges", 0);
  const long r2n = c.get("r2n", 0);
  unsigned index = 0;
  for (long k_value : bit_lengths) {
    const unsigned k = unsigned(k_value), s = (k + 63) / 64, m = fold_c_bits(k);
    for (long w : windows) {
      for (const std::string op : {"modexp", "multiexp", "modmul"}) {
        if (ops.find(op) == std::string::npos) continue;
        JobSpec spec;
        spec.opcode = op == "modexp" ? OP_MODEXP : op == "multiexp" ? OP_MULTIEXP : OP_MODMUL;
        spec.flags = FLAG_FOLD;
        spec.s = s;
        spec.window = unsigned(w);
        spec.r2n = r2n == 2 ? index % 2 : r2n == 1;
        const unsigned c_kind = index % 3;
        const uint64_t cc = c_kind == 0 ? 1 : c_kind == 1 ? (1ull << m) - 1 : random_fold_c(rng, m);
        spec.n = fold_modulus(k, cc);
        spec.x_bits = std::min(x_max, 64 * s);
        spec.y_bits = 1 + unsigned(rng() % spec.x_bits);
        spec.a = BigNum::random_below(spec.n, rng);
        spec.b = BigNum::random_below(spec.n, rng);
        spec.x = BigNum::random_bits(spec.x_bits, rng);
        spec.y = BigNum::random_bits(spec.y_bits, rng);
        std::string name = "random";
        switch ((index / 3) % 4) {
          case 1:
            spec.x = BigNum::power_of_two(spec.x_bits - 1);
            name = "zero windows";
            break;
          case 2:
            spec.x = BigNum(1);
            spec.y = all_ones(spec.y_bits);
            spec.a = BigNum::sub(spec.n, BigNum(1));
            name = "exp 1 padded, A=N-1";
            break;
          case 3:
            spec.x = all_ones(spec.x_bits);
            spec.y = BigNum(1);
            spec.a = BigNum(0);
            spec.b = BigNum::sub(spec.n, BigNum(1));
            name = "all ones, A=0, B=N-1";
            break;
        }
        if (spec.x.is_zero()) spec.x = BigNum(1);
        if (spec.y.is_zero()) spec.y = BigNum(1);
        char label[160];
        snprintf(label, sizeof label, "fold %s #%u k=%u c=%llu w=%ld X_BITS=%u %s%s", op.c_str(), index, k,
                 (unsigned long long)cc, w, spec.x_bits, name.c_str(), spec.r2n ? " r2n" : "");
        bench.add_job(0, build(bench, placer, spec), label);
        index++;
      }
    }
    if (edges) {
      // one past the accepted c: m + 1 bits, or 2^32 + 1 where c < 2^32 decides
      struct Edge {
        uint64_t c;
        const char* name;
      };
      const Edge list[] = {{(1ull << m) - 1, "largest accepted c"},
                           {(1ull << m) + 1, "c one bit too long"},
                           {1ull << 32, "c = 2^32, so N even"},
                           {(1ull << 32) + 1, "c = 2^32 + 1"},
                           {(1ull << 32) - 1, "c = 2^32 - 1"}};
      for (const Edge& edge : list) {
        if (edge.c >= (1ull << (k - 1))) continue;  // N would lose its top bit
        JobSpec spec;
        spec.flags = FLAG_FOLD;
        spec.s = s;
        spec.window = 2;
        spec.n = fold_modulus(k, edge.c);
        spec.a = BigNum::random_below(spec.n, rng);
        spec.x_bits = 24;
        spec.x = BigNum(0xa5a5a5);
        char label[160];
        snprintf(label, sizeof label, "fold edge k=%u c=%llu (%s)", k, (unsigned long long)edge.c, edge.name);
        bench.add_job(0, build(bench, placer, spec), label);
      }
    }
  }
  if (c.get("special", 0)) {
    // N = 2^4096 - 17 and A = N - 5: the folded values reach 65 words
    JobSpec spec;
    spec.flags = FLAG_FOLD;
    spec.s = 64;
    spec.window = 2;
    spec.n = fold_modulus(4096, 17);
    spec.a = BigNum::sub(spec.n, BigNum(5));
    spec.x_bits = 3;
    spec.x = BigNum(4);
    bench.add_job(0, build(bench, placer, spec), "fold N=2^4096-17 A=N-5 X=4 w=2");
    spec.x_bits = 4096;
    spec.x = all_ones(4096);
    spec.window = 5;
    if (c.get("special", 0) > 1) bench.add_job(0, build(bench, placer, spec), "fold N=2^4096-17 A=N-5 X all ones w=5");
  }
  return run_and_finish(bench);
}

// SHARED ARRAY

// A 4,096-bit MODEXP on ring 0 while 256-bit MODEXP jobs run on ring 1. The
// small jobs' rows meet 65-word rows throughout, and every job must complete
// OK with no watchdog expiry.
unsigned test_share(const Case& c) {
  Bench bench(options(c));
  bench.reset(8);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned big_s = unsigned(c.get("big", 64)), small_s = unsigned(c.get("small", 4));
  const unsigned big_x = unsigned(c.get("bigx", 512)), small_x = unsigned(c.get("smallx", 256));
  const long small_jobs = c.get("jobs", 8);
  const long r2n = c.get("r2n", 1);
  setup_rings(bench, 2, [&](unsigned ring) { return ring == 1 && c.get("high", 0); });
  JobSpec big = long_job(rng, big_s, big_x);
  big.window = 5;
  big.r2n = r2n;
  int big_id = bench.add_job(0, build(bench, placer, big), "shared array: " + std::to_string(64 * big_s) + "-bit MODEXP");
  for (long i = 0; i < small_jobs; i++) {
    JobSpec small = long_job(rng, small_s, small_x);
    small.window = 1 + unsigned(i % 5);
    small.r2n = r2n == 2 ? i % 2 : r2n;
    bench.add_job(1, build(bench, placer, small),
                  "shared array: " + std::to_string(64 * small_s) + "-bit MODEXP #" + std::to_string(i));
  }
  wait_filled(bench);
  bench.enable(true);
  bool ran = bench.run_jobs(allowance(bench));

  // the small jobs must have run beside the big one
  const Job& large = bench.jobs()[big_id];
  unsigned beside = 0;
  for (const Job& job : bench.jobs()) {
    if (job.ring == 1 && job.completed && job.fetch_cycle > large.fetch_cycle && job.cpl_aw_cycle < large.cpl_aw_cycle)
      beside++;
  }
  printf("    %u of %ld small jobs ran entirely inside the big job's %llu cycles\n", beside, small_jobs,
         (unsigned long long)(large.cpl_aw_cycle - large.fetch_cycle));
  if (ran && beside == 0) bench.fail("no small job ran beside the big one, so the array was never shared");
  return finish(bench, ran);
}

// Two FOLD jobs and an R^2-absent job submitted together on three rings
unsigned test_fold_mix(const Case& c) {
  Bench bench(options(c));
  bench.reset(8);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned s = unsigned(c.get("s", 8));
  const unsigned x_bits = unsigned(c.get("xbits", 256));
  const long rounds = c.get("jobs", 2);
  setup_rings(bench, 3);
  std::vector<int> ids;
  for (long round = 0; round < rounds; round++) {
    for (unsigned ring = 0; ring < 2; ring++) {
      JobSpec spec = long_job(rng, s, x_bits);
      const unsigned k = 64 * s - unsigned(rng() % 8);
      spec.flags = FLAG_FOLD;
      spec.r2n = false;
      spec.window = 3 + ring;
      spec.n = fold_modulus(k, random_fold_c(rng, fold_c_bits(k)));
      spec.a = BigNum::random_below(spec.n, rng);
      if (ring == 1 && round % 2) {
        spec.opcode = OP_MULTIEXP;
        spec.b = BigNum::random_below(spec.n, rng);
        spec.y_bits = x_bits;
        spec.y = BigNum::random_bits(x_bits, rng);
        if (spec.y.is_zero()) spec.y = BigNum(1);
      }
      ids.push_back(bench.add_job(ring, build(bench, placer, spec),
                                  "fold mix ring " + std::to_string(ring) + " #" + std::to_string(round)));
    }
    JobSpec plain = long_job(rng, s, x_bits);
    plain.r2n = false;
    plain.window = 5;
    ids.push_back(bench.add_job(2, build(bench, placer, plain), "fold mix ring 2 R2 absent #" + std::to_string(round)));
  }
  wait_filled(bench);
  bench.enable(true);
  bool ran = bench.run_jobs(allowance(bench));

  // the first three jobs were in flight together
  uint64_t latest_fetch = 0, earliest_end = ~0ull;
  for (unsigned i = 0; i < 3 && i < ids.size(); i++) {
    const Job& job = bench.jobs()[ids[i]];
    latest_fetch = std::max(latest_fetch, job.fetch_cycle);
    earliest_end = std::min<uint64_t>(earliest_end, job.completed ? job.cpl_aw_cycle : ~0ull);
  }
  if (ran && latest_fetch >= earliest_end) bench.fail("the first FOLD and R2-absent jobs were never in flight together");
  return finish(bench, ran);
}

// RANDOM MIX OF EVERY JOB TYPE

// One random job of any opcode, with FOLD now and then. CRT halves are drawn
// so that N stays within crt_min to crt_max words, because a CRT job's
// exponents are as long as its halves.
Descriptor random_any(Bench& bench, Placer& placer, unsigned s_min, unsigned s_max, unsigned x_max,
                      unsigned crt_min, unsigned crt_max, std::string* label) {
  std::mt19937_64& rng = bench.rng();
  const unsigned kind = unsigned(rng() % 8);
  char text[160];
  if (kind < 2 && crt_max >= 2) {
    const unsigned s = std::max(2u, crt_min + unsigned(rng() % (crt_max - crt_min + 1)));
    const unsigned pw = std::max(1u, std::min(32u, 1 + unsigned(rng() % (s - 1))));
    const unsigned qw = std::min(32u, std::max(1u, s - pw));
    const unsigned p_bits = 64 * pw - unsigned(rng() % 3 == 0 ? rng() % 40 : 0);
    const unsigned q_bits = 64 * qw - unsigned(rng() % 3 == 0 ? rng() % 40 : 0);
    const unsigned form = unsigned(rng() % 6);
    CrtKey key = key_for(rng, std::max(p_bits, 8u), std::max(q_bits, 8u),
                         form == 0 ? KeyForm::ONE : form == 1 && pw == qw ? KeyForm::ONES : KeyForm::STANDARD, rng() % 2,
                         form == 2 ? BigNum(3) : BigNum(65537));
    const unsigned base_kind = unsigned(rng() % 6);
    BigNum base = base_kind == 0   ? BigNum(0)
                  : base_kind == 1 ? BigNum(1)
                  : base_kind == 2 ? BigNum::sub(key.n, BigNum(1))
                                   : BigNum::random_below(key.n, rng);
    CrtSpec spec = crt_spec(key, base, 1 + unsigned(rng() % 5), r2_flags(unsigned(rng())));
    spec.junk_sizes = rng() % 2;
    snprintf(text, sizeof text, "crt p=%u q=%u w=%u%s", key.p.bit_length(), key.q.bit_length(), spec.window,
             flag_text(spec.flags).c_str());
    *label = text;
    return build_crt(bench, placer, spec);
  }
  JobSpec spec = random_spec(rng, s_min, s_max, x_max);
  if (kind < 5) {
    spec.opcode = OP_MULTIEXP;
    spec.y_bits = 1 + unsigned(rng() % std::min(64 * spec.s, x_max));
    switch (rng() % 4) {
      case 0: spec.y = BigNum(1); break;
      case 1: spec.y = all_ones(spec.y_bits); break;
      default: spec.y = BigNum::random_bits(spec.y_bits, rng);
    }
    if (spec.y.is_zero()) spec.y = BigNum(1);
  }
  if (rng() % 3 == 0) {
    const unsigned k = std::max(8u, 64 * spec.s - unsigned(rng() % 64));
    spec.flags = FLAG_FOLD;
    spec.n = fold_modulus(k, rng() % 4 == 0 ? 1 : random_fold_c(rng, fold_c_bits(k)));
    spec.a = rng() % 6 == 0 ? BigNum::sub(spec.n, BigNum(1)) : BigNum::random_below(spec.n, rng);
    spec.b = BigNum::random_below(spec.n, rng);
  }
  const char* names[] = {"", "modexp", "crt", "multiexp", "modmul"};
  snprintf(text, sizeof text, "%s s=%u w=%u xbits=%u%s", names[spec.opcode], spec.s, spec.window, spec.x_bits,
           flag_text(spec.flags | (spec.r2n ? FLAG_R2N : 0)).c_str());
  *label = text;
  return build(bench, placer, spec);
}


// FOUR RINGS OF CRT JOBS

// Squarings that make R^2 mod h from 2^(128 + t), with L = t 2^v
uint64_t r2_squarings(uint64_t length) {
  unsigned v = 0;
  while (!((length >> v) & 1)) v++;
  return 6 + v;
}

// Column beats that a CRT job without FOLD puts through the array, from the
// CRT schedule of the architecture note. Every product of L words has L rows
// of L beats, the plain Garner product included.
uint64_t crt_beats(const Descriptor& d) {
  const uint64_t s = d.n_words(), w = d.window();
  const uint64_t sp = d.p_words(), sq = d.q_words();
  const uint64_t lp = sp + 1, lq = sq + 1, ln = s + 1, lb = std::max(lp, lq);
  auto half = [&](uint64_t sh, bool r2_supplied) {
    const uint64_t lh = sh + 1, windows = (64 * sh + w - 1) / w, chunks = (s + lh - 1) / lh;
    uint64_t products = (2 * chunks - 1) + (1ull << w) - 1 + (windows - 1) * (w + 1) + 1;
    if (!r2_supplied) products += r2_squarings(lh);
    return products * lh * lh;
  };
  uint64_t beats = half(sp, d.flags() & FLAG_R2P) + half(sq, d.flags() & FLAG_R2Q);
  const uint64_t garner_chunks = (sq + lp - 1) / lp;
  beats += 2 * garner_chunks * lp * lp + lb * lb;
  const uint64_t e_windows = (d.e_bits() + 1) / 2;
  uint64_t verify = 4 + 3 * (e_windows - 1) + 1;
  if (!(d.flags() & FLAG_R2N)) verify += r2_squarings(ln);
  return beats + verify * ln * ln;
}

// Three high-class rings and one low-class ring full of RSA CRT jobs. Every job
// must complete OK, the low-class ring's jobs must finish while the high-class
// rings still have work, and the array's busy share is printed.
unsigned test_crt_rings(const Case& c) {
  BenchOptions o = options(c);
  if (!c.args.count("bp")) o.bp = Backpressure();
  Bench bench(o);
  bench.reset(8);
  Placer placer(bench);
  std::mt19937_64& rng = bench.rng();
  const unsigned bits = unsigned(c.get("bits", 1024));
  const long per_ring = c.get("jobs", 2);
  const unsigned high_rings = unsigned(c.get("high", 3));
  const unsigned num_pe = unsigned(c.get("num_pe", 8));
  setup_rings(bench, 4, [&](unsigned ring) { return ring < high_rings; });
  // the high-class rings get two jobs more, so they stay full while the low ring runs
  const long high_extra = high_rings > 0 && high_rings < 4 ? 2 : 0;
  for (long i = 0; i < per_ring + high_extra; i++) {
    for (unsigned ring = 0; ring < 4; ring++) {
      if (ring >= high_rings && i >= per_ring) continue;
      CrtKey key = key_for(rng, bits / 2, bits / 2, KeyForm::STANDARD, rng() % 2);
      CrtSpec spec = crt_spec(key, BigNum::random_below(key.n, rng), 5, FLAG_R2N | FLAG_R2P | FLAG_R2Q);
      bench.add_job(ring, build_crt(bench, placer, spec),
                    "ring " + std::to_string(ring) + (ring < high_rings ? " high" : " low") + " RSA-" +
                        std::to_string(bits) + " #" + std::to_string(i));
    }
  }
  wait_filled(bench);
  uint32_t busy_start = bench.reg_read(R_BUSY_LO);
  bench.enable(true);
  bool ran = bench.run_jobs(allowance(bench));
  uint32_t busy_end = bench.reg_read(R_BUSY_LO);

  uint64_t first = ~0ull, last = 0, low_done = 0, high_done = 0;
  for (const Job& job : bench.jobs()) {
    if (!job.completed) continue;
    first = std::min(first, job.fetch_cycle);
    last = std::max(last, job.cpl_aw_cycle);
    uint64_t& end = job.ring < high_rings ? high_done : low_done;
    end = std::max(end, job.cpl_aw_cycle);
  }
  if (ran && last > first) {
    // The testbench's own count: every beat of every product of the schedule
    uint64_t beats = 0;
    bool exact = true;
    for (const Job& job : bench.jobs()) {
      beats += crt_beats(job.desc);
      exact = exact && job.completed && job.record.status == ST_OK && !job.record.flags;
    }
    const uint64_t busy = uint32_t(busy_end - busy_start);
    const double span = double(last - first);
    const double share = double(busy) / double(num_pe) / span;
    const double own_share = double(beats) / double(num_pe) / span;
    printf("    array busy %.1f%% by BUSY_LO (%llu beats), %.1f%% by the schedule (%llu beats), of %llu cycles "
           "(%zu RSA-%u CRT jobs, w = 5, R2 supplied, on 4 rings)\n",
           100.0 * share, (unsigned long long)busy, 100.0 * own_share, (unsigned long long)beats,
           (unsigned long long)(last - first), bench.jobs().size(), bits);
    if (share > 1.0) bench.fail("busy count above the processing-element cycles");
    if (exact && busy != beats)
      bench.fail("BUSY_LO advanced " + std::to_string(busy) + " beats, the jobs' schedules hold " + std::to_string(beats));
    const long target = c.get("target", 0);  // percent, 0 prints only
    if (target && std::min(share, own_share) * 100.0 < double(target))
      bench.fail("array busy below the " + std::to_string(target) + "% target");
    if (high_rings > 0 && high_rings < 4 && low_done > high_done)
      bench.fail("the low-class ring finished at cycle " + std::to_string(low_done) +
                 ", after every high-class job had ended at " + std::to_string(high_done));
  }
  return finish(bench, ran);
}

}  // namespace

void register_top_tests() {
  test_registry()["random"] = test_random;
  test_registry()["utilization"] = test_utilization;
  test_registry()["reset_random"] = test_reset_random;
  test_registry()["priority"] = test_priority;
  test_registry()["priority_slots"] = test_priority_slots;
  test_registry()["abort"] = test_abort;
  test_registry()["abort_random"] = test_abort_random;
  test_registry()["cq_error"] = test_cq_error;
  test_registry()["rings"] = test_rings;
  test_registry()["registers"] = test_registers;
  test_registry()["modexp"] = test_modexp;
  test_registry()["modmul"] = test_modmul;
  test_registry()["align"] = test_align;
  test_registry()["args"] = test_args;
  test_registry()["bus_errors"] = test_bus_errors;
  test_registry()["timing"] = test_timing;
  test_registry()["timing_beside"] = test_timing_beside;
  test_registry()["cq_full"] = test_cq_full;
  test_registry()["reset"] = test_reset;
  test_registry()["watchdog"] = test_watchdog;
  test_registry()["crt"] = test_crt;
  test_registry()["crt_args"] = test_crt_args;
  test_registry()["crt_verify"] = test_crt_verify;
  test_registry()["crt_target"] = test_crt_target;
  test_registry()["multiexp"] = test_multiexp;
  test_registry()["fold"] = test_fold;
  test_registry()["share"] = test_share;
  test_registry()["fold_mix"] = test_fold_mix;
  test_registry()["crt_rings"] = test_crt_rings;
}

namespace tb {

Descriptor random_modexp(Bench& bench, Placer& placer, unsigned s, unsigned window, unsigned x_bits, bool r2n) {
  JobSpec spec = long_job(bench.rng(), s, x_bits);
  spec.window = window;
  spec.r2n = r2n;
  return build(bench, placer, spec);
}

uint64_t job_cycles(const Descriptor& d) { return job_allowance(d); }

}  // namespace tb

extern "C" void ozp_phase_step(int ctx, int state, int step) {
  if (phase_log.bench) phase_log.steps.push_back({phase_log.bench->cycle(), ctx, state, step});
}
