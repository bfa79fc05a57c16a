#!/usr/bin/env python3

import argparse
import pathlib
import random
import re
import struct
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
PREFIX = "riscv64-unknown-elf-"
CFLAGS = ["-march=rv64gc", "-mabi=lp64d", "-mcmodel=medany", "-O2", "-ffreestanding",
          "-fno-tree-loop-distribute-patterns", "-nostdlib", "-static",
          "-Wl,--no-warn-rwx-segments", "-T", str(CASES / "link.ld")]
WORD_BYTES = 32
EMULATOR_TIMEOUT = 300

# Compressed names whose expansion has another name
EXPANSION = {
    "c.li": "addi", "c.mv": "add", "c.j": "jal", "c.jr": "jalr", "c.jalr": "jalr",
    "c.beqz": "beq", "c.bnez": "bne", "c.nop": "addi", "c.addi16sp": "addi",
    "c.addi4spn": "addi", "c.lwsp": "lw", "c.ldsp": "ld", "c.swsp": "sw", "c.sdsp": "sd",
    "c.fldsp": "fld", "c.fsdsp": "fsd", "c.ebreak": "ebreak", "c.slli64": "slli",
    "c.srli64": "srli", "c.srai64": "srai",
    "fence.tso": "fence", "pause": "fence",
}


def run(command, **kwargs):
    result = subprocess.run(command, capture_output=True, text=True, **kwargs)
    if result.returncode != 0:
        sys.exit(f"failed ({result.returncode}): {' '.join(command)}\n{result.stderr}")
    return result.stdout


def load_image(elf):
    """Return (base, bytearray) covering every loadable segment."""
    data = elf.read_bytes()
    if data[:4] != b"\x7fELF" or data[4] != 2:
        sys.exit(f"{elf}: not a 64-bit ELF file")
    phoff, = struct.unpack_from("<Q", data, 0x20)
    phentsize, phnum = struct.unpack_from("<HH", data, 0x36)
    segments = []
    for i in range(phnum):
        kind, _, offset, vaddr, _, filesz, memsz, _ = struct.unpack_from(
            "<IIQQQQQQ", data, phoff + i * phentsize)
        if kind == 1 and memsz:
            segments.append((vaddr, data[offset:offset + filesz], memsz))
    base = min(s[0] for s in segments) & ~(WORD_BYTES - 1)
    end = max(s[0] + s[2] for s in segments)
    end = (end + WORD_BYTES - 1) & ~(WORD_BYTES - 1)
    image = bytearray(end - base)
    for vaddr, contents, _ in segments:
        image[vaddr - base:vaddr - base + len(contents)] = contents
    entry, = struct.unpack_from("<Q", data, 0x18)
    return base, image, entry


def instruction_at(image, base, pc):
    low, = struct.unpack_from("<H", image, pc - base)
    if low & 3 != 3:
        return low
    return struct.unpack_from("<I", image, pc - base)[0]


def write_hex(path, image):
    with open(path, "w") as out:
        for offset in range(0, len(image), WORD_BYTES):
            out.write(image[offset:offset + WORD_BYTES][::-1].hex() + "\n")


def parse_log(log):
    """Committed PCs in order, and the encoding translated last before each."""
    translated = {}
    trace = []
    pending_block = False
    block_re = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]{4,8})\s")
    exec_re = re.compile(r"^Trace \d+: 0x[0-9a-f]+ \[[0-9a-f]+/([0-9a-f]+)/")
    with open(log) as lines:
        for line in lines:
            if line.startswith("IN:"):
                pending_block = True
                continue
            match = block_re.match(line)
            if match and pending_block:
                translated[int(match.group(1), 16)] = int(match.group(2), 16)
                pending_block = False
                continue
            match = exec_re.match(line)
            if match:
                pc = int(match.group(1), 16)
                if pc not in translated:
                    sys.exit(f"{log}: pc {pc:x} executed before translation")
                trace.append((pc, translated[pc]))
    return trace


