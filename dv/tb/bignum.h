#pragma once

#include <cstddef>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

// Unsigned big integer, little-endian 64-bit words, no leading zero words.
class BigNum {
 public:
  BigNum() = default;
  explicit BigNum(uint64_t value);

  static BigNum from_be(const uint8_t* bytes, size_t length);
  static BigNum from_words(const std::vector<uint64_t>& words);
  static BigNum power_of_two(unsigned exponent);
  static BigNum random_bits(unsigned bits, std::mt19937_64& rng);
  static BigNum random_below(const BigNum& limit, std::mt19937_64& rng);

  std::vector<uint8_t> to_be(size_t length) const;
  std::string to_hex() const;

  bool is_zero() const { return words_.empty(); }
  bool is_odd() const { return !words_.empty() && (words_[0] & 1); }
  unsigned bit_length() const;
  bool bit(unsigned index) const;
  size_t word_count() const { return words_.size(); }
  uint64_t word(size_t index) const { return index < words_.size() ? words_[index] : 0; }
  BigNum low_bits(unsigned bits) const;

  static int compare(const BigNum& a, const BigNum& b);
  static BigNum add(const BigNum& a, const BigNum& b);
  static BigNum sub(const BigNum& a, const BigNum& b);  // a >= b
  static BigNum mul(const BigNum& a, const BigNum& b);
  static BigNum shift_left(const BigNum& a, unsigned bits);
  static void divmod(const BigNum& a, const BigNum& b, BigNum* quotient,
                     BigNum* remainder);
  static BigNum mod(const BigNum& a, const BigNum& m);
  static BigNum mod_mul(const BigNum& a, const BigNum& b, const BigNum& m);
  static BigNum mod_exp(const BigNum& base, const BigNum& exponent,
                        const BigNum& m);

  bool operator==(const BigNum& other) const { return words_ == other.words_; }
  bool operator!=(const BigNum& other) const { return words_ != other.words_; }
  bool operator<(const BigNum& other) const { return compare(*this, other) < 0; }

 private:
  void trim();
  std::vector<uint64_t> words_;
};
