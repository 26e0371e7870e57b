#include "bench.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "Vozp_pka.h"
#include "verilated.h"

namespace {

std::string hex(uint64_t value) {
  char buffer[24];
  snprintf(buffer, sizeof buffer, "0x%llx", (unsigned long long)value);
  return buffer;
}

const unsigned kMaxPrintedErrors = 20;
const uint64_t kDecisionSlack = 8;
const uint64_t kEndSlack = 32;
const uint64_t kIrqLatency = 8;

}  // namespace

Bench::Bench(const BenchOptions& options)
    : options_(options),
      context_(new VerilatedContext),
      rng_(options.seed),
      mem_(options.seed * 3 + 1, this),
      lite_(options.seed * 5 + 2, [this](uint64_t cycle, const std::string& text) { on_error(cycle, text); }),
      rings_(8) {
  // Random initial state of every register and RAM bit.
  context_->randReset(2);
  context_->randSeed(int(options.seed & 0x7fffffff));
  // A failed bound assertion is counted against the test instead of stopping the run.
  context_->errorLimit(1 << 30);
  top_.reset(new Vozp_pka(context_.get(), "top"));
  mem_.set_backpressure(options.bp);
  lite_.set_delays(options.lite_delay, options.lite_ready);
}

Bench::~Bench() { top_->final(); }

// PIN COPIES

void Bench::copy_inputs() {
  Vozp_pka& t = *top_;
  t.s_axil_awvalid = lite_pins_.awvalid;
  t.s_axil_awaddr = lite_pins_.awaddr;
  t.s_axil_awprot = 0;
  t.s_axil_wvalid = lite_pins_.wvalid;
  t.s_axil_wdata = lite_pins_.wdata;
  t.s_axil_wstrb = lite_pins_.wstrb;
  t.s_axil_bready = lite_pins_.bready;
  t.s_axil_arvalid = lite_pins_.arvalid;
  t.s_axil_araddr = lite_pins_.araddr;
  t.s_axil_arprot = 0;
  t.s_axil_rready = lite_pins_.rready;

  t.m_axi_awready = pins_.awready;
  t.m_axi_wready = pins_.wready;
  t.m_axi_bvalid = pins_.bvalid;
  t.m_axi_bid = pins_.bid;
  t.m_axi_bresp = pins_.bresp;
  t.m_axi_arready = pins_.arready;
  t.m_axi_rvalid = pins_.rvalid;
  t.m_axi_rid = pins_.rid;
  t.m_axi_rresp = pins_.rresp;
  t.m_axi_rlast = pins_.rlast;
  for (unsigned word = 0; word < 4; word++) {
    uint32_t value = 0;
    for (unsigned i = 0; i < 4; i++) value |= uint32_t(pins_.rdata[4 * word + i]) << (8 * i);
    t.m_axi_rdata[word] = value;
  }
}

void Bench::copy_outputs() {
  Vozp_pka& t = *top_;
  lite_pins_.awready = t.s_axil_awready;
  lite_pins_.wready = t.s_axil_wready;
  lite_pins_.bvalid = t.s_axil_bvalid;
  lite_pins_.bresp = t.s_axil_bresp;
  lite_pins_.arready = t.s_axil_arready;
  lite_pins_.rvalid = t.s_axil_rvalid;
  lite_pins_.rdata = t.s_axil_rdata;
  lite_pins_.rresp = t.s_axil_rresp;

  pins_.awvalid = t.m_axi_awvalid;
  pins_.awid = t.m_axi_awid;
  pins_.awaddr = t.m_axi_awaddr;
  pins_.awlen = t.m_axi_awlen;
  pins_.awsize = t.m_axi_awsize;
  pins_.awburst = t.m_axi_awburst;
  pins_.awlock = t.m_axi_awlock;
  pins_.awcache = t.m_axi_awcache;
  pins_.awprot = t.m_axi_awprot;
  pins_.awqos = t.m_axi_awqos;
  pins_.wvalid = t.m_axi_wvalid;
  for (unsigned word = 0; word < 4; word++) {
    for (unsigned i = 0; i < 4; i++) pins_.wdata[4 * word + i] = uint8_t(t.m_axi_wdata[word] >> (8 * i));
  }
  pins_.wstrb = t.m_axi_wstrb;
  pins_.wlast = t.m_axi_wlast;
  pins_.bready = t.m_axi_bready;
  pins_.arvalid = t.m_axi_arvalid;
  pins_.arid = t.m_axi_arid;
  pins_.araddr = t.m_axi_araddr;
  pins_.arlen = t.m_axi_arlen;
  pins_.arsize = t.m_axi_arsize;
  pins_.arburst = t.m_axi_arburst;
  pins_.arlock = t.m_axi_arlock;
  pins_.arcache = t.m_axi_arcache;
  pins_.arprot = t.m_axi_arprot;
  pins_.arqos = t.m_axi_arqos;
  pins_.rready = t.m_axi_rready;
}

// CLOCK

void Bench::check_reset_outputs() {
  const Vozp_pka& t = *top_;
  std::string high;
  if (t.s_axil_awready) high += " s_axil_awready";
  if (t.s_axil_wready) high += " s_axil_wready";
  if (t.s_axil_arready) high += " s_axil_arready";
  if (t.s_axil_bvalid) high += " s_axil_bvalid";
  if (t.s_axil_rvalid) high += " s_axil_rvalid";
  if (t.m_axi_awvalid) high += " m_axi_awvalid";
  if (t.m_axi_wvalid) high += " m_axi_wvalid";
  if (t.m_axi_arvalid) high += " m_axi_arvalid";
  if (t.irq) high += " irq";
  if (!high.empty()) fail("high in reset cycle " + std::to_string(reset_cycles_) + ":" + high);
}

