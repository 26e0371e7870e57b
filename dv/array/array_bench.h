#ifndef OZP_ARRAY_BENCH_H
#define OZP_ARRAY_BENCH_H

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vozp_mont_array.h"
#include "array_chain.h"
#include "array_ref.h"
#include "verilated.h"

#ifndef TB_NUM_PE
#error "define TB_NUM_PE to the NUM_PE the model is built with"
#endif

constexpr int kNumPe = TB_NUM_PE;
constexpr int kNumSlot = 2;
constexpr int kWordWidth = 64;
constexpr int kStoreLatency = 3;
constexpr int kSkewBudget = 4;  // row-to-row skew D of the specification
constexpr uint64_t kFreeTimeout = 2048;
constexpr uint64_t kZeroCycles = 256;   // architecture: buffers zeroed in 256 cycles before slot_free
constexpr int kMaxMessages = 12;
constexpr int kResponseRows = 8;
constexpr int kDetRange = 2;
constexpr int kMaxLen = 65;
constexpr double kBusyTarget17 = 0.965;  // interleaved 17-word CRT halves
constexpr double kBusyTarget33 = 0.993;  // interleaved 33-word CRT halves
constexpr double kBoundaryBudget = 4.0;  // cycles a product boundary may add to a chain alone
constexpr int kBusyShort = 12;           // products per chain, shorter busy run
constexpr int kBusyLong = 36;            // products per chain, longer busy run

// SIGNAL ACCESS
inline uint64_t low_mask(int width) { return width >= 64 ? ~0ull : (1ull << width) - 1; }

template <typename T>
uint64_t get_bits(const T& signal, int lsb, int width) {
  return (static_cast<uint64_t>(signal) >> lsb) & low_mask(width);
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& signal, int lsb, int width) {
  uint64_t result = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((signal[bit / 32] >> (bit % 32)) & 1u) result |= 1ull << i;
  }
  return result;
}

template <typename T>
void set_bits(T& signal, int lsb, int width, uint64_t value) {
  uint64_t mask = low_mask(width) << lsb;
  uint64_t current = static_cast<uint64_t>(signal);
  signal = static_cast<T>((current & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
void set_bits(VlWide<N>& signal, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u)
      signal[bit / 32] |= mask;
    else
      signal[bit / 32] &= ~mask;
  }
}

// Low 128 bits in hex, enough to tell results apart in a log line.
inline std::string tail_hex(const Num& value) {
  std::string text = value.hex();
  return text.size() > 32 ? text.substr(text.size() - 32) : text;
}

struct FlushPlan {
  bool armed = false;
  int after_product = 0;  // flush once this many products are accepted
  int delay = 0;          // cycles after that
  bool check_busy = false;
  bool withdraw = false;  // drop a presented command in the flush cycle, as the sequencer does
  bool at_last_written = false;  // flush in the cycle the last product counts as written
  uint64_t due_cycle = 0;
  bool due_known = false;
};

struct SlotState {
  std::deque<std::shared_ptr<Chain>> queue;  // chains still to run
  std::shared_ptr<Chain> issuing;            // chain whose commands are being sent
  std::shared_ptr<Chain> active;             // START accepted, no chain_done or flush yet
  std::shared_ptr<Chain> finishing;          // ended, slot_free not yet seen
  uint64_t finish_cycle = 0;
  std::vector<uint64_t> commands;
  size_t next_command = 0;
  bool presenting = false;
  uint64_t presented = 0;

  int gap_percent = 0;
  bool early_start = false;
  bool hold = false;
  FlushPlan flush;

  // requests that may still complete after a flush: valid and unanswered at the flush
  bool post_flush = false;
  bool pending_valid = false;
  bool pending_write = false;
  int pending_addr = 0;
  uint64_t pending_wdata = 0;
  uint64_t flush_cycle = 0;

  // busy freeze after a lone flush
  bool busy_watch = false;
  uint64_t busy_watch_cycle = 0;
  uint64_t busy_watch_value = 0;

  std::vector<char> readable;  // addresses this slot's chain may read
  std::vector<uint64_t> flush_latency;
};

struct Response {
  bool valid = false;
  uint64_t data = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, Rng& rng) : context_(context), rng_(rng) {
    top_ = std::make_unique<Vozp_mont_array>(context_, "top");
    memory_.assign(kStoreWords, 0);
    for (auto& word : memory_) word = rng_();
    for (auto& slot : slots_) slot.readable.assign(kStoreWords, 0);
    top_->clk = 0;
    top_->rst_n = 0;
    top_->cmd_valid = 0;
    top_->flush = 0;
    top_->sreq_ready = 0;
    top_->srsp_valid = 0;
    top_->srsp_ded = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  // TEST ACCOUNTING
  void fail(const char* format, ...) {
    failures_++;
    if (failures_ > kMaxMessages && !always_print_) return;
    char text[512];
    va_list args;
    va_start(args, format);
    vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    printf("  ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), text);
  }

  int failures() const { return failures_; }
  void clear_failures() { failures_ = 0; }
  uint64_t cycle() const { return cycle_; }
  uint64_t busy() const { return busy_; }
  Rng& rng() { return rng_; }
  SlotState& slot(int s) { return slots_[s]; }
  uint32_t slot_free() const { return top_->slot_free; }
  uint64_t bank_conflicts() const { return bank_conflicts_; }
  uint64_t source_count(int a_src, int b_src) const { return source_counts_[a_src][b_src]; }
  uint64_t fenced() const { return fenced_; }
  uint64_t plain() const { return plain_; }
  void set_backpressure(int percent) { backpressure_percent_ = percent; }
  int assertion_errors() const { return assertion_errors_; }

  // Protocol faults of the bench's own, to show that the bound checkers fire.
  void answer_late_after(int reads) { late_read_countdown_ = reads; }
  void withdraw_command_once() { withdraw_once_ = true; }

  // From the bound probe, in the low half of the cycle
  void note_last_written(int s) {
    last_written_now_ |= 1u << s;
    last_written_cycle_[s] = cycle_;
  }
  uint64_t last_written_cycle(int s) const { return last_written_cycle_[s]; }

  // RESET
  void reset(int cycles) {
    in_reset_ = true;
    for (int i = 0; i < cycles; i++) step();
    in_reset_ = false;
    for (auto& slot : slots_) {
      for (auto* chain : {&slot.issuing, &slot.active, &slot.finishing})
        if (*chain) (*chain)->aborted = true;
      slot.issuing.reset();
      slot.active.reset();
      slot.finishing.reset();
      slot.queue.clear();
      slot.commands.clear();
      slot.presenting = false;
      slot.hold = false;
      slot.flush = FlushPlan();
      slot.post_flush = false;
      slot.busy_watch = false;
      std::fill(slot.readable.begin(), slot.readable.end(), 0);
    }
    for (auto& row : responses_)
      for (auto& r : row) r = Response();
    first_after_reset_ = true;
  }

  void enqueue(int s, std::shared_ptr<Chain> chain) { slots_[s].queue.push_back(std::move(chain)); }

  bool idle() const {
    for (const auto& slot : slots_) {
      if (!slot.queue.empty() || slot.issuing || slot.active || slot.finishing) return false;
    }
    return true;
  }

  // Cycles one product of L words may take, with the slot's load and write around it.
  static uint64_t product_budget(int len) {
    uint64_t words = static_cast<uint64_t>(len);
    return (words * (words + 73) + 4 * words) * (8 / std::min(8, kNumPe)) + 4000;
  }

  // Runs until every queued chain has ended and its slot is free again. Besides the total
  // budget, a run stops when no command is accepted, no result word written and no chain
  // ended or freed for twice the longest product of the queued chains.
  bool run(uint64_t budget) {
    uint64_t limit = cycle_ + budget;
    uint64_t stall_limit = kFreeTimeout;
    for (const auto& slot : slots_) {
      for (const auto* chain : {&slot.issuing, &slot.active, &slot.finishing})
        if (*chain) stall_limit = std::max(stall_limit, 2 * product_budget((*chain)->len()));
      for (const auto& chain : slot.queue)
        stall_limit = std::max(stall_limit, 2 * product_budget(chain->len()));
    }
    progress_cycle_ = cycle_;
    while (!idle()) {
      bool over = cycle_ >= limit;
      bool stalled = cycle_ - progress_cycle_ >= stall_limit;
      if (over || stalled) {
        // the watchdog message is printed even past the message limit
        always_print_ = true;
        if (over)
          fail("watchdog: %llu cycles without finishing the queued chains",
               static_cast<unsigned long long>(budget));
        else
          fail("watchdog: no command accepted, result written or chain ended for %llu cycles",
               static_cast<unsigned long long>(stall_limit));
        always_print_ = false;
        for (int s = 0; s < kNumSlot; s++) {
          const SlotState& slot = slots_[s];
          const Chain* chain = slot.active ? slot.active.get() : slot.issuing.get();
          if (chain != nullptr)
            printf("  slot %d chain %s: %d of %zu products accepted, done %d\n", s,
                   chain->label.c_str(), chain->accepted, chain->products.size(), chain->done);
        }
        return false;
      }
      step();
    }
    return true;
  }

  void idle_cycles(int count) {
    for (int i = 0; i < count; i++) step();
  }

  // ONE CLOCK CYCLE
  void step() {
    last_written_now_ = 0;
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);

    top_->rst_n = in_reset_ ? 0 : 1;
    drive_responses();
    drive_commands();
    drive_flush();
    top_->eval();

    // ready may depend on every port's valid in the same cycle
    uint32_t valid_before = static_cast<uint32_t>(top_->sreq_valid);
    top_->sreq_ready = store_ready(valid_before);
    top_->eval();
    if (static_cast<uint32_t>(top_->sreq_valid) != valid_before)
      fail("sreq_valid changed with sreq_ready in the same cycle");

    sample();

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;

    int errors = context_->errorCount();
    if (errors != assertion_errors_) {
      fail("%d bound assertion failure(s), see above", errors - assertion_errors_);
      assertion_errors_ = errors;
    }
  }

 private:
  // STORE MODEL
  void drive_responses() {
    int row = static_cast<int>(cycle_ % kResponseRows);
    uint32_t valid = 0;
    for (int port = 0; port < kNumSlot; port++) {
      Response& r = responses_[row][port];
      uint64_t data = r.valid ? r.data : rng_();
      if (r.valid) valid |= 1u << port;
      set_bits(top_->srsp_data, port * kWordWidth, kWordWidth, data);
      r = Response();
    }
    top_->srsp_valid = valid;
    top_->srsp_ded = 0;
  }

  // One access per bank and cycle, as in the store, plus random backpressure.
  uint32_t store_ready(uint32_t valid) {
    if (in_reset_) return 0;
    uint32_t ready = 0;
    int banks[kNumSlot];
    for (int port = 0; port < kNumSlot; port++)
      banks[port] = static_cast<int>(get_bits(top_->sreq_addr, port * kAddrWidth, kAddrWidth)) >>
                    11;
    for (int i = 0; i < kNumSlot; i++) {
      int port = (bank_priority_ + i) % kNumSlot;
      if (!((valid >> port) & 1u)) continue;
      bool taken = false;
      for (int other = 0; other < kNumSlot; other++)
        if (((ready >> other) & 1u) && banks[other] == banks[port]) taken = true;
      if (taken) {
        bank_conflicts_++;
        continue;
      }
      if (backpressure_percent_ > 0 && static_cast<int>(rng_() % 100) < backpressure_percent_)
        continue;
      ready |= 1u << port;
    }
    bank_priority_ ^= 1;
    return ready;
  }

  // COMMAND DRIVER
  void load_next_chain(SlotState& slot) {
    if (slot.issuing || slot.queue.empty()) return;
    if (slot.active) return;
    if (slot.finishing && !(slot.early_start && slot.finishing->done)) return;
    slot.issuing = slot.queue.front();
    slot.queue.pop_front();
    for (const auto& [addr, value] : slot.issuing->preload) memory_[addr] = value;
    slot.commands.clear();
    slot.commands.push_back(start_cmd(slot.issuing->ctx, slot.issuing->mod_addr(),
                                      slot.issuing->np_addr(), slot.issuing->len()));
    for (const Product& p : slot.issuing->products) slot.commands.push_back(p.checked_cmd());
    slot.next_command = 0;
  }

  void drive_commands() {
    uint32_t valid = 0;
    for (int s = 0; s < kNumSlot; s++) {
      SlotState& slot = slots_[s];
      if (in_reset_) {
        slot.presenting = false;
        continue;
      }
      load_next_chain(slot);
      if (!slot.presenting && slot.issuing && !slot.hold &&
          slot.next_command < slot.commands.size()) {
        bool is_start = slot.next_command == 0;
        bool free = (top_->slot_free >> s) & 1u;
        bool gap = slot.gap_percent > 0 && static_cast<int>(rng_() % 100) < slot.gap_percent;
        bool start_ok = !is_start || free || slot.early_start || first_after_reset_;
        if (!gap && start_ok) {
          slot.presenting = true;
          slot.presented = slot.commands[slot.next_command];
        }
      }
      if (slot.presenting) valid |= 1u << s;
      if (withdraw_once_ && ((cmd_waiting_ >> s) & 1u)) {
        valid &= ~(1u << s);
        withdraw_once_ = false;
      }
      set_bits(top_->cmd_data, s * kCmdWidth, kCmdWidth,
               slot.presenting ? slot.presented : rng_());
    }
    top_->cmd_valid = valid;
    first_after_reset_ = false;
  }

  void drive_flush() {
    uint32_t flush = 0;
    for (int s = 0; s < kNumSlot; s++) {
      SlotState& slot = slots_[s];
      FlushPlan& plan = slot.flush;
      if (!plan.armed || !slot.active || in_reset_) continue;
      if (plan.at_last_written) {
        if ((last_written_now_ >> s) & 1u) flush |= 1u << s;
        continue;
      }
      if (!plan.due_known && slot.active->accepted >= plan.after_product) {
        plan.due_known = true;
        plan.due_cycle = cycle_ + plan.delay;
        slot.hold = true;
      }
      // a presented command is held to its handshake, so the flush waits for it
      if (plan.due_known && cycle_ >= plan.due_cycle && (!slot.presenting || plan.withdraw)) {
        flush |= 1u << s;
        slot.presenting = false;
      }
    }
    top_->flush = flush;
    top_->cmd_valid = static_cast<uint32_t>(top_->cmd_valid) & ~flush;
  }

  // MONITORS
  void sample() {
    uint32_t cmd_valid = top_->cmd_valid;
    uint32_t cmd_ready = top_->cmd_ready;
    uint32_t sreq_valid = top_->sreq_valid;
    uint32_t sreq_ready = top_->sreq_ready;
    uint32_t sreq_write = top_->sreq_write;
    uint32_t chain_done = top_->chain_done;
    uint32_t slot_free = top_->slot_free;
    uint32_t det_valid = top_->det_valid;
    uint32_t flush = top_->flush;
    uint64_t busy = top_->busy_count;
    cmd_waiting_ = in_reset_ ? 0 : cmd_valid & ~cmd_ready;

    if (in_reset_) {
      busy_ = busy;
      return;
    }

    if (busy < busy_ || busy - busy_ > static_cast<uint64_t>(kNumPe))
      fail("busy_count went from %llu to %llu in one cycle", static_cast<unsigned long long>(busy_),
           static_cast<unsigned long long>(busy));
    busy_ = busy;

    for (int s = 0; s < kNumSlot; s++) {
      SlotState& slot = slots_[s];

      // commands
      if (((cmd_valid & cmd_ready) >> s) & 1u) {
        accept_command(s);
        progress_cycle_ = cycle_;
      }

      // store requests
      bool valid = (sreq_valid >> s) & 1u;
      bool ready = (sreq_ready >> s) & 1u;
      bool write = (sreq_write >> s) & 1u;
      int addr = static_cast<int>(get_bits(top_->sreq_addr, s * kAddrWidth, kAddrWidth));
      uint64_t wdata = get_bits(top_->sreq_wdata, s * kWordWidth, kWordWidth);
      if (valid && ready) {
        store_access(s, write, addr, wdata);
        if (write) progress_cycle_ = cycle_;
      }

      // status
      if ((chain_done >> s) & 1u) {
        chain_end(s);
        progress_cycle_ = cycle_;
      }
      if ((det_valid >> s) & 1u) {
        int code = static_cast<int>(get_bits(top_->det_code, s * 2, 2));
        if (slot.active && slot.active->range_expected > 0 && code == kDetRange) {
          slot.active->range_seen++;
        } else if (slot.active && slot.active->fault && code != kDetRange) {
          if (slot.active->det_seen++ == 0) slot.active->det_first_code = code;
        } else if (!(det_hook && det_hook(s, code))) {
          fail("slot %d det_valid with code %d on a clean chain", s, code);
        }
      }
      bool free = (slot_free >> s) & 1u;
      if (slot.finishing) {
        if (free) {
          // the slot zeroes its buffers for 256 cycles before it is free again
          if (cycle_ - slot.finish_cycle < kZeroCycles)
            fail("slot %d slot_free %llu cycles after its chain ended, before its buffers were zeroed",
                 s, static_cast<unsigned long long>(cycle_ - slot.finish_cycle));
          slot.finishing->free_cycle = cycle_;
          progress_cycle_ = cycle_;
          if (slot.finishing->flushed) slot.flush_latency.push_back(cycle_ - slot.finish_cycle);
          slot.finishing.reset();
        } else if (cycle_ - slot.finish_cycle > kFreeTimeout) {
          fail("slot %d slot_free still low %llu cycles after its chain ended", s,
               static_cast<unsigned long long>(kFreeTimeout));
          slot.finishing.reset();
        }
      }

      // flush
      if ((flush >> s) & 1u) {
        slot.flush_cycle = cycle_;
        progress_cycle_ = cycle_;
        slot.post_flush = true;
        slot.pending_valid = valid && !ready;
        slot.pending_write = write;
        slot.pending_addr = addr;
        slot.pending_wdata = wdata;
        std::shared_ptr<Chain> chain = slot.active ? slot.active : slot.issuing;
        if (chain) {
          chain->flushed = true;
          slot.finishing = chain;
          slot.finish_cycle = cycle_;
        }
        slot.active.reset();
        slot.issuing.reset();
        slot.commands.clear();
        slot.hold = false;
        if (slot.flush.check_busy) {
          slot.busy_watch = true;
          slot.busy_watch_cycle = cycle_ + 4 * (chain ? chain->len() : kMaxLen) + 2 * kNumPe + 16;
        }
        slot.flush = FlushPlan();
        std::fill(slot.readable.begin(), slot.readable.end(), 0);
      }

      // rows of a lone flushed chain leave the elements within the bound
      if (slot.busy_watch) {
        if (cycle_ == slot.busy_watch_cycle) slot.busy_watch_value = busy;
        if (cycle_ > slot.busy_watch_cycle && busy != slot.busy_watch_value) {
          fail("slot %d busy_count still rising %llu cycles after a flush", s,
               static_cast<unsigned long long>(cycle_ - slot.flush_cycle));
          slot.busy_watch = false;
        }
        if (cycle_ > slot.busy_watch_cycle + 64) slot.busy_watch = false;
      }
    }

    if (slot_ctx_check_) {
      for (int s = 0; s < kNumSlot; s++) {
        const SlotState& slot = slots_[s];
        if (!slot.active || !slot.active->started) continue;
        if (cycle_ - slot.active->start_cycle < 2) continue;
        int ctx = static_cast<int>(get_bits(top_->slot_ctx, s * 2, 2));
        if (ctx != slot.active->ctx) {
          fail("slot %d slot_ctx %d, chain owner %d", s, ctx, slot.active->ctx);
          slot_ctx_check_ = false;
        }
      }
    }
  }

  void accept_command(int s) {
    SlotState& slot = slots_[s];
    if (!slot.presenting || !slot.issuing) {
      fail("slot %d cmd_ready with no command presented", s);
      return;
    }
    slot.presenting = false;
    std::shared_ptr<Chain> chain = slot.issuing;
    if (slot.next_command == 0) {
      chain->started = true;
      chain->start_cycle = cycle_;
      slot.active = chain;
      std::fill(slot.readable.begin(), slot.readable.end(), 0);
      for (int i = 0; i < chain->len(); i++) slot.readable[chain->mod_addr() + i] = 1;
      slot.readable[chain->np_addr()] = 1;
      slot.post_flush = false;
      for (auto& other : slots_) other.busy_watch = false;
    } else {
      Product& p = chain->products[slot.next_command - 1];
      int len = chain->len();
      if (p.a_src == kAStore)
        for (int i = 0; i < len; i++) slot.readable[(p.a_addr + i) % kStoreWords] = 1;
      if (p.b_src == kBStage)
        for (int i = 0; i < len; i++) slot.readable[(p.b_addr + i) % kStoreWords] = 1;
      if (p.dst_en) {
        p.got.assign(p.dst_words(len), 0);
        p.written.assign(p.dst_words(len), 0);
      }
      chain->accepted++;
      if (p.a_src < 4 && p.b_src < 3) source_counts_[p.a_src][p.b_src]++;
      if (p.fence) fenced_++;
      if (p.plain) plain_++;
    }
    slot.next_command++;
    if (slot.next_command == slot.commands.size()) {
      slot.issuing.reset();
      slot.commands.clear();
    }
  }

  void store_access(int s, bool write, int addr, uint64_t wdata) {
    SlotState& slot = slots_[s];

    if (!slot.active) {
      bool allowed = slot.post_flush && slot.pending_valid && slot.pending_write == write &&
                     slot.pending_addr == addr && (!write || slot.pending_wdata == wdata);
      if (allowed) {
        slot.pending_valid = false;
      } else {
        if (slot.post_flush)
          fail("slot %d %s of %04x after the flush of cycle %llu", s, write ? "write" : "read",
               addr, static_cast<unsigned long long>(slot.flush_cycle));
        else
          fail("slot %d %s of %04x with no chain running", s, write ? "write" : "read", addr);
      }
      if (write) memory_[addr] = wdata;
      if (!write) queue_response(s, memory_[addr]);
      return;
    }

    if (!write) {
      if (!slot.readable[addr])
        fail("slot %d read of %04x, which is no operand of chain %s", s, addr,
             slot.active->label.c_str());
      queue_response(s, memory_[addr]);
      return;
    }

    memory_[addr] = wdata;
    Chain& chain = *slot.active;
    int len = chain.len();
    for (int index = 0; index < chain.accepted; index++) {
      Product& p = chain.products[index];
      if (!p.dst_en) continue;
      int words = p.dst_words(len);
      int offset = addr - p.dst_addr;
      if (offset < 0 || offset >= words || p.written[offset]) continue;
      p.written[offset] = 1;
      p.got[offset] = wdata;
      p.written_count++;
      if (p.written_count == words) check_product(s, chain, index);
      return;
    }
    fail("slot %d write of %04x, which is no destination of chain %s", s, addr,
         chain.label.c_str());
  }

  void queue_response(int port, uint64_t data) {
    int latency = kStoreLatency;
    if (late_read_countdown_ > 0 && --late_read_countdown_ == 0) latency++;
    int row = static_cast<int>((cycle_ + latency) % kResponseRows);
    responses_[row][port].valid = true;
    responses_[row][port].data = data;
  }

  // PRODUCT CHECK
  void check_product(int s, Chain& chain, int index) {
    Product& p = chain.products[index];
    const Modulus& mod = *chain.mod;
    Num got = Num::from_words(p.got.data(), static_cast<int>(p.got.size()));
    p.checked = true;
    if (chain.fault) return;
    checked_products_++;
    if (p.plain) {
      if (got != p.result.v)
        result_fail("slot %d chain %s L=%d product %d (plain): got ...%s, expected ...%s", s,
           chain.label.c_str(), chain.len(), index, tail_hex(got).c_str(),
           tail_hex(p.result.v).c_str());
      return;
    }
    if (!p.over_range && !(got < mod.two_n))
      result_fail("slot %d chain %s L=%d product %d: result ...%s not below 2N", s, chain.label.c_str(),
           chain.len(), index, tail_hex(got).c_str());
    Num residue = nmod(got, mod.n);
    Num expect = nmod(p.result.v, mod.n);
    if (residue != expect) {
      std::string history;
      for (int i = std::max(0, index - 3); i <= index; i++) {
        const Product& h = chain.products[i];
        char step[64];
        snprintf(step, sizeof(step), " [%d a%d b%d%s%s]", i, h.a_src, h.b_src,
                 h.plain ? " plain" : "", h.fence ? " fence" : "");
        history += step;
      }
      result_fail("slot %d chain %s L=%d product %d wrong mod N: got ...%s, expected ...%s; sources%s", s,
           chain.label.c_str(), chain.len(), index, tail_hex(got).c_str(),
           tail_hex(expect).c_str(), history.c_str());
      if (getenv("ARRAY_TB_VERBOSE") != nullptr)
        printf("    got %s\n    exp %s\n    N   %s\n", got.hex().c_str(), expect.hex().c_str(),
               mod.n.hex().c_str());
    }
    if (p.last && chain.has_final && residue != nmod(chain.final_expect, mod.n))
      result_fail("slot %d chain %s: result differs from BN_mod_exp", s, chain.label.c_str());
  }

  // A wrong result is counted instead of failed while a fault case allows it
  void result_fail(const char* format, ...) {
    if (wrong_results_allowed) {
      wrong_results++;
      return;
    }
    char text[512];
    va_list args;
    va_start(args, format);
    vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    fail("%s", text);
  }

  void chain_end(int s) {
    SlotState& slot = slots_[s];
    if (!slot.active) {
      fail("slot %d chain_done with no chain running", s);
      return;
    }
    Chain& chain = *slot.active;
    if (chain.accepted != static_cast<int>(chain.products.size()))
      fail("slot %d chain_done after %d of %zu products were accepted", s, chain.accepted,
           chain.products.size());
    for (size_t i = 0; i < chain.products.size(); i++) {
      const Product& p = chain.products[i];
      if (p.dst_en && !p.checked && !chain.fault)
        fail("slot %d chain %s: chain_done before product %zu wrote its result (%d of %d words)", s,
             chain.label.c_str(), i, p.written_count, p.dst_words(chain.len()));
    }
    int ctx = static_cast<int>(get_bits(top_->slot_ctx, s * 2, 2));
    if (ctx != chain.ctx) fail("slot %d slot_ctx %d at chain_done, owner %d", s, ctx, chain.ctx);
    chain.done = true;
    chain.done_cycle = cycle_;
    slot.finishing = slot.active;
    slot.finish_cycle = cycle_;
    slot.active.reset();
    std::fill(slot.readable.begin(), slot.readable.end(), 0);
  }

  VerilatedContext* context_;
  Rng& rng_;
  std::unique_ptr<Vozp_mont_array> top_;
  std::vector<uint64_t> memory_;
  Response responses_[kResponseRows][kNumSlot];
  SlotState slots_[kNumSlot];
  uint64_t cycle_ = 0;
  uint64_t progress_cycle_ = 0;
  uint64_t busy_ = 0;
  int failures_ = 0;
  bool always_print_ = false;
  int assertion_errors_ = 0;
  int backpressure_percent_ = 0;
  uint64_t bank_conflicts_ = 0;
  uint64_t source_counts_[4][3] = {};
  uint64_t fenced_ = 0;
  uint64_t plain_ = 0;
  int late_read_countdown_ = 0;
  bool withdraw_once_ = false;
  uint32_t cmd_waiting_ = 0;
  uint32_t last_written_now_ = 0;
  uint64_t last_written_cycle_[kNumSlot] = {};
  int bank_priority_ = 0;
  bool in_reset_ = false;
  bool first_after_reset_ = false;
  bool slot_ctx_check_ = true;

 public:
  uint64_t checked_products_ = 0;

  // FAULT CASES
  // det_hook claims a detection that a fault case expects. While
  // wrong_results_allowed is set, a written result that differs from the model
  // is counted in wrong_results instead of failing.
  std::function<bool(int, int)> det_hook;
  bool wrong_results_allowed = false;
  int wrong_results = 0;
};

#endif
