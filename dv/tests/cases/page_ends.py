#!/usr/bin/env python3
"""Writes random programs whose code crosses 4 KB page ends.

Every page end holds a loop, or a function that a loop in its page calls,
with one element at the end: a 32-bit instruction split across it (ALU, JAL,
branch, JALR, a loop's closing branch, a return), a C.J or a call's return
address at the page start, a pair across it, or a 32-bit instruction whose
second parcel is a 16-bit instruction that other entries run directly. A
dispatcher enters the sites at random through a table of stubs.

The seed is the number in the program's name, and --list prints the
programs that dv/tests/list names.

Usage: page_ends.py --list | page_ends.py page_ends_SEED OUTPUT.S
"""

import pathlib
import random
import re
import sys

LIST = pathlib.Path(__file__).resolve().parents[1] / "list"
NAME = re.compile(r"^page_ends_(\d+)$")

SITES = 12
FIRST_SITE = 0x2000  # page end of the first site, from the program's base
STEPS = 100  # dispatches
TABLE = 64  # entry stubs in the dispatch table, a power of two

# offsets from a site's page end
HEAD_MIN, HEAD_MAX = 0x40, 0x3c0
TAIL_MAX = 0x30
NEAR_PADS = (0x80, 0xf0)  # reach of C.BEQZ and C.BNEZ
FAR_PADS = (0x200, 0x7c0)  # reach of C.J
LEAVES = 0x800
CALLER = 0xa00

# registers
RA, T1, T2, A4 = 1, 6, 7, 14
SCRATCH = ["a5", "a6", "a7", "t3", "t4", "t5", "t6", "s5", "s6", "s7"]
SCRATCH_NUMBERS = {"a4": 14, "a5": 15, "a6": 16, "a7": 17, "t3": 28, "t4": 29,
                   "t5": 30, "t6": 31, "s5": 21, "s6": 22, "s7": 23}
COMPACT = ["a4", "a5"]  # scratch among x8 to x15
SOURCES = SCRATCH + ["a0", "a1", "a2", "a3", "s0", "s1", "s4", "zero", "sp"]

# elements: name, weight, usable in a loop, usable in a function
ELEMENTS = [
    ("split_second", 10, True, True),
    ("jal", 3, True, True),
    ("branch", 3, True, True),
    ("jalr", 2, True, True),
    ("alu", 2, True, True),
    ("cj_start", 3, True, True),
    ("call_start", 2, True, True),
    ("close", 2, True, False),
    ("pair", 1, True, True),
    ("ret", 2, False, True),
]
# 16-bit instructions that a split instruction's second parcel holds
SECONDS = [("cj", 4), ("cbranch", 2), ("cjr_ra", 2), ("cjalr", 2), ("cjr_t2", 1), ("alu", 2)]


def wide(text):
    return [".option norvc", text, ".option rvc"]


def rvc(text):
    return [text]


# ENCODERS
def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def c_j(offset):
    assert -2048 <= offset < 2048 and offset % 2 == 0
    o = offset & 0xfff
    field = (bits(o, 11, 11) << 10 | bits(o, 4, 4) << 9 | bits(o, 9, 8) << 7 | bits(o, 10, 10) << 6
             | bits(o, 6, 6) << 5 | bits(o, 7, 7) << 4 | bits(o, 3, 1) << 1 | bits(o, 5, 5))
    return 0b101 << 13 | field << 2 | 0b01


def c_branch(not_zero, register, offset):
    assert -256 <= offset < 256 and offset % 2 == 0 and 8 <= register < 16
    o = offset & 0x1ff
    high = bits(o, 8, 8) << 2 | bits(o, 4, 3)
    low = bits(o, 7, 6) << 3 | bits(o, 2, 1) << 1 | bits(o, 5, 5)
    return (0b111 if not_zero else 0b110) << 13 | high << 10 | (register - 8) << 7 | low << 2 | 0b01


def c_jr(register, link):
    return (0b1001 if link else 0b1000) << 12 | register << 7 | 0b10


