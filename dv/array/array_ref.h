#ifndef OZP_ARRAY_REF_H
#define OZP_ARRAY_REF_H

#include <openssl/bn.h>

#include <cstdint>
#include <cstring>
#include <random>
#include <string>
#include <vector>

// OPENSSL WRAPPERS
inline BN_CTX* bn_ctx() {
  static BN_CTX* context = BN_CTX_new();
  return context;
}

class Num {
 public:
  Num() : bn_(BN_new()) {}
  explicit Num(uint64_t value) : Num() { BN_set_word(bn_, value); }
  Num(const Num& other) : bn_(BN_dup(other.bn_)) {}
  Num& operator=(const Num& other) {
    if (this != &other) BN_copy(bn_, other.bn_);
    return *this;
  }
  ~Num() { BN_free(bn_); }

  BIGNUM* get() const { return bn_; }

  static Num from_words(const uint64_t* words, int count) {
    Num result;
    std::vector<unsigned char> bytes(static_cast<size_t>(count) * 8);
    for (int i = 0; i < count; i++)
      for (int b = 0; b < 8; b++) bytes[i * 8 + b] = static_cast<unsigned char>(words[i] >> (8 * b));
    BN_lebin2bn(bytes.data(), static_cast<int>(bytes.size()), result.bn_);
    return result;
  }

  // Little-endian words, or an empty vector when the value needs more than count words.
  std::vector<uint64_t> words(int count) const {
    std::vector<unsigned char> bytes(static_cast<size_t>(count) * 8);
    if (BN_bn2lebinpad(bn_, bytes.data(), static_cast<int>(bytes.size())) < 0) return {};
    std::vector<uint64_t> result(count, 0);
    for (int i = 0; i < count; i++)
      for (int b = 0; b < 8; b++) result[i] |= static_cast<uint64_t>(bytes[i * 8 + b]) << (8 * b);
    return result;
  }

  int bits() const { return BN_num_bits(bn_); }
  bool is_zero() const { return BN_is_zero(bn_); }

  std::string hex() const {
    char* text = BN_bn2hex(bn_);
    std::string result(text);
    OPENSSL_free(text);
    return result;
  }

 private:
  BIGNUM* bn_;
};

inline int cmp(const Num& a, const Num& b) { return BN_cmp(a.get(), b.get()); }
inline bool operator==(const Num& a, const Num& b) { return cmp(a, b) == 0; }
inline bool operator!=(const Num& a, const Num& b) { return cmp(a, b) != 0; }
inline bool operator<(const Num& a, const Num& b) { return cmp(a, b) < 0; }

inline Num add(const Num& a, const Num& b) {
  Num r;
  BN_add(r.get(), a.get(), b.get());
  return r;
}
inline Num sub(const Num& a, const Num& b) {
  Num r;
  BN_sub(r.get(), a.get(), b.get());
  return r;
}
inline Num mul(const Num& a, const Num& b) {
  Num r;
  BN_mul(r.get(), a.get(), b.get(), bn_ctx());
  return r;
}
inline Num nmod(const Num& a, const Num& m) {
  Num r;
  BN_nnmod(r.get(), a.get(), m.get(), bn_ctx());
  return r;
}
inline Num mod_mul(const Num& a, const Num& b, const Num& m) {
  Num r;
  BN_mod_mul(r.get(), a.get(), b.get(), m.get(), bn_ctx());
  return r;
}
inline Num mod_exp(const Num& a, const Num& e, const Num& m) {
  Num r;
  BN_mod_exp(r.get(), a.get(), e.get(), m.get(), bn_ctx());
  return r;
}
inline Num pow2(int bits) {
  Num r;
  BN_set_bit(r.get(), bits);
  return r;
}

// SEEDS
inline uint64_t seed_of(const std::string& name) {
  uint64_t hash = 1469598103934665603ull;
  for (unsigned char c : name) {
    hash ^= c;
    hash *= 1099511628211ull;
  }
  return hash;
}

using Rng = std::mt19937_64;

