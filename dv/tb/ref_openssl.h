#pragma once

#include "bignum.h"

// Independent results from OpenSSL BN.
namespace ref {
BigNum mod_exp(const BigNum& base, const BigNum& exponent, const BigNum& m);
BigNum mod_mul(const BigNum& a, const BigNum& b, const BigNum& m);
BigNum mod(const BigNum& a, const BigNum& m);
bool is_prime(const BigNum& candidate);
BigNum gcd(const BigNum& a, const BigNum& b);
BigNum lcm(const BigNum& a, const BigNum& b);
BigNum mod_inverse(const BigNum& a, const BigNum& m);  // throws when none exists

// RSA private operation c^d mod N through RSA_private_decrypt without padding,
// with d = e^-1 mod lcm(p - 1, q - 1) and the CRT values of the key.
BigNum rsa_private(const BigNum& p, const BigNum& q, const BigNum& dp, const BigNum& dq, const BigNum& qinv,
                   const BigNum& n, const BigNum& e, const BigNum& c);
}  // namespace ref
