#ifndef ARITH_MODEL_H
#define ARITH_MODEL_H

// Integer models of the RV64M multiplies and of the F and D additions and fused multiply-adds.
// They use no multiply instruction and no FP instruction, so that a test can hold the
// hardware against them. The product is formed by shift and add, the sums are exact in
// 128 bits and are rounded by comparison.

#include <stdint.h>

#ifndef REF
#define REF static __attribute__((noinline, unused))
#endif

typedef unsigned __int128 ref_u128;

enum { REF_RNE, REF_RTZ, REF_RDN, REF_RUP, REF_RMM };
enum { REF_NX = 1, REF_UF = 2, REF_OF = 4, REF_DZ = 8, REF_NV = 16 };
enum { REF_MUL, REF_MULH, REF_MULHSU, REF_MULHU, REF_MULW };
enum { REF_FADD, REF_FSUB, REF_FMADD, REF_FMSUB, REF_FNMSUB, REF_FNMADD };

#define REF_BOX 0xFFFFFFFF00000000ull

// shift and add, four bits of b at a time, over the multiples of a formed by addition
REF ref_u128 ref_mulu(uint64_t a, uint64_t b) {
  ref_u128 multiple[16], sum = 0;
  int shift = 60;
  multiple[0] = 0;
  for (unsigned i = 1; i < 16; i++) multiple[i] = multiple[i - 1] + a;
  while (shift > 0 && !(b >> shift)) shift -= 4;
  for (; shift >= 0; shift -= 4) sum = (sum << 4) + multiple[(b >> shift) & 15];
  return sum;
}

// every form from the unsigned product: a negative signed operand was taken as 2^64 more
REF void ref_mul_forms(uint64_t a, uint64_t b, uint64_t *result) {
  const ref_u128 p = ref_mulu(a, b);
  const uint64_t high = (uint64_t)(p >> 64);
  const uint64_t a_excess = (int64_t)a < 0 ? b : 0, b_excess = (int64_t)b < 0 ? a : 0;
  result[REF_MUL] = (uint64_t)p;
  result[REF_MULH] = high - a_excess - b_excess;
  result[REF_MULHSU] = high - a_excess;
  result[REF_MULHU] = high;
  result[REF_MULW] = (uint64_t)(int64_t)(int32_t)(uint32_t)p;
}

REF uint64_t ref_mul(unsigned form, uint64_t a, uint64_t b) {
  uint64_t result[5];
  ref_mul_forms(a, b, result);
  return result[form];
}

struct ref_format {
  int precision;  // significand bits with the hidden one
  int exponent_bits;
  int bias;
};

static const struct ref_format ref_single = {24, 8, 127};
static const struct ref_format ref_double = {53, 11, 1023};

enum { REF_ZERO, REF_FINITE, REF_INF, REF_QNAN, REF_SNAN };

// value = (-1)^sign * significand * 2^exponent
struct ref_value {
  int kind;
  int sign;
  int exponent;
  ref_u128 significand;
};

REF int ref_top_bit(ref_u128 x) {
  int n = 0;
  if (x >> 64) {
    x >>= 64;
    n += 64;
  }
  if ((uint64_t)x >> 32) {
    x >>= 32;
    n += 32;
  }
  if ((uint64_t)x >> 16) {
    x >>= 16;
    n += 16;
  }
  if ((uint64_t)x >> 8) {
    x >>= 8;
    n += 8;
  }
  if ((uint64_t)x >> 4) {
    x >>= 4;
    n += 4;
  }
  if ((uint64_t)x >> 2) {
    x >>= 2;
    n += 2;
  }
  if ((uint64_t)x >> 1) n += 1;
  return n;
}

REF struct ref_value ref_unpack(const struct ref_format *f, uint64_t bits) {
  struct ref_value v;
  const int fraction_bits = f->precision - 1;
  const uint64_t max_exponent = (1ull << f->exponent_bits) - 1;
  uint64_t exponent, fraction;
  // a binary32 value that is not NaN-boxed reads as the canonical NaN
  if (f->precision == 24 && (bits >> 32) != 0xFFFFFFFFull) bits = REF_BOX | 0x7FC00000ull;
  if (f->precision == 24) bits &= 0xFFFFFFFFull;
  v.sign = (int)(bits >> (fraction_bits + f->exponent_bits)) & 1;
  exponent = (bits >> fraction_bits) & max_exponent;
  fraction = bits & ((1ull << fraction_bits) - 1);
  v.significand = fraction;
  v.exponent = 1 - f->bias - fraction_bits;
  if (exponent == max_exponent) {
    v.kind = fraction == 0 ? REF_INF : ((fraction >> (fraction_bits - 1)) & 1) ? REF_QNAN : REF_SNAN;
  } else if (exponent == 0) {
    v.kind = fraction == 0 ? REF_ZERO : REF_FINITE;
  } else {
    v.kind = REF_FINITE;
    v.significand |= 1ull << fraction_bits;
    v.exponent = (int)exponent - f->bias - fraction_bits;
  }
  return v;
}

