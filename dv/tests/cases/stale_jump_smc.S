  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 8
  .equ PASSES, 8
  # ADDI t1, t1, 1 as two parcels, and C.NOP
  .equ ADDI_LO, 0x0313
  .equ ADDI_HI, 0x0013
  .equ C_NOP, 0x0001

  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  la s2, patch
  lhu s4, 0(s2)
  lhu s5, 2(s2)
  lhu s6, 4(s2)
  la s3, site

round:
  # a taken JAL starts the block at site + 32
  sh s4, 0(s2)
  sh s5, 2(s2)
  sh s6, 4(s2)
  fence.i
  li s1, PASSES
1:
  jalr s9, 0(s3)
  addi s1, s1, -1
  bnez s1, 1b

  # an ADDI across site + 32
  li t0, ADDI_LO
  sh t0, 0(s2)
  li t0, ADDI_HI
  sh t0, 2(s2)
  li t0, C_NOP
  sh t0, 4(s2)
  fence.i
  li s1, PASSES
2:
  jalr s9, 0(s3)
  addi s1, s1, -1
  bnez s1, 2b

  addi s0, s0, -1
  bnez s0, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .org 0x4000 - 0x40
site:
  wide addi t0, t0, 1
  wide xori t1, t0, 3
  wide slli t2, t1, 2
  wide add t3, t2, t0
  wide sub t4, t3, t1
  wide and t5, t4, t2
  wide or t6, t5, t3
  c.nop
patch:
  c.nop
  wide jal x0, far_site
  wide xor a3, a2, t0
  wide add a4, a3, t6
  wide jalr x0, 0(s9)
  .org 0x4400 - 0x40
far_site:
  wide jalr x0, 0(s9)
