#pragma once

#include <cstdint>
#include <functional>
#include <random>
#include <string>

struct AxilPins {
  // DRIVER TO SLAVE
  bool awvalid = false;
  uint32_t awaddr = 0;
  bool wvalid = false;
  uint32_t wdata = 0, wstrb = 0;
  bool bready = false;
  bool arvalid = false;
  uint32_t araddr = 0;
  bool rready = false;

  // SLAVE TO DRIVER
  bool awready = false, wready = false;
  bool bvalid = false;
  uint32_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0, rresp = 0;
};

// One write and one read at a time, each channel with its own random delay.
class AxilDriver {
 public:
  typedef std::function<void(uint64_t, const std::string&)> ErrorFn;

  AxilDriver(uint64_t seed, ErrorFn error) : rng_(seed), error_(error) {}

  void set_delays(unsigned max_delay, double ready_chance) {
    max_delay_ = max_delay;
    ready_chance_ = ready_chance;
  }

  void start_write(uint32_t addr, uint32_t data, uint32_t strb, bool immediate = false);
  void start_read(uint32_t addr, bool immediate = false);
  bool write_busy() const { return write_.active; }
  bool read_busy() const { return read_.active; }
  uint32_t read_data() const { return read_.data; }
  uint64_t write_accept_cycle() const { return write_.accept_cycle; }
  uint64_t read_accept_cycle() const { return read_.accept_cycle; }
  uint64_t write_done_cycle() const { return write_.done_cycle; }

  void reset();
  void drive(AxilPins& pins);
  void edge(const AxilPins& pins, uint64_t cycle, bool in_reset);

 private:
  struct Write {
    bool active = false;
    uint32_t addr = 0, data = 0, strb = 0;
    unsigned aw_delay = 0, w_delay = 0;
    bool aw_done = false, w_done = false, b_ready = false;
    uint64_t accept_cycle = 0, done_cycle = 0;
  };
  struct Read {
    bool active = false;
    uint32_t addr = 0, data = 0;
    unsigned ar_delay = 0;
    bool ar_done = false, r_ready = false;
    uint64_t accept_cycle = 0;
  };

  unsigned delay() {
    return max_delay_ ? unsigned(std::uniform_int_distribution<unsigned>(0, max_delay_)(rng_)) : 0;
  }
  bool chance() {
    return ready_chance_ >= 1.0 || std::uniform_real_distribution<double>(0, 1)(rng_) < ready_chance_;
  }

  std::mt19937_64 rng_;
  ErrorFn error_;
  unsigned max_delay_ = 0;
  double ready_chance_ = 1.0;
  Write write_;
  Read read_;
  bool b_seen_pending_ = false, r_seen_pending_ = false;
  uint32_t r_seen_data_ = 0;
};
