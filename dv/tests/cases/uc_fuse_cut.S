  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .macro lfsr_step
  andi t0, s0, 1
  srli s0, s0, 1
  beqz t0, 1f
  li t4, 0xb400
  xor s0, s0, t4
1:
  .endm

  # a5 = 1 enters at the split instruction's block (the shorter block), 0
  # at the instruction after it. Rounds of 256: longer block only, random,
  # shorter block only, random.
  .macro pick_entry
  srli t0, s2, 8
  andi t0, t0, 3
  li a5, 0
  beqz t0, 2f
  addi t0, t0, -2
  li a5, 1
  beqz t0, 2f
  lfsr_step
  andi a5, s0, 1
2:
  .endm

  .equ ITERATIONS, 1024

  .text
  .globl main
main:
  li s0, 0xace1
  li s8, ITERATIONS

  li s2, 0
large_head:
  pick_entry
  bnez a5, large_pre
  j large_entry

small_start:
  li s2, 0
small_head:
  pick_entry
  bnez a5, small_pre
  j small_entry

done:
  li a0, 0
  ret

  # Window of 32 bytes: the block from large_pre ends 2 bytes into the split
  # ADDI, so the next block ends between the LUI and ADDI of t1, while the
  # block from large_entry holds both.
  .balign 64
large_pre:
  wide addi a1, a1, 1
  wide xor a2, a2, a1
  wide add a3, a3, a2
  wide sub a4, a4, a3
  wide or a6, a6, a4
  wide and a7, a7, a6
  wide addi a1, a1, 3
  c.addi a2, 1
  wide addi a2, a2, 0x55
large_entry:
  c.addi a3, 1
  wide lui s9, 0x1234
  wide addi s9, s9, 0x567
  wide lui s10, 0x7654
  wide addi s10, s10, -0x321
  wide add s3, s3, s9
  wide xor s4, s4, s10
  wide lui t1, 0xabcde
  wide addi t1, t1, 0x123
  wide add s3, s3, t1
  addi s2, s2, 1
  blt s2, s8, large_head
  j small_start

  # The same with a window of 16 bytes
  .balign 64
  .space 48, 0
small_pre:
  wide addi a1, a1, 1
  wide xor a2, a2, a1
  wide add a3, a3, a2
  c.addi a2, 1
  wide addi a2, a2, 0x55
small_entry:
  c.addi a3, 1
  wide add s4, s4, a3
  wide xor s5, s5, s4
  wide lui t2, 0x5a5a5
  wide addi t2, t2, 0x5a5
  wide add s3, s3, t2
  addi s2, s2, 1
  blt s2, s8, small_head
  j done
