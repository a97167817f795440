# =============================================================================
# shadow.S : consumers dispatched and selected in a load's shadow
# =============================================================================

#ifndef ITERATIONS
#define ITERATIONS 400
#endif

#define TABLE_WORDS 64

  .altmacro

# Each block follows a fence, so the engine is empty and dispatches the block
# as it is renamed. The fillers put the consumer load and store some bundles
# behind the pointer load, and so inside its shadow for some lengths.
  .macro shadow_block fillers
  fence
  ld a1, 0(a0)
  addi a5, a1, 8
  mul a6, a5, a5
  fcvt.d.l f1, a1
  fadd.d f2, f1, f1
  fcvt.l.d t1, f2
  add s1, s1, a6
  add s1, s1, t1
  .rept \fillers
  addi t2, t2, 1
  .endr
  ld a2, 0(a1)
  sd a1, 0(s2)
  ld a3, 8(a2)
  add s1, s1, a2
  xor s1, s1, a3
  .endm

  .text
  .globl main
main:
  la a0, table
  la s2, scratch
  li s0, ITERATIONS
  li s1, 0
  li t2, 0
1:
  shadow_block 8
  shadow_block 12
  shadow_block 16
  shadow_block 20
  shadow_block 24
  shadow_block 28
  shadow_block 32

# next entry, wrapping at the table's end
  addi a0, a0, 8
  la t3, table_end
  bltu a0, t3, 2f
  la a0, table
2:
  addi s0, s0, -1
  bnez s0, 1b

# checksum against the simulator's commit log alone
  la t3, result
  sd s1, 0(t3)
  sd t2, 8(t3)
  li a0, 0
  ret

# Entry i points at entry (5 i + 3) mod 64, so every second load reads a
# pointer that the first one found.
  .data
  .align 3
table:
  .set index, 0
  .rept TABLE_WORDS
  .dword table + 8 * ((5 * index + 3) % TABLE_WORDS)
  .set index, index + 1
  .endr
table_end:
  .dword table

  .bss
  .align 3
scratch:
  .zero 16
result:
  .zero 16
