  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 400

  # The section starts at 0x80000040, after the start-up code, so each .org
  # below places code at 0x80000040 plus its offset.
  #
  # A loop at 0x80000E24 with two compare-and-branch pairs that the decoder
  # fuses: an SLTI on a xorshift value and a BEQ over one instruction, taken
  # at random, and an SLTI on a count and the BNE that closes the loop, taken
  # seven times in eight. The BEQ's mispredicts redirect to the second pair.
  # After each exit a FENCE.I empties both caches and the loop is entered
  # again.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  li x22, 0x2545f491
  li x14, 0
  wide jal x0, loop

  .org 0xe24 - 0x40
loop:
  wide slli t0, x22, 13
  wide xor x22, x22, t0
  wide srli t0, x22, 7
  wide xor x22, x22, t0
  wide slli t0, x22, 17
  wide xor x22, x22, t0
  wide addi x14, x14, 0x100
  wide andi x14, x14, 0x7ff
  wide slti x15, x22, -993
  wide beq x0, x15, 1f
  wide addi x20, x20, 1
1:
  wide slti x30, x14, 0x60b
  wide bne x0, x30, loop
  wide jal x0, reenter

  .org 0x2000 - 0x40
reenter:
  fence.i
  addi s0, s0, -1
  beqz s0, done
  wide jal x0, loop
done:
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret
