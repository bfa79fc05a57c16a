  .option norelax

  .macro alu_six r1, r2, r3
  add \r1, \r2, \r3
  xor \r2, \r1, \r3
  sub \r3, \r2, \r1
  or \r1, \r3, \r2
  and \r2, \r1, \r3
  sltu \r3, \r2, \r1
  .endm

  # Seven operations and a taken conditional branch to \next, at the start
  # of a line. The label follows the padding, so the padding never runs.
  .macro aligned_block here, next
  .balign 64
\here:
  alu_six a1, a2, a3
  addi a4, a4, 1
  bne s11, zero, \next
  .endm

  .macro mixed_block next
  c.add a1, a2
  xor a2, a1, a3
  c.sub a3, a2
  or a1, a3, a2
  c.and a2, a3
  sltu a3, a2, a1
  c.addi a4, 1
  c.bnez s0, \next
  .endm

  .text
  .globl main
main:
  li s11, 1
  li s0, 1
  li s10, 2000
  li a1, 1
  li a2, 2
  li a3, 3
  li a4, 0
  j aligned_top

  .option push
  .option norvc
  aligned_block aligned_top, aligned_1
  aligned_block aligned_1, aligned_2
  aligned_block aligned_2, aligned_3
  aligned_block aligned_3, aligned_4
  aligned_block aligned_4, aligned_5
  aligned_block aligned_5, aligned_6
  aligned_block aligned_6, aligned_7
  .balign 64
aligned_7:
  alu_six a1, a2, a3
  addi s10, s10, -1
  bne s10, zero, aligned_top
  .option pop

  li s10, 1000
  j mixed_top
  .balign 64
  c.nop
mixed_top:
  mixed_block mixed_1
  c.nop
mixed_1:
  mixed_block mixed_2
  c.nop
  c.nop
  c.nop
mixed_2:
  mixed_block mixed_3
mixed_3:
  mixed_block mixed_4
  addi zero, zero, 0
mixed_4:
  c.add a1, a2
  xor a2, a1, a3
  c.sub a3, a2
  or a1, a3, a2
  c.and a2, a3
  sltu a3, a2, a1
  addi s10, s10, -1
  bnez s10, mixed_top

  li a0, 0
  ret
