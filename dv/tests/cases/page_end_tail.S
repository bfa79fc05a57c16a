  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 40
  .equ PASSES, 4

  # The section starts at 0x80000040, after the start-up code, so each .org
  # below places code at 0x80000040 plus its offset.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  la s3, site
  la s4, loop
round:
  jalr s9, 0(s3)
  li s1, PASSES
  jalr s9, 0(s4)
  addi s0, s0, -1
  bnez s0, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # Straight code up to an ADDI whose second parcel is the C.J at the page
  # start, so the predictor learns the block at the page start as taken
  .org 0x2f00 - 0x40
loop:
  .rept 63
  wide addi x6, x6, 1
  .endr
  c.nop
  .2byte 0x0293

  # 0x80003000: C.J to the page start plus 0x200
site:
  .2byte 0xa401
  .rept 6
  wide addi x7, x7, 3
  .endr
  wide addi s1, s1, -1
  wide bne s1, x0, loop
  wide jalr x0, 0(s9)

  .org 0x3200 - 0x40
  .rept 4
  wide addi x28, x28, 5
  .endr
  wide jalr x0, 0(s9)
