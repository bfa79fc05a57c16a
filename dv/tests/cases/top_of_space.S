  .option norelax
  .option norvc

  # The testbench shifts this program so that the page of ADDIs ends at the
  # top of the address space; the page after it holds other code.
  .text
  .balign 64
  .globl main
main:
  j addi_page

  .org 0x1000 - 0x40
addi_page:
  .rept 1024
  addi t0, t0, 1
  .endr

other_code:
  li a0, 0
  j exit
