// The RSA structure routines are deprecated in OpenSSL 3 but remain the plain
// way to run a raw private operation from given key parts.
#define OPENSSL_SUPPRESS_DEPRECATED

#include "ref_openssl.h"

#include <openssl/bn.h>
#include <openssl/rsa.h>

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
  BIGNUM* release() {
    BIGNUM* out = value;
    value = nullptr;
    return out;
  }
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

BigNum gcd(const BigNum& a, const BigNum& b) {
  Bn x(a), y(b), r;
  Ctx ctx;
  if (!BN_gcd(r.value, x.value, y.value, ctx.value)) throw std::runtime_error("BN_gcd");
  return r.get();
}

BigNum lcm(const BigNum& a, const BigNum& b) {
  Bn x(a), y(b), g, product, r;
  Ctx ctx;
  if (!BN_gcd(g.value, x.value, y.value, ctx.value) || !BN_mul(product.value, x.value, y.value, ctx.value) ||
      !BN_div(r.value, nullptr, product.value, g.value, ctx.value))
    throw std::runtime_error("lcm");
  return r.get();
}

BigNum mod_inverse(const BigNum& a, const BigNum& m) {
  Bn x(a), n(m), r;
  Ctx ctx;
  if (!BN_mod_inverse(r.value, x.value, n.value, ctx.value)) throw std::runtime_error("BN_mod_inverse: no inverse");
  return r.get();
}

BigNum rsa_private(const BigNum& p, const BigNum& q, const BigNum& dp, const BigNum& dq, const BigNum& qinv,
                   const BigNum& n, const BigNum& e, const BigNum& c) {
  BigNum d = mod_inverse(e, lcm(BigNum::sub(p, BigNum(1)), BigNum::sub(q, BigNum(1))));
  RSA* rsa = RSA_new();
  if (!rsa) throw std::runtime_error("RSA_new");
  Bn bn_n(n), bn_e(e), bn_d(d), bn_p(p), bn_q(q), bn_dp(dp), bn_dq(dq), bn_qinv(qinv);
  int ok = RSA_set0_key(rsa, bn_n.release(), bn_e.release(), bn_d.release());
  ok = ok && RSA_set0_factors(rsa, bn_p.release(), bn_q.release());
  ok = ok && RSA_set0_crt_params(rsa, bn_dp.release(), bn_dq.release(), bn_qinv.release());
  if (!ok) {
    RSA_free(rsa);
    throw std::runtime_error("RSA key setup");
  }
  const int length = RSA_size(rsa);
  std::vector<uint8_t> in = c.to_be(size_t(length));
  std::vector<uint8_t> out(static_cast<size_t>(length));
  int written = RSA_private_decrypt(length, in.data(), out.data(), rsa, RSA_NO_PADDING);
  RSA_free(rsa);
  if (written != length) throw std::runtime_error("RSA_private_decrypt");
  return BigNum::from_be(out.data(), out.size());
}

}  // namespace ref