void Bench::tick() {
  top_->clk = 0;
  top_->rst_n = rst_n_;
  mem_.drive(pins_);
  lite_.drive(lite_pins_);
  copy_inputs();
  top_->eval();
  copy_outputs();

  bool in_reset = !rst_n_;
  if (in_reset) {
    check_reset_outputs();
    reset_cycles_++;
  }
  mem_.edge(pins_, cycle_, in_reset);
  bool write_was_open = lite_.write_busy() && !lite_.write_accept_cycle();
  lite_.edge(lite_pins_, cycle_, in_reset);

  // register write side effects seen by the model
  if (write_was_open && lite_.write_accept_cycle()) {
    pending_effect_ready_ = true;
  }
  if (pending_effect_ready_) {
    apply_write(pending_addr_, pending_data_);
    pending_effect_ready_ = false;
  }

  // interrupt enables
  bool enables = fault_ie_;
  for (const Ring& r : rings_) enables |= r.configured && r.setup.irq_enable;
  if (enables) irq_enables_clear_since_ = cycle_ + 1;
  if (!in_reset && !enables && cycle_ > irq_enables_clear_since_ + 4 && top_->irq)
    fail("irq high with every interrupt enable clear");
  if (!in_reset && irq_due_ && cycle_ >= irq_due_ && !top_->irq) {
    fail("irq still low " + std::to_string(kIrqLatency) + " cycles after a completion on an enabled ring");
    irq_due_ = 0;
  }

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  if (context_->errorCount() != assertion_errors_) {
    assertion_errors_ = context_->errorCount();
    fail("bound assertion failed (message above)");
  }
  cycle_++;
}

void Bench::reset(unsigned cycles, bool access_after) {
  rst_n_ = false;
  reset_cycles_ = 0;
  lite_.reset();
  mem_.reset();
  ticks(cycles);

  // The block forgets every ring and every job in flight.
  for (Ring& r : rings_) {
    if (r.in_flight >= 0) jobs_[r.in_flight].lost = true;
    for (int id : r.backlog) jobs_[id].lost = true;
    for (int id : r.slot_job) {
      if (id >= 0 && !jobs_[id].completed) jobs_[id].lost = true;
    }
    r = Ring();
  }
  write_bursts_.clear();
  global_enable_ = false;
  fault_ie_ = false;
  fault_counts_.fill(0);
  fault_pending_ = false;
  irq_due_ = 0;
  pending_effect_ready_ = false;
  rst_n_ = true;

  if (!access_after) return;

  // first cycle after reset: a read and a write together
  pending_addr_ = R_WD_ALLOW;
  pending_data_ = 0x1234;
  lite_.start_write(R_WD_ALLOW, 0x1234, 0xf, true);
  lite_.start_read(R_ID, true);
  uint64_t start = cycle_;
  while ((lite_.write_busy() || lite_.read_busy()) && cycle_ < start + 1000) tick();
  if (lite_.write_busy() || lite_.read_busy()) fail("register access after reset never completed");
  if (lite_.read_data() != 0x4f5a5031) fail("ID read in the first cycle after reset gave " + hex(lite_.read_data()));
  uint32_t allow = reg_read(R_WD_ALLOW);
  if (allow != 0x1234) fail("WD_ALLOW written in the first cycle after reset reads " + hex(allow));
  reg_write(R_WD_ALLOW, 256);
}

// REGISTERS

void Bench::apply_write(uint32_t addr, uint32_t data) {
  if (addr == R_CTRL) {
    if (global_enable_ && !(data & 1)) global_disable_cycle_ = cycle_;
    global_enable_ = data & 1;
  }
  if (addr == R_INT_ENABLE) fault_ie_ = (data >> 16) & 1;
  if (addr == R_INT_STATUS) {
    irq_due_ = 0;
    if ((data >> 16) & 1) fault_pending_ = false;
    for (unsigned ring = 0; ring < 8; ring++) {
      Ring& r = rings_[ring];
      if ((data >> ring) & 1) {
        // COMP is set some cycles after the completion's response.
        if (r.comp_pending && cycle_ <= r.last_cpl_b + kIrqLatency) r.comp_uncertain = true;
        else r.comp_pending = r.comp_uncertain = false;
      }
      if ((data >> (8 + ring)) & 1) rings_[ring].err_pending = false;
    }
  }
  if (addr < R_RING_BASE || addr >= R_RING_BASE + 8 * R_RING_STRIDE) return;
  Ring& r = rings_[(addr - R_RING_BASE) / R_RING_STRIDE];
  uint32_t offset = (addr - R_RING_BASE) % R_RING_STRIDE;
  if (offset == RR_CTRL) {
    if (r.enabled && !(data & 1)) r.disable_cycle = cycle_;
    r.enabled = data & 1;
    r.setup.high = (data >> 1) & 1;
    r.setup.irq_enable = (data >> 2) & 1;
  }
  if (offset == RR_SQ_TAIL) r.sq_tail_visible = data & (sq_size(r) - 1);
  if (offset == RR_CMD && (data & 3)) {
    if (r.enabled) r.disable_cycle = cycle_;
    r.enabled = false;
    if (r.in_flight >= 0) {
      Job& job = jobs_[r.in_flight];
      job.command_cycle = cycle_;
      job.original = job.expect;
      // Before its result write has begun the job ends at the next safe point.
      if (!job.result_started && !job.cpl_aw_cycle) {
        job.expect.status = ST_ABORTED;
        job.expect.result_may_write = false;
      }
      if (data & 2) {
        job.no_completion = true;
        job.completion_optional = job.result_started;
      }
    }
    if (data & 2) r.resetting = true;
  }
  if (offset == RR_CQ_HEAD) r.cq_head_visible = data & (cq_size(r) - 1);
}