def attach_stores(name, trace, image, base):
    """Place each changed encoding after the FENCE.I that made it visible.

    Returns {trace index: [(address, bits)]}. The emulator shows new bits as
    soon as a store lands, so a changed instruction is legal only when a
    FENCE.I lies between its last run with the old bits and this run.
    """
    memory = bytearray(image)
    last_fence = -1
    last_run = {}
    stores = {}
    for index, (pc, bits) in enumerate(trace):
        if not base <= pc < base + len(memory) - 4:
            sys.exit(f"{name}: pc {pc:x} outside the image")
        if instruction_at(memory, base, pc) != bits:
            if last_fence < 0 or last_run.get(pc, -1) > last_fence:
                sys.exit(f"{name}: pc {pc:x} changed at trace index {index} without FENCE.I")
            size = 2 if bits & 3 != 3 else 4
            memory[pc - base:pc - base + size] = bits.to_bytes(size, "little")
            stores.setdefault(last_fence, []).append((pc, bits))
        if bits & 0x707F == 0x100F:
            last_fence = index
        last_run[pc] = index
    return stores


def op_name(mnemonic, operands):
    if mnemonic.startswith((".insn", ".word", ".short", ".2byte", ".4byte", "0x")):
        return "OP_ILLEGAL"
    if mnemonic in ("c.unimp", "unimp") or operands.endswith("unknown"):
        return "OP_ILLEGAL"
    mnemonic = EXPANSION.get(mnemonic, mnemonic)
    if mnemonic.startswith("c."):
        mnemonic = mnemonic[2:]
    mnemonic = re.sub(r"\.(aqrl|aq|rl)$", "", mnemonic)
    return "OP_" + mnemonic.replace(".", "_").upper()


def disassemble(encodings, workdir):
    """Name each encoding with the disassembler, decoding them one by one."""
    raw = bytearray()
    offsets = []
    for bits in encodings:
        offsets.append(len(raw))
        raw += bits.to_bytes(2 if bits & 3 != 3 else 4, "little")
    blob = pathlib.Path(workdir) / "encodings.bin"
    blob.write_bytes(bytes(raw))
    listing = run([PREFIX + "objdump", "-D", "-b", "binary", "-m", "riscv:rv64",
                   "-M", "no-aliases", str(blob)])
    names = {}
    line_re = re.compile(r"^\s*([0-9a-f]+):\s+[0-9a-f]+\s+(\S+)\s*(\S*)")
    for line in listing.splitlines():
        match = line_re.match(line)
        if match:
            names[int(match.group(1), 16)] = op_name(match.group(2), match.group(3))
    return [names.get(offset, "OP_UNKNOWN") for offset in offsets]


def random_encodings(out, count, workdir):
    """Random parcels and words named by the disassembler for an RV64GC object."""
    generator = random.Random(1)
    opcodes = [0x03, 0x07, 0x0F, 0x13, 0x17, 0x1B, 0x23, 0x27, 0x2F, 0x33, 0x37, 0x3B,
               0x43, 0x47, 0x4B, 0x4F, 0x53, 0x63, 0x67, 0x6F, 0x73]
    encodings = set()
    while len(encodings) < count:
        if generator.random() < 0.4:
            parcel = generator.getrandbits(16)
            if parcel & 3 != 3:
                encodings.add(parcel)
        else:
            word = generator.getrandbits(32)
            if generator.random() < 0.8:
                word = (word & ~0x7F) | generator.choice(opcodes)
            elif (word & 0x1C) == 0x1C:
                continue
            encodings.add(word | 3)
    encodings = sorted(encodings)
    source = pathlib.Path(workdir) / "encodings.S"
    source.write_text("".join(
        f"  .insn {2 if bits & 3 != 3 else 4}, 0x{bits:x}\n" for bits in encodings))
    obj = pathlib.Path(workdir) / "encodings.o"
    run([PREFIX + "gcc", "-march=rv64gc", "-mabi=lp64d", "-c", str(source), "-o", str(obj)])
    listing = run([PREFIX + "objdump", "-d", "-M", "no-aliases", str(obj)])
    names = {}
    line_re = re.compile(r"^\s*([0-9a-f]+):\s+([0-9a-f]+)\s+(\S+)\s*(\S*)")
    for line in listing.splitlines():
        match = line_re.match(line)
        if match:
            names[int(match.group(2), 16)] = op_name(match.group(3), match.group(4))
    with open(out / "encodings.ops", "w") as lines:
        for bits in encodings:
            lines.write(f"{0:016x} {bits:08x} {names.get(bits, 'OP_UNKNOWN')}\n")
    print(f"encodings: {len(encodings)} random encodings named")


