# =============================================================================
# rvc.S : loop dense in compressed instructions
# =============================================================================

#define PASSES 300

  .option rvc
  .data
  .align 3
scratch:
  .dword 0x0123456789abcdef
  .dword 0xfedcba9876543210
  .dword 0x3ff8000000000000
  .dword 0
  .dword 0
  .dword 0

  .text
  .globl main
main:
  c.addi16sp sp, -64
  c.sdsp ra, 0(sp)
  c.sdsp s0, 8(sp)
  c.sdsp s1, 16(sp)
  la s1, scratch
  c.li a5, 0
  li a4, PASSES

# compressed body, every format once or more
  .align 2
1:
  c.li a0, 13
  c.lui a1, 0x12
  c.addi a1, -7
  c.addiw a0, 5
  c.slli a0, 3
  c.mv a2, a0
  c.add a2, a1
  c.sub a2, a0
  c.xor a2, a1
  c.or a2, a0
  c.and a2, a1
  c.addw a2, a0
  c.subw a2, a1
  c.srli a2, 2
  c.srai a1, 1
  c.andi a2, 0x1f
  c.ld a3, 0(s1)
  c.lw s0, 8(s1)
  c.add a3, s0
  c.sd a3, 24(s1)
  c.sw a2, 32(s1)
  c.ldsp a0, 8(sp)
  c.lwsp a1, 0(sp)
  c.sdsp a3, 32(sp)
  c.swsp a2, 40(sp)
  c.fld fa0, 16(s1)
  c.fsd fa0, 40(s1)
  c.fsdsp fa0, 48(sp)
  c.fldsp fa1, 48(sp)
  c.addi4spn a0, sp, 32
  c.ld a0, 0(a0)
  c.add a5, a0
  c.add a5, a2
  c.nop
  c.beqz a2, 2f
  c.addi a5, 3
2:
  c.bnez a4, 3f
  c.addi a5, 5
3:
  c.mv t0, ra
  la a0, leaf
  c.jalr a0
  c.mv ra, t0
  c.j 4f
  c.addi a5, 1
4:
  c.addi a4, -1
  c.bnez a4, 1b

  fmv.x.d a0, fa1
  c.add a5, a0
  c.mv a0, a5
  c.ldsp ra, 0(sp)
  c.ldsp s0, 8(sp)
  c.ldsp s1, 16(sp)
  c.addi16sp sp, 64

# checksum from the same work in plain instructions
  mv s2, a0
  c.j check

leaf:
  c.addi a5, 2
  c.jr ra

check:
  addi sp, sp, -16
  sd ra, 0(sp)
  call reference
  ld ra, 0(sp)
  addi sp, sp, 16
  sub a0, a0, s2
  snez a0, a0
  slli a0, a0, 1
  ret

  .option norvc
reference:
  li a5, 0
  li a4, 0
  li t1, PASSES
  la t2, scratch
5:
  li a0, 13
  lui a1, 0x12
  addi a1, a1, -7
  addiw a0, a0, 5
  slli a0, a0, 3
  add a2, a0, a1
  sub a2, a2, a0
  xor a2, a2, a1
  or a2, a2, a0
  and a2, a2, a1
  addw a2, a2, a0
  subw a2, a2, a1
  srli a2, a2, 2
  andi a2, a2, 0x1f
  ld a3, 0(t2)
  lw t0, 8(t2)
  add a3, a3, t0
  add a5, a5, a3
  add a5, a5, a2
  beqz a2, 6f
  addi a5, a5, 3
6:
  addi a5, a5, 2
  addi t1, t1, -1
  bnez t1, 5b
  fld ft0, 16(t2)
  fmv.x.d a0, ft0
  add a0, a0, a5
  ret
