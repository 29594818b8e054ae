#include "alp_rt.h"

#define LINES 4

static uint64_t area[ALP_THREADS][LINES][16] __attribute__((aligned(64)));

static uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7fb5d329728ea185ull;
  x ^= x >> 27;
  x *= 0x81dadef4bc2dd44dull;
  x ^= x >> 33;
  return x;
}

static void store_size(volatile uint64_t *word, unsigned byte, unsigned size, uint64_t v) {
  volatile uint8_t *p = (volatile uint8_t *)word + byte;
  switch (size) {
    case 1: __asm__ volatile("sb %0, 0(%1)" ::"r"(v), "r"(p) : "memory"); break;
    case 2: __asm__ volatile("sh %0, 0(%1)" ::"r"(v), "r"(p) : "memory"); break;
    case 4: __asm__ volatile("sw %0, 0(%1)" ::"r"(v), "r"(p) : "memory"); break;
    default: __asm__ volatile("sd %0, 0(%1)" ::"r"(v), "r"(p) : "memory"); break;
  }
}

static uint64_t load_size(volatile uint64_t *word, unsigned byte, unsigned size, int sign) {
  volatile uint8_t *p = (volatile uint8_t *)word + byte;
  uint64_t v;
  switch (size * 2 + (sign ? 1 : 0)) {
    case 2: __asm__ volatile("lbu %0, 0(%1)" : "=r"(v) : "r"(p) : "memory"); break;
    case 3: __asm__ volatile("lb %0, 0(%1)" : "=r"(v) : "r"(p) : "memory"); break;
    case 4: __asm__ volatile("lhu %0, 0(%1)" : "=r"(v) : "r"(p) : "memory"); break;
    case 5: __asm__ volatile("lh %0, 0(%1)" : "=r"(v) : "r"(p) : "memory"); break;
    case 8: __asm__ volatile("lwu %0, 0(%1)" : "=r"(v) : "r"(p) : "memory"); break;
    case 9: __asm__ volatile("lw %0, 0(%1)" : "=r"(v) : "r"(p) : "memory"); break;
    default: __asm__ volatile("ld %0, 0(%1)" : "=r"(v) : "r"(p) : "memory"); break;
  }
  return v;
}

static uint64_t bytes_mask(unsigned size) { return size == 8 ? ~0ull : (1ull << (8 * size)) - 1; }

static uint64_t extend(uint64_t v, unsigned size, int sign) {
  v &= bytes_mask(size);
  if (sign && size < 8 && ((v >> (8 * size - 1)) & 1)) v |= ~bytes_mask(size);
  return v;
}

static const unsigned tags[] = {ALP_PTAG_PRIVATE, ALP_PTAG_ALL, ALP_PTAG_PAIR(0), ALP_PTAG_SLICE(1)};

// every size at every aligned position of a word, checked against a shadow copy of the word
int alp_main(unsigned tid) {
  int errors = 0;
  for (unsigned line = 0; line < LINES; line++) {
    volatile uint64_t *word = alp_tag(&area[tid][line][0], tags[line]);
    uint64_t shadow = mix(tid * 64 + line);
    store_size(word, 0, 8, shadow);
    unsigned step = 0;
    for (unsigned size = 1; size <= 4; size *= 2) {
      for (unsigned byte = 0; byte < 8; byte += size) {
        uint64_t v = mix(shadow + ++step) | (1ull << (8 * size - 1));
        if (step & 1) v &= ~(1ull << (8 * size - 1));
        store_size(word, byte, size, v);
        uint64_t m = bytes_mask(size) << (8 * byte);
        shadow = (shadow & ~m) | ((v << (8 * byte)) & m);
        for (unsigned sign = 0; sign < 2; sign++) {
          for (unsigned at = 0; at < 8; at += size) {
            uint64_t want = extend(shadow >> (8 * at), size, (int)sign);
            if (load_size(word, at, size, (int)sign) != want) errors++;
          }
        }
        if (load_size(word, 0, 8, 0) != shadow) errors++;
      }
    }
    // the same word through a second sub-word path on the next line's first word
    volatile uint64_t *next = word + 8;
    store_size(next, 0, 8, 0);
    for (unsigned byte = 0; byte < 8; byte++) store_size(next, byte, 1, (shadow >> (8 * byte)) & 0xff);
    if (load_size(next, 0, 8, 0) != shadow) errors++;
  }
  for (unsigned line = 0; line < LINES; line++) alp_flush_range(alp_tag(&area[tid][line][0], tags[line]), 128);
  return errors;
}
