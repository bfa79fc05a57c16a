  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ PASSES, 200

  # The section starts at 0x80000040, after the start-up code, so each .org
  # below places code at 0x80000040 plus its offset.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, PASSES
  li s1, -1
  mv a5, sp
  j loop

  # Straight code up to a call whose second parcel lies in the next page
  .org 0xfda - 0x40
loop:
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  wide slti t0, s0, 1
  wide slli t1, s0, 3
  wide add s0, s0, s1
  wide lui t2, 0x12
  c.sw s0, 0(a5)
  wide ori t3, t2, 5
  wide jal ra, callee
  c.nop
  c.bnez s0, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .org 0x5000 - 0x40
callee:
  c.nop
  c.jr ra
