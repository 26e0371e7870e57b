#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "bignum.h"

// OPCODES AND FLAGS
enum Opcode : uint8_t { OP_MODEXP = 1, OP_CRT = 2, OP_MULTIEXP = 3, OP_MODMUL = 4 };
enum Flag : uint8_t { FLAG_FOLD = 1, FLAG_R2N = 2, FLAG_R2P = 4, FLAG_R2Q = 8 };

// STATUS CODES
enum Status : uint8_t {
  ST_OK = 0,
  ST_BAD_OPCODE = 1,
  ST_BAD_SIZE = 2,
  ST_EVEN_MODULUS = 3,
  ST_ZERO_EXPONENT = 4,
  ST_BASE_RANGE = 5,
  ST_FOLD_FORM = 6,
  ST_BUS_ERROR = 7,
  ST_FAULT_RESIDUE = 8,
  ST_FAULT_RANGE = 9,
  ST_FAULT_VERIFY = 10,
  ST_FAULT_ECC = 11,
  ST_FAULT_WATCHDOG = 12,
  ST_ABORTED = 13,
};
const char* status_name(unsigned status);

// DESCRIPTOR BYTE OFFSETS
enum DescOffset : unsigned {
  D_OPCODE = 0,
  D_FLAGS = 1,
  D_WINDOW = 2,
  D_RSVD0 = 3,
  D_TAG = 4,
  D_NWORDS = 8,
  D_PWORDS = 10,
  D_QWORDS = 12,
  D_RSVD1 = 14,
  D_XBITS = 16,
  D_YBITS = 18,
  D_EBITS = 20,
  D_RSVD2 = 22,
  D_PTR_RESULT = 24,
  D_PTR_N = 32,
  D_PTR_A = 40,
  D_PTR_B = 48,
  D_PTR_X = 56,
  D_PTR_Y = 64,
  D_PTR_P = 72,
  D_PTR_Q = 80,
  D_PTR_QINV = 88,
  D_PTR_E = 96,
  D_PTR_R2N = 104,
  D_PTR_R2P = 112,
  D_PTR_R2Q = 120,
};

struct Descriptor {
  std::array<uint8_t, 128> bytes{};

  uint64_t get(unsigned offset, unsigned width) const;
  void set(unsigned offset, unsigned width, uint64_t value);

  uint8_t opcode() const { return uint8_t(get(D_OPCODE, 1)); }
  uint8_t flags() const { return uint8_t(get(D_FLAGS, 1)); }
  uint8_t window() const { return uint8_t(get(D_WINDOW, 1)); }
  uint32_t tag() const { return uint32_t(get(D_TAG, 4)); }
  unsigned n_words() const { return unsigned(get(D_NWORDS, 2)); }
  unsigned p_words() const { return unsigned(get(D_PWORDS, 2)); }
  unsigned q_words() const { return unsigned(get(D_QWORDS, 2)); }
  unsigned x_bits() const { return unsigned(get(D_XBITS, 2)); }
  unsigned y_bits() const { return unsigned(get(D_YBITS, 2)); }
  unsigned e_bits() const { return unsigned(get(D_EBITS, 2)); }
  uint64_t ptr(unsigned offset) const { return get(offset, 8); }
};

// COMPLETION RECORD
struct Completion {
  uint32_t tag = 0;
  uint16_t index = 0;
  uint8_t status = 0;
  uint8_t flags = 0;
  uint32_t cycles = 0;
  uint32_t reserved = 0;

  static Completion parse(const std::array<uint8_t, 16>& bytes);
};

struct Region {
  uint64_t addr;
  uint64_t length;
};

// What the specification says a job does
struct JobExpect {
  uint8_t status = ST_OK;
  bool result_may_write = false;  // OK, or an error on the result write itself
  uint64_t result_addr = 0;
  std::vector<uint8_t> result;  // 8 s bytes, big-endian
  std::vector<Region> reads;    // operand strings the job reads
  unsigned products = 0;        // Montgomery products of the schedule
};

// Memory as the model sees it: contents and the error responses of a range
struct MemView {
  std::function<std::vector<uint8_t>(uint64_t, size_t)> read;
  std::function<bool(uint64_t, uint64_t, bool)> has_error;  // addr, length, is_read
};

// Model of one job from its descriptor and memory. Results come from BigNum
// and are compared with OpenSSL; a disagreement throws.
JobExpect evaluate_job(const Descriptor& desc, const MemView& mem);

// Schedule length of MODEXP and MODMUL from the architecture note
unsigned schedule_products(const Descriptor& desc);

// R^2 mod N with R = 2^(64(s+1))
BigNum r_squared(const BigNum& n, unsigned words);
