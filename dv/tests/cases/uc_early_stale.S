  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  # JAL zero from the site to a label
  .macro jump_word target
  .word ((((\target - site) >> 20) & 1) << 31) | ((((\target - site) >> 1) & 0x3ff) << 21) | ((((\target - site) >> 11) & 1) << 20) | ((((\target - site) >> 12) & 0xff) << 12) | 0x6f
  .endm

  .equ ROUNDS, 12

  .text
  .globl main
main:
  la s1, site
  la s3, jump_words
  li s4, 0

  # Each round points the jump at the site to a target of its own. The BTB
  # still holds the previous round's target when the branch at the new target
  # sends the backend back to the site, whose line was rebuilt after the
  # FENCE.I with the new encoding.
round_loop:
  slli t0, s4, 2
  add t0, s3, t0
  lw t2, 0(t0)
  sw t2, 0(s1)
  fence.i
  li t1, 2
  j site

round_next:
  addi s4, s4, 1
  li t0, ROUNDS
  blt s4, t0, round_loop
  li a0, 0
  j exit

  .balign 64
site:
  wide jal zero, target_0

  # a branch the BTB has not seen, taken on the first pass only
  .macro target n
  .balign 64
target_\n:
  addi t1, t1, -1
  bnez t1, site
  j round_next
  .endm

  target 0
  target 1
  target 2
  target 3
  target 4
  target 5
  target 6
  target 7
  target 8
  target 9
  target 10
  target 11

  .balign 4
jump_words:
  jump_word target_0
  jump_word target_1
  jump_word target_2
  jump_word target_3
  jump_word target_4
  jump_word target_5
  jump_word target_6
  jump_word target_7
  jump_word target_8
  jump_word target_9
  jump_word target_10
  jump_word target_11
