# =============================================================================
# fencefill.S : fence.i right behind newly retired blocks
# =============================================================================

#ifndef PASSES
#define PASSES     400
#endif
#ifndef ITERATIONS
#define ITERATIONS 20
#endif

  .macro routine name, step
\name:
  addi a2, a2, \step
  xor a3, a3, a2
  slli a4, a2, 3
  add a3, a3, a4
  srli a4, a3, 5
  xor a2, a2, a4
  addi a5, a5, 1
  and a4, a3, a2
  or a3, a3, a4
  add a2, a2, a5
  ret
  .endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li a2, 1
  li a3, 2
  li a5, 0
  li s2, 0
  li s3, 0
  la s4, table

# A pass runs a short hot loop, calls one of four routines, and ends with a
# fence.i, so the routine's trace is still being built when the fence.i commits.
1:
  li t1, ITERATIONS
2:
  add s3, s3, t1
  xor a3, a3, s3
  addi t1, t1, -1
  bnez t1, 2b
  andi t0, s2, 3
  slli t0, t0, 3
  add t0, t0, s4
  ld t0, 0(t0)
  jalr t0
  fence.i
  addi s2, s2, 1
  li t0, PASSES
  blt s2, t0, 1b

  li a0, 2
  li t0, PASSES
  bne a5, t0, 3f
  li a0, 0
3:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  routine routine0, 3
  routine routine1, 5
  routine routine2, 7
  routine routine3, 11

  .section .rodata
  .align 3
table:
  .dword routine0, routine1, routine2, routine3
