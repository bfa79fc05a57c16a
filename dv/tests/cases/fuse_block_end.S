  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 40

  # The section starts at 0x80000040, after the start-up code. Each round
  # enters the call pair once at the AUIPC and twice through the straight
  # code before it, which puts the AUIPC at offset 30 of its block.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  la s3, pair
  la s4, before

round:
  jalr s9, 0(s3)
  jalr s9, 0(s4)
  jalr s9, 0(s4)
  addi s0, s0, -1
  bnez s0, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .org 0x128c - 0x40
before:
  wide addi t1, t1, 1
  wide xori t2, t1, 3
  wide slli t3, t2, 2
  wide add t4, t3, t1
  wide sub t5, t4, t2
  wide and t6, t5, t3
  wide or a2, t6, t4
  c.nop
pair:
1:
  wide auipc ra, %pcrel_hi(callee)
  wide jalr ra, %pcrel_lo(1b)(ra)
  wide jalr x0, 0(s9)

  .org 0x3000 - 0x40
callee:
  c.nop
  c.jr ra