def build(source, out, workdir):
    name = source.stem
    elf = out / f"{name}.elf"
    run([PREFIX + "gcc", *CFLAGS, str(CASES / "crt0.S"), str(source), "-o", str(elf)])
    (out / f"{name}.dis").write_text(run([PREFIX + "objdump", "-d", "-M", "no-aliases", str(elf)]))

    base, image, entry = load_image(elf)
    write_hex(out / f"{name}.hex", image)
    (out / f"{name}.info").write_text(
        f"base {base:016x}\nbytes {len(image):x}\nentry {entry:016x}\n")

    log = pathlib.Path(workdir) / f"{name}.log"
    result = subprocess.run(["qemu-riscv64", "-one-insn-per-tb", "-d", "in_asm,exec,nochain",
                             "-D", str(log), str(elf)], timeout=EMULATOR_TIMEOUT)
    if result.returncode != 0:
        sys.exit(f"{name}: program exited with {result.returncode}")
    trace = parse_log(log)
    log.unlink()
    stores = attach_stores(name, trace, image, base)

    with open(out / f"{name}.trace", "w") as lines:
        for index, (pc, bits) in enumerate(trace):
            lines.write(f"I {pc:016x} {bits:08x}\n")
            for address, new_bits in stores.get(index, []):
                lines.write(f"W {address:016x} {new_bits:08x}\n")

    distinct = sorted({(pc, bits) for pc, bits in trace})
    names = disassemble([bits for _, bits in distinct], workdir)
    with open(out / f"{name}.ops", "w") as lines:
        for (pc, bits), op in zip(distinct, names):
            lines.write(f"{pc:016x} {bits:08x} {op}\n")
    changed = sum(len(v) for v in stores.values())
    print(f"{name}: {len(trace)} instructions, {len(distinct)} distinct, {changed} rewritten")
    return name


def generated_sources(workdir, wanted):
    """Programs written by the generators in the cases folder.

    A generator NAME.py prints the programs it writes with --list and writes
    one with "NAME.py PROGRAM OUTPUT.S". Its random seed is fixed inside it,
    or given by the program's name.
    """
    sources = []
    for generator in sorted(CASES.glob("*.py")):
        listed = run([sys.executable, str(generator), "--list"]).split()
        for name in listed:
            if wanted and name not in wanted:
                continue
            source = pathlib.Path(workdir) / f"{name}.S"
            print(run([sys.executable, str(generator), name, str(source)]), end="")
            sources.append(source)
    return sources


def main():
    parser = argparse.ArgumentParser(
        description="Build the test programs, memory images and instruction traces.",
        epilog="Writes NAME.elf, .dis, .hex (memory image), .info (base, size, entry), "
               ".trace (committed instructions) and .ops (each traced encoding with the "
               "disassembler's name) for every program, and cases.txt.")
    parser.add_argument("--out", default=str(ROOT / "build" / "cases"))
    parser.add_argument("--encodings", type=int, default=40000,
                        help="random encodings to name with the disassembler")
    parser.add_argument("names", nargs="*", help="programs to build (default: all)")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    sources = sorted(p for p in CASES.iterdir()
                     if p.suffix in (".c", ".S") and p.name != "crt0.S")
    if args.names:
        sources = [p for p in sources if p.stem in args.names]
    with tempfile.TemporaryDirectory() as workdir:
        generated = pathlib.Path(workdir) / "generated"
        generated.mkdir()
        sources += generated_sources(generated, args.names)
        built = [build(source, out, workdir) for source in sources]
        if args.encodings and not args.names:
            random_encodings(out, args.encodings, workdir)
    if not args.names:
        (out / "cases.txt").write_text("".join(f"{name}\n" for name in built))


if __name__ == "__main__":
    main()
