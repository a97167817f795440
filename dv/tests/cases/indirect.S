# =============================================================================
# indirect.S : hot loop whose trace ends in an indirect jump
# =============================================================================

# 16 instructions an iteration, 1,000 passes
#ifndef ITERATIONS
#define ITERATIONS 1000
#endif

#define RESULT_WORDS 8

#include "rate_check.h"

  .macro seed_state
  li s2, 0x12345
  li s3, 0x7777
  li s5, -9
  li s6, 0
  li a2, 1
  li a3, 2
  fmv.d.x f4, zero
  fmv.d.x f5, zero
  fmv.d.x f28, zero
  fmv.d.x f29, zero
  .endm

  .text
  .globl main
main:
  addi sp, sp, -48
  sd s2, 0(sp)
  sd s3, 8(sp)
  sd s5, 16(sp)
  sd s6, 24(sp)

  load_constants
  la a4, targets

# loop under test: the jump takes its target from a table, as a switch does,
# so a trace ends at the jump and the next starts at its target
  seed_state
  li t0, ITERATIONS
  .align 2
1:
  add s2, s2, a2
  ld a2, 8(a0)
  fcvt.d.w f4, s2
  sub s5, s5, s2
  ld t3, 0(a4)
  jr t3
  li a0, 3
  j 9f
2:
  sd s2, 0(a1)
  fmadd.d f28, f1, f1, f1
  add s6, s6, a2
  ld a3, 16(a0)
  fcvt.d.w f5, s5
  sd s5, 8(a1)
  sub s3, s3, a3
  fmadd.d f29, f1, f1, f1
  addi t0, t0, -1
  bnez t0, 1b
  la t1, results
  save_state t1

# expected values and exit code
  check_results

  ld s2, 0(sp)
  ld s3, 8(sp)
  ld s5, 16(sp)
  ld s6, 24(sp)
  addi sp, sp, 48
  ret

  .section .rodata
  .align 3
targets:
  .dword 2b

  rate_data
