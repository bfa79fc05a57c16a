  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ENTRIES, 300

  # The section starts at 0x80000040, after the start-up code.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ENTRIES
  li s1, 0x2545f491

next_entry:
  # trip count of 1 to 8 from a shift register, new at every entry
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0
  andi t0, s1, 7
  addi t0, t0, 1
  j loop

  # The loop's exit falls through to a LUI across the page
  .org 0x2fe6 - 0x40
loop:
  wide xor t1, t1, s1
  wide xor t2, t2, t1
  wide xor t3, t3, t2
  wide addi t0, t0, -1
  wide xor t4, t4, t3
  wide bne t0, x0, loop
  wide lui t5, 0x54321
  wide addi s0, s0, -1
  wide bnez s0, next_entry
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret
