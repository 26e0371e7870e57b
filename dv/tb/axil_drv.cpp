#include "axil_drv.h"

void AxilDriver::start_write(uint32_t addr, uint32_t data, uint32_t strb, bool immediate) {
  write_ = Write();
  write_.active = true;
  write_.addr = addr;
  write_.data = data;
  write_.strb = strb;
  write_.aw_delay = immediate ? 0 : delay();
  write_.w_delay = immediate ? 0 : delay();
  write_.b_ready = immediate || chance();
}

void AxilDriver::start_read(uint32_t addr, bool immediate) {
  read_ = Read();
  read_.active = true;
  read_.addr = addr;
  read_.ar_delay = immediate ? 0 : delay();
  read_.r_ready = immediate || chance();
}

void AxilDriver::reset() {
  write_ = Write();
  read_ = Read();
  b_seen_pending_ = r_seen_pending_ = false;
}

void AxilDriver::drive(AxilPins& pins) {
  pins.awvalid = write_.active && !write_.aw_done && write_.aw_delay == 0;
  pins.awaddr = write_.addr;
  pins.wvalid = write_.active && !write_.w_done && write_.w_delay == 0;
  pins.wdata = write_.data;
  pins.wstrb = write_.strb;
  pins.bready = write_.active && write_.aw_done && write_.w_done && write_.b_ready;
  pins.arvalid = read_.active && !read_.ar_done && read_.ar_delay == 0;
  pins.araddr = read_.addr;
  pins.rready = read_.active && read_.ar_done && read_.r_ready;
}

void AxilDriver::edge(const AxilPins& pins, uint64_t cycle, bool in_reset) {
  if (in_reset) return;

  // SLAVE VALID STABILITY
  if (b_seen_pending_ && !pins.bvalid) error_(cycle, "AXI-Lite BVALID dropped before BREADY");
  if (r_seen_pending_ && (!pins.rvalid || pins.rdata != r_seen_data_))
    error_(cycle, "AXI-Lite RVALID dropped or RDATA changed before RREADY");
  b_seen_pending_ = pins.bvalid && !pins.bready;
  r_seen_pending_ = pins.rvalid && !pins.rready;
  r_seen_data_ = pins.rdata;

  // WRITE
  if (pins.bvalid && !(write_.active && write_.aw_done && write_.w_done))
    error_(cycle, "AXI-Lite BVALID without a complete write");
  if (write_.active) {
    if (pins.awvalid && pins.awready) write_.aw_done = true;
    if (pins.wvalid && pins.wready) write_.w_done = true;
    if (write_.aw_done && write_.w_done && !write_.accept_cycle) write_.accept_cycle = cycle;
    if (write_.aw_delay) write_.aw_delay--;
    if (write_.w_delay) write_.w_delay--;
    if (pins.bvalid && pins.bready) {
      if (pins.bresp != 0) error_(cycle, "AXI-Lite BRESP is not OKAY");
      write_.active = false;
      write_.done_cycle = cycle;
    } else if (write_.aw_done && write_.w_done) {
      write_.b_ready = chance();
    }
  }

  // READ
  if (pins.rvalid && !(read_.active && read_.ar_done))
    error_(cycle, "AXI-Lite RVALID without a read");
  if (read_.active) {
    if (pins.arvalid && pins.arready) {
      read_.ar_done = true;
      read_.accept_cycle = cycle;
    }
    if (read_.ar_delay) read_.ar_delay--;
    if (pins.rvalid && pins.rready) {
      if (pins.rresp != 0) error_(cycle, "AXI-Lite RRESP is not OKAY");
      read_.data = pins.rdata;
      read_.active = false;
    } else if (read_.ar_done) {
      read_.r_ready = chance();
    }
  }
}
