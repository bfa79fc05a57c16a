  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ PASSES, 100

  # The section starts at 0x80000040, after the start-up code.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, PASSES
  j loop

  # The call returns to a LUI across the page
  .org 0x4fee - 0x40
loop:
  wide addi s0, s0, -1
  wide xori t2, s0, 3
  wide slli t3, t2, 2
  wide jal ra, callee
  wide lui t4, 0x12345
  wide bnez s0, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .org 0x6000 - 0x40
callee:
  c.nop
  c.jr ra
