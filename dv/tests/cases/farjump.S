# =============================================================================
# farjump.S : direct jumps and calls beyond 512 KiB
# =============================================================================

#define PASSES 200

# The far block lies 960 KiB ahead, within the 1 MiB reach of jal
#define GAP 0xF0000

  .text
  .globl main
main:
  mv s0, ra
  li s1, 0
  li s2, 0
  li s3, 0
  li s4, 0
  li s5, PASSES

# a far call, a far jump ahead and a far jump back every pass
  .align 2
1:
  jal ra, far_call
  addi s2, s2, 1
  j far_jump
near_return:
  addi s1, s1, 1
  blt s1, s5, 1b

# every far target was reached once a pass
  li a0, 2
  bne s2, s5, 2f
  li a0, 3
  bne s3, s5, 2f
  li a0, 4
  bne s4, s5, 2f
  li a0, 0
2:
  mv ra, s0
  ret

  .skip GAP

  .align 2
far_call:
  addi s3, s3, 1
  ret

far_jump:
  addi s4, s4, 1
  andi t0, s4, 1
  beqz t0, 3f
  addi t1, t1, 1
3:
  j near_return
