#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>

#include "Vozp_chk_harness.h"
#include "verilated.h"

namespace {

// Every rule that a case breaks, once, after legal traffic.
enum class Fault {
  kNone,
  kAwValidInReset,
  kArValidInReset,
  kAwDropped,
  kAwAddrChanged,
  kArLenChanged,
  kWDataChanged,
  kAwBurstFixed,
  kAwSize8,
  kAwLen16,
  kAw4kCross,
  kAwId1,
  kAwCache0,
  kArLen16,
  kWBeforeAw,
  kWLastEarly,
  kWLastMissing,
  kLiteAwReadyInReset,
  kLiteRValidInReset,
  kLiteBDropped,
  kLiteRDataChanged,
  kLiteBWithoutWrite,
  kLiteRWithoutRead,
  kLiteBRespError,
};

const char* fault_name(Fault fault) {
  static const char* names[] = {
      "legal traffic",    "awvalid in reset",  "arvalid in reset",   "AW withdrawn",
      "awaddr changed",   "arlen changed",     "wdata changed",      "FIXED burst",
      "awsize 8 bytes",   "awlen 16",          "4 KB crossing",      "awid 1",
      "awcache 0",        "arlen 16",          "W before its AW",    "WLAST early",
      "WLAST missing",    "awready in reset",  "rvalid in reset",    "B withdrawn",
      "rdata changed",    "B without a write", "R without a read",   "bresp SLVERR",
  };
  return names[static_cast<int>(fault)];
}

struct Burst {
  uint64_t addr = 0;
  int len = 0;
};

class Harness {
 public:
  Harness(VerilatedContext* context, uint64_t seed) : context_(context), rng_(seed) {
    top_ = std::make_unique<Vozp_chk_harness>(context_, "top");
  }
  ~Harness() { top_->final(); }

  // Runs legal traffic, breaks one rule at cycle fault_cycle, and returns the assertion count.
  int run(Fault fault, int cycles, int fault_cycle) {
    int before = context_->errorCount();
    fault_ = fault;
    fault_cycle_ = fault_cycle;
    fault_done_ = false;
    for (int c = 0; c < cycles; c++) {
      reset_ = c < 4;
      step(c);
    }
    return context_->errorCount() - before;
  }

  bool fault_done() const { return fault_done_; }

 private:
  bool chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }
  bool armed(int c) const { return !fault_done_ && c >= fault_cycle_; }

  Burst new_burst() {
    Burst burst;
    burst.len = static_cast<int>(rng_() % 16);
    int beat = static_cast<int>(rng_() % (256 - burst.len));
    burst.addr = ((rng_() & 0xfffffull) << 12) | (static_cast<uint64_t>(beat) << 4);
    return burst;
  }

  void step(int c) {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    top_->rst_n = reset_ ? 0 : 1;
    if (reset_) clear();

    drive_master(c);
    drive_lite(c);

    top_->eval();
    sample();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
  }

  void clear() {
    aw_valid_ = w_valid_ = ar_valid_ = false;
    w_bursts_.clear();
    w_beat_ = 0;
    lite_aw_ = lite_w_ = lite_ar_ = 0;
    b_valid_ = r_valid_ = false;
  }

  // AXI4 MASTER SIDE
  void drive_master(int c) {
    bool in_reset = reset_;
    if (!in_reset) {
      // W ahead of AW needs an idle write side, so that case stops new bursts
      bool drain = armed(c) && fault_ == Fault::kWBeforeAw;
      if (!aw_valid_ && !drain && w_bursts_.size() < 8 && chance(40)) {
        aw_ = new_burst();
        aw_valid_ = true;
      }
      if (!ar_valid_ && chance(40)) {
        ar_ = new_burst();
        ar_valid_ = true;
      }
      if (!w_valid_ && !w_bursts_.empty() && chance(70)) {
        w_valid_ = true;
        w_data_ = rng_();
      }
    }

    uint64_t aw_addr = aw_.addr;
    int aw_len = aw_.len;
    int aw_burst = 1, aw_size = 4, aw_id = 0, aw_cache = 2;
    int ar_len = ar_.len;
    bool aw_valid = aw_valid_, ar_valid = ar_valid_, w_valid = w_valid_;
    uint64_t w_data = w_data_;
    bool w_last = w_valid_ && !w_bursts_.empty() && w_beat_ == w_bursts_.front();
    bool aw_ready = chance(60), w_ready = chance(60), ar_ready = chance(60);

    switch (armed(c) ? fault_ : Fault::kNone) {
      case Fault::kAwValidInReset:
        if (in_reset && c >= 1) aw_valid = true, fault_done_ = true;
        break;
      case Fault::kArValidInReset:
        if (in_reset && c >= 1) ar_valid = true, fault_done_ = true;
        break;
      case Fault::kAwDropped:
        if (aw_waiting_) aw_valid = false, aw_valid_ = false, fault_done_ = true;
        break;
      case Fault::kAwAddrChanged:
        if (aw_waiting_) aw_addr ^= 0x1000, aw_.addr = aw_addr, fault_done_ = true;
        break;
      case Fault::kArLenChanged:
        if (ar_waiting_) ar_len = ar_len ^ 1, ar_.len = ar_len, fault_done_ = true;
        break;
      case Fault::kWDataChanged:
        if (w_waiting_) w_data = ~w_data, w_data_ = w_data, fault_done_ = true;
        break;
      case Fault::kAwBurstFixed:
        if (aw_valid) aw_burst = 0, fault_done_ = true;
        break;
      case Fault::kAwSize8:
        if (aw_valid) aw_size = 3, fault_done_ = true;
        break;
      case Fault::kAwLen16:
        if (aw_valid) aw_len = 16, aw_addr &= ~0xfffull, fault_done_ = true;
        break;
      case Fault::kAw4kCross:
        if (aw_valid) aw_len = 15, aw_addr = (aw_addr & ~0xfffull) | 0xf80, fault_done_ = true;
        break;
      case Fault::kAwId1:
        if (aw_valid) aw_id = 1, fault_done_ = true;
        break;
      case Fault::kAwCache0:
        if (aw_valid) aw_cache = 0, fault_done_ = true;
        break;
      case Fault::kArLen16:
        if (ar_valid) ar_len = 16, fault_done_ = true;
        break;
      case Fault::kWBeforeAw:
        if (!aw_valid && !w_valid && w_bursts_.empty())
          w_valid = true, fault_done_ = true;
        break;
      case Fault::kWLastEarly:
        if (w_valid && !w_last && !w_bursts_.empty() && w_bursts_.front() > 0)
          w_last = true, w_ready = true, fault_done_ = true;
        break;
      case Fault::kWLastMissing:
        if (w_valid && w_last) w_last = false, w_ready = true, fault_done_ = true;
        break;
      default:
        break;
    }

    // aw_len 16 and FIXED bursts are not followed by W beats, so the harness only offers them
    top_->m_axi_awvalid = aw_valid;
    top_->m_axi_awready = aw_ready;
    top_->m_axi_awid = aw_id;
    top_->m_axi_awaddr = aw_addr;
    top_->m_axi_awlen = aw_len;
    top_->m_axi_awsize = aw_size;
    top_->m_axi_awburst = aw_burst;
    top_->m_axi_awcache = aw_cache;
    top_->m_axi_wvalid = w_valid;
    top_->m_axi_wready = w_ready;
    for (int i = 0; i < 4; i++) top_->m_axi_wdata[i] = static_cast<uint32_t>(w_data >> (i % 2 * 32));
    top_->m_axi_wlast = w_last;
    top_->m_axi_arvalid = ar_valid;
    top_->m_axi_arready = ar_ready;
    top_->m_axi_araddr = ar_.addr;
    top_->m_axi_arlen = ar_len;
  }

  // AXI4-LITE SLAVE SIDE
  void drive_lite(int c) {
    bool in_reset = reset_;
    bool aw_ready = !in_reset && chance(50);
    bool w_ready = !in_reset && chance(50);
    bool ar_ready = !in_reset && chance(50);
    if (!in_reset && !b_valid_ && lite_aw_ > 0 && lite_w_ > 0 && chance(50)) b_valid_ = true;
    if (!in_reset && !r_valid_ && lite_ar_ > 0 && chance(50)) {
      r_valid_ = true;
      r_data_ = static_cast<uint32_t>(rng_());
    }
    bool b_valid = b_valid_, r_valid = r_valid_;
    uint32_t r_data = r_data_;
    int b_resp = 0;

    switch (armed(c) ? fault_ : Fault::kNone) {
      case Fault::kLiteAwReadyInReset:
        if (in_reset && c >= 1) aw_ready = true, fault_done_ = true;
        break;
      case Fault::kLiteRValidInReset:
        if (in_reset && c >= 1) r_valid = true, fault_done_ = true;
        break;
      case Fault::kLiteBDropped:
        if (b_waiting_) b_valid = false, b_valid_ = false, fault_done_ = true;
        break;
      case Fault::kLiteRDataChanged:
        if (r_waiting_) r_data = ~r_data, r_data_ = r_data, fault_done_ = true;
        break;
      case Fault::kLiteBWithoutWrite:
        if (!b_valid && (lite_aw_ == 0 || lite_w_ == 0)) b_valid = true, fault_done_ = true;
        break;
      case Fault::kLiteRWithoutRead:
        if (!r_valid && lite_ar_ == 0) r_valid = true, fault_done_ = true;
        break;
      case Fault::kLiteBRespError:
        if (b_valid) b_resp = 2, fault_done_ = true;
        break;
      default:
        break;
    }

    bool master_aw = !in_reset && chance(30);
    bool master_w = !in_reset && chance(30);
    bool master_ar = !in_reset && chance(30);
    top_->s_axil_awvalid = master_aw;
    top_->s_axil_awready = aw_ready;
    top_->s_axil_wvalid = master_w;
    top_->s_axil_wready = w_ready;
    top_->s_axil_bvalid = b_valid;
    top_->s_axil_bready = chance(60);
    top_->s_axil_bresp = b_resp;
    top_->s_axil_arvalid = master_ar;
    top_->s_axil_arready = ar_ready;
    top_->s_axil_rvalid = r_valid;
    top_->s_axil_rready = chance(60);
    top_->s_axil_rdata = r_data;
  }

