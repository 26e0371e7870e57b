#ifndef OZP_ARRAY_CHAIN_H
#define OZP_ARRAY_CHAIN_H

#include <cstdint>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "array_ref.h"

// COMMAND FIELDS
constexpr int kCmdWidth = 52;
constexpr int kAddrWidth = 14;
constexpr int kBankWords = 2048;
constexpr int kStoreWords = 1 << kAddrWidth;
constexpr int kRegionNprime = 0x420;
constexpr int kRegionMod = 0x480;

enum ASource { kAStore = 0, kAKeep = 1, kAResult = 2, kAOne = 3 };
enum BSource { kBStage = 0, kBPrev = 1, kBOne = 2 };

inline int store_addr(int ctx, int bank, int word) { return (ctx << 12) | (bank << 11) | word; }

inline uint64_t start_cmd(int ctx, int mod_addr, int np_addr, int len) {
  return 0ull | (static_cast<uint64_t>(ctx) << 1) | (static_cast<uint64_t>(mod_addr) << 3) |
         (static_cast<uint64_t>(np_addr) << 17) | (static_cast<uint64_t>(len) << 31);
}

// A model value: the integer itself when exact, else only its residue mod N is known.
struct Value {
  Num v;
  bool exact = true;
};

struct Region {
  int addr = 0;  // store address of word 0
  int words = 0;
  Value value;
  int writer = -1;  // product that writes it, -1 for data placed before the chain
  bool below_two_n = true;
};

struct Product {
  int a_src = kAStore;
  int b_src = kBStage;
  int a_addr = 0;
  int b_addr = 0;
  bool dst_en = false;
  int dst_addr = 0;
  bool plain = false;
  bool last = false;
  bool fence = false;
  Value a;
  Value b;
  Value result;
  int a_region = -1;
  int b_region = -1;

  // monitor state
  std::vector<uint64_t> got;
  std::vector<char> written;
  int written_count = 0;
  bool checked = false;
  bool over_range = false;  // result 2N or more, from operands outside the contract

  int dst_words(int len) const { return plain ? 2 * len : len; }

  uint64_t cmd() const {
    return 1ull | (static_cast<uint64_t>(a_src) << 1) | (static_cast<uint64_t>(b_src) << 3) |
           (static_cast<uint64_t>(a_addr) << 5) | (static_cast<uint64_t>(b_addr) << 19) |
           (static_cast<uint64_t>(dst_addr) << 33) | (static_cast<uint64_t>(dst_en) << 47) |
           (static_cast<uint64_t>(plain) << 48) | (static_cast<uint64_t>(last) << 49) |
           (static_cast<uint64_t>(fence) << 50);
  }

  // Bit 51 makes the parity of a product command even
  uint64_t checked_cmd() const { return cmd() | (static_cast<uint64_t>(__builtin_parityll(cmd())) << 51); }
};

struct Chain {
  std::string label;
  int ctx = 0;
  int bank = 0;
  std::shared_ptr<Modulus> mod;
  std::vector<Product> products;
  std::vector<Region> regions;
  std::vector<std::pair<int, uint64_t>> preload;  // store image before the chain
  bool has_final = false;
  int range_expected = 0;  // products whose result is 2N or more
  int range_seen = 0;
  bool fault = false;  // a fault is injected, so results go unchecked and detections are expected
  int det_seen = 0;
  int det_first_code = 0;
  Num final_expect;  // independent result the last product must equal mod N

  // run state
  bool started = false;
  bool done = false;
  bool flushed = false;
  bool aborted = false;
  int accepted = 0;
  uint64_t start_cycle = 0;
  uint64_t done_cycle = 0;
  uint64_t free_cycle = 0;

  int len() const { return mod->len; }
  int mod_word = kRegionMod;
  int np_word = kRegionNprime;

  int mod_addr() const { return store_addr(ctx, bank, mod_word); }
  int np_addr() const { return store_addr(ctx, bank, np_word); }
  uint64_t work() const {
    return static_cast<uint64_t>(products.size()) * static_cast<uint64_t>(len()) * len();
  }
};

