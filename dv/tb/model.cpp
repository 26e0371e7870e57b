#include "model.h"

#include <algorithm>
#include <stdexcept>

#include "ref_openssl.h"

const char* status_name(unsigned status) {
  static const char* names[] = {"OK",           "BAD_OPCODE",     "BAD_SIZE",      "EVEN_MODULUS",
                                "ZERO_EXPONENT", "BASE_RANGE",    "FOLD_FORM",     "BUS_ERROR",
                                "FAULT_RESIDUE", "FAULT_RANGE",   "FAULT_VERIFY",  "FAULT_ECC",
                                "FAULT_WATCHDOG", "ABORTED"};
  return status < 14 ? names[status] : "UNKNOWN";
}

uint64_t Descriptor::get(unsigned offset, unsigned width) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) value |= uint64_t(bytes[offset + i]) << (8 * i);
  return value;
}

void Descriptor::set(unsigned offset, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) bytes[offset + i] = uint8_t(value >> (8 * i));
}

Completion Completion::parse(const std::array<uint8_t, 16>& bytes) {
  auto field = [&](unsigned offset, unsigned width) {
    uint64_t value = 0;
    for (unsigned i = 0; i < width; i++) value |= uint64_t(bytes[offset + i]) << (8 * i);
    return value;
  };
  Completion record;
  record.tag = uint32_t(field(0, 4));
  record.index = uint16_t(field(4, 2));
  record.status = uint8_t(field(6, 1));
  record.flags = uint8_t(field(7, 1));
  record.cycles = uint32_t(field(8, 4));
  record.reserved = uint32_t(field(12, 4));
  return record;
}

BigNum r_squared(const BigNum& n, unsigned words) {
  BigNum value = BigNum::mod(BigNum::power_of_two(128 * (words + 1)), n);
  if (value != ref::mod(BigNum::power_of_two(128 * (words + 1)), n))
    throw std::runtime_error("model and OpenSSL disagree on R^2 mod N");
  return value;
}

unsigned schedule_products(const Descriptor& desc) {
  unsigned s = desc.n_words(), length = s + 1;
  unsigned squarings = 0;
  if (!(desc.flags() & FLAG_R2N)) {
    unsigned v = 0;
    while (!((length >> v) & 1)) v++;
    squarings = 6 + v;
  }
  if (desc.opcode() == OP_MODMUL) return 2 + squarings;
  // A 64-word MODEXP runs w = 5 on the w = 4 table, because 32 entries of 65 words do not fit one bank.
  unsigned w = desc.window();
  if (desc.opcode() == OP_MODEXP && s == 64) w = std::min(w, 4u);
  unsigned windows = (desc.x_bits() + w - 1) / w;
  return (1u << w) + (windows - 1) * (w + 1) + 1 + squarings;
}

namespace {

struct Loader {
  const Descriptor& desc;
  const MemView& mem;
  JobExpect& expect;
  bool bus_error = false;

  BigNum load(unsigned pointer_offset, uint64_t length) {
    uint64_t addr = desc.ptr(pointer_offset);
    expect.reads.push_back({addr, length});
    if (mem.has_error(addr, length, true)) bus_error = true;
    std::vector<uint8_t> bytes = mem.read(addr, length);
    return BigNum::from_be(bytes.data(), bytes.size());
  }
};

// OpenSSL's RSA private operation where the key parts make an RSA key, else
// the same recombination on OpenSSL BN.
BigNum crt_reference(const BigNum& p, const BigNum& q, const BigNum& dp, const BigNum& dq, const BigNum& qinv,
                     const BigNum& n, const BigNum& e, const BigNum& c) {
  if (BigNum::mul(p, q) == n && ref::is_prime(p) && ref::is_prime(q)) {
    try {
      return ref::rsa_private(p, q, dp, dq, qinv, n, e, c);
    } catch (const std::runtime_error&) {
      // e has no inverse modulo lcm(p - 1, q - 1)
    }
  }
  BigNum mp = ref::mod_exp(c, dp, p), mq = ref::mod_exp(c, dq, q);
  BigNum diff = ref::mod(BigNum::sub(BigNum::add(mp, p), ref::mod(mq, p)), p);
  return BigNum::add(mq, BigNum::mul(ref::mod_mul(qinv, diff, p), q));
}

bool top_word_bad(const BigNum& value, unsigned words) {
  return value.word(words - 1) == 0 || value < BigNum(3);
}

}  // namespace

