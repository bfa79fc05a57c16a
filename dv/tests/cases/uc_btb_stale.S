  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ADDI_A4_A4_1, (1 << 20) | (14 << 15) | (14 << 7) | 0x13
  .equ ROUNDS, 24
  .equ ITERATIONS, 96

  .text
  .globl main
main:
  la s1, site
  lw s2, 0(s1)
  li s3, ADDI_A4_A4_1
  li s4, 0

  # Odd rounds turn the jump at the site into an ADDI, so the BTB entry
  # trained by the even rounds predicts a taken jump on an ordinary
  # instruction at the same address.
round_loop:
  andi t0, s4, 1
  mv t1, s2
  beqz t0, 1f
  mv t1, s3
1:
  sw t1, 0(s1)
  fence.i
  li s5, ITERATIONS
  j region

region_back:
  addi s5, s5, -1
  bnez s5, region
  addi s4, s4, 1
  li t0, ROUNDS
  blt s4, t0, round_loop

  li a0, 0
  ret

  .balign 64
region:
  wide addi a1, a1, 1
  wide xor a2, a2, a1
  wide add a3, a3, a2
site:
  wide jal zero, region_far
  wide addi a5, a5, 1
  wide sub a6, a6, a5
  wide or a7, a7, a6
  wide jal zero, region_back

  # Second copy at the same line offset, entered from the far target
  .balign 64
region_far:
  wide addi a1, a1, 2
  wide xor a2, a2, a1
  wide add a3, a3, a2
  wide addi t5, t5, 1
  wide addi a5, a5, 2
  wide sub a6, a6, a5
  wide or a7, a7, a6
  wide jal zero, region_back
