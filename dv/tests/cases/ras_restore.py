#!/usr/bin/env python3
"""Writes a recursion whose bottom branch the predictors miss, so that a wrong
path keeps calling past the real top before the branch resolves.

main calls f, which calls itself until main's frame and the f frames number
DEPTH, where a BGE skips the call. On the way back each frame takes a BNE on a
xorshift generator two times in five, into a call of g, which calls h with
JAL t0. The _lap programs first call a leaf until the call that will be the
restored top falls at the pass counter's slot, so that it takes every slot in
turn, the lap boundary among them.

Usage: ras_restore.py --list | ras_restore.py NAME OUTPUT.S
"""

import sys

PASSES = 300
# main's frame and the f frames at the bottom, and the return-stack slots
BUILDS = {"12": (12, 32), "6": (6, 16)}
# The section starts at 0x80000040, after the start-up code.
SECTION_AT = 0x40
F_AT = 0x1000
G_AT = 0x2000
H_AT = 0x3000
LEAF_AT = 0x3800


def names():
    programs = {}
    for suffix, (depth, slots) in BUILDS.items():
        programs[f"ras_restore{suffix}"] = (depth, slots, False)
        programs[f"ras_restore{suffix}_lap"] = (depth, slots, True)
    return programs


def wide(instruction):
    return ["  .option push", "  .option norvc", f"  {instruction}", "  .option pop"]


def program(depth, slots, lap):
    calls = depth - 1
    lines = [
        f"  # recursion to {depth} frames, the bottom branch predicted past it"
        f"{', the restored top stepped over ' + str(slots) + ' slots' if lap else ''}",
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
        "  li a4, 5",
        # pushes so far, counting the start-up code's call of main
        "  li s1, 1",
        "1:",
    ]
    if lap:
        # The restored top is the last call into f, pushed as number
        # s1 + DEPTH - 2 counting from the start-up code's call.
        lines += [
            "2:",
            f"  addi t1, s1, {depth - 2}",
            "  sub t1, t1, s0",
            f"  andi t1, t1, {slots - 1}",
            "  beqz t1, 3f",
            *wide("jal ra, leaf"),
            "  addi s1, s1, 1",
            "  j 2b",
            "3:",
        ]
    lines += [
        f"  li a0, -{calls}",
        *wide("jal ra, f"),
        "  nop",
        f"  addi s1, s1, {calls}",
        "  addi s0, s0, -1",
        "  bnez s0, 1b",
        "  li a0, 0",
        "  ld ra, 8(sp)",
        "  addi sp, sp, 16",
        "  ret",
        "",
        # RECURSION
        # The BGE is taken at the bottom and jumps to the return point of the
        # call it skips.
        f"  .org main + {F_AT - SECTION_AT:#x}",
        "f:",
        "  addi sp, sp, -16",
        "  sd ra, 8(sp)",
        "  addi a0, a0, 1",
        *wide("bge a0, zero, 1f"),
        *wide("jal ra, f"),
        "1:",
        "  mv a3, a2",
        "  slli a3, a3, 13",
        "  xor a2, a2, a3",
        "  mv a3, a2",
        "  srli a3, a3, 7",
        "  xor a2, a2, a3",
        "  mv a3, a2",
        "  slli a3, a3, 17",
        "  xor a2, a2, a3",
        "  remu a3, a2, a4",
        "  sltiu a1, a3, 2",
        *wide("bne a1, zero, 2f"),
        "  j 3f",
        "2:",
        "  addi s1, s1, 2",
        *wide("jal ra, g"),
        # Both ways reach the return at a block start, so no block that
        # ends at the BNE holds it.
        "3:",
        "  ld ra, 8(sp)",
        "  addi sp, sp, 16",
        "  ret",
        "",
        f"  .org main + {G_AT - SECTION_AT:#x}",
        "g:",
        "  nop",
        *wide("jal t0, h"),
        "  ret",
        "",
        f"  .org main + {H_AT - SECTION_AT:#x}",
        "h:",
        "  nop",
        "  jr t0",
        "",
        f"  .org main + {LEAF_AT - SECTION_AT:#x}",
        "leaf:",
        "  ret",
    ]
    return "\n".join(lines) + "\n"


def main():
    if len(sys.argv) == 2 and sys.argv[1] == "--list":
        print("\n".join(names()))
        return 0
    if len(sys.argv) != 3 or sys.argv[1] not in names():
        sys.exit(__doc__)
    with open(sys.argv[2], "w") as out:
        out.write(program(*names()[sys.argv[1]]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
