# Wetterhorn-IFU

Wetterhorn-IFU is a decoupled RV64GC instruction front end in SystemVerilog. A
branch prediction unit with a uBTB, a main BTB, a TAGE direction predictor, an
ITTAGE indirect predictor and a return stack backed by a shadow call stack
runs ahead of fetch and fills a fetch target queue. Fetch drains it through an
ITLB, a non-blocking instruction cache with an AXI4 fill port, a predecoder
and aligner and a multi-wide decoder with fusion, or from a micro-op cache
built from the decoder's output, and writes a micro-op queue whose read side
is the delivery port. FTQ run-ahead and a call-graph
prefetcher fill the I-cache ahead of demand. Recovery control owns every flush
and restart, and an APB register block holds the settings, an error log and
event counters.

```
 redirect, commit --> recovery --> flush and restart to every unit
 bpu (uBTB, BTB, TAGE, ITTAGE) <--> ras (speculative stack, shadow call stack)
 bpu --> ftq --+--> uop cache ---------------------------------+
               +--> itlb + icache --> aligner --> decoder ---+--> uop queue --> delivery
               +--> run-ahead ------+
 bpu calls --> call-graph prefetcher +--> icache MSHRs --> AXI4 read
 ftq retired blocks --> training of bpu, ras, call-graph prefetcher
 APB --> regs (settings, error log, counters) --> err_irq
```

Two builds ship, selected by the file list: `rtl/wh_ifu_large.f` (32-byte
window, 6-wide decode, 8 micro-ops per cycle, 64 KB 8-way I-cache, 16 MSHRs,
48-entry FTQ and ITLB, six tagged TAGE tables, 32-entry RAS over a 512-entry
shadow stack, 2,048 call-graph entries) and `rtl/wh_ifu_small.f` (16 bytes, 3,
4, 32 KB 4-way, 8 MSHRs, 24-entry FTQ, 32-entry ITLB, four tagged tables, 16
over 128, 512). Both target 400 MHz in ASAP7. The interface is specified in
[doc/interface.rst](doc/interface.rst), the microarchitecture in
[doc/architecture.rst](doc/architecture.rst), the reviews in
[doc/design_review.rst](doc/design_review.rst) and the test plan in
[doc/test_plan.rst](doc/test_plan.rst). The C register header is
`sw/wh_ifu_regs.h`.

## Release 1.0

Release 1.0 holds every unit and feature of the requirements in both builds.
Its sign-off was run on the RTL of the release. This version changes the
call-graph prefetcher's table (one entry per calling function) and its
walker (a restart at every backend redirect, a lookahead of up to 16 trail
entries, two line pairs a request), gives every return-stack frame its
call's target and holds 16 committed frames in flops for the walker, widens
the I-cache's prefetch path to four lines a cycle, lets the micro-op path
redirect early as predecode does, and mends a set of front-end defects at
page and block ends, in fusion, in the shadow stack, the watchdog and the
reset ports. The unit constraints now split every boundary's period between
its two sides and time the reset release. The layout table says which rows
are of which RTL. The tables below give each target beside its measured
figure and the make target that measured it. The known issues list the
targets that are missed and the limits of the checks. None of them is a
wrong micro-op, a data corruption or a hang.

### Features

- 64-entry zero-bubble uBTB, and a block-keyed main BTB (8K entries, 4-way)
  that overrides it in the second cycle, with far targets through a region
  table.
- TAGE direction predictor (bimodal base and six tagged tables up to 256 bits
  of global history, four in the small build) and ITTAGE indirect target
  predictor (four tagged tables), overriding in the third cycle, with global,
  path and folded histories restored from per-block checkpoints.
- Return stack: 32 speculative slots linked in allocation order, checkpointed
  per block, over a 512-entry shadow call stack of committed state that
  refills underflow, checks every committed return, logs a mismatch and
  resynchronizes after an unwind or a longjmp. Every frame keeps its call's
  target, and two read ports give the prefetcher's walker and the BPU's call
  report a frame's return address, target and the frame below. The walker
  finds 16 committed frames (8 small) in flops below each side's top.
- 48-block FTQ with BPU, prefetch, fetch and commit pointers, retire-through
  commit, checkpoints in two one-port banks, and FTQ run-ahead line requests.
- 48-entry fully associative ITLB, Sv39 and Sv48 with every page size, M/S/U
  checks, one demand walk, SFENCE.VMA by address and ASID, and a defined
  result for overlapping mappings.
- 64 KB 8-way I-cache, VIPT, one access per block across a line boundary, tag
  and data parity, tree PLRU, 16 MSHRs with way reservation (the victim
  cleared at the reservation), merging, stale fills after FENCE.I, and AXI4
  fills in two 256-bit beats. Its prefetch path checks up to four lines of
  one page a cycle (one translation a request, a filter lookup a pair, probe
  tags banked by VA[7:6]) and refreshes the replacement state of a line found
  present.
- Call-graph prefetcher: a 2,048-entry table of calling functions, each
  entry a part of one function's call list with the callee and return-site
  footprints of up to three calls, learned at commit from the retired
  blocks; a walker that runs ahead of the BPU through those lists with a
  lookahead stack, steps over leaf calls a cycle each, climbs to the callers
  by the call targets of the return stack's frames, and keeps a trail of
  calls and placeholders by depth checked against the predicted calls, up
  to 16 entries ahead (8 small), and restarts at every backend redirect from
  the restored return stack's top frame; requests of two line pairs;
  useful-bit replacement, and an accuracy throttle that never closes below
  one MSHR.
