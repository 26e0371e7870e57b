#include <cstdio>
#include <map>
#include <random>

#include "axi_mem.h"
#include "cases.h"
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
  test_registry()["memory_selftest"] = memory_selftest;
}
