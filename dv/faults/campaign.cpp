#include <algorithm>
#include <array>
#include <atomic>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <mutex>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "bench.h"
#include "svdpi.h"
#include "verilated.h"

namespace {

// MEMORY LAYOUT
const uint64_t kSqBase = 0x0000000100000000ull;
const uint64_t kCqBase = 0x0000000100800000ull;
const uint64_t kDataBase = 0x0000000200000000ull;
const uint8_t kResultFill = 0xa5;

enum PointClass { CL_ARRAY = 0, CL_ACC, CL_BUFFER, CL_WRAP, CL_STORE, CL_SEQ, CL_DMA, CL_RING, CL_FAULT, NUM_CLASS };
const char* const kClassName[NUM_CLASS] = {"array",     "accumulator", "slot buffer",  "wrap FIFO",    "operand store",
                                           "sequencer", "DMA",         "ring manager", "fault manager"};

// The default set is the requirement's figure, the control set is printed apart.
struct FlipSet {
  const char* name;
  int first_class, end_class;
};
const FlipSet kDefaultSet = {"default", CL_ARRAY, CL_SEQ};
const FlipSet kControlSet = {"control", CL_SEQ, NUM_CLASS};

enum PointScope { SC_UNIT = 0, SC_CTX, SC_RING };

enum Outcome { CAUGHT = 0, MASKED, ESCAPED, HUNG, NUM_OUTCOME };
const char* const kOutcomeName[NUM_OUTCOME] = {"caught", "masked", "escaped", "hung"};

// Store words that a job of L words uses, from the region map of the
// architecture note. CRT spreads its values over every region of both banks,
// and FOLD adds c, k, its accumulator and a plain product.
std::vector<unsigned> live_store_words(unsigned length, uint8_t opcode, bool fold) {
  std::vector<unsigned> words;
  for (unsigned i = 0; i < 16 * length; i++) words.push_back(i);
  words.push_back(0x420);
  if (opcode == OP_CRT) {
    words.push_back(0x421);
    for (unsigned base : {0x100u, 0x180u, 0x200u, 0x280u, 0x300u, 0x340u, 0x380u, 0x3c0u, 0x440u}) {
      for (unsigned i = 0; i < length; i++) words.push_back(base + i);
    }
  }
  if (fold) {
    for (unsigned word : {0x422u, 0x423u, 0x430u}) words.push_back(word);
    for (unsigned i = length; i < 2 * length; i++) words.push_back(0x680 + i);
  }
  for (unsigned base : {0x480u, 0x500u, 0x580u, 0x600u, 0x680u, 0x700u, 0x780u}) {
    for (unsigned i = 0; i < length; i++) words.push_back(base + i);
  }
  return words;
}

uint64_t seed_of(const std::string& name) {
  uint64_t hash = 1469598103934665603ull;
  for (char c : name) hash = (hash ^ uint8_t(c)) * 1099511628211ull;
  return hash;
}

}  // namespace

// INJECTION POINTS AND DPI
// Every thread runs one model at a time, so the flip state is per thread.

struct Point {
  int point_class = -1;
  int width = 0;
  int depth = 0;
  std::string name;
  int scope = SC_UNIT;
  int copy = 0;   // context or ring
  int row = -1;   // the same register in copy 0
};

struct FlipState {
  uint64_t edge = 0;
  int point = -1;
  uint64_t cycle = 0;
  uint64_t last = 0;  // last cycle of a repeated flip
  int bit = 0;
  int word = 0;
  bool checks_off = false;
  int job_ctx = -1;
  unsigned applied = 0;  // flips made
  bool held = true;      // every flipped value read back after its release
};

static std::mutex g_points_lock;
static std::vector<Point> g_points;
static std::vector<std::string> g_point_clashes;
static thread_local FlipState t_flip;
static std::atomic<uint64_t> g_cycles{0};

extern "C" void ozp_flip_declare(int point, int point_class, int width, int depth, const char* name) {
  std::lock_guard<std::mutex> guard(g_points_lock);
  if (point < 0) return;
  if (size_t(point) >= g_points.size()) g_points.resize(point + 1);
  // Declared again by every new model, and read without the lock once the golden runs are over
  if (g_points[point].width > 0) {
    if (g_points[point].name != name) g_point_clashes.push_back(g_points[point].name + " and " + name);
    return;
  }
  g_points[point].point_class = point_class;
  g_points[point].width = width;
  g_points[point].depth = depth;
  g_points[point].name = name;
  if (g_points[point].row < 0) g_points[point].row = point;
}

extern "C" void ozp_flip_scope(int point, int scope, int copy, int row) {
  std::lock_guard<std::mutex> guard(g_points_lock);
  if (point < 0) return;
  if (size_t(point) >= g_points.size()) g_points.resize(point + 1);
  g_points[point].scope = scope;
  g_points[point].copy = copy;
  g_points[point].row = row;
}

extern "C" int ozp_flip_due(int* bit_index, int* word) {
  uint64_t now = t_flip.edge++;
  *bit_index = t_flip.bit;
  *word = t_flip.word;
  return t_flip.point >= 0 && now >= t_flip.cycle && now <= t_flip.last ? t_flip.point : -1;
}

extern "C" int ozp_flip_checks_off() { return t_flip.checks_off; }

extern "C" void ozp_flip_job(int ctx) { t_flip.job_ctx = ctx; }

extern "C" void ozp_flip_applied(int held) {
  t_flip.applied++;
  t_flip.held = t_flip.held && held;
}

namespace {

// Bench errors are expected once a flip is made, so they are kept quiet and
// the outcome is read from memory, the completion and the counters instead.
class QuietBench : public Bench {
 public:
  explicit QuietBench(const BenchOptions& options) : Bench(options) {}
  void on_error(uint64_t cycle, const std::string& text) override {
    (void)cycle;
    if (messages_.size() < 4) messages_.push_back(text);
    count_++;
  }
  unsigned quiet_errors() const { return count_; }
  const std::vector<std::string>& messages() const { return messages_; }

  // WRITE ADDRESSES
  // Every byte the block writes must fall in the job's result or in the
  // completion slot that ring 0 expects next.
  void expect_writes(uint64_t result, uint64_t length, uint64_t completion) {
    result_ = result;
    length_ = length;
    completion_ = completion;
  }
  void on_aw(uint64_t addr, unsigned beats, uint64_t cycle) override {
    if (addr >= kCqBase && addr < kCqBase + 16 * 16) completions_++;
    Bench::on_aw(addr, beats, cycle);
  }
  void on_w_byte(uint64_t burst_addr, uint64_t addr, uint8_t value, uint64_t cycle) override {
    bool in_result = addr >= result_ && addr < result_ + length_;
    bool in_completion = addr >= completion_ && addr < completion_ + 16;
    if (!in_result && !in_completion && !stray_++) first_stray_ = addr;
    Bench::on_w_byte(burst_addr, addr, value, cycle);
  }
  unsigned completions() const { return completions_; }
  unsigned stray_bytes() const { return stray_; }
  uint64_t first_stray() const { return first_stray_; }

 private:
  std::vector<std::string> messages_;
  unsigned count_ = 0;
  uint64_t result_ = 0, length_ = 0, completion_ = 0;
  unsigned completions_ = 0, stray_ = 0;
  uint64_t first_stray_ = 0;
};

// JOBS

struct Spec {
  uint8_t opcode = OP_MODEXP;
  unsigned s = 2;
  unsigned window = 1;
  unsigned x_bits = 64;
  unsigned y_bits = 64;                 // MULTIEXP
  unsigned p_bits = 64, q_bits = 64;    // CRT
  bool fold = false;
  bool r2n = true;
  uint64_t seed = 1;
  std::string label;
};

BigNum random_modulus(unsigned s, std::mt19937_64& rng) {
  BigNum n = BigNum::random_bits(64 * s, rng);
  if (!n.bit(64 * s - 1)) n = BigNum::add(n, BigNum::power_of_two(64 * s - 1));
  if (!n.is_odd()) n = BigNum::add(n, BigNum(1));
  if (n.bit_length() > 64 * s) n = BigNum::sub(n, BigNum(2));
  return n;
}

Descriptor build(Bench& bench, const Spec& spec) {
  std::mt19937_64 rng(spec.seed * 7 + 3);
  const size_t length = 8ull * spec.s;
  uint64_t next = kDataBase;
  auto place = [&](const std::vector<uint8_t>& bytes) {
    uint64_t addr = next;
    bench.mem().write_bytes(addr, bytes);
    next = (addr + bytes.size() + 64) & ~15ull;
    return addr;
  };

  if (spec.opcode == OP_CRT) {
    KeyRequest request;
    request.p_bits = spec.p_bits;
    request.q_bits = spec.q_bits;
    CrtKey key = make_crt_key(rng, request);
    tb::Placer placer(bench, true, kDataBase);
    tb::CrtSpec crt = tb::crt_spec(key, BigNum::random_below(key.n, rng), spec.window,
                                   spec.r2n ? FLAG_R2N | FLAG_R2P | FLAG_R2Q : 0);
    crt.align = 0;
    crt.result_align = 0;
    Descriptor d = tb::build_crt(bench, placer, crt);
    bench.mem().write_bytes(d.ptr(D_PTR_RESULT), std::vector<uint8_t>(8ull * d.n_words(), kResultFill));
    return d;
  }

  // FOLD takes N = 2^(64 s) − c with c below 2^31
  BigNum n = spec.fold ? BigNum::sub(BigNum::power_of_two(64 * spec.s), BigNum((rng() & 0x7fffffffull) | 1))
                       : random_modulus(spec.s, rng);
  const bool exponent = spec.opcode == OP_MODEXP || spec.opcode == OP_MULTIEXP;
  Descriptor d;
  d.set(D_OPCODE, 1, spec.opcode);
  d.set(D_FLAGS, 1, (spec.r2n ? FLAG_R2N : 0) | (spec.fold ? FLAG_FOLD : 0));
  d.set(D_WINDOW, 1, spec.window);
  d.set(D_TAG, 4, rng() & 0xffffffff);
  d.set(D_NWORDS, 2, spec.s);
  d.set(D_XBITS, 2, exponent ? spec.x_bits : 0);
  if (spec.opcode == OP_MULTIEXP) d.set(D_YBITS, 2, spec.y_bits);
  d.set(D_PTR_N, 8, place(n.to_be(length)));
  d.set(D_PTR_A, 8, place(BigNum::random_below(n, rng).to_be(length)));
  if (spec.opcode == OP_MODMUL || spec.opcode == OP_MULTIEXP)
    d.set(D_PTR_B, 8, place(BigNum::random_below(n, rng).to_be(length)));
  if (exponent) {
    BigNum x = BigNum::random_bits(spec.x_bits, rng);
    if (!x.bit(spec.x_bits - 1)) x = BigNum::add(x, BigNum::power_of_two(spec.x_bits - 1));
    d.set(D_PTR_X, 8, place(x.to_be((spec.x_bits + 7) / 8)));
  }
  if (spec.opcode == OP_MULTIEXP) {
    BigNum y = BigNum::random_bits(spec.y_bits, rng);
    if (!y.bit(spec.y_bits - 1)) y = BigNum::add(y, BigNum::power_of_two(spec.y_bits - 1));
    d.set(D_PTR_Y, 8, place(y.to_be((spec.y_bits + 7) / 8)));
  }
  if (spec.r2n) d.set(D_PTR_R2N, 8, place(r_squared(n, spec.s).to_be(length)));
  d.set(D_PTR_RESULT, 8, place(std::vector<uint8_t>(length, kResultFill)));
  return d;
}

using tb::watchdog_bound;

struct Flip {
  int point = -1;
  int bit = 0;
  int word = 0;
  uint64_t cycle = 0;
  uint64_t repeat = 1;  // cycles in a row with the same flip
};

struct Run {
  bool completed = false;
  uint8_t status = 0;
  uint8_t flags = 0;
  bool written = false;       // some result byte written
  bool complete_write = false;  // every result byte written once
  bool wrong = false;         // a written byte differs from the model
  std::array<uint32_t, 7> counters{};
  uint64_t fetch_cycle = 0, end_cycle = 0;
  int ctx = -1;
  bool flip_made = true;  // exactly one flip, held after its release
  unsigned bench_errors = 0;
  std::string first_error;
  uint64_t done_cycle = 0;      // completion response, or the cycle limit
  // control set only
  unsigned completions = 0;     // completion writes to ring 0
  unsigned stray_bytes = 0;     // bytes written outside the result and the completion slot
  uint64_t first_stray = 0;
  bool idle = false;            // STATUS.IDLE at the end
  std::string record_fault;     // first field of the completion that differs
};

// The first field of the completion record that the model does not allow, or
// empty. A fault status stands in for the model's when a detection ended the job.
std::string check_record(const Job& job) {
  const Completion& rec = job.record;
  const uint8_t expected = job.expect.status;
  const bool fault_status = rec.status >= ST_FAULT_RESIDUE && rec.status <= ST_FAULT_WATCHDOG;
  char text[160];
  text[0] = 0;
  int64_t span = int64_t(job.cpl_aw_cycle - job.fetch_cycle);
  int64_t tolerance = 32 + std::max(0, int(job.fetch_wait) - 16) + std::max(0, int(job.cpl_wait) - 16);
  if (rec.tag != job.desc.tag())
    snprintf(text, sizeof text, "TAG %08x, expected %08x", rec.tag, job.desc.tag());
  else if (rec.index != job.slot)
    snprintf(text, sizeof text, "INDEX %u, expected %u", rec.index, job.slot);
  else if (rec.status != expected && !fault_status)
    snprintf(text, sizeof text, "STATUS %s, expected %s", status_name(rec.status), status_name(expected));
  else if ((rec.flags & ~1u) != job.expected_flags)
    snprintf(text, sizeof text, "FLAGS %02x", rec.flags);
  else if (rec.reserved != 0)
    snprintf(text, sizeof text, "reserved word %08x", rec.reserved);
  else if (std::llabs(int64_t(rec.cycles) - span) > tolerance)
    snprintf(text, sizeof text, "CYCLES %u against a port span of %lld", rec.cycles, (long long)span);
  return text;
}

Run run_job(const Spec& spec, const Flip& flip, bool checks_off, uint64_t cycle_limit, bool control = false) {
  t_flip = FlipState();
  t_flip.point = flip.point;
  t_flip.cycle = flip.cycle;
  t_flip.last = flip.cycle + flip.repeat - 1;
  t_flip.bit = flip.bit;
  t_flip.word = flip.word;
  t_flip.checks_off = checks_off;

  BenchOptions options;
  options.seed = spec.seed;
  QuietBench bench(options);
  bench.reset(8);
  RingSetup ring;
  ring.sq_base = kSqBase;
  ring.cq_base = kCqBase;
  bench.setup_ring(0, ring);
  bench.enable(true);
  Descriptor d = build(bench, spec);
  int id = bench.add_job(0, d, spec.label);
  bench.expect_writes(d.ptr(D_PTR_RESULT), 8ull * d.n_words(), kCqBase);

  Run run;
  const uint64_t start = bench.cycle();
  bench.run_until([&] { return bench.jobs()[id].completed; }, cycle_limit);
  run.done_cycle = bench.cycle();

  // After a completion the control set runs on until STATUS.IDLE, to see a
  // second completion or a stray write.
  if (control && !bench.stuck()) {
    const uint64_t tail_end = std::max(start + cycle_limit, bench.cycle() + 4096);
    bool completed = bench.jobs()[id].completed;
    while (!bench.stuck()) {
      run.idle = (bench.reg_read(R_STATUS) & 1) != 0;
      if (run.idle || !completed || bench.cycle() >= tail_end) break;
      bench.run_until([] { return false; }, 256);
    }
  }
  const Job& job = bench.jobs()[id];
  run.completed = job.completed;
  run.status = job.record.status;
  run.flags = job.record.flags;
  run.fetch_cycle = job.fetch_cycle;
  run.end_cycle = job.cpl_aw_cycle;
  run.ctx = t_flip.job_ctx;
  run.flip_made = flip.point < 0       ? t_flip.applied == 0
                  : flip.repeat == 1 ? t_flip.applied == 1 && t_flip.held
                                     : t_flip.applied >= 1 && t_flip.held;
  const size_t length = 8ull * spec.s;
  std::vector<uint8_t> written = bench.mem().read_bytes(d.ptr(D_PTR_RESULT), length);
  run.complete_write = job.result_seen.size() == length;
  for (size_t i = 0; i < job.result_seen.size(); i++) {
    if (job.result_seen[i]) run.written = true;
    if (job.result_seen[i] != 1) run.complete_write = false;
    if (job.result_seen[i] && written[i] != job.expect.result[i]) run.wrong = true;
  }
  // A byte changed in memory without a tracked write is also a wrong result.
  if (job.result_seen.size() != length) run.complete_write = false;
  for (size_t i = 0; i < length && i < job.result_seen.size(); i++) {
    if (!job.result_seen[i] && written[i] != kResultFill) run.wrong = true;
  }
  if (!bench.stuck()) {
    for (unsigned i = 0; i < 7; i++) run.counters[i] = bench.reg_read(R_CNT_FIRST + 4 * i);
  }
  run.bench_errors = bench.quiet_errors();
  run.completions = bench.completions();
  run.stray_bytes = bench.stray_bytes();
  run.first_stray = bench.first_stray();
  if (job.completed) run.record_fault = check_record(job);
  g_cycles += bench.cycle();
  if (!bench.messages().empty()) run.first_error = bench.messages()[0];
  return run;
}

// A detection that ends or retries a job: every counter but corrected ECC,
// a fault status, or the RETRIED flag.
bool detected(const Run& run) {
  for (unsigned i = 1; i < 7; i++) {
    if (run.counters[i]) return true;
  }
  return (run.completed && run.status >= ST_FAULT_RESIDUE && run.status <= ST_FAULT_WATCHDOG) || (run.flags & 1);
}

bool result_good(const Run& run) {
  return run.completed && run.status == ST_OK && run.complete_write && !run.wrong;
}

// What the control set also counts as an escape, or empty
std::string control_escape(const Run& run) {
  char text[160];
  if (run.stray_bytes) {
    snprintf(text, sizeof text, "%u bytes written outside the result and the completion slot, the first at 0x%llx",
             run.stray_bytes, (unsigned long long)run.first_stray);
    return text;
  }
  if (run.completions > 1) return std::to_string(run.completions) + " completions written";
  if (!run.completed && run.idle) return "completion lost, STATUS.IDLE set";
  if (!run.record_fault.empty()) return "completion " + run.record_fault;
  return "";
}

// CAMPAIGN

struct Golden {
  Spec spec;
  Run run;
  uint64_t limit = 0;
};

struct Record {
  unsigned index = 0;
  unsigned golden = 0;
  Flip flip;
  Outcome outcome = MASKED;
  bool changes = false;   // result-changing by the checks-off rerun
  bool corrected = false;  // corrected ECC counted
  bool bad_rerun = false;  // a detection got through the held-off checks
  bool not_made = false;   // the flip was not made as asked
  std::string escape;      // control set: why the flip counts as an escape
  Run normal, rerun;
};

struct Options {
  std::string seed_name = "merlin";
  FlipSet set = kDefaultSet;
  unsigned flips = 200;
  unsigned jobs = 2;
  double seconds = 0;  // no new flip is started after this wall time, 0 for none
  unsigned smin = 2;
  unsigned smax = 8;
  unsigned x_bits = 64;
  double target = 0.999;
  bool verbose = false;
  int only = -1;  // run this flip index alone
};

std::vector<Spec> make_pool(const Options& options) {
  std::vector<Spec> pool;
  uint64_t base = seed_of(options.seed_name);
  for (unsigned s = options.smin; s <= options.smax; s++) {
    for (unsigned w = 1; w <= 5; w++) {
      Spec spec;
      spec.opcode = OP_MODEXP;
      spec.s = s;
      spec.window = w;
      spec.x_bits = options.x_bits;
      spec.r2n = (s + w) % 2;
      spec.seed = base + 1000 * s + w;
      spec.label = "modexp s=" + std::to_string(s) + " w=" + std::to_string(w);
      pool.push_back(spec);
    }
    Spec spec;
    spec.opcode = OP_MODMUL;
    spec.s = s;
    spec.window = 1 + s % 5;
    spec.r2n = s % 2;
    spec.seed = base + 1000 * s + 17;
    spec.label = "modmul s=" + std::to_string(s);
    pool.push_back(spec);

    // one MULTIEXP, one FOLD MODEXP and one CRT per length
    Spec multi;
    multi.opcode = OP_MULTIEXP;
    multi.s = s;
    multi.window = 1 + s % 2;
    multi.x_bits = options.x_bits;
    multi.y_bits = options.x_bits / 2 + 1;
    multi.r2n = !(s % 2);
    multi.seed = base + 1000 * s + 23;
    multi.label = "multiexp s=" + std::to_string(s) + " w=" + std::to_string(multi.window);
    pool.push_back(multi);

    Spec fold;
    fold.opcode = OP_MODEXP;
    fold.fold = true;
    fold.s = s;
    fold.window = 2 + s % 3;
    fold.x_bits = options.x_bits;
    fold.r2n = false;
    fold.seed = base + 1000 * s + 29;
    fold.label = "fold modexp s=" + std::to_string(s) + " w=" + std::to_string(fold.window);
    pool.push_back(fold);

    Spec crt;
    crt.opcode = OP_CRT;
    crt.s = s;
    crt.p_bits = 64 * (s / 2);
    crt.q_bits = 64 * (s - s / 2);
    crt.window = 2 + s % 4;
    crt.r2n = s % 2;
    crt.seed = base + 1000 * s + 31;
    crt.label = "crt s=" + std::to_string(s) + " w=" + std::to_string(crt.window);
    pool.push_back(crt);
  }
  return pool;
}

Flip choose_flip(std::mt19937_64& rng, const Golden& golden, const std::vector<std::vector<int>>& by_class) {
  Flip flip;
  int point_class = int(rng() % (kDefaultSet.end_class - kDefaultSet.first_class));
  const std::vector<int>& points = by_class[point_class];
  const unsigned length = golden.spec.s + 1;
  if (point_class == CL_STORE) {
    // the two banks of the job's context
    int ctx = golden.run.ctx < 0 ? 0 : golden.run.ctx;
    flip.point = points[(2 * ctx + rng() % 2) % points.size()];
    std::vector<unsigned> words = live_store_words(length, golden.spec.opcode, golden.spec.fold);
    flip.word = int(words[rng() % words.size()]);
  } else {
    flip.point = points[rng() % points.size()];
  }
  const Point& point = g_points[flip.point];
  flip.bit = int(rng() % unsigned(point.width));
  if (point_class == CL_BUFFER) flip.word = int(rng() % std::min(unsigned(point.depth), 2 * length + 2));
  if (point_class == CL_WRAP && point.depth) flip.word = int(rng() % unsigned(point.depth));
  uint64_t span = golden.run.end_cycle - golden.run.fetch_cycle;
  flip.cycle = golden.run.fetch_cycle + rng() % span;
  return flip;
}

// A register of the job's own context and ring, or of the whole unit. One
// flip in four into a per-context or per-ring register goes to an idle copy,
// where a flip can start work that no job asked for.
Flip choose_control_flip(std::mt19937_64& rng, const Golden& golden, const std::vector<std::vector<int>>& by_class) {
  Flip flip;
  const int point_class = kControlSet.first_class + int(rng() % (kControlSet.end_class - kControlSet.first_class));
  const int ctx = golden.run.ctx < 0 ? 0 : golden.run.ctx;
  std::vector<int> own, idle;
  for (int p : by_class[point_class]) {
    const Point& point = g_points[p];
    if (point.scope == SC_UNIT || (point.scope == SC_CTX && point.copy == ctx) || (point.scope == SC_RING && point.copy == 0))
      own.push_back(p);
  }
  flip.point = own[rng() % own.size()];
  if (g_points[flip.point].scope != SC_UNIT && rng() % 4 == 0) {
    for (int p : by_class[point_class]) {
      if (p != flip.point && g_points[p].row == g_points[flip.point].row) idle.push_back(p);
    }
    if (!idle.empty()) flip.point = idle[rng() % idle.size()];
  }
  const Point& point = g_points[flip.point];
  flip.bit = int(rng() % unsigned(point.width));
  if (point.depth) flip.word = int(rng() % unsigned(point.depth));
  uint64_t span = golden.run.done_cycle - golden.run.fetch_cycle;
  flip.cycle = golden.run.fetch_cycle + rng() % span;
  return flip;
}

void classify(Record& record, const Golden& golden, bool control) {
  const Run& normal = record.normal;
  record.corrected = normal.counters[0] != 0;
  bool hung = !normal.completed;
  if (control) record.escape = control_escape(normal);
  if (!record.escape.empty()) {
    record.outcome = ESCAPED;
  } else if (normal.wrong || (normal.completed && normal.status == ST_OK && !result_good(normal))) {
    record.outcome = ESCAPED;
  } else if (detected(normal)) {
    record.outcome = CAUGHT;
  } else if (hung) {
    record.outcome = HUNG;
  } else if (result_good(normal)) {
    record.outcome = MASKED;
  } else {
    // no detection, no wrong bytes, but not a good completion either
    record.outcome = ESCAPED;
  }
  (void)golden;
}

std::string describe(const Record& r, const std::vector<Golden>& pool) {
  const Point& point = g_points[r.flip.point];
  char text[400];
  snprintf(text, sizeof text, "flip %u: %s bit %d%s cycle %llu (%llu after fetch), job %s", r.index, point.name.c_str(),
           r.flip.bit, point.depth ? (" word " + std::to_string(r.flip.word)).c_str() : "",
           (unsigned long long)r.flip.cycle, (unsigned long long)(r.flip.cycle - pool[r.golden].run.fetch_cycle),
           pool[r.golden].spec.label.c_str());
  return text;
}

std::string counters(const Run& run) {
  static const char* const names[7] = {"ECC_COR", "ECC_UNC", "RESIDUE", "RANGE", "VERIFY", "WDOG", "RETRY"};
  std::string text;
  for (unsigned i = 0; i < 7; i++) {
    if (run.counters[i]) text += (text.empty() ? "CNT_" : " CNT_") + std::string(names[i]) + "=" + std::to_string(run.counters[i]);
  }
  return text.empty() ? "no counter" : text;
}

std::string seen(const Run& run) {
  std::string text = run.completed ? std::string("completed ") + status_name(run.status) : "no completion";
  if (run.flags & 1) text += " RETRIED";
  text += run.written ? (run.wrong ? ", wrong result written" : ", result written") : ", no result written";
  return text;
}

int campaign(const Options& options) {
  const auto start = std::chrono::steady_clock::now();
  const FlipSet& set = options.set;
  const bool control = set.first_class == kControlSet.first_class;
  std::vector<Spec> specs = make_pool(options);
  std::vector<Golden> pool(specs.size());
  unsigned failures = 0;
  if (specs.empty()) {
    printf("FAIL no job between --smin %u and --smax %u\n", options.smin, options.smax);
    printf("faults: 0 passed, 1 failed\n");
    return 1;
  }

  // GOLDEN RUNS
  // Each job runs once without a flip. It must complete OK with the model's
  // result, and its span from descriptor fetch to completion is where flips go.
  {
    std::atomic<unsigned> next{0};
    std::vector<std::thread> workers;
    for (unsigned j = 0; j < options.jobs; j++) {
      workers.emplace_back([&] {
        for (unsigned i = next++; i < pool.size(); i = next++) {
          pool[i].spec = specs[i];
          pool[i].run = run_job(specs[i], Flip(), false, 4000000, control);
        }
      });
    }
    for (auto& w : workers) w.join();
  }
  for (Golden& golden : pool) {
    const Run& run = golden.run;
    if (!result_good(run) || detected(run) || run.bench_errors || run.ctx < 0 || !run.flip_made) {
      printf("FAIL golden %s: %s, %u bench errors%s%s\n", golden.spec.label.c_str(), seen(run).c_str(),
             run.bench_errors, run.first_error.empty() ? "" : ", first: ", run.first_error.c_str());
      failures++;
    } else if (control && (!control_escape(run).empty() || run.completions != 1 || !run.idle)) {
      printf("FAIL golden %s: %s%s\n", golden.spec.label.c_str(),
             run.idle ? "" : "STATUS.IDLE clear after the completion ", control_escape(run).c_str());
      failures++;
    }
    uint64_t span = run.end_cycle - run.fetch_cycle;
    Descriptor d;
    d.set(D_OPCODE, 1, golden.spec.opcode);
    d.set(D_FLAGS, 1, golden.spec.r2n ? FLAG_R2N : 0);
    d.set(D_WINDOW, 1, golden.spec.window);
    d.set(D_NWORDS, 2, golden.spec.s);
    d.set(D_XBITS, 2, golden.spec.opcode == OP_MODEXP ? golden.spec.x_bits : 0);
    // Two attempts, each within the watchdog bound, and the retry's reload.
    // The bound here follows the MODEXP and MODMUL schedules, so the other
    // jobs get forty clean spans, well above their bound at these lengths.
    const bool plain_schedule = (golden.spec.opcode == OP_MODEXP || golden.spec.opcode == OP_MODMUL) && !golden.spec.fold;
    const uint64_t bound = plain_schedule ? std::max(watchdog_bound(d), span) : std::max(watchdog_bound(d), 40 * span);
    golden.limit = run.fetch_cycle + 2 * bound + span + 20000;
  }
  if (failures) {
    printf("golden runs failed, no flips made\n");
    printf("faults: 0 passed, %u failed\n", failures);
    return 1;
  }

  std::vector<std::vector<int>> by_class(NUM_CLASS);
  for (size_t i = 0; i < g_points.size(); i++) {
    if (g_points[i].point_class >= 0 && g_points[i].width > 0) by_class[g_points[i].point_class].push_back(int(i));
  }
  for (int c = set.first_class; c < set.end_class; c++) {
    if (by_class[c].empty()) {
      printf("FAIL no injection point declared in class %s\n", kClassName[c]);
      printf("faults: 0 passed, 1 failed\n");
      return 1;
    }
  }
  for (const std::string& clash : g_point_clashes) {
    printf("FAIL one point number declared for %s\n", clash.c_str());
    failures++;
  }
  auto point_named = [](const std::string& name) {
    for (size_t i = 0; i < g_points.size(); i++) {
      if (g_points[i].name == name) return int(i);
    }
    return -1;
  };

  // INJECTION SELF-TEST
  // The same bit of a register that every row passes through, flipped in
  // every cycle of the first job's span, must be detected or change the
  // result. Otherwise flips do not reach the design.
  for (const char* name : {"pe0.word_reg", "pe0.u_ab.sum_lo_reg", "pe0.high3_reg", "wrap.out_b_reg"}) {
    if (control) break;
    int point = point_named(name);
    const Golden& golden = pool[0];
    Flip flip;
    flip.point = point;
    flip.bit = 3;
    flip.cycle = golden.run.fetch_cycle;
    flip.repeat = golden.run.end_cycle - golden.run.fetch_cycle;
    Run run = point < 0 ? Run() : run_job(golden.spec, flip, false, golden.limit);
    bool reached = point >= 0 && run.flip_made && (detected(run) || !result_good(run));
    printf("%s self-test: %s bit 3 in every cycle of %s: %s, %s\n", reached ? "PASS" : "FAIL", name,
           golden.spec.label.c_str(), point < 0 ? "no such point" : seen(run).c_str(),
           counters(run).c_str());
    if (!reached) failures++;
  }
  // In the control set, one flip of the ring's tag and one of the job's
  // result pointer, halfway through the first job, must be detected or be
  // seen as an escape. Otherwise flips or the control checks do not work.
  const struct {
    std::string name;
    int bit;
  } control_tests[] = {{"ring.ring0.tag_reg", 3},
                       {"seq.ctx" + std::to_string(std::max(pool[0].run.ctx, 0)) + ".u_job.ptr_result_reg", 20}};
  for (const auto& test : control_tests) {
    if (!control) break;
    const Golden& golden = pool[0];
    Flip flip;
    flip.point = point_named(test.name);
    flip.bit = test.bit;
    flip.cycle = (golden.run.fetch_cycle + golden.run.done_cycle) / 2;
    Run run = flip.point < 0 ? Run() : run_job(golden.spec, flip, false, golden.limit, true);
    bool reached = flip.point >= 0 && run.flip_made && (detected(run) || !control_escape(run).empty());
    printf("%s self-test: %s bit %d at cycle %llu of %s: %s%s%s\n", reached ? "PASS" : "FAIL", test.name.c_str(),
           test.bit, (unsigned long long)flip.cycle, golden.spec.label.c_str(),
           flip.point < 0 ? "no such point" : seen(run).c_str(), control_escape(run).empty() ? "" : ", ",
           control_escape(run).c_str());
    if (!reached) failures++;
  }
  if (failures) {
    printf("faults: 0 passed, %u failed\n", failures);
    return 1;
  }

  size_t points = 0;
  for (int c = set.first_class; c < set.end_class; c++) points += by_class[c].size();
  printf("seed %s, %u flips, %zu jobs, %zu points (", options.seed_name.c_str(), options.flips, pool.size(), points);
  for (int c = set.first_class; c < set.end_class; c++)
    printf("%s%s %zu", c > set.first_class ? ", " : "", kClassName[c], by_class[c].size());
  printf(")\n");
  fflush(stdout);

  // FLIPS
  std::vector<Record> records(options.only >= 0 ? 1 : options.flips);
  const uint64_t base = seed_of(options.seed_name);
  {
    std::atomic<unsigned> next{0}, done{0};
    std::vector<std::thread> workers;
    auto elapsed = [&] { return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count(); };
    for (unsigned j = 0; j < options.jobs; j++) {
      workers.emplace_back([&] {
        for (;;) {
          // Indices are taken in order, so a run stopped by the time limit
          // leaves exactly a prefix of the flips done.
          if (options.seconds > 0 && elapsed() > options.seconds) break;
          unsigned i = next++;
          if (i >= records.size()) break;
          Record& r = records[i];
          unsigned index = options.only >= 0 ? unsigned(options.only) : i;
          std::mt19937_64 rng(base ^ (0x9e3779b97f4a7c15ull * (index + 1)));
          r.index = index;
          r.golden = unsigned(rng() % pool.size());
          const Golden& golden = pool[r.golden];
          r.flip = control ? choose_control_flip(rng, golden, by_class) : choose_flip(rng, golden, by_class);
          r.normal = run_job(golden.spec, r.flip, false, golden.limit, control);
          r.not_made = !r.normal.flip_made;
          classify(r, golden, control);
          // The rerun with the checks held off decides whether the flip changes
          // the result. Without a detection the two runs are the same.
          if (r.outcome == CAUGHT) {
            uint64_t span = golden.run.end_cycle - golden.run.fetch_cycle;
            r.rerun = run_job(golden.spec, r.flip, true, golden.run.fetch_cycle + 3 * span + 5000, control);
            r.changes = !result_good(r.rerun) || (control && !control_escape(r.rerun).empty());
            r.bad_rerun = detected(r.rerun);
            r.not_made = r.not_made || !r.rerun.flip_made;
          } else {
            r.changes = r.outcome != MASKED;
          }
          unsigned finished = ++done;
          if (control && (r.outcome == ESCAPED || r.outcome == HUNG)) {
            std::lock_guard<std::mutex> guard(g_points_lock);
            printf("  %s %s: %s\n", r.outcome == ESCAPED ? "escape" : "hang", describe(r, pool).c_str(),
                   r.escape.empty() ? seen(r.normal).c_str() : r.escape.c_str());
            fflush(stdout);
          }
          if (finished % (control ? 100 : 500) == 0) {
            std::lock_guard<std::mutex> guard(g_points_lock);
            printf("  %u flips done, %.0f s\n", finished, elapsed());
            fflush(stdout);
          }
        }
      });
    }
    for (auto& w : workers) w.join();
    if (next.load() < records.size()) {
      printf("FAIL time limit of %.0f s reached after the first %u of %zu flips\n", options.seconds, next.load(),
             records.size());
      records.resize(next.load());
      failures++;
    }
  }

  // SUMMARY
  unsigned count[NUM_CLASS][NUM_OUTCOME] = {};
  unsigned changing[NUM_CLASS] = {}, caught_changing[NUM_CLASS] = {}, corrected[NUM_CLASS] = {};
  unsigned passed = 0, failed = failures, bad_reruns = 0;
  std::map<std::string, std::array<unsigned, 2>> by_register;  // escapes and hangs
  for (const Record& r : records) {
    int c = g_points[r.flip.point].point_class;
    count[c][r.outcome]++;
    changing[c] += r.changes;
    caught_changing[c] += r.changes && r.outcome == CAUGHT;
    corrected[c] += r.corrected;
    if (r.not_made) {
      printf("FAIL %s: the flip was not made or not held after its release\n", describe(r, pool).c_str());
      failed++;
    } else if (r.bad_rerun) {
      printf("FAIL %s: detection with the checks held off (%s)\n", describe(r, pool).c_str(), seen(r.rerun).c_str());
      bad_reruns++;
      failed++;
    } else if (r.outcome == ESCAPED || r.outcome == HUNG) {
      printf("FAIL %s: %s, expected a detection or the model's result\n", describe(r, pool).c_str(),
             r.escape.empty() ? seen(r.normal).c_str() : (r.escape + ", " + seen(r.normal)).c_str());
      by_register[g_points[r.flip.point].name][r.outcome == HUNG]++;
      failed++;
    } else {
      passed++;
    }
    if (r.outcome == CAUGHT && !r.normal.completed)
      printf("NOTE %s: detected (%s) but no completion within %llu cycles\n", describe(r, pool).c_str(),
             counters(r.normal).c_str(), (unsigned long long)pool[r.golden].limit);
    if (options.verbose)
      printf("  %s: %s%s, %s, %s\n", describe(r, pool).c_str(), kOutcomeName[r.outcome],
             r.changes ? " result-changing" : "", seen(r.normal).c_str(), counters(r.normal).c_str());
  }

  printf("\n%-14s %7s %7s %7s %7s %7s %9s %9s\n", "class", "flips", "caught", "masked", "escaped", "hung",
         "changing", "corrected");
  unsigned total[NUM_OUTCOME] = {}, total_changing = 0, total_caught_changing = 0, total_corrected = 0;
  for (int c = set.first_class; c < set.end_class; c++) {
    unsigned flips = 0;
    for (int o = 0; o < NUM_OUTCOME; o++) {
      flips += count[c][o];
      total[o] += count[c][o];
    }
    total_changing += changing[c];
    total_caught_changing += caught_changing[c];
    total_corrected += corrected[c];
    printf("%-14s %7u %7u %7u %7u %7u %9u %9u\n", kClassName[c], flips, count[c][CAUGHT], count[c][MASKED],
           count[c][ESCAPED], count[c][HUNG], changing[c], corrected[c]);
  }
  printf("%-14s %7zu %7u %7u %7u %7u %9u %9u\n", "all", records.size(), total[CAUGHT], total[MASKED], total[ESCAPED],
         total[HUNG], total_changing, total_corrected);

  double fraction = total_changing ? double(total_caught_changing) / total_changing : 0.0;
  bool met = total_changing && fraction >= options.target;
  if (control) {
    // Escapes and hangs fail above, and the requirement's target applies to the default set only.
    printf("control set: caught %u of %u result-changing flips (%.2f %%)\n", total_caught_changing, total_changing,
           100.0 * fraction);
    if (!by_register.empty()) printf("\n%-48s %7s %7s\n", "register", "escaped", "hung");
    for (const auto& entry : by_register)
      printf("%-48s %7u %7u\n", entry.first.c_str(), entry.second[0], entry.second[1]);
  } else {
    printf("caught %u of %u result-changing flips: %.2f %%, target %.1f %%: %s\n", total_caught_changing,
           total_changing, 100.0 * fraction, 100.0 * options.target,
           !total_changing ? "FAIL (no result-changing flip)" : met ? "met" : "MISSED");
    if (met) passed++;
    else failed++;
  }
  printf("%llu cycles simulated in %.0f s\n", (unsigned long long)g_cycles.load(),
         std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count());
  printf("faults: %u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Options options;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&]() -> std::string { return i + 1 < argc ? argv[++i] : ""; };
    if (arg == "--seed") options.seed_name = value();
    else if (arg == "--flips") options.flips = unsigned(std::stoul(value()));
    else if (arg == "--jobs") options.jobs = std::max(1u, unsigned(std::stoul(value())));
    else if (arg == "--smin") options.smin = std::min(8u, std::max(2u, unsigned(std::stoul(value()))));
    else if (arg == "--smax") options.smax = std::min(8u, std::max(2u, unsigned(std::stoul(value()))));
    else if (arg == "--xbits") options.x_bits = std::min(1024u, std::max(8u, unsigned(std::stoul(value()))));
    else if (arg == "--verbose") options.verbose = true;
    else if (arg == "--set") {
      std::string name = value();
      if (name == kControlSet.name) options.set = kControlSet;
      else if (name != kDefaultSet.name) {
        printf("unknown flip set %s\n", name.c_str());
        printf("faults: 0 passed, 1 failed\n");
        return 1;
      }
    } else if (arg == "--seconds") options.seconds = std::stod(value());
    else if (arg == "--only") options.only = int(std::stoul(value()));
    else if (arg.rfind("+", 0) == 0) continue;
    else {
      printf("unknown argument %s\n", arg.c_str());
      printf("faults: 0 passed, 1 failed\n");
      return 1;
    }
  }
  return campaign(options);
}
