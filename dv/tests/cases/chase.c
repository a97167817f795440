// =============================================================================
// chase.c : pointer chasing over a shuffled ring of nodes
// =============================================================================

#include "test.h"

#define NUM_NODES  512

#ifndef NUM_PASSES
#define NUM_PASSES 24
#endif

struct node {
  struct node *next;
  uint64_t key;
};

static struct node nodes[NUM_NODES];
static unsigned order[NUM_NODES];

int main(void) {
  uint64_t state = 0x2545f4914f6cdd1dull;

  // ring in shuffled order
  for (unsigned i = 0; i < NUM_NODES; i++) order[i] = i;
  for (unsigned i = NUM_NODES - 1; i > 0; i--) {
    unsigned j = (unsigned)(next_random(&state) % (i + 1));
    unsigned swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }
  for (unsigned i = 0; i < NUM_NODES; i++) {
    nodes[order[i]].next = &nodes[order[(i + 1) % NUM_NODES]];
    nodes[order[i]].key = next_random(&state);
  }

  // Every step waits on the previous load, and its branch on the loaded key.
  struct node *p = &nodes[order[0]];
  uint64_t sum = 0;
  uint64_t odd = 0;
  for (unsigned pass = 0; pass < NUM_PASSES; pass++) {
    for (unsigned n = 0; n < NUM_NODES; n++) {
      if (p->key & 1) {
        odd++;
        sum += p->key;
      } else {
        sum ^= p->key >> 3;
      }
      p = p->next;
    }
  }

  // the same walk through the order table
  uint64_t expect_sum = 0;
  uint64_t expect_odd = 0;
  for (unsigned pass = 0; pass < NUM_PASSES; pass++) {
    for (unsigned i = 0; i < NUM_NODES; i++) {
      uint64_t key = nodes[order[i]].key;
      if (key & 1) {
        expect_odd++;
        expect_sum += key;
      } else {
        expect_sum ^= key >> 3;
      }
    }
  }
  CHECK(p == &nodes[order[0]], 2);
  CHECK(sum == expect_sum, 3);
  CHECK(odd == expect_odd, 4);
  return 0;
}
