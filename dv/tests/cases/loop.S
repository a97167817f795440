# =============================================================================
# loop.S : trace-resident loop of BODY mixed-class instructions
# =============================================================================

#ifndef BODY
#define BODY 16
#endif

# About 16,000 uops a thread in the loop under test, an even count of passes
#ifndef ITERATIONS
#define ITERATIONS (2 * ((8000 + BODY - 1) / BODY))
#endif

#define TABLE_WORDS   24
#define RESULT_WORDS  (TABLE_WORDS + 12)

  .altmacro

# Every six operations hold two ALU uops, a load, a store and two FP uops, so
# that the nine issue ports can take more than six uops a cycle. No operation
# waits on a load or on an FP result, every chain across iterations is a
# one-cycle ALU chain, and few registers are live into a trace.
  .macro body_op index
  .if (\index % 6) == 0
    add s2, s2, a2
  .elseif (\index % 6) == 1
    ld a2, (8 * \index)(a0)
  .elseif (\index % 6) == 2
    fcvt.d.w f4, s2
  .elseif (\index % 6) == 3
    sub s5, s5, s2
  .elseif (\index % 6) == 4
    sd s2, (8 * \index)(a1)
  .else
    fmadd.d f28, f1, f1, f1
  .endif
  .endm

  .macro body_ops count
  .set op_index, 0
  .rept \count
    body_op %op_index
    .set op_index, op_index + 1
  .endr
  .endm

  .macro seed_state
  li s2, 0x12345
  li s3, 0x7777
  li s4, 3
  li s5, -9
  li s6, 0
  li s7, 0x100
  li a2, 1
  li a3, 2
  li a4, 3
  fmv.d.x f4, zero
  fmv.d.x f5, zero
  fmv.d.x f6, zero
  fmv.d.x f28, zero
  fmv.d.x f29, zero
  fmv.d.x f30, zero
  .endm

# registers after the loop, behind the stored words of one result area
  .macro save_state base
  sd s2, (8 * TABLE_WORDS + 0)(\base)
  sd s3, (8 * TABLE_WORDS + 8)(\base)
  sd s4, (8 * TABLE_WORDS + 16)(\base)
  sd s5, (8 * TABLE_WORDS + 24)(\base)
  sd s6, (8 * TABLE_WORDS + 32)(\base)
  sd s7, (8 * TABLE_WORDS + 40)(\base)
  fsd f4, (8 * TABLE_WORDS + 48)(\base)
  fsd f5, (8 * TABLE_WORDS + 56)(\base)
  fsd f6, (8 * TABLE_WORDS + 64)(\base)
  fsd f28, (8 * TABLE_WORDS + 72)(\base)
  fsd f29, (8 * TABLE_WORDS + 80)(\base)
  fsd f30, (8 * TABLE_WORDS + 88)(\base)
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

# FP constant: 1.5 * 1.5 + 1.5 is exact, so no flag is raised
  li t4, 3
  fcvt.d.w f1, t4
  li t4, 2
  fcvt.d.w f2, t4
  fdiv.d f1, f1, f2
  la a0, table

# loop under test, BODY instructions counting the decrement and the branch
  seed_state
  la a1, results
  li t0, ITERATIONS
  .align 2
1:
  body_ops (BODY - 2)
  addi t0, t0, -1
  bnez t0, 1b
  save_state a1

# same work unrolled twice, as the expected values
  seed_state
  la a1, results + 8 * RESULT_WORDS
  li t0, ITERATIONS / 2
2:
  body_ops (BODY - 2)
  body_ops (BODY - 2)
  addi t0, t0, -1
  bnez t0, 2b
  save_state a1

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
  .set word, 0
  .rept TABLE_WORDS
  .dword 0x0123456789abcdef + word * 0x0101010101010101
  .set word, word + 1
  .endr

  .bss
  .align 3
results:
  .zero 16 * RESULT_WORDS
