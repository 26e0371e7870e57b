#pragma once

#include "bignum.h"

// Independent results from OpenSSL BN.
namespace ref {
BigNum mod_exp(const BigNum& base, const BigNum& exponent, const BigNum& m);
BigNum mod_mul(const BigNum& a, const BigNum& b, const BigNum& m);
BigNum mod(const BigNum& a, const BigNum& m);
bool is_prime(const BigNum& candidate);
}  // namespace ref