void Bench::reg_write(uint32_t addr, uint32_t data, uint32_t strb) {
  if (stuck_) return;
  pending_addr_ = addr;
  pending_data_ = data;
  lite_.start_write(addr, data, strb);
  uint64_t start = cycle_;
  while (lite_.write_busy() && cycle_ < start + 1000) tick();
  if (lite_.write_busy()) {
    fail("register write to " + hex(addr) + " never completed");
    stuck_ = true;
  }
}

uint32_t Bench::reg_read(uint32_t addr) {
  if (stuck_) return 0xdeadbeef;
  lite_.start_read(addr);
  uint64_t start = cycle_;
  while (lite_.read_busy() && cycle_ < start + 1000) tick();
  if (lite_.read_busy()) {
    fail("register read of " + hex(addr) + " never completed");
    stuck_ = true;
  }
  read_accept_ = lite_.read_accept_cycle();
  return lite_.read_data();
}

Bench::Overlap Bench::write_and_read(uint32_t write_addr, uint32_t data, uint32_t read_addr) {
  Overlap result{0, 0, 0, 0};
  if (stuck_) return result;
  pending_addr_ = write_addr;
  pending_data_ = data;
  lite_.start_write(write_addr, data, 0xf);
  lite_.start_read(read_addr);
  uint64_t start = cycle_;
  while ((lite_.write_busy() || lite_.read_busy()) && cycle_ < start + 1000) tick();
  if (lite_.write_busy() || lite_.read_busy()) {
    fail("overlapped register write and read never completed");
    stuck_ = true;
  }
  result.read_data = lite_.read_data();
  result.read_accept = lite_.read_accept_cycle();
  result.write_accept = lite_.write_accept_cycle();
  result.write_done = lite_.write_done_cycle();
  return result;
}

// RINGS

void Bench::setup_ring(unsigned ring, const RingSetup& setup) {
  Ring& r = rings_[ring];
  r.setup = setup;
  r.configured = true;
  r.slot_job.assign(sq_size(r), -1);
  uint32_t base = ring_reg(ring, 0);
  reg_write(base + RR_SQ_BASE_LO, uint32_t(setup.sq_base));
  reg_write(base + RR_SQ_BASE_HI, uint32_t(setup.sq_base >> 32));
  reg_write(base + RR_CQ_BASE_LO, uint32_t(setup.cq_base));
  reg_write(base + RR_CQ_BASE_HI, uint32_t(setup.cq_base >> 32));
  reg_write(base + RR_SIZE, setup.sq_log2 | (setup.cq_log2 << 8));
  uint32_t size = reg_read(base + RR_SIZE);
  if (size != (setup.sq_log2 | (setup.cq_log2 << 8))) fail("ring SIZE reads back " + hex(size));
  uint32_t sq_low = reg_read(base + RR_SQ_BASE_LO);
  if (sq_low != (uint32_t(setup.sq_base) & ~0x7fu)) fail("SQ_BASE_LO reads back " + hex(sq_low));
  reg_write(base + RR_CTRL, 1 | (setup.high << 1) | (setup.irq_enable << 2));
}

void Bench::enable(bool on) { reg_write(R_CTRL, on ? 1 : 0); }

int Bench::add_job(unsigned ring, const Descriptor& desc, const std::string& label) {
  Job job;
  job.label = label;
  job.ring = ring;
  job.desc = desc;
  jobs_.push_back(job);
  rings_[ring].backlog.push_back(int(jobs_.size() - 1));
  return int(jobs_.size() - 1);
}

void Bench::release_cq(unsigned ring) {
  Ring& r = rings_[ring];
  r.released = r.completed;
  reg_write(ring_reg(ring, RR_CQ_HEAD), uint32_t(r.completed % cq_size(r)));
}

void Bench::abort_ring(unsigned ring) { reg_write(ring_reg(ring, RR_CMD), 1); }

void Bench::reset_ring(unsigned ring) { reg_write(ring_reg(ring, RR_CMD), 2); }

void Bench::set_ring_enable(unsigned ring, bool on) {
  Ring& r = rings_[ring];
  reg_write(ring_reg(ring, RR_CTRL), (on ? 1 : 0) | (r.setup.high << 1) | (r.setup.irq_enable << 2));
}

