  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ADDI_A0_A0, (10 << 15) | (10 << 7) | 0x13
  .equ ADDI_S3_ZERO, (19 << 7) | 0x13
  .equ C_LI_A0, 0x4501
  .equ C_JR_RA, 0x8082

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)

  # Patched immediate, eight rounds
  li s1, 0
  li s2, 0
patch_loop:
  slli t0, s1, 20
  li t1, ADDI_A0_A0
  or t0, t0, t1
  la t2, patched
  sw t0, 0(t2)
  fence.i
  li a0, 100
  call patched_function
  add s2, s2, a0
  addi s1, s1, 1
  li t3, 8
  blt s1, t3, patch_loop
  li t4, 828
  bne s2, t4, fail

  # Generated code across a line end, five rounds at one address
  li s1, 1
  li s2, 0
generate_loop:
  la t0, code_buffer
  slli t1, s1, 2
  li t2, C_LI_A0
  or t1, t1, t2
  sh t1, 0(t0)
  slli t3, s1, 20
  li t4, ADDI_A0_A0
  or t3, t3, t4
  sh t3, 2(t0)
  srli t3, t3, 16
  sh t3, 4(t0)
  li t5, C_JR_RA
  sh t5, 6(t0)
  fence.i
  mv a6, t0
  jalr ra, 0(a6)
  add s2, s2, a0
  addi s1, s1, 1
  li t6, 6
  blt s1, t6, generate_loop
  li t4, 30
  bne s2, t4, fail

  # The instruction after the FENCE.I, three rounds
  li s1, 40
  li s2, 0
next_loop:
  slli t0, s1, 20
  li t1, ADDI_S3_ZERO
  or t0, t0, t1
  la t2, patch_site
  sw t0, 0(t2)
  fence.i
patch_site:
  wide addi s3, zero, 1
  add s2, s2, s3
  addi s1, s1, 1
  li t3, 43
  blt s1, t3, next_loop
  li t4, 123
  bne s2, t4, fail

  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

fail:
  li a0, 1
  j exit

patched_function:
patched:
  wide addi a0, a0, 0
  ret

  .data
  .balign 64
  .space 60
code_buffer:
  .space 16