JobExpect evaluate_job(const Descriptor& desc, const MemView& mem) {
  JobExpect expect;
  const uint8_t opcode = desc.opcode(), flags = desc.flags();
  const unsigned s = desc.n_words(), w = desc.window();
  const unsigned pw = desc.p_words(), qw = desc.q_words();

  // CHECK 1
  bool bad_opcode = opcode < OP_MODEXP || opcode > OP_MODMUL;
  bad_opcode |= (flags & 0xf0) != 0;
  bad_opcode |= opcode == OP_CRT && (flags & FLAG_FOLD);
  bad_opcode |= desc.get(D_RSVD0, 1) || desc.get(D_RSVD1, 2) || desc.get(D_RSVD2, 2);
  if (bad_opcode) {
    expect.status = ST_BAD_OPCODE;
    return expect;
  }

  // CHECK 2
  auto in = [](unsigned value, unsigned low, unsigned high) { return value >= low && value <= high; };
  bool size_ok = in(w, 1, 5);
  switch (opcode) {
    case OP_MODEXP:
      size_ok &= in(s, 1, 64) && in(desc.x_bits(), 1, 4096);
      break;
    case OP_MULTIEXP:
      size_ok &= in(s, 1, 64) && in(desc.x_bits(), 1, 4096) && in(desc.y_bits(), 1, 4096);
      break;
    case OP_MODMUL:
      size_ok &= in(s, 1, 64);
      break;
    case OP_CRT:
      size_ok &= in(pw, 1, 32) && in(qw, 1, 32) && (s == pw + qw || s + 1 == pw + qw) &&
                 in(desc.e_bits(), 1, 4096);
      break;
  }
  if (!size_ok) {
    expect.status = ST_BAD_SIZE;
    return expect;
  }

  // OPERAND LOADS AND CHECK 3
  Loader loader{desc, mem, expect};
  auto exponent = [&](unsigned pointer_offset, unsigned bits) {
    return loader.load(pointer_offset, (bits + 7) / 8).low_bits(bits);
  };
  BigNum n, a, b, x, y, p, q, dp, dq, qinv, e;
  if (opcode == OP_CRT) {
    p = loader.load(D_PTR_P, 8ull * pw);
    q = loader.load(D_PTR_Q, 8ull * qw);
    dp = loader.load(D_PTR_X, 8ull * pw);
    dq = loader.load(D_PTR_Y, 8ull * qw);
    qinv = loader.load(D_PTR_QINV, 8ull * pw);
    n = loader.load(D_PTR_N, 8ull * s);
    e = exponent(D_PTR_E, desc.e_bits());
    a = loader.load(D_PTR_A, 8ull * s);
    if (flags & FLAG_R2N) loader.load(D_PTR_R2N, 8ull * s);
    if (flags & FLAG_R2P) loader.load(D_PTR_R2P, 8ull * pw);
    if (flags & FLAG_R2Q) loader.load(D_PTR_R2Q, 8ull * qw);
  } else {
    n = loader.load(D_PTR_N, 8ull * s);
    a = loader.load(D_PTR_A, 8ull * s);
    if (opcode != OP_MODEXP) b = loader.load(D_PTR_B, 8ull * s);
    if (opcode != OP_MODMUL) x = exponent(D_PTR_X, desc.x_bits());
    if (opcode == OP_MULTIEXP) y = exponent(D_PTR_Y, desc.y_bits());
    if (flags & FLAG_R2N) loader.load(D_PTR_R2N, 8ull * s);
  }
  if (loader.bus_error) {
    expect.status = ST_BUS_ERROR;
    return expect;
  }

  // CHECKS 4 TO 8
  bool small = top_word_bad(n, s);
  if (opcode == OP_CRT) small |= top_word_bad(p, pw) || top_word_bad(q, qw);
  bool even = !n.is_odd() || (opcode == OP_CRT && (!p.is_odd() || !q.is_odd()));
  bool zero = false;
  if (opcode == OP_MODEXP) zero = x.is_zero();
  if (opcode == OP_MULTIEXP) zero = x.is_zero() || y.is_zero();
  if (opcode == OP_CRT) zero = dp.is_zero() || dq.is_zero() || e.is_zero();
  bool range = !(a < n) || ((opcode == OP_MULTIEXP || opcode == OP_MODMUL) && !(b < n));
  bool fold_form = false;
  if (flags & FLAG_FOLD) {
    const unsigned k = n.bit_length();
    const BigNum c = BigNum::sub(BigNum::power_of_two(k), n);
    fold_form = !(c < BigNum::power_of_two(32)) || k < 2 * c.bit_length() + 2;
  }
  if (small) expect.status = ST_BAD_SIZE;
  else if (even) expect.status = ST_EVEN_MODULUS;
  else if (zero) expect.status = ST_ZERO_EXPONENT;
  else if (range) expect.status = ST_BASE_RANGE;
  else if (fold_form) expect.status = ST_FOLD_FORM;
  if (expect.status != ST_OK) return expect;

  // RESULT
  BigNum result, check;
  switch (opcode) {
    case OP_MODEXP:
      result = BigNum::mod_exp(a, x, n);
      check = ref::mod_exp(a, x, n);
      break;
    case OP_MODMUL:
      result = BigNum::mod_mul(a, b, n);
      check = ref::mod_mul(a, b, n);
      break;
    case OP_MULTIEXP:
      result = BigNum::mod_mul(BigNum::mod_exp(a, x, n), BigNum::mod_exp(b, y, n), n);
      check = ref::mod_mul(ref::mod_exp(a, x, n), ref::mod_exp(b, y, n), n);
      break;
    case OP_CRT: {
      // Garner recombination, then the verification s^e = c (mod N)
      BigNum mp = BigNum::mod_exp(a, dp, p), mq = BigNum::mod_exp(a, dq, q);
      BigNum mq_p = BigNum::mod(mq, p);
      BigNum diff = BigNum::mod(BigNum::sub(BigNum::add(mp, p), mq_p), p);
      BigNum h = BigNum::mod_mul(qinv, diff, p);
      result = BigNum::add(mq, BigNum::mul(h, q));
      bool verified = result < n && BigNum::mod_exp(result, e, n) == a;
      bool ref_verified = result < n && ref::mod_exp(result, e, n) == a;
      if (verified != ref_verified) throw std::runtime_error("model and OpenSSL disagree on the CRT verification");
      if (!verified) {
        expect.status = ST_FAULT_VERIFY;
        return expect;
      }
      check = crt_reference(p, q, dp, dq, qinv, n, e, a);
      break;
    }
  }
  if (result != check)
    throw std::runtime_error("model and OpenSSL disagree: " + result.to_hex() + " vs " + check.to_hex());

  expect.result_addr = desc.ptr(D_PTR_RESULT);
  expect.result = result.to_be(8ull * s);
  expect.result_may_write = true;
  if (mem.has_error(expect.result_addr, 8ull * s, false)) expect.status = ST_BUS_ERROR;
  if (opcode == OP_MODEXP || opcode == OP_MODMUL) expect.products = schedule_products(desc);
  return expect;
}
