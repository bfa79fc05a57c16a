  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 1500
  .equ TRIPS, 9

  # The section starts at 0x80000040, after the start-up code, so each .org
  # below places code at 0x80000040 plus its offset. P is 0x80004000.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  li s2, 0x2545f491
  li s3, TRIPS
  j round

  # A C.J alone in its block, where fetch lands after each loop exit
  .org 0x2000 - 0x40
after_loop:
  c.j round

  # Trip count of 1 to 9 passes, so the BNE is taken 0 to 8 times
  .org 0x2040 - 0x40
round:
  addi s0, s0, -1
  beqz s0, done
  slli t0, s2, 13
  xor s2, s2, t0
  srli t0, s2, 7
  xor s2, s2, t0
  slli t0, s2, 17
  xor s2, s2, t0
  remu x7, s2, s3
  addi x7, x7, 1
  li x14, 0
  j loop
done:
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # ALU instructions from P-0x20 up to the BNE split across P
  .org 0x3fe0 - 0x40
loop:
  c.addi x14, 1
  wide addi x28, x28, 3
  c.addi x6, 1
  wide xori x29, x28, 0x5a
  c.mv x30, x6
  wide add x31, x29, x30
  c.slli x30, 2
  wide sub x28, x28, x6
  c.addi x6, -3
  wide or x29, x29, x31
  wide bne x14, x7, loop

  # four ALU instructions after the page end, then the jump back
  wide addi x28, x28, 5
  c.addi x6, 2
  wide xor x30, x30, x28
  c.addi x31, 1
  wide j after_loop
