# =============================================================================
# loop.S : trace-resident loop with a body of BODY instructions
# =============================================================================

#ifndef BODY
#define BODY 16
#endif

#define ITERATIONS 2000

  .altmacro

# one body operation, picked by index
  .macro body_op index
  .if (\index % 8) == 0
    add s2, s2, s3
  .elseif (\index % 8) == 1
    slli s4, s2, 3
  .elseif (\index % 8) == 2
    xor s3, s3, s4
  .elseif (\index % 8) == 3
    addiw s5, s5, 7
  .elseif (\index % 8) == 4
    srli s6, s3, 5
  .elseif (\index % 8) == 5
    sub s2, s2, s6
  .elseif (\index % 8) == 6
    or s7, s7, s5
  .else
    and s4, s4, s7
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

# loop under test, BODY instructions counting the decrement and the branch
  seed_state
  li t0, ITERATIONS
  .align 2
1:
  body_ops (BODY - 2)
  addi t0, t0, -1
  bnez t0, 1b
  mv a2, s2
  mv a3, s3
  mv a4, s4
  mv a5, s5
  mv a6, s6
  mv a7, s7

# same work unrolled twice, as the expected values
  seed_state
  li t0, ITERATIONS / 2
2:
  body_ops (BODY - 2)
  body_ops (BODY - 2)
  addi t0, t0, -1
  bnez t0, 2b

  li a0, 2
  bne a2, s2, 3f
  bne a3, s3, 3f
  bne a4, s4, 3f
  bne a5, s5, 3f
  bne a6, s6, 3f
  bne a7, s7, 3f
  li a0, 0
3:
  ld s2, 0(sp)
  ld s3, 8(sp)
  ld s4, 16(sp)
  ld s5, 24(sp)
  ld s6, 32(sp)
  ld s7, 40(sp)
  addi sp, sp, 64
  ret
