  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 40
  .equ PASSES, 16
  .equ SPINS, 24

  # The section starts at 0x80000040, after the start-up code, so each .org
  # below places code at 0x80000040 plus its offset. P is 0x80003000.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  li s1, PASSES * 18
  li a7, 172
  li a3, SPINS
  j page_start

  # The ECALL traps, and the trap returns to the loop with a redirect.
  .org 0x2f00 - 0x40 - 8
enter_loop:
  wide li x7, 0
  wide ecall

  # Short ADDIs up to a word whose upper half is the C.J at P
loop:
  .rept 127
  c.addi x6, 1
  .endr
  .2byte 0x0293
page_start:
  c.j side
  .rept 6
  wide addi x7, x7, 3
  .endr
  wide bne x7, s1, loop
  c.addi s0, -1
  c.beqz s0, done
  li a3, SPINS
  c.j page_start
done:
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .org 0x3200 - 0x40
side:
  .rept 4
  wide addi x28, x28, 1
  .endr
spin:
  c.addi a3, -1
  c.bnez a3, spin
  j enter_loop