// Polls RESET_DONE, then takes the model's ring back to its reset pointers.
bool Bench::wait_reset_done(unsigned ring, uint64_t cycle_limit) {
  Ring& r = rings_[ring];
  uint64_t start = cycle_;
  uint32_t status = 0;
  while (!stuck_ && cycle_ < start + cycle_limit) {
    status = reg_read(ring_reg(ring, RR_STATUS));
    if (status & 4) break;
    ticks(20);
  }
  if (!(status & 4)) {
    fail("ring " + std::to_string(ring) + " RESET_DONE not set within " + std::to_string(cycle_limit) + " cycles");
    return false;
  }
  if (status & 3) fail("ring " + std::to_string(ring) + " STATUS " + hex(status) + " at RESET_DONE");
  if (r.in_flight >= 0) {
    Job& job = jobs_[r.in_flight];
    if (!job.no_completion) fail(job.label + ": ring reset finished while the job waits for its completion");
    job.lost = true;
    r.in_flight = -1;
  }
  for (int id : r.slot_job) {
    if (id >= 0 && !jobs_[id].completed && !jobs_[id].fetched) jobs_[id].lost = true;
  }
  for (uint32_t offset : {RR_SQ_TAIL, RR_SQ_HEAD, RR_CQ_HEAD, RR_CQ_TAIL, RR_CTRL}) {
    uint32_t value = reg_read(ring_reg(ring, offset));
    uint32_t expected = offset == RR_CTRL ? ((r.setup.high << 1) | (r.setup.irq_enable << 2)) : 0;
    if (value != expected)
      fail("ring " + std::to_string(ring) + " register +" + hex(offset) + " is " + hex(value) + " after CMD.RESET");
  }
  r.submitted = r.fetched = r.completed = r.released = 0;
  r.sq_tail_visible = r.cq_head_visible = 0;
  r.slot_job.assign(sq_size(r), -1);
  r.halted = false;
  r.resetting = false;
  reg_write(ring_reg(ring, RR_CMD), 0);
  status = reg_read(ring_reg(ring, RR_STATUS));
  if (status & 4) fail("ring " + std::to_string(ring) + " RESET_DONE still set after the next CMD write");
  return true;
}

void Bench::host_step() {
  if (lite_.write_busy() || lite_.read_busy()) return;
  for (unsigned ring = 0; ring < 8; ring++) {
    Ring& r = rings_[ring];
    if (!r.configured || r.resetting || r.halted) continue;

    // consume completions
    if (!options_.hold_cq_head && r.released < r.completed && rng_() % 4 == 0) {
      r.released = r.completed;
      pending_addr_ = ring_reg(ring, RR_CQ_HEAD);
      pending_data_ = uint32_t(r.completed % cq_size(r));
      lite_.start_write(pending_addr_, pending_data_, 0xf);
      return;
    }

    // clear this ring's COMP bit now and then
    if (options_.clear_in_traffic && r.comp_pending && rng_() % 16 == 0) {
      pending_addr_ = R_INT_STATUS;
      pending_data_ = 1u << ring;
      lite_.start_write(pending_addr_, pending_data_, 0xf);
      return;
    }

    // submit
    unsigned batch = 1 + rng_() % 4, added = 0;
    while (!r.backlog.empty() && r.submitted - r.completed < sq_size(r) - 1 && added < batch) {
      int id = r.backlog.front();
      r.backlog.pop_front();
      unsigned slot = unsigned(r.submitted % sq_size(r));
      mem_.write_bytes(r.setup.sq_base + 128ull * slot,
                       std::vector<uint8_t>(jobs_[id].desc.bytes.begin(), jobs_[id].desc.bytes.end()));
      r.slot_job[slot] = id;
      jobs_[id].slot = slot;
      r.submitted++;
      added++;
    }
    if (added) {
      pending_addr_ = ring_reg(ring, RR_SQ_TAIL);
      pending_data_ = uint32_t(r.submitted % sq_size(r));
      lite_.start_write(pending_addr_, pending_data_, 0xf);
      return;
    }
  }
}

bool Bench::run_jobs(uint64_t cycle_limit) {
  uint64_t start = cycle_;
  for (;;) {
    unsigned open = 0;
    for (const Job& job : jobs_) open += !job.completed && !job.lost && !job.no_completion;
    bool host_idle = !lite_.write_busy() && !lite_.read_busy();
    if (!open && host_idle) return true;
    if (stuck_) return false;
    if (cycle_ >= start + cycle_limit) {
      fail("cycle limit of " + std::to_string(cycle_limit) + " reached with " + std::to_string(open) +
           " jobs open");
      return false;
    }
    host_step();
    tick();
  }
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t cycle_limit) {
  uint64_t start = cycle_;
  while (!stuck_ && cycle_ < start + cycle_limit) {
    if (done()) return true;
    host_step();
    tick();
  }
  return done();
}

// MEMORY EVENTS

void Bench::on_error(uint64_t cycle, const std::string& text) {
  errors_++;
  if (errors_ >= 200) stuck_ = true;
  if (errors_ <= kMaxPrintedErrors) printf("    ERROR cycle %llu: %s\n", (unsigned long long)cycle, text.c_str());
  if (errors_ == kMaxPrintedErrors) printf("    (further errors not printed)\n");
}