inline Num random_num(Rng& rng, int words) {
  std::vector<uint64_t> w(words);
  for (auto& x : w) x = rng();
  return Num::from_words(w.data(), words);
}

// Uniform enough below a bound for test data: reduce a value one word wider.
inline Num random_below(Rng& rng, const Num& bound) {
  int words = (bound.bits() + 63) / 64 + 1;
  return nmod(random_num(rng, words), bound);
}

// MODULUS
struct Modulus {
  int len = 0;  // Montgomery length L, modulus of len - 1 words
  Num n;
  Num two_n;
  Num r_inv;  // R^-1 mod N with R = 2^(64 L)
  Num r_mod_n;
  Num r2;  // R^2 mod N
  uint64_t nprime = 0;
};

enum class ModulusKind { kRandom, kFullTop, kTopOne, kAllOnes };

inline Modulus make_modulus(Rng& rng, int len, ModulusKind kind) {
  int words = len - 1;
  std::vector<uint64_t> w(words);
  for (auto& x : w) x = rng();
  switch (kind) {
    case ModulusKind::kRandom:
      if (w[words - 1] == 0) w[words - 1] = 1;
      break;
    case ModulusKind::kFullTop:
      w[words - 1] |= 1ull << 63;
      break;
    case ModulusKind::kTopOne:
      w[words - 1] = 1;
      break;
    case ModulusKind::kAllOnes:
      for (auto& x : w) x = ~0ull;
      break;
  }
  w[0] |= 1;
  if (words == 1 && w[0] < 3) w[0] = 3;

  Modulus m;
  m.len = len;
  m.n = Num::from_words(w.data(), words);
  m.two_n = add(m.n, m.n);
  Num r = pow2(64 * len);
  m.r_mod_n = nmod(r, m.n);
  BN_mod_inverse(m.r_inv.get(), m.r_mod_n.get(), m.n.get(), bn_ctx());
  m.r2 = mod_mul(m.r_mod_n, m.r_mod_n, m.n);

  // n' = -N^-1 mod 2^64 by Newton iteration on the low word
  uint64_t n0 = w[0];
  uint64_t inverse = n0;
  for (int i = 0; i < 6; i++) inverse *= 2 - n0 * inverse;
  m.nprime = 0 - inverse;
  return m;
}

// Montgomery product as the array defines it, reduced fully for comparison.
inline Num mont_expect(const Modulus& m, const Num& a, const Num& b) {
  return mod_mul(mod_mul(a, b, m.n), m.r_inv, m.n);
}

// Word-level CIOS, written independently of OpenSSL to cross-check the reference.
inline std::vector<uint64_t> cios(const Modulus& m, const std::vector<uint64_t>& a,
                                  const std::vector<uint64_t>& b) {
  int len = m.len;
  std::vector<uint64_t> n = m.n.words(len);
  std::vector<uint64_t> t(len + 2, 0);
  for (int i = 0; i < len; i++) {
    unsigned __int128 carry = 0;
    for (int j = 0; j < len; j++) {
      unsigned __int128 sum = static_cast<unsigned __int128>(a[i]) * b[j] + t[j] + carry;
      t[j] = static_cast<uint64_t>(sum);
      carry = sum >> 64;
    }
    unsigned __int128 top = static_cast<unsigned __int128>(t[len]) + carry;
    t[len] = static_cast<uint64_t>(top);
    t[len + 1] = static_cast<uint64_t>(top >> 64);
    uint64_t q = t[0] * m.nprime;
    carry = (static_cast<unsigned __int128>(q) * n[0] + t[0]) >> 64;
    for (int j = 1; j < len; j++) {
      unsigned __int128 sum = static_cast<unsigned __int128>(q) * n[j] + t[j] + carry;
      t[j - 1] = static_cast<uint64_t>(sum);
      carry = sum >> 64;
    }
    top = static_cast<unsigned __int128>(t[len]) + carry;
    t[len - 1] = static_cast<uint64_t>(top);
    t[len] = t[len + 1] + static_cast<uint64_t>(top >> 64);
  }
  t.resize(len + 1);
  return t;
}

#endif
