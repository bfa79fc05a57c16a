  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 600

  # The section starts at 0x80000040, after the start-up code, so each .org
  # below places code at 0x80000040 plus its offset.
  #
  # Two sites, each a pair of one-jump blocks in one micro-op cache set whose
  # keys differ in address bits 15 and 1 (0x80003A44 and 0x8000BA46 in set 41,
  # 0x8000ADEC and 0x80002DEE in set 55). Every round jumps to the first block
  # of each pair, and then takes a BNEZ at random to the second, so the
  # mispredicts of the BNEZ redirect to a line that earlier rounds built.
  .macro site first, near, second, back
  wide jal x0, \first
\back\()_first:
  slli t0, s2, 13
  xor s2, s2, t0
  srli t0, s2, 7
  xor s2, s2, t0
  slli t0, s2, 17
  xor s2, s2, t0
  andi a5, s2, 1
  wide jal x0, \near
\back:
  .endm

  .macro one_jump to
  c.addi x6, 1
  wide jal x0, \to
  .endm

  .macro branch_to second, back
  wide addi x20, x20, 1
  wide bnez a5, \second
  wide jal x0, \back
  .endm

  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  li s2, 0x2545f491

round:
  site first_a, near_a, second_a, back_a
  site first_b, near_b, second_b, back_b
  addi s0, s0, -1
  bnez s0, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .org 0x2c00 - 0x40
near_b:
  branch_to second_b, back_b

  .org 0x2dee - 0x40
second_b:
  one_jump back_b

  .org 0x3a44 - 0x40
first_a:
  one_jump back_a_first

  .org 0xadec - 0x40
first_b:
  one_jump back_b_first

  .org 0xb900 - 0x40
near_a:
  branch_to second_a, back_a

  .org 0xba46 - 0x40
second_a:
  one_jump back_a
