  .option norelax

  # Groups of compressed arithmetic, then compressed hints (c.addi sp, 0,
  # bytes 0x01) up to byte offset \offset from split_base. Branches make the
  # location counter unknown to the assembler, so counts are given.
  .macro fill_to offset, groups=0
  .rept \groups
  c.addi a2, 1
  c.mv a3, a2
  c.add a3, a2
  c.slli a3, 3
  c.srli a3, 1
  c.andi a3, 31
  c.xor a4, a3
  c.addw a5, a4
  .endr
  .org split_base + (\offset), 0x01
  .endm

  # A full-size encoding even where a compressed one exists.
  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .section .text.split, "ax"
  .balign 4096
split_base:
  .globl main
main:
  c.li a0, 3
  c.li a2, 0
  c.li a3, 0
  c.li a4, 0
  c.li a5, 0
  c.mv s2, ra
loop_top:
  fill_to 0x00e
  wide addi a2, a2, 0x123         # crosses a 16-byte window end
  fill_to 0x01e, 0
  wide addi a3, a3, -0x77         # crosses a 32-byte window end
  fill_to 0x03e, 1
  wide xori a4, a4, 0x3c5         # crosses a line end
  fill_to 0x05e
  wide jal zero, target_a         # taken jump across a window end
  fill_to 0x0be
target_a:
  wide addi a5, a5, 5             # target with its second half in the next line
  fill_to 0x0fe, 3
  wide bne a0, zero, target_b     # taken branch across a line end
  fill_to 0x11c, 0
target_b:
  c.nop
  c.j target_c               # compressed transfer in a window's last parcel
  fill_to 0x13e
target_c:
  wide beq a0, zero, target_a     # not-taken branch across a window end
  fill_to 0x15e, 1
  wide jal ra, split_function     # call across a window end
  fill_to 0x17e
  c.beqz a0, target_a        # not-taken compressed branch
  c.addi a2, 1
  fill_to 0xffe, 200
  wide addi a2, a2, 0x321         # crosses the page end
  fill_to 0x1022, 1
  addi a0, a0, -1
  beq a0, zero, finished
  fill_to 0x103e
  wide jal zero, loop_top         # backward jump across a line end
  fill_to 0x1100
finished:
  c.li a0, 0
  c.jr s2

  fill_to 0x1ffe, 20
split_function:
  wide addi a4, a4, 9             # entry across a page end
  c.addi a3, -1
  fill_to 0x201e, 1
  c.jr ra                    # return in a window's last parcel
  fill_to 0x2040
