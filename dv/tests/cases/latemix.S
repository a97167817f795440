# =============================================================================
# latemix.S : dead late results beside writers that wait
# =============================================================================

#ifndef PASSES
#define PASSES 1200
#endif

# passes between two AMO groups
#define AMO_EVERY 16

  .macro seed_state
  li s2, 0x12345
  li s3, 0x7777
  li s4, 0x1111
  li s5, 0
  li s6, 0
  li s7, 0x33
  li s8, 0
  li s9, 0
  li a3, 3
  li a4, 7
  li a6, 0
  li a7, 0
  fmv.d.x f10, zero
  fmv.d.x f11, zero
  fmv.d.x f12, zero
  fmv.d.x f13, zero
  .endm

# Every late uop of a pass either writes a register that a later uop of the
# pass writes again without reading it, or feeds a writer whose own dependent
# waits behind it. Retired late results free their tags within a few passes,
# while the writers behind loads and divides keep dependents waiting in the
# scheduler on recently reused tags.
  .macro pass
  div t0, s2, a4
  ld t1, 0(a0)
  fdiv.d f10, f1, f2
  remu t3, s3, a3
  add t2, t1, s4
  xor s5, s5, t2
  fsqrt.d f11, f3
  divu t4, s5, a4
  add s6, s6, t4
  addi t0, s2, 1
  fadd.d f10, f4, f5
  fmv.d f11, f4
  ld t5, 8(a0)
  add s8, s8, t0
  xor t3, s8, a3
  ld t6, 16(a0)
  add a6, t6, s7
  sub a7, a7, a6
  fdiv.d f12, f4, f1
  fadd.d f13, f12, f2
  fmul.d f12, f1, f2
  divu t5, s7, a3
  addi t5, s8, 5
  xor s9, s9, t5
  sd s9, 0(a1)
  ld t1, 0(a1)
  or t2, t1, s6
  add s2, s2, a3
  addi s3, s3, 11
  .endm

  .text
  .globl main
main:
  addi sp, sp, -80
  sd s2, 0(sp)
  sd s3, 8(sp)
  sd s4, 16(sp)
  sd s5, 24(sp)
  sd s6, 32(sp)
  sd s7, 40(sp)
  sd s8, 48(sp)
  sd s9, 56(sp)

  li t4, 3
  fcvt.d.w f1, t4
  li t4, 2
  fcvt.d.w f2, t4
  li t4, 5
  fcvt.d.w f3, t4
  fcvt.d.w f4, t4
  fadd.d f5, f4, f1
  la a0, table
  la a1, stores
  la a2, counter
  seed_state

  li s10, PASSES
1:
  pass
  pass
  addi s10, s10, -1
  andi t4, s10, AMO_EVERY - 1
  bnez t4, 2f

# an AMO and a load-reserved, store-conditional pair that write registers
  amoadd.d t4, a3, (a2)
  add s7, s7, t4
  lr.d t4, (a2)
  addi t4, t4, 1
  sc.d t6, t4, (a2)
  add s4, s4, t6
2:
  bnez s10, 1b

# the quotients and sums must come out as the simulator has them; the
# program checks only that its counter moved
  ld t4, 0(a2)
  li a0, 0
  bnez t4, 3f
  li a0, 2
3:
  ld s2, 0(sp)
  ld s3, 8(sp)
  ld s4, 16(sp)
  ld s5, 24(sp)
  ld s6, 32(sp)
  ld s7, 40(sp)
  ld s8, 48(sp)
  ld s9, 56(sp)
  addi sp, sp, 80
  ret

  .data
  .align 3
table:
  .dword 0x0123456789abcdef
  .dword 0x0f0e0d0c0b0a0908
  .dword 0x0000000000001234

  .bss
  .align 3
stores:
  .zero 16
counter:
  .zero 8