REF uint64_t ref_pack(const struct ref_format *f, int sign, uint64_t exponent, uint64_t fraction) {
  const int fraction_bits = f->precision - 1;
  uint64_t bits = (uint64_t)sign << (fraction_bits + f->exponent_bits) | exponent << fraction_bits | fraction;
  return f->precision == 24 ? (REF_BOX | bits) : bits;
}

REF uint64_t ref_nan(const struct ref_format *f) {
  return f->precision == 24 ? (REF_BOX | 0x7FC00000ull) : 0x7FF8000000000000ull;
}

REF uint64_t ref_infinity(const struct ref_format *f, int sign) {
  return ref_pack(f, sign, (1ull << f->exponent_bits) - 1, 0);
}

REF uint64_t ref_zero(const struct ref_format *f, int sign) { return ref_pack(f, sign, 0, 0); }

// the increment of a magnitude whose kept part is odd or even, by its remainder against half
REF int ref_round_up(int rm, int sign, int odd, int below_half, int at_half, int inexact) {
  switch (rm) {
    case REF_RNE:
      return inexact && !below_half && (!at_half || odd);
    case REF_RTZ:
      return 0;
    case REF_RDN:
      return inexact && sign;
    case REF_RUP:
      return inexact && !sign;
    default:
      return inexact && !below_half;
  }
}

// magnitude >> cut as kept part, and where the part cut off lies against half a unit
struct ref_cut {
  ref_u128 kept;
  int inexact;
  int below_half;
  int at_half;
};

REF struct ref_cut ref_cut_at(ref_u128 magnitude, int cut) {
  struct ref_cut c;
  ref_u128 rest, half;
  if (cut <= 0) {
    c.kept = magnitude << -cut;
    c.inexact = 0;
    c.below_half = 1;
    c.at_half = 0;
    return c;
  }
  if (cut > 127) {
    c.kept = 0;
    c.inexact = magnitude != 0;
    c.below_half = 1;
    c.at_half = 0;
    return c;
  }
  c.kept = magnitude >> cut;
  rest = magnitude - (c.kept << cut);
  half = (ref_u128)1 << (cut - 1);
  c.inexact = rest != 0;
  c.below_half = rest < half;
  c.at_half = rest == half;
  return c;
}

// Rounds a nonzero magnitude * 2^exponent, magnitude below 2^127, with tininess after rounding.
REF uint64_t ref_round(const struct ref_format *f, int sign, ref_u128 magnitude, int exponent, int rm,
                       unsigned *flags) {
  const int p = f->precision;
  const int min_exponent = 1 - f->bias;
  const int lowest = min_exponent - (p - 1);
  const uint64_t max_exponent = (1ull << f->exponent_bits) - 1;
  const int top = ref_top_bit(magnitude);
  int cut = top - (p - 1);
  struct ref_cut c, wide;
  int lsb_exponent, tiny, up;
  ref_u128 kept;

  // tininess: the value rounded to p bits with no lower bound on its exponent
  wide = ref_cut_at(magnitude, cut);
  kept = wide.kept + ref_round_up(rm, sign, (int)(wide.kept & 1), wide.below_half, wide.at_half, wide.inexact);
  tiny = top + exponent + (kept >> p ? 1 : 0) < min_exponent;

  if (exponent + cut < lowest) cut = lowest - exponent;
  c = ref_cut_at(magnitude, cut);
  up = ref_round_up(rm, sign, (int)(c.kept & 1), c.below_half, c.at_half, c.inexact);
  kept = c.kept + up;
  lsb_exponent = exponent + cut;
  if (kept >> p) {
    kept >>= 1;
    lsb_exponent++;
  }
  if (c.inexact) *flags |= REF_NX;
  if (c.inexact && tiny) *flags |= REF_UF;

  if (kept >> (p - 1)) {
    const int64_t biased = (int64_t)lsb_exponent + (p - 1) + f->bias;
    if (biased >= (int64_t)max_exponent) {
      int to_infinity = rm == REF_RNE || rm == REF_RMM || (rm == REF_RDN && sign) || (rm == REF_RUP && !sign);
      *flags |= REF_OF | REF_NX;
      return to_infinity ? ref_infinity(f, sign)
                         : ref_pack(f, sign, max_exponent - 1, (1ull << (p - 1)) - 1);
    }
    return ref_pack(f, sign, (uint64_t)biased, (uint64_t)kept & ((1ull << (p - 1)) - 1));
  }
  return ref_pack(f, sign, 0, (uint64_t)kept);
}

