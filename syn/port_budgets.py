#!/usr/bin/env python3
"""Sets the crossing times of the unit ports in syn/wh_ifu.sdc.

Reads the connections of rtl/wh_ifu.sv and the port paths that synthesis
wrote for every unit in both builds (SYNTH_DIR/UNIT/ports.txt and
SYNTH_DIR/UNIT-small/ports.txt, from `make synth-unit`) under the crossing
times of SDC (syn/wh_ifu.sdc unless given), and gives every net between
units one crossing time, or one for each group of its bits. Several runs at
different budgets can be given, and each path keeps the least delay that one
of them reached.

Paths through several units are joined bit by bit. Beside ports.txt,
syn/port_bits.tcl lists which output bits each input bit of a through path
reaches (port_bits.txt, written when missing). Nets between units connect bit
for bit, and a reader of another width, such as a select or a valid, takes
every bit. A path into a net and a path out of it join only where some bit
of the net is reached by the first and reaches the second in either build.
The bits of a net that the same paths reach and leave by form one group,
written as bit ranges, and a bus whose width differs between the builds is
not split. Every group keeps the delays of its bus, because synthesis gives
them per bus.

A boundary is split so that both sides keep the same share of what is left
over their needs, and no crossing comes before 15% or after 85% of the
period. Where the needs along a path through several units add up to more
than the period, the path is printed with its shortfall, and the shortfall
is given to one unit on it. The units that may take one are the fewest that
can take every shortfall without the budget of any path going below zero,
found by leaving out the units with the least logic on their ports first.
On each path the taker is a unit that already takes one where it can, then
the one whose largest share grows least, then the one with the most budget
to give. The copies of a path on the groups of one net share its relief. A
unit that misses therefore misses by the shortfall of its worst path through
other units, and no window between an input and an output is negative.
Where no single unit on a path can take all of its shortfall, it is shared
out, the largest budget first. The needs are printed last, with every unit
that misses and its worst path.

Usage: port_budgets.py [--write] SYNTH_DIR[=SDC]...
"""

import os
import pathlib
import re
import subprocess
import sys
import textwrap

ROOT = pathlib.Path(__file__).resolve().parents[1]
SDC = ROOT / "syn" / "wh_ifu.sdc"
PERIOD = 2500.0
UNCERTAINTY = 50.0
OUTSIDE = 1000.0  # far side's share at the front end's own ports
WIRE = 60.0  # the layout estimate's wires and port buffers on a port path
MARGIN = 20.0  # kept on every port path, because synthesis does not repeat its delays
LOW, HIGH = 0.15 * PERIOD, 0.85 * PERIOD

# Top-level logic between units: each net and the nets it is made of
GLUE = {
    "ftq_pd_valid": ["uc_pd_valid", "pd_valid"],
    "ftq_pd_ptr": ["uc_pd_valid", "uc_pd_ptr", "pd_ptr"],
    "ftq_pd": ["uc_pd_valid", "uc_pd", "pd"],
    "itlb_dm_req_valid": ["uc_itlb_own", "uc_itlb_req_valid", "ic_itlb_req_valid"],
    "itlb_dm_req_va": ["uc_itlb_own", "uc_itlb_req_va", "ic_itlb_req_va"],
    "itlb_dm_req_hi_fault": ["uc_itlb_own", "uc_itlb_req_hi_fault", "ic_itlb_req_hi_fault"],
    "uq_wr_valid": ["uc_wr_valid", "dec_valid", "uc_ic_wr_en"],
    "uq_wr_uop": ["uc_wr_valid", "uc_wr_uop", "dec_uop"],
    "dec_ready": ["uc_ic_wr_en", "uq_wr_ready", "uc_ic_drop"],
    "ra_ready": ["settings", "ic_ra_ready"],
    "train_ready": ["bpu_train_ready", "ras_train_ready", "cgp_train_ready"],
    "perf": ["ftq_wr_valid", "ftq_wr_ready", "ftq_ovr_valid", "restart", "uc_wr_valid",
             "uq_wr_written", "ic_ev_demand_miss", "ic_ev_pf_issued", "ic_ev_pf_used",
             "ic_ev_pf_dropped", "redirect_in_valid", "redirect", "ras_ev_mismatch",
             "wd_err", "ic_cgp_ev"],
    "reg_err": ["ic_err", "wd_err", "uc_err", "ras_err"],
    "regs_apb_req": ["apb_req", "port_en", "apb_open_q"],
    "xlate_on": ["priv", "satp"],
    "redirect_in_valid": ["redirect_valid", "port_en"],
    "commit_in_valid": ["commit_valid", "port_en"],
    "walk_rsp_in_valid": ["walk_rsp_valid", "port_en"],
    "axi_rvalid": ["m_axi_rvalid", "port_en"],
}
# Ports of the front end and its own top-level flops
OUTSIDE_IN = {"boot_pc", "redirect_valid", "redirect", "commit_valid", "commit",
              "walk_req_ready", "walk_rsp_valid", "walk_rsp", "m_axi_arready",
              "m_axi_rvalid", "m_axi_r", "deliver_ready", "apb_req", "port_en", "apb_open_q"}
