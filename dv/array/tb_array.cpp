#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <initializer_list>
#include <memory>
#include <string>
#include <vector>

#include "array_bench.h"
#include "array_chain.h"
#include "Vozp_mont_array__Dpi.h"
#include "array_ref.h"
#include "check_cases.h"
#include "verilated.h"

// PARAMETER DROP, DRIVEN FROM THE BOUND INJECTOR
namespace {
int drop_target = -1;  // element * slots + slot, -1 for none
bool drop_fired = false;
}  // namespace

extern "C" int ozp_array_drop_target() { return drop_target; }

extern "C" void ozp_array_drop_done() {
  drop_target = -1;
  drop_fired = true;
}

// IDLE ELEMENT-CYCLES BY CAUSE, FROM THE BOUND PROBE
namespace {
constexpr int kIdleCauses = 11;
const char* const kIdleCauseNames[kIdleCauses] = {
    "",           "result_exit", "chain_shift", "gap_hold",   "entry_wait", "prev_result",
    "written",    "row0_params", "ring_short",  "no_chain",   "fifo_path"};
constexpr uint64_t kIdleLag = 3;  // the probe reports a cycle three cycles after it
struct IdleEvent {
  uint64_t cycle;
  int cause;
  int count;
};
const Bench* idle_bench = nullptr;  // set while a busy run is logged
std::vector<IdleEvent> idle_log;
}  // namespace

extern "C" void ozp_array_idle(int cause, int count) {
  if (idle_bench != nullptr && cause > 0 && cause < kIdleCauses)
    idle_log.push_back({idle_bench->cycle() - kIdleLag, cause, count});
}

// LAST PRODUCT WRITTEN, FROM THE BOUND PROBE
namespace {
Bench* written_bench = nullptr;  // set while a case aims at that cycle
}  // namespace

extern "C" void ozp_array_last_written(int slot) {
  if (written_bench != nullptr) written_bench->note_last_written(slot);
}

namespace {

// CHAIN RECIPES
std::shared_ptr<Modulus> new_modulus(Rng& rng, int len) {
  ModulusKind kinds[] = {ModulusKind::kRandom, ModulusKind::kRandom, ModulusKind::kFullTop,
                         ModulusKind::kTopOne, ModulusKind::kAllOnes};
  return std::make_shared<Modulus>(make_modulus(rng, len, kinds[rng() % 5]));
}

// Random sources, plain products, destinations and extra fences.
std::shared_ptr<Chain> random_chain(Rng& rng, std::shared_ptr<Modulus> mod, int ctx, int bank,
                                    int products, const std::string& label,
                                    BankPart part = BankPart::kWhole, int dst_percent = 50) {
  ChainBuilder builder(rng, mod, ctx, bank, label, part);
  int data_count = std::min(6, std::max(2, (part == BankPart::kWhole ? 700 : 300) / mod->len));
  std::vector<int> data;
  for (int i = 0; i < data_count; i++) data.push_back(builder.add_random_data());
  // full-width operands for plain products only
  int wide = builder.add_data(random_num(rng, mod->len));

  int target = products;
  int attempts = 0;
  while (builder.size() < target && attempts < 50 * target) {
    attempts++;
    bool plain = rng() % 8 == 0;
    int a_src = static_cast<int>(rng() % 4);
    int b_src = static_cast<int>(rng() % 3);
    auto pick = [&]() {
      int choice = static_cast<int>(rng() % (builder.chain().regions.size() + 1));
      if (choice == static_cast<int>(builder.chain().regions.size())) return data[rng() % data.size()];
      return choice;
    };
    int a_region = a_src == kAStore ? pick() : -1;
    int b_region = b_src == kBStage ? pick() : -1;
    if (plain && rng() % 2) a_region = a_src == kAStore ? wide : a_region;
    bool last = builder.size() == target - 1;
    bool dst = last || static_cast<int>(rng() % 100) < dst_percent;
    if (last && !builder.has_room(plain ? 2 * mod->len : mod->len)) dst = false;
    bool fence = rng() % 10 == 0;
    builder.add_product(a_src, a_region, b_src, b_region, dst, plain, fence);
  }
  return builder.finish();
}

// Squarings of one value: the first from both stages, then RESULT and PREV.
std::shared_ptr<Chain> squaring_chain(Rng& rng, std::shared_ptr<Modulus> mod, int ctx, int bank,
                                      int products, const std::string& label) {
  ChainBuilder builder(rng, mod, ctx, bank, label);
  Num x = random_below(rng, mod->n);
  int region = builder.add_data(x);
  for (int i = 0; i < products; i++) {
    bool last = i == products - 1;
    if (i == 0)
      builder.add_product(kAStore, region, kBStage, region, last, false, false);
    else
      builder.add_product(kAResult, -1, kBPrev, -1, last, false, false);
  }
  std::shared_ptr<Chain> chain = builder.finish();
  // x^(2^P) R^(1 - 2^P) mod N
  Num value = x;
  for (int i = 0; i < products; i++) value = mont_expect(*mod, value, value);
  chain->has_final = true;
  chain->final_expect = value;
  return chain;
}

// The MODEXP program: optional R^2 squarings, table, windows and conversion.
std::shared_ptr<Chain> modexp_chain(Rng& rng, std::shared_ptr<Modulus> mod, int ctx, int bank,
                                    int window, int exp_bits, bool compute_r2,
                                    const std::string& label) {
  ChainBuilder builder(rng, mod, ctx, bank, label);
  const int len = mod->len;
  Num base = random_below(rng, mod->n);
  if (rng() % 6 == 0) base = sub(mod->n, Num(1));
  Num exponent = random_num(rng, (exp_bits + 63) / 64);
  BN_mask_bits(exponent.get(), exp_bits);
  BN_set_bit(exponent.get(), exp_bits - 1);
  int base_region = builder.add_data(base);

  int r2_region;
  if (compute_r2) {
    // R 2^t mod N with L = t 2^v, then 6 + v squarings reach R^2
    int t = len;
    int v = 0;
    while (t % 2 == 0) {
      t /= 2;
      v++;
    }
    Num start = nmod(pow2(64 * len + t), mod->n);
    int tmp0 = builder.add_data(start);
    int squarings = 6 + v;
    for (int i = 0; i < squarings; i++) {
      if (i == 0)
        builder.add_product(kAStore, tmp0, kBStage, tmp0, squarings == 1, false, false);
      else
        builder.add_product(kAResult, -1, kBPrev, -1, i == squarings - 1, false, false);
    }
    r2_region = builder.last_region();
  } else {
    r2_region = builder.add_data(mod->r2);
  }

  // table
  int entries = 1 << window;
  std::vector<int> table(entries, -1);
  builder.add_product(kAStore, r2_region, kBStage, base_region, true, false, false);
  table[1] = builder.last_region();
  builder.add_product(kAKeep, -1, kBOne, -1, true, false, false);
  table[0] = builder.last_region();
  if (entries > 2) {
    builder.add_product(kAStore, table[1], kBStage, table[1], true, false, false);
    table[2] = builder.last_region();
    for (int i = 3; i < entries; i++) {
      builder.add_product(kAKeep, -1, kBPrev, -1, true, false, false);
      table[i] = builder.last_region();
    }
  }
  // KEEP after T2 keeps T1 from the A stage of T2
  // windows, top first
  int windows = (exp_bits + window - 1) / window;
  auto window_at = [&](int j) {
    int value = 0;
    for (int b = window - 1; b >= 0; b--) {
      int bit = j * window + b;
      value = (value << 1) | (bit < exp_bits ? BN_is_bit_set(exponent.get(), bit) : 0);
    }
    return value;
  };
  int top = window_at(windows - 1);
  if (windows == 1) {
    builder.add_product(kAOne, -1, kBStage, table[top], true, false, false);
  } else {
    bool first = true;
    for (int j = windows - 2; j >= 0; j--) {
      for (int k = 0; k < window; k++) {
        if (first)
          builder.add_product(kAStore, table[top], kBStage, table[top], false, false, false);
        else
          builder.add_product(kAResult, -1, kBPrev, -1, false, false, false);
        first = false;
      }
      builder.add_product(kAStore, table[window_at(j)], kBPrev, -1, false, false, false);
    }
    builder.add_product(kAOne, -1, kBPrev, -1, true, false, false);
  }
  std::shared_ptr<Chain> chain = builder.finish();
  chain->has_final = true;
  chain->final_expect = mod_exp(base, exponent, mod->n);
  return chain;
}

// TESTS
// Names that --case accepts, as each case reports them, besides check_cases::case_names()
const char* const kCaseNames[] = {
    "single_products", "keep_sources", "range_check", "lengths", "both_slots", "modexp",
    "flush_mid_chain", "flush_alone", "flush_edges", "reset_mid_traffic", "row_rate",
    "busy_interleaved_17", "busy_interleaved_33", "measure", "checkers_fire",
    "lost_row_parameters", "flush_last_written"};

struct Suite {
  VerilatedContext* context;
  std::string seed;
  int passed = 0;
  int failed = 0;
  std::vector<std::string> failed_names;
  std::vector<std::string> cases;  // empty for the whole suite

  // A test runs when any name it reports is selected
  bool wanted(std::initializer_list<const char*> names) const {
    if (cases.empty()) return true;
    for (const char* name : names)
      if (std::find(cases.begin(), cases.end(), name) != cases.end()) return true;
    return false;
  }
};

uint64_t chain_budget(const std::vector<std::shared_ptr<Chain>>& chains) {
  uint64_t budget = 20000;
  for (const auto& c : chains) {
    uint64_t len = c->len();
    budget += c->products.size() * (len * (len + 73) + 4 * len) * (8 / std::min(8, kNumPe)) + 4000;
  }
  return budget;
}

void report(Suite& suite, Bench& bench, const std::string& name) {
  if (bench.failures() == 0) {
    suite.passed++;
    printf("PASS %s (cycle %llu)\n", name.c_str(), static_cast<unsigned long long>(bench.cycle()));
  } else {
    suite.failed++;
    suite.failed_names.push_back(name);
    printf("FAIL %s (%d errors)\n", name.c_str(), bench.failures());
  }
  fflush(stdout);
  bench.clear_failures();
}

// One product per chain from both stages, no backpressure: the simplest case at each length.
void test_single(Suite& suite, Bench& bench, const std::vector<int>& lengths) {
  Rng& rng = bench.rng();
  bench.set_backpressure(0);
  bench.slot(0).gap_percent = 0;
  bench.slot(1).gap_percent = 0;
  for (int len : lengths) {
    for (bool plain : {false, true}) {
      ChainBuilder builder(rng, new_modulus(rng, len), 0, 0,
                           std::string(plain ? "plain" : "mont") + std::to_string(len));
      int a = builder.add_data(random_below(rng, builder.mod().two_n));
      int b = builder.add_data(random_below(rng, builder.mod().two_n));
      builder.add_product(kAStore, a, kBStage, b, true, plain, false);
      auto chain = builder.finish();
      bench.enqueue(0, chain);
      bench.run(chain_budget({chain}));
    }
  }
  report(suite, bench, "single_products");
}

// Operands above 2N give results of 2N or more, which the range check must report once each.
void test_range(Suite& suite, Bench& bench, const std::vector<int>& lengths) {
  Rng& rng = bench.rng();
  bench.set_backpressure(10);
  std::vector<std::shared_ptr<Chain>> all;
  for (int len : lengths) {
    auto mod = std::make_shared<Modulus>(make_modulus(rng, len, ModulusKind::kTopOne));
    ChainBuilder builder(rng, mod, 2, 1, "range" + std::to_string(len));
    builder.allow_wide();
    // a small top word keeps T below R, the result is still far above 2N
    std::vector<uint64_t> words(len);
    for (auto& w : words) w = rng();
    words[len - 1] = 0x100 | (words[len - 1] & 0xff);
    int wide = builder.add_data(Num::from_words(words.data(), len));
    int x = builder.add_data(random_below(rng, mod->two_n));
    int y = builder.add_data(random_below(rng, mod->two_n));
    builder.add_product(kAStore, x, kBStage, y, true, false, false);
    builder.add_product(kAStore, wide, kBStage, wide, true, false, false);
    builder.add_product(kAStore, y, kBStage, x, true, false, false);
    auto chain = builder.finish();
    all.push_back(chain);
    bench.enqueue(1, chain);
  }
  bench.run(chain_budget(all));
  for (const auto& chain : all) {
    if (chain->range_expected == 0) bench.fail("chain %s reaches no result of 2N", chain->label.c_str());
    if (chain->range_seen != chain->range_expected)
      bench.fail("chain %s: %d range detections for %d results of 2N or more",
                 chain->label.c_str(), chain->range_seen, chain->range_expected);
  }
  report(suite, bench, "range_check");
}

// KEEP repeats the previous product's A operand, whatever its source was.
void test_keep(Suite& suite, Bench& bench, int len) {
  Rng& rng = bench.rng();
  bench.set_backpressure(0);
  for (int first : {kAStore, kAResult, kAOne, kAKeep}) {
    const char* names[] = {"store", "keep", "result", "one"};
    ChainBuilder builder(rng, new_modulus(rng, len), 1, 0,
                         std::string("keep_after_") + names[first]);
    int x = builder.add_data(random_below(rng, builder.mod().two_n));
    int y = builder.add_data(random_below(rng, builder.mod().two_n));
    int z = builder.add_data(random_below(rng, builder.mod().two_n));
    builder.add_product(kAStore, x, kBStage, y, true, false, false);
    if (first == kAKeep) builder.add_product(kAStore, z, kBStage, x, true, false, false);
    builder.add_product(first == kAKeep ? kAKeep : first, y, kBStage, z, true, false, false);
    builder.add_product(kAKeep, -1, kBStage, x, true, false, false);
    auto chain = builder.finish();
    bench.enqueue(0, chain);
    bench.run(chain_budget({chain}));
  }
  report(suite, bench, "keep_sources");
}

// Products at every length with every source, one slot at a time, with backpressure.
void test_lengths(Suite& suite, Bench& bench, const std::vector<int>& lengths, int products) {
  Rng& rng = bench.rng();
  bench.set_backpressure(30);
  bench.slot(0).gap_percent = 20;
  bench.slot(1).gap_percent = 20;
  std::vector<std::shared_ptr<Chain>> all;
  for (size_t i = 0; i < lengths.size(); i++) {
    int s = static_cast<int>(i % 2);
    // most results written, so that nearly every product is compared directly
    auto chain = random_chain(rng, new_modulus(rng, lengths[i]), static_cast<int>(rng() % 4), s,
                              products, "len" + std::to_string(lengths[i]), BankPart::kWhole, 90);
    all.push_back(chain);
    bench.enqueue(s, chain);
  }
  bench.run(chain_budget(all));
  report(suite, bench, "lengths");
}

// Both slots at once, chains of different lengths, in different banks or sharing one bank.
void test_both_slots(Suite& suite, Bench& bench, int rounds, int max_len) {
  Rng& rng = bench.rng();
  bench.set_backpressure(25);
  std::vector<std::shared_ptr<Chain>> all;
  for (int r = 0; r < rounds; r++) {
    // Slots drift apart by whole chains, so every slot keeps its own bank or bank half.
    int ctx0 = static_cast<int>(rng() % 3);
    int ctx1 = rng() % 2 ? ctx0 : static_cast<int>((ctx0 + 1 + rng() % 2) % 3);
    int len0 = 2 + static_cast<int>(rng() % (max_len - 1));
    int len1 = 2 + static_cast<int>(rng() % (max_len - 1));
    int bank0 = 0, bank1 = 1;
    BankPart part0 = BankPart::kWhole, part1 = BankPart::kWhole;
    // With two elements the slots drift apart more, so more rounds share a bank
    bool shared = r % 3 == 2 || (kNumPe < 8 && r % 3 == 0);
    if (shared) {
      // one bank for both, so the store grants the two slots in turn
      ctx0 = ctx1 = 3;
      bank0 = bank1 = 0;
      part0 = BankPart::kLow;
      part1 = BankPart::kHigh;
    }
    auto c0 = random_chain(rng, new_modulus(rng, len0), ctx0, bank0,
                           3 + static_cast<int>(rng() % 10), "pair" + std::to_string(r) + "a", part0);
    auto c1 = random_chain(rng, new_modulus(rng, len1), ctx1, bank1,
                           3 + static_cast<int>(rng() % 10), "pair" + std::to_string(r) + "b", part1);
    all.push_back(c0);
    all.push_back(c1);
    bench.enqueue(0, c0);
    bench.enqueue(1, c1);
  }
  bench.slot(0).gap_percent = 10;
  bench.slot(1).gap_percent = 0;
  bench.slot(0).early_start = true;
  uint64_t conflicts = bench.bank_conflicts();
  bench.run(chain_budget(all));
  bench.slot(0).early_start = false;
  if (bench.bank_conflicts() == conflicts) bench.fail("the slots never met on one bank");
  report(suite, bench, "both_slots");
}

// MODEXP programs against BN_mod_exp, CRT-like pairs on both banks of one context.
void test_modexp(Suite& suite, Bench& bench, const std::vector<std::pair<int, int>>& cases,
                 int exp_bits) {
  Rng& rng = bench.rng();
  bench.set_backpressure(15);
  bench.slot(0).gap_percent = 0;
  bench.slot(1).gap_percent = 0;
  std::vector<std::shared_ptr<Chain>> all;
  for (size_t i = 0; i < cases.size(); i++) {
    int len = cases[i].first;
    int window = cases[i].second;
    int ctx = static_cast<int>(rng() % 4);
    for (int s = 0; s < 2; s++) {
      auto chain = modexp_chain(rng, new_modulus(rng, len), ctx, s, window, exp_bits, s == 1,
                                "modexp_L" + std::to_string(len) + "_w" + std::to_string(window) +
                                    (s ? "_r2" : ""));
      all.push_back(chain);
      bench.enqueue(s, chain);
    }
  }
  bench.run(chain_budget(all));
  report(suite, bench, "modexp");
}

// Flush mid-chain on one slot while the other runs on, then reuse the flushed slot.
void test_flush(Suite& suite, Bench& bench, int len0, int len1) {
  Rng& rng = bench.rng();
  bench.set_backpressure(20);
  std::vector<std::shared_ptr<Chain>> all;
  auto victim = random_chain(rng, new_modulus(rng, len0), 1, 0, 16, "flushed");
  auto runner = squaring_chain(rng, new_modulus(rng, len1), 2, 1, 24, "runner");
  auto after = random_chain(rng, new_modulus(rng, len0), 1, 0, 6, "after_flush");
  all = {victim, runner, after};
  bench.slot(0).flush.armed = true;
  bench.slot(0).flush.after_product = 5;
  bench.slot(0).flush.delay = len0 * 6;
  bench.enqueue(0, victim);
  bench.enqueue(0, after);
  bench.enqueue(1, runner);
  bench.run(chain_budget(all));
  if (!victim->flushed) bench.fail("flush plan did not fire");
  if (victim->done) bench.fail("flushed chain gave chain_done");
  if (!runner->done || !after->done) bench.fail("chains after or beside the flush did not finish");
  report(suite, bench, "flush_mid_chain");

  // alone, so busy_count must stop within 4 L + 2 NUM_PE + 16 cycles
  auto lone = squaring_chain(rng, new_modulus(rng, len1), 3, 1, 12, "lone_flushed");
  auto again = squaring_chain(rng, new_modulus(rng, len1), 3, 1, 3, "lone_after");
  bench.slot(1).flush.armed = true;
  bench.slot(1).flush.after_product = 6;
  bench.slot(1).flush.delay = len1 * 3;
  bench.slot(1).flush.check_busy = true;
  bench.enqueue(1, lone);
  bench.enqueue(1, again);
  bench.run(chain_budget({lone, again}));
  if (!lone->flushed || lone->done || !again->done) bench.fail("lone flush sequence incomplete");
  for (int s = 0; s < 2; s++)
    for (uint64_t latency : bench.slot(s).flush_latency)
      printf("  slot %d flush to slot_free: %llu cycles\n", s,
             static_cast<unsigned long long>(latency));
  bench.slot(0).flush_latency.clear();
  bench.slot(1).flush_latency.clear();
  report(suite, bench, "flush_alone");
}

// Flush during the modulus load, and flush once every command is taken but before chain_done.
void test_flush_edges(Suite& suite, Bench& bench, int len) {
  Rng& rng = bench.rng();
  bench.set_backpressure(20);
  struct Edge {
    const char* name;
    int after_product;
    int delay;
  };
  const int products = 6;
  for (const Edge& edge : {Edge{"flush_in_load", 0, 3}, Edge{"flush_in_last", products, len}}) {
    auto victim = squaring_chain(rng, new_modulus(rng, len), 2, 0, products, edge.name);
    auto next = random_chain(rng, new_modulus(rng, len), 2, 0, 5, "after_edge");
    bench.slot(0).flush.armed = true;
    bench.slot(0).flush.after_product = edge.after_product;
    bench.slot(0).flush.delay = edge.delay;
    bench.enqueue(0, victim);
    bench.enqueue(0, next);
    bench.run(chain_budget({victim, next}));
    if (!victim->flushed || victim->done || !next->done)
      bench.fail("%s: flushed %d, chain_done %d, next chain done %d", edge.name, victim->flushed,
                 victim->done, next->done);
  }
  bench.slot(0).flush_latency.clear();
  report(suite, bench, "flush_edges");
}

// A flush in the cycle in which the last product counts as written ends the chain without
// chain_done, on either slot, whether that product writes its result or not. The same chain run
// first without the flush must give chain_done in the next cycle, which checks the probe's aim.
// The other slot runs a chain meanwhile, and the flushed slot then runs one more.
void test_flush_written(Suite& suite, Bench& bench, int len) {
  Rng& rng = bench.rng();
  bench.set_backpressure(20);
  written_bench = &bench;
  for (int s = 0; s < kNumSlot; s++) {
    for (bool dst : {true, false}) {
      std::string label = std::string(dst ? "written_dst" : "written_skip") + std::to_string(s);
      auto make = [&](const std::string& name) {
        ChainBuilder builder(rng, new_modulus(rng, len), s, s, name);
        int x = builder.add_data(random_below(rng, builder.mod().n));
        builder.add_product(kAStore, x, kBStage, x, true, false, false);
        builder.add_product(kAResult, -1, kBPrev, -1, false, false, false);
        builder.add_product(kAResult, -1, kBPrev, -1, dst, false, false);
        return builder.finish();
      };

      // without the flush
      auto control = make(label + "_control");
      bench.enqueue(s, control);
      bench.run(chain_budget({control}));
      uint64_t written = bench.last_written_cycle(s);
      if (!control->done || written < control->start_cycle)
        bench.fail("%s: control chain done %d, last product written at cycle %llu", label.c_str(),
                   control->done, static_cast<unsigned long long>(written));
      else if (control->done_cycle != written + 1)
        bench.fail("%s: chain_done %lld cycles after the last product counted as written, not 1",
                   label.c_str(),
                   static_cast<long long>(control->done_cycle) - static_cast<long long>(written));

      // flushed in that cycle
      auto victim = make(label);
      auto next = make(label + "_after");
      auto other = squaring_chain(rng, new_modulus(rng, len), 2 + s, 1 - s, 6, label + "_other");
      bench.slot(s).flush.armed = true;
      bench.slot(s).flush.at_last_written = true;
      bench.enqueue(s, victim);
      bench.enqueue(s, next);
      bench.enqueue(1 - s, other);
      bench.run(chain_budget({victim, next, other}));
      const Product& last = victim->products.back();
      if (!victim->flushed || victim->done)
        bench.fail("%s: flushed %d, chain_done %d", label.c_str(), victim->flushed, victim->done);
      else if (victim->accepted != static_cast<int>(victim->products.size()) ||
               (dst && last.written_count != len))
        bench.fail("%s: flushed with %d products accepted and %d result words written",
                   label.c_str(), victim->accepted, last.written_count);
      if (!next->done || !other->done)
        bench.fail("%s: next chain done %d, other slot's chain done %d", label.c_str(), next->done,
                   other->done);
      bench.slot(s).flush = FlushPlan();
    }
  }
  written_bench = nullptr;
  bench.slot(0).flush_latency.clear();
  bench.slot(1).flush_latency.clear();
  report(suite, bench, "flush_last_written");
}

// Reset in mid-traffic, then START in the first cycle after reset.
void test_reset(Suite& suite, Bench& bench, int len) {
  Rng& rng = bench.rng();
  bench.set_backpressure(20);
  auto c0 = squaring_chain(rng, new_modulus(rng, len), 0, 0, 20, "cut0");
  auto c1 = random_chain(rng, new_modulus(rng, len + 3), 0, 1, 20, "cut1");
  bench.enqueue(0, c0);
  bench.enqueue(1, c1);
  bench.idle_cycles(len * 20);
  bench.reset(3);
  auto n0 = squaring_chain(rng, new_modulus(rng, len), 2, 0, 4, "post_reset0");
  auto n1 = random_chain(rng, new_modulus(rng, len + 1), 3, 1, 4, "post_reset1");
  bench.enqueue(0, n0);
  bench.enqueue(1, n1);
  if (bench.busy() != 0) bench.fail("busy_count %llu after reset", (unsigned long long)bench.busy());
  bench.run(chain_budget({n0, n1}));
  if (!n0->done || !n1->done) bench.fail("chains after reset did not finish");
  report(suite, bench, "reset_mid_traffic");
}

// One row of the first product loses its parameter push at its element, which must end in a
// detection. The row's A word is zero in one case, so that a row taken as live with a zero A
// word would give the right product and no detection. The slot is flushed after the detection
// and must run a clean chain afterwards.
void test_lost_parameters(Suite& suite, Bench& bench) {
  Rng& rng = bench.rng();
  bench.set_backpressure(0);
  bench.slot(0).gap_percent = 0;
  const int len = kNumPe >= 8 ? 9 : 5;
  const int row = kNumPe >= 8 ? 3 : 1;  // the row's first visit to its element
  for (bool zero_word : {true, false}) {
    std::string label = zero_word ? "lost_row_zero_a" : "lost_row";
    ChainBuilder builder(rng, new_modulus(rng, len), 1, 0, label);
    std::vector<uint64_t> a_words = random_below(rng, builder.mod().two_n).words(len);
    if (zero_word) a_words[row] = 0;
    int x = builder.add_data(Num::from_words(a_words.data(), len));
    int y = builder.add_data(random_below(rng, builder.mod().two_n));
    builder.add_product(kAStore, x, kBStage, y, true, false, false);
    builder.add_product(kAResult, -1, kBStage, y, true, false, false);
    auto chain = builder.finish();
    chain->fault = true;

    drop_fired = false;
    drop_target = row * kNumSlot;
    bench.enqueue(0, chain);
    uint64_t limit = bench.cycle() + chain_budget({chain});
    while (!bench.idle() && chain->det_seen == 0 && bench.cycle() < limit) bench.idle_cycles(1);
    if (chain->det_seen > 0 && !chain->done) {
      bench.slot(0).flush.armed = true;
      bench.slot(0).flush.after_product = 0;
      bench.slot(0).flush.delay = 0;
    }
    bench.run(chain_budget({chain}));
    bench.slot(0).flush = FlushPlan();
    drop_target = -1;
    if (!drop_fired) bench.fail("%s: no parameter push reached element %d", label.c_str(), row);
    if (chain->det_seen == 0)
      bench.fail("%s: row %d ran without its parameters and no detection was raised",
                 label.c_str(), row);
    else
      printf("  %s: detection code %d after %d products accepted\n", label.c_str(),
             chain->det_first_code, chain->accepted);

    auto next = random_chain(rng, new_modulus(rng, len), 1, 0, 4, label + "_after");
    bench.enqueue(0, next);
    bench.run(chain_budget({next}));
    if (!next->done) bench.fail("%s: the chain after the detection did not finish", label.c_str());
  }
  report(suite, bench, "lost_row_parameters");
}

// MEASUREMENTS
uint64_t time_alone(Bench& bench, int len, int products, int slot) {
  Rng& rng = bench.rng();
  auto chain = squaring_chain(rng, new_modulus(rng, len), slot, slot, products, "timed");
  bench.enqueue(slot, chain);
  bench.run(chain_budget({chain}));
  return chain->done_cycle - chain->start_cycle;
}

double period_alone(Bench& bench, int len, int p1, int p2) {
  uint64_t t1 = time_alone(bench, len, p1, 0);
  uint64_t t2 = time_alone(bench, len, p2, 0);
  return static_cast<double>(t2 - t1) / (p2 - p1);
}

void test_measure(Suite& suite, Bench& bench) {
  bench.set_backpressure(0);
  bench.slot(0).gap_percent = 0;
  bench.slot(1).gap_percent = 0;
  Rng& rng = bench.rng();

  // A chain alone advances one row every max(D, L / 8) cycles at eight elements, so the period
  // of a product there is L max(4, L / 8), and a product boundary may add at most four cycles
  // for the first row's operands. The slope over two short lengths separates D from the
  // fixed part per product.
  int small = kNumPe >= 8 ? 9 : 3;
  int large = kNumPe >= 8 ? 17 : 7;
  double p_small = period_alone(bench, small, 4, 16);
  double p_large = period_alone(bench, large, 4, 16);
  double slope = (p_large - p_small) / (large - small);
  printf("  MEASURE row-to-row skew D from a chain alone: period/L %.2f at L=%d, %.2f at L=%d\n",
         p_small / small, small, p_large / large, large);
  printf("  MEASURE period slope %.2f cycles per row, fixed part %.2f cycles per product\n",
         slope, p_large - slope * large);
  if (kNumPe == 8 && slope > kSkewBudget + 0.01)
    bench.fail("row-to-row skew %.2f cycles, above D = %d", slope, kSkewBudget);
  for (int len : {17, 33, 65}) {
    int p2 = len >= 65 ? 6 : 10;
    double period = period_alone(bench, len, 2, p2);
    double ideal = len * std::max(static_cast<double>(kSkewBudget), static_cast<double>(len) / kNumPe);
    double bound = ideal + kBoundaryBudget;
    printf("  MEASURE L=%d alone: %.1f cycles per product, L max(4, L/%d) = %.1f, bubble %.1f\n",
           len, period, kNumPe, ideal, period - ideal);
    if (kNumPe == 8 && period > bound)
      bench.fail("L=%d chain alone takes %.1f cycles per product, above %.1f", len, period, bound);
  }
  report(suite, bench, "row_rate");

  // Busy fraction. A product is 2 L^2 word multiplies and an element does 2 per busy cycle, so the
  // work is L^2 element cycles per product. The steady-state fraction is taken from two runs of
  // the same chains that differ only in their product count, which leaves out the modulus load,
  // the first fill and the last write as the product-phase budget does.
  printf("  MEASURE busy fraction = delta busy_count / (NUM_PE x cycles) from first START to last "
         "chain_done; steady fraction = the same between two runs of %d and %d products per chain\n",
         kBusyShort, kBusyLong);
  struct BusyRun {
    uint64_t cycles = 0;
    uint64_t busy = 0;
    uint64_t work = 0;
    uint64_t idle[kIdleCauses] = {};
  };
  auto busy_once = [&](const char* name, const std::vector<std::pair<int, int>>& chains) {
    std::vector<std::shared_ptr<Chain>> all;
    for (size_t s = 0; s < chains.size(); s++) {
      auto chain = squaring_chain(rng, new_modulus(rng, chains[s].first), static_cast<int>(s),
                                  static_cast<int>(s), chains[s].second, name);
      all.push_back(chain);
      bench.enqueue(static_cast<int>(s), chain);
    }
    uint64_t busy0 = bench.busy();
    idle_log.clear();
    idle_bench = &bench;
    bench.run(chain_budget(all));
    idle_bench = nullptr;
    BusyRun run;
    uint64_t first = ~0ull, last = 0;
    for (auto& c : all) {
      if (!c->done) bench.fail("%s: chain L=%d did not finish", name, c->len());
      first = std::min(first, c->start_cycle);
      last = std::max(last, c->done_cycle);
      run.work += c->work();
    }
    run.cycles = last - first + 1;
    run.busy = bench.busy() - busy0;
    uint64_t idle_sum = 0;
    for (const IdleEvent& event : idle_log) {
      if (event.cycle < first || event.cycle > last) continue;
      run.idle[event.cause] += event.count;
      idle_sum += event.count;
    }

    // busy_count lags the elements by two cycles, so the sorted holes may differ from its idle
    // cycles at the two ends of the run only
    int64_t idle_busy = static_cast<int64_t>(kNumPe * run.cycles) - static_cast<int64_t>(run.busy);
    if (std::llabs(idle_busy - static_cast<int64_t>(idle_sum)) > 4 * kNumPe)
      bench.fail("%s: %llu idle element-cycles sorted by cause, %lld by busy_count", name,
                 static_cast<unsigned long long>(idle_sum), static_cast<long long>(idle_busy));
    if (run.busy < run.work)
      bench.fail("%s: busy_count rose by %llu, below the %llu element cycles of work", name,
                 static_cast<unsigned long long>(run.busy),
                 static_cast<unsigned long long>(run.work));
    return run;
  };
  auto busy_run = [&](const char* name, std::vector<int> lengths) -> double {
    std::vector<std::pair<int, int>> short_chains, long_chains;
    for (int len : lengths) {
      short_chains.push_back({len, kBusyShort});
      long_chains.push_back({len, kBusyLong});
    }
    BusyRun one = busy_once(name, short_chains);
    BusyRun two = busy_once(name, long_chains);
    double whole = static_cast<double>(two.busy) / (static_cast<double>(kNumPe) * two.cycles);
    double steady = 0.0;
    if (two.cycles > one.cycles)
      steady = static_cast<double>(two.busy - one.busy) /
               (static_cast<double>(kNumPe) * static_cast<double>(two.cycles - one.cycles));
    else
      bench.fail("%s: the longer run took no more cycles than the shorter", name);
    printf("  MEASURE busy %s: steady fraction %.4f, whole-run fraction %.4f over %llu cycles\n",
           name, steady, whole, static_cast<unsigned long long>(two.cycles));

    // Idle element-cycles from first START to last chain_done, per product of every chain
    double per_steady = static_cast<double>(kBusyLong - kBusyShort) * lengths.size();
    double per_whole = static_cast<double>(kBusyLong) * lengths.size();
    printf("  MEASURE idle element-cycles %s by cause, steady per product / whole run per product:",
           name);
    for (int c = 1; c < kIdleCauses; c++) {
      if (two.idle[c] == 0 && one.idle[c] == 0) continue;
      double steady_c = (static_cast<double>(two.idle[c]) - static_cast<double>(one.idle[c])) /
                        per_steady;
      printf(" %s %.2f/%.2f", kIdleCauseNames[c], steady_c, two.idle[c] / per_whole);
    }
    printf("\n");
    return steady;
  };

  // Two chains fill the elements once 8 D <= L0 + L1. The CRT budgets need the interleaved halves
  // at 96.5 % (17 words) and 99.3 % (33 words).
  double busy17 = busy_run("two interleaved L=17 chains", {17, 17});
  if (kNumPe == 8 && busy17 < kBusyTarget17)
    bench.fail("two interleaved L=17 chains keep the elements %.4f busy, below %.3f", busy17,
               kBusyTarget17);
  report(suite, bench, "busy_interleaved_17");

  double busy33 = busy_run("two interleaved L=33 chains", {33, 33});
  if (kNumPe == 8 && busy33 < kBusyTarget33)
    bench.fail("two interleaved L=33 chains keep the elements %.4f busy, below %.3f", busy33,
               kBusyTarget33);
  report(suite, bench, "busy_interleaved_33");

  busy_run("L=33 chain beside L=17 chain", {33, 17});
  busy_run("one L=17 chain", {17});
  busy_run("one L=33 chain", {33});
  busy_run("one L=65 chain", {65});
  report(suite, bench, "measure");
}

// The bench breaks the store-port and command rules once each, and the checkers must report it.
void test_checkers(Suite& suite, Bench& bench) {
  Rng& rng = bench.rng();
  bench.set_backpressure(0);
  printf("  errors up to the next PASS or FAIL line are provoked by the bench\n");
  int before = bench.assertion_errors();
  bench.answer_late_after(12);
  auto late = squaring_chain(rng, new_modulus(rng, 9), 0, 0, 12, "late_read");
  bench.enqueue(0, late);
  bench.run(20000);
  bool late_seen = bench.assertion_errors() > before;
  bench.reset(4);

  before = bench.assertion_errors();
  auto held = squaring_chain(rng, new_modulus(rng, 9), 0, 0, 40, "withdrawn");
  bench.enqueue(0, held);
  bench.idle_cycles(200);
  bench.withdraw_command_once();
  bench.run(20000);
  bool withdraw_seen = bench.assertion_errors() > before;
  bench.reset(4);

  bench.clear_failures();
  if (!late_seen) bench.fail("a read answered 4 cycles late was not reported");
  if (!withdraw_seen) bench.fail("a command withdrawn before cmd_ready was not reported");
  report(suite, bench, "checkers_fire");
}

void run_suite(Suite& suite, Rng& rng, bool full, bool measure_only) {
  Bench bench(suite.context, rng);
  bench.reset(5);
  bench.idle_cycles(300);
  if (bench.slot_free() != 3u) bench.fail("slot_free %u, 300 cycles after reset", bench.slot_free());
  report(suite, bench, "reset");
  if (measure_only) {
    test_measure(suite, bench);
    return;
  }

  if (suite.wanted({"single_products"})) test_single(suite, bench, {2, 3, 9, 17, 65});
  if (suite.wanted({"keep_sources"})) test_keep(suite, bench, 5);
  if (suite.wanted({"range_check"})) test_range(suite, bench, {2, 5, 17, 65});
  bool flush = suite.wanted({"flush_mid_chain", "flush_alone"});
  if (kNumPe >= 8) {
    std::vector<int> every;
    for (int len = 2; len <= 65; len++) every.push_back(len);
    if (suite.wanted({"lengths"})) test_lengths(suite, bench, every, full ? 24 : 10);
    if (suite.wanted({"both_slots"})) test_both_slots(suite, bench, full ? 60 : 20, 65);
    if (suite.wanted({"modexp"}))
      test_modexp(suite, bench, {{17, 5}, {33, 4}, {65, 3}, {2, 1}, {9, 2}, {16, 3}},
                  full ? 256 : 48);
    if (flush) {
      test_flush(suite, bench, 17, 33);
      test_flush(suite, bench, 65, 2);
    }
    if (suite.wanted({"flush_edges"})) test_flush_edges(suite, bench, 33);
    if (suite.wanted({"reset_mid_traffic"})) test_reset(suite, bench, 9);
  } else {
    if (suite.wanted({"lengths"}))
      test_lengths(suite, bench, {2, 3, 4, 5, 7, 8, 9, 16, 17, 18, 31, 33, 47, 64, 65},
                   full ? 12 : 6);
    if (suite.wanted({"both_slots"})) test_both_slots(suite, bench, full ? 24 : 8, 33);
    if (suite.wanted({"modexp"}))
      test_modexp(suite, bench, {{5, 3}, {17, 4}, {33, 2}, {2, 1}}, full ? 64 : 20);
    if (flush) test_flush(suite, bench, 9, 17);
    if (suite.wanted({"flush_edges"})) test_flush_edges(suite, bench, 17);
    if (suite.wanted({"reset_mid_traffic"})) test_reset(suite, bench, 5);
  }
  check_cases::run_all(
      bench, [&](const char* name) { report(suite, bench, name); },
      [&](const char* name) { return suite.wanted({name}); });
  if (suite.wanted({"row_rate", "busy_interleaved_17", "busy_interleaved_33", "measure"}))
    test_measure(suite, bench);
  if (suite.wanted({"checkers_fire"})) test_checkers(suite, bench);
  if (suite.wanted({"lost_row_parameters"})) test_lost_parameters(suite, bench);
  if (suite.wanted({"flush_last_written"})) test_flush_written(suite, bench, kNumPe >= 8 ? 17 : 9);
  // the source coverage needs the whole suite
  if (!suite.cases.empty()) return;
  printf("  products checked: %llu\n", static_cast<unsigned long long>(bench.checked_products_));

  // every A and B source, fenced and plain products
  printf("  products accepted by source (rows A STORE KEEP RESULT ONE, columns B STAGE PREV ONE):\n");
  bool missing = false;
  for (int a = 0; a < 4; a++) {
    printf("   ");
    for (int b = 0; b < 3; b++) {
      printf(" %6llu", static_cast<unsigned long long>(bench.source_count(a, b)));
      if (bench.source_count(a, b) == 0) missing = true;
    }
    printf("\n");
  }
  printf("  fenced %llu, plain %llu, same-bank stalls %llu\n",
         static_cast<unsigned long long>(bench.fenced()),
         static_cast<unsigned long long>(bench.plain()),
         static_cast<unsigned long long>(bench.bank_conflicts()));
  if (missing || bench.fenced() == 0 || bench.plain() == 0) {
    printf("FAIL coverage (a source pair, fence or plain product never ran)\n");
    suite.failed++;
    suite.failed_names.push_back("coverage");
  } else {
    printf("PASS coverage\n");
    suite.passed++;
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1000000);

  Suite suite;
  std::string seed = "heron";
  bool full = true;
  bool self_test = false;
  bool measure_only = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--seed" && i + 1 < argc) seed = argv[++i];
    if (arg == "--quick") full = false;
    if (arg == "--self-test") self_test = true;
    if (arg == "--measure-only") measure_only = true;
    if (arg == "--case" && i + 1 < argc) {
      std::string list = argv[++i];
      size_t begin = 0;
      while (begin <= list.size()) {
        size_t end = list.find(',', begin);
        if (end == std::string::npos) end = list.size();
        suite.cases.push_back(list.substr(begin, end - begin));
        begin = end + 1;
      }
    }
  }

