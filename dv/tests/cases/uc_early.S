  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  # Each site starts a line with a transfer that the BTB has not seen. The
  # branch after it goes back to the site once, before the site's block can
  # have trained the BTB, so the redirect finds the site's micro-op line built
  # and its transfer unpredicted.
  .macro jump_site n, next
  .balign 64
site_\n:
  wide jal zero, back_\n
  .balign 32
back_\n:
  addi t1, t1, -1
  bnez t1, site_\n
  li t1, 2
  j \next
  .endm

  .macro short_site n, next
  .balign 64
site_\n:
  c.j back_\n
  .balign 32
back_\n:
  addi t1, t1, -1
  bnez t1, site_\n
  li t1, 2
  j \next
  .endm

  .macro call_site n, next
  .balign 64
site_\n:
  wide jal ra, leaf
  addi t1, t1, -1
  bnez t1, site_\n
  li t1, 2
  j \next
  .endm

  .equ WARMUP, 32

  .text
  .globl main
main:
  # The leaf's return is trained before the first call site, so a later
  # return is predicted only if the call pushed the return stack.
  li s1, WARMUP
1:
  call leaf
  addi s1, s1, -1
  bnez s1, 1b
  li t1, 2
  j site_0

leaf:
  addi a0, a0, 1
  ret

  jump_site 0, site_1
  jump_site 1, site_2
  jump_site 2, site_3
  jump_site 3, site_4
  jump_site 4, site_5
  jump_site 5, site_6
  jump_site 6, site_7
  jump_site 7, site_8
  short_site 8, site_9
  short_site 9, site_10
  short_site 10, site_11
  short_site 11, site_12
  short_site 12, site_13
  short_site 13, site_14
  short_site 14, site_15
  short_site 15, site_16
  call_site 16, site_17
  call_site 17, site_18
  call_site 18, site_19
  call_site 19, site_20
  call_site 20, site_21
  call_site 21, site_22
  call_site 22, site_23
  call_site 23, finish

  # main never returns, so the only returns are the leaf's
finish:
  li a0, 0
  j exit
