  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 24
  .equ ITERATIONS, 64
  .equ SET_STRIDE, 0x2000         # lines this far apart share an I-cache set
  .equ CONFLICTS, 12              # more than the ways of either build
  .equ LOOP_LINE, 0xc00           # I-cache set 48 of the loop's first line

  .text
  .globl main
main:
  mv s11, ra
  li s4, 0

round_loop:
  li s1, ITERATIONS
  j loop

loop_done:
  # Even rounds evict the loop's second line, odd rounds its first
  la s6, evict_base + SET_STRIDE + LOOP_LINE + 64
  andi t0, s4, 1
  beqz t0, 1f
  addi s6, s6, -64
1:
  call evict
  addi s4, s4, 1
  li t0, ROUNDS
  blt s4, t0, round_loop

  mv ra, s11
  li a0, 0
  ret

  # Two passes over the conflicting lines from s6 on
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

  .section .text.evict, "ax"
  .balign SET_STRIDE
evict_base:
  .org evict_base + LOOP_LINE + 54

  # Runs from byte 54 of one line into the next, with an ADDI across the end
loop:
  wide addi a1, a1, 1
  wide xor a2, a2, a1
  wide add a3, a3, a2
  c.addi a4, 1
  wide sub a5, a5, a3
  wide or a6, a6, a5
  wide and a7, a7, a6
  wide addi a1, a1, 7
  addi s1, s1, -1
  bnez s1, loop
  j loop_done

  .irp index, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12
  .org evict_base + \index * SET_STRIDE + LOOP_LINE
  c.addi t3, 1
  ret
  .org evict_base + \index * SET_STRIDE + LOOP_LINE + 64
  c.addi t3, 1
  ret
  .endr
