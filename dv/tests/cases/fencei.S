# =============================================================================
# fencei.S : self-modifying code ordered by fence.i
# =============================================================================

#define PASSES 200

# addi a0, a0, imm and addi s4, zero, imm
#define ADDI_A0(imm) (((imm) << 20) | (10 << 15) | (10 << 7) | 0x13)
#define ADDI_S4(imm) (((imm) << 20) | (20 << 7) | 0x13)

  .data
  .align 2
patch_area:
  .4byte ADDI_A0(1)
  .4byte 0x00008067

  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s2, 8(sp)
  sd s3, 16(sp)
  sd s4, 24(sp)

  li s2, 0
  li s3, 0
  li t6, 0
  la t5, patch_area
  la t4, hot_patch
  li t3, ADDI_A0(0)
  li t2, ADDI_S4(0)

# rewrite a called routine and an instruction of this loop every pass
  .align 2
1:
  andi t0, t6, 0x3ff
  slli t0, t0, 20
  or t1, t0, t3
  sw t1, 0(t5)
  or t1, t0, t2
  sw t1, 0(t4)
  fence.i
  mv a0, s2
  jalr t5
  mv s2, a0
  .option push
  .option norvc
hot_patch:
  addi s4, zero, 0
  .option pop
  add s3, s3, s4
  addi t6, t6, 1
  li t0, PASSES
  blt t6, t0, 1b

# both sums are 0 + 1 + ... + (PASSES - 1)
  li t0, PASSES * (PASSES - 1) / 2
  li a0, 2
  bne s2, t0, 2f
  li a0, 3
  bne s3, t0, 2f
  li a0, 0
2:
  ld ra, 0(sp)
  ld s2, 8(sp)
  ld s3, 16(sp)
  ld s4, 24(sp)
  addi sp, sp, 32
  ret
