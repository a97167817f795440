# =============================================================================
# repairloop.S : a one-trace loop with an alternating first branch
# =============================================================================

#ifndef PASSES
#define PASSES 6000
#endif

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s2, 1
  li s3, 2
  li s4, 3
  li s5, 0
  li s6, 0
  li s7, 0
  li s8, 0
  li s9, 0
  li s10, 0
  la a0, data
  la s11, 1f
  li t1, PASSES

# Both arms are three uops long, and the pass ends in an indirect jump that
# ends every trace, so traces start at the top of the pass or at a repair's
# target, and traces of both directions of the first branch are resident. A
# wrong turn there is a trace-exit mispredict with a checkpoint held, and its
# correct path starts a trace that is resident after the first few.
  .align 3
1:
  andi t0, t1, 1
  bnez t0, 2f
  add s2, s2, s3
  xor s4, s4, s2
  j 3f
2:
  sub s2, s2, s3
  or s4, s4, s2
  addi s5, s5, 1
3:
  ld a2, 0(a0)
  add s3, s3, a2
  sd s2, 8(a0)
  slli s6, s2, 2
  xor s7, s7, s6
  fcvt.d.l f4, s2
  add s8, s8, s4
  or s9, s9, s3
  sub s10, s10, s7
  addi t1, t1, -1
  beqz t1, 5f
  jr s11

5:
  li a0, 2
  li t0, PASSES / 2
  bne s5, t0, 4f
  li a0, 0
4:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .data
  .align 3
data:
  .dword 1, 0
