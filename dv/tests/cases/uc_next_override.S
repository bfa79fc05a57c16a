  .option norelax

  .equ ROUNDS, 400

  # Each site, in a line of its own, is a random BNEZ to a two-instruction
  # block (C.NOP, C.JR ra), so a mispredict redirects there. The return
  # lands on a block with a random BNEZ, whose first prediction the
  # direction predictor often corrects. The C.J after the return keeps
  # wrong paths from starting blocks in the rest of the line. A FENCE.I
  # every round empties both caches while the predictors keep the sites.
  .macro visit n, bit
  srli a4, s2, \bit
  andi a4, a4, 1
  srli a5, s2, \bit + 16
  andi a5, a5, 1
  jal ra, site\n
  bnez a5, 1f
  c.addi x28, 1
1:
  .endm

  .macro site n
  .balign 64
site\n:
  bnez a4, target\n
  c.addi x6, 1
  c.addi x6, 1
target\n:
  c.nop
  c.jr ra
  c.j site\n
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
  fence.i
  slli t0, s2, 13
  xor s2, s2, t0
  srli t0, s2, 7
  xor s2, s2, t0
  slli t0, s2, 17
  xor s2, s2, t0
  .irp n, 0,1,2,3,4,5,6,7
  visit \n, \n
  .endr
  .irp n, 0,1,2,3,4,5,6,7
  visit \n, \n + 32
  .endr
  addi s0, s0, -1
  bnez s0, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .balign 64
  .skip 0x200
  site 0
  site 1
  site 2
  site 3
  site 4
  site 5
  site 6
  site 7