- Micro-op cache of 4,096 micro-ops (8-way, 8 per line, physically tagged,
  parity on every line), built from the decoder's output, looked up at the
  restart point, checked against the block's prediction with an early
  redirect of its own for a direct transfer the prediction missed, inclusive
  of the I-cache, with hysteresis between the two delivery paths.
- Predecode of the whole window, split instructions across blocks, lines and
  pages, the restart point, compaction from two blocks, and early redirects.
- 6-wide RV64GC decode (RV64IMAFDC, Zicsr, Zifencei) into the micro-op
  format, with six fusion idioms.
- Recovery of every redirect source, FENCE.I, SFENCE.VMA, and a watchdog
  whose limit has a floor of 64 cycles.
- APB4 register block with enables, watchdog limit, error log and counters.

### Results

Figures from the simulator runs of `make test`, unless the last column names
another target. Accuracy is measured after the first quarter of the program.

| Figure | Target | Measured | Make target, test |
|---|---|---|---|
| Redirect to first micro-op, I-cache hit | at most 10 cycles | every classified I-cache hit of every front-end run within 10 cycles | `make test`, the port checker in every front-end test |
| Redirect to first micro-op, micro-op cache hit | at most 6 cycles | every classified hit of every front-end run within 6 cycles (5 for the control-flow program, 17 of 17, and for the early-redirect programs, 24 to 40 hits a run); calls_redirect_latency_uc_large has no classified hit | `make test`, cfi_redirect_latency_uc_large, uc_early_*, and the port checker in every front-end test (calls_redirect_latency_uc_large known) |
| Loop with a taken branch every 8 instructions, large | at least 5.0 micro-ops per cycle from the micro-op cache | 7.45 over the whole run with the switch from the I-cache path (7.44 under Verilator); 7.21 to 7.22 from the micro-op cache at six placements in a line, 99.9% of the micro-ops from it | `make test`, kernel8_rate_large, kernel8_at*_uc_large |
| Same loop, small build | none in the requirements; 3.68 micro-ops per cycle and 74% from the micro-op cache by the stage tables for this program | 2.66, 74.8% from the micro-op cache | `make test`, kernel8_rate_small (known) |
| Straight-line code, large | none | 5.34 | `make test`, straight_large |
| Straight-line code, small | none | 1.59 (72 demand misses in 1,784 cycles) | `make test`, straight_small |
| Returns predicted, recursion to depth 400, large | at least 99% | 99.57% | `make test`, recurse_returns_large |
| Returns predicted, recursion through five call sites chosen by data, to depth 400, large | at least 99% | 99.92% | `make test`, recurse_sites_large |
| Returns predicted inside the shadow stack's window, recursion to depth 600 | at least 99% | 100.0% large, 99.92% small | `make test`, deep_large, deep_small |
| Mispredicted branches, branches whose outcomes repeat every eight iterations (correlate) | at most 5% | 0.43% large, 0.41% small (23.4% and 22.9% with TAGE off) | `make test`, correlate_large, correlate_small |
| Mispredicted branches, loops with trip counts up to 32 | at most 5% | 3.61% large, 1.74% small (10.9% and 12.1% with TAGE off) | `make test`, trips_large, trips_small |
| Mispredicted dispatch jumps, bytecode interpreter in its own handler layout | at most 10% | 0.33% large, 0.0% small (94.7% and 95.0% with ITTAGE off). ITTAGE's path history keeps bits 4:1 of each taken transfer's address, so handlers whose jumps share those bits are not told apart | `make test`, interp_large, interp_small |
| Demand misses removed by the call-graph prefetcher, acceptance program, 2,000 functions in a random recursive tree, large | at least 60% | 34.5% (3,569 with it, 5,449 without) | `make test`, callgraph_deep2000_miss_reduction_large (known) |
| Same, 500 functions, small | at least 60% | 73.8% (1,271 and 4,848) | `make test`, callgraph_deep500_miss_reduction_small |
| Same, small build, 2,000 functions over four of its I-caches (the requirements' shape) | at least 60% | 9.0% (16,138 and 17,743) | `make test`, callgraph_deep2000_128_miss_reduction_small (known) |
| Same, first 2,000-function program over four I-caches | at least 60% | 15.7% large (5,534 and 6,564); 8.3% small (17,430 and 19,009) | `make test`, callgraph256_miss_reduction_large, callgraph128_miss_reduction_small (known) |
| Same, small build, first 500-function program over four of its I-caches | at least 60% | 54.2% (2,417 and 5,273) | `make test`, callgraph_s500_miss_reduction_small (known) |
| Call-graph prefetches used | at least 50% | 87.2% large and 95.1% small on the acceptance programs; 67.9% small on the 2,000-function program over four small I-caches; 87.0% and 65.8% on the first 2,000-function program; 97.2% on the first 500-function program | `make test`, callgraph_deep2000_cgp_on_large, callgraph_deep500_cgp_on_small, callgraph_deep2000_128_cgp_on_small, callgraph256_cgp_on_large, callgraph128_cgp_on_small, callgraph_s500_cgp_on_small |
| Clock, unit synthesis estimate with wires | 2,500 ps | under the port budgets of `syn/wh_ifu.sdc`, met by wh_regs (+4 ps large, +10 ps small), wh_itlb (+2, +8), wh_decoder (+3, +2), wh_aligner (+30, +6), wh_uop_queue (+5, +2), wh_cgp (+14, +59) and the small wh_ftq (+1); missed by wh_recovery (-191, -174), wh_ras (-388, -358), wh_bpu (-207, -167), wh_uop_cache (-228, -173), wh_icache (-67, -31) and the large wh_ftq (-23), each on a port path (known issues, Sign-off) | `make synth-unit UNIT=...` |
| Clock, whole large design, synthesis estimate with wires | 2,500 ps | on the release's RTL, not run again on this version: met with 54 ps to spare (+54.5 ps, the BPU's P2 register to recovery's `point_off_q`); 809,153 cells, 263,999 µm² | `make synth` |
| Clock, whole small design, synthesis estimate with wires | 2,500 ps | on the release's RTL, not run again on this version: met with 2 ps to spare (+2.0 ps, BTB RAM to the micro-op cache's U1 register `u1_next_adv_q`); 501,402 cells, 117,158 µm² | `make synth SYNTH_BUILD=small` |
| Line and branch coverage of the RTL, both builds | 90% each | 99.6% of 6,780 lines, 99.2% of 2,012 branches, 46 of 46 cover points | `make coverage` |
| `.ci/run` on 8 cores | about 30 minutes | 22 minutes (1,319 s wall, 7,973 s of processor time) for `make ci` on a clean clone of this version; a second run took 31 minutes, 900 s of it one mutant that ran to the unit time limit (the return-stack bench now stops on a training record not taken in 1,000 cycles) | `make ci`, `.ci/run` |