void Bench::on_ar(uint64_t addr, unsigned beats, uint64_t cycle) {
  address_log_.push_back({false, addr, beats, cycle - mem_.last_ar_wait, cycle});

  // descriptor fetch
  for (unsigned ring = 0; ring < 8; ring++) {
    Ring& r = rings_[ring];
    if (!r.configured || addr < r.setup.sq_base || addr >= r.setup.sq_base + 128ull * sq_size(r)) continue;
    std::string where = "ring " + std::to_string(ring) + " descriptor read at " + hex(addr) + ": ";
    if (beats != 8 || (addr - r.setup.sq_base) % 128) {
      on_error(cycle, where + "not one aligned 8-beat burst");
      return;
    }
    unsigned slot = unsigned((addr - r.setup.sq_base) / 128);
    // A fetch whose ARVALID rose within kDecisionSlack cycles of the disabling write was already decided.
    uint64_t rise = cycle - mem_.last_ar_wait;
    if (!global_enable_ && rise > global_disable_cycle_ + kDecisionSlack)
      on_error(cycle, where + "global ENABLE is clear");
    if (!r.enabled && rise > r.disable_cycle + kDecisionSlack) on_error(cycle, where + "ring ENABLE is clear");
    if (r.halted) on_error(cycle, where + "the ring is halted");
    if (r.in_flight >= 0) on_error(cycle, where + "the ring already has a job in flight");
    if (r.fetched % sq_size(r) == r.sq_tail_visible) on_error(cycle, where + "the ring is empty");
    if ((r.completed + 1) % cq_size(r) == r.cq_head_visible)
      on_error(cycle, where + "the completion ring is full");
    if (slot != r.fetched % sq_size(r)) {
      on_error(cycle, where + "expected slot " + std::to_string(r.fetched % sq_size(r)));
      return;
    }
    int id = r.slot_job[slot];
    if (id < 0 || jobs_[id].fetched) {
      on_error(cycle, where + "no job submitted in this slot");
      return;
    }
    Job& job = jobs_[id];
    job.fetched = true;
    job.fetch_cycle = cycle;
    job.fetch_wait = mem_.last_ar_wait;
    r.in_flight = id;
    r.fetched++;
    if (mem_.range_has_error(addr, 128, true)) {
      job.desc_error = true;
      job.expect = JobExpect();
      job.expect.status = ST_BUS_ERROR;
    } else {
      MemView view;
      view.read = [this](uint64_t a, size_t n) { return mem_.read_bytes(a, n); };
      view.has_error = [this](uint64_t a, uint64_t n, bool is_read) { return mem_.range_has_error(a, n, is_read); };
      try {
        job.expect = evaluate_job(job.desc, view);
      } catch (const std::exception& e) {
        on_error(cycle, job.label + ": model failure: " + e.what());
      }
      if (job.forced_status >= 0 && job.expect.status == ST_OK) {
        job.expect.status = uint8_t(job.forced_status);
        job.expect.result_may_write = false;
      }
    }
    job.result_seen.assign(job.expect.result.size(), 0);
    if (options_.trace_jobs)
      printf("    cycle %llu fetch %s slot %u expect %s\n", (unsigned long long)cycle, job.label.c_str(), slot,
             status_name(job.expect.status));
    return;
  }

  // operand read
  for (unsigned beat = 0; beat < beats; beat++) {
    uint64_t low = (addr & ~15ull) + 16ull * beat;
    bool covered = false;
    for (const Ring& r : rings_) {
      if (r.in_flight < 0) continue;
      for (const Region& region : jobs_[r.in_flight].expect.reads) {
        covered |= region.length && low < region.addr + region.length && low + 16 > region.addr;
      }
    }
    if (!covered) {
      on_error(cycle, "read of beat " + hex(low) + " that holds no operand byte of a job in flight");
      return;
    }
  }
}

int Bench::job_writing(uint64_t addr) const {
  for (const Ring& r : rings_) {
    if (r.in_flight < 0) continue;
    const Job& job = jobs_[r.in_flight];
    uint64_t base = job.desc.ptr(D_PTR_RESULT), length = 8ull * job.desc.n_words();
    if (addr >= base && addr < base + length) return r.in_flight;
  }
  return -1;
}

void Bench::on_aw(uint64_t addr, unsigned beats, uint64_t cycle) {
  address_log_.push_back({true, addr, beats, cycle - mem_.last_aw_wait, cycle});

  // completion record
  for (unsigned ring = 0; ring < 8; ring++) {
    Ring& r = rings_[ring];
    if (!r.configured || addr < r.setup.cq_base || addr >= r.setup.cq_base + 16ull * cq_size(r)) continue;
    std::string where = "ring " + std::to_string(ring) + " completion write at " + hex(addr) + ": ";
    write_bursts_.push_back({WriteBurst::COMPLETION, r.in_flight, ring});
    r.cq_byte_count = 0;
    if (beats != 1) on_error(cycle, where + "not one beat");
    if (addr != r.setup.cq_base + 16 * (r.completed % cq_size(r)))
      on_error(cycle, where + "expected slot " + std::to_string(r.completed % cq_size(r)));
    if (r.in_flight < 0) {
      on_error(cycle, where + "no job in flight");
      return;
    }
    Job& job = jobs_[r.in_flight];
    // A job without a result that had ended when the command came keeps its own
    // status, and its completion AW rises within kEndSlack cycles of the command.
    uint64_t rise = cycle - mem_.last_aw_wait;
    bool before_command = job.command_cycle && rise <= job.command_cycle + kDecisionSlack;
    bool had_ended = job.command_cycle && rise <= job.command_cycle + kEndSlack && !job.original.result_may_write;
    if (had_ended && job.expect.status == ST_ABORTED) job.alternative_status = job.original.status;
    if (job.no_completion && !job.completion_optional && !before_command && !had_ended)
      on_error(cycle, where + job.label + ": completion written after CMD.RESET");
    job.cpl_aw_cycle = cycle;
    job.cpl_wait = mem_.last_aw_wait;
    if (job.result_bursts_open) on_error(cycle, where + job.label + ": result write responses still open");
    if (job.expect.status == ST_OK) {
      for (uint8_t count : job.result_seen) {
        if (count != 1) {
          on_error(cycle, where + job.label + ": result not completely written before the completion");
          break;
        }
      }
    }
    return;
  }

  // result
  uint64_t first = addr & ~15ull, last = first + 16ull * beats - 1;
  int id = job_writing(first) >= 0 ? job_writing(first) : job_writing(addr);
  for (uint64_t a = first; id < 0 && a <= last; a++) id = job_writing(a);
  if (id < 0) {
    write_bursts_.push_back({WriteBurst::STRAY, -1, 0});
    on_error(cycle, "write burst at " + hex(addr) + " outside every result and completion ring");
    return;
  }
  Job& job = jobs_[id];
  write_bursts_.push_back({WriteBurst::RESULT, id, job.ring});
  job.result_bursts_open++;
  // A result AW that rose within the slack of the command had begun before it.
  if (!job.result_started && job.command_cycle && cycle - mem_.last_aw_wait <= job.command_cycle + kDecisionSlack) {
    job.expect = job.original;
    if (job.no_completion) job.completion_optional = true;
  }
  if (!job.result_started) job.result_aw_cycle = cycle - mem_.last_aw_wait;
  job.result_started = true;
  if (!job.expect.result_may_write)
    on_error(cycle, job.label + ": result write burst for a job that completes with " +
                        status_name(job.expect.status));
  uint64_t base = job.expect.result_addr, length = job.expect.result.size();
  if (length && (first < (base & ~15ull) || last > ((base + length - 1) | 15)))
    on_error(cycle, job.label + ": result burst at " + hex(addr) + " covers beats outside the result");
}

