#!/usr/bin/env python3
"""Writes a loop that ends in a call split across a page end, behind a BNE
taken at random.

The loop draws a bit from a xorshift generator. With the bit clear, a BEQ
skips three C.NOPs to the BNE, which falls through to an ADDI and a JAL ra
whose second parcel is the first of the next page. With the bit set, the BEQ
falls through and the BNE closes the loop, so the ADDI and the JAL are
fetched on its wrong path when it is predicted not taken. The page end is
the number in the program's name.

Usage: page_end_jal.py --list | page_end_jal.py NAME OUTPUT.S
"""

import re
import sys

PASSES = 3000
PAGE_ENDS = (0x80016000, 0x8009e000)
NAME = re.compile(r"^page_end_jal_([0-9a-f]{8})$")
# The section starts at 0x80000040, after the start-up code.
BASE = 0x80000040
CALLEE = 0x80001000
LOOP_BACK = 0x30


def names():
    return [f"page_end_jal_{end:x}" for end in PAGE_ENDS]


def wide(instruction):
    return ["  .option push", "  .option norvc", f"  {instruction}", "  .option pop"]


def org(address):
    return [f"  .org {address - BASE:#x}"]


def program(end):
    return "\n".join([
        f"  # a call split across the page end at {end:#x}, after a random BNE",
        "  .option norelax",
        "  .option rvc",
        "  .text",
        "  .balign 64",
        "  .globl main",
        "main:",
        "  addi sp, sp, -16",
        "  sd ra, 8(sp)",
        f"  li s0, {PASSES}",
        "  li a2, 0x2545f4914f6cdd1d",
        "  li t1, 0",
        "  j loop",
        "",
        *org(CALLEE),
        "callee:",
        "  c.nop",
        "  c.jr ra",
        "",
        *org(end - LOOP_BACK - 0x10),
        "done:",
        "  ld ra, 8(sp)",
        "  addi sp, sp, 16",
        "  li a0, 0",
        "  ret",
        *org(end - LOOP_BACK),
        "loop:",
        "  slli a4, a2, 13",
        "  c.xor a2, a4",
        "  srli a4, a2, 7",
        "  c.xor a2, a4",
        "  slli a4, a2, 17",
        "  c.xor a2, a4",
        *wide("andi t0, a2, 1"),
        "  c.addi s0, -1",
        "  c.beqz s0, done",
        "  c.nop",
        *org(end - 0x14),
        *wide("beq t0, zero, 1f"),
        "  c.nop",
        "  c.nop",
        "  c.nop",
        "1:",
        *wide("bne t0, zero, loop"),
        *wide("addi t1, t1, 0x53"),
        *wide("jal ra, callee"),
        "  c.j loop",
    ]) + "\n"


def main():
    if len(sys.argv) == 2 and sys.argv[1] == "--list":
        print("\n".join(names()))
        return 0
    match = NAME.match(sys.argv[1]) if len(sys.argv) == 3 else None
    if not match or sys.argv[1] not in names():
        sys.exit(__doc__)
    with open(sys.argv[2], "w") as out:
        out.write(program(int(match.group(1), 16)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