def c_addi(register, immediate):
    assert register != 0 and immediate != 0 and -32 <= immediate < 32
    i = immediate & 0x3f
    return bits(i, 5, 5) << 12 | register << 7 | bits(i, 4, 0) << 2 | 0b01


def c_li(register, immediate):
    i = immediate & 0x3f
    return 0b010 << 13 | bits(i, 5, 5) << 12 | register << 7 | bits(i, 4, 0) << 2 | 0b01


def c_mv(register, source):
    return 0b1000 << 12 | register << 7 | source << 2 | 0b10


def split_host(generator, second):
    """A 32-bit instruction whose upper parcel is SECOND, writing a scratch register."""
    rd = SCRATCH_NUMBERS[generator.choice(SCRATCH)]
    kind = generator.choice(["lui", "auipc", "op_imm", "op_imm", "addiw"])
    if kind in ("lui", "auipc"):
        opcode = 0x37 if kind == "lui" else 0x17
        return second << 16 | generator.randrange(16) << 12 | rd << 7 | opcode
    # rs1 takes its upper four bits from the parcel: any register may be read
    funct3 = 0 if kind == "addiw" else generator.choice([0, 2, 3, 4, 6, 7])
    opcode = 0x1b if kind == "addiw" else 0x13
    return second << 16 | generator.randrange(2) << 15 | funct3 << 12 | rd << 7 | opcode


# FILLER
def filler_instruction(generator, room):
    """One or two instructions of at most ROOM bytes, with their sizes."""
    rd = generator.choice(SCRATCH)
    rs1, rs2 = generator.choice(SOURCES), generator.choice(SOURCES)
    if room >= 8 and generator.random() < 0.1:
        pair = generator.randrange(3)
        if pair == 0:
            text = [f"lui {rd}, {generator.randrange(1 << 20)}",
                    f"addi {rd}, {rd}, {generator.randrange(-2048, 2048)}"]
        elif pair == 1:
            text = [f"auipc {rd}, {generator.randrange(1 << 20)}",
                    f"addi {rd}, {rd}, {generator.randrange(-2048, 2048)}"]
        else:
            text = [f"slli {rd}, {rs1}, {generator.randrange(1, 64)}", f"add {rd}, {rd}, {rs2}"]
        return [line for item in text for line in wide(item)], 8
    if room >= 4 and generator.random() < 0.55:
        kind = generator.randrange(6)
        if kind == 0:
            text = f"addi {rd}, {rs1}, {generator.randrange(-2048, 2048)}"
        elif kind == 1:
            text = f"{generator.choice(['xori', 'ori', 'andi', 'slti', 'sltiu'])} {rd}, {rs1}, " \
                   f"{generator.randrange(-2048, 2048)}"
        elif kind == 2:
            text = f"{generator.choice(['slli', 'srli', 'srai'])} {rd}, {rs1}, {generator.randrange(64)}"
        elif kind == 3:
            text = f"{generator.choice(['addw', 'subw', 'mul', 'sltu'])} {rd}, {rs1}, {rs2}"
        elif kind == 4:
            text = f"lui {rd}, {generator.randrange(1 << 20)}"
        else:
            text = f"{generator.choice(['add', 'sub', 'xor', 'or', 'and', 'sll', 'srl'])} {rd}, {rs1}, {rs2}"
        return wide(text), 4
    kind = generator.randrange(6)
    compact = generator.choice(COMPACT)
    if kind == 0:
        text = f"c.addi {rd}, {generator.choice([i for i in range(-32, 32) if i])}"
    elif kind == 1:
        text = f"c.li {rd}, {generator.randrange(-32, 32)}"
    elif kind == 2:
        text = f"c.mv {rd}, {generator.choice([s for s in SOURCES if s != 'zero'])}"
    elif kind == 3:
        text = f"c.slli {rd}, {generator.randrange(1, 64)}"
    elif kind == 4:
        text = f"c.{generator.choice(['xor', 'or', 'and', 'sub', 'addw'])} {compact}, " \
               f"{generator.choice(COMPACT + ['a0', 'a1', 's0', 's1'])}"
    else:
        text = f"c.{generator.choice(['srli', 'srai'])} {compact}, {generator.randrange(1, 64)}"
    return rvc(text), 2