// Half of a bank, for two chains in one bank. The modulus and n' then sit at its start.
enum class BankPart { kWhole, kLow, kHigh };

// Builds one chain and its model values in command order.
class ChainBuilder {
 public:
  ChainBuilder(Rng& rng, std::shared_ptr<Modulus> mod, int ctx, int bank, const std::string& label,
               BankPart part = BankPart::kWhole)
      : rng_(rng) {
    chain_ = std::make_shared<Chain>();
    chain_->label = label;
    chain_->ctx = ctx;
    chain_->bank = bank;
    chain_->mod = std::move(mod);
    int len = chain_->len();
    if (part != BankPart::kWhole) {
      word_lo_ = part == BankPart::kLow ? 0 : kBankWords / 2;
      word_hi_ = word_lo_ + kBankWords / 2;
      chain_->mod_word = word_lo_;
      chain_->np_word = word_lo_ + len;
      fixed_lo_ = word_lo_;
      fixed_hi_ = word_lo_ + len + 1;
    }
    next_word_ = word_lo_ + static_cast<int>(rng_() % 8);

    // garbage everywhere in the part, so early or stray reads give wrong data
    for (int word = word_lo_; word < word_hi_; word++) preload(word, rng_());
    std::vector<uint64_t> n = chain_->mod->n.words(len);
    for (int i = 0; i < len; i++) preload(chain_->mod_word + i, n[i]);
    preload(chain_->np_word, chain_->mod->nprime);
  }

  Rng& rng() { return rng_; }
  Chain& chain() { return *chain_; }
  const Modulus& mod() const { return *chain_->mod; }
  int len() const { return chain_->len(); }
  int size() const { return static_cast<int>(chain_->products.size()); }

  // Place a value in the bank before the chain runs.
  int add_data(const Num& value) {
    int words = len();
    int word = alloc(words);
    if (word < 0) return -1;
    std::vector<uint64_t> w = value.words(words);
    for (int i = 0; i < words; i++) preload(word + i, w[i]);
    Region region;
    region.addr = store_addr(chain_->ctx, chain_->bank, word);
    region.words = words;
    region.value.v = value;
    region.value.exact = true;
    region.below_two_n = value < mod().two_n;
    chain_->regions.push_back(region);
    return static_cast<int>(chain_->regions.size()) - 1;
  }

  int add_random_data() {
    switch (rng_() % 10) {
      case 0:
        return add_data(Num(0));
      case 1:
        return add_data(Num(1));
      case 2:
        return add_data(sub(mod().n, Num(1)));
      case 3:
        return add_data(sub(mod().two_n, Num(1)));
      case 4:
        return add_data(mod().n);
      default:
        return add_data(random_below(rng_, mod().two_n));
    }
  }

