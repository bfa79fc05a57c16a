#!/usr/bin/env python3

import pathlib
import random
import re
import sys

USAGE = "Usage: recurse_bottom.py --list | recurse_bottom.py recurse_bottomSLOTS_SEED OUTPUT.S"
LIST = pathlib.Path(__file__).resolve().parents[1] / "list"
NAME = re.compile(r"^recurse_bottom(16|32)_(\d+)$")

ROUNDS = 240
FUNCTION_AT = 0x1000
CALLEE_AT = 0x2000
# Frames of the deepest round below the slots, counting the program's own
# call of main and the detour, so that every restored stack fits them.
SLOT_MARGIN = 1


def wide(instruction):
    return ["  .option push", "  .option norvc", f"  {instruction}", "  .option pop"]


def xorshift(register, scratch):
    return [f"  slli {scratch}, {register}, 13", f"  xor {register}, {register}, {scratch}",
            f"  srli {scratch}, {register}, 7", f"  xor {register}, {register}, {scratch}",
            f"  slli {scratch}, {register}, 17", f"  xor {register}, {register}, {scratch}"]


def nops(count):
    return ["  c.nop"] * count


def program(name, slots, seed):
    generator = random.Random(seed)
    detour_eighths = generator.randrange(2, 5)
    detour_depth = generator.randrange(0, 3)
    deepest = slots - SLOT_MARGIN - 2 - detour_depth
    shallowest = generator.randrange(2, slots // 4 + 1)
    deepest = generator.randrange(max(shallowest + 2, slots // 2), deepest + 1)
    span = deepest - shallowest + 1
    return_wide = generator.random() < 0.5
    entry_pad = generator.randrange(0, 8)
    call_pad = generator.randrange(0, 6)
    function_at = FUNCTION_AT + 2 * generator.randrange(0, 32)

    def ret():
        return wide("jalr x0, 0(ra)") if return_wide else ["  c.jr ra"]

    lines = [
        f"  # {name}: {ROUNDS} rounds, recursion bottoms from {shallowest} to {deepest} frames, "
        f"detour taken {detour_eighths} times in 8 through {detour_depth + 1} calls",
        "  .option norelax",
        "  .option rvc",
        "  .text",
        "  .balign 4096",
        "  .globl main",
        "main:",
        "  addi sp, sp, -16",
        "  sd ra, 8(sp)",
        f"  li s2, {generator.getrandbits(63) | 1}",
        f"  li s0, {ROUNDS}",
        "round:",
        *xorshift("s2", "t1"),
        "  srli a0, s2, 11",
        f"  li t1, {span}",
        "  remu a0, a0, t1",
        f"  addi a0, a0, {shallowest - 1}",
        *wide("jal ra, level"),
        "  c.nop",
        "  addi s0, s0, -1",
        "  bnez s0, round",
        "  li a0, 0",
        "  ld ra, 8(sp)",
        "  addi sp, sp, 16",
        "  ret",
        "",
        "  # RECURSION",
        f"  .org main + {function_at:#x}",
        "level:",
        *nops(entry_pad),
        "  addi sp, sp, -16",
        "  sd ra, 8(sp)",
        "  addi a0, a0, -1",
        *wide("blt a0, zero, bottom"),
        *nops(call_pad),
        *wide("jal ra, level"),
        "bottom:",
        *xorshift("s2", "t1"),
        "  andi a1, s2, 7",
        f"  sltiu a1, a1, {detour_eighths}",
        *wide("bne a1, zero, detour"),
        "  c.nop",
        "unwind:",
        "  ld ra, 8(sp)",
        "  addi sp, sp, 16",
        *ret(),
        "detour:",
        *wide("jal ra, callee0"),
        "  j unwind",
    ]

    # DETOUR CALLS
    for depth in range(detour_depth + 1):
        lines += ["", f"  .org main + {CALLEE_AT + 0x100 * depth + 2 * generator.randrange(0, 16):#x}",
                  f"callee{depth}:", "  c.nop"]
        if depth < detour_depth:
            lines += ["  addi sp, sp, -16", "  sd ra, 8(sp)", *wide(f"jal ra, callee{depth + 1}"),
                      "  ld ra, 8(sp)", "  addi sp, sp, 16"]
        lines += ret()
    print(f"{name}: bottoms {shallowest} to {deepest}, detour {detour_eighths}/8 "
          f"depth {detour_depth + 1}, pads {entry_pad} and {call_pad}, level at {function_at:#x}")
    return "\n".join(lines) + "\n"


def listed():
    found = []
    for line in LIST.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) >= 2 and NAME.match(words[1]) and words[1] not in found:
            found.append(words[1])
    return found


def main():
    if sys.argv[1:] == ["--list"]:
        print("\n".join(listed()))
        return 0
    match = NAME.match(sys.argv[1]) if len(sys.argv) == 3 else None
    if not match:
        sys.exit(USAGE)
    with open(sys.argv[2], "w") as out:
        out.write(program(sys.argv[1], int(match.group(1)), int(match.group(2))))
    return 0


if __name__ == "__main__":
    sys.exit(main())
