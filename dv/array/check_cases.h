#ifndef OZP_CHECK_CASES_H
#define OZP_CHECK_CASES_H

#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vozp_mont_array__Dpi.h"
#include "array_bench.h"
#include "array_chain.h"
#include "array_ref.h"

namespace check_cases {

constexpr int kDetResidue = 1;
constexpr int kDetLength = 3;
constexpr int kPointResultWord = 0;
constexpr int kPointHeadValid = 1;
constexpr int kPointReadPointer = 2;
constexpr int kPointHeadFlags = 3;
constexpr int kPointHeadDesc = 4;
constexpr int kPointNone = -1;

enum class Aim { kNone, kResultWord, kBeatDrop, kBeatExtra, kReadPointer, kHeadFlags, kHeadDesc, kResultRow };

struct Detection {
  int slot;
  int code;
  uint64_t cycle;
};

struct Plan {
  Aim aim = Aim::kNone;
  uint64_t not_before = 0;  // cycle of the bench from which the flip may happen
  int written_target = 0;   // result-word aim: flip under this written product of slot 0
  int bit = 0;
  bool fired = false;
  uint64_t fired_cycle = 0;
  // result-word aim
  int writes_seen = 0;
  bool busy_before = false;
  // beat-extra aim: cycles without a beat at element 0 in a row
  int quiet = 0;
  // result-row aim: the row of the slot whose result-row flag is set
  int row = 0;
  int slot = 0;
};

inline Plan& plan() {
  static Plan current;
  return current;
}

inline Bench*& bench_ptr() {
  static Bench* current = nullptr;
  return current;
}

}  // namespace check_cases

// Called at every falling edge by the bound flip module
extern "C" int ozp_check_case_poll(long long slot_state, long long wrap_state, long long* mask,
                                   int* index) {
  using namespace check_cases;
  Plan& p = plan();
  *mask = 0;
  *index = 0;
  Bench* bench = bench_ptr();
  if (p.aim == Aim::kNone || p.fired || bench == nullptr || bench->cycle() < p.not_before)
    return kPointNone;
  const uint64_t slot_bits = static_cast<uint64_t>(slot_state);
  const uint64_t wrap_bits = static_cast<uint64_t>(wrap_state);
  bool wr_busy = slot_bits & 1u;
  int wr_parity = static_cast<int>((slot_bits >> 1) & 1u);
  bool wr_plain = (slot_bits >> 2) & 1u;
  int wr_idx = static_cast<int>((slot_bits >> 8) & 0xffu);
  int wr_total = static_cast<int>((slot_bits >> 16) & 0xffu);
  bool head_valid = wrap_bits & 1u;
  bool head_first = (wrap_bits >> 1) & 1u;
  bool head_last = (wrap_bits >> 2) & 1u;
  bool cut_valid = (wrap_bits >> 4) & 1u;
  bool desc_valid = (wrap_bits >> 5) & 1u;
  int wr_ptr = static_cast<int>((wrap_bits >> 8) & 0xffu);
  int rd_ptr = static_cast<int>((wrap_bits >> 16) & 0xffu);

  int point = kPointNone;
  switch (p.aim) {
    case Aim::kResultWord: {
      // The writer has started a product and not read its last word yet
      bool start = wr_busy && !p.busy_before;
      p.busy_before = wr_busy;
      if (!start) break;
      p.writes_seen++;
      if (p.writes_seen < p.written_target || wr_plain || wr_idx != 0 || wr_total < 2) break;
      *index = (wr_parity << 7) | (wr_total - 1);
      *mask = static_cast<long long>(1ull << p.bit);
      point = kPointResultWord;
      break;
    }
    case Aim::kBeatDrop:
      if (head_valid && !head_first && !head_last && !cut_valid) point = kPointHeadValid;
      break;
    case Aim::kBeatExtra:
      // a few idle cycles at element 0, so that the beat meets no row
      p.quiet = (!head_valid && !cut_valid) ? p.quiet + 1 : 0;
      if (p.quiet >= 3) point = kPointHeadValid;
      break;
    case Aim::kReadPointer:
      if (wr_ptr != rd_ptr) {
        *mask = static_cast<long long>(1ull << p.bit);
        point = kPointReadPointer;
      }
      break;
    case Aim::kHeadFlags:
      // the head entry's slot tag, while the FIFO holds an entry
      if (wr_ptr != rd_ptr) {
        *mask = 1;
        point = kPointHeadFlags;
      }
      break;
    case Aim::kHeadDesc:
      if (desc_valid) point = kPointHeadDesc;
      break;
    default:
      break;
  }
  if (point != kPointNone) {
    p.fired = true;
    p.fired_cycle = bench->cycle();
  }
  return point;
}

