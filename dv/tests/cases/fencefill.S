# =============================================================================
# fencefill.S : fence.i swept across the installs of retired blocks
# =============================================================================

#ifndef PASSES
#define PASSES     256
#endif
#ifndef ITERATIONS
#define ITERATIONS 20
#endif

# delay steps before the fence.i, a power of two
#define SWEEP      32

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
  li s5, 0
  li s6, 0
  la s4, table

# A pass runs a short hot loop, calls one of four routines, then waits a
# number of cycles that steps through 0 to SWEEP-1 before its fence.i. The
# routine's block retires as the wait starts, so the fence.i meets its install
# at every stage from encoding to the notice, at one distance or another.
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

# wait: run the last (pass / 4) mod SWEEP adds of a dependent chain, so that
# each routine meets every distance
  srli t0, s2, 2
  andi t0, t0, SWEEP - 1
  add s6, s6, t0
  slli t0, t0, 2
  la t1, chain_end
  sub t1, t1, t0
  jr t1

  .option push
  .option norvc
chain:
  .rept SWEEP
  addi s5, s5, 1
  .endr
chain_end:
  .option pop
  fence.i
  addi s2, s2, 1
  li t0, PASSES
  blt s2, t0, 1b

# every routine ran once a pass, and the chain ran the steps counted in s6
  li a0, 2
  li t0, PASSES
  bne a5, t0, 3f
  li a0, 3
  bne s5, s6, 3f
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
