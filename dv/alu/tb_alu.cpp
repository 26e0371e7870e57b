#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vozp_aux_alu.h"
#include "array_ref.h"
#include "svdpi.h"
#include "verilated.h"

// FAULT INJECTION
// One flip per arming: at the given point, after the given number of cycles in
// which that point holds a live value.
namespace {
struct FaultPlan {
  int point = -1;
  int countdown = 0;
  uint64_t mask = 0;
  bool fired = false;
};
FaultPlan fault_plan;
}  // namespace

extern "C" int ozp_alu_fault_poll(int valid_bits, long long* mask) {
  *mask = 0;
  FaultPlan& plan = fault_plan;
  if (plan.point < 0 || plan.fired || !((valid_bits >> plan.point) & 1)) return -1;
  if (plan.countdown-- > 0) return -1;
  plan.fired = true;
  *mask = static_cast<long long>(plan.mask);
  return plan.point;
}

namespace {

// ALU OPERATIONS (ozp_defs.vh)
enum Op {
  kCheck = 0,
  kCmp = 1,
  kNprime = 2,
  kRdbl = 3,
  kFinsub = 4,
  kModadd = 5,
  kModsub = 6,
  kCopy = 7,
  kFold = 8,
  kRadd = 9,
  kFprep = 10,
};

const char* op_name(int op) {
  static const char* names[] = {"CHECK", "CMP",  "NPRIME", "RDBL", "FINSUB", "MODADD",
                                "MODSUB", "COPY", "FOLD",   "RADD", "FPREP"};
  return op <= kFprep ? names[op] : "UNDEFINED";
}

enum Flag { kZero = 0, kOdd = 1, kTopnz = 2, kSmall = 3, kLt = 4, kEq = 5, kFoldok = 6 };

constexpr int kStoreWords = 1 << 14;
constexpr int kCtxShift = 12;
constexpr int kStoreLatency = 3;
constexpr int kBufferWords = 130;
constexpr int kRegionB = 65;  // first word of the second result region
constexpr int kMaxMessages = 20;

// Operand areas inside a context, far enough apart for 130-word values
constexpr uint32_t kAreaX = 0x000;
constexpr uint32_t kAreaY = 0x100;
constexpr uint32_t kAreaM = 0x200;
constexpr uint32_t kAreaDst = 0x300;

struct Request {
  int op = kCopy;
  int ctx = 0;
  int len = 1;
  int arg = 0;
  uint32_t x = kAreaX;
  uint32_t y = kAreaY;
  uint32_t m = kAreaM;
  uint32_t dst = kAreaDst;
};

// What the specification says an operation returns.
struct Expect {
  std::vector<uint64_t> dst;  // words written from req.dst
  uint32_t flags = 0;
  bool det = false;
};

struct Outcome {
  bool done = false;
  uint32_t flags = 0;
  bool det = false;
  uint64_t cycles = 0;
};

// TEST ACCOUNTING
struct Suite {
  int passed = 0;
  int failed = 0;
  std::vector<std::string> failed_names;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context) {
    top_ = std::make_unique<Vozp_aux_alu>(context_, "top");
    store_.assign(kStoreWords, 0);
    top_->clk = 0;
    top_->rst_n = 0;
    top_->req_valid = 0;
    top_->sreq_ready = 0;
    top_->srsp_valid = 0;
    top_->srsp_ded = 0;
    top_->ctx_stop = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  void fail(const char* format, ...) {
    failures_++;
    if (failures_ > kMaxMessages) return;
    char text[600];
    va_list args;
    va_start(args, format);
    vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    printf("  ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), text);
  }
  int failures() const { return failures_; }
  void clear_failures() { failures_ = 0; }

  std::vector<uint64_t>& store() { return store_; }
  uint32_t flags_seen(int op) const { return flags_seen_[op]; }
  bool det_seen(int op) const { return det_seen_[op]; }

  // Grant pattern: ready with the given percentage, from a generator reseeded per operation.
  void set_grants(int percent, uint64_t seed) {
    grant_percent_ = percent;
    grant_seed_ = seed;
  }

  void reset(int cycles) {
    in_reset_ = true;
    for (int i = 0; i < cycles; i++) step();
    in_reset_ = false;
    for (auto& r : pipe_) r = Pending();
  }

  // Runs one operation from request to response and checks everything it wrote.
  // With stop_after at 0 or more, the context's fm_stop rises that many cycles
  // after the accept and falls with the response.
  Outcome run(const Request& req, const std::vector<std::pair<uint32_t, int>>& reads,
              int reset_after = -1, int stop_after = -1) {
    Outcome outcome;
    // the grant pattern starts with the accept, so equal requests see equal grants
    grant_percent_now_ = 0;
    for (int n = 0; n < 1000 && !top_->req_ready; n++) step();
    if (!top_->req_ready) fail("req_ready low for 1000 cycles");
    grant_percent_now_ = grant_percent_;
    grant_rng_.seed(grant_seed_);
    std::vector<uint64_t> before = store_;
    allowed_reads_.clear();
    for (auto& range : reads)
      for (int i = 0; i < range.second; i++) allowed_reads_.insert(addr(req.ctx, range.first + i));
    current_ = req;
    writes_.clear();
    bad_access_ = false;

    top_->req_valid = 1;
    top_->req_op = req.op;
    top_->req_ctx = req.ctx;
    top_->req_len = req.len;
    top_->req_arg = req.arg;
    // context bits of the addresses deliberately differ from req_ctx
    uint32_t other = static_cast<uint32_t>((req.ctx + 1) % 4) << kCtxShift;
    top_->req_x = other | req.x;
    top_->req_y = other | req.y;
    top_->req_m = other | req.m;
    top_->req_dst = other | req.dst;

    uint64_t start = 0;
    bool accepted = false;
    for (uint64_t n = 0; n < 200000; n++) {
      if (accepted && reset_after >= 0 && cycle_ - start == static_cast<uint64_t>(reset_after)) {
        reset(3);
        outcome.done = false;
        return outcome;
      }
      if (accepted && stop_after >= 0 && cycle_ - start == static_cast<uint64_t>(stop_after))
        top_->ctx_stop = 1u << req.ctx;
      StepResult r = step();
      if (r.accepted) {
        accepted = true;
        start = cycle_ - 1;
        top_->req_valid = 0;
      }
      if (r.response) {
        if (!accepted) fail("response before the request was accepted");
        outcome.done = true;
        outcome.flags = r.flags;
        outcome.det = r.det;
        outcome.cycles = cycle_ - 1 - start;
        top_->ctx_stop = 0;
        break;
      }
    }
    if (!outcome.done) fail("%s len %d: no response in 200000 cycles", op_name(req.op), req.len);
    top_->req_valid = 0;

    // only the destination words of the own context may have changed
    for (int a = 0; a < kStoreWords; a++) {
      if (store_[a] != before[a] && writes_.count(a) == 0)
        fail("store word %04x changed without a write", a);
    }
    if (bad_access_) fail("%s: access outside the operands or context", op_name(req.op));
    return outcome;
  }

  void check(const Request& req, const Outcome& got, const Expect& want, const char* label) {
    if (!got.done) return;
    for (int bit = 0; bit < 8; bit++)
      if (want.flags & (1u << bit)) flags_seen_[req.op & 15] |= 1u << bit;
    if (want.det) det_seen_[req.op & 15] = true;
    if (got.flags != want.flags)
      fail("%s %s len %d: flags %02x, expected %02x", label, op_name(req.op), req.len, got.flags,
           want.flags);
    if (got.det != want.det)
      fail("%s %s len %d: det %d, expected %d", label, op_name(req.op), req.len, got.det, want.det);
    if (writes_.size() != want.dst.size())
      fail("%s %s len %d: %zu words written, expected %zu", label, op_name(req.op), req.len,
           writes_.size(), want.dst.size());
    // a detected result is never used, so its words are not compared
    for (size_t i = 0; i < want.dst.size() && !want.det; i++) {
      uint32_t a = addr(req.ctx, req.dst + static_cast<uint32_t>(i));
      if (store_[a] != want.dst[i]) {
        fail("%s %s len %d: dst word %zu is %016llx, expected %016llx", label, op_name(req.op),
             req.len, i, static_cast<unsigned long long>(store_[a]),
             static_cast<unsigned long long>(want.dst[i]));
        break;
      }
    }
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  // Response pulses while no request is given, and those with rsp_det set
  int idle_responses(int cycles, int* detections) {
    int responses = 0;
    *detections = 0;
    for (int i = 0; i < cycles; i++) {
      StepResult r = step();
      if (r.response) responses++;
      if (r.response && r.det) (*detections)++;
    }
    return responses;
  }

  // Cycles until req_ready, from now.
  int cycles_to_ready(int limit) {
    int n = 0;
    for (; n < limit && !top_->req_ready; n++) step();
    return n;
  }

  static uint32_t addr(int ctx, uint32_t offset) {
    return (static_cast<uint32_t>(ctx) << kCtxShift) | (offset & ((1u << kCtxShift) - 1));
  }

 private:
  struct Pending {
    bool valid = false;
    uint32_t addr = 0;
  };
  struct StepResult {
    bool accepted = false;
    bool response = false;
    uint32_t flags = 0;
    bool det = false;
  };

  StepResult step() {
    StepResult result;
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);

    top_->rst_n = in_reset_ ? 0 : 1;
    Pending& answer = pipe_[cycle_ % kStoreLatency];
    top_->srsp_valid = answer.valid && !in_reset_;
    top_->srsp_data = answer.valid ? store_[answer.addr] : 0;
    answer = Pending();
    top_->sreq_ready = !in_reset_ && static_cast<int>(grant_rng_() % 100) < grant_percent_now_;
    top_->eval();

    if (!in_reset_) {
      if (top_->req_valid && top_->req_ready) result.accepted = true;
      if (top_->rsp_valid) {
        result.response = true;
        result.flags = top_->rsp_flags;
        result.det = top_->rsp_det;
        if (top_->rsp_ctx != static_cast<uint32_t>(current_.ctx)) fail("rsp_ctx %d", top_->rsp_ctx);
      }
      if (top_->sreq_valid && top_->sreq_ready) {
        uint32_t a = top_->sreq_addr;
        if (top_->sreq_write) {
          uint32_t low = addr(current_.ctx, current_.dst);
          if (a < low || a >= low + kBufferWords) bad_access_ = true;
          if (writes_.count(a)) fail("word %04x written twice", a);
          writes_.insert(a);
          store_[a] = top_->sreq_wdata;
        } else {
          if (allowed_reads_.count(a) == 0) bad_access_ = true;
          // answered kStoreLatency cycles after this handshake
          pipe_[cycle_ % kStoreLatency] = Pending{true, a};
        }
      }
    }

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;

    int errors = context_->errorCount();
    if (errors != assertion_errors_) {
      fail("%d bound assertion failure(s), see above", errors - assertion_errors_);
      assertion_errors_ = errors;
    }
    return result;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vozp_aux_alu> top_;
  std::vector<uint64_t> store_;
  Pending pipe_[kStoreLatency];
  std::set<uint32_t> allowed_reads_;
  std::set<uint32_t> writes_;
  Request current_;
  bool bad_access_ = false;
  bool in_reset_ = false;
  int grant_percent_ = 100;
  int grant_percent_now_ = 100;
  uint64_t grant_seed_ = 1;
  std::mt19937_64 grant_rng_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  int assertion_errors_ = 0;
  uint32_t flags_seen_[16] = {};
  bool det_seen_[16] = {};
};

// REFERENCE
// Everything below is computed with OpenSSL BN from the operation table.
Num low_bits(const Num& v, int bits) {
  Num r = v;
  if (BN_num_bits(r.get()) > bits) BN_mask_bits(r.get(), bits);
  return r;
}

Num shift_right(const Num& v, int bits) {
  Num r;
  BN_rshift(r.get(), v.get(), bits);
  return r;
}

std::vector<uint64_t> words_of(const Num& v, int count) {
  return low_bits(v, 64 * count).words(count);
}

Num fold_three(const Num& x, uint64_t c, int k) {
  Num v = x;
  for (int i = 0; i < 3; i++) v = add(low_bits(v, k), mul(Num(c), shift_right(v, k)));
  return v;
}

// Lengths of the operation table. Others are refused with a detection.
bool legal_len(int op, int len) {
  switch (op) {
    case kNprime:
      return true;
    case kCheck:
    case kCmp:
    case kFprep:
      return len >= 1 && len <= 127;
    case kRdbl:
      return len >= 2 && len <= 65;
    default:
      return len >= 1 && len <= 65;
  }
}

struct Operands {
  Num x, y, m;
  int x_words = 0;  // words of X placed in the store
};

Expect reference(const Request& req, const Operands& v) {
  Expect e;
  int len = req.len;
  if (!legal_len(req.op, len)) {
    e.det = true;
    return e;
  }
  switch (req.op) {
    case kCheck: {
      Num x = v.x;
      int mask_bits = (req.arg % 64 == 0 || req.arg >= 64) ? 64 * len : 64 * (len - 1) + req.arg;
      x = low_bits(x, mask_bits);
      if (x.is_zero()) e.flags |= 1u << kZero;
      if (BN_is_odd(x.get())) e.flags |= 1u << kOdd;
      if (!shift_right(x, 64 * (len - 1)).is_zero()) e.flags |= 1u << kTopnz;
      if (x < Num(3)) e.flags |= 1u << kSmall;
      break;
    }
    case kCmp:
      if (v.x < v.m) e.flags |= 1u << kLt;
      if (v.x == v.m) e.flags |= 1u << kEq;
      break;
    case kNprime: {
      Num r = pow2(64);
      Num inverse;
      BN_mod_inverse(inverse.get(), low_bits(v.m, 64).get(), r.get(), bn_ctx());
      e.dst = words_of(sub(r, inverse), 1);
      break;
    }
    case kRdbl:
      e.dst = words_of(nmod(pow2(64 * (len - 2) + req.arg), v.m), len);
      break;
    case kFinsub:
      e.dst = words_of(v.x < v.m ? v.x : sub(v.x, v.m), len);
      break;
    case kModadd:
      e.dst = words_of(nmod(add(v.x, v.y), v.m), len);
      break;
    case kModsub:
      e.dst = words_of(nmod(sub(v.x, v.y), v.m), len);
      break;
    case kCopy:
      e.dst = words_of(v.x, len);
      break;
    case kRadd: {
      Num sum = add(v.x, v.y);
      Num two_m = add(v.m, v.m);
      Num result = sum < two_m ? sum : sub(sum, two_m);
      e.dst = words_of(result, len);
      // a result that does not fit len words fails its residue check
      e.det = result.bits() > 64 * len;
      break;
    }
    case kFprep: {
      int k = v.m.bits();
      Num c = sub(pow2(k), v.m);
      e.dst = {low_bits(c, 64).words(1)[0], static_cast<uint64_t>(k)};
      int m = c.bits();
      if (m <= 32 && k >= 2 * m + 2) e.flags |= 1u << kFoldok;
      break;
    }
    case kFold: {
      uint64_t c = v.y.words(2)[0];
      uint64_t k = v.y.words(2)[1];
      Num folded = fold_three(v.x, c, static_cast<int>(k));
      Num modulus = sub(pow2(static_cast<int>(k)), Num(c));
      e.dst = words_of(folded, len);
      // the last two folds read len + 1 words, so a longer first fold is detected
      Num first = add(low_bits(v.x, static_cast<int>(k)),
                      mul(Num(c), shift_right(v.x, static_cast<int>(k))));
      e.det = !(folded < add(modulus, modulus)) || folded.bits() > 64 * len ||
              first.bits() > 64 * (len + 1) || (c >> 32) != 0 || (k >> 14) != 0;
      break;
    }
    default:
      e.det = true;
      break;
  }
  return e;
}

// CYCLE COUNTS
// Request accept to response, every store access granted at once, from the
// operation table of the architecture note.
uint64_t expected_cycles(const Request& req) {
  uint64_t len = static_cast<uint64_t>(req.len);
  uint64_t arg = static_cast<uint64_t>(req.arg);
  if (!legal_len(req.op, req.len)) return 2;
  switch (req.op) {
    case kCheck:
      return len + 9;
    case kCmp:
      return 2 * len + 9;
    case kNprime:
      return 87;
    case kRdbl:
      return (arg + 1) * (len + 8) + len + 10;
    case kFinsub:
      return 3 * len + 18;
    case kModadd:
    case kModsub:
    case kRadd:
      return 4 * len + 18;
    case kCopy:
      return 2 * len + 18;
    case kFprep:
      return len + 20;
    case kFold:
      return 11 * len + 67;
    default:
      return 2;
  }
}

// OPERAND GENERATION
using Rng = std::mt19937_64;

Num random_bits(Rng& rng, int bits) {
  if (bits <= 0) return Num(0);
  return low_bits(random_num(rng, (bits + 63) / 64), bits);
}

// Odd modulus of exactly len words, sometimes with the top bit set or a single top bit.
Num random_modulus(Rng& rng, int len, int top_bits = 0) {
  int bits = top_bits > 0 ? top_bits : 64 * len - static_cast<int>(rng() % 8);
  Num m = random_bits(rng, bits);
  BN_set_bit(m.get(), bits - 1);
  BN_set_bit(m.get(), 0);
  if (m < Num(3)) m = Num(3);
  return m;
}

void place(Bench& bench, int ctx, uint32_t area, const Num& v, int words) {
  std::vector<uint64_t> w = low_bits(v, 64 * words).words(words);
  for (int i = 0; i < words; i++) bench.store()[Bench::addr(ctx, area + i)] = w[i];
}

// Fills the whole store with noise, then places the operands.
void prepare(Bench& bench, Rng& rng, const Request& req, const Operands& v) {
  for (auto& word : bench.store()) word = rng();
  int len = req.len;
  int x_words = v.x_words ? v.x_words : len;
  place(bench, req.ctx, req.x, v.x, x_words);
  place(bench, req.ctx, req.y, v.y, req.op == kFold ? 2 : len);
  place(bench, req.ctx, req.m, v.m, len);
}

std::vector<std::pair<uint32_t, int>> read_ranges(const Request& req) {
  int len = req.len;
  if (!legal_len(req.op, len)) return {};
  switch (req.op) {
    case kCheck:
    case kCopy:
      return {{req.x, len}};
    case kCmp:
    case kFinsub:
      return {{req.x, len}, {req.m, len}};
    case kNprime:
      return {{req.m, 1}};
    case kRdbl:
    case kFprep:
      return {{req.m, len}};
    case kModadd:
    case kModsub:
    case kRadd:
      return {{req.x, len}, {req.y, len}, {req.m, len}};
    case kFold:
      return {{req.x, 2 * len}, {req.y, 2}};
    default:
      return {};
  }
}

// One case: prepare, run, check against the reference and the cycle formula.
Outcome one(Bench& bench, Rng& rng, const Request& req, const Operands& v, const char* label,
            bool check_cycles) {
  prepare(bench, rng, req, v);
  Outcome got = bench.run(req, read_ranges(req));
  // the reference sees the operands as placed in the store
  Operands placed = v;
  placed.x = low_bits(v.x, 64 * (v.x_words ? v.x_words : req.len));
  placed.y = low_bits(v.y, 64 * (req.op == kFold ? 2 : req.len));
  placed.m = low_bits(v.m, 64 * req.len);
  bench.check(req, got, reference(req, placed), label);
  if (check_cycles && got.done && got.cycles != expected_cycles(req))
    bench.fail("%s %s len %d arg %d: %llu cycles, the table gives %llu", label, op_name(req.op),
               req.len, req.arg, static_cast<unsigned long long>(got.cycles),
               static_cast<unsigned long long>(expected_cycles(req)));
  return got;
}

void report(Suite& suite, Bench& bench, const std::string& name) {
  if (bench.failures() == 0) {
    printf("PASS %s\n", name.c_str());
    suite.passed++;
  } else {
    printf("FAIL %s (%d errors)\n", name.c_str(), bench.failures());
    suite.failed++;
    suite.failed_names.push_back(name);
  }
  bench.clear_failures();
}

// FOLD OPERANDS
struct FoldModulus {
  int k = 0;
  uint64_t c = 0;
  Num m;
};

FoldModulus fold_modulus(int k, uint64_t c) {
  FoldModulus f;
  f.k = k;
  f.c = c;
  f.m = sub(pow2(k), Num(c));
  return f;
}

// Largest bit length of c that FOLDOK accepts at this k
int foldok_bits(int k) { return std::min(32, (k - 2) / 2); }

// Values for one operation and one length: random, and the edges the table names.
std::vector<Operands> operand_sets(Rng& rng, int op, int len) {
  std::vector<Operands> sets;
  auto add_set = [&](const Num& x, const Num& y, const Num& m) {
    Operands o;
    o.x = x;
    o.y = y;
    o.m = m;
    sets.push_back(o);
  };
  Num m = random_modulus(rng, len);
  Num two_m = add(m, m);
  switch (op) {
    case kCheck:
      add_set(random_num(rng, len), Num(0), m);
      add_set(Num(0), Num(0), m);
      add_set(Num(1), Num(0), m);
      add_set(Num(2), Num(0), m);
      add_set(Num(3), Num(0), m);
      add_set(pow2(64 * len - 1), Num(0), m);
      break;
    case kCmp:
      add_set(random_below(rng, m), Num(0), m);
      add_set(m, Num(0), m);
      add_set(sub(m, Num(1)), Num(0), m);
      add_set(add(m, Num(1)), Num(0), m);
      add_set(Num(0), Num(0), m);
      add_set(low_bits(random_num(rng, len), 64 * len), Num(0), m);
      break;
    case kNprime:
      add_set(Num(0), Num(0), m);
      add_set(Num(0), Num(0), Num(1));
      add_set(Num(0), Num(0), low_bits(sub(pow2(64), Num(1)), 64));
      break;
    case kRdbl: {
      // word len-1 zero and word len-2 nonzero
      Num rm = random_modulus(rng, len - 1);
      add_set(Num(0), Num(0), rm);
      add_set(Num(0), Num(0), random_modulus(rng, len - 1, 64 * (len - 2) + 1));
      add_set(Num(0), Num(0), sub(pow2(64 * (len - 1)), Num(1)));
      break;
    }
    case kFinsub:
      add_set(random_below(rng, two_m), Num(0), m);
      add_set(Num(0), Num(0), m);
      add_set(sub(two_m, Num(1)), Num(0), m);
      add_set(m, Num(0), m);
      add_set(sub(m, Num(1)), Num(0), m);
      break;
    case kModadd:
    case kModsub:
      add_set(random_below(rng, m), random_below(rng, m), m);
      add_set(Num(0), Num(0), m);
      add_set(sub(m, Num(1)), sub(m, Num(1)), m);
      add_set(Num(0), sub(m, Num(1)), m);
      add_set(sub(m, Num(1)), Num(1), m);
      break;
    case kCopy:
      add_set(random_num(rng, len), Num(0), m);
      add_set(Num(0), Num(0), m);
      add_set(sub(pow2(64 * len), Num(1)), Num(0), m);
      break;
    case kRadd: {
      // 2M below 2^(64 len), as the operation requires
      Num rm = random_modulus(rng, len, 64 * len - 1 - static_cast<int>(rng() % 6));
      Num two = add(rm, rm);
      add_set(random_below(rng, two), random_below(rng, two), rm);
      add_set(Num(0), Num(0), rm);
      add_set(sub(two, Num(1)), sub(two, Num(1)), rm);
      add_set(sub(two, Num(1)), Num(1), rm);
      add_set(rm, rm, rm);
      add_set(Num(0), sub(two, Num(1)), rm);
      // 2M with a bit above the len words
      Num top = random_modulus(rng, len, 64 * len);
      add_set(random_below(rng, top), random_below(rng, top), top);
      add_set(sub(top, Num(1)), sub(top, Num(1)), top);
      break;
    }
    case kFprep: {
      int top = 64 * len;
      add_set(Num(0), Num(0), m);
      add_set(Num(0), Num(0), random_modulus(rng, len, top));
      // moduli 2^k - c
      std::vector<std::pair<int, uint64_t>> forms;
      int k_hi = top - static_cast<int>(rng() % 63);
      forms.push_back({k_hi, 1});
      forms.push_back({k_hi, (rng() & 0xffffffffull) | 1});
      forms.push_back({top, 0xffffffffull});
      forms.push_back({top, 0x100000001ull});
      if (len > 1) forms.push_back({64 * (len - 1) + 1, 3});
      if (len == 1) {
        for (int k : {8, 20, 33, 40, 63, 64}) {
          int bits = foldok_bits(k);
          forms.push_back({k, (1ull << bits) - 1});
          forms.push_back({k, (1ull << bits) + 1});
        }
      }
      for (auto& f : forms) {
        if (f.second >= (f.first >= 64 ? ~0ull : (1ull << (f.first - 1)))) continue;
        add_set(Num(0), Num(0), fold_modulus(f.first, f.second).m);
      }
      break;
    }
    case kFold: {
      // k up to 64 len - 1, so that 2M fits the len result words
      std::vector<std::pair<int, uint64_t>> forms;
      int k_top = 64 * len - 1;
      int k_rand = std::max(4, k_top - static_cast<int>(rng() % 64));
      forms.push_back({k_rand, (rng() & ((1ull << foldok_bits(k_rand)) - 1)) | 1});
      forms.push_back({k_top, 1});
      forms.push_back({k_top, (1ull << foldok_bits(k_top)) - 1});
      if (len > 1) forms.push_back({64 * (len - 1), (rng() & 0xffffffffull) | 1});
      if (len > 2) forms.push_back({64 * (len - 2) + 7, 0xfffffffbull});
      for (auto& f : forms) {
        FoldModulus fm = fold_modulus(f.first, f.second);
        Num y = add(Num(f.second), mul(Num(static_cast<uint64_t>(f.first)), pow2(64)));
        Num four_m2 = mul(Num(4), mul(fm.m, fm.m));
        Num two_m = add(fm.m, fm.m);
        std::vector<Num> xs = {random_below(rng, four_m2), sub(four_m2, Num(1)), Num(0),
                               mul(sub(two_m, Num(1)), sub(two_m, Num(1)))};
        for (const Num& x : xs) {
          add_set(x, y, fm.m);
          sets.back().x_words = 2 * len;
        }
      }
      break;
    }
    default:
      break;
  }
  return sets;
}

// TESTS
std::vector<int> legal_lengths(int op) {
  switch (op) {
    case kCheck:
    case kCmp:
    case kFprep:
      return {1, 2, 17, 33, 65, 127};
    case kNprime:
      return {1, 17};
    case kRdbl:
      return {2, 17, 33, 65};
    default:
      return {1, 2, 17, 33, 65};
  }
}

std::vector<int> rdbl_args(Rng& rng) { return {0, 1, 64 + static_cast<int>(rng() % 64), 129, 255}; }

// Every operation at every legal length on random and edge values, first with
// every access granted at once (and the cycle count of the table), then with
// random grant delays.
void test_ops(Suite& suite, Bench& bench, Rng& rng, const std::vector<int>& ops) {
  for (int op : ops) {
    int cases = 0;
    for (int len : legal_lengths(op)) {
      // three draws, each with its own modulus and the edges relative to it
      std::vector<Operands> sets;
      for (int draw = 0; draw < 3; draw++) {
        std::vector<Operands> more = operand_sets(rng, op, len);
        sets.insert(sets.end(), more.begin(), more.end());
      }
      std::vector<int> args = {0};
      if (op == kRdbl) args = rdbl_args(rng);
      if (op == kCheck) args = {0, 1 + static_cast<int>(rng() % 63), 64};
      for (size_t i = 0; i < sets.size(); i++) {
        for (int arg : args) {
          Request req;
          req.op = op;
          req.len = len;
          req.arg = arg;
          req.ctx = static_cast<int>(rng() % 4);
          bench.set_grants(100, rng());
          one(bench, rng, req, sets[i], "granted", true);
          bench.set_grants(40 + static_cast<int>(rng() % 50), rng());
          one(bench, rng, req, sets[i], "delayed", false);
          cases += 2;
        }
      }
    }
    printf("  %s: %d cases\n", op_name(op), cases);
    report(suite, bench, std::string("op_") + op_name(op));
  }
}

// Two operand sets of one length under one grant pattern take the same time.
void test_timing(Suite& suite, Bench& bench, Rng& rng, const std::vector<int>& ops) {
  for (int op : ops) {
    for (int len : legal_lengths(op)) {
      if (len > 33) continue;
      std::vector<Operands> sets = operand_sets(rng, op, len);
      uint64_t seed = rng();
      int percent = 50 + static_cast<int>(rng() % 40);
      Request req;
      req.op = op;
      req.len = len;
      req.arg = op == kRdbl ? 129 : 0;
      req.ctx = 1;
      std::vector<uint64_t> cycles;
      for (const Operands& v : sets) {
        bench.set_grants(percent, seed);
        Outcome got = one(bench, rng, req, v, "timing", false);
        cycles.push_back(got.cycles);
      }
      for (size_t i = 1; i < cycles.size(); i++) {
        if (cycles[i] != cycles[0])
          bench.fail("%s len %d: %llu cycles for value set %zu, %llu for set 0", op_name(op), len,
                     static_cast<unsigned long long>(cycles[i]), i,
                     static_cast<unsigned long long>(cycles[0]));
      }
    }
  }
  report(suite, bench, "timing_equal");
}

// Values outside the FOLD contract are detections.
void test_fold_range(Suite& suite, Bench& bench, Rng& rng) {
  int detections = 0;
  for (int len : {1, 2, 17, 33, 65}) {
    int k = len == 1 ? 40 : 64 * (len - 1) + 5;
    uint64_t c = (1ull << foldok_bits(k)) - 1;
    FoldModulus fm = fold_modulus(k, c);
    std::vector<std::pair<Num, Num>> cases = {
        {sub(pow2(128 * len), Num(1)), add(Num(c), mul(Num(static_cast<uint64_t>(k)), pow2(64)))},
        {random_num(rng, 2 * len), add(Num(c), mul(Num(static_cast<uint64_t>(k)), pow2(64)))},
        {random_below(rng, fm.m), add(Num(c | (1ull << 40)), mul(Num(static_cast<uint64_t>(k)), pow2(64)))},
    };
    for (auto& xy : cases) {
      Operands v;
      v.x = xy.first;
      v.y = xy.second;
      v.m = fm.m;
      v.x_words = 2 * len;
      Request req;
      req.op = kFold;
      req.len = len;
      bench.set_grants(80, rng());
      Outcome got = one(bench, rng, req, v, "range", false);
      if (got.det) detections++;
    }
  }
  if (detections == 0) bench.fail("no FOLD range detection was provoked");
  printf("  FOLD range detections: %d\n", detections);
  report(suite, bench, "fold_range");
}

void test_undefined(Suite& suite, Bench& bench, Rng& rng) {
  for (int op = kFprep + 1; op < 16; op++) {
    Request req;
    req.op = op;
    req.len = 5;
    bench.set_grants(100, rng());
    Operands v;
    v.m = Num(7);
    one(bench, rng, req, v, "undefined", false);
  }
  report(suite, bench, "undefined_op");

  // lengths outside each operation's range: refused at once, nothing read or written
  struct Bad {
    int op;
    int len;
  } bad[] = {{kCheck, 0}, {kCmp, 0},    {kRdbl, 1},  {kRdbl, 66},  {kFinsub, 66}, {kModadd, 0},
             {kModsub, 80}, {kCopy, 127}, {kRadd, 66}, {kFprep, 0}, {kFold, 66},   {kFold, 127}};
  for (const Bad& b : bad) {
    Request req;
    req.op = b.op;
    req.len = b.len;
    bench.set_grants(100, rng());
    Operands v;
    v.m = Num(7);
    one(bench, rng, req, v, "bad_length", true);
  }
  report(suite, bench, "bad_length");
}

// A flipped register never gives a wrong result without a detection, and most
// flips are detected (a flip can also land on a word that is not used).
void test_faults(Suite& suite, Bench& bench, Rng& rng) {
  static const char* names[] = {"fold low word", "multiplier operand", "folded word",
                                "buffer write",  "adder operand",      "RDBL adder result"};
  for (int point = 0; point < 6; point++) {
    int fired = 0;
    int detected = 0;
    int op_of_point = point == 5 ? kRdbl : point == 4 ? kModadd : kFold;
    for (int trial = 0; trial < 24; trial++) {
      int op = point == 4 && trial % 2 ? kRadd : op_of_point;
      int len = trial % 3 == 0 ? 2 : (trial % 3 == 1 ? 17 : 33);
      std::vector<Operands> sets = operand_sets(rng, op, len);
      const Operands& v = sets[rng() % sets.size()];
      Request req;
      req.op = op;
      req.len = len;
      req.ctx = static_cast<int>(rng() % 4);
      // RDBL: the flip lands in any pass, the seed pass and the last one included
      if (op == kRdbl) req.arg = static_cast<int>(rng() % 4);
      int live = op == kRdbl ? (req.arg + 1) * len : 2 * len;
      fault_plan = FaultPlan();
      fault_plan.point = point;
      fault_plan.countdown = static_cast<int>(rng() % live);
      // Bit 63 of the top RDBL word is left alone, because the doubling drops
      // it and a_rdbl_top asserts that it is clear.
      bool rdbl_top = op == kRdbl && fault_plan.countdown % len == len - 1;
      fault_plan.mask = 1ull << (rng() % (rdbl_top ? 63 : 64));
      bench.set_grants(70, rng());
      prepare(bench, rng, req, v);
      Outcome got = bench.run(req, read_ranges(req));
      Operands placed = v;
      placed.x = low_bits(v.x, 64 * (v.x_words ? v.x_words : len));
      placed.y = low_bits(v.y, 64 * (op == kFold ? 2 : len));
      placed.m = low_bits(v.m, 64 * len);
      Expect want = reference(req, placed);
      bool fault_fired = fault_plan.fired;
      fault_plan = FaultPlan();
      if (!got.done || want.det || !fault_fired) continue;
      fired++;
      if (got.det) {
        detected++;
        continue;
      }
      for (size_t i = 0; i < want.dst.size(); i++) {
        if (bench.store()[Bench::addr(req.ctx, req.dst + static_cast<uint32_t>(i))] != want.dst[i]) {
          bench.fail("%s: %s len %d released a wrong word %zu without a detection", names[point],
                     op_name(op), len, i);
          break;
        }
      }
    }
    printf("  %s: %d flips, %d detected\n", names[point], fired, detected);
    // Every live bit of an RDBL pass reaches the buffer or the result.
    bool all_needed = op_of_point == kRdbl;
    if (fired == 0 || detected * 2 < fired || (all_needed && detected != fired))
      bench.fail("%s: %d of %d flips detected", names[point], detected, fired);
  }
  report(suite, bench, "fault_flips");
}

// The wipe after an operation runs from buffer word 0 to the highest word the
// operation wrote and takes that index plus two cycles, or one cycle when no
// word was written.
int wipe_cycles(const Request& req) {
  int top = req.len - 1;
  switch (req.op) {
    case kCheck:
    case kCmp:
      return 1;
    case kNprime:
      top = 0;
      break;
    case kFprep:
      top = 1;
      break;
    case kFold:
      top = 2 * req.len - 1;
      break;
    case kFinsub:
    case kModadd:
    case kModsub:
    case kRadd:
      top = kRegionB + req.len - 1;
      break;
    default:
      break;
  }
  return top + 2;
}

void test_wipe(Suite& suite, Bench& bench, Rng& rng, const std::vector<int>& ops) {
  for (int op : ops) {
    for (int len : {2, 17, 65}) {
      if (op == kNprime && len != 2) continue;
      std::vector<Operands> sets = operand_sets(rng, op, len);
      if (sets.empty()) continue;
      Request req;
      req.op = op;
      req.len = len;
      if (op == kRdbl) req.arg = 3;
      bench.set_grants(100, rng());
      Outcome got = one(bench, rng, req, sets[0], "wipe", true);
      int wait = bench.cycles_to_ready(1000);
      if (wait != wipe_cycles(req))
        bench.fail("%s len %d: req_ready after %d cycles of wipe, expected %d", op_name(op), len,
                   wait, wipe_cycles(req));
      if (op == kFold)
        printf("  FOLD len %d: %llu cycles to the response, %d of wipe, %llu from request to request\n",
               len, static_cast<unsigned long long>(got.cycles), wait,
               static_cast<unsigned long long>(got.cycles) + wait + 1);
    }
  }
  report(suite, bench, "wipe_length");
}

// A stuck control state ends in a detection for the owner and a full wipe,
// never in a hang. No state but IDLE may be held for 4,096 cycles.
void test_stuck(Suite& suite, Bench& bench, Rng& rng) {
  const uint64_t kDwellLimit = 4096;
  // a store request already presented waits for its grant first
  const uint64_t kStopAnswer = 16;
  std::vector<Operands> add_sets = operand_sets(rng, kModadd, 17);
  Request after;
  after.op = kModadd;
  after.len = 17;

  // Unused and busy state codes while idle: one answer with a detection to
  // the last owner, ready again after the wipe
  for (uint64_t mask : {0xcull, 0x1ull, 0x2ull, 0x4ull, 0x8ull}) {
    fault_plan = FaultPlan();
    fault_plan.point = 6;
    fault_plan.countdown = 2;
    fault_plan.mask = mask;
    bench.set_grants(100, rng());
    // the bound checker's ownership rules see the flip itself
    Verilated::lastContextp()->assertOn(false);
    int detections = 0;
    int responses = bench.idle_responses(300, &detections);
    Verilated::lastContextp()->assertOn(true);
    if (!fault_plan.fired) bench.fail("idle: the flip did not fire");
    if (responses != 1 || detections != 1)
      bench.fail("idle flip %llx: %d responses, %d with a detection, expected one",
                 static_cast<unsigned long long>(mask), responses, detections);
    if (bench.cycles_to_ready(1) != 0) bench.fail("idle: req_ready low 300 cycles after the flip");
    fault_plan = FaultPlan();
    one(bench, rng, after, add_sets[0], "after_idle_flip", true);
  }

  // The owner's context is stopped in the middle of an operation. The answer
  // is a detection within a few cycles, and nothing is written after it.
  for (int op : {kModadd, kFold}) {
    for (int trial = 0; trial < 3; trial++) {
      const int len = 17;
      std::vector<Operands> sets = operand_sets(rng, op, len);
      Request req;
      req.op = op;
      req.len = len;
      req.ctx = static_cast<int>(rng() % 4);
      bench.set_grants(70, rng());
      prepare(bench, rng, req, sets[rng() % sets.size()]);
      const int stop_after = 2 + static_cast<int>(rng() % 60);
      Outcome got = bench.run(req, read_ranges(req), -1, stop_after);
      if (!got.done) continue;
      if (!got.det) bench.fail("%s: stopped operation answered without a detection", op_name(op));
      if (got.cycles > static_cast<uint64_t>(stop_after) + kStopAnswer)
        bench.fail("%s: answered %llu cycles after the accept, stop at %d", op_name(op),
                   static_cast<unsigned long long>(got.cycles), stop_after);
      bench.set_grants(100, rng());
      one(bench, rng, after, add_sets[0], "after_stop", true);
    }
  }

  // unused state code in the drain after a read pass, and a fold engine that
  // never ends
  struct Case {
    int point;
    int op;
    uint64_t mask;
    bool dwell;
  } cases[] = {{7, kFinsub, 0x8, false}, {7, kModadd, 0x8, false}, {8, kFold, 0x1, true}};
  for (const Case& c : cases) {
    for (int trial = 0; trial < 3; trial++) {
      std::vector<Operands> sets = operand_sets(rng, c.op, 17);
      Request req;
      req.op = c.op;
      req.len = 17;
      req.ctx = static_cast<int>(rng() % 4);
      fault_plan = FaultPlan();
      fault_plan.point = c.point;
      fault_plan.countdown = static_cast<int>(rng() % (c.point == 7 ? 8 : 30));
      fault_plan.mask = c.mask;
      bench.set_grants(70, rng());
      prepare(bench, rng, req, sets[rng() % sets.size()]);
      Outcome got = bench.run(req, read_ranges(req));
      bool fired = fault_plan.fired;
      fault_plan = FaultPlan();
      if (!fired) bench.fail("%s: the flip did not fire", op_name(c.op));
      if (!got.done) continue;
      if (!got.det) bench.fail("%s: stuck operation answered without a detection", op_name(c.op));
      if (c.dwell && got.cycles < kDwellLimit)
        bench.fail("%s: answered after %llu cycles, before the dwell limit", op_name(c.op),
                   static_cast<unsigned long long>(got.cycles));
      // a few cycles past the limit, and the grant waits of the part before it
      if (got.cycles > kDwellLimit + 6 * expected_cycles(req))
        bench.fail("%s: answered after %llu cycles", op_name(c.op),
                   static_cast<unsigned long long>(got.cycles));
      bench.set_grants(100, rng());
      one(bench, rng, after, add_sets[0], "after_stuck", true);
    }
  }
  report(suite, bench, "stuck_state");
}

// Reset in the middle of an operation, then a request in the first cycle after it.
void test_reset(Suite& suite, Bench& bench, Rng& rng) {
  for (int when : {5, 40, 200}) {
    std::vector<Operands> sets = operand_sets(rng, kFold, 17);
    Request fold;
    fold.op = kFold;
    fold.len = 17;
    bench.set_grants(70, rng());
    prepare(bench, rng, fold, sets[0]);
    Outcome cut = bench.run(fold, read_ranges(fold), when);
    if (cut.done) bench.fail("FOLD answered before the reset %d cycles after accept", when);

    std::vector<Operands> add_sets = operand_sets(rng, kModadd, 17);
    Request req;
    req.op = kModadd;
    req.len = 17;
    bench.set_grants(100, rng());
    one(bench, rng, req, add_sets[0], "after_reset", false);
  }
  report(suite, bench, "reset_mid_operation");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1000000);

  std::string seed = "wagtail";
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--seed" && i + 1 < argc) seed = argv[++i];
  }
  printf("ozp_aux_alu seed %s\n", seed.c_str());

  Suite suite;
  Rng rng(seed_of(seed));
  {
    Bench bench(context.get());
    // The buffer wipe after reset keeps req_ready low for 131 cycles.
    bench.set_grants(100, 1);
    bench.reset(5);
    int wait = bench.cycles_to_ready(1000);
    if (wait != 131) bench.fail("req_ready after %d cycles of wipe, expected 131", wait);
    bench.idle(50);
    report(suite, bench, "reset");

    std::vector<int> ops = {kCmp, kRadd, kFprep, kFold, kCheck, kNprime, kRdbl,
                            kFinsub, kModadd, kModsub, kCopy};
    test_ops(suite, bench, rng, ops);
    test_timing(suite, bench, rng, ops);
    test_fold_range(suite, bench, rng);
    test_undefined(suite, bench, rng);
    test_faults(suite, bench, rng);
    test_stuck(suite, bench, rng);
    test_wipe(suite, bench, rng, ops);
    test_reset(suite, bench, rng);

    // every flag value and detection the cases were meant to reach
    struct Goal {
      int op;
      uint32_t flags;
    } goals[] = {{kCheck, (1u << kZero) | (1u << kOdd) | (1u << kTopnz) | (1u << kSmall)},
                 {kCmp, (1u << kLt) | (1u << kEq)},
                 {kFprep, 1u << kFoldok}};
    for (const Goal& goal : goals) {
      if ((bench.flags_seen(goal.op) & goal.flags) != goal.flags)
        bench.fail("%s: expected flags %02x never all reached (seen %02x)", op_name(goal.op),
                   goal.flags, bench.flags_seen(goal.op));
    }
    for (int op : {kFold, kRadd})
      if (!bench.det_seen(op)) bench.fail("%s: no case expected a detection", op_name(op));
    report(suite, bench, "coverage");
  }

  for (const auto& name : suite.failed_names) printf("failed: %s\n", name.c_str());
  printf("%d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed == 0 ? 0 : 1;
}
