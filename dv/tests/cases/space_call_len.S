  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 20

  # The testbench shows the page at 0x80020000 at 0x80010000 in a second
  # address space, so both calls below sit at one virtual address.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  la a0, callee
  la s3, wide_call
  la s4, short_call
round:
  jalr s9, 0(s3)
  jalr s9, 0(s4)
  addi s0, s0, -1
  bnez s0, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .balign 64
callee:
  c.nop
  c.jr ra

  # first address space: a 4-byte call at 0x80010010
  .org 0x10000 - 0x40
wide_call:
  wide addi t0, t0, 1
  wide xori t1, t0, 3
  wide slli t2, t1, 2
  wide add t3, t2, t0
  wide jalr ra, 0(a0)
  wide jalr x0, 0(s9)

  # second address space: a compressed call at 0x80010010
  .org 0x20000 - 0x40
short_call:
  wide addi t0, t0, 1
  wide xori t1, t0, 3
  wide slli t2, t1, 2
  wide add t3, t2, t0
  c.jalr a0
  wide jalr x0, 0(s9)
