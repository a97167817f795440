# =============================================================================
# bankfill.S : a wrong path of ALU uops behind a later divide than its branch
# =============================================================================

#ifndef PASSES
#define PASSES 1200
#endif

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li a6, 1
  li a5, 7
  li s2, 0
  li s3, 0
  li s4, 0
  li s5, 0
  li s6, 0
  li s7, 0
  li s8, 0
  li s9, 0
  li s10, 0
  la s11, 1f
  li t1, PASSES

# The first branch reads the chain's first divide and every ALU uop after it
# reads the second, which completes a divide latency later. A wrong turn
# therefore fills the thread's part of banks 0 and 1 with uops that are still
# waiting when the branch resolves. Most of them write x0, so that the
# thread's free tags do not run out first. The third divide only waits in
# bank 0, which lets the bundles of a wrong path fill both banks exactly. The pass ends in an indirect jump,
# so traces start at the top of the pass or at a repair's target.
  .align 3
1:
  div a5, a5, a6
  div a4, a5, a6
  div zero, a4, a6
  andi t0, t1, 1
  sub t2, a5, a5
  add t0, t0, t2
  bnez t0, 2f
  add s2, s2, a4
  add s3, s3, a4
  add s4, s4, a4
  add s6, s6, a4
  add s7, s7, a4
  add s8, s8, a4
  add s9, s9, a4
  add s10, s10, a4
  j 3f
2:
  sub s2, s2, a4
  sub s3, s3, a4
  sub s4, s4, a4
  sub s6, s6, a4
  sub s7, s7, a4
  sub s8, s8, a4
  sub s9, s9, a4
  sub s10, s10, a4
  addi s5, s5, 1
3:
  .rept 12
  add zero, a4, s2
  xor zero, a4, s3
  or zero, a4, s4
  .endr
  addi t1, t1, -1
  beqz t1, 5f
  jr s11

# Both arms ran PASSES / 2 times, so every sum is back to zero
5:
  li a0, 2
  li t0, PASSES / 2
  bne s5, t0, 4f
  bnez s2, 4f
  bnez s10, 4f
  li a0, 0
4:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
