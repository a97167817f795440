// =============================================================================
// qsort.c : recursive quicksort of pseudo-random keys
// =============================================================================

#include "test.h"

#define NUM_KEYS 600

static int64_t keys[NUM_KEYS];

static void swap_keys(int64_t *a, int64_t *b) {
  int64_t t = *a;
  *a = *b;
  *b = t;
}

static int64_t median_of_three(int64_t *v, int low, int high) {
  int mid = low + (high - low) / 2;
  if (v[mid] < v[low]) swap_keys(&v[mid], &v[low]);
  if (v[high] < v[low]) swap_keys(&v[high], &v[low]);
  if (v[high] < v[mid]) swap_keys(&v[high], &v[mid]);
  return v[mid];
}

static void quicksort(int64_t *v, int low, int high) {
  while (low < high) {
    int64_t pivot = median_of_three(v, low, high);
    int i = low;
    int j = high;
    while (i <= j) {
      while (v[i] < pivot) i++;
      while (v[j] > pivot) j--;
      if (i <= j) {
        swap_keys(&v[i], &v[j]);
        i++;
        j--;
      }
    }

    // recurse into the smaller side to bound the stack
    if (j - low < high - i) {
      quicksort(v, low, j);
      low = i;
    } else {
      quicksort(v, i, high);
      high = j;
    }
  }
}

int main(void) {
  uint64_t state = 0x9e3779b97f4a7c15ull;
  uint64_t sum = 0;
  uint64_t mix = 0;

  // keys, some repeated
  for (int i = 0; i < NUM_KEYS; i++) {
    int64_t key = (int64_t)next_random(&state);
    if ((i % 7) == 3) key = keys[i / 2];
    if ((i % 11) == 5) key >>= 40;
    keys[i] = key;
    sum += (uint64_t)key;
    mix ^= (uint64_t)key * 0x100000001b3ull;
  }

  quicksort(keys, 0, NUM_KEYS - 1);

  // sorted and a permutation of the input
  uint64_t sum_after = 0;
  uint64_t mix_after = 0;
  for (int i = 0; i < NUM_KEYS; i++) {
    if (i > 0) CHECK(keys[i - 1] <= keys[i], 2);
    sum_after += (uint64_t)keys[i];
    mix_after ^= (uint64_t)keys[i] * 0x100000001b3ull;
  }
  CHECK(sum_after == sum, 3);
  CHECK(mix_after == mix, 4);
  return 0;
}
