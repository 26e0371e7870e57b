#include "axi_mem.h"

#include <algorithm>
#include <cstdio>

namespace {

// Unwritten memory reads as a fixed pattern of the address.
uint8_t fill_byte(uint64_t addr) {
  uint64_t x = addr * 0x9e3779b97f4a7c15ull;
  return uint8_t(x >> 56) ^ 0x5a;
}

std::string hex(uint64_t value) {
  char buffer[24];
  snprintf(buffer, sizeof buffer, "0x%llx", (unsigned long long)value);
  return buffer;
}

}  // namespace

AxiMem::AxiMem(uint64_t seed, MemListener* listener) : rng_(seed), listener_(listener) {}

uint8_t AxiMem::read_byte(uint64_t addr) const {
  auto it = pages_.find(addr >> 12);
  if (it == pages_.end()) return fill_byte(addr);
  return it->second[addr & 0xfff];
}

void AxiMem::write_byte(uint64_t addr, uint8_t value) {
  auto it = pages_.find(addr >> 12);
  if (it == pages_.end()) {
    std::array<uint8_t, 4096> page;
    for (uint64_t i = 0; i < 4096; i++) page[i] = fill_byte((addr & ~0xfffull) + i);
    it = pages_.emplace(addr >> 12, page).first;
  }
  it->second[addr & 0xfff] = value;
}

void AxiMem::write_bytes(uint64_t addr, const std::vector<uint8_t>& bytes) {
  for (size_t i = 0; i < bytes.size(); i++) write_byte(addr + i, bytes[i]);
}

std::vector<uint8_t> AxiMem::read_bytes(uint64_t addr, size_t length) const {
  std::vector<uint8_t> bytes(length);
  for (size_t i = 0; i < length; i++) bytes[i] = read_byte(addr + i);
  return bytes;
}

uint32_t AxiMem::beat_resp(uint64_t beat_addr, bool is_read) const {
  uint64_t low = beat_addr & ~uint64_t(kBeatBytes - 1);
  for (const auto& range : errors_) {
    if (is_read ? !range.on_read : !range.on_write) continue;
    if (low < range.high && low + kBeatBytes > range.low) return range.resp;
  }
  return RESP_OKAY;
}

bool AxiMem::range_has_error(uint64_t addr, uint64_t length, bool is_read) const {
  if (length == 0) return false;
  uint64_t first = addr & ~uint64_t(kBeatBytes - 1);
  uint64_t last = (addr + length - 1) & ~uint64_t(kBeatBytes - 1);
  for (uint64_t beat = first; beat <= last; beat += kBeatBytes) {
    if (beat_resp(beat, is_read) != RESP_OKAY) return true;
  }
  return false;
}

// Random READY or VALID, with occasional long stalls
bool AxiMem::offer(unsigned channel, double p) {
  if (stall_[channel]) {
    stall_[channel]--;
    return false;
  }
  if (bp_.stall_max && chance(bp_.stall_chance)) {
    stall_[channel] = 1 + unsigned(rng_() % bp_.stall_max);
    return false;
  }
  return chance(p);
}

void AxiMem::reset() {
  reads_.clear();
  writes_.clear();
  ar_ready_ = aw_ready_ = w_ready_ = false;
  ar_wait_ = aw_wait_ = 0;
  r_valid_ = b_valid_ = false;
  held_ar_ = held_aw_ = held_w_ = Held();
}

void AxiMem::drive(AxiPins& pins) {
  pins.arready = ar_ready_;
  pins.awready = aw_ready_;
  pins.wready = w_ready_;
  pins.rvalid = r_valid_;
  pins.rid = 0;
  pins.rdata = r_data_;
  pins.rresp = r_resp_;
  pins.rlast = r_last_;
  pins.bvalid = b_valid_;
  pins.bid = 0;
  pins.bresp = b_resp_;
}

void AxiMem::check_address(const char* channel, uint64_t addr, uint32_t len, uint32_t size,
                           uint32_t burst, uint32_t id, uint32_t lock, uint32_t cache,
                           uint32_t prot, uint32_t qos, uint64_t cycle) {
  std::string where = std::string(channel) + " " + hex(addr) + ": ";
  if (burst != 1) error(cycle, where + "burst type is not INCR");
  if (size != 4) error(cycle, where + "size is not 16 bytes");
  if (len > 15) error(cycle, where + "more than 16 beats");
  if (addr & (kBeatBytes - 1)) error(cycle, where + "address not on a beat");
  if ((addr & 0xfff) + uint64_t(len + 1) * kBeatBytes > 4096)
    error(cycle, where + "burst crosses a 4 KB boundary");
  if (id != 0) error(cycle, where + "ID is not 0");
  if (lock != 0) error(cycle, where + "LOCK is not 0");
  if (cache != 2) error(cycle, where + "CACHE is not 0b0010");
  if (prot != 0) error(cycle, where + "PROT is not 0");
  if (qos != 0) error(cycle, where + "QOS is not 0");
}

