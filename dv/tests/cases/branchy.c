// =============================================================================
// branchy.c : data-dependent branches and table-driven indirect jumps
// =============================================================================

#include "test.h"

#ifndef STEPS
#define STEPS 3000
#endif

typedef uint64_t (*step_fn)(uint64_t, uint64_t);

static uint64_t step_add(uint64_t a, uint64_t b) { return a + b; }
static uint64_t step_xor(uint64_t a, uint64_t b) { return a ^ (b >> 3); }
static uint64_t step_mul(uint64_t a, uint64_t b) { return a * (b | 1); }
static uint64_t step_rot(uint64_t a, uint64_t b) { return (a << (b & 31)) | (a >> (64 - (b & 31) - 1) >> 1); }
static uint64_t step_sub(uint64_t a, uint64_t b) { return a - (b & 0xffff); }
static uint64_t step_min(uint64_t a, uint64_t b) { return a < b ? a : b + a; }

static step_fn volatile step_table[8] = {step_add, step_xor, step_mul, step_rot,
                                         step_sub, step_min, step_xor, step_add};

// dense switch, which the compiler turns into a jump table
static uint64_t __attribute__((noinline)) dispatch(unsigned selector, uint64_t x) {
  switch (selector) {
    case 0: return x + 1;
    case 1: return x ^ 0x55;
    case 2: return x << 1;
    case 3: return x >> 2;
    case 4: return x * 3;
    case 5: return ~x;
    case 6: return x - 17;
    case 7: return x | 0x100;
    case 8: return x & 0xfffff;
    case 9: return x + (x >> 7);
    case 10: return x ^ (x << 5);
    case 11: return x - (x >> 3);
    default: return x;
  }
}

static uint64_t reference_dispatch(unsigned selector, uint64_t x) {
  static const uint64_t masks[12] = {0, 0x55, 0, 0, 0, 0, 0, 0x100, 0xfffff, 0, 0, 0};
  if (selector == 0) return x + 1;
  if (selector == 1) return x ^ masks[1];
  if (selector == 2) return x + x;
  if (selector == 3) return x / 4;
  if (selector == 4) return x + x + x;
  if (selector == 5) return x ^ ~0ull;
  if (selector == 6) return x + (uint64_t)-17;
  if (selector == 7) return x | masks[7];
  if (selector == 8) return x % 0x100000;
  if (selector == 9) return x + x / 128;
  if (selector == 10) return x ^ (x * 32);
  if (selector == 11) return x - x / 8;
  return x;
}

int main(void) {
  uint64_t state = 0x2545f4914f6cdd1dull;
  uint64_t accumulator = 1;
  uint64_t shadow = 1;
  unsigned taken = 0;

  for (int i = 0; i < STEPS; i++) {
    uint64_t r = next_random(&state);

    // short data-dependent branches
    if (r & 1) accumulator += r >> 11;
    if ((r >> 5) & 1) accumulator ^= 0x1234;
    if ((r & 0x30) == 0x10) taken++;
    if ((int64_t)r < 0) accumulator -= 3;
    else accumulator += 5;
    if ((r >> 17) % 3 == 0) taken += 2;

    // indirect calls and jump-table switch
    uint64_t via_table = step_table[(r >> 20) & 7](accumulator, r);
    accumulator = dispatch((unsigned)(r >> 28) % 13, via_table);
  }

  // same walk again, the reference with only forward conditions
  state = 0x2545f4914f6cdd1dull;
  unsigned taken_ref = 0;
  for (int i = 0; i < STEPS; i++) {
    uint64_t r = next_random(&state);
    uint64_t odd = r & 1;
    shadow += (r >> 11) * odd;
    shadow ^= 0x1234 * ((r >> 5) & 1);
    taken_ref += ((r & 0x30) == 0x10);
    shadow += ((int64_t)r < 0) ? (uint64_t)-3 : 5;
    taken_ref += 2 * ((r >> 17) % 3 == 0);

    unsigned which = (r >> 20) & 7;
    uint64_t v;
    if (which == 0 || which == 7) v = shadow + r;
    else if (which == 1 || which == 6) v = shadow ^ (r >> 3);
    else if (which == 2) v = shadow * (r | 1);
    else if (which == 3) v = (shadow << (r & 31)) | (shadow >> (64 - (r & 31) - 1) >> 1);
    else if (which == 4) v = shadow - (r & 0xffff);
    else v = shadow < r ? shadow : r + shadow;
    shadow = reference_dispatch((unsigned)(r >> 28) % 13, v);
  }

  CHECK(taken == taken_ref, 2);
  CHECK(accumulator == shadow, 3);
  return 0;
}
