  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  # Three fused LUI/ADDI pairs, a 32-bit and a compressed add: 30 bytes in
  # six micro-ops, so the BEQ that follows sits at the block start plus 30.
  .macro line_body
  wide lui t1, 0x12345
  wide addi t1, t1, 0x678
  wide lui t2, 0x2468a
  wide addi t2, t2, -0x135
  wide lui t3, 0x13579
  wide addi t3, t3, 0x246
  wide add s3, s3, t1
  c.add s4, t2
  .endm

  # One step of a 16-bit Galois LFSR in s0
  .macro lfsr_step
  andi t0, s0, 1
  srli s0, s0, 1
  beqz t0, 1f
  li t4, 0xb400
  xor s0, s0, t4
1:
  .endm

  .equ ROUND, 256
  .equ ITERATIONS, 3 * ROUND

  .text
  .globl main
main:
  li s0, 0xace1
  li s8, ITERATIONS

  # Built taken, then hit not taken, then random
  li s2, 0
first_head:
  srli t0, s2, 8
  li a5, 0
  beqz t0, first_line_jump
  addi t0, t0, -1
  li a5, 1
  beqz t0, first_line_jump
  lfsr_step
  andi a5, s0, 1
first_line_jump:
  j first_line

  # Built not taken, then hit taken, then random
second_start:
  li s2, 0
second_head:
  srli t0, s2, 8
  li a5, 1
  beqz t0, second_line_jump
  addi t0, t0, -1
  li a5, 0
  beqz t0, second_line_jump
  lfsr_step
  srli t0, s0, 3
  andi a5, t0, 1
second_line_jump:
  j second_line

done:
  li a0, 0
  ret

  # Line start at a line boundary, BEQ at byte 30
  .balign 64
first_line:
  line_body
  wide beq a5, zero, first_taken
  wide addi s5, s5, 1
  j first_tail
  .balign 16
first_taken:
  wide addi s6, s6, 3
  wide xor s7, s7, s6
first_tail:
  addi s2, s2, 1
  blt s2, s8, first_head
  j second_start

  # Line start at byte 32, BEQ across the I-cache line end
  .balign 64
  .space 32, 0
second_line:
  line_body
  wide beq a5, zero, second_taken
  wide addi s5, s5, 1
  j second_tail
  .balign 16
second_taken:
  wide addi s6, s6, 3
  wide xor s7, s7, s6
second_tail:
  addi s2, s2, 1
  blt s2, s8, second_head
  j done
