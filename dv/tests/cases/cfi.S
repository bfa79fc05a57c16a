  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 20
  li s2, 0

round:
  wide jal ra, leaf_ra           # call through x1
  jal t0, leaf_t0                # call through x5
  la t1, leaf_ra
  wide jalr ra, 0(t1)            # indirect call
  c.jalr t1                      # compressed indirect call
  la t2, leaf_t0
  jalr t0, t2, 0                 # indirect call through x5
  jal ra, swap_caller            # co-routine swap inside
  jal a5, skip_link              # jump with a non-link destination
  j after_table

  .balign 8
jump_table:
  .dword case_zero, case_one, case_two, case_three

after_table:
  andi t3, s1, 3
  slli t3, t3, 3
  la t4, jump_table
  add t4, t4, t3
  ld t4, 0(t4)
  jr t4                          # compressed table jump
case_zero:
  addi s2, s2, 1
  j cases_done
case_one:
  addi s2, s2, 2
  la t5, cases_done
  wide jalr zero, 0(t5)          # full-size table jump
case_two:
  addi s2, s2, 3
  la t6, cases_done
  jalr x0, t6, 0
case_three:
  addi s2, s2, 4
cases_done:
  addi s1, s1, -1
  bnez s1, round

  jal ra, ra_to_ra               # JALR x1, x1: a call, not a co-routine
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

leaf_ra:
  addi s2, s2, 1
  ret                            # c.jr ra

leaf_t0:
  addi s2, s2, 2
  jalr zero, t0, 0               # return through x5

swap_caller:
  mv s3, ra
  jal t0, swap_callee            # enter with the link in x5
  addi s2, s2, 9
  jalr t0, ra, 0                 # co-routine: reads x1, links x5
  mv ra, s3
  wide jalr zero, 0(ra)          # full-size return

swap_callee:
  addi s2, s2, 3
  jalr ra, t0, 0                 # co-routine: reads x5, links x1
  addi s2, s2, 5
  jr t0                          # return through x5

skip_link:
  addi s2, s2, 7
  jalr zero, a5, 0               # indirect jump through a5

ra_to_ra:
  mv s4, ra
  la ra, ra_target
  jalr ra, ra, 0
  mv ra, s4
  ret
ra_target:
  ret
