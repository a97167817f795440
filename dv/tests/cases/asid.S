# =============================================================================
# asid.S : one loop run again after each sfence.vma
# =============================================================================

#define PASSES     40
#define ITERATIONS 60

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s2, 1
  li s3, 7
  li s4, 0
  li s5, 0
  la a0, data
  li t2, PASSES

# Each pass runs the same code at the same PCs. The testbench gives the thread
# a new address-space context at every sfence.vma, so the loop's traces are
# built again under each context in turn.
1:
  li t1, ITERATIONS
  .align 3
2:
  add s2, s2, s3
  andi t0, s2, 3
  beqz t0, 3f
  xor s4, s4, s2
3:
  ld a2, 0(a0)
  add s5, s5, a2
  slli s3, s3, 1
  srli s3, s3, 1
  addi t1, t1, -1
  bnez t1, 2b
  sfence.vma
  addi t2, t2, -1
  bnez t2, 1b

  li a0, 2
  li t0, PASSES * ITERATIONS * 5
  bne s5, t0, 4f
  li a0, 0
4:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .data
  .align 3
data:
  .dword 5
