# =============================================================================
# chains.S : divide chains with waiting dependents beside independent work
# =============================================================================

#ifndef ITERATIONS
#define ITERATIONS 600
#endif

#define RESULT_WORDS 16

  .macro seed_state
  li s2, 0x12345
  li s4, 0
  li s5, 0
  li s6, 0
  li s7, 0
  li a5, 0
  li a6, 0
  li a7, 0
  li t1, 0
  li t2, 0
  li t3, 0
  li a2, 7
  fmv.d.x f0, zero
  fadd.d f0, f0, f3
  fmv.d.x f4, zero
  fmv.d.x f5, zero
  fmv.d.x f8, zero
  fmv.d.x f9, zero
  .endm

  .macro save_state base
  sd s2, 0(\base)
  sd s4, 8(\base)
  sd s5, 16(\base)
  sd s6, 24(\base)
  sd s7, 32(\base)
  sd a5, 40(\base)
  sd a6, 48(\base)
  sd a7, 56(\base)
  sd t1, 64(\base)
  sd t2, 72(\base)
  fsd f0, 80(\base)
  fsd f4, 88(\base)
  fsd f5, 96(\base)
  sd t3, 104(\base)
  fsd f8, 112(\base)
  fsd f9, 120(\base)
  .endm

# One divide of each class a pass, each on the last one's result, so every pass
# waits a divide latency. Its dependents wait in the four banks in proportion
# to their sizes, one of them on both operands, while eleven uops need nothing
# from the chains and keep the wakeup buses driven.
# The integer divisor is made from the pass's FP quotient (0.5 converted
# toward zero gives 0, ORed into s3) to tie the two chains together. Left
# apart, the integer chain settled about three passes ahead of the FP chain on
# the decode path, and its dependents no longer waited.
  .macro pass
  fdiv.d f0, f0, f1
  fcvt.l.d t4, f0, rtz
  or t5, s3, t4
  div s2, s2, t5
  fadd.d f4, f0, f3
  fmul.d f5, f0, f3
  add s4, s2, a2
  xor s5, s2, a3
  sub s6, s2, s4
  or s7, s2, a3
  srli t3, s2, 5
  sd s4, 0(a1)
  fsd f4, 8(a1)
  sd s5, 16(a1)
  add a5, a5, a3
  xor a6, a6, a2
  sub a7, a7, a3
  addi t1, t1, 3
  ld a2, 0(a0)
  ld t2, 8(a0)
  sd a5, 24(a1)
  fadd.d f8, f8, f3
  fmul.d f9, f3, f3
  .endm

  .text
  .globl main
main:
  addi sp, sp, -64
  sd s2, 0(sp)
  sd s3, 8(sp)
  sd s4, 16(sp)
  sd s5, 24(sp)
  sd s6, 32(sp)
  sd s7, 40(sp)

# divisors of one keep both chains exact: f1 = 1.0, s3 = 1, and f3 = 0.5
  li t4, 1
  fcvt.d.w f1, t4
  li t4, 2
  fcvt.d.w f2, t4
  fdiv.d f3, f1, f2
  li s3, 1
  li a3, 0x55
  la a0, table
  la a1, stores

# loop under test
  seed_state
  li t0, ITERATIONS
  .align 2
1:
  pass
  addi t0, t0, -1
  bnez t0, 1b
  la t6, results
  save_state t6

# same work unrolled twice, as the expected values
  seed_state
  li t0, ITERATIONS / 2
2:
  pass
  pass
  addi t0, t0, -1
  bnez t0, 2b
  la t6, results + 8 * RESULT_WORDS
  save_state t6

# both result areas must agree word for word
  la t4, results
  li t5, RESULT_WORDS
  li a0, 2
3:
  ld t1, 0(t4)
  ld t2, (8 * RESULT_WORDS)(t4)
  bne t1, t2, 4f
  addi t4, t4, 8
  addi t5, t5, -1
  bnez t5, 3b
  li a0, 0
4:
  ld s2, 0(sp)
  ld s3, 8(sp)
  ld s4, 16(sp)
  ld s5, 24(sp)
  ld s6, 32(sp)
  ld s7, 40(sp)
  addi sp, sp, 64
  ret

  .data
  .align 3
table:
  .dword 0x0123456789abcdef
  .dword 0x0f0e0d0c0b0a0908

  .bss
  .align 3
stores:
  .zero 32
results:
  .zero 16 * RESULT_WORDS