def filler(generator, size):
    lines = []
    while size > 0:
        text, used = filler_instruction(generator, size)
        lines += text
        size -= used
    return lines


def even(generator, low, high):
    return generator.randrange(low // 2, high // 2 + 1) * 2


# SITES
class Site:
    """The code at one page end. Offsets are from the program's base."""

    def __init__(self, generator, number, end, shape):
        self.generator = generator
        self.number = number
        self.end = end
        self.shape = shape  # loop or function
        self.chunks = []  # (offset, lines)
        self.entries = []  # (label, jump or call)
        self.far_next = end + even(generator, FAR_PADS[0], FAR_PADS[0] + 0x40)
        self.near_next = end + even(generator, NEAR_PADS[0], NEAR_PADS[0] + 0x10)
        self.setup = []  # register values that the stubs give every entry
        self.leaves = {}
        self.element = None

    def label(self, name):
        return f"s{self.number}_{name}"

    def place(self, offset, label, lines):
        self.chunks.append((offset, [f"{self.label(label)}:"] + lines))

    def pad(self, far, continue_at):
        """A landing place that returns to CONTINUE_AT; gives its offset."""
        size = even(self.generator, 0, 12)
        lines = filler(self.generator, size) + wide(f"jal x0, {self.label(continue_at)}")
        size += 4
        if far:
            offset = self.far_next
            self.far_next += size + even(self.generator, 0, 0x40)
            assert self.far_next < self.end + FAR_PADS[1]
        else:
            offset = self.near_next
            self.near_next += size + even(self.generator, 0, 0x6)
            assert self.near_next < self.end + NEAR_PADS[1]
        name = f"pad{len(self.chunks)}"
        self.place(offset, name, lines)
        return offset, name

    def leaf(self, link):
        """A function that returns through LINK (ra or t0)."""
        if link in self.leaves:
            return self.leaves[link]
        offset = self.end + LEAVES + 0x40 * len(self.leaves) + even(self.generator, 0, 0x10)
        lines = filler(self.generator, even(self.generator, 2, 20))
        if self.generator.random() < 0.5:
            lines += rvc(f"c.jr {link}")
        else:
            lines += wide(f"jalr x0, 0({link})")
        name = f"leaf_{link}"
        self.place(offset, name, lines)
        self.leaves[link] = self.label(name)
        return self.leaves[link]

    def build(self, element):
        generator = self.generator
        link = "ra" if self.shape == "loop" else "t0"
        head = even(generator, HEAD_MIN, HEAD_MAX)
        element_lines = []
        start = -2  # element's offset from the page end
        after = 2  # offset of the tail
        entries = ["mid"]
        second_kind = None

        if element == "split_second":
            second_kind = generator.choices([k for k, _ in SECONDS], [w for _, w in SECONDS])[0]
            if self.shape == "function":
                while second_kind == "cjalr":
                    second_kind = generator.choices([k for k, _ in SECONDS],
                                                    [w for _, w in SECONDS])[0]
            if second_kind == "cj":
                offset, name = self.pad(True, "tail")
                second = c_j(offset - self.end)
            elif second_kind == "cbranch":
                offset, name = self.pad(False, "tail")
                second = c_branch(generator.random() < 0.5, A4, offset - self.end)
            elif second_kind == "cjr_ra":
                second = c_jr(RA, False)
            elif second_kind == "cjalr":
                second = c_jr(T1, True)
                self.setup.append(("t1", self.leaf("ra")))
            elif second_kind == "cjr_t2":
                offset, name = self.pad(True, "tail")
                second = c_jr(T2, False)
                self.setup.append(("t2", self.label(name)))
            else:
                rd = SCRATCH_NUMBERS[generator.choice(SCRATCH)]
                choice = generator.randrange(3)
                if choice == 0:
                    second = c_addi(rd, generator.choice([i for i in range(-32, 32) if i]))
                elif choice == 1:
                    second = c_li(rd, generator.randrange(-32, 32))
                else:
                    second = c_mv(rd, SCRATCH_NUMBERS[generator.choice(SCRATCH)])
            host = split_host(generator, second)
            element_lines = [f".insn 4, 0x{host:08x}"]
            entries.append("page_call" if second_kind == "cjr_ra" else "page")
        elif element == "jal":
            rd = generator.choice(["x0", link])
            if rd == "x0":
                target = self.label(self.pad(True, "tail")[1])
            else:
                target = self.leaf(link)
            element_lines = wide(f"jal {rd}, {target}")
        elif element == "branch":
            start = -6
            far = generator.random() < 0.4
            _, target = self.pad(far, "tail")
            element_lines = wide("andi a4, a1, 1") + wide(
                f"{generator.choice(['bne', 'beq'])} a4, zero, {self.label(target)}")
        elif element == "jalr":
            choice = generator.randrange(2)
            if choice == 0:
                self.setup.append(("t1", self.leaf(link)))
                element_lines = wide(f"jalr {link}, 0(t1)")
            else:
                _, name = self.pad(True, "tail")
                self.setup.append(("t2", self.label(name)))
                element_lines = wide("jalr x0, 0(t2)")
        elif element == "alu":
            element_lines = filler_wide(generator)
        elif element == "cj_start":
            start = generator.choice([-2, -4])
            _, target = self.pad(True, "tail")
            if start == -2:
                text, _ = filler_instruction(generator, 2)
            else:
                text = filler_wide(generator)
            element_lines = text + [f"{self.label('page')}:"] + rvc(f"c.j {self.label(target)}")
            entries.append("page_label")
        elif element == "call_start":
            start = -4
            after = 0
            element_lines = wide(f"jal {link}, {self.leaf(link)}")
            entries.append("tail")
        elif element == "close":
            start = -6
            element_lines = wide("addi s4, s4, -1") + wide(f"bne s4, zero, {self.label('head')}")
        elif element == "pair":
            start = -4
            after = 4
            rd = generator.choice(SCRATCH)
            first = generator.choice([f"lui {rd}, {generator.randrange(1 << 20)}", f"auipc {rd}, 0"])
            element_lines = wide(first) + [f"{self.label('page')}:"] + wide(
                f"addi {rd}, {rd}, {generator.randrange(-2048, 2048)}")
            entries.append("page_label")
        elif element == "ret":
            # the function's return lies across the page end, or starts it
            if generator.random() < 0.5:
                element_lines = wide("jalr x0, 0(ra)")
            else:
                text, _ = filler_instruction(generator, 2)
                element_lines = text + [f"{self.label('page')}:"] + rvc("c.jr ra")
                entries.append("page_label")
            after = None

        # head, filler and element
        body = filler(generator, head + start)
        lines = body + [f"{self.label('mid')}:"] + element_lines
        if after is not None:
            lines.append(f"{self.label('tail')}:")
            tail = []
            if element == "branch":
                tail += rvc("c.srli a1, 1")
            tail += filler(generator, even(generator, 0, TAIL_MAX))
            if self.shape == "loop":
                if element != "close":
                    tail += wide("addi s4, s4, -1") + wide(f"bne s4, zero, {self.label('head')}")
                tail += wide("jal x0, dispatch")
            else:
                tail += rvc("c.jr ra") if generator.random() < 0.5 else wide("jalr x0, 0(ra)")
            lines += tail
        self.place(self.end - head, "head", lines)

        # a function's caller, a loop in the same page
        if self.shape == "function":
            caller = filler(generator, even(generator, 0, 0x20))
            caller += wide(f"jal ra, {self.label('head')}")
            caller += filler(generator, even(generator, 0, 0x20))
            caller += wide("addi s4, s4, -1") + wide(f"bne s4, zero, {self.label('caller')}")
            caller += wide("jal x0, dispatch")
            self.place(self.end + CALLER + even(self.generator, 0, 0x40), "caller", caller)

        # entries for the stubs
        call = self.shape == "function"
        self.entries.append((self.label("caller") if call else self.label("head"), False))
        if call:
            self.entries.append((self.label("head"), True))
        self.entries.append((self.label("mid"), call))
        for entry in entries[1:]:
            if entry == "page":
                self.entries.append((f"{self.label('mid')} + 2", call))
            elif entry == "page_call":
                self.entries.append((f"{self.label('mid')} + 2", True))
            elif entry == "page_label":
                self.entries.append((self.label("page"), call))
            elif entry == "tail":
                self.entries.append((self.label("tail"), call))
        self.element = element if second_kind is None else f"{element}:{second_kind}"


def filler_wide(generator):
    while True:
        text, size = filler_instruction(generator, 4)
        if size == 4:
            return text


def stub(site, number, target, call, generator):
    lines = [f"stub{number}:",
             "  andi s4, s1, 15",
             "  addi s4, s4, 1",
             "  srli a1, s1, 17",
             f"  andi a4, s1, {generator.choice([1, 2, 4, 8])}"]
    for register, label in site.setup:
        lines.append(f"  la {register}, {label}")
    if call:
        lines += [f"  jal ra, {target}", "  jal x0, dispatch"]
    else:
        lines.append(f"  jal x0, {target}")
    return lines


def program(name, seed):
    generator = random.Random(seed)
    sites = []
    for number in range(SITES):
        shape = "loop" if generator.random() < 0.65 else "function"
        usable = [(e, w) for e, w, in_loop, in_function in ELEMENTS
                  if (in_loop if shape == "loop" else in_function)]
        element = generator.choices([e for e, _ in usable], [w for _, w in usable])[0]
        site = Site(generator, number, FIRST_SITE + 0x1000 * number, shape)
        site.build(element)
        sites.append(site)

    stubs = []
    targets = [(site, entry, call) for site in sites for entry, call in site.entries]
    assert len(targets) <= TABLE
    for number, (site, target, call) in enumerate(targets):
        stubs.append(stub(site, number, target, call, generator))
    table = [number % len(targets) for number in range(TABLE)]
    generator.shuffle(table)

    lines = [
        f"  # {name}: {SITES} page ends, {len(targets)} entries, {STEPS} dispatches",
        "  .option norelax",
        "  .option rvc",
        "  .text",
        "  .balign 4096",
        "base:",
        "  .globl main",
        "main:",
        "  mv s3, ra",
        f"  li s0, {STEPS}",
        f"  li s1, {generator.getrandbits(63) | 1}",
        "  la s2, entry_table",
        "dispatch:",
        "  beqz s0, finish",
        "  addi s0, s0, -1",
        "  slli t3, s1, 13",
        "  xor s1, s1, t3",
        "  srli t3, s1, 7",
        "  xor s1, s1, t3",
        "  slli t3, s1, 17",
        "  xor s1, s1, t3",
        "  srli t3, s1, 23",
        f"  andi t3, t3, {TABLE - 1}",
        "  slli t3, t3, 3",
        "  add t3, t3, s2",
        "  ld t3, 0(t3)",
        "  jr t3",
        "finish:",
        "  mv ra, s3",
        "  li a0, 0",
        "  ret",
        "",
        ".option norvc",
    ]
    for text in stubs:
        lines += text
    lines.append(".option rvc")
    chunks = sorted(chunk for site in sites for chunk in site.chunks)
    for offset, text in chunks:
        lines += ["", f"  .org base + 0x{offset:x}"]
        lines += [line if line.endswith(":") else "  " + line for line in text]
    lines += ["", "  .section .rodata", "  .balign 8", "entry_table:"]
    lines += [f"  .dword stub{number}" for number in table]
    kinds = ", ".join(f"{s.shape} {s.element}" for s in sites)
    print(f"{name}: {len(targets)} entries; {kinds}")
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
        sys.exit(__doc__)
    with open(sys.argv[2], "w") as out:
        out.write(program(sys.argv[1], int(match.group(1))))
    return 0


if __name__ == "__main__":
    sys.exit(main())
