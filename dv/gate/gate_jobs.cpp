#include <array>
#include <cstdio>
#include <fstream>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "cases.h"
#include "keys.h"
#include "model.h"

namespace {

// MEMORY LAYOUT
const uint64_t kMemBytes = 0x10000;
const uint64_t kSqBase = 0x1000;
const uint64_t kCqBase = 0x2000;
const uint64_t kDataBase = 0x3000;
const unsigned kRingLog2 = 4;
const unsigned kSqEntry = 128;
const unsigned kCqEntry = 16;
const unsigned kWordBytes = 16;

struct Image {
  std::vector<uint8_t> initial = std::vector<uint8_t>(kMemBytes, 0);
  std::vector<uint8_t> expect = std::vector<uint8_t>(kMemBytes, 0);
  std::vector<uint8_t> compare = std::vector<uint8_t>(kMemBytes, 0);
  uint64_t next = kDataBase;

  void write(uint64_t addr, const std::vector<uint8_t>& bytes) {
    if (addr + bytes.size() > kMemBytes) throw std::runtime_error("job data past the memory window");
    for (size_t i = 0; i < bytes.size(); i++) initial[addr + i] = expect[addr + i] = bytes[i];
  }

  void check(uint64_t addr, const std::vector<uint8_t>& bytes) {
    for (size_t i = 0; i < bytes.size(); i++) {
      expect[addr + i] = bytes[i];
      compare[addr + i] = 1;
    }
  }

  uint64_t place(const std::vector<uint8_t>& bytes) {
    uint64_t addr = next;
    write(addr, bytes);
    next = (addr + bytes.size() + 2 * kWordBytes - 1) & ~uint64_t(kWordBytes - 1);
    return addr;
  }

  // A result buffer starts full of a pattern the job must overwrite.
  uint64_t reserve(size_t length) { return place(std::vector<uint8_t>(length, 0xa5)); }