  suite.context = context.get();
  suite.seed = seed;
  printf("ozp_mont_array NUM_PE=%d seed %s\n", kNumPe, seed.c_str());
  for (const auto& name : suite.cases) {
    bool known = false;
    for (const char* case_name : kCaseNames) known = known || name == case_name;
    for (const auto& case_name : check_cases::case_names()) known = known || name == case_name;
    if (!known) {
      printf("FAIL case %s (no such case)\n", name.c_str());
      suite.failed++;
      suite.failed_names.push_back(name);
    }
  }

  // reference against an independent CIOS
  {
    Rng rng(seed_of(seed + "/reference"));
    int bad = 0;
    for (int len : {2, 3, 9, 17, 33, 65}) {
      for (int i = 0; i < 20; i++) {
        Modulus mod = make_modulus(rng, len, static_cast<ModulusKind>(i % 4));
        Num a = random_below(rng, mod.two_n);
        Num b = random_below(rng, mod.two_n);
        std::vector<uint64_t> t = cios(mod, a.words(len), b.words(len));
        Num got = Num::from_words(t.data(), len + 1);
        if (!(got < mod.two_n) || nmod(got, mod.n) != mont_expect(mod, a, b)) bad++;
      }
    }
    printf("%s reference (CIOS against OpenSSL, 120 products)\n", bad ? "FAIL" : "PASS");
    if (bad)
      suite.failed++;
    else
      suite.passed++;
  }

  if (!self_test) {
    Rng rng(seed_of(seed));
    run_suite(suite, rng, full, measure_only);
  }

  for (const auto& name : suite.failed_names) printf("failed: %s\n", name.c_str());
  printf("%d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed == 0 ? 0 : 1;
}
