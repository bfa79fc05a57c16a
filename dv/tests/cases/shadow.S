  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  li s0, 4
1:
  li a0, 0
  call outer
  li a0, 1
  call outer
  li a0, 2
  call outer
  li a0, 20
  call outer_far
  call jump_once
  addi s0, s0, -1
  bnez s0, 1b
  li a0, 0
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret

# UNWIND WITHIN THE SCANNED ENTRIES
# The skip lands right after the call of m1, and a call follows at once,
# before the skipping return can commit.
outer:
  addi sp, sp, -16
  sd ra, 8(sp)
  call m1
  call leaf
  call leaf
  call leaf
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

# UNWIND PAST THE SCANNED ENTRIES
# outer_far returns at once, so the next return finds its target deep in
# the stack.
outer_far:
  addi sp, sp, -16
  sd ra, 8(sp)
  call m1
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

# m1 records its frame; chain(a0) nests a0 more frames and then returns
# straight to the caller of m1.
m1:
  addi sp, sp, -16
  sd ra, 8(sp)
  la t0, unwind_sp
  sd sp, 0(t0)
  call chain
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

chain:
  beqz a0, skip
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  call chain
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

skip:
  la t0, unwind_sp
  ld sp, 0(t0)
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

leaf:
  addi a1, a1, 1
  ret

# LONGJMP ACROSS 21 FRAMES
jump_once:
  addi sp, sp, -16
  sd ra, 8(sp)
  la a0, jump_buffer
  call save_context
  bnez a0, 2f
  li a0, 20
  call dive
2:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

save_context:
  sd ra, 0(a0)
  sd sp, 8(a0)
  sd s0, 16(a0)
  li a0, 0
  ret

# The return lands after the call of save_context, whose entry was popped.
restore_context:
  ld ra, 0(a0)
  ld sp, 8(a0)
  ld s0, 16(a0)
  li a0, 1
  ret

dive:
  addi sp, sp, -16
  sd ra, 8(sp)
  beqz a0, 3f
  addi a0, a0, -1
  call dive
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
3:
  la a0, jump_buffer
  call restore_context
  j 3b

  .bss
  .balign 8
unwind_sp:
  .space 8
jump_buffer:
  .space 24
