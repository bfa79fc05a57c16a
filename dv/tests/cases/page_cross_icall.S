  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ PASSES, 12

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

  # The call crosses the page, and its return lands in the next page
  .org 0xfde - 0x40
loop:
  wide addi s0, s0, -1
  wide xori t2, s0, 3
  wide slli t3, t2, 2
  wide add t5, t3, s0
  wide sub t6, t5, t2
  wide and t1, t6, t3
  wide xor t0, t1, t5
  wide ori t4, t3, 1
  wide jalr ra, 0(a0)
  wide bnez s0, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .org 0x3000 - 0x40
callee:
  c.nop
  c.jr ra