OUTSIDE_OUT = {"m_axi_ar", "deliver_uop", "walk_req", "axi_arvalid", "axi_rready",
               "uq_deliver_valid", "itlb_walk_req_valid", "regs_apb_rsp", "regs_err_irq"}


def connections():
    """Edges (driver unit, driver port, reader unit, reader port)."""
    text = re.sub(r"//.*", "", (ROOT / "rtl" / "wh_ifu.sv").read_text())
    instance = re.compile(
        r"\b(wh_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*u_\w+\s*\((.*?)\n\s*\);", re.S)
    connection = re.compile(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)")
    units, directions = {}, {}
    for match in instance.finditer(text):
        module, body = match.groups()
        if module == "wh_reset_sync":
            continue
        units[module] = {
            port: re.findall(r"\b([a-z_]\w*)\b", re.sub(r"\.\w+", "", expr))
            for port, expr in connection.findall(body)}
        source = next(ROOT.glob(f"rtl/*/{module}.sv"))
        header = re.sub(r"//.*", "", source.read_text())
        header = header[:header.index(");")]
        directions[module] = {
            name: kind for kind, name in re.findall(
                r"\b(input|output)\b[^,;]*?\b(\w+)\s*(?:\[[^\]]*\])?\s*(?:,|\n|$)", header)}

    def sources(net):
        if net in GLUE:
            return set().union(*(sources(part) for part in GLUE[net]))
        return {net}

    drivers = {}
    for module, ports in units.items():
        for port, nets in ports.items():
            if directions[module].get(port) == "output":
                drivers[nets[0]] = (module, port)
    edges = []
    for module, ports in units.items():
        for port, nets in ports.items():
            if directions[module].get(port) != "input" or port in ("clk", "rst_n"):
                continue
            for net in nets:
                for source in sources(net):
                    if source in drivers:
                        edges.append((*drivers[source], module, port))
                    elif source in OUTSIDE_IN:
                        edges.append(("outside", source, module, port))
    read = {net for ports in units.values() for nets in ports.values() for net in nets}
    read |= {net for parts in GLUE.values() for net in parts}
    for net, (module, port) in drivers.items():
        if net in OUTSIDE_OUT or net not in read:
            edges.append((module, port, "outside", net))
    return edges


def crossing_times(sdc):
    """Crossing time of every unit port in an SDC file, by unit and port.

    A file without a crossing table gives every port 40% of the period on
    the far side.
    """
    table = crossing_table(sdc.read_text())
    if not table:
        return lambda unit, port, kind: OUTSIDE if kind == "in" else PERIOD - OUTSIDE

    def crossing(unit, port, kind):
        # A bus split into bit ranges is taken at its earliest input and its
        # latest output crossing, so that its delays stay upper bounds.
        times = [time for key, time in table.get(unit, {}).items()
                 if key.split("[")[0] == port]
        if not times:
            return PERIOD / 2
        return min(times) if kind == "in" else max(times)

    return crossing


def crossing_table(text):
    """The crossing table of an SDC text by unit and port, empty if it has none."""
    match = re.search(r"^set crossing \{(\s*\}|.*?^\})$", text, re.S | re.M)
    if not match:
        return {}
    return {unit: dict(zip(body.split()[::2], map(float, body.split()[1::2])))
            for unit, body in re.findall(r"(\w+) \{([^}]*)\}", match.group(1))}


