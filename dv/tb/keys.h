#pragma once

#include <functional>
#include <random>

#include "bignum.h"

// RSA-CRT key material for the tests. Primes are searched from candidates
// drawn from the caller's generator, so a named seed always gives the same key.
struct CrtKey {
  BigNum p, q, n, e, dp, dq, qinv;
};

enum class KeyForm {
  STANDARD,  // e as given, d = e^-1 mod lcm(p - 1, q - 1)
  ONE,       // e = d = dp = dq = 1
  ONES,      // dp and dq all ones at the prime length, e to match
};

struct KeyRequest {
  unsigned p_bits = 1024;
  unsigned q_bits = 1024;
  BigNum e = BigNum(65537);
  KeyForm form = KeyForm::STANDARD;
  bool p_above_q = false;  // p > q, else p < q
};

CrtKey make_crt_key(std::mt19937_64& rng, const KeyRequest& request);

// First prime of exactly `bits` bits at or above a random candidate that
// passes the extra condition.
BigNum find_prime(std::mt19937_64& rng, unsigned bits, const std::function<bool(const BigNum&)>& accept);
