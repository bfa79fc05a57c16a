#!/usr/bin/env python3
"""Usage: page_split.py --list | page_split.py NAME OUTPUT.S"""

import sys

PAGE = 0x3000  # offset of the page end in the image
SECTION = 0x40  # where the text section starts in the image
# bytes from the loop start to the page end, by layout
LOOP_BYTES = {"": 0x100, "16": 0x5A}

HEAD = """\
  .option norelax

  .macro wide insn:vararg
  .option push
  .option norvc
  \\insn
  .option pop
  .endm

  .text
  .balign 64
  .globl main
"""

TAIL = """\
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret
"""

XORSHIFT = [
    "  slli t0, a4, 13",
    "  xor a4, a4, t0",
    "  srli t0, a4, 7",
    "  xor a4, a4, t0",
    "  slli t0, a4, 17",
    "  xor a4, a4, t0",
]


def org(offset):
    return f"  .org 0x{offset - SECTION:x}"


def short_addis(loop_bytes):
    return ["  .rept %d" % ((loop_bytes - 2) // 2), "  c.addi x6, 1", "  .endr"]


def jal_program(loop_bytes):
    """A JAL at the last parcel of the page. Every round enters the loop 2
    bytes further in, so the block that holds the JAL starts at an address
    the predictors have not seen and its first pass is redirected by
    predecode."""
    rounds, passes = 16, 6
    lines = [
        "main:",
        "  addi sp, sp, -16",
        "  sd ra, 8(sp)",
        f"  li s0, {rounds}",
        f"  li s1, {passes}",
        "  la s3, loop",
        "",
        "round:",
        "  li s2, 0",
        "  jalr x0, 0(s3)",
        "",
        "  # short ADDIs up to a JAL across the page end",
        org(PAGE - loop_bytes),
        "loop:",
        *short_addis(loop_bytes),
        "  wide jal x0, far",
        "  .rept 8",
        "  wide addi x7, x7, 3",
        "  .endr",
        "",
        org(PAGE + 0x300),
        "far:",
        "  wide addi x28, x28, 1",
        "  addi s2, s2, 1",
        "  beq s2, s1, next_round",
        "  jalr x0, 0(s3)",
        "next_round:",
        "  addi s3, s3, 2",
        "  addi s0, s0, -1",
        "  bnez s0, round",
        TAIL,
    ]
    return "\n".join(lines)


def branch_program(loop_bytes):
    """A BNE at the last parcel of the page, taken on about half of the
    passes. Every round traps into the loop from the ECALL before it."""
    rounds, passes = 12, 16
    lines = [
        "main:",
        "  addi sp, sp, -16",
        "  sd ra, 8(sp)",
        f"  li s0, {rounds}",
        f"  li s1, {passes}",
        "  li a7, 172",
        "  li a4, 0x2545f491",
        "  li a5, 0",
        "  j enter_loop",
        "",
        org(PAGE - loop_bytes - 8),
        "enter_loop:",
        "  wide li s2, 0",
        "  wide ecall",
        "",
        "  # short ADDIs up to a BNE across the page end",
        "loop:",
        *short_addis(loop_bytes),
        "  wide bne a5, x0, far",
        "  .rept 6",
        "  wide addi x7, x7, 3",
        "  .endr",
        "  wide jal x0, next",
        "",
        org(PAGE + 0x300),
        "far:",
        "  wide addi x28, x28, 1",
        "next:",
        *XORSHIFT,
        "  andi a5, a4, 1",
        "  addi s2, s2, 1",
        "  bne s2, s1, loop",
        "  addi s0, s0, -1",
        "  bnez s0, enter_loop",
        TAIL,
    ]
    return "\n".join(lines)


def names():
    programs = {}
    for suffix, loop_bytes in LOOP_BYTES.items():
        programs[f"page_split_jal{suffix}"] = (jal_program, loop_bytes)
        programs[f"page_split_branch{suffix}"] = (branch_program, loop_bytes)
    return programs


def main():
    programs = names()
    if sys.argv[1:] == ["--list"]:
        print("\n".join(programs))
        return
    if len(sys.argv) != 3 or sys.argv[1] not in programs:
        sys.exit(__doc__)
    write, loop_bytes = programs[sys.argv[1]]
    with open(sys.argv[2], "w") as out:
        out.write(HEAD + write(loop_bytes) + "\n")
    print(f"{sys.argv[1]}: loop at 0x{0x80000000 + PAGE - loop_bytes:x}")


if __name__ == "__main__":
    main()
