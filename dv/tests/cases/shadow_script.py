#!/usr/bin/env python3
"""Writes straight-line programs that commit one script of calls and returns.

In a script, C is a call, M a return to the latest call not yet returned to,
X a return to an address that no call pushed, and F a return whose target is
its own fall-through (AUIPC ra, 0; JALR x0, 8(ra)). Every script starts with
an X, which pops the start-up code's frame and leaves the shadow stack empty.

Usage: shadow_script.py --list | shadow_script.py NAME OUTPUT.S
"""

import sys

SCRIPTS = {
    "shadow_empty_x": "CXXCCMX",
    "shadow_empty_search": "CCXXXCCMX",
    "shadow_empty_below": "CCXXXXCMCCX",
    "shadow_fall_through": "CFCM",
}


def program(script):
    events = "X" + script
    calls = []
    returns_to = {}
    for index, event in enumerate(events):
        if event == "C":
            calls.append(index)
        elif event == "M":
            returns_to[calls.pop()] = index
    lines = [
        f"  # script {events}",
        "  .option norelax",
        "  .option norvc",
        "  .text",
        "  .globl main",
        "main:",
        "  j event0",
    ]
    open_calls = []
    for index, event in enumerate(events):
        after = f"event{index + 1}"
        lines.append(f"event{index}:")
        if event == "C":
            open_calls.append(index)
            lines += [f"  jal ra, {after}", f"return{index}:"]
            if index in returns_to:
                lines.append(f"  j event{returns_to[index] + 1}")
            else:
                lines.append("  j fail")
        elif event == "X":
            lines += [f"  la t0, {after}", "  jr t0", "  nop"]
        elif event == "M":
            lines += [f"  la ra, return{open_calls.pop()}", "  ret", "  nop"]
        elif event == "F":
            lines += ["  auipc ra, 0", "  jalr x0, 8(ra)"]
    lines += [
        f"event{len(events)}:",
        "  li a0, 0",
        "  j exit",
        "fail:",
        "  li a0, 1",
        "  j exit",
    ]
    return "\n".join(lines) + "\n"


def main():
    if sys.argv[1:] == ["--list"]:
        print(" ".join(SCRIPTS))
        return
    if len(sys.argv) != 3 or sys.argv[1] not in SCRIPTS:
        sys.exit(__doc__)
    with open(sys.argv[2], "w") as out:
        out.write(program(SCRIPTS[sys.argv[1]]))
    print(f"{sys.argv[1]}: script {SCRIPTS[sys.argv[1]]}")


if __name__ == "__main__":
    main()
