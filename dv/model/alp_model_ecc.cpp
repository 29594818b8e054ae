#include "alp_model_ecc.h"

#include <array>
#include <bit>

namespace alp {

namespace {

// data bit i takes the i-th weight-3 byte in ascending order, then weight-5 bytes
std::array<uint8_t, 64> make_columns() {
  std::array<uint8_t, 64> cols{};
  unsigned n = 0;
  for (unsigned weight : {3u, 5u}) {
    for (unsigned v = 0; v < 256 && n < 64; v++) {
      if (std::popcount(v) == static_cast<int>(weight)) {
        cols[n++] = static_cast<uint8_t>(v);
      }
    }
  }
  return cols;
}

const std::array<uint8_t, 64> kColumns = make_columns();

}  // namespace

uint8_t secded_column(unsigned bit) { return kColumns[bit]; }

uint8_t secded_check(uint64_t data) {
  uint8_t check = 0;
  for (unsigned i = 0; i < 64; i++) {
    if ((data >> i) & 1) {
      check ^= kColumns[i];
    }
  }
  return check;
}

CodeWord secded_encode(uint64_t data, bool poison) {
  CodeWord cw;
  cw.data = data;
  cw.check = secded_check(data) ^ (poison ? kPoisonCheck : 0);
  return cw;
}

uint8_t secded_syndrome(const CodeWord &cw) { return secded_check(cw.data) ^ cw.check; }

EccResult secded_decode(const CodeWord &cw) {
  EccResult result;
  result.data = cw.data;
  uint8_t syndrome = secded_syndrome(cw);
  if (syndrome == 0) {
    return result;
  }
  if (syndrome == kPoisonCheck) {
    result.status = EccStatus::kPoison;
    return result;
  }
  if (std::popcount(syndrome) == 1) {
    result.status = EccStatus::kCorrected;
    result.bit = 64 + std::countr_zero(syndrome);
    return result;
  }
  for (unsigned i = 0; i < 64; i++) {
    if (kColumns[i] == syndrome) {
      result.status = EccStatus::kCorrected;
      result.bit = static_cast<int>(i);
      result.data ^= uint64_t{1} << i;
      return result;
    }
  }
  result.status = EccStatus::kUncorrectable;
  return result;
}

CodeWord flip_bit(CodeWord cw, unsigned bit) {
  if (bit < 64) {
    cw.data ^= uint64_t{1} << bit;
  } else {
    cw.check ^= static_cast<uint8_t>(1u << (bit - 64));
  }
  return cw;
}

}  // namespace alp
