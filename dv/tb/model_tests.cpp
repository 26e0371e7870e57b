#include <algorithm>
#include <cstdio>
#include <map>
#include <random>

#include "axi_mem.h"
#include "cases.h"
#include "keys.h"
#include "model.h"
#include "ref_openssl.h"

namespace {

struct Counter {
  unsigned errors = 0;
  void check(bool ok, const std::string& text) {
    if (ok) return;
    if (errors < 20) printf("    ERROR: %s\n", text.c_str());
    errors++;
  }
};

// BIG NUMBERS AGAINST OPENSSL

unsigned model_selftest(const Case& c) {
  Counter counter;
  std::mt19937_64 rng(c.seed());
  long rounds = c.get("rounds", 300);
  for (long round = 0; round < rounds; round++) {
    unsigned words = 1 + unsigned(rng() % 64);
    unsigned modulus_bits = 64 * (words - 1) + 1 + unsigned(rng() % 64);
    BigNum n = BigNum::random_bits(modulus_bits, rng);
    if (n.is_zero()) continue;
    BigNum a = BigNum::random_bits(unsigned(1 + rng() % (2 * modulus_bits)), rng);
    BigNum b = BigNum::random_below(n, rng);
    std::string where = "round " + std::to_string(round) + " words " + std::to_string(words);

    BigNum q, r;
    BigNum::divmod(a, n, &q, &r);
    counter.check(BigNum::add(BigNum::mul(q, n), r) == a && r < n, where + ": q n + r != a");
    counter.check(r == ref::mod(a, n), where + ": mod differs from BN_mod");
    BigNum am = BigNum::mod(a, n);
    counter.check(BigNum::mod_mul(am, b, n) == ref::mod_mul(am, b, n), where + ": mod_mul differs");
    unsigned exponent_bits = words > 16 ? 1 + unsigned(rng() % 96) : 1 + unsigned(rng() % 600);
    BigNum e = BigNum::random_bits(exponent_bits, rng);
    counter.check(BigNum::mod_exp(b, e, n) == ref::mod_exp(b, e, n), where + ": mod_exp differs");
    if (n.is_odd()) {
      BigNum r2 = r_squared(n, words);
      counter.check(r2 < n, where + ": R^2 not reduced");
    }
    std::vector<uint8_t> bytes = b.to_be(8 * words);
    counter.check(BigNum::from_be(bytes.data(), bytes.size()) == b, where + ": byte round trip");
  }

  // operands that take the add-back step of the long division
  const char* add_back[][2] = {
      {"7fffffffffffffff8000000000000001fffffffffffffffe00000000000000010000000000000001",
       "8000000000000000000000000000000280000000000000010000000000000000"},
      {"8000000000000000000000000000000000000000000000018000000000000001",
       "800000000000000000000000000000000000000000000002"},
      {"ffffffffffffffff0000000000000000fffffffffffffffffffffffffffffffe",
       "80000000000000000000000000000000ffffffffffffffff"},
  };
  auto from_hex = [](const std::string& text) {
    std::vector<uint8_t> bytes;
    for (size_t i = 0; i + 1 < text.size(); i += 2) bytes.push_back(uint8_t(std::stoul(text.substr(i, 2), nullptr, 16)));
    return BigNum::from_be(bytes.data(), bytes.size());
  };
  for (auto& pair : add_back) {
    BigNum a = from_hex(pair[0]), b = from_hex(pair[1]), q, r;
    BigNum::divmod(a, b, &q, &r);
    counter.check(BigNum::add(BigNum::mul(q, b), r) == a && r < b && r == ref::mod(a, b),
                  std::string("add-back division of ") + pair[0]);
  }

  // division corner cases: full top words, one-word divisors, equal operands
  BigNum ones = BigNum::sub(BigNum::power_of_two(4096), BigNum(1));
  BigNum top = BigNum::add(BigNum::power_of_two(4095), BigNum(1));
  counter.check(BigNum::mod(ones, top) == ref::mod(ones, top), "all ones mod 2^4095 + 1");
  counter.check(BigNum::mod(ones, BigNum(3)) == BigNum(0), "all ones mod 3");
  counter.check(BigNum::mod(top, top).is_zero(), "x mod x");
  BigNum n1 = BigNum(0xffffffffffffffc5ull);
  counter.check(BigNum::mod_exp(BigNum(2), ones, n1) == ref::mod_exp(BigNum(2), ones, n1),
                "one-word modulus, 4096-bit exponent");
  return counter.errors;
}

// JOB MODEL: ARGUMENT CHECKS IN THEIR ORDER

struct FakeMemory {
  std::map<uint64_t, uint8_t> bytes;
  std::vector<std::pair<uint64_t, uint64_t>> errors;
  void put(uint64_t addr, const std::vector<uint8_t>& value) {
    for (size_t i = 0; i < value.size(); i++) bytes[addr + i] = value[i];
  }
  MemView view() {
    MemView v;
    v.read = [this](uint64_t addr, size_t length) {
      std::vector<uint8_t> out(length);
      for (size_t i = 0; i < length; i++) out[i] = bytes.count(addr + i) ? bytes[addr + i] : 0;
      return out;
    };
    v.has_error = [this](uint64_t addr, uint64_t length, bool) {
      for (auto& range : errors) {
        uint64_t low = addr & ~15ull, high = (addr + length + 15) & ~15ull;
        if (low < range.second && high > range.first) return true;
      }
      return false;
    };
    return v;
  }
};

unsigned model_checks(const Case& c) {
  (void)c;
  Counter counter;
  const unsigned s = 2;
  BigNum n = BigNum::add(BigNum::power_of_two(127), BigNum(0x1235));
  BigNum a = BigNum(7);
  auto base = [&](Descriptor& d, FakeMemory& m) {
    d.set(D_OPCODE, 1, OP_MODEXP);
    d.set(D_WINDOW, 1, 3);
    d.set(D_NWORDS, 2, s);
    d.set(D_XBITS, 2, 12);
    d.set(D_PTR_N, 8, 0x1000);
    d.set(D_PTR_A, 8, 0x2003);
    d.set(D_PTR_X, 8, 0x3007);
    d.set(D_PTR_RESULT, 8, 0x4005);
    m.put(0x1000, n.to_be(16));
    m.put(0x2003, a.to_be(16));
    m.put(0x3007, {0xf0, 0x05});  // bits above X_BITS are ignored
  };
  auto status = [&](std::function<void(Descriptor&, FakeMemory&)> change) {
    Descriptor d;
    FakeMemory m;
    base(d, m);
    change(d, m);
    return evaluate_job(d, m.view()).status;
  };
  auto expect = [&](const char* what, unsigned got, unsigned want) {
    counter.check(got == want, std::string(what) + ": " + status_name(got) + ", expected " + status_name(want));
  };

  {
    Descriptor d;
    FakeMemory m;
    base(d, m);
    JobExpect e = evaluate_job(d, m.view());
    expect("plain MODEXP", e.status, ST_OK);
    counter.check(BigNum::from_be(e.result.data(), e.result.size()) == ref::mod_exp(a, BigNum(5), n),
                  "MODEXP result ignores bits above X_BITS");
    counter.check(e.reads.size() == 3, "MODEXP reads N, A and X");
  }
  expect("opcode 0", status([](Descriptor& d, FakeMemory&) { d.set(D_OPCODE, 1, 0); }), ST_BAD_OPCODE);
  expect("opcode 5", status([](Descriptor& d, FakeMemory&) { d.set(D_OPCODE, 1, 5); }), ST_BAD_OPCODE);
  expect("flag bit 7", status([](Descriptor& d, FakeMemory&) { d.set(D_FLAGS, 1, 0x80); }), ST_BAD_OPCODE);
  expect("reserved byte 3", status([](Descriptor& d, FakeMemory&) { d.set(D_RSVD0, 1, 1); }), ST_BAD_OPCODE);
  expect("reserved 22", status([](Descriptor& d, FakeMemory&) { d.set(D_RSVD2, 2, 0x100); }), ST_BAD_OPCODE);
  expect("CRT with FOLD", status([](Descriptor& d, FakeMemory&) {
           d.set(D_OPCODE, 1, OP_CRT);
           d.set(D_FLAGS, 1, FLAG_FOLD);
         }),
         ST_BAD_OPCODE);
  expect("opcode before size", status([](Descriptor& d, FakeMemory&) {
           d.set(D_OPCODE, 1, 9);
           d.set(D_WINDOW, 1, 0);
         }),
         ST_BAD_OPCODE);
  expect("window 6", status([](Descriptor& d, FakeMemory&) { d.set(D_WINDOW, 1, 6); }), ST_BAD_SIZE);
  expect("N_WORDS 65", status([](Descriptor& d, FakeMemory&) { d.set(D_NWORDS, 2, 65); }), ST_BAD_SIZE);
  expect("X_BITS 4097", status([](Descriptor& d, FakeMemory&) { d.set(D_XBITS, 2, 4097); }), ST_BAD_SIZE);
  expect("size before bus error", status([](Descriptor& d, FakeMemory& m) {
           d.set(D_XBITS, 2, 0);
           m.errors.push_back({0x1000, 0x1010});
         }),
         ST_BAD_SIZE);
  expect("bus error before even", status([&](Descriptor&, FakeMemory& m) {
           m.put(0x1000, BigNum::add(n, BigNum(1)).to_be(16));
           m.errors.push_back({0x2010, 0x2020});
         }),
         ST_BUS_ERROR);
  expect("zero top word", status([&](Descriptor&, FakeMemory& m) { m.put(0x1000, BigNum(0x1235).to_be(16)); }),
         ST_BAD_SIZE);
  expect("even N", status([&](Descriptor&, FakeMemory& m) { m.put(0x1000, BigNum::add(n, BigNum(1)).to_be(16)); }),
         ST_EVEN_MODULUS);
  expect("zero exponent", status([](Descriptor&, FakeMemory& m) { m.put(0x3007, {0xf0, 0x00}); }),
         ST_ZERO_EXPONENT);
  expect("base equal to N", status([&](Descriptor&, FakeMemory& m) { m.put(0x2003, n.to_be(16)); }),
         ST_BASE_RANGE);
  expect("zero exponent before base range", status([&](Descriptor&, FakeMemory& m) {
           m.put(0x2003, n.to_be(16));
           m.put(0x3007, {0x00, 0x00});
         }),
         ST_ZERO_EXPONENT);
  expect("result write error", status([](Descriptor&, FakeMemory& m) { m.errors.push_back({0x4010, 0x4011}); }),
         ST_BUS_ERROR);
  expect("unused size fields", status([](Descriptor& d, FakeMemory&) {
           d.set(D_PWORDS, 2, 99);
           d.set(D_YBITS, 2, 5000);
         }),
         ST_OK);
  return counter.errors;
}

// JOB MODEL: CRT, MULTIEXP AND FOLD

// Lays out one job's operands in a fake memory from 0x10000 upward.
struct JobWriter {
  FakeMemory memory;
  Descriptor desc;
  uint64_t next = 0x10000;

