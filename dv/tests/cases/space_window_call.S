  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 60

  # The testbench shows the page at 0x80020000 at 0x80010000 in a second
  # address space, so both blocks below start at one virtual address.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  la s3, jal_block
  la s4, pair_block
round:
  jalr s9, 0(s3)
  jalr s9, 0(s4)
  addi s0, s0, -1
  bnez s0, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # first address space: a taken JAL at offset 30 extends the block
  .org 0x10000 - 0x40
jal_block:
  .rept 15
  c.nop
  .endr
  wide jal ra, near_callee
  wide jalr x0, 0(s9)
  .org 0x10400 - 0x40
near_callee:
  c.nop
  c.jr ra

  # second address space: AUIPC at offset 28 and JALR at offset 32
  .org 0x20000 - 0x40
pair_block:
  .rept 14
  c.nop
  .endr
1:
  wide auipc ra, %pcrel_hi(far_callee)
  wide jalr ra, %pcrel_lo(1b)(ra)
  wide jalr x0, 0(s9)
  .org 0x20800 - 0x40
far_callee:
  c.nop
  c.jr ra