void Bench::on_w_byte(uint64_t burst_addr, uint64_t addr, uint8_t value, uint64_t cycle) {
  (void)burst_addr;
  for (unsigned ring = 0; ring < 8; ring++) {
    Ring& r = rings_[ring];
    if (!r.configured || addr < r.setup.cq_base || addr >= r.setup.cq_base + 16ull * cq_size(r)) continue;
    r.cq_bytes[addr & 15] = value;
    r.cq_byte_count++;
    return;
  }
  int id = job_writing(addr);
  if (id < 0) {
    on_error(cycle, "byte written at " + hex(addr) + " outside every result and completion ring");
    return;
  }
  Job& job = jobs_[id];
  if (!job.expect.result_may_write) {
    on_error(cycle, job.label + ": result byte written for a job that completes with " +
                        status_name(job.expect.status));
    return;
  }
  uint64_t offset = addr - job.expect.result_addr;
  if (job.result_seen[offset]++) on_error(cycle, job.label + ": result byte " + hex(addr) + " written twice");
  if (value != job.expect.result[offset]) {
    char text[160];
    snprintf(text, sizeof text, ": result byte %llu of %zu is 0x%02x, model 0x%02x", (unsigned long long)offset,
             job.expect.result.size(), value, job.expect.result[offset]);
    on_error(cycle, job.label + text);
  }
}

void Bench::on_b(uint64_t burst_addr, unsigned beats, uint32_t resp, uint64_t cycle) {
  (void)burst_addr;
  (void)beats;
  if (write_bursts_.empty()) {
    on_error(cycle, "write response without a tracked burst");
    return;
  }
  WriteBurst burst = write_bursts_.front();
  write_bursts_.pop_front();
  if (burst.kind == WriteBurst::RESULT) {
    jobs_[burst.job].result_bursts_open--;
  } else if (burst.kind == WriteBurst::COMPLETION && burst.job >= 0) {
    complete(burst.ring, resp, cycle);
  }
}

void Bench::complete(unsigned ring, uint32_t resp, uint64_t cycle) {
  Ring& r = rings_[ring];
  Job& job = jobs_[r.in_flight];
  std::string where = job.label + " completion: ";
  if (r.cq_byte_count != 16) on_error(cycle, where + "not written with all 16 strobes");
  Completion rec = Completion::parse(r.cq_bytes);
  job.record = rec;
  job.completed = true;
  r.in_flight = -1;
  r.last_cpl_b = cycle;
  if (resp != RESP_OKAY) {
    // The ring halts, sets ERR and keeps CQ_TAIL.
    r.halted = true;
    r.err_pending = true;
  } else {
    r.completed++;
    r.comp_pending = true;
    r.comp_uncertain = false;
  }
  if (r.setup.irq_enable && !irq_due_) irq_due_ = cycle + kIrqLatency;

  uint32_t tag = job.desc_error ? 0 : job.desc.tag();
  if (rec.tag != tag) on_error(cycle, where + "TAG " + hex(rec.tag) + ", expected " + hex(tag));
  if (rec.index != job.slot)
    on_error(cycle, where + "INDEX " + std::to_string(rec.index) + ", expected " + std::to_string(job.slot));
  if (rec.status != job.expect.status && rec.status != job.alternative_status)
    on_error(cycle, where + "STATUS " + status_name(rec.status) + ", expected " + status_name(job.expect.status));
  if (rec.flags != job.expected_flags && !(job.flags_either && (rec.flags & ~1u) == 0))
    on_error(cycle, where + "FLAGS " + hex(rec.flags) + ", expected " + hex(job.expected_flags));
  if (rec.reserved != 0) on_error(cycle, where + "reserved word " + hex(rec.reserved));
  // CYCLES is within 32 of the port span while no handshake is held off over 16 cycles. The
  // completion AW can queue behind every AW of the span, so each of their holds is allowed.
  int64_t span = int64_t(job.cpl_aw_cycle - job.fetch_cycle);
  int64_t tolerance = 32 + std::max(0, int(job.fetch_wait) - 16);
  for (auto it = address_log_.rbegin(); it != address_log_.rend() && it->accept_cycle >= job.fetch_cycle; ++it) {
    if (it->write && it->accept_cycle <= job.cpl_aw_cycle) tolerance += std::max<int64_t>(0, int64_t(it->accept_cycle - it->valid_cycle) - 16);
  }
  if (std::llabs(int64_t(rec.cycles) - span) > tolerance)
    on_error(cycle, where + "CYCLES " + std::to_string(rec.cycles) + " more than " + std::to_string(tolerance) +
                        " from the port span " + std::to_string(span));
  // Once the first result AW is out every beat of the result is written, error or not.
  if (job.expect.status == ST_OK || (job.result_started && job.expect.result_may_write)) {
    for (uint8_t count : job.result_seen) {
      if (count != 1) {
        on_error(cycle, where + "result bytes not each written once");
        break;
      }
    }
  }
  if (options_.trace_jobs)
    printf("    cycle %llu done %s %s cycles %u\n", (unsigned long long)cycle, job.label.c_str(),
           status_name(rec.status), rec.cycles);
}

