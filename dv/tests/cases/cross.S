  .option norelax

  .equ ITERATIONS, 400

  # The section is aligned to 64 KB, so main lies at 0x80010000 and the loop
  # below straddles the 2 MB boundary at 0x80200000. Every transfer in it
  # crosses that boundary, forward from below and backward from above.
  .text
  .balign 0x10000
  .globl main
main:
  li s8, ITERATIONS
  li s2, 0
  la t0, below
  jr t0

  .skip 0x1f0000 - 0x40 - (. - main)
below:
  andi t0, s2, 3
  beqz t0, above_cond
  addi s5, s5, 1
  j above_jump
below_back:
  addi s2, s2, 1
  blt s2, s8, below
  li a0, 0
  ret

  .skip 0x1f0000 - (. - main)
above_cond:
  addi s6, s6, 3
  andi t1, s2, 4
  bnez t1, below_back
above_jump:
  xor s7, s7, s5
  j below_back
