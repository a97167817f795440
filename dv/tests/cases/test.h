// =============================================================================
// test.h : helpers shared by the C test programs
// =============================================================================

#ifndef TEST_H
#define TEST_H

#include <stdint.h>
#include <stddef.h>

void exit(int code) __attribute__((noreturn));

#define CHECK(cond, code) \
  do {                    \
    if (!(cond)) {        \
      exit(code);         \
    }                     \
  } while (0)

// xorshift64, the common stimulus source
static inline uint64_t next_random(uint64_t *state) {
  uint64_t x = *state;
  x ^= x << 13;
  x ^= x >> 7;
  x ^= x << 17;
  *state = x;
  return x;
}

static inline void *copy_bytes(void *dest, const void *src, size_t n) {
  uint8_t *d = (uint8_t *)dest;
  const uint8_t *s = (const uint8_t *)src;
  for (size_t i = 0; i < n; i++) {
    d[i] = s[i];
  }
  return dest;
}

#endif