void AxiMem::edge(const AxiPins& pins, uint64_t cycle, bool in_reset) {
  if (in_reset) {
    reset();
    return;
  }

  // STABILITY OF HELD PAYLOADS
  if (held_ar_.pending &&
      (!pins.arvalid || pins.araddr != held_ar_.addr || pins.arlen != held_ar_.len))
    error(cycle, "AR dropped or changed before its handshake");
  if (held_aw_.pending &&
      (!pins.awvalid || pins.awaddr != held_aw_.addr || pins.awlen != held_aw_.len))
    error(cycle, "AW dropped or changed before its handshake");
  if (held_w_.pending && (!pins.wvalid || pins.wdata != held_w_.data ||
                          pins.wstrb != held_w_.strb || pins.wlast != held_w_.last))
    error(cycle, "W dropped or changed before its handshake");

  // READ ADDRESS
  if (pins.arvalid && pins.arready) {
    last_ar_wait = ar_wait_;
    check_address("AR", pins.araddr, pins.arlen, pins.arsize, pins.arburst, pins.arid,
                  pins.arlock, pins.arcache, pins.arprot, pins.arqos, cycle);
    uint64_t first = pins.araddr & ~uint64_t(kBeatBytes - 1), end = first + uint64_t(pins.arlen + 1) * kBeatBytes;
    uint64_t extra = 0;
    for (auto it = delays_.begin(); it != delays_.end();) {
      if (first < it->high && end > it->low) {
        extra = std::max(extra, it->cycles);
        if (it->bursts && --it->bursts == 0) {
          it = delays_.erase(it);
          continue;
        }
      }
      ++it;
    }
    delayed_reads_ += extra != 0;
    reads_.push_back({first, pins.arlen + 1, cycle + latency + extra, 0, extra != 0});
    if (reads_.size() > max_reads_) max_reads_ = reads_.size();
    max_bursts_ = std::max<uint64_t>(max_bursts_, reads_.size() + writes_.size());
    listener_->on_ar(pins.araddr, pins.arlen + 1, cycle);
  }
  ar_wait_ = pins.arvalid && !pins.arready ? ar_wait_ + 1 : 0;
  held_ar_.pending = pins.arvalid && !pins.arready;
  held_ar_.addr = pins.araddr;
  held_ar_.len = pins.arlen;

  // WRITE ADDRESS
  if (pins.awvalid && pins.awready) {
    last_aw_wait = aw_wait_;
    check_address("AW", pins.awaddr, pins.awlen, pins.awsize, pins.awburst, pins.awid,
                  pins.awlock, pins.awcache, pins.awprot, pins.awqos, cycle);
    uint64_t due = cycle + (write_latency >= 0 ? unsigned(write_latency) : latency);
    if (b_hold_.armed && !b_hold_.started && b_hold_.matches(pins.awaddr)) {
      b_hold_.started = true;
      b_hold_.start = cycle;
      due = std::max(due, cycle + b_hold_.cycles);
    }
    writes_.push_back({pins.awaddr & ~uint64_t(kBeatBytes - 1), pins.awlen + 1, due, 0, RESP_OKAY});
    max_bursts_ = std::max<uint64_t>(max_bursts_, reads_.size() + writes_.size());
    listener_->on_aw(pins.awaddr, pins.awlen + 1, cycle);
  }
  aw_wait_ = pins.awvalid && !pins.awready ? aw_wait_ + 1 : 0;
  held_aw_.pending = pins.awvalid && !pins.awready;
  held_aw_.addr = pins.awaddr;
  held_aw_.len = pins.awlen;

  // WRITE DATA
  WriteBurst* target = nullptr;
  for (auto& burst : writes_) {
    if (burst.beats_received < burst.beats) {
      target = &burst;
      break;
    }
  }
  if (pins.wvalid && !target) error(cycle, "WVALID before the AW of its burst");
  if (pins.wvalid && pins.wready && target) {
    {
      unsigned beat = target->beats_received++;
      uint64_t beat_addr = target->addr + uint64_t(beat) * kBeatBytes;
      bool last = target->beats_received == target->beats;
      if (pins.wlast != last) error(cycle, "WLAST wrong at " + hex(beat_addr));
      uint32_t resp = beat_resp(beat_addr, false);
      if (resp != RESP_OKAY && target->resp == RESP_OKAY) target->resp = resp;
      for (unsigned i = 0; i < kBeatBytes; i++) {
        if (!((pins.wstrb >> i) & 1)) continue;
        if (resp == RESP_OKAY) write_byte(beat_addr + i, pins.wdata[i]);
        listener_->on_w_byte(target->addr, beat_addr + i, pins.wdata[i], cycle);
      }
    }
  }
  held_w_.pending = pins.wvalid && !pins.wready;
  held_w_.data = pins.wdata;
  held_w_.strb = pins.wstrb;
  held_w_.last = pins.wlast;

  // READ DATA
  if (r_valid_ && pins.rready) {
    ReadBurst& burst = reads_.front();
    if (burst.delayed) last_delayed_beat_ = cycle;
    burst.next_beat++;
    if (burst.next_beat == burst.beats) reads_.pop_front();
    r_valid_ = false;
  }
  if (!r_valid_ && !reads_.empty() && cycle + 1 >= reads_.front().first_cycle &&
      offer(3, bp_.r_valid)) {
    const ReadBurst& burst = reads_.front();
    uint64_t beat_addr = burst.addr + uint64_t(burst.next_beat) * kBeatBytes;
    r_resp_ = beat_resp(beat_addr, true);
    for (unsigned i = 0; i < kBeatBytes; i++) r_data_[i] = read_byte(beat_addr + i);
    r_last_ = burst.next_beat + 1 == burst.beats;
    r_valid_ = true;
  }

  // WRITE RESPONSE
  if (b_valid_ && pins.bready) {
    WriteBurst burst = writes_.front();
    writes_.pop_front();
    b_valid_ = false;
    listener_->on_b(burst.addr, burst.beats, burst.resp, cycle);
  }
  if (!b_valid_ && !writes_.empty() && writes_.front().beats_received == writes_.front().beats &&
      cycle + 1 >= writes_.front().first_cycle && offer(4, bp_.b_valid)) {
    b_resp_ = writes_.front().resp;
    b_valid_ = true;
  }

  // READY FOR NEXT CYCLE
  ar_ready_ = offer(0, bp_.ar_ready);
  aw_ready_ = offer(1, bp_.aw_ready);
  w_ready_ = offer(2, bp_.w_ready);
  const bool ar_waiting = pins.arvalid && !pins.arready;
  const bool aw_waiting = pins.awvalid && !pins.awready;

  // fixed wait of every address, from its first VALID cycle
  if (ar_ready_wait) ar_ready_ = ar_ready_ && ar_waiting && ar_wait_ >= ar_ready_wait;
  if (aw_ready_wait) aw_ready_ = aw_ready_ && aw_waiting && aw_wait_ >= aw_ready_wait;

  // While a hold is armed, AWREADY rises only for an AW already waiting, so
  // that the chosen AW always meets it low in its first VALID cycle.
  if (aw_hold_.armed) {
    if (!aw_hold_.started && aw_waiting && aw_hold_.matches(pins.awaddr)) {
      aw_hold_.started = true;
      aw_hold_.start = cycle;
    }
    if (!aw_hold_.started) aw_ready_ = aw_ready_ && aw_waiting;
    else if (cycle + 1 < aw_hold_.start + aw_hold_.cycles) aw_ready_ = false;
    else aw_hold_.armed = false;
  }

  // one burst at a time, AR and AW taking turns when both wait
  if (one_burst) {
    const bool idle_now = reads_.empty() && writes_.empty();
    const bool take_write = aw_waiting && (!ar_waiting || write_turn_);
    ar_ready_ = ar_ready_ && idle_now && ar_waiting && !take_write;
    aw_ready_ = aw_ready_ && idle_now && take_write;
    if (ar_ready_ || aw_ready_) write_turn_ = ar_ready_;
  }

  // ADDRESS HOLDS
  if (!address_holds_.empty()) {
    bool ar_gated = false, aw_gated = false, ar_held = false, aw_held = false;
    for (AddressHold& hold : address_holds_) {
      const bool waiting = hold.write ? aw_waiting : ar_waiting;
      const bool taken = hold.write ? pins.awvalid && pins.awready : pins.arvalid && pins.arready;
      const uint64_t addr = hold.write ? pins.awaddr : pins.araddr;
      const unsigned wait = hold.write ? aw_wait_ : ar_wait_;
      bool& gated = hold.write ? aw_gated : ar_gated;
      bool& held = hold.write ? aw_held : ar_held;
      const bool inside = addr >= hold.low && addr < hold.high;
      if (taken && inside && hold.in_force()) hold.accepted++;
      if (!hold.in_force()) continue;
      gated = true;
      if (!waiting || !inside) continue;
      if (wait == 1) {
        hold.started++;
        hold.last_start = cycle;
      }
      if (wait < hold.cycles) held = true;
    }
    if (ar_gated) ar_ready_ = ar_ready_ && ar_waiting && !ar_held;
    if (aw_gated) aw_ready_ = aw_ready_ && aw_waiting && !aw_held;
  }

  // WRITE RESPONSE FROM THE LAST W
  // The response is timed from the burst's last W beat, so its due cycle is
  // parked at the largest value until then. This drops any hold_b_valid.
  if (response_after_last_w >= 0) {
    const uint64_t awaiting = ~0ull;
    if (pins.awvalid && pins.awready) writes_.back().first_cycle = awaiting;
    for (WriteBurst& burst : writes_) {
      if (burst.first_cycle == awaiting && burst.beats_received == burst.beats)
        burst.first_cycle = cycle + unsigned(response_after_last_w);
    }
  }
}