  // Adds a product. a_region and b_region are used for STORE and STAGE sources. Returns its
  // index, or -1 when the sources are not allowed here.
  int add_product(int a_src, int a_region, int b_src, int b_region, bool dst_en, bool plain,
                  bool extra_fence) {
    std::vector<Product>& products = chain_->products;
    const Product* previous = products.empty() ? nullptr : &products.back();
    Product p;
    p.a_src = a_src;
    p.b_src = b_src;
    p.plain = plain;
    p.a_addr = garbage_addr();
    p.b_addr = garbage_addr();
    p.dst_addr = garbage_addr();
    int index = size();

    // A operand
    switch (a_src) {
      case kAStore:
        if (!source_ok(a_region, plain)) return -1;
        p.a = chain_->regions[a_region].value;
        p.a_addr = chain_->regions[a_region].addr;
        p.a_region = a_region;
        break;
      case kAKeep:
        if (previous == nullptr) return -1;
        p.a = previous->a;
        break;
      case kAResult:
        if (previous == nullptr || previous->plain) return -1;
        p.a = previous->result;
        break;
      default:
        p.a.v = Num(1);
        p.a.exact = true;
        break;
    }

    // B operand
    switch (b_src) {
      case kBStage:
        if (!source_ok(b_region, plain)) return -1;
        p.b = chain_->regions[b_region].value;
        p.b_addr = chain_->regions[b_region].addr;
        p.b_region = b_region;
        break;
      case kBPrev:
        if (previous == nullptr || previous->plain) return -1;
        p.b = previous->result;
        break;
      default:
        p.b.v = Num(1);
        p.b.exact = true;
        break;
    }
    if (plain && !(p.a.exact && p.b.exact)) return -1;

    // fence when a stage reads what this chain wrote after the last fence
    p.fence = extra_fence;
    for (int region : {p.a_region, p.b_region}) {
      if (region >= 0 && chain_->regions[region].writer >= last_fence_) p.fence = true;
    }

    if (plain) {
      p.result.v = mul(p.a.v, p.b.v);
      p.result.exact = true;
    } else {
      p.result.v = mont_expect(mod(), p.a.v, p.b.v);
      p.result.exact = false;
      if (p.a.exact && p.b.exact) {
        std::vector<uint64_t> a = p.a.v.words(len());
        std::vector<uint64_t> b = p.b.v.words(len());
        if (!a.empty() && !b.empty()) {
          std::vector<uint64_t> t = cios(mod(), a, b);
          p.over_range = !(Num::from_words(t.data(), len() + 1) < mod().two_n);
        }
      }
      if (p.over_range) chain_->range_expected++;
    }

    if (dst_en) {
      int words = p.dst_words(len());
      int word = alloc(words);
      if (word >= 0) {
        p.dst_en = true;
        p.dst_addr = store_addr(chain_->ctx, chain_->bank, word);
        if (!plain) {
          Region region;
          region.addr = p.dst_addr;
          region.words = words;
          region.value = p.result;
          region.writer = index;
          chain_->regions.push_back(region);
        }
      }
    }

    if (p.fence) last_fence_ = index;
    products.push_back(p);
    return index;
  }

  // Montgomery products may then take exact operands of any size, to reach the range check.
  void allow_wide() { allow_wide_ = true; }

  int last_region() const { return static_cast<int>(chain_->regions.size()) - 1; }

  std::shared_ptr<Chain> finish() {
    Product& last = chain_->products.back();
    last.last = true;
    return chain_;
  }

  bool has_room(int words) const { return room(words) >= 0; }

 private:
  void preload(int word, uint64_t value) {
    chain_->preload.emplace_back(store_addr(chain_->ctx, chain_->bank, word), value);
  }

  bool source_ok(int region, bool plain) const {
    if (region < 0 || region >= static_cast<int>(chain_->regions.size())) return false;
    const Region& r = chain_->regions[region];
    if (plain) return r.value.exact;
    return r.below_two_n || (allow_wide_ && r.value.exact);
  }

  // Any address of the store. The array must not touch it.
  int garbage_addr() { return static_cast<int>(rng_() % kStoreWords); }

  // Free words avoid n' and the modulus, which sit inside the bank at their fixed offsets.
  int room(int words) const {
    int word = next_word_;
    int fixed_end = fixed_hi_ < 0 ? kRegionMod + len() : fixed_hi_;
    if (word < fixed_end && word + words > fixed_lo_) word = fixed_end;
    if (word + words > word_hi_) return -1;
    return word;
  }

  int alloc(int words) {
    int word = room(words);
    if (word < 0) return -1;
    next_word_ = word + words + static_cast<int>(rng_() % 3);
    return word;
  }

  Rng& rng_;
  std::shared_ptr<Chain> chain_;
  int next_word_ = 0;
  int word_lo_ = 0;
  int word_hi_ = kBankWords;
  int fixed_lo_ = kRegionNprime;  // words holding n' and the modulus
  int fixed_hi_ = -1;
  int last_fence_ = 0;
  bool allow_wide_ = false;
};

#endif
