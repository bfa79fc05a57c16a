  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 60

  # The parcels from 0x80039ffa read as a BEQ x6, x17 at 0x80039ffc, taken
  # when entered there, and as an ADDI split by the window end when entered
  # a window earlier.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  la s3, early_entry
  la s4, branch_entry
round:
  mv t1, a7
  jalr s9, 0(s4)
  jalr s9, 0(s3)
  addi s0, s0, -1
  bnez s0, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .org 0x39fdc - 0x40
early_entry:
  wide addi t0, t0, 1
  wide xori t2, t0, 3
  wide slli t3, t2, 2
  wide add t4, t3, t0
  wide sub t5, t4, t2
  wide and t6, t5, t3
  wide or a2, t6, t4
  c.nop
  .2byte 0x0313
branch_entry:
  .2byte 0x05e3, 0x0313, 0x0063
  wide jalr x0, 0(s9)

  .org 0x3a826 - 0x40
  wide jalr x0, 0(s9)
