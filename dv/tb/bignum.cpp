#include "bignum.h"

#include <cassert>
#include <cstdio>
#include <stdexcept>

typedef unsigned __int128 u128;
typedef __int128 s128;

BigNum::BigNum(uint64_t value) {
  if (value) words_.push_back(value);
}

void BigNum::trim() {
  while (!words_.empty() && words_.back() == 0) words_.pop_back();
}

BigNum BigNum::from_be(const uint8_t* bytes, size_t length) {
  BigNum result;
  result.words_.assign((length + 7) / 8, 0);
  for (size_t i = 0; i < length; i++) {
    size_t position = length - 1 - i;  // byte significance
    result.words_[position / 8] |= uint64_t(bytes[i]) << (8 * (position % 8));
  }
  result.trim();
  return result;
}

BigNum BigNum::from_words(const std::vector<uint64_t>& words) {
  BigNum result;
  result.words_ = words;
  result.trim();
  return result;
}

BigNum BigNum::power_of_two(unsigned exponent) {
  BigNum result;
  result.words_.assign(exponent / 64 + 1, 0);
  result.words_[exponent / 64] = uint64_t(1) << (exponent % 64);
  return result;
}

BigNum BigNum::random_bits(unsigned bits, std::mt19937_64& rng) {
  BigNum result;
  result.words_.assign((bits + 63) / 64, 0);
  for (auto& w : result.words_) w = rng();
  if (bits % 64) result.words_.back() &= (uint64_t(1) << (bits % 64)) - 1;
  result.trim();
  return result;
}

BigNum BigNum::random_below(const BigNum& limit, std::mt19937_64& rng) {
  if (limit.is_zero()) throw std::runtime_error("random_below zero");
  unsigned bits = limit.bit_length();
  for (;;) {
    BigNum candidate = random_bits(bits, rng);
    if (compare(candidate, limit) < 0) return candidate;
  }
}

std::vector<uint8_t> BigNum::to_be(size_t length) const {
  if ((bit_length() + 7) / 8 > length) throw std::runtime_error("to_be overflow");
  std::vector<uint8_t> bytes(length, 0);
  for (size_t position = 0; position < length; position++) {
    uint64_t w = word(position / 8);
    bytes[length - 1 - position] = uint8_t(w >> (8 * (position % 8)));
  }
  return bytes;
}

std::string BigNum::to_hex() const {
  if (words_.empty()) return "0";
  std::string text;
  char buffer[20];
  snprintf(buffer, sizeof buffer, "%llx", (unsigned long long)words_.back());
  text = buffer;
  for (size_t i = words_.size() - 1; i-- > 0;) {
    snprintf(buffer, sizeof buffer, "%016llx", (unsigned long long)words_[i]);
    text += buffer;
  }
  return text;
}

unsigned BigNum::bit_length() const {
  if (words_.empty()) return 0;
  return unsigned(64 * (words_.size() - 1) + 64 - __builtin_clzll(words_.back()));
}

bool BigNum::bit(unsigned index) const { return (word(index / 64) >> (index % 64)) & 1; }

BigNum BigNum::low_bits(unsigned bits) const {
  BigNum result;
  for (size_t i = 0; i < words_.size() && 64 * i < bits; i++) {
    uint64_t w = words_[i];
    if (64 * (i + 1) > bits) w &= (uint64_t(1) << (bits - 64 * i)) - 1;
    result.words_.push_back(w);
  }
  result.trim();
  return result;
}

int BigNum::compare(const BigNum& a, const BigNum& b) {
  if (a.words_.size() != b.words_.size()) return a.words_.size() < b.words_.size() ? -1 : 1;
  for (size_t i = a.words_.size(); i-- > 0;) {
    if (a.words_[i] != b.words_[i]) return a.words_[i] < b.words_[i] ? -1 : 1;
  }
  return 0;
}

BigNum BigNum::add(const BigNum& a, const BigNum& b) {
  BigNum result;
  size_t n = std::max(a.words_.size(), b.words_.size());
  result.words_.assign(n + 1, 0);
  u128 carry = 0;
  for (size_t i = 0; i < n; i++) {
    u128 sum = u128(a.word(i)) + b.word(i) + carry;
    result.words_[i] = uint64_t(sum);
    carry = sum >> 64;
  }
  result.words_[n] = uint64_t(carry);
  result.trim();
  return result;
}

BigNum BigNum::sub(const BigNum& a, const BigNum& b) {
  if (compare(a, b) < 0) throw std::runtime_error("sub underflow");
  BigNum result;
  result.words_.assign(a.words_.size(), 0);
  uint64_t borrow = 0;
  for (size_t i = 0; i < a.words_.size(); i++) {
    u128 subtrahend = u128(b.word(i)) + borrow;
    u128 minuend = a.words_[i];
    borrow = minuend < subtrahend;
    result.words_[i] = uint64_t(minuend - subtrahend);
  }
  result.trim();
  return result;
}

