# =============================================================================
# firstexit.S : a one-trace loop whose first branch alternates
# =============================================================================

#define PASSES 3000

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
  li s7, 0x5a5a
  li s8, 0
  li s9, 1
  li s10, 0
  la a0, data
  la s11, 1f
  li t1, PASSES

# Both arms are three uops long, and the pass ends in an indirect jump that
# ends every trace, so traces start at the top of the pass or at a repair's
# target, and traces of both directions of the first branch are resident. A
# wrong turn at that branch exits a hit trace at exit 0. The divide holds its
# consumers in the scheduler, so that with a small scheduler cap the later
# bundles of the trace wait while the branch resolves.
  .align 3
1:
  div s7, s7, s9
  andi t0, t1, 1
  bnez t0, 2f
  add s2, s2, s7
  xor s3, s3, s7
  j 3f
2:
  sub s2, s2, s7
  or s3, s3, s7
  addi s4, s4, 1
3:
  sd s7, 8(a0)
  ld a2, 0(a0)
  addi s6, s6, 1
  ld a3, 16(a0)
  sd s3, 24(a0)
  add s8, s8, a2
  xor s10, s10, a3
  addi t1, t1, -1
  beqz t1, 5f
  jr s11

5:
  li a0, 2
  li t0, PASSES
  bne s6, t0, 4f
  li a0, 0
4:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .data
  .align 4
data:
  .dword 11, 0, 13, 0
