  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 20
  # C.JALR a0 and C.NOP
  .equ C_JALR_A0, 0x9502
  .equ C_NOP, 0x0001

  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  la a0, callee
  la s2, call_site
  lhu s4, 0(s2)
  lhu s5, 2(s2)
  la s3, site_block

round:
  # the 4-byte call as assembled
  sh s4, 0(s2)
  sh s5, 2(s2)
  fence.i
  jalr s9, 0(s3)

  # a compressed call at the same address
  li t0, C_JALR_A0
  sh t0, 0(s2)
  li t0, C_NOP
  sh t0, 2(s2)
  fence.i
  jalr s9, 0(s3)

  addi s0, s0, -1
  bnez s0, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .balign 64
callee:
  c.nop
  c.jr ra

  .org 0x2000 - 0x40
site_block:
  wide addi t0, t0, 1
  wide xori t1, t0, 3
  wide slli t2, t1, 2
  wide add t3, t2, t0
call_site:
  wide jalr ra, 0(a0)
  wide jalr x0, 0(s9)
