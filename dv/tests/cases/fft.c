#include "alp_rt.h"

// The expected values repeat every rounding of this file in order, so a fused
// multiply-add must not be formed from the separate operations written here.
#pragma GCC optimize("fp-contract=off")

#define LOG2_POINTS 9
#define POINTS (1u << LOG2_POINTS)
#define EIGHTH (POINTS / 8)
#define SERIES_TERMS 9
#define TWO_PI 6.283185307179586
#define INPUT_SCALE 2147483648.0

// each array is reached through one tag only
#define INPUT_TAG ALP_PTAG_FOUR(1)
#define OCTANT_TAG ALP_PTAG_SLICE(3)
#define TWIDDLE_TAG ALP_PTAG_PAIR(2)
#define DATA_TAG ALP_PTAG_ALL
#define ENERGY_TAG ALP_PTAG_ALL

struct complex {
  double re;
  double im;
};

// cosine and sine of the first octant, from which every twiddle is folded
static struct complex fft_octant[EIGHTH + 1] __attribute__((aligned(64)));
static struct complex fft_input[POINTS] __attribute__((aligned(64)));
static struct complex fft_twiddle[POINTS / 2] __attribute__((aligned(64)));
static struct complex fft_data[POINTS] __attribute__((aligned(64)));
static double fft_energy[ALP_MAX_THREADS][2] __attribute__((aligned(64)));

ALP_REGION(fft_octant, OCTANT_TAG);
ALP_REGION(fft_data, DATA_TAG);

static uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7fb5d329728ea185ull;
  x ^= x >> 27;
  x *= 0x81dadef4bc2dd44dull;
  x ^= x >> 33;
  return x;
}

static struct complex input_point(unsigned n) {
  uint64_t r = mix(0xff70000000ull + n);
  struct complex x;
  x.re = (double)(int32_t)r / INPUT_SCALE;
  x.im = (double)(int32_t)(r >> 32) / INPUT_SCALE;
  return x;
}

// cosine and sine of 2 pi m / POINTS by their series, for m <= POINTS / 8
static struct complex cos_sin(unsigned m) {
  double x = TWO_PI * (double)m / (double)POINTS;
  double x2 = x * x;
  double term_c = 1.0;
  double term_s = x;
  double sum_c = 1.0;
  double sum_s = x;
  for (unsigned n = 1; n <= SERIES_TERMS; n++) {
    term_c = -term_c * x2 / (double)((2 * n - 1) * (2 * n));
    term_s = -term_s * x2 / (double)((2 * n) * (2 * n + 1));
    sum_c = sum_c + term_c;
    sum_s = sum_s + term_s;
  }
  struct complex v = {sum_c, sum_s};
  return v;
}

// exp(-2 pi i k / POINTS) for k < POINTS / 2, folded from the first octant
static struct complex twiddle(const struct complex *octant, unsigned k) {
  int past_quarter = k >= 2 * EIGHTH;
  unsigned r = past_quarter ? k - 2 * EIGHTH : k;
  int mirrored = r > EIGHTH;
  struct complex v = octant[mirrored ? 2 * EIGHTH - r : r];
  double c = v.re;
  double s = v.im;
  if (mirrored) {
    double t = c;
    c = s;
    s = t;
  }
  if (past_quarter) {
    double t = c;
    c = -s;
    s = t;
  }
  struct complex w = {c, -s};
  return w;
}

static unsigned reverse_bits(unsigned i) {
  unsigned r = 0;
  for (unsigned b = 0; b < LOG2_POINTS; b++) r |= ((i >> b) & 1u) << (LOG2_POINTS - 1 - b);
  return r;
}

static void butterflies(struct complex *a, const struct complex *w, unsigned stage, unsigned first,
                        unsigned last) {
  unsigned half = 1u << stage;
  for (unsigned j = first; j < last; j++) {
    unsigned pos = j & (half - 1);
    unsigned top = ((j >> stage) << (stage + 1)) | pos;
    struct complex f = w[pos << (LOG2_POINTS - 1 - stage)];
    struct complex x = a[top];
    struct complex y = a[top + half];
    double t_re = f.re * y.re - f.im * y.im;
    double t_im = f.re * y.im + f.im * y.re;
    a[top].re = x.re + t_re;
    a[top].im = x.im + t_im;
    a[top + half].re = x.re - t_re;
    a[top + half].im = x.im - t_im;
  }
}

static double energy(const struct complex *a, unsigned first, unsigned last) {
  double e = 0.0;
  for (unsigned i = first; i < last; i++) e = e + (a[i].re * a[i].re + a[i].im * a[i].im);
  return e;
}

int alp_main(unsigned tid) {
  unsigned n = alp_num_threads();
  unsigned rank = alp_rank(tid);
  struct complex *octant = alp_tag(fft_octant, OCTANT_TAG);
  struct complex *input = alp_tag(fft_input, INPUT_TAG);
  struct complex *w = alp_tag(fft_twiddle, TWIDDLE_TAG);
  struct complex *a = alp_tag(fft_data, DATA_TAG);
  double(*partial)[2] = alp_tag(fft_energy, ENERGY_TAG);
  unsigned point_first = rank * POINTS / n;
  unsigned point_last = (rank + 1) * POINTS / n;
  unsigned pair_first = rank * (POINTS / 2) / n;
  unsigned pair_last = (rank + 1) * (POINTS / 2) / n;
  unsigned octant_first = rank * (EIGHTH + 1) / n;
  unsigned octant_last = (rank + 1) * (EIGHTH + 1) / n;

  for (unsigned i = point_first; i < point_last; i++) input[i] = input_point(i);
  for (unsigned m = octant_first; m < octant_last; m++) octant[m] = cos_sin(m);
  alp_barrier(0);

  // twiddles and the bit-reversed load, mostly from other threads' results
  for (unsigned k = pair_first; k < pair_last; k++) w[k] = twiddle(octant, k);
  for (unsigned i = point_first; i < point_last; i++) a[i] = input[reverse_bits(i)];
  alp_barrier(0);

  for (unsigned stage = 0; stage < LOG2_POINTS; stage++) {
    butterflies(a, w, stage, pair_first, pair_last);
    alp_barrier(0);
  }

  // Parseval on the whole transform, with room for the rounding of both sums
  partial[rank][0] = energy(input, point_first, point_last);
  partial[rank][1] = energy(a, point_first, point_last);
  alp_barrier(0);
  int errors = 0;
  if (rank == 0) {
    double time_energy = 0.0;
    double freq_energy = 0.0;
    for (unsigned r = 0; r < n; r++) {
      time_energy = time_energy + partial[r][0];
      freq_energy = freq_energy + partial[r][1];
    }
    freq_energy = freq_energy / (double)POINTS;
    double diff = time_energy - freq_energy;
    if (diff < 0.0) diff = -diff;
    if (!(diff <= 1e-9 * time_energy)) errors++;
  }

  alp_flush_range(&a[point_first], (point_last - point_first) * sizeof(struct complex));
  alp_flush_range(&octant[octant_first], (octant_last - octant_first) * sizeof(struct complex));
  return errors;
}
