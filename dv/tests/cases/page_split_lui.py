#!/usr/bin/env python3
"""Usage: page_split_lui.py --list | page_split_lui.py NAME OUTPUT.S"""

import sys

BASE = 0x80000000
SECTION = 0x40  # where the text section starts in the image
PAGES = (0x11000, 0x12000, 0x13000)  # page ends P, as offsets in the image
IDLE = 0x800
CHAIN = 0x20020
CHAIN_BLOCKS = 120
CHAIN_STEP = 0x40
ROUNDS = 24
IDLE_TRIPS = 400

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

# ALU instructions and C.NOPs from P - 0x20 up to the LUI at P - 2, in front
# of the point where fetch enters
LEAD = [
    "  wide addi x28, x28, 3",
    "  c.nop",
    "  wide xori x29, x28, 0x5a",
    "  c.addi x6, 1",
    "  wide add x31, x29, x6",
    "  c.nop",
    "  wide sub x28, x28, x6",
    "  c.mv x30, x6",
    "  wide or x29, x29, x31",
    "  c.nop",
]

XORSHIFT = [
    "  slli t0, s2, 13",
    "  xor s2, s2, t0",
    "  srli t0, s2, 7",
    "  xor s2, s2, t0",
    "  slli t0, s2, 17",
    "  xor s2, s2, t0",
]


def org(offset):
    return f"  .org 0x{offset - SECTION:x}"


def address(offset):
    return f"0x{BASE + offset:x}"


def program():
    lines = [
        "main:",
        "  addi sp, sp, -16",
        "  sd ra, 8(sp)",
        f"  li s0, {ROUNDS}",
        "  li s1, 0",
        "  li s2, 0x2545f491",
        "  j idle",
        "",
        "  # The chain ends here. A countdown stands in for an idle loop, so",
        "  # that the visits of the page ends lie far apart.",
        org(IDLE),
        "idle:",
        f"  li a0, {IDLE_TRIPS}",
        "1:",
        "  c.addi a0, -1",
        "  c.bnez a0, 1b",
        "",
        "  # the LUI of the next page end in turn, and the BNE's direction",
        "  bnez s1, 2f",
        "  beqz s0, done",
        "  addi s0, s0, -1",
        "2:",
        *XORSHIFT,
        "  andi x7, s2, 1",
        "  li x14, 0",
        f"  li a1, {address(PAGES[0] - 2)}",
        "  slli a2, s1, 12",
        "  add a1, a1, a2",
        "  addi s1, s1, 1",
        f"  li a2, {len(PAGES)}",
        "  bne s1, a2, 3f",
        "  li s1, 0",
        "3:",
        "  jr a1",
        "done:",
        "  ld ra, 8(sp)",
        "  addi sp, sp, 16",
        "  li a0, 0",
        "  ret",
    ]
    for page in PAGES:
        lines += [
            "",
            f"  # a LUI across the page end at {address(page)}",
            org(page - 0x20),
            *LEAD,
            "  wide lui x15, 0x5a5a5",
            "  wide bne x14, x7, 1f",
            f"  wide jal x0, chain0",
            org(page + 0x40),
            "1:",
            f"  wide jal x0, chain0",
        ]
    lines += ["", "  # blocks of an ALU instruction and a jump to the next"]
    for block in range(CHAIN_BLOCKS):
        following = f"chain{block + 1}" if block + 1 < CHAIN_BLOCKS else "idle"
        lines += [
            org(CHAIN + CHAIN_STEP * block),
            f"chain{block}:",
            "  wide addi x5, x5, 1",
            f"  wide jal x0, {following}",
        ]
    return "\n".join(lines)


def main():
    programs = {"page_split_lui": program}
    if sys.argv[1:] == ["--list"]:
        print("\n".join(programs))
        return
    if len(sys.argv) != 3 or sys.argv[1] not in programs:
        sys.exit(__doc__)
    with open(sys.argv[2], "w") as out:
        out.write(HEAD + programs[sys.argv[1]]() + "\n")
    print(f"{sys.argv[1]}: LUIs at " + ", ".join(address(p - 2) for p in PAGES))


if __name__ == "__main__":
    main()
