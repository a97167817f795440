// =============================================================================
// engine_ports.cpp : packing of the engine's port structs
// =============================================================================

#include "engine_ports.h"

namespace dsc {

// ---------------------------------------------------------------------------
// Raw fields
// ---------------------------------------------------------------------------

uint64_t get_field(const uint32_t *words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((words[bit / 32] >> (bit % 32)) & 1u) value |= 1ull << i;
  }
  return value;
}

void set_field(uint32_t *words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

u128 get_wide(const uint32_t *words, int lsb, int width) {
  u128 value = get_field(words, lsb, width > 64 ? 64 : width);
  if (width > 64) value |= static_cast<u128>(get_field(words, lsb + 64, width - 64)) << 64;
  return value;
}

void set_wide(uint32_t *words, int lsb, int width, u128 value) {
  set_field(words, lsb, width > 64 ? 64 : width, static_cast<uint64_t>(value));
  if (width > 64) set_field(words, lsb + 64, width - 64, static_cast<uint64_t>(value >> 64));
}

namespace {

PtagRef tag_ref(uint64_t bits) {
  PtagRef r;
  r.valid = ((bits >> 9) & 1) != 0;
  r.tag.fp = ((bits >> 8) & 1) != 0;
  r.tag.idx = bits & 0xff;
  return r;
}

uint64_t tag_ref_bits(const PtagRef &r) {
  return (static_cast<uint64_t>(r.valid) << 9) | (static_cast<uint64_t>(r.tag.fp) << 8) | (r.tag.idx & 0xff);
}

Ptag tag_of(uint64_t bits) { return Ptag{((bits >> 8) & 1) != 0, static_cast<unsigned>(bits & 0xff)}; }

uint64_t tag_bits(const Ptag &t) { return (static_cast<uint64_t>(t.fp) << 8) | (t.idx & 0xff); }

}  // namespace

// ---------------------------------------------------------------------------
// Issue payload
// ---------------------------------------------------------------------------

Issue unpack_issue(const uint32_t *w, int lsb) {
  Issue s;
  s.load_bit = get_field(w, lsb + 0, 4);
  s.load_bit_valid = get_field(w, lsb + 4, 1) != 0;
  s.poison = get_field(w, lsb + 5, 16);
  s.ckpt = CkptRef::from(get_field(w, lsb + 21, 7));
  s.dst_tag = tag_ref(get_field(w, lsb + 28, 10));
  for (int i = 0; i < NumSrcs; i++) s.src_tag[i] = tag_ref(get_field(w, lsb + 38 + 10 * i, 10));
  s.fetch_id = get_field(w, lsb + 68, 8);
  s.uop = unpack_uop(get_wide(w, lsb + 76, UopWidth));
  s.age = get_field(w, lsb + 178, 9);
  s.rob_id = get_field(w, lsb + 187, 8);
  s.thread = get_field(w, lsb + 195, 1);
  return s;
}

void pack_issue(uint32_t *w, int lsb, const Issue &s) {
  set_field(w, lsb + 0, 4, s.load_bit);
  set_field(w, lsb + 4, 1, s.load_bit_valid);
  set_field(w, lsb + 5, 16, s.poison);
  set_field(w, lsb + 21, 7, s.ckpt.bits());
  set_field(w, lsb + 28, 10, tag_ref_bits(s.dst_tag));
  for (int i = 0; i < NumSrcs; i++) set_field(w, lsb + 38 + 10 * i, 10, tag_ref_bits(s.src_tag[i]));
  set_field(w, lsb + 68, 8, s.fetch_id);
  set_wide(w, lsb + 76, UopWidth, pack_uop(s.uop));
  set_field(w, lsb + 178, 9, s.age);
  set_field(w, lsb + 187, 8, s.rob_id);
  set_field(w, lsb + 195, 1, s.thread);
}

// ---------------------------------------------------------------------------
// Completion, resolution, late wakeup
// ---------------------------------------------------------------------------

void pack_completion(uint32_t *w, int lsb, const Completion &c) {
  set_field(w, lsb + 0, 64, c.tval);
  set_field(w, lsb + 64, 6, c.cause);
  set_field(w, lsb + 70, 1, c.exception);
  set_field(w, lsb + 71, 16, c.poison);
  set_field(w, lsb + 87, 8, c.rob_id);
  set_field(w, lsb + 95, 1, c.thread);
}

Completion unpack_completion(const uint32_t *w, int lsb) {
  Completion c;
  c.tval = get_field(w, lsb + 0, 64);
  c.cause = get_field(w, lsb + 64, 6);
  c.exception = get_field(w, lsb + 70, 1) != 0;
  c.poison = get_field(w, lsb + 71, 16);
  c.rob_id = get_field(w, lsb + 87, 8);
  c.thread = get_field(w, lsb + 95, 1);
  return c;
}

void pack_resolution(uint32_t *w, int lsb, const Resolution &r) {
  set_field(w, lsb + 0, 39, r.target);
  set_field(w, lsb + 39, 1, r.taken);
  set_field(w, lsb + 40, 1, r.mispredict);
  set_field(w, lsb + 41, 7, r.ckpt.bits());
  set_field(w, lsb + 48, 16, r.poison);
  set_field(w, lsb + 64, 9, r.age);
  set_field(w, lsb + 73, 8, r.rob_id);
}

Resolution unpack_resolution(const uint32_t *w, int lsb) {
  Resolution r;
  r.target = get_field(w, lsb + 0, 39);
  r.taken = get_field(w, lsb + 39, 1) != 0;
  r.mispredict = get_field(w, lsb + 40, 1) != 0;
  r.ckpt = CkptRef::from(get_field(w, lsb + 41, 7));
  r.poison = get_field(w, lsb + 48, 16);
  r.age = get_field(w, lsb + 64, 9);
  r.rob_id = get_field(w, lsb + 73, 8);
  return r;
}

void pack_late(uint32_t *w, int lsb, const LateWake &l) {
  set_field(w, lsb + 0, 9, l.age);
  set_field(w, lsb + 9, 9, tag_bits(l.tag));
  set_field(w, lsb + 18, 1, l.thread);
}

LateWake unpack_late(const uint32_t *w, int lsb) {
  LateWake l;
  l.age = get_field(w, lsb + 0, 9);
  l.tag = tag_of(get_field(w, lsb + 9, 9));
  l.thread = get_field(w, lsb + 18, 1);
  return l;
}

// ---------------------------------------------------------------------------
// LSQ allocation, commit, trap
// ---------------------------------------------------------------------------

LsqAlloc unpack_lsq_alloc(const uint32_t *w, int lsb) {
  LsqAlloc a;
  a.store = get_field(w, lsb + 0, 1) != 0;
  a.age = get_field(w, lsb + 1, 9);
  a.rob_id = get_field(w, lsb + 10, 8);
  a.thread = get_field(w, lsb + 18, 1);
  return a;
}

void pack_lsq_alloc(uint32_t *w, int lsb, const LsqAlloc &a) {
  set_field(w, lsb + 0, 1, a.store);
  set_field(w, lsb + 1, 9, a.age);
  set_field(w, lsb + 10, 8, a.rob_id);
  set_field(w, lsb + 18, 1, a.thread);
}

CommitLane unpack_commit(const uint32_t *w, int lsb) {
  CommitLane c;
  c.load = get_field(w, lsb + 0, 1) != 0;
  c.store = get_field(w, lsb + 1, 1) != 0;
  c.tag = tag_of(get_field(w, lsb + 2, 9));
  c.dst = unpack_areg_ref(get_field(w, lsb + 11, 7));
  c.pc = get_field(w, lsb + 18, 39);
  c.rob_id = get_field(w, lsb + 57, 8);
  return c;
}

void pack_commit(uint32_t *w, int lsb, const CommitLane &c) {
  set_field(w, lsb + 0, 1, c.load);
  set_field(w, lsb + 1, 1, c.store);
  set_field(w, lsb + 2, 9, tag_bits(c.tag));
  set_field(w, lsb + 11, 7, pack_areg_ref(c.dst));
  set_field(w, lsb + 18, 39, c.pc);
  set_field(w, lsb + 57, 8, c.rob_id);
}

TrapReport unpack_trap(const uint32_t *w, int lsb) {
  TrapReport t;
  t.tval = get_field(w, lsb + 0, 64);
  t.cause = get_field(w, lsb + 64, 6);
  t.pc = get_field(w, lsb + 70, 39);
  t.thread = get_field(w, lsb + 109, 1);
  return t;
}

void pack_trap(uint32_t *w, int lsb, const TrapReport &t) {
  set_field(w, lsb + 0, 64, t.tval);
  set_field(w, lsb + 64, 6, t.cause);
  set_field(w, lsb + 70, 39, t.pc);
  set_field(w, lsb + 109, 1, t.thread);
}

}  // namespace dsc
