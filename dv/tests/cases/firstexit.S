# =============================================================================
# firstexit.S : a resident trace whose first branch comes early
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
  li s5, 4
  li s6, 0
  li s7, 0x5a5a
  li s8, 0
  li s9, 1
  li s10, 0
  li a4, 0
  la a0, data
  li t1, PASSES

# The divide holds slots 2 to 5 in the scheduler, so that with a small
# scheduler cap the later bundles of the trace wait while the branch in slot 1
# resolves. The branch is never taken, and a wrong turn exits the trace there.
  .align 3
1:
  div s7, s7, s9
  bnez a4, 3f
  add s2, s2, s7
  xor s3, s3, s7
  add s4, s4, s7
  sub s5, s5, s7
  ld a2, 0(a0)
  sd s2, 8(a0)
  addi s6, s6, 1
  ld a3, 16(a0)
  sd s3, 24(a0)
  add s8, s8, a2
  xor s10, s10, a3
  addi t1, t1, -1
  bnez t1, 1b

  li a0, 2
  li t0, PASSES
  bne s6, t0, 2f
  li a0, 0
2:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

3:
  li a0, 3
  j 2b

  .data
  .align 4
data:
  .dword 11, 0, 13, 0
