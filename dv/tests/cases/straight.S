  .macro mixed_block r1, r2, r3, f1, f2, f3
  addi \r1, \r1, 17
  slti \r2, \r1, -5
  sltiu \r3, \r2, 9
  xori \r1, \r3, 0x5a5
  ori \r2, \r1, -1
  andi \r3, \r2, 0x7f
  slli \r1, \r3, 33
  srli \r2, \r1, 7
  srai \r3, \r2, 63
  add \r1, \r2, \r3
  sub \r2, \r1, \r3
  sll \r3, \r1, \r2
  slt \r1, \r2, \r3
  sltu \r2, \r3, \r1
  xor \r3, \r1, \r2
  srl \r1, \r3, \r2
  sra \r2, \r1, \r3
  or \r3, \r2, \r1
  and \r1, \r3, \r2
  addiw \r2, \r1, -100
  slliw \r3, \r2, 31
  srliw \r1, \r3, 3
  sraiw \r2, \r1, 1
  addw \r3, \r1, \r2
  subw \r1, \r3, \r2
  sllw \r2, \r1, \r3
  srlw \r3, \r2, \r1
  sraw \r1, \r3, \r2
  lui \r2, 0xfffff
  auipc \r3, 0x12
  mul \r1, \r2, \r3
  mulh \r2, \r1, \r3
  mulhsu \r3, \r1, \r2
  mulhu \r1, \r2, \r3
  div \r2, \r1, \r3
  divu \r3, \r1, \r2
  rem \r1, \r2, \r3
  remu \r2, \r3, \r1
  mulw \r3, \r1, \r2
  divw \r1, \r2, \r3
  divuw \r2, \r3, \r1
  remw \r3, \r1, \r2
  remuw \r1, \r2, \r3
  lb \r1, 3(s0)
  lh \r2, 6(s0)
  lw \r3, 12(s0)
  ld \r1, 16(s0)
  lbu \r2, 25(s0)
  lhu \r3, 30(s0)
  lwu \r1, 36(s0)
  sb \r1, 40(s0)
  sh \r2, 42(s0)
  sw \r3, 44(s0)
  sd \r1, 48(s0)
  lr.w \r2, (s1)
  sc.w \r3, \r2, (s1)
  lr.d.aq \r1, (s2)
  sc.d.rl \r3, \r1, (s2)
  amoswap.w \r1, \r2, (s1)
  amoadd.w.aq \r2, \r3, (s1)
  amoxor.w.rl \r3, \r1, (s1)
  amoand.w.aqrl \r1, \r2, (s1)
  amoor.w \r2, \r3, (s1)
  amomin.w \r3, \r1, (s1)
  amomax.w \r1, \r2, (s1)
  amominu.w \r2, \r3, (s1)
  amomaxu.w \r3, \r1, (s1)
  amoswap.d \r1, \r2, (s2)
  amoadd.d \r2, \r3, (s2)
  amoxor.d \r3, \r1, (s2)
  amoand.d \r1, \r2, (s2)
  amoor.d \r2, \r3, (s2)
  amomin.d \r3, \r1, (s2)
  amomax.d \r1, \r2, (s2)
  amominu.d \r2, \r3, (s2)
  amomaxu.d \r3, \r1, (s2)
  csrrw \r1, fcsr, zero
  csrrs \r2, fflags, zero
  csrrc \r3, frm, zero
  csrrwi \r1, fcsr, 0
  csrrsi \r2, fflags, 0
  csrrci \r3, frm, 7
  fence rw, rw
  fence iorw, ow
  fcvt.d.l \f1, \r1
  fcvt.s.w \f2, \r2, rtz
  fcvt.s.wu \f3, \r3
  fcvt.s.l \f1, \r1, rdn
  fcvt.s.lu \f2, \r2
  fcvt.d.w \f3, \r3
  fcvt.d.wu \f1, \r1
  fcvt.d.lu \f2, \r2, rmm
  flw \f1, 64(s0)
  fld \f2, 72(s0)
  fsw \f1, 80(s0)
  fsd \f2, 88(s0)
  fmadd.s \f3, \f1, \f2, \f3
  fmsub.s \f1, \f2, \f3, \f1, rne
  fnmsub.s \f2, \f3, \f1, \f2, rup
  fnmadd.s \f3, \f1, \f2, \f3
  fmadd.d \f1, \f2, \f3, \f1
  fmsub.d \f2, \f3, \f1, \f2
  fnmsub.d \f3, \f1, \f2, \f3, rtz
  fnmadd.d \f1, \f2, \f3, \f1
  fadd.s \f2, \f1, \f3
  fsub.s \f3, \f2, \f1, rdn
  fmul.s \f1, \f3, \f2
  fdiv.s \f2, \f1, \f3
  fsqrt.s \f3, \f2
  fsgnj.s \f1, \f2, \f3
  fsgnjn.s \f2, \f3, \f1
  fsgnjx.s \f3, \f1, \f2
  fmin.s \f1, \f2, \f3
  fmax.s \f2, \f3, \f1
  fadd.d \f3, \f2, \f1
  fsub.d \f1, \f3, \f2
  fmul.d \f2, \f1, \f3, rmm
  fdiv.d \f3, \f2, \f1
  fsqrt.d \f1, \f3
  fsgnj.d \f2, \f1, \f3
  fsgnjn.d \f3, \f2, \f1
  fsgnjx.d \f1, \f3, \f2
  fmin.d \f2, \f1, \f3
  fmax.d \f3, \f2, \f1
  fcvt.s.d \f1, \f2
  fcvt.d.s \f2, \f3
  fcvt.w.s \r1, \f1, rtz
  fcvt.wu.s \r2, \f2
  fcvt.l.s \r3, \f3
  fcvt.lu.s \r1, \f1
  fcvt.w.d \r2, \f2
  fcvt.wu.d \r3, \f3, rup
  fcvt.l.d \r1, \f1
  fcvt.lu.d \r2, \f2
  fmv.x.w \r3, \f3
  fmv.x.d \r1, \f1
  fmv.w.x \f2, \r2
  fmv.d.x \f3, \r3
  feq.s \r1, \f1, \f2
  flt.s \r2, \f2, \f3
  fle.s \r3, \f3, \f1
  feq.d \r1, \f1, \f2
  flt.d \r2, \f2, \f3
  fle.d \r3, \f3, \f1
  fclass.s \r1, \f1
  fclass.d \r2, \f2
  fmv.d.x \f1, zero
  fmv.d.x \f2, zero
  fmv.d.x \f3, zero
  .endm

  .macro compressed_block
  c.li a2, 5
  c.addi a2, -3
  c.addiw a3, 7
  c.lui a4, 0x1f
  c.mv a5, a2
  c.add a5, a3
  c.slli a5, 2
  c.srli a5, 1
  c.srai a4, 3
  c.andi a4, -9
  c.sub a2, a3
  c.xor a3, a4
  c.or a4, a5
  c.and a5, a2
  c.subw a2, a3
  c.addw a3, a4
  c.lw a2, 12(s0)
  c.ld a3, 16(s0)
  c.sw a2, 40(s0)
  c.sd a3, 48(s0)
  c.fld fa0, 72(s0)
  c.fsd fa0, 88(s0)
  c.addi16sp sp, -64
  c.addi4spn a4, sp, 32
  c.swsp a2, 4(sp)
  c.sdsp a3, 8(sp)
  c.fsdsp fa1, 16(sp)
  c.lwsp a5, 4(sp)
  c.ldsp a4, 8(sp)
  c.fldsp fa1, 16(sp)
  c.addi16sp sp, 64
  c.nop
  .endm

  .text
  .globl main
main:
  la s0, scratch
  la s1, word_cell
  la s2, double_cell
  fmv.d.x fs0, zero
  fmv.d.x fs1, zero
  fmv.d.x fs2, zero

  .rept 3
  mixed_block t0, t1, t2, ft0, ft1, ft2
  compressed_block
  mixed_block a1, a6, a7, fa5, fa6, fa7
  compressed_block
  mixed_block s3, s4, s5, fs3, fs4, fs5
  compressed_block
  mixed_block t3, t4, t5, ft8, ft9, ft10
  compressed_block
  .endr

  fence.i
  li a0, 0
  ret

  .data
  .balign 64
scratch:
  .dword 0x0123456789abcdef, 0x0fedcba987654321, 0x1111222233334444, 0x5555666677778888
  .dword 0x99990000aaaabbbb, 0xccccddddeeeeffff, 0x3ff0000000000000, 0x4000000000000000
  .dword 0x3f8000003f800000, 0x3ff8000000000000, 0, 0, 0, 0, 0, 0
word_cell:
  .word 3, 0
double_cell:
  .dword 5
