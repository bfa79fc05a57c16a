  .option norelax

  .equ ROUNDS, 40
  .equ SET_STRIDE, 0x2000         # lines this far apart share an I-cache set
  .equ CONFLICTS, 12              # more than the ways of either build
  .equ BODY_LINE, 0x400           # I-cache set 16

  .text
  .globl main
main:
  mv s11, ra
  li s4, ROUNDS
  li a0, 0

  # Each round calls every function of the set in turn, so each call's fill
  # evicts a line that was read a few calls before
round_loop:
  la s6, bodies
  li s9, CONFLICTS
1:
  jalr ra, 0(s6)
  li t2, SET_STRIDE
  add s6, s6, t2
  addi s9, s9, -1
  bnez s9, 1b
  addi s4, s4, -1
  bnez s4, round_loop

  mv ra, s11
  li a0, 0
  ret

  # Each body starts late in a line of set 16 and runs into set 17
  .section .text.bodies, "ax"
  .balign SET_STRIDE
bodies_base:
  .irp index, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  .org bodies_base + \index * SET_STRIDE + BODY_LINE + 40
  .if \index == 0
bodies:
  .endif
  .option push
  .option norvc
  addi a1, a1, \index + 1
  xor a2, a2, a1
  add a3, a3, a2
  slli a4, a3, 3
  sub a5, a5, a4
  or a6, a6, a5
  and a7, a7, a6
  addi t3, t3, 1
  xor t4, t4, t3
  add t5, t5, t4
  addi t6, t6, -1
  .option pop
  c.addi a0, 1
  ret
  .endr
