  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .macro idioms
  wide lui a0, 0x12345
  wide addi a0, a0, 0x678
  c.lui a1, 0x1f
  c.addi a1, -1
  lui a2, 0x80000
  addi a2, a2, -2048
1:
  auipc a3, %pcrel_hi(fuse_data)
  addi a3, a3, %pcrel_lo(1b)
1:
  auipc a4, %pcrel_hi(fuse_data)
  ld a4, %pcrel_lo(1b)(a4)
1:
  auipc a5, %pcrel_hi(fuse_data)
  lw a5, %pcrel_lo(1b)(a5)
1:
  auipc t1, %pcrel_hi(fuse_data)
  lbu t1, %pcrel_lo(1b)(t1)
1:
  auipc t2, %pcrel_hi(fuse_data)
  lhu t2, %pcrel_lo(1b)(t2)
1:
  auipc t3, %pcrel_hi(fuse_data)
  lwu t3, %pcrel_lo(1b)(t3)
1:
  auipc t4, %pcrel_hi(fuse_data)
  lb t4, %pcrel_lo(1b)(t4)
1:
  auipc t5, %pcrel_hi(fuse_data)
  lh t5, %pcrel_lo(1b)(t5)
  wide slli a6, a1, 3
  wide add a6, a6, a2
  c.slli a7, 2
  c.add a7, a2
  slli s5, a1, 4
  add s5, a3, s5
  slt s6, a1, a2
  beq s6, zero, 2f
2:
  sltu s6, a1, a2
  bne zero, s6, 2f
2:
  slti a5, a1, 100
  c.beqz a5, 2f
2:
  sltiu a4, a1, 100
  c.bnez a4, 2f
2:
  call fuse_leaf
  .endm

  .macro near_misses
  lui a0, 0x1234
  addi a1, a0, 1                 # different destination
  lui zero, 0x10                 # hint with x0 destination
  addi zero, zero, 1
  auipc a2, 0
  addi a2, a3, 1                 # second source is not the destination
  slli a3, a1, 2
  add a3, a3, a3                 # both sources are the destination
  slt a4, a1, a2
  blt a4, zero, 2f               # not BEQ or BNE
2:
  slt a4, a1, a2
  beq a4, a1, 2f                 # compared with another register
2:
  sltu a5, a1, a2
  addi a5, a5, 1
  wide auipc a6, 0
  wide jalr t0, 8(a6)            # link register differs from the AUIPC
  .endm

  .section .text.fuse, "ax"
  .balign 4096
fuse_base:
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 4
fuse_loop:
  idioms
  near_misses

  # Pairs across a window end, a line end and a page end.
  .org fuse_base + 0x77c, 0x01
  lui s8, 0x5
  addi s8, s8, 5
  .org fuse_base + 0x7be, 0x01
  c.lui s9, 0x6
  c.addi s9, 6
  .org fuse_base + 0xffc, 0x01
  wide slli s10, s1, 2
  wide add s10, s10, s1
  c.addi s1, -1
  beqz s1, fuse_done
  j fuse_loop
fuse_done:
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

fuse_leaf:
1:
  auipc t0, %pcrel_hi(fuse_return)
  jalr t0, %pcrel_lo(1b)(t0)     # fused jump through x5 that links x5
fuse_return:
1:
  auipc a6, %pcrel_hi(fuse_tail)
  jalr a6, %pcrel_lo(1b)(a6)     # fused jump linking a non-link register
fuse_tail:
  ret

  .data
  .balign 8
fuse_data:
  .dword 0x1122334455667788
