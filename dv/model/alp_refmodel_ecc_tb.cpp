#include <cstdio>
#include <random>

#include "Valp_refmodel_ecc_tb.h"
#include "alp_model_ecc.h"
#include "verilated.h"

namespace {

using alp::CodeWord;

CodeWord read_cw(const VlWide<3> &w) {
  CodeWord cw;
  cw.data = (uint64_t{w[1]} << 32) | w[0];
  cw.check = static_cast<uint8_t>(w[2] & 0xFF);
  return cw;
}

void write_cw(VlWide<3> &w, const CodeWord &cw) {
  w[0] = static_cast<uint32_t>(cw.data);
  w[1] = static_cast<uint32_t>(cw.data >> 32);
  w[2] = cw.check;
}

}  // namespace

// the shared SECDED cells against the model's code
int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Valp_refmodel_ecc_tb top;
  std::mt19937_64 rng(3);
  unsigned failures = 0;
  unsigned checks = 0;
  auto fail = [&](const char *what, uint64_t data, unsigned a, unsigned b) {
    if (++failures <= 10) {
      std::printf("FAIL: %s, data 0x%016llx, bits %u %u\n", what,
                  static_cast<unsigned long long>(data), a, b);
    }
  };

  for (unsigned n = 0; n < 3000; n++) {
    uint64_t data = n < 64 ? uint64_t{1} << n : rng();
    bool poison = n >= 64 && (n % 5) == 0;
    top.i_data = data;
    top.i_poison = poison;
    top.eval();
    CodeWord want = alp::secded_encode(data, poison);
    CodeWord got = read_cw(top.o_cw);
    checks++;
    if (got.data != want.data || got.check != want.check) {
      fail("encoder differs from the code", data, 0, 0);
    }
    if (poison) {
      write_cw(top.i_cw, want);
      top.eval();
      checks++;
      if (!top.o_poison || top.o_corrected) {
        fail("poison not decoded as poison", data, 0, 0);
      }
      continue;
    }

    // clean, every single error, and some double errors
    write_cw(top.i_cw, want);
    top.eval();
    checks++;
    if (top.o_data != data || top.o_corrected || top.o_uncorrectable || top.o_poison) {
      fail("clean word", data, 0, 0);
    }
    for (unsigned bit = 0; bit < 72; bit++) {
      write_cw(top.i_cw, alp::flip_bit(want, bit));
      top.eval();
      checks++;
      if (top.o_data != data || !top.o_corrected || top.o_uncorrectable || top.o_poison) {
        fail("single error", data, bit, 0);
      }
    }
    for (unsigned pair = 0; pair < 8; pair++) {
      unsigned a = static_cast<unsigned>(rng() % 72);
      unsigned b = (a + 1 + static_cast<unsigned>(rng() % 71)) % 72;
      CodeWord bad = alp::flip_bit(alp::flip_bit(want, a), b);
      if (alp::secded_syndrome(bad) == alp::kPoisonCheck) {
        continue;
      }
      write_cw(top.i_cw, bad);
      top.eval();
      checks++;
      if (top.o_corrected || !(top.o_uncorrectable || top.o_poison)) {
        fail("double error", data, a, b);
      }
    }
  }
  top.final();
  std::printf("secded cells against the model: %u checks, %u failed: %s\n", checks, failures,
              failures == 0 ? "PASS" : "FAIL");
  return failures == 0 ? 0 : 1;
}
