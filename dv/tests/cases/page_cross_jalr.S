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
  la s3, loop
  la t0, done
  sub s2, t0, s3
  mv a1, s3
  j loop

  # The JALR back crosses the page, and goes to done on the last pass
  .org 0xfde - 0x40
loop:
  wide addi s0, s0, -1
  wide seqz t0, s0
  wide neg t0, t0
  wide and t1, t0, s2
  wide add a1, s3, t1
  wide xori t2, s0, 3
  wide slli t3, t2, 2
  wide ori t4, t3, 1
  wide jalr x0, 0(a1)

done:
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret
