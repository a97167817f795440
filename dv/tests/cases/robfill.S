# =============================================================================
# robfill.S : divide chain holding the ROB head behind independent work
# =============================================================================

# 40 instructions an iteration, 300 passes
#ifndef ITERATIONS
#define ITERATIONS 300
#endif

# Each pass starts with a divide on the last one's result, so the oldest uop
# always waits a divide latency. The 36 uops behind it need nothing from the
# chain and complete at once, so the thread's rows fill up to its ROB cap. Most
# of them write x0, so that the thread's free tags do not run out first.
  .macro pass
  div s2, s2, s3
  .irp reg, a2, a3, a4, a5, a6, a7
  addi \reg, \reg, 1
  .endr
  .irp reg, a2, a3, a4, a5, a6, a7
  add zero, \reg, t1
  .endr
  .irp reg, a2, a3, a4, a5, a6, a7
  xor zero, \reg, t2
  .endr
  .irp reg, a2, a3, a4, a5, a6, a7
  sub zero, \reg, t1
  .endr
  .irp reg, a2, a3, a4, a5, a6, a7
  or zero, \reg, t2
  .endr
  .irp reg, a2, a3, a4, a5, a6, a7
  and zero, \reg, t1
  .endr
  add s2, s2, s4
  .endm

  .text
  .globl main
main:
  addi sp, sp, -32
  sd s2, 0(sp)
  sd s3, 8(sp)
  sd s4, 16(sp)

  li s2, 0x7fffffff
  li s3, 3
  li s4, 0x12345
  li t1, 5
  li t2, 0x55
  li t0, ITERATIONS
  .align 2
1:
  pass
  addi t0, t0, -1
  bnez t0, 1b

  li a0, 0
  ld s2, 0(sp)
  ld s3, 8(sp)
  ld s4, 16(sp)
  addi sp, sp, 32
  ret