### Layout and gate level

Every unit is laid out on its own, in both builds, from one configuration
(`syn/config.mk`) and one constraint file (`syn/wh_ifu.sdc`), by the steps of
`make pnr`: `synth-unit`, `pnr-unit` and the release check (the small build
with `SYNTH_BUILD=small`). The check asks for every net routed, no router DRC
violation, no negative setup or recovery slack at the slow corner (WC) and
no negative hold or removal slack at the fast corner (BC) with the extracted
wires of the final route, and the routed netlist proved equal to the RTL.
The clock tree column gives the earliest and latest arrival of the unit's
own routed tree at WC, and the last column the reset of the routed netlist
from X (`make pnr-gate`).

The unit constraints time every port against a virtual clock with 200 ps of
source latency, which stands for the neighbouring units' tree. We give each
net between two units one crossing time after the clock edge: the driver
must deliver by then and every reader takes its input from then, so the
output and input delays of a boundary add up to the period. Each side keeps
its own 50 ps of setup uncertainty, which leaves that much for the wire
between the units. The crossing times in `syn/wh_ifu.sdc` are generated by
`syn/port_budgets.py` from the port paths that synthesis measured on both
sides in both builds (`ports.txt` of `make synth-unit`) under the previous
table, and the generated section of the SDC gives the command. Each boundary
is split so that both sides keep the same share of what is left over their
needs. Ports that the interface makes combinational through a unit, such as
the flush and restart broadcast through recovery, the FTQ's write bypass and
the I-cache's demand translation, get the time left between the crossings on
their two sides. These paths are joined bit by bit from the netlists
(`syn/port_bits.tcl`), so a path into a net and a path out of it add up only
where they share a bit, and a bus whose bits lead into different paths gets
one crossing time per group of bits (the valid bit of `restart` apart from
its address fields).
Where the needs along such a path add up to more than the period, the
shortfall is given to one unit on it, out of the fewest units that can take
every such shortfall without a negative budget on any path. That unit
misses by the shortfall of its worst path and no more, and the path is a
known issue. The front end's own ports leave 40% of the period to the far
side.

For hold, the reader covers the boundary. A driver's outputs may change
from 50 ps before the port clock (output minimum +50 ps), and a reader takes
its inputs as changing from then (input minimum -50 ps). A unit's own tree
reaches its flops about 100 ps after the edge at the fast corner, against
the 200 ps of port clock latency, so holding at the driver would need delay
cells on its outputs. In each unit, `rst_n` is the synchronizer's output and
is timed as an input at 40% of the period with the same minimum, so every
layout checks recovery and removal at its registers and every unit leaves
reset at the same edge. Only the whole design's reset into the synchronizer
is a false path.

