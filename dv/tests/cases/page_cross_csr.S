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
  li s2, PASSES
  j head

  # The head block ends on a split XORI, a CSRRWI crosses the page, and the
  # branch back lies a few bytes into the next page.
  .org 0xfe0 - 0x40
head:
  wide addi s2, s2, -1
  wide slli t3, s2, 2
  wide add t4, t3, s2
  c.nop
  wide xori t5, t4, 0x55
  wide ori t6, t5, 1
  wide and t0, t6, t4
  wide sub t1, t0, t3
  wide csrrwi zero, frm, 0
  wide addi t2, t1, 7
  wide bne x18, x0, head
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret
