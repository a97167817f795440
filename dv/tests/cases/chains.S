# =============================================================================
# chains.S : divide chains with waiting dependents beside independent work
# =============================================================================

#ifndef ITERATIONS
#define ITERATIONS 800
#endif

#define RESULT_WORDS 12

  .macro seed_state
  li s2, 0x12345
  li s4, 0
  li s5, 0
  li s6, 0
  li s7, 0
  li a5, 0
  fmv.d.x f0, zero
  fadd.d f0, f0, f3
  fmv.d.x f4, zero
  fmv.d.x f5, zero
  fmv.d.x f6, zero
  fmv.d.x f7, zero
  .endm

  .macro save_state base
  sd s2, 0(\base)
  sd s4, 8(\base)
  sd s5, 16(\base)
  sd s6, 24(\base)
  sd s7, 32(\base)
  sd a5, 40(\base)
  fsd f0, 48(\base)
  fsd f4, 56(\base)
  fsd f5, 64(\base)
  fsd f6, 72(\base)
  fsd f7, 80(\base)
  sd a2, 88(\base)
  .endm

# One divide of each class per pass, each on the last one's result, so every
# pass waits a divide latency. Four uops of each class wait on a divide with
# their other operand ready, while five uops need nothing from the chains and
# issue at once.
  .macro pass
  fdiv.d f0, f0, f1
  div s2, s2, s3
  fadd.d f4, f0, f3
  fmul.d f5, f0, f3
  fsub.d f6, f0, f3
  fadd.d f7, f0, f1
  add s4, s2, a2
  xor s5, s2, a3
  sub s6, s2, a2
  or s7, s2, a3
  add a5, a5, a3
  ld a2, 0(a0)
  sd a5, 0(a1)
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
  li a2, 7
  li t0, ITERATIONS
  .align 2
1:
  pass
  addi t0, t0, -1
  bnez t0, 1b
  la t1, results
  save_state t1

# same work unrolled twice, as the expected values
  seed_state
  li a2, 7
  li t0, ITERATIONS / 2
2:
  pass
  pass
  addi t0, t0, -1
  bnez t0, 2b
  la t1, results + 8 * RESULT_WORDS
  save_state t1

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

  .bss
  .align 3
stores:
  .zero 16
results:
  .zero 16 * RESULT_WORDS