  MemView view() const {
    MemView mem;
    mem.read = [this](uint64_t addr, size_t length) {
      if (addr + length > kMemBytes) throw std::runtime_error("model read past the memory window");
      return std::vector<uint8_t>(initial.begin() + addr, initial.begin() + addr + length);
    };
    mem.has_error = [](uint64_t, uint64_t, bool) { return false; };
    return mem;
  }
};

Descriptor modexp_job(Image& image, std::mt19937_64& rng, unsigned s, unsigned x_bits, unsigned window) {
  BigNum n = BigNum::random_bits(64 * s, rng);
  n = BigNum::add(n.low_bits(64 * s - 1), BigNum::power_of_two(64 * s - 1));
  if (!n.is_odd()) n = BigNum::add(n, BigNum(1));
  BigNum a = BigNum::random_below(n, rng);
  BigNum x = BigNum::random_bits(x_bits, rng);
  if (!x.bit(x_bits - 1)) x = BigNum::add(x, BigNum::power_of_two(x_bits - 1));

  Descriptor d;
  d.set(D_OPCODE, 1, OP_MODEXP);
  d.set(D_WINDOW, 1, window);
  d.set(D_TAG, 4, rng() & 0xffffffff);
  d.set(D_NWORDS, 2, s);
  d.set(D_XBITS, 2, x_bits);
  d.set(D_PTR_N, 8, image.place(n.to_be(8ull * s)));
  d.set(D_PTR_A, 8, image.place(a.to_be(8ull * s)));
  d.set(D_PTR_X, 8, image.place(x.to_be((x_bits + 7) / 8)));
  d.set(D_PTR_RESULT, 8, image.reserve(8ull * s));
  return d;
}

Descriptor crt_job(Image& image, std::mt19937_64& rng, unsigned p_bits, unsigned q_bits, unsigned window) {
  KeyRequest request;
  request.p_bits = p_bits;
  request.q_bits = q_bits;
  CrtKey key = make_crt_key(rng, request);
  const unsigned pw = (p_bits + 63) / 64, qw = (q_bits + 63) / 64, s = (key.n.bit_length() + 63) / 64;
  const unsigned e_bits = key.e.bit_length();
  BigNum c = BigNum::random_below(key.n, rng);

  Descriptor d;
  d.set(D_OPCODE, 1, OP_CRT);
  d.set(D_WINDOW, 1, window);
  d.set(D_TAG, 4, rng() & 0xffffffff);
  d.set(D_NWORDS, 2, s);
  d.set(D_PWORDS, 2, pw);
  d.set(D_QWORDS, 2, qw);
  d.set(D_EBITS, 2, e_bits);
  d.set(D_PTR_P, 8, image.place(key.p.to_be(8ull * pw)));
  d.set(D_PTR_Q, 8, image.place(key.q.to_be(8ull * qw)));
  d.set(D_PTR_X, 8, image.place(key.dp.to_be(8ull * pw)));
  d.set(D_PTR_Y, 8, image.place(key.dq.to_be(8ull * qw)));
  d.set(D_PTR_QINV, 8, image.place(key.qinv.to_be(8ull * pw)));
  d.set(D_PTR_N, 8, image.place(key.n.to_be(8ull * s)));
  d.set(D_PTR_E, 8, image.place(key.e.to_be((e_bits + 7) / 8)));
  d.set(D_PTR_A, 8, image.place(c.to_be(8ull * s)));
  d.set(D_PTR_RESULT, 8, image.reserve(8ull * s));
  return d;
}

void write_hex(const std::string& path, const std::vector<uint8_t>& bytes) {
  std::ofstream file(path);
  for (uint64_t word = 0; word < kMemBytes / kWordBytes; word++) {
    for (int lane = kWordBytes - 1; lane >= 0; lane--) {
      char text[3];
      snprintf(text, sizeof text, "%02x", bytes[word * kWordBytes + lane]);
      file << text;
    }
    file << "\n";
  }
  if (!file) throw std::runtime_error("cannot write " + path);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    fprintf(stderr, "usage: gate_jobs <case list> <output folder>\n");
    return 1;
  }
  try {
    std::string error;
    std::vector<Case> cases = read_cases(argv[1], &error);
    if (!error.empty()) throw std::runtime_error(error);
    if (cases.size() != 1) throw std::runtime_error(std::string(argv[1]) + " must hold exactly one case");
    const Case& c = cases[0];
    std::mt19937_64 rng(c.seed());
    const std::string out = argv[2];

    // JOBS
    Image image;
    std::vector<Descriptor> jobs;
    jobs.push_back(modexp_job(image, rng, c.get("s", 1), c.get("xbits", 16), c.get("w", 2)));
    jobs.push_back(crt_job(image, rng, c.get("pbits", 64), c.get("qbits", 64), c.get("w", 2)));

    // EXPECTED RESULTS AND COMPLETIONS
    for (unsigned index = 0; index < jobs.size(); index++) {
      const Descriptor& d = jobs[index];
      image.write(kSqBase + kSqEntry * index, std::vector<uint8_t>(d.bytes.begin(), d.bytes.end()));
      JobExpect expect = evaluate_job(d, image.view());
      if (expect.status != ST_OK) throw std::runtime_error("model rejects job " + std::to_string(index));
      image.check(expect.result_addr, expect.result);

      // CYCLES (bytes 8 to 11) depends on the memory's timing and is left out.
      std::vector<uint8_t> record(kCqEntry, 0);
      for (unsigned i = 0; i < 4; i++) record[i] = uint8_t(d.tag() >> (8 * i));
      record[4] = uint8_t(index);
      record[6] = expect.status;
      const uint64_t entry = kCqBase + kCqEntry * index;
      image.check(entry, std::vector<uint8_t>(record.begin(), record.begin() + 8));
      image.check(entry + 12, std::vector<uint8_t>(record.begin() + 12, record.end()));
      printf("job %u: %s, tag %08x, result at 0x%llx\n", index, d.opcode() == OP_CRT ? "CRT" : "MODEXP", d.tag(),
             (unsigned long long)expect.result_addr);
    }

    // OUTPUT
    write_hex(out + "/memory.hex", image.initial);
    write_hex(out + "/expect.hex", image.expect);
    write_hex(out + "/compare.hex", image.compare);
    std::ofstream params(out + "/gate_jobs.vh");
    params << "localparam MEM_WORDS = " << kMemBytes / kWordBytes << ";\n"
           << "localparam [63:0] SQ_BASE = 64'h" << std::hex << kSqBase << ";\n"
           << "localparam [63:0] CQ_BASE = 64'h" << kCqBase << ";\n"
           << "localparam [31:0] RING_SIZE = 32'h" << (kRingLog2 | kRingLog2 << 8) << ";\n"
           << std::dec << "localparam JOB_COUNT = " << jobs.size() << ";\n";
    if (!params) throw std::runtime_error("cannot write " + out + "/gate_jobs.vh");
  } catch (const std::exception& e) {
    fprintf(stderr, "gate_jobs: %s\n", e.what());
    return 1;
  }
  return 0;
}
