  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ PASSES, 20

  # Two co-routines resume each other, JALR ra, 0(t0) on the main side and
  # JALR t0, 0(ra) on the other, eight times a round.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  wide jal ra, swaps

  # The return out of swaps unwinds past the last co-routine entry. Main's
  # own return follows it into retirement, which lets its record be logged.
  addi s3, s3, 1
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .balign 64
swaps:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, PASSES
  wide jal ra, resumer
main_side:
  .rept 8
  wide jalr ra, 0(t0)
  wide addi s2, s2, 1
  .endr
  wide addi s0, s0, -1
  wide bnez s0, main_side
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .balign 64
resumer:
  .rept 8
  wide jalr t0, 0(ra)
  wide addi s1, s1, 1
  .endr
  j resumer
