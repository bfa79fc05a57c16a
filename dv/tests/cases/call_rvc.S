  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ PASSES, 200

  # The section starts at 0x80000040, after the start-up code.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, PASSES
  la a0, callee
  j loop

  # A compressed call at offset 6 of the loop's block
  .org 0x2000 - 0x40
loop:
  wide addi s0, s0, -1
  c.nop
  c.jalr a0
  c.nop
  c.bnez s0, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .org 0x3000 - 0x40
callee:
  c.nop
  c.jr ra
