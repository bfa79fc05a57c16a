  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 250

  # A loop of eight ALU instructions and two compare-and-branch pairs. The
  # first branch goes either way at random and skips one instruction when
  # taken, so its mispredicts redirect to the second pair's compare. The
  # closing branch is taken seven times in eight, and every round leaves
  # through a FENCE.I, which empties both caches while the predictors keep
  # the loop.
  .macro loop_body
  wide addi a4, a4, 1
  wide andi a4, a4, 7
  wide andi t0, s0, 1
  wide sub t0, zero, t0
  wide and t0, t0, s9
  wide srli s0, s0, 1
  wide xor s0, s0, t0
  wide andi s6, s0, 1
  .endm

  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, 0xace1
  li s8, ROUNDS
  li s9, 0xb400
  li a4, 0
  j loop

  .balign 4096
  .skip 0xe24
loop:
  loop_body
  wide slti a5, s6, 1
  wide beq zero, a5, 1f
  wide addi s7, s7, 3
1:
  wide slti t5, a4, 7
  wide bne zero, t5, loop
  wide jal x0, round_end

  .balign 4096
round_end:
  addi s8, s8, -1
  beqz s8, done
  fence.i
  wide jal x0, loop
done:
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret
