#!/usr/bin/env python3
"""Writes the instruction-miss programs: functions in a random call graph.

Each program runs its whole call graph in four equal rounds, so that the
first round can serve as the warm-up. The code footprint is four times the
I-cache of the build the program is meant for. The 2,000-function programs
are sized for the large build's call-graph table, and callgraph_s500 has 500
functions for the small build's table of 512 call sites.

Usage: callgraph.py --list | callgraph.py NAME OUTPUT.S
"""

import random
import sys

ROUNDS = 4
MAX_CALLS_PER_ROUND = 3
SEED = 20261

# name: (functions, code bytes, FENCE.I before every round)
PROGRAMS = {
    "callgraph256": (2000, 256 * 1024, False),
    "callgraph128": (2000, 128 * 1024, False),
    "callgraph128_fence": (2000, 128 * 1024, True),
    "callgraph_s500": (500, 128 * 1024, False),
}

TEMPORARIES = ["t0", "t1", "t2", "t3", "t4", "t5", "t6", "a1", "a2", "a3", "a4", "a5"]
ADDI_A0_A0 = (10 << 15) | (10 << 7) | 0x13


def body_instruction(generator):
    rd, rs1, rs2 = (generator.choice(TEMPORARIES) for _ in range(3))
    kind = generator.randrange(8)
    if kind == 0:
        return f"addi {rd}, {rs1}, {generator.randrange(-2048, 2048)}"
    if kind == 1:
        return f"slli {rd}, {rs1}, {generator.randrange(64)}"
    if kind == 2:
        return f"xori {rd}, {rs1}, {generator.randrange(-2048, 2048)}"
    return f"{generator.choice(['add', 'sub', 'xor', 'or', 'and'])} {rd}, {rs1}, {rs2}"


def call_graph(generator, functions):
    """Callees of every function, and how often each runs in one round.

    A function calls only functions of a higher number, so the graph has no
    cycle, and a call is added only while the callee stays at or below
    MAX_CALLS_PER_ROUND runs in a round. Functions nobody calls are roots,
    which the driver calls once a round.
    """
    runs = [0] * functions
    callees = [[] for _ in range(functions)]
    roots = []
    for caller in range(functions):
        if runs[caller] == 0:
            runs[caller] = 1
            roots.append(caller)
        wanted = generator.choices([0, 1, 2, 3], weights=[3, 4, 3, 2])[0]
        for _ in range(wanted):
            for _ in range(8):
                callee = generator.randrange(caller + 1, functions) if caller + 1 < functions else None
                if callee is None:
                    break
                if runs[callee] + runs[caller] <= MAX_CALLS_PER_ROUND:
                    callees[caller].append(callee)
                    runs[callee] += runs[caller]
                    break
    return callees, roots, runs


def function_text(number, callees, instructions, generator):
    """Assembly of one function with about this many 4-byte instructions."""
    lines = [f"f{number}:"]
    overhead = 1 + len(callees) + (4 if callees else 0)
    body = max(1, instructions - overhead)
    pieces = len(callees) + 1
    cuts = sorted(generator.randrange(body + 1) for _ in range(pieces - 1))
    sizes = [b - a for a, b in zip([0] + cuts, cuts + [body])]
    if callees:
        lines += ["  addi sp, sp, -16", "  sd ra, 8(sp)"]
    for index, size in enumerate(sizes):
        lines += ["  " + body_instruction(generator) for _ in range(size)]
        if index < len(callees):
            lines.append(f"  jal ra, f{callees[index]}")
    if callees:
        lines += ["  ld ra, 8(sp)", "  addi sp, sp, 16"]
    lines.append("  ret")
    return lines


def program(name):
    functions, code_bytes, fence = PROGRAMS[name]
    generator = random.Random(SEED)
    callees, roots, runs = call_graph(generator, functions)

    # sizes around the mean, scaled so that the functions fill the footprint
    mean = code_bytes // functions // 4
    sizes = [generator.randint(mean // 2, mean * 3 // 2) for _ in range(functions)]
    scale = code_bytes // 4 / sum(sizes)
    sizes = [max(2, round(size * scale)) for size in sizes]

    lines = [
        f"  # {name}: {functions} functions, {len(roots)} roots, "
        f"{sum(runs)} calls a round, {ROUNDS} rounds",
        "  .option norelax",
        "  .option norvc",
        "  .text",
        "  .globl main",
        "main:",
        "  addi sp, sp, -16",
        "  sd ra, 8(sp)",
        f"  li s1, {ROUNDS}",
        "round:",
    ]
    if fence:
        # A new immediate in the patched function, made visible by FENCE.I.
        # The wrapper call right after it lets the front end start fetches
        # and prefetches of the old code before the FENCE.I commits.
        lines += [
            "  slli t0, s1, 20",
            f"  li t1, {ADDI_A0_A0}",
            "  or t0, t0, t1",
            "  la t2, patched",
            "  sw t0, 0(t2)",
            "  fence.i",
            "  jal ra, wrapper",
        ]
    lines += [
        "  jal ra, driver",
        "  addi s1, s1, -1",
        "  bnez s1, round",
        "  ld ra, 8(sp)",
        "  addi sp, sp, 16",
        "  li a0, 0",
        "  ret",
        "",
        "driver:",
        "  addi sp, sp, -16",
        "  sd ra, 8(sp)",
    ]
    lines += [f"  jal ra, f{root}" for root in roots]
    lines += ["  ld ra, 8(sp)", "  addi sp, sp, 16", "  ret", ""]
    if fence:
        lines += [
            "wrapper:",
            "  addi sp, sp, -16",
            "  sd ra, 8(sp)",
            f"  jal ra, f{functions - 1}",
            "  jal ra, patched",
            "  ld ra, 8(sp)",
            "  addi sp, sp, 16",
            "  ret",
            "",
            "  .balign 64",
            "patched:",
            "  addi a0, a0, 0",
            "  ret",
            "",
        ]

    # functions in a random order in memory
    order = list(range(functions))
    generator.shuffle(order)
    for number in order:
        lines += function_text(number, callees[number], sizes[number], generator)
        lines.append("")
    return "\n".join(lines) + "\n"


def main():
    if len(sys.argv) == 2 and sys.argv[1] == "--list":
        print("\n".join(PROGRAMS))
        return 0
    if len(sys.argv) != 3 or sys.argv[1] not in PROGRAMS:
        sys.exit(__doc__)
    with open(sys.argv[2], "w") as out:
        out.write(program(sys.argv[1]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