def port_bits(runs, units):
    """Width of every unit port, None where the builds differ, and the bit
    pairs (input bit, output bit) of every through path, by unit, input and
    output, over both builds of every run.

    A folder without port_bits.txt gets one from syn/port_bits.tcl.
    """
    widths, pairs = {}, {}
    for synth_dir, _ in runs:
        for unit in units:
            for folder in (synth_dir / unit, synth_dir / f"{unit}-small"):
                netlist = folder / f"{unit}.v"
                if not (folder / "port_bits.txt").exists():
                    environment = dict(os.environ, STA_TOP=unit, STA_NETLIST=str(netlist),
                                       PORT_BITS_DIR=str(folder))
                    subprocess.run(["sta", "-no_init", "-exit", str(ROOT / "syn" / "port_bits.tcl")],
                                   env=environment, check=True, stdout=subprocess.DEVNULL)
                with netlist.open() as lines:
                    top, declared = False, False
                    for line in lines:
                        top = top or line.startswith(f"module {unit}(")
                        match = re.match(r"\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);", line)
                        if top and match:
                            declared = True
                            key = (unit, match.group(3))
                            width = int(match.group(2) or 0) + 1
                            widths[key] = width if widths.get(key, width) == width else None
                        elif declared:
                            break
                for line in (folder / "port_bits.txt").read_text().splitlines():
                    output, output_bits, port, input_bits = line.split()
                    pairs.setdefault((unit, port, output), set()).update(
                        (bit_in, bit_out) for bit_out in bit_range(output_bits)
                        for bit_in in bit_range(input_bits))
    return widths, pairs


def bit_range(text):
    """Bit numbers of ranges such as 7:7,3:0."""
    bits = []
    for part in text.split(","):
        low, high = sorted(map(int, part.split(":")))
        bits += range(low, high + 1)
    return bits


def needs(runs, units):
    """Least delay that any run achieved on every port and through path, in ps.

    Synthesis works a path only as hard as its budget asks, so the delay of
    a run with room to spare is an upper bound, and the least over runs at
    different budgets is kept.
    """
    least = {}  # (build, kind, key): least delay over the runs

    def keep(key, value):
        least[key] = min(least.get(key, value), value)

    for synth_dir, sdc in runs:
        crossing = crossing_times(sdc)
        for unit in units:
            for build, folder in (("large", synth_dir / unit),
                                  ("small", synth_dir / f"{unit}-small")):
                summary = (folder / "summary.txt").read_text()
                verdict, figure = re.search(
                    r"estimate\s+(met with|missed by) (-?[\d.]+) ps", summary).groups()
                spare = float(figure) if verdict == "met with" else -float(figure)
                for line in (folder / "ports.txt").read_text().splitlines():
                    kind, *fields = line.split()
                    if kind == "in":
                        room = PERIOD - UNCERTAINTY - crossing(unit, fields[0], "in")
                        key = (unit, fields[0])
                    elif kind == "out":
                        room = crossing(unit, fields[0], "out") - UNCERTAINTY
                        key = (unit, fields[0])
                    else:
                        room = (crossing(unit, fields[1], "out")
                                - crossing(unit, fields[0], "in") - UNCERTAINTY)
                        key = (unit, fields[0], fields[1])
                    keep((build, kind, key), min(room - spare, room - float(fields[-1]) + WIRE))

    # both builds must meet
    need_in, need_out, through = {}, {}, {}
    tables = {"in": need_in, "out": need_out, "through": through}
    for (_, kind, key), value in least.items():
        table = tables[kind]
        table[key] = max(table.get(key, value), value)
    return need_in, need_out, through


