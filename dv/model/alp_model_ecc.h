#pragma once

#include <cstdint>

namespace alp {

constexpr uint8_t kPoisonCheck = 0xFF;

struct CodeWord {
  uint64_t data = 0;
  uint8_t check = 0;
};

enum class EccStatus : uint8_t { kClean, kCorrected, kUncorrectable, kPoison };

struct EccResult {
  EccStatus status = EccStatus::kClean;
  uint64_t data = 0;
  // flipped bit of the 72-bit word when corrected (64..71 are check bits)
  int bit = -1;
};

// check column of data bit i
uint8_t secded_column(unsigned bit);
uint8_t secded_check(uint64_t data);
CodeWord secded_encode(uint64_t data, bool poison = false);
uint8_t secded_syndrome(const CodeWord &cw);
EccResult secded_decode(const CodeWord &cw);
CodeWord flip_bit(CodeWord cw, unsigned bit);

}  // namespace alp
