  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 40
  .equ SET_STRIDE, 0x2000         # lines this far apart share an I-cache set
  .equ CONFLICTS, 12              # more than the ways of either build
  .equ PATCH_LINE, 0x400          # I-cache set 16
  .equ ADDI_A0_A0, (10 << 15) | (10 << 7) | 0x13

  .text
  .globl main
main:
  mv s11, ra
  li s1, 0
  li s2, 0

  # Each round evicts the patched line, rewrites its first instruction and
  # calls it right after the FENCE.I, so that the fill of that line starts
  # before the FENCE.I commits
round_loop:
  call evict
  slli t0, s1, 20
  li t1, ADDI_A0_A0
  or t0, t0, t1
  la t2, patched
  sw t0, 0(t2)
  fence.i
  li a0, 1
  call patched
  add s2, s2, a0
  addi s1, s1, 1
  li t3, ROUNDS
  blt s1, t3, round_loop

  li t4, ROUNDS + ROUNDS * (ROUNDS - 1) / 2
  bne s2, t4, fail
  mv ra, s11
  li a0, 0
  ret

fail:
  li a0, 1
  j exit

  # Two passes over the lines that share the patched line's set
evict:
  mv s7, ra
  li t5, 2
evict_pass:
  la t6, evict_base + SET_STRIDE + PATCH_LINE
  li s9, CONFLICTS
1:
  jalr ra, 0(t6)
  li t2, SET_STRIDE
  add t6, t6, t2
  addi s9, s9, -1
  bnez s9, 1b
  addi t5, t5, -1
  bnez t5, evict_pass
  mv ra, s7
  ret

  .section .text.evict, "ax"
  .balign SET_STRIDE
evict_base:
  .org evict_base + PATCH_LINE
patched:
  wide addi a0, a0, 0
  ret

  .irp index, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12
  .org evict_base + \index * SET_STRIDE + PATCH_LINE
  c.addi t3, 1
  ret
  .endr
