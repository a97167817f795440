// =============================================================================
// rv_decode.h : RV64GC instruction to engine uop
// =============================================================================

#ifndef RV_DECODE_H
#define RV_DECODE_H

#include <cstdint>

#include "dsc_uop.h"

namespace dsc {

struct Decoded {
  Uop uop;
  uint32_t raw = 0;       // instruction bits as fetched, 16 or 32
  uint32_t expanded = 0;  // 32-bit form of a compressed instruction
  unsigned length = 4;
  bool illegal = false;
};

inline bool is_compressed(uint32_t bits) { return (bits & 3) != 3; }

// 32-bit equivalent of a compressed instruction, 0 when reserved or illegal
uint32_t expand_compressed(uint16_t bits);

// bits holds the 16-bit parcel of a compressed instruction in its low half
Decoded decode(uint64_t pc, uint32_t bits);

}  // namespace dsc

#endif