// the exact sum of two nonzero finite values, rounded; significands below 2^106
REF uint64_t ref_sum(const struct ref_format *f, struct ref_value x, struct ref_value y, int rm, unsigned *flags) {
  const int top = 125;
  ref_u128 sum;
  int shift;
  x.exponent -= top - ref_top_bit(x.significand);
  x.significand <<= top - ref_top_bit(x.significand);
  y.exponent -= top - ref_top_bit(y.significand);
  y.significand <<= top - ref_top_bit(y.significand);
  if (y.exponent > x.exponent || (y.exponent == x.exponent && y.significand > x.significand)) {
    struct ref_value t = x;
    x = y;
    y = t;
  }
  // Bits shifted out of the smaller value are kept as one sticky bit. They are at least 21
  // places below its top, so the sum's top is within two places of 125 and the sticky bit
  // stays far below the rounding position.
  shift = x.exponent - y.exponent;
  if (shift > 127) {
    y.significand = 1;
  } else if (shift > 0) {
    ref_u128 lost = y.significand & (((ref_u128)1 << shift) - 1);
    y.significand = (y.significand >> shift) | (lost != 0);
  }
  if (x.sign == y.sign) {
    sum = x.significand + y.significand;
  } else {
    sum = x.significand - y.significand;
    if (sum == 0) return ref_zero(f, rm == REF_RDN);
  }
  return ref_round(f, x.sign, sum, x.exponent, rm, flags);
}

// FADD and FSUB
REF uint64_t ref_add(int dbl, int subtract, uint64_t a, uint64_t b, int rm, unsigned *flags) {
  const struct ref_format *f = dbl ? &ref_double : &ref_single;
  struct ref_value x = ref_unpack(f, a), y = ref_unpack(f, b);
  y.sign ^= subtract;
  *flags = 0;
  if (x.kind == REF_SNAN || y.kind == REF_SNAN) *flags |= REF_NV;
  if (x.kind >= REF_QNAN || y.kind >= REF_QNAN) return ref_nan(f);
  if (x.kind == REF_INF && y.kind == REF_INF) {
    if (x.sign != y.sign) {
      *flags |= REF_NV;
      return ref_nan(f);
    }
    return ref_infinity(f, x.sign);
  }
  if (x.kind == REF_INF) return ref_infinity(f, x.sign);
  if (y.kind == REF_INF) return ref_infinity(f, y.sign);
  if (x.kind == REF_ZERO && y.kind == REF_ZERO) return ref_zero(f, x.sign == y.sign ? x.sign : rm == REF_RDN);
  if (x.kind == REF_ZERO) return ref_round(f, y.sign, y.significand, y.exponent, rm, flags);
  if (y.kind == REF_ZERO) return ref_round(f, x.sign, x.significand, x.exponent, rm, flags);
  return ref_sum(f, x, y, rm, flags);
}

// FMADD, FMSUB, FNMSUB and FNMADD: (+-a * b) +- c with one rounding
REF uint64_t ref_fma(int dbl, int op, uint64_t a, uint64_t b, uint64_t c, int rm, unsigned *flags) {
  const struct ref_format *f = dbl ? &ref_double : &ref_single;
  struct ref_value x = ref_unpack(f, a), y = ref_unpack(f, b), z = ref_unpack(f, c), product;
  const int negate_product = op == REF_FNMSUB || op == REF_FNMADD;
  const int negate_addend = op == REF_FMSUB || op == REF_FNMADD;
  const int infinity_times_zero =
      (x.kind == REF_INF && y.kind == REF_ZERO) || (x.kind == REF_ZERO && y.kind == REF_INF);
  *flags = 0;
  z.sign ^= negate_addend;
  product.sign = x.sign ^ y.sign ^ negate_product;
  if (x.kind == REF_SNAN || y.kind == REF_SNAN || z.kind == REF_SNAN || infinity_times_zero) *flags |= REF_NV;
  if (x.kind >= REF_QNAN || y.kind >= REF_QNAN || z.kind >= REF_QNAN || infinity_times_zero) return ref_nan(f);
  if (x.kind == REF_INF || y.kind == REF_INF) {
    if (z.kind == REF_INF && z.sign != product.sign) {
      *flags |= REF_NV;
      return ref_nan(f);
    }
    return ref_infinity(f, product.sign);
  }
  if (z.kind == REF_INF) return ref_infinity(f, z.sign);
  if (x.kind == REF_ZERO || y.kind == REF_ZERO) {
    if (z.kind == REF_ZERO) return ref_zero(f, product.sign == z.sign ? z.sign : rm == REF_RDN);
    return ref_round(f, z.sign, z.significand, z.exponent, rm, flags);
  }
  product.kind = REF_FINITE;
  product.significand = ref_mulu((uint64_t)x.significand, (uint64_t)y.significand);
  product.exponent = x.exponent + y.exponent;
  if (z.kind == REF_ZERO) return ref_round(f, product.sign, product.significand, product.exponent, rm, flags);
  return ref_sum(f, product, z, rm, flags);
}

REF uint64_t ref_fp(int dbl, int op, uint64_t a, uint64_t b, uint64_t c, int rm, unsigned *flags) {
  if (op == REF_FADD || op == REF_FSUB) return ref_add(dbl, op == REF_FSUB, a, b, rm, flags);
  return ref_fma(dbl, op, a, b, c, rm, flags);
}

#endif
