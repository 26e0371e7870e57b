#include "keys.h"

#include <stdexcept>

#include "ref_openssl.h"

BigNum find_prime(std::mt19937_64& rng, unsigned bits, const std::function<bool(const BigNum&)>& accept) {
  if (bits < 3) throw std::runtime_error("prime of fewer than 3 bits");
  for (;;) {
    BigNum candidate = BigNum::random_bits(bits, rng);
    if (!candidate.bit(bits - 1)) candidate = BigNum::add(candidate, BigNum::power_of_two(bits - 1));
    if (!candidate.is_odd()) candidate = BigNum::add(candidate, BigNum(1));

    // walk up by two until the candidate leaves the bit length, then redraw
    for (unsigned step = 0; step < 20000 && candidate.bit_length() == bits; step++) {
      if (ref::is_prime(candidate) && accept(candidate)) return candidate;
      candidate = BigNum::add(candidate, BigNum(2));
    }
  }
}

CrtKey make_crt_key(std::mt19937_64& rng, const KeyRequest& request) {
  CrtKey key;
  const unsigned p_words = (request.p_bits + 63) / 64;
  const BigNum ones = BigNum::sub(BigNum::power_of_two(64 * p_words), BigNum(1));
  if (request.form == KeyForm::ONES && (request.q_bits + 63) / 64 != p_words)
    throw std::runtime_error("all-ones CRT exponents need halves of equal words");

  // p - 1 and q - 1 must be prime to the exponent that gets inverted
  const BigNum inverted = request.form == KeyForm::ONES ? ones : request.e;
  auto accept = [&](const BigNum& prime) {
    if (request.form == KeyForm::ONE) return true;
    return ref::gcd(inverted, BigNum::sub(prime, BigNum(1))) == BigNum(1);
  };
  BigNum first = find_prime(rng, request.p_bits, accept);
  BigNum second;
  do {
    second = find_prime(rng, request.q_bits, accept);
  } while (second == first);
  bool first_is_p = (first < second) != request.p_above_q;
  key.p = first_is_p ? first : second;
  key.q = first_is_p ? second : first;
  key.n = BigNum::mul(key.p, key.q);
  key.qinv = ref::mod_inverse(key.q, key.p);

  const BigNum p1 = BigNum::sub(key.p, BigNum(1)), q1 = BigNum::sub(key.q, BigNum(1));
  const BigNum lambda = ref::lcm(p1, q1);
  switch (request.form) {
    case KeyForm::ONE:
      key.e = key.dp = key.dq = BigNum(1);
      break;
    case KeyForm::ONES:
      key.dp = key.dq = ones;
      key.e = ref::mod_inverse(ones, lambda);
      break;
    case KeyForm::STANDARD: {
      key.e = request.e;
      BigNum d = ref::mod_inverse(request.e, lambda);
      key.dp = BigNum::mod(d, p1);
      key.dq = BigNum::mod(d, q1);
      break;
    }
  }
  return key;
}