class Bits:
    """Bit sets of the unit ports, None standing for every bit of a port."""

    def __init__(self, widths, pairs):
        self.widths, self.pairs = widths, pairs

    def reach(self, unit, port_in, port_out, bits):
        """Bits of port_out that the given bits of port_in reach in unit."""
        key = (unit, port_in, port_out)
        if key not in self.pairs or None in (self.widths.get(key[:2]),
                                             self.widths.get((unit, port_out))):
            return None
        return {bit_out for bit_in, bit_out in self.pairs[key] if bits is None or bit_in in bits}

    def used(self, unit, port_in, port_out):
        """Bits of port_in that reach port_out in unit."""
        key = (unit, port_in, port_out)
        if key not in self.pairs or self.widths.get(key[:2]) is None:
            return None
        return {bit_in for bit_in, _ in self.pairs[key]}

    def carry(self, net, reader, bits):
        """Bits of a reader port that the given bits of a net reach. Nets
        between units connect bit for bit, and a reader of another width
        (a select, a valid or an expression) takes every bit."""
        width = self.widths.get(net)
        if bits is None or width is None or self.widths.get(reader) != width:
            return None
        return bits


def meet(first, second):
    """Whether two bit sets share a bit."""
    if first is None and second is None:
        return True
    if first is None or second is None:
        return bool(first or second)
    return bool(first & second)


def constraints(edges, need_in, need_out, through, bits):
    """Rows (unit, a, b, c, label) meaning time[a] - time[b] >= c; "z" is the
    edge. A net whose bits are reached by different through paths, or lead
    into different ones, is split into nodes of the bits that share both."""
    readers, reaching = {}, {}
    for driver, port, reader, reader_port in edges:
        readers.setdefault((driver, port), []).append((reader, reader_port))
        if reader != "outside":
            reaching.setdefault((reader, reader_port), []).append((driver, port))
    paths_out = {}
    for unit, port_in, port_out in through:
        paths_out.setdefault((unit, port_out), []).append(port_in)
    paths_in = {}
    for unit, port_in, port_out in through:
        paths_in.setdefault((unit, port_in), []).append(port_out)

    nodes = {}
    for net, net_readers in readers.items():
        width = bits.widths.get(net)
        if net[0] == "outside" or width is None:
            nodes[net] = [(net, None)]
            continue
        groups = {}
        for bit in range(width):
            sources = frozenset(
                port_in for port_in in paths_out.get(net, [])
                if meet(bits.reach(net[0], port_in, net[1], None), {bit}))
            sinks = frozenset(
                (reader, port_out) for reader in net_readers if reader[0] != "outside"
                for port_out in paths_in.get(reader, [])
                if meet(bits.carry(net, reader, {bit}), bits.used(*reader, port_out)))
            groups.setdefault((sources, sinks), set()).add(bit)
        if len(groups) == 1:
            nodes[net] = [(net, None)]
        else:
            nodes[net] = [((*net, ranges(group)), group) for group in groups.values()]

    rows = []
    for net, net_readers in readers.items():
        if net[0] == "outside":
            rows += [(None, net, "z", OUTSIDE, f"{net[1]} from outside at {OUTSIDE:.0f}"),
                     (None, "z", net, -OUTSIDE, "")]
            continue
        for node, _ in nodes[net]:
            rows += [(None, node, "z", LOW, ""), (None, "z", node, -HIGH, "")]
            if net in need_out:
                rows.append((net[0], node, "z", need_out[net] + UNCERTAINTY + MARGIN,
                             f"{net[0]}.{net[1]} out {need_out[net]:.0f}"))
            for reader in net_readers:
                if reader[0] == "outside":
                    rows.append((None, "z", node, -(PERIOD - OUTSIDE), f"outside at {OUTSIDE:.0f}"))
                elif reader in need_in:
                    rows.append((reader[0], "z", node,
                                 need_in[reader] + UNCERTAINTY + MARGIN - PERIOD,
                                 f"{reader[0]}.{reader[1]} in {need_in[reader]:.0f}"))
    for (unit, port_in, port_out), delay in through.items():
        if (unit, port_out) not in readers:
            continue
        for net in reaching.get((unit, port_in), []):
            for source, source_bits in nodes[net]:
                reached = bits.reach(unit, port_in, port_out,
                                     bits.carry(net, (unit, port_in), source_bits))
                for target, target_bits in nodes[(unit, port_out)]:
                    if meet(reached, target_bits):
                        rows.append((unit, target, source, delay + UNCERTAINTY + MARGIN,
                                     f"{unit}.{port_in} to {port_out} {delay:.0f}"))
    return rows, readers, nodes