  void sample() {
    if (reset_) {
      aw_waiting_ = w_waiting_ = ar_waiting_ = b_waiting_ = r_waiting_ = false;
      return;
    }
    bool aw_accept = top_->m_axi_awvalid && top_->m_axi_awready;
    bool w_accept = top_->m_axi_wvalid && top_->m_axi_wready;
    bool ar_accept = top_->m_axi_arvalid && top_->m_axi_arready;
    aw_waiting_ = top_->m_axi_awvalid && !top_->m_axi_awready;
    w_waiting_ = top_->m_axi_wvalid && !top_->m_axi_wready;
    ar_waiting_ = top_->m_axi_arvalid && !top_->m_axi_arready;
    if (aw_accept) {
      aw_valid_ = false;
      if (top_->m_axi_awlen <= 15 && top_->m_axi_awburst == 1) w_bursts_.push_back(top_->m_axi_awlen);
    }
    if (w_accept && !w_bursts_.empty()) {
      if (w_beat_ == w_bursts_.front()) {
        w_bursts_.pop_front();
        w_beat_ = 0;
      } else {
        w_beat_++;
      }
      w_valid_ = false;
    } else if (w_accept) {
      w_valid_ = false;
    }
    if (ar_accept) ar_valid_ = false;

    if (top_->s_axil_awvalid && top_->s_axil_awready) lite_aw_++;
    if (top_->s_axil_wvalid && top_->s_axil_wready) lite_w_++;
    if (top_->s_axil_arvalid && top_->s_axil_arready) lite_ar_++;
    b_waiting_ = top_->s_axil_bvalid && !top_->s_axil_bready;
    r_waiting_ = top_->s_axil_rvalid && !top_->s_axil_rready;
    if (top_->s_axil_bvalid && top_->s_axil_bready) {
      b_valid_ = false;
      if (lite_aw_ > 0) lite_aw_--;
      if (lite_w_ > 0) lite_w_--;
    }
    if (top_->s_axil_rvalid && top_->s_axil_rready) {
      r_valid_ = false;
      if (lite_ar_ > 0) lite_ar_--;
    }
  }

  VerilatedContext* context_;
  std::mt19937_64 rng_;
  std::unique_ptr<Vozp_chk_harness> top_;
  Fault fault_ = Fault::kNone;
  int fault_cycle_ = 0;
  bool fault_done_ = false;
  bool reset_ = true;

  Burst aw_, ar_;
  bool aw_valid_ = false, w_valid_ = false, ar_valid_ = false;
  bool aw_waiting_ = false, w_waiting_ = false, ar_waiting_ = false;
  uint64_t w_data_ = 0;
  std::deque<int> w_bursts_;
  int w_beat_ = 0;

  int lite_aw_ = 0, lite_w_ = 0, lite_ar_ = 0;
  bool b_valid_ = false, r_valid_ = false;
  bool b_waiting_ = false, r_waiting_ = false;
  uint32_t r_data_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  int passed = 0;
  int failed = 0;
  for (int f = 0; f <= static_cast<int>(Fault::kLiteBRespError); f++) {
    Fault fault = static_cast<Fault>(f);
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    context->errorLimit(1000000);
    context->quiet(true);
    Harness harness(context.get(), 0x6865726f6e00ull + f);
    bool reset_case = fault == Fault::kAwValidInReset || fault == Fault::kArValidInReset ||
                      fault == Fault::kLiteAwReadyInReset || fault == Fault::kLiteRValidInReset;
    int errors = harness.run(fault, 3000, reset_case ? 0 : 200);
    bool ok = fault == Fault::kNone ? errors == 0 : (harness.fault_done() && errors > 0);
    printf("%s %s: %d assertion failures%s\n", ok ? "PASS" : "FAIL", fault_name(fault), errors,
           fault != Fault::kNone && !harness.fault_done() ? " (fault never applied)" : "");
    if (ok)
      passed++;
    else
      failed++;
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
