# =============================================================================
# trapmid.S : load faults in the middle of a resident trace
# =============================================================================

#define UNMAPPED_ADDRESS 0x40000000
#define PASSES           400

# t3 to t6 belong to the handler
  .text
  .globl trap_entry
  .align 2
trap_entry:
  csrr t3, mcause
  csrr t4, mepc
  addi s10, s10, 1
  add s11, s11, t3

# Later uops of the run must still hold their old values here
  add s11, s11, s8
  add s11, s11, s9
  addi t4, t4, 4
  csrw mepc, t4
  mret

  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s2, 1
  li s3, 2
  li s4, 3
  li s5, 4
  li s8, 100
  li s9, 200
  li s10, 0
  li s11, 0
  li s6, UNMAPPED_ADDRESS
  la a1, data
  li t1, PASSES

# The load faults on odd passes only, so the even passes install the run as
# one trace and the odd passes hit it. No uop after the load reads it. The
# three branches after the load end every trace at the bottom of the pass, so
# traces still start at the top after a trap. The two forward branches are
# never taken, whatever path the front end follows.
  .align 3
  .option push
  .option norvc
1:
  addi s2, s2, 1
  xor s3, s3, s2
  andi t0, t1, 1
  neg t0, t0
  xor t2, s6, a1
  and t2, t2, t0
  xor t2, t2, a1
  ld t5, 0(t2)
  addi s8, s8, 7
  bnez zero, 3f
  add s9, s9, s2
  bnez zero, 3f
  xor s8, s8, s4
  and s4, s4, s3
  addi t1, t1, -1
  bnez t1, 1b
  .option pop

3:
  li a0, 2
  li t0, PASSES / 2
  bne s10, t0, 2f
  li a0, 0
2:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .data
  .align 3
data:
  .dword 0x0123456789abcdef