def ranges(bits):
    """Bit numbers as Verilog ranges from the top, such as 18:18,13:7."""
    parts, bits = [], sorted(bits, reverse=True)
    for bit in bits:
        if parts and parts[-1][1] == bit + 1:
            parts[-1][1] = bit
        else:
            parts.append([bit, bit])
    return ",".join(f"{high}:{low}" for high, low in parts)


def budget(row):
    """Budget of a row's own path before any shortfall is taken from it."""
    return row[3] % PERIOD - UNCERTAINTY


def describe(runs):
    """The budgets that the runs were made under, for the table's header."""
    even = sum(1 for _, sdc in runs if not crossing_table(sdc.read_text()))
    parts = []
    if even:
        parts.append(f"{even} set{'s' * (even > 1)} of runs with an empty table")
    if len(runs) > even:
        later = len(runs) - even
        parts.append(f"{later} under an earlier table" if even
                     else f"{later} set{'s' * (later > 1)} of runs under an earlier table")
    return " and ".join(parts)


def split(rows, allowed):
    """Relief of every row, taken only by the allowed units, and the printed
    paths; None if those units cannot take every shortfall."""
    rooms = {number: budget(row) for number, row in enumerate(rows) if row[0] in allowed}
    if shortest(rows, rooms)[1] is not None:
        return None
    # the copies of one port path on the bit groups of a split net share its relief
    copies = {}
    for number, row in enumerate(rows):
        if row[0]:
            copies.setdefault((row[0], row[4]), []).append(number)
    relief, takers, log = {}, set(), []
    while True:
        _, cycle = shortest(rows, relief)
        if cycle is None:
            return relief, log
        over = sum(rows[number][3] - relief.get(number, 0.0) for number in cycle) + 0.5
        movable = [number for number in cycle if rows[number][0] in allowed]
        room = {number: rooms[number] - relief.get(number, 0.0) for number in movable}
        whole = [number for number in movable if room[number] >= over]
        if whole:
            def growth(number):
                unit = rows[number][0]
                worst = max([0.0] + [relief.get(other, 0.0) for other, row in enumerate(rows)
                                     if row[0] == unit])
                grown = max(worst, relief.get(number, 0.0) + over)
                return (unit in takers, worst - grown, -grown, room[number])

            taker = max(whole, key=growth)
            shares = {taker: over}
        else:
            shares, left = {}, over
            for number in sorted(movable, key=lambda number: -room[number]):
                shares[number] = min(room[number], left)
                left -= shares[number]
        for number, share in shares.items():
            if share > 0:
                for copy in copies[rows[number][0], rows[number][4]]:
                    relief[copy] = relief.get(copy, 0.0) + share
                takers.add(rows[number][0])
        path = ", ".join(rows[number][4] for number in reversed(cycle) if rows[number][4])
        plain = (sum(rows[number][3] for number in cycle)
                 - MARGIN * len([number for number in cycle if rows[number][0]]))
        names = " and ".join(sorted({rows[number][0] for number, share in shares.items()
                                     if share > 0}))
        log.append(f"# over by {plain:.0f} ps, {over - 0.5:.0f} ps left with the margins, "
                   f"taken by {names}: {path}\n")


def shortest(rows, relief, flip=False):
    """Bellman-Ford on the difference rows: times, or a cycle of row numbers."""
    nodes = {"z"} | {row[1] for row in rows} | {row[2] for row in rows}
    time = dict.fromkeys(nodes, 0.0)
    before = {}
    arcs = []
    for number, (_, a, b, need, _) in enumerate(rows):
        need -= relief.get(number, 0.0)
        arcs.append((b, a, -need, number) if flip else (a, b, -need, number))
    for _ in range(len(nodes) + 1):
        last = None
        for start, end, weight, number in arcs:
            if time[start] + weight < time[end] - 1e-6:
                time[end] = time[start] + weight
                before[end] = (start, number)
                last = end
        if last is None:
            sign = -1 if flip else 1
            return {node: sign * (value - time["z"]) for node, value in time.items()}, None
    for _ in range(len(nodes)):
        last = before[last][0]
    cycle, node = [], last
    while True:
        node, number = before[node]
        cycle.append(number)
        if node == last:
            return None, cycle


