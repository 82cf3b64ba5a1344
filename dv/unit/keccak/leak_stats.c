// Toggle counts and Welch's t for the Keccak leakage test

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Counts are kept as bit planes: plane k of a word holds bit k of 64 counters
#define LEAK_GROUPS 2
#define LEAK_PLANES 16

static int leak_bits_total;
static int leak_cycles_max;
static int leak_words;
static int leak_group;
static int leak_cycle;
static int leak_overflow;
static int leak_runs[LEAK_GROUPS];
static uint64_t *leak_counts[LEAK_GROUPS];
static uint64_t *leak_previous;
static uint64_t *leak_current;

static void leak_unpack(const svBitVecVal *vector, uint64_t *words) {
  int chunks = (leak_bits_total + 31) / 32;
  memset(words, 0, sizeof(uint64_t) * (size_t)leak_words);
  for (int chunk = 0; chunk < chunks; chunk++) {
    uint64_t value = (uint64_t)vector[chunk];
    int remaining = leak_bits_total - 32 * chunk;
    if (remaining < 32) {
      value &= (1ULL << remaining) - 1;
    }
    words[chunk / 2] |= value << (32 * (chunk % 2));
  }
}

// Allocate the counters: return 0 on success
int leak_open(int bits, int cycles) {
  leak_bits_total = bits;
  leak_cycles_max = cycles;
  leak_words = (bits + 63) / 64;
  size_t count = (size_t)cycles * (size_t)leak_words * LEAK_PLANES;
  for (int group = 0; group < LEAK_GROUPS; group++) {
    leak_counts[group] = (uint64_t *)calloc(count, sizeof(uint64_t));
    leak_runs[group] = 0;
    if (leak_counts[group] == NULL) {
      return 1;
    }
  }
  leak_previous = (uint64_t *)calloc((size_t)leak_words, sizeof(uint64_t));
  leak_current = (uint64_t *)calloc((size_t)leak_words, sizeof(uint64_t));
  printf("leak_stats: %d bits, up to %d cycles, %.1f MB of counters\n", bits, cycles,
         2.0 * (double)count * 8.0 / 1e6);
  return (leak_previous == NULL) || (leak_current == NULL);
}

// Start a run of one group from the register values before its first cycle
void leak_begin(int group, const svBitVecVal *vector) {
  leak_group = group;
  leak_cycle = 0;
  leak_unpack(vector, leak_previous);
}

// Count the bits that toggled into this cycle
void leak_sample(const svBitVecVal *vector) {
  if (leak_cycle >= leak_cycles_max) {
    leak_overflow = 1;
    return;
  }
  leak_unpack(vector, leak_current);
  uint64_t *base = leak_counts[leak_group] + (size_t)leak_cycle * leak_words * LEAK_PLANES;
  for (int word = 0; word < leak_words; word++) {
    uint64_t carry = leak_current[word] ^ leak_previous[word];
    uint64_t *planes = base + (size_t)word * LEAK_PLANES;
    for (int plane = 0; (plane < LEAK_PLANES) && (carry != 0); plane++) {
      uint64_t next = planes[plane] & carry;
      planes[plane] ^= carry;
      carry = next;
    }
    if (carry != 0) {
      leak_overflow = 1;
    }
    leak_previous[word] = leak_current[word];
  }
  leak_cycle++;
}

// End a run: return its number of cycles
int leak_end(void) {
  leak_runs[leak_group]++;
  return leak_cycle;
}

int leak_group_runs(int group) { return leak_runs[group]; }

static long leak_count(int group, int cycle, int bit) {
  const uint64_t *planes =
      leak_counts[group] + ((size_t)cycle * leak_words + (size_t)(bit / 64)) * LEAK_PLANES;
  long count = 0;
  for (int plane = 0; plane < LEAK_PLANES; plane++) {
    count |= (long)((planes[plane] >> (bit % 64)) & 1U) << plane;
  }
  return count;
}

// Two-sided normal quantile for a tail probability, by bisection on erfc
static double leak_quantile(double tail) {
  double low = 0.0;
  double high = 40.0;
  for (int step = 0; step < 200; step++) {
    double middle = 0.5 * (low + high);
    if (erfc(middle / sqrt(2.0)) > tail) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return 0.5 * (low + high);
}

// |t| of one (bit, cycle), or -1 where it is no test. A (bit, cycle) that toggles in
// every run of both groups, or in none, is no test. One that is constant in each group
// but differs between them counts as |t| = 1e9.
double leak_t(int cycle, int bit) {
  double n0 = (double)leak_runs[0];
  double n1 = (double)leak_runs[1];
  double c0 = (double)leak_count(0, cycle, bit);
  double c1 = (double)leak_count(1, cycle, bit);
  int constant0 = (c0 == 0.0) || (c0 == n0);
  int constant1 = (c1 == 0.0) || (c1 == n1);
  if (constant0 && constant1) {
    return ((c0 == 0.0) == (c1 == 0.0)) ? -1.0 : 1e9;
  }
  double v0 = c0 * (n0 - c0) / (n0 * (n0 - 1.0));
  double v1 = c1 * (n1 - c1) / (n1 * (n1 - 1.0));
  return fabs(c0 / n0 - c1 / n1) / sqrt(v0 / n0 + v1 / n1);
}

// Welch's t over the first cycles of every run: return the number of tests, the
// Bonferroni threshold for the family-wise rate, the largest |t| with its bit and
// cycle, and how many tests exceed the threshold
void leak_report(int cycles, double family_rate, int *tests, double *threshold, double *max_t,
                 int *max_bit, int *max_cycle, int *failures, int *overflow) {
  long made = 0;
  double worst = 0.0;
  int worst_bit = -1;
  int worst_cycle = -1;
  for (int cycle = 0; cycle < cycles; cycle++) {
    for (int bit = 0; bit < leak_bits_total; bit++) {
      double t = leak_t(cycle, bit);
      if (t < 0.0) {
        continue;
      }
      made++;
      if (t > worst) {
        worst = t;
        worst_bit = bit;
        worst_cycle = cycle;
      }
    }
  }

  // Count the tests over the threshold in a second pass
  double limit = (made > 0) ? leak_quantile(family_rate / (double)made) : 0.0;
  int over = 0;
  for (int cycle = 0; cycle < cycles; cycle++) {
    for (int bit = 0; bit < leak_bits_total; bit++) {
      if (leak_t(cycle, bit) > limit) {
        over++;
      }
    }
  }
  *tests = (int)made;
  *threshold = limit;
  *max_t = worst;
  *max_bit = worst_bit;
  *max_cycle = worst_cycle;
  *failures = over;
  *overflow = leak_overflow;
}

// Largest |t| of one bit over the cycles, with its cycle, and how many exceed the limit
double leak_bit_max(int cycles, int bit, double limit, int *cycle_out, int *over_out) {
  double worst = -1.0;
  int over = 0;
  *cycle_out = -1;
  for (int cycle = 0; cycle < cycles; cycle++) {
    double t = leak_t(cycle, bit);
    if (t > limit) {
      over++;
    }
    if (t > worst) {
      worst = t;
      *cycle_out = cycle;
    }
  }
  *over_out = over;
  return worst;
}

// Number of tests made on one bit over the cycles
int leak_bit_tests(int cycles, int bit) {
  int made = 0;
  for (int cycle = 0; cycle < cycles; cycle++) {
    if (leak_t(cycle, bit) >= 0.0) {
      made++;
    }
  }
  return made;
}

#ifdef __cplusplus
}
#endif
