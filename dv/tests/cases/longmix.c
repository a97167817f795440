// =============================================================================
// longmix.c : sorting, hashing and data-dependent branches, repeated
// =============================================================================

#include "test.h"

#ifndef ROUNDS
#define ROUNDS 9
#endif

#define NUM_KEYS 192
#define NUM_WORDS 64

static int64_t keys[NUM_KEYS];
static uint32_t words[NUM_WORDS];

// insertion sort of one half, shell steps over the whole
static void sort_keys(int64_t *a, int n) {
  for (int gap = n / 2; gap > 0; gap /= 2) {
    for (int i = gap; i < n; i++) {
      int64_t key = a[i];
      int j = i;
      while (j >= gap && a[j - gap] > key) {
        a[j] = a[j - gap];
        j -= gap;
      }
      a[j] = key;
    }
  }
}

static uint32_t rotate(uint32_t x, unsigned n) { return (x >> n) | (x << (32 - n)); }

static uint32_t hash_words(const uint32_t *w, int n, uint32_t seed) {
  uint32_t a = seed;
  uint32_t b = 0x6a09e667u;
  for (int i = 0; i < n; i++) {
    uint32_t t = a + rotate(b, 6) + (w[i] ^ (a & b));
    b = a;
    a = rotate(t, 11) ^ (t >> 3);
  }
  return a ^ b;
}

// branches that follow the data
static uint64_t classify(const int64_t *a, int n) {
  uint64_t score = 0;
  for (int i = 0; i < n; i++) {
    int64_t x = a[i];
    if (x < 0) {
      score += 3;
    } else if ((x & 7) == 1) {
      score ^= (uint64_t)x;
    } else if ((x & 3) == 2) {
      score += (uint64_t)(x >> 17);
    }
    switch ((x >> 5) & 3) {
      case 0: score = score * 5 + 1; break;
      case 1: score -= 7; break;
      case 2: score = (score << 1) | 1; break;
      default: break;
    }
  }
  return score;
}

int main(void) {
  uint64_t state = 0x2545f4914f6cdd1dull;
  uint64_t total = 0;

  for (int round = 0; round < ROUNDS; round++) {
    uint64_t sum = 0;
    for (int i = 0; i < NUM_KEYS; i++) {
      int64_t key = (int64_t)next_random(&state);
      if ((i % 5) == 2) key >>= 33;
      keys[i] = key;
      sum += (uint64_t)key;
    }
    total += classify(keys, NUM_KEYS);

    sort_keys(keys, NUM_KEYS);
    uint64_t sum_after = 0;
    for (int i = 0; i < NUM_KEYS; i++) {
      if (i > 0) CHECK(keys[i - 1] <= keys[i], 2);
      sum_after += (uint64_t)keys[i];
    }
    CHECK(sum_after == sum, 3);

    for (int i = 0; i < NUM_WORDS; i++) words[i] = (uint32_t)next_random(&state);
    uint32_t first = hash_words(words, NUM_WORDS, (uint32_t)round);
    uint32_t second = hash_words(words, NUM_WORDS, (uint32_t)round);
    CHECK(first == second, 4);
    total += first;
  }

  CHECK(total != 0, 5);
  return 0;
}
