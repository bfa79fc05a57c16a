  .section .text.init, "ax"
  .globl _start
_start:
  la sp, __stack_top
  call main

  .globl exit
exit:
  li a7, 93
  ecall
1:
  j 1b

  .section .bss
  .balign 16
  .space 0x10000
  .globl __stack_top
__stack_top:
