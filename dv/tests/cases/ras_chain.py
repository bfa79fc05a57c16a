#!/usr/bin/env python3
"""Writes two call sites that call f in turn, where a branch taken at random
leads into a chain of calls one shorter than the return stack's slots.

f starts with a BNE on a xorshift bit (the restore branch) to a call of g1,
and falls through to a C.JR ra. Each g calls the next, and the last one
holds a BNE that is never taken on the correct path, a C.J round a gap and,
at the C.J's target, a call of a leaf. The test resolves the calls of main
late, the restore branch later than the chain can be fetched, and the last
g's BNE on the wrong path as taken to the leaf's call, so that the block
that calls the leaf is a redirect target and pushes while main's call and
the chain hold every slot. The return at f's fall-through then follows the
restore of the return stack.

Usage: ras_chain.py --list | ras_chain.py NAME OUTPUT.S
"""

import sys

PASSES = 300
# return-stack slots of each build; the chain holds one call fewer
BUILDS = {"ras_chain32": 32, "ras_chain16": 16}
# The section starts at 0x80000040, after the start-up code.
SECTION_AT = 0x40
SITE_A = 0x100
SITE_B = 0x200
LEAF_AT = 0x800
F_AT = 0x1000
F_CALL = 0x40
CHAIN_AT = 0x4000
CHAIN_STRIDE = 0x40
LEAF_CALL = 0x20


def wide(instruction):
    return ["  .option push", "  .option norvc", f"  {instruction}", "  .option pop"]


def org(offset):
    return [f"  .org {offset - SECTION_AT:#x}"]


def site(name, other):
    # the next pass's restore bit and the pass count, after the return
    return [
        *org(SITE_A if name == "a" else SITE_B),
        f"site_{name}:",
        *wide("jal ra, f"),
        "  c.nop",
        "  slli a4, a2, 13",
        "  c.xor a2, a4",
        "  srli a4, a2, 7",
        "  c.xor a2, a4",
        "  slli a4, a2, 17",
        "  c.xor a2, a4",
        "  andi a1, a2, 1",
        "  c.addi s0, -1",
        "  beqz s0, done",
        *wide(f"jal zero, site_{other}"),
    ]


def program(slots):
    last = slots - 1
    lines = [
        f"  # two call sites into f, a chain of {last} functions below it",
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
        "  andi a1, a2, 1",
        "  li a3, 0",
        "  j site_a",
        "done:",
        "  ld ra, 8(sp)",
        "  addi sp, sp, 16",
        "  li a0, 0",
        "  ret",
        *site("a", "b"),
        *site("b", "a"),
        *org(LEAF_AT),
        "leaf:",
        "  c.nop",
        "  c.jr ra",
        *org(F_AT),
        "f:",
        *wide(f"bne a1, zero, f + {F_CALL:#x}"),
        "  c.jr ra",
        *org(F_AT + F_CALL),
        "  c.addi16sp sp, -16",
        "  c.sdsp ra, 8(sp)",
        *wide("jal ra, g1"),
        "  c.ldsp ra, 8(sp)",
        "  c.addi16sp sp, 16",
        "  c.jr ra",
    ]
    for level in range(1, last):
        lines += [
            *org(CHAIN_AT + CHAIN_STRIDE * level),
            f"g{level}:",
            "  c.addi16sp sp, -16",
            "  c.sdsp ra, 8(sp)",
            *wide(f"jal ra, g{level + 1}"),
            "  c.ldsp ra, 8(sp)",
            "  c.addi16sp sp, 16",
            "  c.jr ra",
        ]
    lines += [
        *org(CHAIN_AT + CHAIN_STRIDE * last),
        f"g{last}:",
        "  c.addi16sp sp, -16",
        "  c.sdsp ra, 8(sp)",
        *wide(f"bne a3, zero, g{last} + {LEAF_CALL:#x}"),
        f"  c.j g{last} + {LEAF_CALL:#x}",
        *org(CHAIN_AT + CHAIN_STRIDE * last + LEAF_CALL),
        *wide("jal ra, leaf"),
        "  c.ldsp ra, 8(sp)",
        "  c.addi16sp sp, 16",
        "  c.jr ra",
    ]
    return "\n".join(lines) + "\n"


def main():
    if len(sys.argv) == 2 and sys.argv[1] == "--list":
        print("\n".join(BUILDS))
        return 0
    if len(sys.argv) != 3 or sys.argv[1] not in BUILDS:
        sys.exit(__doc__)
    with open(sys.argv[2], "w") as out:
        out.write(program(BUILDS[sys.argv[1]]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