def main():
    arguments = [word for word in sys.argv[1:] if word != "--write"]
    if not arguments:
        sys.exit(__doc__)
    runs = []
    for word in arguments:
        folder, _, sdc = word.partition("=")
        runs.append((pathlib.Path(folder), pathlib.Path(sdc) if sdc else SDC))
    edges = connections()
    units = sorted({edge[0] for edge in edges} - {"outside"})
    bits = Bits(*port_bits(runs, units))
    rows, readers, nodes = constraints(edges, *needs(runs, units), bits)

    # fewest units that can take every shortfall, dropping the small ones first
    allowed = set(units)
    for unit in sorted(units, key=lambda unit: sum(budget(row) for row in rows if row[0] == unit)):
        if split(rows, allowed - {unit}) is not None:
            allowed.discard(unit)
    relief, log = split(rows, allowed)
    print("".join(log), end="")
    late, _ = shortest(rows, relief)
    early, _ = shortest(rows, relief, flip=True)

    # crossing time of every port bit, None for the whole port
    times, node_time = {}, {}

    def keep(unit, port, bit_set, time):
        port_times = times.setdefault((unit, port), {})
        for bit in [None] if bit_set is None else bit_set:
            port_times[bit] = max(port_times.get(bit, 0.0), time)

    for net, net_readers in readers.items():
        for node, node_bits in nodes[net]:
            if net[0] == "outside":
                time = OUTSIDE
            else:
                time = (late[node] + early[node]) / 2
                node_time[node] = round(time / 10) * 10
                keep(*net, node_bits, time)
            for reader in net_readers:
                if reader[0] != "outside":
                    keep(*reader, bits.carry(net, reader, node_bits), time)
    table = {}
    for (unit, port), port_times in times.items():
        whole = port_times.pop(None, 0.0)
        by_bit = {bit: round(max(time, whole) / 10) * 10 for bit, time in port_times.items()}
        ports = table.setdefault(unit, {})
        if len(set(by_bit.values())) < 2:
            ports[port] = round(max([whole, *port_times.values()]) / 10) * 10
            continue
        for time in sorted(set(by_bit.values())):
            ports[f"{port}[{ranges(bit for bit in by_bit if by_bit[bit] == time)}]"] = time

    # expected shortfalls and negative windows
    def time_of(node):
        if node == "z":
            return 0.0
        return OUTSIDE if node[0] == "outside" else node_time[node]

    worst = {}
    for unit, a, b, need, label in rows:
        if unit:
            spare = time_of(a) - time_of(b) - need + MARGIN
            if spare < worst.get(unit, (0.0, ""))[0]:
                worst[unit] = (spare, label)
            if a != "z" and b != "z" and time_of(a) - time_of(b) - UNCERTAINTY < 0:
                print(f"# negative window {time_of(a) - time_of(b) - UNCERTAINTY:.0f} ps: {label}")
    for unit, (spare, label) in sorted(worst.items()):
        print(f"# {unit} short by {-spare:.0f} ps: {label}")

    header = textwrap.wrap(
        "with each run's folder and the SDC it was synthesized under. An empty table "
        "(set crossing {}) times every port at 40% of the period. This table comes from "
        f"{describe(runs)}.", 75)
    lines = [
        "# Generated by syn/port_budgets.py, do not edit. To set the crossing times",
        "# again, synthesize every unit in both builds (make synth-unit) and run",
        "#   syn/port_budgets.py --write SYNTH_DIR=SDC...",
        *(f"# {line}" for line in header),
        "set crossing {"]
    for unit in sorted(table):
        lines.append(f"  {unit} {{")
        line = "   "
        for port, time in sorted(table[unit].items()):
            item = f" {port} {time}"
            if len(line) + len(item) > 78:
                lines.append(line)
                line = "   "
            line += item
        lines += [line, "  }"]
    lines.append("}")
    block = "\n".join(lines) + "\n"
    if "--write" in sys.argv[1:]:
        text = SDC.read_text()
        marker = "# Generated by syn/port_budgets.py"
        start = text.index(marker if marker in text else "set crossing {")
        table = re.compile(r"^set crossing \{(\s*\}|.*?^\})\n", re.S | re.M)
        end = table.search(text, start).end()
        SDC.write_text(text[:start] + block + text[end:])
    else:
        print(block, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
