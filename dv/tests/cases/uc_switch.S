  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .macro compressed_eight
  c.addi a1, 1
  c.mv a2, a1
  c.add a2, a1
  c.slli a2, 3
  c.srli a2, 1
  c.andi a2, 31
  c.xor a3, a2
  c.addw a4, a3
  .endm

  .macro wide_four
  wide addi a5, a5, 1
  wide xor a6, a6, a5
  wide add a7, a7, a6
  wide sub t1, t1, a7
  .endm

  .equ ROUNDS, 24
  .equ ITERATIONS, 40
  .equ SET_STRIDE, 0x2000
  .equ CONFLICTS, 12
  .equ BODY_LINE, 0x400           # I-cache set 16
  .equ THIRD_LINE, BODY_LINE + 128

  .text
  .globl main
main:
  mv s11, ra
  li s4, 0

round_loop:
  li s1, ITERATIONS
  j body

loop_done:
  # Every other round evicts the body's third line
  andi t0, s4, 1
  beqz t0, 1f
  la s6, switch_base + SET_STRIDE + THIRD_LINE
  call evict
1:
  addi s4, s4, 1
  li t0, ROUNDS
  blt s4, t0, round_loop

  mv ra, s11
  li a0, 0
  ret

evict:
  mv s7, ra
  li t5, 2
evict_pass:
  mv t6, s6
  li s9, CONFLICTS
1:
  jalr ra, 0(t6)
  li t2, SET_STRIDE
  add t6, t6, t2
  addi s9, s9, -1
  bnez s9, 1b
  addi t5, t5, -1
  bnez t5, evict_pass
  mv ra, s7
  ret

  .section .text.switch, "ax"
  .balign SET_STRIDE
switch_base:
  .org switch_base + BODY_LINE + 52

  # Eight compressed micro-ops from byte 52, so the large build's block from
  # body needs a second micro-op line, keyed in the next I-cache line.
body:
  compressed_eight
  wide_four
  wide_four
  wide_four
  wide addi a5, a5, 3
  wide addi a6, a6, 5
  c.addi t1, 1
  wide xori t2, t2, 0x3c5         # across the second line end
  wide_four
  wide jal zero, page_end

  # An ADDI across the page end, so the block ends on its first parcel
  .org switch_base + 0xfe8
page_end:
  wide_four
  c.addi t2, 1
  wide addi t3, t3, 2
  wide addi t4, t4, 0x321         # across the page end
  wide add s2, s2, t4
  addi s1, s1, -1
  bnez s1, body
  j loop_done

  .irp index, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12
  .org switch_base + \index * SET_STRIDE + THIRD_LINE
  c.addi t3, 1
  ret
  .endr
