  .option norelax

  .equ PASSES, 5

  .text
  .globl main
main:
  mv s11, ra
  li s4, PASSES

  # A straight body larger than the micro-op cache of either build and
  # smaller than either I-cache, so every pass reads the I-cache and a line
  # holds several blocks
pass_loop:
  li a1, 1
  li a2, 2
  li a3, 3
  li a4, 4
  .rept 320
  addi a1, a1, 17
  xor a2, a2, a1
  add a3, a3, a2
  slli a4, a3, 3
  sub a5, a4, a1
  or a6, a5, a2
  and a7, a6, a3
  addi t3, a7, 1
  xor t4, t3, a1
  add t5, t4, a2
  sltu t6, t5, a3
  c.addi a1, 1
  c.mv a2, a5
  srli a3, a6, 2
  addw a4, a7, t3
  c.add a5, t4
  .endr
  addi s4, s4, -1
  bnez s4, pass_loop

  mv ra, s11
  li a0, 0
  ret
