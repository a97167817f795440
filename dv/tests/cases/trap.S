# =============================================================================
# trap.S : ecall, ebreak, illegal instructions and faults in a straight run
# =============================================================================

#define UNMAPPED_ADDRESS 0x40000000
#define RUN_PASSES       64

# t3..t6 and s10, s11 belong to the handler
  .text
  .globl trap_entry
  .align 2
trap_entry:
  csrr t3, mcause
  csrr t4, mepc
  csrr t5, mtval
  addi s10, s10, 1
  add s11, s11, t3
  xor s11, s11, t5

# Registers written after the faulting instruction in the run must still hold
# their old values here.
  add s11, s11, s8
  add s11, s11, s9

# resume after the trapping instruction, two or four bytes long
  lhu t6, 0(t4)
  andi t6, t6, 3
  addi t6, t6, -3
  addi t4, t4, 2
  bnez t6, 1f
  addi t4, t4, 2
1:
  csrw mepc, t4
  mret

  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s10, 0
  li s11, 0

# environment call and breakpoint
  li a7, 93
  ecall
  ebreak
  li a0, 2
  li t0, 2
  bne s10, t0, fail

# illegal: write to a read-only CSR, reserved rounding mode, c.unimp
  unimp
  .4byte 0x00b55553
  .2byte 0x0000
  li a0, 3
  li t0, 5
  bne s10, t0, fail

# load fault in the middle of a run of 16, with independent work after it
  li s2, 1
  li s3, 2
  li s4, 3
  li s5, 4
  li s8, 100
  li s9, 200
  li t2, UNMAPPED_ADDRESS
  li t1, RUN_PASSES
  .align 2
2:
  addi s2, s2, 1
  xor s3, s3, s2
  slli s4, s4, 1
  add s5, s5, s3
  or s4, s4, s2
  sub s3, s3, s5
  addi s2, s2, 3
  lw t0, 0(t2)
  addi s8, s8, 7
  add s9, s9, s2
  xor s8, s8, s4
  addi s5, s5, -1
  and s4, s4, s3
  add s9, s9, s8
  addi t1, t1, -1
  bnez t1, 2b
  li a0, 4
  li t0, 5 + RUN_PASSES
  bne s10, t0, fail

# illegal instruction in the middle of a run, compressed neighbours
  li t1, RUN_PASSES
  .align 2
3:
  addi s2, s2, 1
  xor s3, s3, s2
  slli s4, s4, 1
  add s5, s5, s3
  or s4, s4, s2
  sub s3, s3, s5
  addi s2, s2, 3
  .2byte 0x0000
  addi s8, s8, 7
  add s9, s9, s2
  xor s8, s8, s4
  addi s5, s5, -1
  and s4, s4, s3
  add s9, s9, s8
  addi t1, t1, -1
  bnez t1, 3b
  li a0, 5
  li t0, 5 + 2 * RUN_PASSES
  bne s10, t0, fail

# store fault
  sd s2, 8(t2)
  li a0, 6
  li t0, 6 + 2 * RUN_PASSES
  bne s10, t0, fail

# atomics on the stack frame, which issue on the store port
  li t0, 5
  sw t0, 8(sp)
  li t1, 3
  addi t2, sp, 8
  amoadd.w t0, t1, (t2)
  amoswap.w a1, t1, (t2)
  lw t1, 8(sp)
  li a0, 7
  li t2, 5
  bne t0, t2, fail
  li t2, 8
  bne a1, t2, fail
  li t2, 3
  bne t1, t2, fail

  li a0, 0
fail:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
