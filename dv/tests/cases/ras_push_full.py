#!/usr/bin/env python3
"""Writes a chain of nested calls four deeper than the return stack's slots,
ending in a branch taken at random whose both targets push.

The deepest function branches on a bit of a xorshift generator to a call
in a line of its own, or falls through to a call. In the _coret programs the
far target starts with a co-routine return (JALR ra, 0(t0)) instead, which
resumes a stub entered with JAL t0, so that every return stays predictable.

The ras_push_deep programs nest sixteen calls deeper than the slots, with no
gate, so that pushes pass a full stack in the chain itself and the returns
follow at once.

Usage: ras_push_full.py --list | ras_push_full.py NAME OUTPUT.S
"""

import sys

PASSES = 120
SLOTS = (32, 16)
# calls below the slots that the branch's target needs committed
SPARE = 4
DEEP_SPARE = 16
# The code starts 8 KB aligned, so these offsets fix the I-cache sets.
LEAF_AT = 0x800
CHAIN_AT = 0x1000
# Past the deepest function, in the last 16 bytes of a line that shares its
# micro-op cache set with no other code. The windows fetched past it on its
# first, unpredicted visit then fall in the next line's set.
FAR_AT = 0x330
GATES_AT = 0x4000
GATE_STRIDE = 0x2000
GATE_SET_OFFSET = 0xC00
# Four times the ways of the large I-cache, so a gate has been evicted when
# its turn comes again
GATES = 32


def names():
    programs = {}
    for slots in SLOTS:
        programs[f"ras_push_full{slots}"] = (slots, SPARE, False)
        programs[f"ras_push_full{slots}_coret"] = (slots, SPARE, True)
        programs[f"ras_push_deep{slots}"] = (slots, DEEP_SPARE, False)
    return programs


def wide(instruction):
    return ["  .option push", "  .option norvc", f"  {instruction}", "  .option pop"]


def prologue():
    return ["  addi sp, sp, -16", "  sd ra, 8(sp)"]


def epilogue():
    return ["  ld ra, 8(sp)", "  addi sp, sp, 16", "  ret"]


def program(slots, spare, coret):
    depth = slots + spare
    gated = SPARE + 1 if spare == SPARE else None
    lines = [
        f"  # {depth} nested functions over {slots} return-stack slots, "
        f"{'co-routine return' if coret else 'call'} at the far target"
        f"{', a gate before the call into f' + str(gated + 1) if gated else ''}",
        "  .option norelax",
        "  .option rvc",
        "  .text",
        "  .balign 8192",
        "  .globl main",
        "main:",
        *prologue(),
        "  li s2, 0x2545f4914f6cdd1d",
        "  la s3, gate0" if gated else "  li s3, 0",
        f"  li s0, {PASSES}",
        "1:",
        f"  andi s5, s0, {GATES - 1}",
        f"  slli s5, s5, {GATE_STRIDE.bit_length() - 1}",
        "  add s5, s5, s3",
        "  slli t1, s2, 13",
        "  xor s2, s2, t1",
        "  srli t1, s2, 7",
        "  xor s2, s2, t1",
        "  slli t1, s2, 17",
        "  xor s2, s2, t1",
        *wide("jal ra, f1"),
        "  addi s0, s0, -1",
        "  bnez s0, 1b",
        "  li a0, 0",
        *epilogue(),
        "",
        f"  .org main + {LEAF_AT:#x}",
        "leaf:",
        "  nop",
        "  ret",
        "",
        "  # CALL CHAIN",
        f"  .org main + {CHAIN_AT:#x}",
    ]
    for level in range(1, depth):
        lines += ["  .balign 64", f"f{level}:", *prologue()]
        if level == gated:
            # The jump to a gate mispredicts and waits for a fill, and the
            # calls into f1 to f4 commit and free their slots meanwhile. A
            # slot is freed only once the block after its callee's first
            # block retires, so the call into this function keeps its slot
            # until the gate commits, and the chain then fills every slot.
            lines += ["  jr s5", f"f{level}_return:"]
        else:
            lines += wide(f"jal ra, f{level + 1}")
        lines += epilogue()

    # random branch
    lines += ["  .balign 64", f"f{depth}:", *prologue(), "  xor s1, s2, s0", "  andi s1, s1, 1"]
    if coret:
        # The stub after JAL t0 is the top of the stack whenever a co-routine
        # return resumes it, and it returns to the instruction after that.
        lines += [
            *wide("jal t0, pick"),
            "resume:",
            "  nop",
            "  ret",
            "pick:",
            *wide("beq s1, zero, far"),
            *wide("jal ra, leaf"),
            *wide("jalr ra, 0(t0)"),
            *epilogue(),
            f"  .org f{depth} + {FAR_AT:#x}",
            "far:",
            *wide("jalr ra, 0(t0)"),
            *epilogue(),
        ]
    else:
        lines += [
            *wide("beq s1, zero, far"),
            *wide("jal ra, leaf"),
            *epilogue(),
            f"  .org f{depth} + {FAR_AT:#x}",
            "far:",
            *wide("jal ra, leaf"),
            *epilogue(),
        ]

    # GATES
    # All in one I-cache set, so that their misses and the sequential lines
    # fetched after them evict none of the code above.
    for index in range(GATES if gated else 0):
        lines += [
            f"  .org main + {GATES_AT + index * GATE_STRIDE + GATE_SET_OFFSET:#x}",
            f"gate{index}:",
            *wide(f"jal ra, f{gated + 1}"),
            f"  j f{gated}_return",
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
