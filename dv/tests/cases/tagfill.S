# =============================================================================
# tagfill.S : a branch behind a divide chain, with arms of independent writers
# =============================================================================

#ifndef PASSES
#define PASSES 800
#endif

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li a6, 1
  li a5, 7
  li s5, 0
  la a0, data
  la s11, 1f
  li t1, PASSES

# The first branch reads the last divide of a chain that runs through every
# pass, while each arm is a load and eleven writers that read no result of the
# pass. Rename therefore runs ahead of the chain until the thread's free
# integer tags are gone, and a wrong turn leaves them held by the wrong path,
# while the uops before the branch, which wait for no divide but the last,
# commit before it resolves. The pass ends in an indirect jump, so traces start at
# the top of the pass or at a repair's target, and each arm's load opens a
# resident trace.
  .align 3
1:
  andi t0, t1, 1
  div a5, a5, a6
  div t2, a5, a5
  beq t0, t2, 2f
  ld a2, 0(a0)
  addi s2, a6, 2
  addi s3, a6, 3
  addi s4, a6, 4
  addi s6, a6, 6
  addi s7, a6, 7
  addi s8, a6, 8
  addi s9, a6, 9
  addi s10, a6, 10
  addi a3, a6, 11
  addi a4, a6, 12
  addi a7, a6, 13
  j 3f
2:
  ld a2, 8(a0)
  xori s2, a6, 2
  xori s3, a6, 3
  xori s4, a6, 4
  xori s6, a6, 6
  xori s7, a6, 7
  xori s8, a6, 8
  xori s9, a6, 9
  xori s10, a6, 10
  xori a3, a6, 11
  xori a4, a6, 12
  addi s5, s5, 1
# Five more writers after the join leave the thread no free tag when the
# branch resolves, where without them a few remain that no bundle fits.
3:
  addi t1, t1, -1
  addi a1, a6, 1
  addi a1, a6, 2
  addi a1, a6, 3
  addi a1, a6, 4
  addi a1, a6, 5
  beqz t1, 5f
  jr s11

# Each arm ran PASSES / 2 times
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
  .dword 5, 6
