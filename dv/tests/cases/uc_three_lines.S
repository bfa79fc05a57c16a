  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .equ ROUNDS, 300

  # The section starts at 0x80000040, after the start-up code, so each .org
  # below places code at 0x80000040 plus its offset.
  #
  # Each round empties both caches with a FENCE.I and jumps to a block of ten
  # instructions at 0x80000FAA, which falls through to a C.NOP and a JALR at
  # 0x80000FCA. Decode takes the block's last four instructions and the two
  # of the next block in one group, which closes three lines: the full line
  # from 0x80000FAA, the two-instruction line at 0x80000FC4 and the line at
  # 0x80000FCA. A BNEZ taken at random then goes to 0x80000FCA, so its
  # mispredicts redirect to a line that the pass built.
  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  li s2, 0x2545f491
  addi x9, sp, -256
  fcvt.d.l f8, s2

round:
  fence.i
  slli t0, s2, 13
  xor s2, s2, t0
  srli t0, s2, 7
  xor s2, s2, t0
  slli t0, s2, 17
  xor s2, s2, t0
  andi s3, s2, 1
  la x12, after
  wide jal x0, long

  .org 0x200 - 0x40
after:
  wide addi x20, x20, 1
  wide addi x21, x21, 2
  la x12, next
  wide bnez s3, target
next:
  addi s0, s0, -1
  bnez s0, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # ten instructions from 0x80000FAA, eight in the first line
  .org 0xfaa - 0x40
long:
  wide addi x28, x28, 3
  c.addi x6, 1
  wide xori x29, x28, 0x5a
  c.mv x30, x6
  wide add x31, x29, x30
  wide sub x28, x28, x6
  wide lui x15, 0x12345
  c.fsd f8, 0(x9)
  c.sw x10, 8(x9)
  wide lui x13, 0x5a5a5
target:
  c.nop
  wide jalr x0, 0(x12)