// QUIESCENT CHECKS

void Bench::check_quiescent() {
  ticks(64);
  uint32_t status = reg_read(R_STATUS);
  if ((status & 3) != 3) fail("STATUS " + hex(status) + " when quiescent, expected IDLE and INIT_DONE");
  for (uint32_t addr = R_CNT_FIRST; addr <= R_CNT_LAST; addr += 4) {
    uint32_t count = reg_read(addr);
    if (count != expected_count(addr))
      fail("fault counter at " + hex(addr) + " is " + std::to_string(count) + ", expected " +
           std::to_string(expected_count(addr)));
  }
  uint32_t int_status = reg_read(R_INT_STATUS);
  uint32_t expected_int = fault_pending_ ? 1u << 16 : 0;
  bool expected_irq = fault_pending_ && fault_ie_;
  for (unsigned ring = 0; ring < 8; ring++) {
    Ring& r = rings_[ring];
    if (!r.configured) continue;
    if (r.comp_uncertain) {
      expected_int = (expected_int & ~(1u << ring)) | (int_status & (1u << ring));
      r.comp_pending = (int_status >> ring) & 1;
      r.comp_uncertain = false;
    } else if (r.comp_pending) {
      expected_int |= 1u << ring;
    }
    if (r.err_pending) expected_int |= 1u << (8 + ring);
    expected_irq |= (r.comp_pending || r.err_pending) && r.setup.irq_enable;
    std::string where = "ring " + std::to_string(ring) + " ";
    uint32_t sq_head = reg_read(ring_reg(ring, RR_SQ_HEAD));
    if (sq_head != r.fetched % sq_size(r))
      fail(where + "SQ_HEAD " + std::to_string(sq_head) + ", model " + std::to_string(r.fetched % sq_size(r)));
    uint32_t cq_tail = reg_read(ring_reg(ring, RR_CQ_TAIL));
    if (cq_tail != r.completed % cq_size(r))
      fail(where + "CQ_TAIL " + std::to_string(cq_tail) + ", model " + std::to_string(r.completed % cq_size(r)));
    uint32_t ring_status = reg_read(ring_reg(ring, RR_STATUS));
    uint32_t expected_status = r.halted ? 2 : 0;
    if ((ring_status & 3) != expected_status)
      fail(where + "STATUS " + hex(ring_status) + " when quiescent, expected " + hex(expected_status));
  }
  // ERR bits are expected only for a completion write error.
  if (int_status != expected_int)
    fail("INT_STATUS " + hex(int_status) + ", model " + hex(expected_int));
  if (bool(top_->irq) != expected_irq) fail(std::string("irq is ") + (top_->irq ? "high" : "low") + " when quiescent");
}

void Bench::clear_interrupts() {
  irq_due_ = 0;
  fault_pending_ = false;
  reg_write(R_INT_STATUS, 0x1ffff);
  ticks(4);
  uint32_t int_status = reg_read(R_INT_STATUS);
  if (int_status) fail("INT_STATUS " + hex(int_status) + " after clearing every bit");
  if (top_->irq) fail("irq high after INT_STATUS cleared");
}

bool Bench::host_busy() const { return lite_.write_busy() || lite_.read_busy(); }

bool Bench::irq() const { return top_->irq; }

void Bench::expect_fault(uint32_t counter_addr) {
  expect_count(counter_addr);
  fault_pending_ = true;
}

void Bench::expect_count(uint32_t counter_addr) {
  uint32_t& count = fault_counts_[(counter_addr - R_CNT_FIRST) / 4];
  if (count != 0xffffffffu) count++;
}

// SHARED TEST HELPERS

namespace tb {

std::string hex(uint64_t value) { return ::hex(value); }

RingSetup ring_at(unsigned ring) {
  RingSetup setup;
  setup.sq_base = kSqBase + 0x10000ull * ring;
  setup.cq_base = kCqBase + 0x10000ull * ring;
  return setup;
}

uint64_t watchdog_bound(const Descriptor& d) {
  const uint64_t s = d.n_words(), length = s + 1;
  const uint64_t alu_operations = 5;
  uint64_t doublings = 0;
  if (!(d.flags() & FLAG_R2N)) {
    uint64_t odd = length;
    while (!(odd & 1)) odd >>= 1;
    doublings = 128 + odd + 1;
  }
  // loads count L words for N, A, B and R², as in the schedule
  uint64_t words = 2 * length + s;
  if (d.opcode() == OP_MODEXP) words += (d.x_bits() + 63) / 64;
  if (d.opcode() == OP_MODMUL) words += length;
  if (d.flags() & FLAG_R2N) words += length;
  return uint64_t(schedule_products(d)) * length * (length + 73) + (alu_operations + doublings) * (32 * length + 256) +
         512 + 4 * words + 4096;
}

unsigned finish(Bench& bench, bool ran) {
  if (ran) {
    bench.check_quiescent();
    bench.clear_interrupts();
  }
  for (const Job& job : bench.jobs()) {
    if (!job.completed && !job.lost) bench.fail(job.label + ": no completion");
  }
  return bench.error_count();
}

uint64_t Placer::place(const std::vector<uint8_t>& bytes, int align) {
  std::mt19937_64& rng = bench_.rng();
  if (fixed_) {
    uint64_t addr = ((next_ + 4095) & ~4095ull) + (align < 0 ? 0 : unsigned(align));
    bench_.mem().write_bytes(addr, bytes);
    next_ = addr + bytes.size();
    return addr;
  }
  uint64_t addr = next_ + 16 * (rng() % 8);
  // sometimes start just below a 4 KB boundary
  if (rng() % 4 == 0) addr = ((addr + 4095) & ~4095ull) + 4096 - 16 * (1 + rng() % 4);
  addr = (addr & ~15ull) + (align < 0 ? rng() % 16 : unsigned(align));
  bench_.mem().write_bytes(addr, bytes);
  next_ = addr + bytes.size() + 16;
  return addr;
}

uint64_t Placer::reserve(size_t length, int align) {
  std::vector<uint8_t> junk(length);
  for (auto& b : junk) b = uint8_t(bench_.rng()());
  return place(junk, align);
}

CrtSpec crt_spec(const CrtKey& key, const BigNum& c, unsigned window, uint8_t flags) {
  CrtSpec spec;
  spec.key = key;
  spec.c = c;
  spec.window = window;
  spec.flags = flags;
  spec.e_bits = std::max(17u, key.e.bit_length());
  return spec;
}

Descriptor build_crt(Bench& bench, Placer& placer, const CrtSpec& spec) {
  std::mt19937_64& rng = bench.rng();
  const CrtKey& key = spec.key;
  const unsigned pw = spec.p_words ? spec.p_words : (key.p.bit_length() + 63) / 64;
  const unsigned qw = spec.q_words ? spec.q_words : (key.q.bit_length() + 63) / 64;
  const unsigned s = spec.s ? spec.s : (key.n.bit_length() + 63) / 64;
  Descriptor d;
  d.set(D_OPCODE, 1, OP_CRT);
  d.set(D_FLAGS, 1, spec.flags);
  d.set(D_WINDOW, 1, spec.window);
  d.set(D_TAG, 4, rng() & 0xffffffff);
  d.set(D_NWORDS, 2, s);
  d.set(D_PWORDS, 2, pw);
  d.set(D_QWORDS, 2, qw);
  d.set(D_EBITS, 2, spec.e_bits);
  if (spec.junk_sizes) {
    d.set(D_XBITS, 2, rng() & 0xffff);
    d.set(D_YBITS, 2, rng() & 0xffff);
  }
  for (unsigned offset = D_PTR_RESULT; offset < 128; offset += 8) d.set(offset, 8, 0x0000000700000000ull + rng() % 0x100000);

  d.set(D_PTR_P, 8, placer.place(key.p.to_be(8ull * pw), spec.align));
  d.set(D_PTR_Q, 8, placer.place(key.q.to_be(8ull * qw), spec.align));
  d.set(D_PTR_X, 8, placer.place(key.dp.to_be(8ull * pw), spec.align));
  d.set(D_PTR_Y, 8, placer.place(key.dq.to_be(8ull * qw), spec.align));
  d.set(D_PTR_QINV, 8, placer.place(key.qinv.to_be(8ull * pw), spec.align));
  d.set(D_PTR_N, 8, placer.place(key.n.to_be(8ull * s), spec.align));
  std::vector<uint8_t> e_bytes = key.e.low_bits(spec.e_bits).to_be((spec.e_bits + 7) / 8);
  if (spec.e_bits % 8) e_bytes[0] |= uint8_t(0xff << (spec.e_bits % 8));
  d.set(D_PTR_E, 8, placer.place(e_bytes, spec.align));
  d.set(D_PTR_A, 8, placer.place(spec.c.to_be(8ull * s), spec.align));
  if (spec.flags & FLAG_R2N) d.set(D_PTR_R2N, 8, placer.place(r_squared(key.n, s).to_be(8ull * s), spec.align));
  if (spec.flags & FLAG_R2P) {
    BigNum r2p = r_squared(key.p, pw);
    if (spec.wrong_r2p) r2p = BigNum::add(r2p, BigNum(1));
    d.set(D_PTR_R2P, 8, placer.place(r2p.to_be(8ull * pw), spec.align));
  }
  if (spec.flags & FLAG_R2Q) d.set(D_PTR_R2Q, 8, placer.place(r_squared(key.q, qw).to_be(8ull * qw), spec.align));
  d.set(D_PTR_RESULT, 8, placer.reserve(8ull * s, spec.result_align));
  return d;
}

}  // namespace tb