  void put(unsigned pointer, const BigNum& value, size_t length) {
    desc.set(pointer, 8, next + 3);
    memory.put(next + 3, value.to_be(length));
    next += (length + 64) & ~15ull;
  }
  void head(uint8_t opcode, uint8_t flags, unsigned window, unsigned s) {
    desc.set(D_OPCODE, 1, opcode);
    desc.set(D_FLAGS, 1, flags);
    desc.set(D_WINDOW, 1, window);
    desc.set(D_NWORDS, 2, s);
    desc.set(D_PTR_RESULT, 8, 0x9000000);
  }
  // Word counts from the key unless given
  void crt(const CrtKey& key, const BigNum& c, unsigned window, uint8_t flags, unsigned e_bits, unsigned pw = 0,
           unsigned qw = 0, unsigned s = 0) {
    if (!pw) pw = (key.p.bit_length() + 63) / 64;
    if (!qw) qw = (key.q.bit_length() + 63) / 64;
    if (!s) s = (key.n.bit_length() + 63) / 64;
    head(OP_CRT, flags, window, s);
    desc.set(D_PWORDS, 2, pw);
    desc.set(D_QWORDS, 2, qw);
    desc.set(D_EBITS, 2, e_bits);
    put(D_PTR_P, key.p, 8 * pw);
    put(D_PTR_Q, key.q, 8 * qw);
    put(D_PTR_X, key.dp, 8 * pw);
    put(D_PTR_Y, key.dq, 8 * qw);
    put(D_PTR_QINV, key.qinv, 8 * pw);
    put(D_PTR_N, key.n, 8 * s);
    put(D_PTR_E, key.e, (e_bits + 7) / 8);
    put(D_PTR_A, c, 8 * s);
    if (key.n.is_odd() && key.p.is_odd() && key.q.is_odd()) {
      put(D_PTR_R2N, r_squared(key.n, s), 8 * s);
      put(D_PTR_R2P, r_squared(key.p, pw), 8 * pw);
      put(D_PTR_R2Q, r_squared(key.q, qw), 8 * qw);
    }
  }
  void two_base(uint8_t opcode, uint8_t flags, unsigned window, unsigned s, const BigNum& n, const BigNum& a,
                const BigNum& b, const BigNum& x, unsigned x_bits, const BigNum& y, unsigned y_bits) {
    head(opcode, flags, window, s);
    desc.set(D_XBITS, 2, x_bits);
    desc.set(D_YBITS, 2, y_bits);
    put(D_PTR_N, n, 8 * s);
    put(D_PTR_A, a, 8 * s);
    put(D_PTR_B, b, 8 * s);
    put(D_PTR_X, x, (x_bits + 7) / 8);
    put(D_PTR_Y, y, (y_bits + 7) / 8);
  }
  JobExpect run() { return evaluate_job(desc, memory.view()); }
};

BigNum result_of(const JobExpect& e) { return BigNum::from_be(e.result.data(), e.result.size()); }

// c^d mod N with d from OpenSSL's inverse, apart from the model's Garner step
BigNum plain_rsa(const CrtKey& key, const BigNum& c) {
  BigNum lambda = ref::lcm(BigNum::sub(key.p, BigNum(1)), BigNum::sub(key.q, BigNum(1)));
  return ref::mod_exp(c, ref::mod_inverse(key.e, lambda), key.n);
}

unsigned model_jobs(const Case& c) {
  Counter counter;
  std::mt19937_64 rng(c.seed());
  auto expect = [&](const std::string& what, unsigned got, unsigned want) {
    counter.check(got == want, what + ": " + status_name(got) + ", expected " + status_name(want));
  };

  // CRT over sizes, orders, unequal halves and exponent forms
  struct Shape {
    unsigned p_bits, q_bits;
    KeyForm form;
    bool p_above_q;
  };
  const Shape shapes[] = {
      {128, 128, KeyForm::STANDARD, false}, {128, 128, KeyForm::STANDARD, true}, {64, 64, KeyForm::ONE, false},
      {128, 128, KeyForm::ONES, true},      {64, 448, KeyForm::STANDARD, false}, {448, 64, KeyForm::STANDARD, true},
      {88, 216, KeyForm::STANDARD, true},   {1024, 1024, KeyForm::STANDARD, false},
  };
  for (const Shape& shape : shapes) {
    KeyRequest request;
    request.p_bits = shape.p_bits;
    request.q_bits = shape.q_bits;
    request.form = shape.form;
    request.p_above_q = shape.p_above_q;
    CrtKey key = make_crt_key(rng, request);
    const unsigned e_bits = std::max(17u, key.e.bit_length());
    const BigNum n1 = BigNum::sub(key.n, BigNum(1));
    const BigNum bases[] = {BigNum(0), BigNum(1), n1, BigNum::random_below(key.n, rng)};
    for (const BigNum& base : bases) {
      std::string where = "CRT p " + std::to_string(shape.p_bits) + " q " + std::to_string(shape.q_bits) +
                          " c " + base.to_hex().substr(0, 8);
      JobWriter job;
      job.crt(key, base, 1 + unsigned(rng() % 5), FLAG_R2N | FLAG_R2P, e_bits);
      JobExpect e = job.run();
      expect(where, e.status, ST_OK);
      if (e.status != ST_OK) continue;
      counter.check(result_of(e) == plain_rsa(key, base), where + ": result differs from OpenSSL c^d mod N");
      counter.check(ref::rsa_private(key.p, key.q, key.dp, key.dq, key.qinv, key.n, key.e, base) == result_of(e),
                    where + ": result differs from RSA_private_decrypt");
      counter.check(e.reads.size() == 10, where + ": CRT reads eight operands and two R^2");
    }
  }

  // CRT argument checks in their order
  {
    KeyRequest request;
    request.p_bits = 128;
    request.q_bits = 192;
    CrtKey key = make_crt_key(rng, request);
    const BigNum c0 = BigNum::random_below(key.n, rng);
    typedef std::function<void(CrtKey&, BigNum&)> KeyChange;
    typedef std::function<void(JobWriter&)> DescChange;
    auto status = [&](KeyChange key_change, DescChange desc_change) {
      CrtKey k = key;
      BigNum base = c0;
      key_change(k, base);
      JobWriter job;
      job.crt(k, base, 3, 0, 17, 2, 3, 5);
      desc_change(job);
      return job.run().status;
    };
    auto key_only = [&](KeyChange change) { return status(change, [](JobWriter&) {}); };
    auto desc_only = [&](DescChange change) { return status([](CrtKey&, BigNum&) {}, change); };
    auto field = [&](unsigned offset, unsigned width, uint64_t value) {
      return desc_only([=](JobWriter& j) { j.desc.set(offset, width, value); });
    };
    expect("CRT clean", field(D_XBITS, 2, 0x7777), ST_OK);
    expect("CRT FOLD", field(D_FLAGS, 1, FLAG_FOLD | FLAG_R2P), ST_BAD_OPCODE);
    expect("CRT P_WORDS 0", field(D_PWORDS, 2, 0), ST_BAD_SIZE);
    expect("CRT P_WORDS 33", field(D_PWORDS, 2, 33), ST_BAD_SIZE);
    expect("CRT Q_WORDS 33", field(D_QWORDS, 2, 33), ST_BAD_SIZE);
    expect("CRT N_WORDS P+Q+1", field(D_NWORDS, 2, 6), ST_BAD_SIZE);
    expect("CRT N_WORDS P+Q-2", field(D_NWORDS, 2, 3), ST_BAD_SIZE);
    expect("CRT E_BITS 0", field(D_EBITS, 2, 0), ST_BAD_SIZE);
    expect("CRT E_BITS 4097", field(D_EBITS, 2, 4097), ST_BAD_SIZE);
    expect("CRT bus error in dp", desc_only([](JobWriter& j) {
             uint64_t middle = j.desc.ptr(D_PTR_X) + 8;
             j.memory.errors.push_back({middle, middle + 1});
           }),
           ST_BUS_ERROR);
    expect("CRT top word of p zero", key_only([](CrtKey& k, BigNum&) { k.p = BigNum(0xffffffffffffffc5ull); }),
           ST_BAD_SIZE);
    expect("CRT even p", key_only([](CrtKey& k, BigNum&) { k.p = BigNum::add(k.p, BigNum(1)); }), ST_EVEN_MODULUS);
    expect("CRT even q", key_only([](CrtKey& k, BigNum&) { k.q = BigNum::add(k.q, BigNum(1)); }), ST_EVEN_MODULUS);
    expect("CRT even N", key_only([](CrtKey& k, BigNum&) { k.n = BigNum::add(k.n, BigNum(1)); }), ST_EVEN_MODULUS);
    expect("CRT zero dp", key_only([](CrtKey& k, BigNum&) { k.dp = BigNum(0); }), ST_ZERO_EXPONENT);
    expect("CRT zero dq", key_only([](CrtKey& k, BigNum&) { k.dq = BigNum(0); }), ST_ZERO_EXPONENT);
    expect("CRT zero e", key_only([](CrtKey& k, BigNum&) { k.e = BigNum(0); }), ST_ZERO_EXPONENT);
    expect("CRT e zero below E_BITS", key_only([](CrtKey& k, BigNum&) { k.e = BigNum(0x20000); }), ST_ZERO_EXPONENT);
    expect("CRT c = N", key_only([](CrtKey& k, BigNum& base) { base = k.n; }), ST_BASE_RANGE);
    expect("CRT even p before zero dp", key_only([](CrtKey& k, BigNum&) {
             k.p = BigNum::add(k.p, BigNum(1));
             k.dp = BigNum(0);
           }),
           ST_EVEN_MODULUS);
    expect("CRT zero e before c = N", key_only([](CrtKey& k, BigNum& base) {
             k.e = BigNum(0);
             base = k.n;
           }),
           ST_ZERO_EXPONENT);
    expect("CRT wrong dp", key_only([](CrtKey& k, BigNum&) { k.dp = BigNum::add(k.dp, BigNum(2)); }),
           ST_FAULT_VERIFY);
    expect("CRT wrong qinv", key_only([](CrtKey& k, BigNum&) { k.qinv = BigNum::add(k.qinv, BigNum(1)); }),
           ST_FAULT_VERIFY);
  }

  // MULTIEXP and FOLD against OpenSSL
  for (unsigned round = 0; round < 40; round++) {
    const unsigned s = 1 + unsigned(rng() % 8);
    const bool fold = round % 2;
    BigNum n;
    if (fold) {
      unsigned k = 64 * s - unsigned(rng() % 40);
      if (k < 8) k = 64;
      unsigned m = std::min(32u, (k - 2) / 2);
      BigNum cc = BigNum::random_bits(m, rng);
      if (!cc.is_odd()) cc = BigNum::add(cc, BigNum(1));
      n = BigNum::sub(BigNum::power_of_two(k), cc);
    } else {
      n = BigNum::random_bits(64 * s, rng);
      if (!n.bit(64 * s - 1)) n = BigNum::add(n, BigNum::power_of_two(64 * s - 1));
      if (!n.is_odd()) n = BigNum::add(n, BigNum(1));
    }
    const unsigned ns = (n.bit_length() + 63) / 64;
    const unsigned x_bits = 1 + unsigned(rng() % 300), y_bits = 1 + unsigned(rng() % 300);
    BigNum a = round % 5 == 0 ? BigNum(0) : BigNum::random_below(n, rng);
    BigNum b = round % 7 == 0 ? BigNum::sub(n, BigNum(1)) : BigNum::random_below(n, rng);
    BigNum x = round % 3 == 0 ? BigNum::sub(BigNum::power_of_two(x_bits), BigNum(1)) : BigNum::random_bits(x_bits, rng);
    BigNum y = round % 4 == 0 ? BigNum(1) : BigNum::random_bits(y_bits, rng);
    if (x.is_zero()) x = BigNum(1);
    if (y.is_zero()) y = BigNum(1);
    const uint8_t opcode = round % 3 == 2 ? OP_MODMUL : OP_MULTIEXP;
    JobWriter job;
    job.two_base(opcode, fold ? FLAG_FOLD : 0, 1 + round % 5, ns, n, a, b, x, x_bits, y, y_bits);
    JobExpect e = job.run();
    std::string where = std::string(opcode == OP_MODMUL ? "MODMUL" : "MULTIEXP") + (fold ? " FOLD" : "") +
                        " round " + std::to_string(round) + " k " + std::to_string(n.bit_length());
    expect(where, e.status, ST_OK);
    if (e.status != ST_OK) continue;
    BigNum want = opcode == OP_MODMUL ? ref::mod_mul(a, b, n)
                                      : ref::mod_mul(ref::mod_exp(a, x, n), ref::mod_exp(b, y, n), n);
    counter.check(result_of(e) == want, where + ": result differs from OpenSSL");
  }

  // FOLD_FORM edges: c below 2^32 and k >= 2m + 2
  struct FoldEdge {
    unsigned k;
    uint64_t c;
    uint8_t status;
  };
  const FoldEdge edges[] = {
      {64, (1ull << 31) - 1, ST_OK},      {64, (1ull << 31) + 1, ST_FOLD_FORM}, {40, (1ull << 19) - 1, ST_OK},
      {40, (1ull << 19) + 1, ST_FOLD_FORM}, {65, (1ull << 31) - 1, ST_OK},    {65, (1ull << 31) + 1, ST_FOLD_FORM},
      {66, (1ull << 32) - 1, ST_OK},      {66, (1ull << 32) + 1, ST_FOLD_FORM}, {4096, (1ull << 32) - 1, ST_OK},
      {4096, (1ull << 32) + 1, ST_FOLD_FORM}, {4096, 1ull << 32, ST_EVEN_MODULUS}, {128, 1, ST_OK},
      {2, 1, ST_FOLD_FORM},               {3, 1, ST_FOLD_FORM},               {4, 1, ST_OK},
  };
  for (const FoldEdge& edge : edges) {
    BigNum n = BigNum::sub(BigNum::power_of_two(edge.k), BigNum(edge.c));
    const unsigned s = (edge.k + 63) / 64;
    JobWriter job;
    job.two_base(OP_MODEXP, FLAG_FOLD, 2, s, n, BigNum(2), BigNum(0), BigNum(5), 3, BigNum(0), 0);
    expect("FOLD k " + std::to_string(edge.k) + " c " + std::to_string(edge.c), job.run().status, edge.status);
  }

  // Folded values of N = 2^4096 - 17 reach 65 words
  {
    BigNum n = BigNum::sub(BigNum::power_of_two(4096), BigNum(17));
    BigNum a = BigNum::sub(n, BigNum(5));
    JobWriter job;
    job.two_base(OP_MODEXP, FLAG_FOLD, 2, 64, n, a, BigNum(0), BigNum(4), 3, BigNum(0), 0);
    JobExpect e = job.run();
    expect("FOLD 2^4096 - 17", e.status, ST_OK);
    if (e.status == ST_OK) counter.check(result_of(e) == BigNum(625), "(N - 5)^4 mod N is 625");
  }

  // MULTIEXP argument checks
  {
    BigNum n = BigNum::add(BigNum::power_of_two(127), BigNum(0x1235));
    auto status = [&](std::function<void(JobWriter&)> change, BigNum b, BigNum y) {
      JobWriter job;
      job.two_base(OP_MULTIEXP, 0, 4, 2, n, BigNum(3), b, BigNum(9), 8, y, 12);
      change(job);
      return job.run().status;
    };
    auto none = [](JobWriter&) {};
    expect("MULTIEXP clean", status(none, BigNum(5), BigNum(7)), ST_OK);
    expect("MULTIEXP Y_BITS 0", status([](JobWriter& j) { j.desc.set(D_YBITS, 2, 0); }, BigNum(5), BigNum(7)),
           ST_BAD_SIZE);
    expect("MULTIEXP Y_BITS 4097", status([](JobWriter& j) { j.desc.set(D_YBITS, 2, 4097); }, BigNum(5), BigNum(7)),
           ST_BAD_SIZE);
    expect("MULTIEXP zero Y", status(none, BigNum(5), BigNum(0x1000)), ST_ZERO_EXPONENT);
    expect("MULTIEXP B = N", status(none, n, BigNum(7)), ST_BASE_RANGE);
    expect("MULTIEXP window 5", status([](JobWriter& j) { j.desc.set(D_WINDOW, 1, 5); }, BigNum(5), BigNum(7)),
           ST_OK);
  }
  return counter.errors;
}

// MEMORY MODEL

struct Recorder : MemListener {
  std::vector<std::string> errors;
  unsigned bytes_written = 0, responses = 0;
  void on_ar(uint64_t, unsigned, uint64_t) override {}
  void on_aw(uint64_t, unsigned, uint64_t) override {}
  void on_w_byte(uint64_t, uint64_t, uint8_t, uint64_t) override { bytes_written++; }
  void on_b(uint64_t, unsigned, uint32_t, uint64_t) override { responses++; }
  void on_error(uint64_t, const std::string& text) override { errors.push_back(text); }
};

// One burst driven at the memory's pins, with the cycles of its address
// handshake and of its last R beat or its B
struct PinBurst {
  bool write;
  uint64_t addr;
  unsigned beats;
  uint64_t offer_at;  // first cycle of AxVALID
  uint64_t w_at = 0;  // first cycle of WVALID
  uint64_t accepted = 0, ended = 0;
  bool done = false;
};

// Offers the bursts in order on each channel, with RREADY and BREADY always
// high. Returns the most bursts seen between handshake and end at once.
unsigned drive_bursts(AxiMem& mem, std::vector<PinBurst>& bursts, uint64_t cycles) {
  std::vector<size_t> reads, writes;
  for (size_t i = 0; i < bursts.size(); i++) (bursts[i].write ? writes : reads).push_back(i);
  size_t next_ar = 0, next_aw = 0, next_w = 0, next_r = 0, next_b = 0;
  unsigned w_beat = 0, r_beat = 0, open = 0, most = 0;
  AxiPins p;
  for (uint64_t cycle = 0; cycle < cycles; cycle++) {
    mem.drive(p);
    PinBurst* ar = next_ar < reads.size() && cycle >= bursts[reads[next_ar]].offer_at ? &bursts[reads[next_ar]] : nullptr;
    PinBurst* aw = next_aw < writes.size() && cycle >= bursts[writes[next_aw]].offer_at ? &bursts[writes[next_aw]] : nullptr;
    PinBurst* w = next_w < next_aw && cycle >= bursts[writes[next_w]].w_at ? &bursts[writes[next_w]] : nullptr;
    p.arvalid = ar;
    p.araddr = ar ? ar->addr : 0;
    p.arlen = ar ? ar->beats - 1 : 0;
    p.awvalid = aw;
    p.awaddr = aw ? aw->addr : 0;
    p.awlen = aw ? aw->beats - 1 : 0;
    p.arsize = p.awsize = 4;
    p.arburst = p.awburst = 1;
    p.arcache = p.awcache = 2;
    p.wvalid = w;
    p.wstrb = 0xffff;
    p.wlast = w && w_beat + 1 == w->beats;
    p.rready = p.bready = true;
    if (ar && p.arready) {
      ar->accepted = cycle;
      next_ar++;
      open++;
    }
    if (aw && p.awready) {
      aw->accepted = cycle;
      next_aw++;
      open++;
    }
    if (w && p.wready && ++w_beat == w->beats) {
      w_beat = 0;
      next_w++;
    }
    if (p.rvalid && next_r < reads.size() && ++r_beat == bursts[reads[next_r]].beats) {
      PinBurst& done = bursts[reads[next_r++]];
      done.ended = cycle;
      done.done = true;
      r_beat = 0;
      open--;
    }
    if (p.bvalid && next_b < writes.size()) {
      PinBurst& done = bursts[writes[next_b++]];
      done.ended = cycle;
      done.done = true;
      open--;
    }
    most = std::max(most, open);
    mem.edge(p, cycle, false);
  }
  return most;
}

unsigned memory_selftest(const Case& c) {
  Counter counter;
  Recorder recorder;
  AxiMem mem(c.seed(), &recorder);
  Backpressure bp{0.5, 0.5, 0.5, 0.5, 0.5};
  mem.set_backpressure(bp);
  mem.add_error({0x2040, 0x2041, RESP_SLVERR, true, true});
  std::vector<uint8_t> data(256);
  for (size_t i = 0; i < data.size(); i++) data[i] = uint8_t(i * 7 + 1);
  mem.write_bytes(0x2000, data);

  // three reads in flight, responses in order and no earlier than the latency
  AxiPins pins;
  const uint64_t addresses[3] = {0x2000, 0x2040, 0x2080};
  uint64_t issued[3] = {0, 0, 0};
  unsigned next_ar = 0, beats_seen = 0, burst = 0, beat = 0;
  std::vector<uint8_t> seen;
  std::vector<uint32_t> resps;
  for (uint64_t cycle = 0; cycle < 2000 && burst < 3; cycle++) {
    mem.drive(pins);
    pins.arvalid = next_ar < 3;
    pins.araddr = next_ar < 3 ? addresses[next_ar] : 0;
    pins.arlen = 3;
    pins.arsize = 4;
    pins.arburst = 1;
    pins.arcache = 2;
    pins.rready = cycle % 3 != 0;
    if (pins.rvalid && pins.rready) {
      counter.check(cycle >= issued[burst] + 100, "read data before the latency");
      seen.insert(seen.end(), pins.rdata.begin(), pins.rdata.end());
      resps.push_back(pins.rresp);
      counter.check(pins.rlast == (beat == 3), "RLAST wrong");
      beats_seen++;
      if (++beat == 4) {
        beat = 0;
        burst++;
      }
    }
    if (pins.arvalid && pins.arready) issued[next_ar++] = cycle;
    mem.edge(pins, cycle, false);
  }
  counter.check(beats_seen == 12, "12 read beats returned");
  counter.check(mem.max_reads_outstanding() >= 2, "several reads outstanding");
  for (size_t i = 0; i < seen.size() && i < 192; i++) {
    if (seen[i] != mem.read_byte(0x2000 + i)) {
      counter.check(false, "read data differs from memory");
      break;
    }
  }
  counter.check(resps.size() == 12 && resps[4] == RESP_SLVERR && resps[3] == RESP_OKAY && resps[5] == RESP_OKAY,
                "SLVERR only on the beat in the error range");
  counter.check(recorder.errors.empty(), "legal traffic raised no protocol error");

  // a held range delays its bursts and every burst behind them, and no other
  {
    Recorder held_recorder;
    AxiMem held(c.seed() + 2, &held_recorder);
    held.add_read_delay({0x5038, 0x5039, 700});
    const uint64_t held_addresses[3] = {0x5000, 0x5030, 0x5060};  // the middle burst holds byte 0x5038
    uint64_t accepted[3] = {0, 0, 0}, answered[3] = {0, 0, 0};
    unsigned issued_count = 0, done = 0, beat_count = 0;
    AxiPins p;
    for (uint64_t cycle = 0; cycle < 3000 && done < 3; cycle++) {
      held.drive(p);
      p.arvalid = issued_count < 3;
      p.araddr = issued_count < 3 ? held_addresses[issued_count] : 0;
      p.arlen = 1;
      p.arsize = 4;
      p.arburst = 1;
      p.arcache = 2;
      p.rready = true;
      if (p.rvalid && p.rready && ++beat_count % 2 == 0) answered[done++] = cycle;
      if (p.arvalid && p.arready) accepted[issued_count++] = cycle;
      held.edge(p, cycle, false);
    }
    counter.check(done == 3, "held reads all answered");
    counter.check(answered[0] < accepted[0] + 110, "burst before the held range not delayed");
    counter.check(answered[1] >= accepted[1] + 800, "burst in the held range answered early");
    counter.check(answered[2] > answered[1], "burst behind the held one overtook it");
    counter.check(held.delayed_reads() == 1, "one burst counted as held");
    counter.check(held.last_delayed_beat() == answered[1], "last held beat cycle");
    counter.check(held_recorder.errors.empty(), "held reads raised no protocol error");
  }

  // write response latency: from the AW handshake by default, its own when
  // set, and never before the last W beat
  {
    Recorder r;
    AxiMem m(c.seed() + 3, &r);
    std::vector<PinBurst> bursts = {{true, 0x6000, 2, 0}, {false, 0x6100, 1, 0}};
    drive_bursts(m, bursts, 400);
    counter.check(bursts[0].done && bursts[0].ended == bursts[0].accepted + 100,
                  "default B " + std::to_string(bursts[0].ended - bursts[0].accepted) + " cycles after AW, not the latency of 100");
    m.write_latency = 20;
    bursts = {{true, 0x6000, 2, 0}, {false, 0x6100, 1, 0}, {true, 0x6200, 1, 0, 80}};
    drive_bursts(m, bursts, 400);
    counter.check(bursts[0].done && bursts[0].ended == bursts[0].accepted + 20,
                  "B " + std::to_string(bursts[0].ended - bursts[0].accepted) + " cycles after AW with a write latency of 20");
    counter.check(bursts[1].done && bursts[1].ended >= bursts[1].accepted + 100, "read answered before the latency of 100");
    counter.check(bursts[2].done && bursts[2].ended == 81, "B not just after a late last W beat");
    counter.check(r.errors.empty(), "write latency traffic raised a protocol error");
  }

  // one burst at a time: every address handshake follows the end of the
  // burst before it, while the same traffic overlaps without the mode
  for (bool serial : {false, true}) {
    Recorder r;
    AxiMem m(c.seed() + 4, &r);
    m.latency = 30;
    m.write_latency = 10;
    m.one_burst = serial;
    std::vector<PinBurst> bursts = {{false, 0x7000, 4, 0}, {true, 0x7100, 2, 0}, {false, 0x7200, 1, 0},
                                    {true, 0x7300, 1, 0},  {false, 0x7400, 2, 0}};
    unsigned most = drive_bursts(m, bursts, 1000);
    std::vector<PinBurst> order = bursts;
    std::sort(order.begin(), order.end(), [](const PinBurst& a, const PinBurst& b) { return a.accepted < b.accepted; });
    bool after_end = true, all_done = true;
    for (size_t i = 0; i < order.size(); i++) {
      all_done &= order[i].done;
      if (i) after_end &= order[i].accepted > order[i - 1].ended;
    }
    counter.check(all_done, "bursts left open with one_burst " + std::to_string(serial));
    if (serial) {
      counter.check(most == 1 && m.max_bursts_outstanding() == 1,
                    std::to_string(most) + " bursts open at once with one burst at a time");
      counter.check(after_end, "an address accepted before the previous burst ended");
    } else {
      counter.check(most > 1, "bursts never overlap without one_burst");
    }
    counter.check(r.errors.empty(), "one-burst traffic raised a protocol error");
  }

  // AWREADY held from the first VALID cycle of the chosen AW, other AWs
  // accepted before it and after the hold
  {
    Recorder r;
    AxiMem m(c.seed() + 5, &r);
    m.write_latency = 5;
    m.hold_aw_ready(0x8100, 0x8110, 50);
    std::vector<PinBurst> bursts = {{true, 0x8000, 1, 0}, {true, 0x8100, 1, 10}, {true, 0x8200, 1, 12}};
    drive_bursts(m, bursts, 300);
    counter.check(bursts[0].done && bursts[0].accepted <= 2, "AW before the held one not accepted at once");
    counter.check(m.aw_hold().started && m.aw_hold().start == 10,
                  "AW hold started at cycle " + std::to_string(m.aw_hold().start) + ", not at the AW's first VALID cycle 10");
    counter.check(bursts[1].accepted == 60,
                  "held AW accepted at cycle " + std::to_string(bursts[1].accepted) + ", not at 60");
    counter.check(bursts[2].done && bursts[2].accepted <= bursts[1].accepted + 2, "AW after the hold not accepted at once");
    counter.check(r.errors.empty(), "held AWREADY raised a protocol error");
  }

  // BVALID of the chosen burst withheld from its AW handshake, bursts before
  // it answered at the latency and bursts behind it after it
  {
    Recorder r;
    AxiMem m(c.seed() + 6, &r);
    m.write_latency = 10;
    m.hold_b_valid(0x9100, 0x9110, 300);
    std::vector<PinBurst> bursts = {{true, 0x9000, 1, 0}, {true, 0x9100, 1, 20}, {true, 0x9200, 1, 25}};
    drive_bursts(m, bursts, 600);
    counter.check(bursts[0].done && bursts[0].ended == bursts[0].accepted + 10, "B before the held burst delayed");
    counter.check(m.b_hold().started && m.b_hold().start == bursts[1].accepted, "B hold not started at the AW handshake");
    counter.check(bursts[1].done && bursts[1].ended == bursts[1].accepted + 300,
                  "held B " + std::to_string(bursts[1].ended - bursts[1].accepted) + " cycles after its AW, not 300");
    counter.check(bursts[2].done && bursts[2].ended > bursts[1].ended, "B behind the held one overtook it");
    counter.check(r.errors.empty(), "held BVALID raised a protocol error");
  }

  // a fixed READY wait on every AR and AW, counted from each one's first
  // VALID cycle, and none when it is 0
  for (unsigned wait : {0u, 40u}) {
    Recorder r;
    AxiMem m(c.seed() + 7, &r);
    m.latency = 10;
    m.write_latency = 10;
    m.ar_ready_wait = wait;
    m.aw_ready_wait = wait / 2;
    std::vector<PinBurst> bursts = {{false, 0xa000, 1, 0}, {false, 0xa100, 2, 0}, {false, 0xa200, 1, 150},
                                    {true, 0xa300, 1, 0},  {true, 0xa400, 1, 3}};
    drive_bursts(m, bursts, 600);
    uint64_t next_valid[2] = {0, 0};
    for (size_t i = 0; i < bursts.size(); i++) {
      const PinBurst& burst = bursts[i];
      const uint64_t valid = std::max(burst.offer_at, next_valid[burst.write]);
      const uint64_t waited = burst.accepted - valid, expected = burst.write ? wait / 2 : wait;
      const std::string what = std::string(burst.write ? "AW" : "AR") + " of burst " + std::to_string(i);
      counter.check(burst.done, what + " never ended with a READY wait of " + std::to_string(expected));
      if (expected) counter.check(waited == expected, what + " waited " + std::to_string(waited) + " cycles, not " +
                                                          std::to_string(expected));
      else counter.check(waited <= 1, what + " waited " + std::to_string(waited) + " cycles with no READY wait set");
      next_valid[burst.write] = burst.accepted + 1;
    }
    if (wait) counter.check(m.last_ar_wait == wait && m.last_aw_wait == wait / 2, "last AR or AW wait not the set wait");
    counter.check(r.errors.empty(), "READY waits raised a protocol error");
  }

  // protocol faults must be caught
  auto expect_error = [&](const char* what, std::function<void(AxiPins&, uint64_t)> drive_fn, unsigned cycles) {
    Recorder r;
    AxiMem m(c.seed() + 1, &r);
    AxiPins p;
    for (uint64_t cycle = 0; cycle < cycles; cycle++) {
      m.drive(p);
      drive_fn(p, cycle);
      m.edge(p, cycle, false);
    }
    counter.check(!r.errors.empty(), std::string("memory model missed: ") + what);
  };
  auto legal_ar = [](AxiPins& p) {
    p.arvalid = true;
    p.arsize = 4;
    p.arburst = 1;
    p.arcache = 2;
    p.arlen = 0;
  };
  expect_error("4 KB crossing", [&](AxiPins& p, uint64_t) { legal_ar(p); p.araddr = 0xff0; p.arlen = 1; }, 2);
  expect_error("FIXED burst", [&](AxiPins& p, uint64_t) { legal_ar(p); p.arburst = 0; }, 2);
  expect_error("17 beats", [&](AxiPins& p, uint64_t) { legal_ar(p); p.arlen = 16; }, 2);
  expect_error("W before AW", [](AxiPins& p, uint64_t) { p.wvalid = true; p.wlast = true; }, 2);
  expect_error("AR payload change", [&](AxiPins& p, uint64_t cycle) {
    legal_ar(p);
    p.araddr = cycle * 16;
    p.arready = false;
  }, 3);
  Recorder r2;
  AxiMem m2(5, &r2);
  m2.set_backpressure({0.0, 1, 1, 1, 1});  // AR never ready
  AxiPins p2;
  for (uint64_t cycle = 0; cycle < 3; cycle++) {
    m2.drive(p2);
    legal_ar(p2);
    p2.araddr = cycle * 16;
    m2.edge(p2, cycle, false);
  }
  counter.check(!r2.errors.empty(), "memory model missed a changed AR address under backpressure");
  return counter.errors;
}

}  // namespace

void register_model_tests() {
  test_registry()["model_selftest"] = model_selftest;
  test_registry()["model_checks"] = model_checks;
  test_registry()["model_jobs"] = model_jobs;
  test_registry()["memory_selftest"] = memory_selftest;
}
