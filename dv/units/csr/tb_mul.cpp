#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "Valp_thread_mul.h"
#include "verilated.h"

namespace {

struct Op {
  bool valid = false;
  uint64_t expected = 0;
  unsigned funct3 = 0;
  bool word = false;
  uint64_t a = 0;
  uint64_t b = 0;
};

uint64_t reference(unsigned funct3, bool word, uint64_t a, uint64_t b) {
  using u128 = unsigned __int128;
  using s128 = __int128;
  if (word) {
    return static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(static_cast<uint32_t>(a * b))));
  }
  switch (funct3) {
    case 0:
      return a * b;
    case 1:
      return static_cast<uint64_t>(
          static_cast<u128>(static_cast<s128>(static_cast<int64_t>(a)) * static_cast<s128>(static_cast<int64_t>(b))) >> 64);
    case 2:
      return static_cast<uint64_t>(
          static_cast<u128>(static_cast<s128>(static_cast<int64_t>(a)) * static_cast<s128>(b)) >> 64);
    default:
      return static_cast<uint64_t>((static_cast<u128>(a) * static_cast<u128>(b)) >> 64);
  }
}

const uint64_t kBoundary[] = {
    0x0ULL,
    0x1ULL,
    0x2ULL,
    0xFFFFFFFFFFFFFFFFULL,
    0xFFFFFFFFFFFFFFFEULL,
    0x8000000000000000ULL,
    0x7FFFFFFFFFFFFFFFULL,
    0x8000000000000001ULL,
    0x00000000FFFFFFFFULL,
    0x0000000080000000ULL,
    0x000000007FFFFFFFULL,
    0xFFFFFFFF80000000ULL,
    0x000000000000FFFFULL,
    0xFFFF0000FFFF0000ULL,
    0x0000FFFF0000FFFFULL,
    0xAAAAAAAAAAAAAAAAULL,
    0x5555555555555555ULL,
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  context->randSeed(7);
  auto dut = std::make_unique<Valp_thread_mul>(context.get());

  std::mt19937_64 rng(0x6d756c);
  const size_t boundary_count = sizeof(kBoundary) / sizeof(kBoundary[0]);

  auto operand = [&]() -> uint64_t {
    switch (rng() % 4) {
      case 0:
        return kBoundary[rng() % boundary_count];
      case 1:
        return rng() & (0xFFFFULL << (16 * (rng() % 4)));
      default:
        return rng();
    }
  };

  auto clock = [&]() {
    dut->i_clk = 0;
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
  };

  dut->i_rst_n = 0;
  dut->i_hold = 0;
  dut->i_valid = 0;
  for (int i = 0; i < 4; i++) clock();
  dut->i_rst_n = 1;

  Op mem_stage;
  Op wb_stage;
  Op product;
  long checks = 0;
  long errors = 0;
  const long cycles = 400000;
  int boundary_index = 0;

  for (long cycle = 0; cycle < cycles; cycle++) {
    Op ex;
    ex.valid = (rng() % 8) != 0;
    ex.word = (rng() % 5) == 0;
    ex.funct3 = ex.word ? 0 : static_cast<unsigned>(rng() % 4);
    // every pair of boundary operands first, then random ones
    if (boundary_index < static_cast<int>(boundary_count * boundary_count * 5)) {
      const int pair = boundary_index / 5;
      const int kind = boundary_index % 5;
      ex.a = kBoundary[pair / boundary_count];
      ex.b = kBoundary[pair % boundary_count];
      ex.word = kind == 4;
      ex.funct3 = ex.word ? 0 : static_cast<unsigned>(kind);
      ex.valid = true;
    } else {
      ex.a = operand();
      ex.b = operand();
    }
    const bool hold = (rng() % 5) == 0;

    // a reset in mid-traffic empties the pipeline
    if (cycle % 50000 == 25000) {
      dut->i_rst_n = 0;
      dut->i_valid = 1;
      clock();
      clock();
      dut->i_rst_n = 1;
      mem_stage = Op();
      wb_stage = Op();
      product = Op();
    }
    ex.expected = reference(ex.funct3, ex.word, ex.a, ex.b);

    dut->i_hold = hold;
    dut->i_valid = ex.valid;
    dut->i_funct3 = ex.funct3;
    dut->i_word = ex.word;
    dut->i_a = ex.a;
    dut->i_b = ex.b;
    clock();

    // a hold keeps EX and MEM and sends a bubble to WB, the product register follows WB
    product = wb_stage;
    if (!hold) {
      if (ex.valid) boundary_index++;
      wb_stage = mem_stage;
      mem_stage = ex;
    } else {
      wb_stage = Op();
    }

    if (product.valid) {
      checks++;
      if (dut->o_result != product.expected) {
        if (errors < 10) {
          std::printf("FAIL cycle %ld funct3 %u word %d a %016llx b %016llx: got %016llx expected %016llx\n", cycle,
                      product.funct3, product.word, static_cast<unsigned long long>(product.a),
                      static_cast<unsigned long long>(product.b), static_cast<unsigned long long>(dut->o_result),
                      static_cast<unsigned long long>(product.expected));
        }
        errors++;
      }
    }
  }

  dut->final();
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  std::printf("mul: %ld checks, %ld errors\n", checks, errors);
  std::printf("%s: mul\n", (errors == 0 && checks > 0) ? "PASS" : "FAIL");
  return (errors == 0 && checks > 0) ? 0 : 1;
}