BigNum BigNum::mul(const BigNum& a, const BigNum& b) {
  BigNum result;
  if (a.is_zero() || b.is_zero()) return result;
  result.words_.assign(a.words_.size() + b.words_.size(), 0);
  for (size_t i = 0; i < a.words_.size(); i++) {
    u128 carry = 0;
    for (size_t j = 0; j < b.words_.size(); j++) {
      u128 t = u128(a.words_[i]) * b.words_[j] + result.words_[i + j] + carry;
      result.words_[i + j] = uint64_t(t);
      carry = t >> 64;
    }
    result.words_[i + b.words_.size()] = uint64_t(carry);
  }
  result.trim();
  return result;
}

BigNum BigNum::shift_left(const BigNum& a, unsigned bits) {
  BigNum result;
  if (a.is_zero()) return result;
  unsigned word_shift = bits / 64, bit_shift = bits % 64;
  result.words_.assign(a.words_.size() + word_shift + 1, 0);
  for (size_t i = 0; i < a.words_.size(); i++) {
    result.words_[i + word_shift] |= a.words_[i] << bit_shift;
    if (bit_shift) result.words_[i + word_shift + 1] |= a.words_[i] >> (64 - bit_shift);
  }
  result.trim();
  return result;
}

// Long division after Knuth, The Art of Computer Programming vol. 2, 4.3.1 D.
void BigNum::divmod(const BigNum& a, const BigNum& b, BigNum* quotient, BigNum* remainder) {
  if (b.is_zero()) throw std::runtime_error("divide by zero");
  BigNum q, r;
  if (compare(a, b) < 0) {
    r = a;
  } else if (b.words_.size() == 1) {
    q.words_.assign(a.words_.size(), 0);
    u128 rest = 0;
    for (size_t i = a.words_.size(); i-- > 0;) {
      u128 numerator = (rest << 64) | a.words_[i];
      q.words_[i] = uint64_t(numerator / b.words_[0]);
      rest = numerator % b.words_[0];
    }
    r = BigNum(uint64_t(rest));
  } else {
    unsigned shift = __builtin_clzll(b.words_.back());
    size_t n = b.words_.size();
    std::vector<uint64_t> v(n), u(a.words_.size() + 1, 0);
    for (size_t i = 0; i < n; i++) {
      v[i] = b.words_[i] << shift;
      if (shift && i) v[i] |= b.words_[i - 1] >> (64 - shift);
    }
    for (size_t i = 0; i < a.words_.size(); i++) {
      u[i] |= a.words_[i] << shift;
      if (shift) u[i + 1] |= a.words_[i] >> (64 - shift);
    }
    size_t m = u.size() - n;
    q.words_.assign(m, 0);
    for (size_t j = m; j-- > 0;) {
      u128 numerator = (u128(u[j + n]) << 64) | u[j + n - 1];
      u128 qhat = numerator / v[n - 1];
      u128 rhat = numerator % v[n - 1];
      while (qhat >> 64 || qhat * v[n - 2] > ((rhat << 64) | u[j + n - 2])) {
        qhat--;
        rhat += v[n - 1];
        if (rhat >> 64) break;
      }

      // multiply and subtract
      s128 k = 0, t;
      for (size_t i = 0; i < n; i++) {
        u128 p = qhat * v[i];
        t = s128(u[i + j]) - k - s128(uint64_t(p));
        u[i + j] = uint64_t(t);
        k = s128(p >> 64) - (t >> 64);
      }
      t = s128(u[j + n]) - k;
      u[j + n] = uint64_t(t);

      // add back
      if (t < 0) {
        qhat--;
        u128 carry = 0;
        for (size_t i = 0; i < n; i++) {
          u128 sum = u128(u[i + j]) + v[i] + carry;
          u[i + j] = uint64_t(sum);
          carry = sum >> 64;
        }
        u[j + n] += uint64_t(carry);
      }
      q.words_[j] = uint64_t(qhat);
    }
    r.words_.assign(n, 0);
    for (size_t i = 0; i < n; i++) {
      r.words_[i] = u[i] >> shift;
      if (shift) r.words_[i] |= u[i + 1] << (64 - shift);
    }
  }
  q.trim();
  r.trim();
  if (quotient) *quotient = q;
  if (remainder) *remainder = r;
}

BigNum BigNum::mod(const BigNum& a, const BigNum& m) {
  BigNum r;
  divmod(a, m, nullptr, &r);
  return r;
}

BigNum BigNum::mod_mul(const BigNum& a, const BigNum& b, const BigNum& m) {
  return mod(mul(a, b), m);
}

BigNum BigNum::mod_exp(const BigNum& base, const BigNum& exponent, const BigNum& m) {
  BigNum result = mod(BigNum(1), m);
  BigNum b = mod(base, m);
  for (unsigned i = exponent.bit_length(); i-- > 0;) {
    result = mod_mul(result, result, m);
    if (exponent.bit(i)) result = mod_mul(result, b, m);
  }
  return result;
}
