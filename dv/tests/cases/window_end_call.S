  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 6
  .equ PASSES, 12
  # JAL ra, +0x1000 as two parcels, and C.NOP
  .equ JAL_RA_LO, 0x10ef
  .equ JAL_RA_HI, 0x0000
  .equ C_NOP, 0x0001

  # The section starts at 0x80000040, after the start-up code.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)

  # the call pair as assembled
  la s2, patch
  lhu s4, 0(s2)
  lhu s5, 2(s2)
  lhu s6, 4(s2)
  lhu s7, 6(s2)
  li s3, ROUNDS

round:
  # a C.NOP and a JAL at the window's last parcel
  li t0, C_NOP
  sh t0, 0(s2)
  li t0, JAL_RA_LO
  sh t0, 2(s2)
  li t0, JAL_RA_HI
  sh t0, 4(s2)
  li t0, C_NOP
  sh t0, 6(s2)
  fence.i
  li s0, PASSES
  la t1, loop
  jalr s9, 0(t1)

  # AUIPC at offset 28 and JALR at offset 32 of the same block
  sh s4, 0(s2)
  sh s5, 2(s2)
  sh s6, 4(s2)
  sh s7, 6(s2)
  fence.i
  li s0, PASSES
  la t1, loop
  jalr s9, 0(t1)

  addi s3, s3, -1
  bnez s3, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .org 0x2000 - 0x40
loop:
  .rept 14
  c.nop
  .endr
patch:
1:
  wide auipc ra, %pcrel_hi(far_callee)
  wide jalr ra, %pcrel_lo(1b)(ra)
  wide addi s0, s0, -1
  wide bnez s0, loop
  wide jalr x0, 0(s9)

  # target of the JAL written at loop + 30
  .org 0x2000 + 30 + 0x1000 - 0x40
near_callee:
  c.nop
  c.jr ra

  .org 0x5000 - 0x40
far_callee:
  c.nop
  c.jr ra
