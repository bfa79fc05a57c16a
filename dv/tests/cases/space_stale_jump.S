  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 60

  # The testbench shows the page at 0x80020000 at 0x80010000 in a second
  # address space, so both programs below run at one virtual address.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  la s3, jump_site
  la s4, split_program
round:
  jalr s9, 0(s3)
  jalr s9, 0(s4)
  addi s0, s0, -1
  bnez s0, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # first address space: a taken jump starts the block at 0x80010020
  .org 0x10000 - 0x40
  .rept 16
  c.nop
  .endr
jump_site:
  wide jal x0, far_site
  .org 0x10400 - 0x40
far_site:
  wide jalr x0, 0(s9)

  # second address space: an ADDI across 0x80010020
  .org 0x20000 - 0x40
split_program:
  wide addi t0, t0, 1
  wide xori t1, t0, 3
  wide slli t2, t1, 2
  wide add t3, t2, t0
  wide sub t4, t3, t1
  wide and t5, t4, t2
  wide or t6, t5, t3
  c.nop
  wide addi a2, a2, 5
  wide xor a3, a2, t0
  wide add a4, a3, t6
  wide jalr x0, 0(s9)
