# =============================================================================
# rate_check.h : constants, reference pass and check of the rate loops
# =============================================================================

# The program defines RESULT_WORDS and the seed_state macro, and its loop under
# test fills the first result area through save_state before check_results.

# FP constant 1.5, as 1.5 * 1.5 + 1.5 is exact and raises no flag, and the
# loop's load and store areas
  .macro load_constants
  li t4, 3
  fcvt.d.w f1, t4
  li t4, 2
  fcvt.d.w f2, t4
  fdiv.d f1, f1, f2
  la a0, table
  la a1, stores
  .endm

  .macro save_state base
  sd s2, 0(\base)
  sd s3, 8(\base)
  sd s5, 16(\base)
  sd s6, 24(\base)
  fsd f4, 32(\base)
  fsd f5, 40(\base)
  fsd f28, 48(\base)
  fsd f29, 56(\base)
  .endm

# Same work as the loop under test with no control transfer but the loop
# branch, as the expected values. Both result areas must then agree word for
# word, and a0 is left at 0, or at 2 on a mismatch. The check ends at local
# label 9, where the program may also jump with its own exit code in a0.
  .macro check_results
  seed_state
  li t0, ITERATIONS
4:
  add s2, s2, a2
  ld a2, 8(a0)
  fcvt.d.w f4, s2
  sub s5, s5, s2
  sd s2, 0(a1)
  fmadd.d f28, f1, f1, f1
  add s6, s6, a2
  ld a3, 16(a0)
  fcvt.d.w f5, s5
  sd s5, 8(a1)
  sub s3, s3, a3
  fmadd.d f29, f1, f1, f1
  addi t0, t0, -1
  bnez t0, 4b
  la t1, results + 8 * RESULT_WORDS
  save_state t1

  la t4, results
  li t5, RESULT_WORDS
  li a0, 2
5:
  ld t1, 0(t4)
  ld t2, (8 * RESULT_WORDS)(t4)
  bne t1, t2, 9f
  addi t4, t4, 8
  addi t5, t5, -1
  bnez t5, 5b
  li a0, 0
9:
  .endm

# Loads of the loop, its stores and both result areas
  .macro rate_data
  .data
  .align 3
table:
  .dword 0x0123456789abcdef
  .dword 0x1122334455667788
  .dword 0x0f0e0d0c0b0a0908

  .bss
  .align 3
stores:
  .zero 16
results:
  .zero 16 * RESULT_WORDS
  .endm
