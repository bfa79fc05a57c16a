  .option norelax

  .equ ROUNDS, 400
  .equ TARGETS, 16

  # A chain of segments, each a long block and then three blocks of one
  # C.J, so that decode falls behind fetch in the long block and then takes
  # two short blocks a group. Every round runs the chain, empties both
  # caches with a FENCE.I while the predictors keep the chain, runs it once
  # more so that its lines are built in that pass alone, and then calls one
  # of the short blocks at random through a table, so the indirect call
  # mispredicts and redirects to it.
  .macro segment n, next
  .balign 64
long\n:
  .rept 11
  c.addi x6, 1
  .endr
  c.j short\n\()_0
  .balign 16
short\n\()_0:
  c.j short\n\()_1
  .balign 16
short\n\()_1:
  c.j short\n\()_2
  .balign 16
short\n\()_2:
  c.j \next
  .endm

  .section .rodata
  .balign 8
table:
  .irp n, 0,1,2,3
  .dword short\n\()_0, short\n\()_1, short\n\()_2, long\n
  .endr

  .text
  .balign 64
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  li s2, 0x2545f491
  li s3, TARGETS
  la s4, table
round:
  slli t0, s2, 13
  xor s2, s2, t0
  srli t0, s2, 7
  xor s2, s2, t0
  slli t0, s2, 17
  xor s2, s2, t0
  jal ra, long0
  fence.i
  jal ra, long0
  remu t1, s2, s3
  slli t1, t1, 3
  add t1, t1, s4
  ld t1, 0(t1)
  jalr ra, 0(t1)
  addi s0, s0, -1
  bnez s0, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .balign 64
  .skip 0x400
  segment 0, long1
  segment 1, long2
  segment 2, long3
  segment 3, chain_end
  .balign 64
chain_end:
  c.jr ra
