#!/usr/bin/env python3
"""Writes the loop kernel with a taken branch every eight instructions, with
every block of the loop placed at one byte offset of its 64-byte line.

Usage: kernel8_at.py --list | kernel8_at.py NAME OUTPUT.S
"""

import sys

OFFSETS = (0, 2, 16, 32, 48, 62)
BLOCKS = 8
ITERATIONS = 1000
ALU = [
    "add a1, a2, a3",
    "xor a2, a1, a3",
    "sub a3, a2, a1",
    "or a1, a3, a2",
    "and a2, a1, a3",
    "sltu a3, a2, a1",
]


def padding(size):
    """Executed never, but decoded on fall-through fetches, so real nops."""
    lines = ["  nop"] * (size // 4)
    if size % 4:
        lines = ["  .option rvc", "  c.nop", "  .option norvc"] + lines
    return lines


def program(offset):
    lines = [
        f"  # {BLOCKS} blocks of 8 instructions at offset {offset} of their lines",
        "  .option norelax",
        "  .option norvc",
        "  .text",
        "  .globl main",
        "main:",
        "  li s11, 1",
        f"  li s10, {ITERATIONS}",
        "  li a1, 1",
        "  li a2, 2",
        "  li a3, 3",
        "  li a4, 0",
        "  j block0",
    ]
    for block in range(BLOCKS):
        lines += ["  .balign 64"] + padding(offset) + [f"block{block}:"]
        lines += ["  " + op for op in ALU]
        if block + 1 < BLOCKS:
            lines += ["  addi a4, a4, 1", f"  bne s11, zero, block{block + 1}"]
        else:
            lines += ["  addi s10, s10, -1", "  bne s10, zero, block0"]
    lines += ["  li a0, 0", "  ret"]
    return "\n".join(lines) + "\n"


def names():
    return {f"kernel8_at{offset}": offset for offset in OFFSETS}


def main():
    if len(sys.argv) == 2 and sys.argv[1] == "--list":
        print("\n".join(names()))
        return 0
    if len(sys.argv) != 3 or sys.argv[1] not in names():
        sys.exit(__doc__)
    with open(sys.argv[2], "w") as out:
        out.write(program(names()[sys.argv[1]]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