// Called at every falling edge by each element that has just begun a row
extern "C" int ozp_check_case_row(int element, int row, int slot) {
  using namespace check_cases;
  (void)element;
  Plan& p = plan();
  Bench* bench = bench_ptr();
  if (p.aim != Aim::kResultRow || p.fired || bench == nullptr || bench->cycle() < p.not_before) return 0;
  if (row != p.row || slot != p.slot) return 0;
  p.fired = true;
  p.fired_cycle = bench->cycle();
  return 1;
}

namespace check_cases {

// Flushes a slot on its detection, as the sequencer does after fm_stop
inline void arm_detections(Bench& bench, std::vector<Detection>& seen) {
  bench.det_hook = [&bench, &seen](int s, int code) {
    if (!plan().fired) return false;
    seen.push_back(Detection{s, code, bench.cycle()});
    SlotState& slot = bench.slot(s);
    if (!slot.flush.armed) {
      slot.flush = FlushPlan();
      slot.flush.armed = true;
      slot.flush.after_product = 0;
      slot.flush.delay = 2;
      slot.flush.withdraw = true;
    }
    return true;
  };
  bench.wrong_results_allowed = true;
  bench.wrong_results = 0;
}

inline void disarm(Bench& bench) {
  bench.det_hook = nullptr;
  bench.wrong_results_allowed = false;
  plan() = Plan();
}

// Products that all write their results, so that every result is read back
inline std::shared_ptr<Chain> written_chain(Rng& rng, int len, int ctx, int bank, int products,
                                            const std::string& label) {
  auto mod = std::make_shared<Modulus>(make_modulus(rng, len, ModulusKind::kRandom));
  ChainBuilder builder(rng, mod, ctx, bank, label);
  int x = builder.add_data(random_below(rng, mod->n));
  int y = builder.add_data(random_below(rng, mod->n));
  builder.add_product(kAStore, x, kBStage, y, true, false, false);
  for (int i = 1; i < products; i++) {
    if (i % 3 == 2)
      builder.add_product(kAStore, x, kBStage, y, true, false, false);
    else
      builder.add_product(kAResult, -1, kBPrev, -1, true, false, false);
  }
  return builder.finish();
}

// Squarings chained on the previous result, as in an exponent's window
inline std::shared_ptr<Chain> window_chain(Rng& rng, int len, int ctx, int bank, int products,
                                           const std::string& label) {
  auto mod = std::make_shared<Modulus>(make_modulus(rng, len, ModulusKind::kRandom));
  ChainBuilder builder(rng, mod, ctx, bank, label);
  int x = builder.add_data(random_below(rng, mod->n));
  builder.add_product(kAStore, x, kBStage, x, false, false, false);
  for (int i = 1; i < products; i++) builder.add_product(kAResult, -1, kBPrev, -1, i + 1 == products, false, false);
  return builder.finish();
}

inline std::shared_ptr<Chain> clean_chain(Rng& rng, int len, int ctx, int bank,
                                          const std::string& label) {
  return written_chain(rng, len, ctx, bank, 4, label);
}

inline uint64_t budget_of(const std::vector<std::shared_ptr<Chain>>& chains, int len) {
  uint64_t budget = 30000;
  for (const auto& chain : chains)
    budget += chain->products.size() * static_cast<uint64_t>(len * (len + 73) + 4 * len) * 8;
  return budget;
}

// Runs the faulted chains, then clean chains on the same slots
inline uint64_t run_case(Bench& bench, const std::vector<std::pair<int, std::shared_ptr<Chain>>>& faulted,
                     std::vector<Detection>& seen, const char* name, int len) {
  Rng& rng = bench.rng();
  std::vector<std::shared_ptr<Chain>> all;
  for (const auto& [s, chain] : faulted) {
    bench.enqueue(s, chain);
    all.push_back(chain);
  }
  bench_ptr() = &bench;
  arm_detections(bench, seen);
  bench.run(budget_of(all, len));
  bool fired = plan().fired;
  uint64_t fired_cycle = plan().fired_cycle;
  disarm(bench);
  bench_ptr() = nullptr;
  if (!fired) {
    bench.fail("%s: the flip found no cycle to aim at", name);
    return 0;
  }
  printf("  %s: flip at cycle %llu, %zu detection(s), %d wrong result(s) written\n", name,
         static_cast<unsigned long long>(fired_cycle), seen.size(), bench.wrong_results);
  for (const auto& d : seen)
    printf("    slot %d code %d at +%lld cycles\n", d.slot, d.code,
           static_cast<long long>(d.cycle) - static_cast<long long>(fired_cycle));

  // every faulted chain either finished cleanly or was flushed after a detection
  for (const auto& [s, chain] : faulted) {
    bool detected = false;
    for (const auto& d : seen) detected = detected || d.slot == s;
    if (chain->done && bench.wrong_results > 0 && !detected)
      bench.fail("%s: slot %d chain %s finished with a wrong result and no detection", name, s,
                 chain->label.c_str());
    if (!chain->done && !chain->flushed)
      bench.fail("%s: slot %d chain %s neither finished nor was flushed", name, s,
                 chain->label.c_str());
  }

  // the same slots run clean chains afterwards
  std::vector<std::shared_ptr<Chain>> after;
  for (const auto& [s, chain] : faulted) {
    auto next = clean_chain(rng, len, chain->ctx, chain->bank, std::string(name) + "_after");
    bench.enqueue(s, next);
    after.push_back(next);
  }
  bench.run(budget_of(after, len));
  for (const auto& chain : after)
    if (!chain->done) bench.fail("%s: clean chain %s after the flip did not finish", name, chain->label.c_str());
  return fired_cycle;
}

// First detection of a slot, or nullptr
inline const Detection* first_of(const std::vector<Detection>& seen, int s) {
  for (const auto& d : seen)
    if (d.slot == s) return &d;
  return nullptr;
}

inline void expect_detection(Bench& bench, const std::vector<Detection>& seen, const char* name,
                             int s, int code, uint64_t within, uint64_t fired_cycle) {
  if (fired_cycle == 0) return;
  const Detection* d = first_of(seen, s);
  if (d == nullptr) {
    bench.fail("%s: no detection on slot %d", name, s);
    return;
  }
  if (d->code != code) bench.fail("%s: slot %d first detection has code %d, expected %d", name, s, d->code, code);
  if (within > 0 && d->cycle > fired_cycle + within)
    bench.fail("%s: slot %d detection %llu cycles after the flip, bound %llu", name, s,
               static_cast<unsigned long long>(d->cycle - fired_cycle),
               static_cast<unsigned long long>(within));
}

// A result word flipped in slot 0's result buffer after its residue check, before the
// writer reads it. The read-back residue of the written words must disagree with the
// product's residue before chain_done, so the chain is flushed and never finishes.
inline void result_word(Bench& bench) {
  Rng& rng = bench.rng();
  const char* name = "readback_flip";
  const int len = 9;
  bench.set_backpressure(20);
  auto chain = written_chain(rng, len, 1, 0, 8, name);
  std::vector<Detection> seen;
  plan().aim = Aim::kResultWord;
  plan().written_target = 3;
  plan().bit = 37;
  uint64_t fired = run_case(bench, {{0, chain}}, seen, name, len);
  expect_detection(bench, seen, name, 0, kDetResidue, 0, fired);
  if (chain->done) bench.fail("%s: chain_done after a flipped result word", name);
}

// A beat dropped from, or added beside, a row at element 0 is a length detection of its slot
inline void head_beat(Bench& bench, bool drop) {
  Rng& rng = bench.rng();
  const char* name = drop ? "element0_beat_drop" : "element0_beat_extra";
  const int len = 9;
  bench.set_backpressure(0);
  auto chain = written_chain(rng, len, 2, 0, 12, name);
  std::vector<Detection> seen;
  plan().aim = drop ? Aim::kBeatDrop : Aim::kBeatExtra;
  plan().not_before = bench.cycle() + 400;
  uint64_t fired = run_case(bench, {{0, chain}}, seen, name, len);
  // a dropped beat shows when its row ends
  expect_detection(bench, seen, name, 0, kDetLength, drop ? len + 4 : 4, fired);
}

// A read pointer flip of the shared wrap FIFO is a detection on both slots, and both
// slots run again after their flushes
inline void read_pointer(Bench& bench) {
  Rng& rng = bench.rng();
  const char* name = "wrap_pointer_flip";
  const int len = kNumPe >= 8 ? 33 : 9;
  bench.set_backpressure(0);
  auto c0 = written_chain(rng, len, 0, 0, 16, std::string(name) + "0");
  auto c1 = written_chain(rng, len, 1, 1, 16, std::string(name) + "1");
  std::vector<Detection> seen;
  plan().aim = Aim::kReadPointer;
  plan().bit = 4;
  plan().not_before = bench.cycle() + 600;
  uint64_t fired = run_case(bench, {{0, c0}, {1, c1}}, seen, name, len);
  expect_detection(bench, seen, name, 0, kDetLength, 8, fired);
  expect_detection(bench, seen, name, 1, kDetLength, 8, fired);
}

// A slot tag flipped in the head entry of the wrap FIFO, or in the head row
// descriptor, is a detection on both slots as soon as the entry is read, before
// the beat counts or the slot counts can see it
inline void wrap_head(Bench& bench, bool descriptor) {
  Rng& rng = bench.rng();
  const char* name = descriptor ? "wrap_desc_flip" : "wrap_tag_flip";
  const int len = kNumPe >= 8 ? 33 : 9;
  bench.set_backpressure(0);
  auto c0 = written_chain(rng, len, 0, 0, 16, std::string(name) + "0");
  auto c1 = written_chain(rng, len, 1, 1, 16, std::string(name) + "1");
  std::vector<Detection> seen;
  plan().aim = descriptor ? Aim::kHeadDesc : Aim::kHeadFlags;
  plan().not_before = bench.cycle() + 600;
  uint64_t fired = run_case(bench, {{0, c0}, {1, c1}}, seen, name, len);
  // the head is read within two rows of the flip
  const uint64_t within = 2 * len + 16;
  expect_detection(bench, seen, name, 0, kDetLength, within, fired);
  expect_detection(bench, seen, name, 1, kDetLength, within, fired);
}

// The result-row flag of a product's second-to-last row is set after its first
// beat, so the row's first beat goes on to the last row and the rest leave the
// ring as result words. The product's result never completes, and the result
// deadline of the slot must report it long before a context watchdog would.
inline void result_row(Bench& bench) {
  Rng& rng = bench.rng();
  const char* name = "result_row_flip";
  const int len = kNumPe >= 8 ? 33 : 9;
  bench.set_backpressure(20);
  auto c0 = window_chain(rng, len, 0, 0, 12, std::string(name) + "0");
  auto c1 = written_chain(rng, 65, 1, 1, 4, std::string(name) + "1");
  std::vector<Detection> seen;
  plan().aim = Aim::kResultRow;
  plan().row = len - 2;
  plan().slot = 0;
  plan().not_before = bench.cycle() + 800;
  uint64_t fired = run_case(bench, {{0, c0}, {1, c1}}, seen, name, 65);
  const uint64_t deadline = static_cast<uint64_t>(len + 16) * (len + 74) + 2;
  expect_detection(bench, seen, name, 0, kDetLength, deadline + 4 * len + 64, fired);
  if (const Detection* d = first_of(seen, 1))
    bench.fail("%s: slot 1 reported code %d, but its chain was not faulted", name, d->code);
}

inline const std::vector<std::string>& case_names() {
  static const std::vector<std::string> names = {"readback_flip",     "element0_beat_drop", "element0_beat_extra",
                                                 "wrap_pointer_flip", "wrap_tag_flip",      "wrap_desc_flip",
                                                 "result_row_flip"};
  return names;
}

// Runs the cases that wanted(name) selects, each closed by report(name)
template <typename Report, typename Wanted>
void run_all(Bench& bench, Report report, Wanted wanted) {
  const std::vector<std::string>& names = case_names();
  if (wanted(names[0].c_str())) {
    result_word(bench);
    report(names[0].c_str());
  }
  if (wanted(names[1].c_str())) {
    head_beat(bench, true);
    report(names[1].c_str());
  }
  if (wanted(names[2].c_str())) {
    head_beat(bench, false);
    report(names[2].c_str());
  }
  if (wanted(names[3].c_str())) {
    read_pointer(bench);
    report(names[3].c_str());
  }
  if (wanted(names[4].c_str())) {
    wrap_head(bench, false);
    report(names[4].c_str());
  }
  if (wanted(names[5].c_str())) {
    wrap_head(bench, true);
    report(names[5].c_str());
  }
  if (wanted(names[6].c_str())) {
    result_row(bench);
    report(names[6].c_str());
  }
}

}  // namespace check_cases

#endif
