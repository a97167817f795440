// =============================================================================
// sha.c : SHA-256 of fixed buffers against known digests
// =============================================================================

#include "test.h"

#define PATTERN_BYTES 1000

static const uint32_t round_constants[64] = {
  0x428a2f98, 0x71374491, 0xb5c0fbcf, 0xe9b5dba5, 0x3956c25b, 0x59f111f1, 0x923f82a4, 0xab1c5ed5,
  0xd807aa98, 0x12835b01, 0x243185be, 0x550c7dc3, 0x72be5d74, 0x80deb1fe, 0x9bdc06a7, 0xc19bf174,
  0xe49b69c1, 0xefbe4786, 0x0fc19dc6, 0x240ca1cc, 0x2de92c6f, 0x4a7484aa, 0x5cb0a9dc, 0x76f988da,
  0x983e5152, 0xa831c66d, 0xb00327c8, 0xbf597fc7, 0xc6e00bf3, 0xd5a79147, 0x06ca6351, 0x14292967,
  0x27b70a85, 0x2e1b2138, 0x4d2c6dfc, 0x53380d13, 0x650a7354, 0x766a0abb, 0x81c2c92e, 0x92722c85,
  0xa2bfe8a1, 0xa81a664b, 0xc24b8b70, 0xc76c51a3, 0xd192e819, 0xd6990624, 0xf40e3585, 0x106aa070,
  0x19a4c116, 0x1e376c08, 0x2748774c, 0x34b0bcb5, 0x391c0cb3, 0x4ed8aa4a, 0x5b9cca4f, 0x682e6ff3,
  0x748f82ee, 0x78a5636f, 0x84c87814, 0x8cc70208, 0x90befffa, 0xa4506ceb, 0xbef9a3f7, 0xc67178f2
};

static const uint32_t digest_abc[8] = {
  0xba7816bf, 0x8f01cfea, 0x414140de, 0x5dae2223, 0xb00361a3, 0x96177a9c, 0xb410ff61, 0xf20015ad
};

static const uint32_t digest_448[8] = {
  0x248d6a61, 0xd20638b8, 0xe5c02693, 0x0c3e6039, 0xa33ce459, 0x64ff2167, 0xf6ecedd4, 0x19db06c1
};

static const uint32_t digest_pattern[8] = {
  0x69511e2f, 0xab964fb2, 0x42e08e72, 0x369b0958, 0x748bfaad, 0xf9b356bf, 0x80aae6ae, 0x02637ba8
};

static uint8_t pattern[PATTERN_BYTES];
static uint8_t block_buffer[64];

static inline uint32_t rotate_right(uint32_t x, int n) {
  return (x >> n) | (x << (32 - n));
}

static void compress(uint32_t state[8], const uint8_t *block) {
  uint32_t w[64];
  for (int i = 0; i < 16; i++) {
    w[i] = ((uint32_t)block[4 * i] << 24) | ((uint32_t)block[4 * i + 1] << 16) |
           ((uint32_t)block[4 * i + 2] << 8) | block[4 * i + 3];
  }
  for (int i = 16; i < 64; i++) {
    uint32_t s0 = rotate_right(w[i - 15], 7) ^ rotate_right(w[i - 15], 18) ^ (w[i - 15] >> 3);
    uint32_t s1 = rotate_right(w[i - 2], 17) ^ rotate_right(w[i - 2], 19) ^ (w[i - 2] >> 10);
    w[i] = w[i - 16] + s0 + w[i - 7] + s1;
  }

  uint32_t a = state[0], b = state[1], c = state[2], d = state[3];
  uint32_t e = state[4], f = state[5], g = state[6], h = state[7];
  for (int i = 0; i < 64; i++) {
    uint32_t t1 = h + (rotate_right(e, 6) ^ rotate_right(e, 11) ^ rotate_right(e, 25)) +
                  ((e & f) ^ (~e & g)) + round_constants[i] + w[i];
    uint32_t t2 = (rotate_right(a, 2) ^ rotate_right(a, 13) ^ rotate_right(a, 22)) +
                  ((a & b) ^ (a & c) ^ (b & c));
    h = g;
    g = f;
    f = e;
    e = d + t1;
    d = c;
    c = b;
    b = a;
    a = t1 + t2;
  }
  state[0] += a;
  state[1] += b;
  state[2] += c;
  state[3] += d;
  state[4] += e;
  state[5] += f;
  state[6] += g;
  state[7] += h;
}

static void sha256(const uint8_t *message, size_t length, uint32_t digest[8]) {
  uint32_t state[8] = {0x6a09e667, 0xbb67ae85, 0x3c6ef372, 0xa54ff53a,
                       0x510e527f, 0x9b05688c, 0x1f83d9ab, 0x5be0cd19};
  size_t offset = 0;
  while (length - offset >= 64) {
    compress(state, message + offset);
    offset += 64;
  }

  // padding, one or two final blocks
  size_t tail = length - offset;
  for (int i = 0; i < 64; i++) block_buffer[i] = 0;
  copy_bytes(block_buffer, message + offset, tail);
  block_buffer[tail] = 0x80;
  if (tail >= 56) {
    compress(state, block_buffer);
    for (int i = 0; i < 64; i++) block_buffer[i] = 0;
  }
  uint64_t bits = (uint64_t)length * 8;
  for (int i = 0; i < 8; i++) block_buffer[63 - i] = (uint8_t)(bits >> (8 * i));
  compress(state, block_buffer);

  for (int i = 0; i < 8; i++) digest[i] = state[i];
}

static int same_digest(const uint32_t *a, const uint32_t *b) {
  for (int i = 0; i < 8; i++) {
    if (a[i] != b[i]) return 0;
  }
  return 1;
}

int main(void) {
  uint32_t digest[8];

  static const uint8_t abc[3] = {'a', 'b', 'c'};
  sha256(abc, 3, digest);
  CHECK(same_digest(digest, digest_abc), 2);

  static const char text448[] = "abcdbcdecdefdefgefghfghighijhijkijkljklmklmnlmnomnopnopq";
  sha256((const uint8_t *)text448, sizeof(text448) - 1, digest);
  CHECK(same_digest(digest, digest_448), 3);

  for (int i = 0; i < PATTERN_BYTES; i++) pattern[i] = (uint8_t)((i * 131) ^ (i >> 3) ^ 0x5a);
  sha256(pattern, PATTERN_BYTES, digest);
  CHECK(same_digest(digest, digest_pattern), 4);
  return 0;
}
