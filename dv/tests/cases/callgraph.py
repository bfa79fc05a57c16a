#!/usr/bin/env python3
"""Writes the instruction-miss programs: functions in a random call graph.

Each program runs its call graph in equal rounds, so that the first round can
serve as the warm-up. The code footprint is four times the I-cache of the
build the program is meant for. Two shapes are written:

graph: a driver calls every root once a round, and each function calls zero
to three functions of a higher number. Most functions are roots or close to
one. The 2,000-function programs are sized for the large build's call-graph
table, and callgraph_s500 has 500 functions for the small build's table of
512 call sites.

tree: a random recursive tree. Every function but f0 has one caller, drawn
uniformly from the functions before it, and about one function in five also
gets a call from a second caller before it, while no function runs more than
three times a round. main calls f0 once a round. This gives about 1.2 call
sites per function, more than the table holds, and deep call chains.

The depth of an executed call is its place on the call stack below the
function that runs the round (the driver, or f0 in a tree): a call made by
that function has depth 1, a call made by its callee depth 2, and so on. A
function reached along several paths runs once per path, each run at the
depth of its own path. The mean depth is taken over every call of one round,
so a call counts as often as it runs. A tree program whose mean depth falls
below its floor is not written, and the generator exits with an error.

While writing a program, the generator prints its call sites (call
instructions in the functions, and in the driver), roots, calls a round and
mean depth.

Usage: callgraph.py --list | callgraph.py NAME OUTPUT.S
"""

import random
import sys

ROUNDS = 4
MAX_CALLS_PER_ROUND = 3
SEED = 20261
SHARED_SHARE = 5  # one function in this many gets a second caller

# name: (shape, functions, code bytes, rounds, FENCE.I before every round, least mean depth)
PROGRAMS = {
    "callgraph256": ("graph", 2000, 256 * 1024, ROUNDS, False, 0),
    "callgraph128": ("graph", 2000, 128 * 1024, ROUNDS, False, 0),
    "callgraph_s500": ("graph", 500, 128 * 1024, ROUNDS, False, 0),
    "callgraph_deep2000": ("tree", 2000, 256 * 1024, ROUNDS, False, 6),
    "callgraph_deep2000_128": ("tree", 2000, 128 * 1024, ROUNDS, False, 6),
    "callgraph_deep500": ("tree", 500, 128 * 1024, ROUNDS, False, 5),
    "callgraph_deep500_short": ("tree", 500, 128 * 1024, 3, False, 5),
    "callgraph_deep500_short_fence": ("tree", 500, 128 * 1024, 3, True, 5),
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


def call_tree(generator, functions):
    """Callees of every function in a random recursive tree with shared callees.

    Function 0 is the tree's root. A second call into a function is kept only
    while every function it reaches stays at or below MAX_CALLS_PER_ROUND
    runs in a round. Call edges always go to a higher number, so the graph
    has no cycle, and each function's calls come in a random order.
    """
    callees = [[] for _ in range(functions)]
    parent = [None] * functions
    for callee in range(1, functions):
        parent[callee] = generator.randrange(callee)
        callees[parent[callee]].append(callee)

    runs = [len(depths) for depths in executions(callees, [0])]
    candidates = list(range(2, functions))
    generator.shuffle(candidates)
    wanted = round(functions / SHARED_SHARE)
    shared = 0
    for callee in candidates:
        if shared == wanted:
            break
        for _ in range(8):
            caller = generator.randrange(callee)
            if caller == parent[callee]:
                continue
            added = runs_added(callees, runs, caller, callee)
            if all(runs[number] + count <= MAX_CALLS_PER_ROUND for number, count in added.items()):
                callees[caller].append(callee)
                for number, count in added.items():
                    runs[number] += count
                shared += 1
                break

    for calls in callees:
        generator.shuffle(calls)
    return callees, [0], runs


def runs_added(callees, runs, caller, callee):
    """Extra runs a round of every function reached by a new call."""
    added = {callee: runs[caller]}
    for number in range(callee, len(callees)):
        if number in added:
            for next_callee in callees[number]:
                added[next_callee] = added.get(next_callee, 0) + added[number]
    return added


def executions(callees, entries, entry_depth=0):
    """Depth of every run of every function in one round.

    ENTRIES run once at ENTRY_DEPTH, and every call runs its callee one level
    deeper, once for each run of its caller.
    """
    depths = [[] for _ in callees]
    for entry in entries:
        depths[entry].append(entry_depth)
    for caller, calls in enumerate(callees):
        for callee in calls:
            depths[callee] += [depth + 1 for depth in depths[caller]]
    return depths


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


def shape_figures(shape, callees, roots):
    """Call sites, calls a round and mean depth of executed calls."""
    if shape == "graph":
        depths = executions(callees, roots, 1)
        sites = len(roots) + sum(len(calls) for calls in callees)
    else:
        depths = executions(callees, roots, 0)
        sites = sum(len(calls) for calls in callees)
    calls = [depth for runs in depths for depth in runs if depth > 0]
    return sites, len(calls), sum(calls) / len(calls)


def program(name):
    shape, functions, code_bytes, rounds, fence, least_depth = PROGRAMS[name]
    generator = random.Random(SEED)
    if shape == "graph":
        callees, roots, runs = call_graph(generator, functions)
    else:
        callees, roots, runs = call_tree(generator, functions)
    sites, calls, depth = shape_figures(shape, callees, roots)
    print(f"{name}: {sites} call sites, {len(roots)} root{'s' if len(roots) > 1 else ''}, "
          f"{calls} calls a round, "
          f"mean depth {depth:.2f}, most runs of a function {max(runs)}")
    if depth < least_depth:
        sys.exit(f"{name}: mean depth {depth:.2f} is below {least_depth}")

    # sizes around the mean, scaled so that the functions fill the footprint
    mean = code_bytes // functions // 4
    sizes = [generator.randint(mean // 2, mean * 3 // 2) for _ in range(functions)]
    scale = code_bytes // 4 / sum(sizes)
    sizes = [max(2, round(size * scale)) for size in sizes]

    if shape == "graph":
        header = (f"  # {name}: {functions} functions, {len(roots)} roots, "
                  f"{sum(runs)} calls a round, {rounds} rounds")
    else:
        header = (f"  # {name}: {functions} functions, {sites} call sites, "
                  f"{calls} calls a round, mean depth {depth:.2f}, {rounds} rounds")
    lines = [
        header,
        "  .option norelax",
        "  .option norvc",
        "  .text",
        "  .globl main",
        "main:",
        "  addi sp, sp, -16",
        "  sd ra, 8(sp)",
        f"  li s1, {rounds}",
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
        f"  jal ra, {'driver' if shape == 'graph' else 'f0'}",
        "  addi s1, s1, -1",
        "  bnez s1, round",
        "  ld ra, 8(sp)",
        "  addi sp, sp, 16",
        "  li a0, 0",
        "  ret",
        "",
    ]
    if shape == "graph":
        lines += ["driver:", "  addi sp, sp, -16", "  sd ra, 8(sp)"]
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
