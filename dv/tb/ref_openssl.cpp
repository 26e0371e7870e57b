#include "ref_openssl.h"

#include <openssl/bn.h>

#include <stdexcept>
#include <vector>

namespace {

struct Bn {
  BIGNUM* value;
  explicit Bn(const BigNum& number) {
    size_t length = (number.bit_length() + 7) / 8;
    std::vector<uint8_t> bytes = number.to_be(length);
    value = BN_bin2bn(bytes.data(), int(length), nullptr);
    if (!value) throw std::runtime_error("BN_bin2bn");
  }
  Bn() : value(BN_new()) {}
  ~Bn() { BN_free(value); }
  BigNum get() const {
    std::vector<uint8_t> bytes(BN_num_bytes(value));
    BN_bn2bin(value, bytes.data());
    return BigNum::from_be(bytes.data(), bytes.size());
  }
};

struct Ctx {
  BN_CTX* value = BN_CTX_new();
  ~Ctx() { BN_CTX_free(value); }
};

}  // namespace

namespace ref {

BigNum mod_exp(const BigNum& base, const BigNum& exponent, const BigNum& m) {
  Bn a(base), e(exponent), n(m), r;
  Ctx ctx;
  if (!BN_mod_exp(r.value, a.value, e.value, n.value, ctx.value))
    throw std::runtime_error("BN_mod_exp");
  return r.get();
}

BigNum mod_mul(const BigNum& a, const BigNum& b, const BigNum& m) {
  Bn x(a), y(b), n(m), r;
  Ctx ctx;
  if (!BN_mod_mul(r.value, x.value, y.value, n.value, ctx.value))
    throw std::runtime_error("BN_mod_mul");
  return r.get();
}

BigNum mod(const BigNum& a, const BigNum& m) {
  Bn x(a), n(m), r;
  Ctx ctx;
  if (!BN_mod(r.value, x.value, n.value, ctx.value)) throw std::runtime_error("BN_mod");
  return r.get();
}

bool is_prime(const BigNum& candidate) {
  Bn p(candidate);
  Ctx ctx;
  return BN_check_prime(p.value, ctx.value, nullptr) == 1;
}

}  // namespace ref