This version changed the RTL of every unit but wh_itlb, wh_decoder,
wh_uop_queue and wh_regs, and the constraints of all of them. Four rows of
the table are of this version's RTL: wh_bpu in both builds and the large
wh_uop_cache, laid out under an earlier split of the port budgets, and the
large wh_recovery under the final one. All four miss setup on port paths
(known issues, Sign-off). The other rows are of the previous version's
layouts under its port budgets of 40% of the period at every port, which
the new budgets replace, and stand until the units are laid out again. Of
those, the large wh_bpu missed setup by 37.0 ps from the P2 register to
`ftq_wr_valid` (the FTQ write no longer waits on P2's compare), the large
wh_icache by 41.6 ps from `flush` into F2's tag register (a flush no
longer reaches F2's data registers), and the large wh_cgp's equivalence
check ended undecided with budgets of 1,800 s and 3,600 s.

| Unit | Build | Routed cells | Setup, WC | Hold, BC | Clock tree, WC | Routed netlist from X |
|---|---|---|---|---|---|---|
| wh_bpu | large | 124,520 logic (338,033 in all) | **-709.0 ps** | **-2.2 ps** | 294 to 339 ps | pass, with traffic |
| wh_bpu | small | 119,536 logic (294,337 in all) | **-700.9 ps** | **-1.5 ps** | 233 to 269 ps | not run |
| wh_ras | large | 76,000 | +23.7 ps | +5.7 ps | 220 to 259 ps | pass, with traffic |
| wh_ras | small | 54,214 | +37.9 ps | +0.7 ps | 190 to 218 ps | pass, with traffic |
| wh_ftq | large | 62,148 | +208.9 ps | +18.2 ps | 166 to 301 ps | pass, with traffic |
| wh_ftq | small | 55,546 | +196.9 ps | +13.5 ps | 196 to 286 ps | pass, with traffic |
| wh_cgp | large | 44,649 | +199.3 ps | +6.4 ps | 215 to 254 ps | pass, with traffic (equivalence not proved) |
| wh_cgp | small | 39,869 | +250.2 ps | +9.8 ps | 138 to 207 ps | pass, with traffic |
| wh_itlb | large | 34,141 | +338.0 ps | +5.4 ps | 176 to 200 ps | pass, with traffic |
| wh_itlb | small | 22,833 | +513.5 ps | +6.7 ps | 184 to 202 ps | pass, with traffic |
| wh_icache | large | 270,576 | **-41.6 ps** | +10.4 ps | 425 to 496 ps | not run |
| wh_icache | small | 137,767 | +88.4 ps | +11.6 ps | 277 to 328 ps | pass |
| wh_aligner | large | 36,972 | +213.6 ps | +1.7 ps | 178 to 195 ps | pass |
| wh_aligner | small | 22,916 | +310.1 ps | +2.9 ps | 173 to 192 ps | pass |
| wh_decoder | large | 30,712 | +208.4 ps | +0.9 ps | 174 to 193 ps | pass, with traffic |
| wh_decoder | small | 14,065 | +217.6 ps | +6.1 ps | 179 to 198 ps | pass, with traffic |
| wh_uop_cache | large | 325,073 | **-167.7 ps** | +7.1 ps | 361 to 406 ps | not run |
| wh_uop_cache | small | 195,845 | +74.3 ps | +12.8 ps | 331 to 381 ps | pass, with traffic |
| wh_uop_queue | large | 81,678 | +103.9 ps | +14.9 ps | 216 to 241 ps | pass, with traffic |
| wh_uop_queue | small | 32,407 | +126.0 ps | +15.3 ps | 169 to 191 ps | pass, with traffic |
| wh_recovery | large | not recorded | **-163.3 ps** | +5.4 ps | not recorded | not run |
| wh_recovery | small | 2,088 | +42.1 ps | +10.5 ps | 184 to 195 ps | pass |
| wh_regs | large | 7,821 | +298.4 ps | +3.8 ps | 181 to 195 ps | pass, with traffic |
| wh_regs | small | 7,907 | +308.6 ps | +6.3 ps | 177 to 196 ps | pass, with traffic |

Settings beyond the common ones, each for a unit whose first layout failed:

- Hold is repaired 5 ps past zero (`HOLD_SLACK_MARGIN`), because the
  extracted wires of the final route took back up to 4.1 ps of what repair
  had met. The small wh_cgp aims 25 ps past zero: its fast-corner tree
  arrived 13.5 ps earlier after the final route than in repair, and left a
  register-to-port path (`out_va_q[29]` to `cgp_req[30]`) 0.5 ps short with
  5 and 10 ps margins. wh_bpu aims 25 ps past zero too, after its first
  layouts of this version missed hold by 7.1 ps large and 8.5 ps small on
  the final route's wires.
- The register files of wh_icache, wh_ras and wh_uop_cache carry their pins
  on one edge. Scripts in `syn/` place them in rows or columns with every
  pin edge facing standard cells, at an offset from the M5 tracks that
  routes at the pins. With the default macro placement, the large wh_ras
  left 779 router violations at the pin edges of its shadow register files.
  The micro-op cache's columns each hold one data tile of every way, because
  columns of one way sent every data bit across the core and left the global
  route 197,000 tracks short. It is placed at a density of 0.40, because at
  0.60 hold repair found no room for its buffers beside the registers that
  take the ports and ended at -136.1 ps.
- The large wh_bpu is laid out at 55% utilization with its clock pin at the
  middle of the top edge. Its RAM macros are 82% of its area, so the default
  40% left the rows 12% full, the clock pin landed at a corner, and the tree
  arrived 496 ps late at the worst register. That layout missed setup by
  159.4 ps from the P2 block start to `ras_ovr_valid`, although the same
  logic meets with about 137 ps to spare on a tree that arrives at 200 ps.
- The large wh_ras met setup after one RTL change: the restored checkpoint's
  lookup in the held shadow entries now passes one choice on its way to
  `ras_ckpt`, instead of three in a row.

The routed small I-cache's netlist passes its gate bench. The large
I-cache's failing layout was not run through it. The I-cache's RTL lost one
unused signal after these layouts, which changes no logic, and the
equivalence of its routed netlists was proved against the RTL before that.

`make pnr-gate UNIT=wh_NAME` runs a unit's routed netlist from unknown
register values in the simulator, with the bench `syn/gate/tb_NAME_gate.sv`,
and checks that every control output is known from the reset edge on and
every payload whose valid is high. Benches marked "with traffic" then drive
known traffic and check it against their own expectations. With
`GATE_NETLIST=synth` the same bench runs on the netlist of `synth-unit`.
Every unit's bench passes on its netlist of synthesis in both builds, and
`make pnr-gate UNIT=wh_ifu GATE_NETLIST=synth` runs the reset of the whole
design:

| Netlist of synthesis | Result | Make target |
|---|---|---|
| every unit, both builds | pass | `make pnr-gate UNIT=wh_NAME GATE_NETLIST=synth GATE_VERILATOR=no` |
| wh_ifu, large | pass: 67 cycles checked, 24 fills, 268 micro-ops delivered | `make pnr-gate UNIT=wh_ifu GATE_NETLIST=synth GATE_VERILATOR=no` |
| wh_ifu, small | pass: 67 cycles checked, 6 fills, 96 micro-ops delivered | the same with `SYNTH_BUILD=small` |

These gate-level runs of the whole design, and `make gate-top` below, were
made on the release's RTL and were not run again on this version. The whole
design's bench answers every fill with a line of NOPs and checks the
delivered micro-ops too. `make gate-top` runs one front-end test of
`dv/tests/list` on the whole design's netlist from `make synth`, from X, in
place of the RTL. The bench is then built with `WH_GATE_LEVEL`, which leaves
out the RAM flips, the prefetcher's miss monitor and the bound assertions of
`formal/sva`, and its port checker watches the netlist's ports. Results, each
with the same cycle count as the RTL run:

| Netlist and test | Result | Make target |
|---|---|---|
| large, straight_large | pass, 850 cycles, 2,189 of 2,189 trace entries matched (50 s, 1.8 GB peak) | `make gate-top` |
| large, loops_reset_large | pass, 25,840 cycles with three resets in traffic (313 s, 2.3 GB peak) | `make gate-top GATE_TEST=loops_reset_large` |
| small, straight_small | pass, 1,784 cycles (38 s, 1.1 GB peak) | `make gate-top SYNTH_BUILD=small` |

The gate-level runs above leave out the Verilator build of their benches,
which takes over an hour on a netlist of 80,000 cells. It was run on
wh_regs and wh_recovery in both builds, on their routed and synthesized
netlists, where it passed, and once on the large aligner.

### Known issues

Failing tests stay in `dv/tests/list` with a `known` line that names the
check it excuses and gives the reason, and `make ci` reports them without
failing. Any other failing check of such a run fails it. Every known failing
test fails on a latency or a figure, none on a wrong micro-op or a hang.

Targets missed:

- The call-graph prefetcher misses the 60% target on the large build's
  acceptance program and on the small build's program of the requirements'
  shape. On the large acceptance program (2,000 functions in a random
  recursive tree, 2,399 call sites) it removes 34.5% of the demand misses
  (3,569 with it, 5,449 without). On the small build's acceptance program
  (500 functions, sized to its 512-entry table) it removes 73.8% (1,271 and
  4,848), which meets the target, but on a 2,000-function program over four
  small I-caches only 9.0% (16,138 and 17,743), because the small table
  holds about a quarter of that program's calling functions. On the earlier
  programs it removes 15.7% large (5,534 and 6,564) and 8.3% small (17,430
  and 19,009) of the first 2,000-function program, and 54.2% (2,417 and
  5,273) of the 500-function program sized to the small table. 87.2% of its
  prefetches are used large and 95.1% small on the acceptance programs
  (callgraph*_miss_reduction_*, callgraph*_cgp_on_*, simulator runs of
  `make test`). The restart at a backend redirect, the lookahead of 16
  trail entries, the next part read in the cycle of a part's last step and
  requests of two line pairs each gained a little, and the microarchitecture
  notes (section Lead) give each change with its figure. In the measurement
  window of the last tuning run (33.4%, 3,559 and 5,347), 14,429 of the
  31,449 requested lines were
  fetched before their fill arrived. The I-cache's call-graph port turned a
  request away in 38% of the window's cycles, so the walker waited on a full
  footprint queue about a quarter of the time, fell behind the BPU and
  restarted with an empty trail (2,066 times in the window). The walker
  takes a leaf slot a cycle and a descent or continuation part in one more,
  but a pop still takes a cycle and a climb four, so the plan's rule of a
  walker faster than the BPU is met for leaf calls only.
- The walker restarts at a predicted call that finds the trail empty. When
  the BPU predicts the same call every third cycle from an empty trail (a
  tight loop around one call), every call restarts the walker and nothing is
  issued. A probe of the prefetcher bench, not in the list, saw no request in
  200 such calls; every sixth cycle works. Up to two requests of the older
  walk can still be sent after the call that restarts the walker
  (microarchitecture, section Walk numbers).
- The footprints in the walker's queue still carry a walk number, which
  nothing reads, because a restart empties the queue instead.
- Probe refresh often finds no free cycle: on the large acceptance run 7,142
  of about 24,000 refreshes were dropped after their 4-cycle window, because
  demand touches the replacement state almost every cycle.
- The release check (`make pnr` steps, section Layout and gate level) was
  run on this version for three units only, and each misses setup under the
  new port budgets: the large wh_bpu by 709.0 ps and the small one by
  700.9 ps, the large wh_uop_cache by 167.7 ps, and the large wh_recovery by
  163.3 ps, every one on a path to or from a port. The other units were not
  laid out again, and the large wh_cgp's equivalence check was left
  undecided twice on the release's RTL. The layout table gives the rest.
- Six units miss 2,500 ps in their synthesis estimates under the new port
  budgets (`make synth-unit`), each on a port path that is part of a
  cross-unit path over the period (see Sign-off). On their own logic the
  large wh_ras also misses by 13 ps (4 ps small) under the earlier budgets,
  from the restored top's allocation number through the slot select to
  `ras_ckpt`, after two attempts this version (-22 ps and -13 ps, against
  -30 ps once the walker's 16 committed frames were added).
- A redirect to a micro-op cache hit must reach the queue within 6 cycles.
  The port checker classifies every redirect of every front-end test from the
  ports and the bench's own records (interface specification, section
  Redirect latency) and checks the micro-op cache class
  (`redirect-latency-uc`) and the I-cache class (`redirect-latency-ic`)
  apart. With the micro-op path's early redirect, every classified micro-op
  cache hit of every front-end run meets 6 cycles, among them the nine runs
  that had hits at 9 cycles and the new early-redirect programs (uc_early_*,
  5 cycles). calls_redirect_latency_uc_large still fails for want of a
  sample, because three of its sets see more line starts than ways and the
  specification leaves the victim choice open. A block whose lookup met an
  ITLB miss is not built in that pass, and the checker follows that now.
- The micro-op cache's line build closes at most two lines a cycle, so a
  third line closed in one decode group (a full line, a one-micro-op line
  after it and the next block's line) is dropped (microarchitecture, section
  Micro-op cache). A later lookup of that line misses and the block takes
  the I-cache path.
- An early redirect from a probe costs about 2 cycles on its target block,
  because the handover refetch drops the I-cache path's copy of the
  redirecting block. A fused AUIPC and JALR that the return-stack hints make a
  return still misses the micro-op cache.
- The small build's loop kernel runs at 2.66 micro-ops per cycle
  (kernel8_rate_small, in both simulators), below the 3.68 that the stage
  tables give for the program (microarchitecture, section Loop kernel rate,
  small build), so the run is known on its rate check (`delivery-rate`).
  74.8% of its micro-ops come from the micro-op cache, above the 74%
  asserted. The first loop runs at 3.35 instead of 4.0, because the 24-entry
  FTQ holds 23 or 24 blocks in every cycle of it (full in 16.3% of cycles),
  20.0 of them between fetch and commit and 3.2 waiting for training: the
  backend model completes each instruction 2 to 20 cycles after delivery and
  commits in order. With completion in 2 to 4 cycles (`+complete_max=4`, a
  probe that is not in the list) it runs at 4.00. The second loop runs at
  1.35 instead of 2.67. Five of its lines fall in one set of four ways, and
  after the UC_ENTER hits the I-cache path still owes about 9 blocks, so
  micro-op mode starts near the line the set has just lost and misses within
  two lookups. Three passes take 89 cycles, 47 of them idle at four path
  switches. With UC_ENTER at 15 the second loop runs at 2.95 (probe).
- coroutine_small takes 13 cycles under the simulator from a mispredict
  redirect at cycle 355 to its first micro-op at `main_side` (0x8000008a),
  whose line is filled, against the 10 of an I-cache hit (9 under
  Verilator). The target block starts with a co-routine return, which
  pushes, and all 16 slots of the small build's return stack hold calls
  that the stack has not yet seen commit, so P1 holds the block in cycles
  356 to 359. The stack learns of commits only from the training stream.
  The oldest of those calls, in block 0x15, committed at cycle 338, but the
  FTQ keeps its youngest retired block off the training stream until a
  younger one retires. That happened with the commit in the redirect's own
  cycle, and the record freed a slot for cycle 360. From P1 on, the path
  takes the 8 cycles of the stage tables. The latency limits assume a free
  FTQ entry (interface, Redirect latency) and do not mention the return
  stack, so the checker counts the case correctly.
- The micro-op cache's line build does not build a block that saw more than
  eight I-cache line drops while its micro-ops were in flight, or whose own
  miss evicted a line of its set. That costs a pass on the I-cache path, not
  a wrong micro-op.

Sign-off:

- The gate-level runs of the whole design use the netlist of synthesis, which
  has no layout, and the cell models without timing. No routed netlist of
  the whole design exists, because the units are laid out one by one. On a
  netlist the front-end bench checks the ports and the micro-op stream only,
  without the invariants of `formal/sva`. The Verilator half of the
  gate-level runs was left out for every unit but wh_regs and wh_recovery.
- The whole small design meets 2,500 ps in its synthesis estimate by 2 ps,
  from a BTB RAM output through the micro-op cache's lookup to its U1
  register (`make synth SYNTH_BUILD=small`). Its timing analysis after
  synthesis, with ideal clocks and no wires, shows -261.3 ps (-176.9 ps
  large) from `redirect_valid` into the FTQ's metadata RAM, and -20.4 ps of
  hold in both builds from the predictor training queue into the TAGE and
  ITTAGE RAM pins, both before repair. `make synth` took 18 minutes small
  and 28 minutes large.
- Thin margins in the unit synthesis estimates under the new budgets:
  wh_itlb meets 2,500 ps by 2 ps, wh_decoder by 3 ps (2 ps small), wh_regs
  by 4 ps, wh_uop_queue by 5 ps (2 ps small) and the small wh_ftq by 1 ps.
- Some paths through several units need more than the 2,500 ps period on
  their two sides together, and the RTL must be changed for them. The port
  budgets give each shortfall to one unit, which then misses by it. The
  figures are the needs that synthesis measured in both builds, with each
  side's setup uncertainty:
  - the FTQ's write bypass into the demand fetch, from the return stack's
    checkpoint through the BPU and the FTQ into the micro-op cache, 567 ps
    over (337 ps from the BPU's `ftq_wr_block`), and on through the
    micro-op cache's demand translation into the ITLB, 423 ps over (436 ps
    from the FTQ's checkpoint read);
  - the BPU's override into recovery's flush broadcast, from `ftq_ovr_valid`
    through the micro-op cache's `ic_wr_en` to the decoder's `uop_ready`,
    508 ps over;
  - the restart loop, from `redirect` through recovery's restart, the BPU's
    override and the flush, the micro-op cache's write and the micro-op
    queue back into recovery, 531 ps over (340 ps from the micro-op cache's
    refetch), and from `redirect` through the flush into the I-cache,
    380 ps over;
  - the I-cache's `uc_inval` into the micro-op cache, 236 ps over, and the
    return stack's `train_ready` into the FTQ, 120 ps over.

  Under these budgets the unit estimates miss by 191 ps in wh_recovery
  (174 ps small, `redirect_valid` to `flush`), 388 ps in wh_ras (358 ps
  small, `ckpt_rd` to `ckpt`), 207 ps in wh_bpu (167 ps small, to
  `ftq_ovr_ptr`), 228 ps in wh_uop_cache (173 ps small, `flush` to
  `uops_written`), 67 ps in wh_icache (31 ps small, `fence_i` to `ra_ready`,
  and `fetch_block` to `itlb_dm_req_va` small) and 23 ps in the large
  wh_ftq (`wr_block` to `fetch_block`).
- Hold after routing is thin on the large decoder (+0.9 ps), the small
  return stack (+0.7 ps), the aligner (+1.7 ps large, +2.9 ps small) and the
  large register block (+3.8 ps), although repair aims 5 ps past zero.
- The wh_bpu layouts of this version miss setup by 709.0 ps large and
  700.9 ps small, from `ras_ckpt` to `ftq_wr_block`, a path through the
  unit whose crossing times, under a split of the port budgets that was
  changed afterwards, left it less than no time. The unit's own
  register paths meet by 11.7 ps. Their hold misses by 2.2 ps large and
  1.5 ps small at the fast corner, from the P4 registers to the `ftq_meta`
  port, with repair aimed 25 ps past zero. The routed large netlist passes
  its gate bench with traffic in both simulators.
- The large wh_uop_cache's layout of this version misses setup by 167.7 ps,
  from `flush` to `ic_wr_en`, under a split of the port budgets that was
  changed afterwards, and was not laid out again under the final one. Its
  early redirect now leaves from registers, which took its first layout's
  -440.8 ps on the `redirect` port off the worst path.
- `make model`'s second model (the fetch pipeline) took 763 s on a loaded
  machine with its verifier held to two cores, past the five minutes that a
  model is meant to take. It was not timed on an idle machine.

Limits of the checks:

- Proofs are bounded or small: the return stack at depth 8 with 4 slots, 8
  shadow entries and 4-bit addresses, assuming that an override comes alone
  and that a restored top is in flight or behind the commit point (depth 14
  no longer finishes); the call-graph prefetcher at depth 16 with 4 sets (depth
  17 and 18 took about four minutes a step); the I-cache's prefetch path by
  induction at 4 MSHRs, 2 ways and 4 sets; the
  micro-op cache by induction at 2 sets and 2 ways, and its line build
  bounded at 8 steps with 4 block records and 3 drops kept, for micro-ops
  that wait in the aligner and decoder while their I-cache line is dropped;
  the ITLB at 2 entries;
  the MSHR block alone with its interface assumed. Reads of committed
  return-stack entries are checked by the unit bench only.
- The micro-op cache proof took 71 s in its last run, and 282 s and 829 s
  in earlier ones. `make formal` limits each prover process to 600 s of
  processor time, with a wall-clock limit of 1,800 s against a hang. The
  return-stack proof, which needs about 120 s of processor time, ran out of
  the former 600 s wall-clock limit once on a machine loaded about six times
  over, which is why the limit counts processor time now. The limits of the
  tests and mutants are still wall-clock, so a heavily loaded machine can
  turn a long mutant run (M19) or a long test into a failure.
- The call-graph bench checks the set and order of the requested pairs
  after each predicted call, not their cycle, and the table only through the
  walks it produces. It accepts up to two requests of an older walk after a
  restart. A part dropped from a full learning queue, an unlearnable call
  after a full part, and the return of a callee entered by a call that could
  not be learned (which must leave the earlier slot's return-site footprint
  closed) are not tested; a planted fault of the last kind passes the bench.
  The port priority rule is checked only through the 40-cycle learning bound
  of the contention test. CGP_USED is bounded (at most CGP_ISSUED, at least
  50% of it), not counted against a reference. The AXI port does not tell a
  call-graph fill apart, so the disable test reads CGP_ISSUED. In the
  disable-in-walk runs only 4 call-graph fills (large) were issued in the
  1,000 cycles before the disable, a thin sample.
- The unit benches do not check where the early redirect's checkpoint comes
  from (the P stages, the FTQ's write buffer or its RAM), probe refresh being
  dropped after its window, or the caller frame in the BPU's call report
  (only at the return stack's port). A frame without a target cannot be
  built in the return stack, so that answer of none is tested in the
  call-graph bench only. The I-cache and return-stack benches read a few
  internal names (the probe banks, the allocation signals, the shadow
  stack), so a rename in the RTL breaks their build.
- The meeting of a refetch and the micro-op path's early redirect in one
  cycle (uc_early_refetch_*) is arranged by timing and not confirmed at a
  signal.
- A committed frame is named by its depth alone, so once its return has
  committed and another call has committed at the same depth, the walker
  read port answers the new call's return address. A frame whose depth
  wraps to zero is taken as the bottom of the stack, so a climb ends there
  early. Both are stated in the specification (Return stack, Walker read
  port).
- M26 (the shadow stack's read enable set by default) is killed only by the
  return-stack bench's check that the shadow RAM is read for no word that is
  held or on its way. With the enable stuck high the held words stay right.
- The return-stack and call-graph benches are built for Verilator at -O0
  (their unit configs name the make settings), because their test tasks
  inline into one coroutine whose C++ took longer than the 900 s build limit
  at the default level.
- Verilator counts coverage on procedural code only, so continuous
  assignments without a condition and package functions carry no points.
- OpenSTA on the unplaced whole-design netlist shows the reset network, which
  is unbuffered before placement, at -61.1 ns (-41.7 ns small).
- Three flop arrays exceed 4,096 bits because the microarchitecture keeps them
  in flops for their many ports: the micro-op queue (12,320 bits, 8 read and
  8 write ports), the uBTB (4,928 bits, searched in one cycle) and the FTQ
  blocks (5,760 bits, 3 read ports).
- I-cache floorplan: its 88 register files carry all their pins on the left
  edge, on M4. `syn/wh_icache_macros.tcl` places them in columns, one way per
  column, paired back to back so that every pin edge faces a channel of
  standard cells, on a fixed 440 um core, at an offset of 0.030 um from the
  M5 tracks. On the site grid alone three of the four pairs left 6,651 router
  violations at their pin edges.
- The port clock's 200 ps latency lies near the early end of the measured
  trees (142 to 540 ps at the slow corner). The large I-cache's own tree
  arrives at 242 to 540 ps, so its input paths are credited up to 340 ps and
  its outputs charged as much, compared with a neighbour on a tree of its
  own delay.
- The last full `.ci/run` on a clean clone of this version took 1,319 s
  wall and 7,973 s of processor time on 8 cores, of which 4,340 s were the
  Verilator runs with coverage of every test and 3,121 s the simulator's
  front-end runs. On a 2-core machine that is about 67 minutes.

## Folders

| Folder | Content |
|---|---|
| rtl/ | the design, one module per file, and the two file lists |
| dv/ | unit testbenches, the top-level testbench and reference model, test programs, mutant table |
| doc/ | interface specification, microarchitecture, design review |
| formal/ | proofs at small sizes and their assertions for simulation |
| model/ | protocol models of the I-cache fill path |
| syn/ | constraints, layout settings and the RAM macro mapping |
| sw/ | the C register header |
| lint/ | lint waivers, each with its reason |
| tools/ | everything that names the team's simulator, synthesis, layout and equivalence tools ([tools/README.rst](tools/README.rst)) |

## Running

The test command is `make ci`. It runs:

- `lint`: Verilator `-Wall` and slang on both builds;
- `elab`: the synthesis front end's check for latches, loops and undriven or
  multiply driven nets, on both builds;
- `test`: the unit testbenches and the top-level tests under the simulator
  (`unit`, `top`), and every test of both again under Verilator
  (`verilator`);
- `formal`: every proof and cover task of the `.sby` files in `formal/`;
- `mutants`: the mutant table of `dv/mutants/`;
- `coverage`: line and branch coverage of the RTL and the cover points of the
  test plan, from the data of the Verilator runs;

and ends with the wall and processor time of each stage and one line, `N
passed, N failed`. `.ci/run` installs the Debian packages the tests use and calls it.
`make model` checks the fill-path models (no error found, 886,440 and
413,343 states, on the final fill path; the second model took 763 s with its
verifier held to two cores of a loaded machine) and `make synth` (or `make
synth-unit UNIT=wh_ftq`) synthesizes and times the design; both run outside
CI, as does `make gate-top`, which runs a front-end test on the netlist of
`make synth`.

Each bench is built once for Verilator, with coverage, and those runs serve
both the test and the coverage stage. The stages run side by side and share
one pool of `JOBS` slots (`nproc` by default), in which every build, test,
proof and mutant takes one slot, and the longest front-end tests start
first. A test that runs past its time limit (900 s for a unit test, 1,800 s
for a front-end test) fails, and so does a stage that ends on a signal or
leaves no result.

Test programs in `dv/tests/cases/` are compiled with `gcc-riscv64-unknown-elf`.
Spike is not served by any package registry these machines reach, so Debian's
QEMU user-mode emulator (`qemu-riscv64`, package `qemu-user`) stands in for it.
It logs the address of every executed instruction, and the trace flow takes
the instruction bits from the program image, with code stores applied at each
FENCE.I. The top-level bench checks every micro-op that survives the flushes
against the reference model's decode of that trace.

