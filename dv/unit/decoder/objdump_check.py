#!/usr/bin/env python3
import argparse
import pathlib
import re
import struct
import subprocess
import sys

# The disassembler prints these forms under another name
SAME = {
    "c.nop": "c.addi",
    "fence.tso": "fence",
}
# The ISA has base implementations ignore the unused fields of FENCE and
# FENCE.I, and the exact conversions carry a rounding mode that has no effect.
# The disassembler refuses those words, so a raw ".insn" is accepted for them.
LENIENT = {"fence", "fence.i", "fcvt.d.w", "fcvt.d.wu", "fcvt.d.s"}
# What the disassembler prints for an undefined word
UNDEFINED = {".insn", "unimp", "c.unimp", ".byte", ".short"}
# Order and rounding suffixes the disassembler appends
SUFFIX = re.compile(r"\.(aqrl|aq|rl)$")


def reserved_rm(length, value):
    """An FP word with static rounding mode 5 or 6, which the disassembler still names."""
    fp_opcodes = {0x43, 0x47, 0x4B, 0x4F, 0x53}
    return length == 4 and (value & 0x7F) in fp_opcodes and (value >> 12) & 7 in (5, 6)


def normalize(name):
    name = SUFFIX.sub("", name)
    if name.startswith("c.") and name.endswith("64"):
        name = name[:-2]
    return SAME.get(name, name)


def main():
    parser = argparse.ArgumentParser(
        description="Check the testbench's mnemonic listing (+dump=FILE) against the disassembler.")
    parser.add_argument("listing", type=pathlib.Path)
    parser.add_argument("--objdump", default="riscv64-unknown-elf-objdump")
    parser.add_argument("--workdir", type=pathlib.Path, default=pathlib.Path("."))
    args = parser.parse_args()

    entries = []
    blob = bytearray()
    for line in args.listing.read_text().splitlines():
        length, word, name = line.split()
        value = int(word, 16)
        entries.append((len(blob), int(length), value, name))
        blob += struct.pack("<H" if length == "2" else "<I", value)

    args.workdir.mkdir(parents=True, exist_ok=True)
    image = args.workdir / "mnemonics.bin"
    image.write_bytes(bytes(blob))
    result = subprocess.run(
        [args.objdump, "-D", "-b", "binary", "-m", "riscv:rv64", "-M", "no-aliases,numeric",
         str(image)],
        check=True, capture_output=True, text=True)

    seen = {}
    for line in result.stdout.splitlines():
        match = re.match(r"\s*([0-9a-f]+):\s+([0-9a-f]+)\s+(\S+)", line)
        if match:
            seen[int(match.group(1), 16)] = normalize(match.group(3))

    mismatches = 0
    lenient = 0
    for offset, length, value, name in entries:
        got = seen.get(offset, "<none>")
        if name == "-":
            if got not in UNDEFINED and reserved_rm(length, value):
                lenient += 1
            elif got not in UNDEFINED:
                mismatches += 1
                if mismatches <= 40:
                    print(f"{value:08x}: reference undefined, disassembler {got}")
        elif got == ".insn" and name in LENIENT:
            lenient += 1
        elif got != normalize(name):
            mismatches += 1
            if mismatches <= 20:
                print(f"{value:08x}: reference {name}, disassembler {got}")
    print(f"objdump: {lenient} words where the ISA and the disassembler differ, accepted")
    print(f"objdump: {len(entries) - mismatches} passed, {mismatches} failed")
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
