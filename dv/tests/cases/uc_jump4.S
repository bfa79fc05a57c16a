  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 300
  .equ TRIPS, 7

  # Each site is a loop whose head is a block holding only a taken 32-bit
  # JAL, BEQ or call. The loop runs 2 to 8 times at random, so its closing
  # branch mispredicts back to the head. A FENCE.I every round empties both
  # caches while the predictors keep the loop.
  .macro site n, kind
  remu s1, s2, s3
  addi s1, s1, 2
  .balign 16
head\n:
  .ifc \kind, jal
  wide jal x0, body\n
  .endif
  .ifc \kind, beq
  wide beq x0, x0, body\n
  .endif
  .ifc \kind, call
  wide jal s9, body\n
  .endif
back\n:
  addi s1, s1, -1
  bnez s1, head\n
  srli s2, s2, 1
  .endm

  .macro body n, kind
  .balign 64
body\n:
  c.addi x6, 1
  c.addi x7, 1
  .ifc \kind, call
  jalr x0, 0(s9)
  .else
  wide jal x0, back\n
  .endif
  .endm

  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  li s3, TRIPS
  li s4, 0x2545f491
round:
  slli t0, s4, 13
  xor s4, s4, t0
  srli t0, s4, 7
  xor s4, s4, t0
  slli t0, s4, 17
  xor s4, s4, t0
  mv s2, s4
  fence.i
  site 0, jal
  site 1, beq
  site 2, call
  site 3, jal
  site 4, beq
  site 5, call
  addi s0, s0, -1
  beqz s0, done
  j round
done:
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .balign 64
  .skip 0x400
  body 0, jal
  body 1, beq
  body 2, call
  body 3, jal
  body 4, beq
  body 5, call
