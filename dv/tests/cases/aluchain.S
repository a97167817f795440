# =============================================================================
# aluchain.S : dependent one-cycle ALU chains
# =============================================================================

#ifndef ITERATIONS
#define ITERATIONS 1500
#endif

# Every uop reads the result of the uop before it, so the loop issues one uop
# a cycle only with single-cycle wakeup and select.
  .macro chain_step
  addi a1, a1, 13
  xor a1, a1, a2
  slli a1, a1, 3
  srli a1, a1, 2
  add a3, a3, a1
  sub a4, a4, a3
  or a4, a4, a2
  and a3, a3, a4
  .endm

  .text
  .globl main
main:
  li a1, 0x2468
  li a2, 0x0f0f
  li a3, 1
  li a4, 7
  li t0, ITERATIONS
1:
  chain_step
  chain_step
  addi t0, t0, -1
  bnez t0, 1b

# checksum against the simulator's commit log alone
  la t1, result
  sd a1, 0(t1)
  sd a3, 8(t1)
  sd a4, 16(t1)
  li a0, 0
  ret

  .bss
  .align 3
result:
  .zero 24
