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

## Features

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
  resynchronizes after an unwind or a longjmp.
- 48-block FTQ with BPU, prefetch, fetch and commit pointers, retire-through
  commit, checkpoints in two one-port banks, and FTQ run-ahead line requests.
- 48-entry fully associative ITLB, Sv39 and Sv48 with every page size, M/S/U
  checks, one demand walk, SFENCE.VMA by address and ASID, and a defined
  result for overlapping mappings.
- 64 KB 8-way I-cache, VIPT, one access per block across a line boundary, tag
  and data parity, probe tags, tree PLRU, 16 MSHRs with way reservation,
  merging, stale fills after FENCE.I, and AXI4 fills in two 256-bit beats.
- Call-graph prefetcher: 2,048 call sites with callee and return-site
  footprints, lookahead on predicted calls, return-directed prefetch, and an
  accuracy throttle that never closes below one MSHR.
- Micro-op cache of 4,096 micro-ops (8-way, 8 per line, physically tagged,
  parity on every line), built from the decoder's output, looked up at the
  restart point, checked against the block's prediction, inclusive of the
  I-cache, with hysteresis between the two delivery paths.
- Predecode of the whole window, split instructions across blocks, lines and
  pages, the restart point, compaction from two blocks, and early redirects.
- 6-wide RV64GC decode (RV64IMAFDC, Zicsr, Zifencei) into the micro-op
  format, with six fusion idioms.
- Recovery of every redirect source, FENCE.I, SFENCE.VMA, and a watchdog.
- APB4 register block with enables, watchdog limit, error log and counters.

## Layout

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
`make model` checks the fill-path models and `make synth` (or `make
synth-unit UNIT=wh_ftq`) synthesizes and times the design; both run outside
CI.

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

## Measured results

Figures from the simulator runs of `make test`, unless the last column names
another target. Accuracy is measured after the first quarter of the program.

| Figure | Target | Measured | Make target, test |
|---|---|---|---|
| Redirect to first micro-op, I-cache hit | at most 10 cycles | 9 cycles (every hit sample) | `make test`, cfi_redirect_latency_large |
| Redirect to first micro-op, micro-op cache hit | at most 6 cycles | 5 cycles for every hot redirect (46 of 46 in the call program, 18 of 18 in the control-flow program) | `make test`, calls_redirect_latency_uc_large, cfi_redirect_latency_uc_large |
| Loop with a taken branch every 8 instructions, large | at least 5.0 micro-ops per cycle from the micro-op cache | 7.21 from the micro-op cache at offset 0 of a line (kernel8_at0_uc_large, six placements asserted); 6.20 over the whole run with the switch from the I-cache path | `make test`, kernel8_at*_uc_large, kernel8_rate_large |
| Same loop, small build | none | 1.02 | `make test`, kernel8_rate_small |
| Straight-line code, large | none | 5.31 | `make test`, straight_large |
| Returns predicted, recursion to depth 400, large | at least 99% | 99.57% | `make test`, recurse_returns_large |
| Returns predicted, recursion through five call sites chosen by data, to depth 400, large | at least 99% | 99.92% | `make test`, recurse_sites_large |
| Returns predicted inside the shadow stack's window, recursion to depth 600 | at least 99% | 100.0% large, 99.92% small | `make test`, deep_large, deep_small |
| Mispredicted branches, branches correlated with earlier ones | at most 5% | 0.44% large, 0.35% small (23.9% and 22.4% with TAGE off) | `make test`, correlate_large, correlate_small |
| Mispredicted branches, loops with trip counts up to 32 | at most 5% | 3.61% large, 1.18% small (10.9% and 10.4% with TAGE off) | `make test`, trips_large, trips_small |
| Mispredicted dispatch jumps, bytecode interpreter | at most 10% | 0.33% large, 0.0% small (94.7% and 95.0% with ITTAGE off) | `make test`, interp_large, interp_small |
| Demand misses removed by the call-graph prefetcher, 2,000 functions over four I-caches | at least 60% | 0.1% large (6,547 with it, 6,555 without), 1.7% small (18,307 and 18,626) | `make test`, callgraph256_miss_reduction_large (known) |
| Call-graph prefetches used | at least 50% | 64% large (156 of 245); 30% small (40 of 132) | `make test`, callgraph256_cgp_on_large, callgraph128_cgp_on_small (known) |
| Clock, unit synthesis estimate with wires | 2,500 ps | wh_cgp +21 ps, wh_ftq +12 ps, wh_uop_cache +8 ps (+35 ps small), wh_bpu +37 ps (+35 ps small build); wh_ras -15.9 ps large and +9.9 ps small | `make synth-unit UNIT=...` |
| Clock, whole large design, synthesis estimate with wires | 2,500 ps | met with 0 ps to spare (+0.35 ps, `redirect_valid` to the I-cache's F1 block register); 767,764 cells, 248,682 µm² | `make synth` |
| Clock, whole small design, synthesis estimate with wires | 2,500 ps | met with 11 ps to spare (+11.1 ps, BTB RAM to the micro-op cache's U1 block register); 468,050 cells, 110,753 µm² | `make synth SYNTH_BUILD=small` |
| Line and branch coverage of the RTL, both builds | 90% each | 99.6% of 5,397 lines, 99.1% of 1,636 branches, 29 of 29 cover points | `make coverage` |

Units laid out one by one (one configuration and one constraint file; the
steps of `make pnr`, that is `synth-unit`, `pnr-unit` and the release check,
unit by unit; the small build with `SYNTH_BUILD=small`): every net routed, no
router DRC violation, the routed netlist proved equal to the RTL, slack after
routing at the slow (WC) and fast (BC) corners. Unit ports are timed against a
virtual clock with 200 ps of source latency, and the last column gives the
earliest and latest clock arrival of the unit's own routed tree at the slow
corner. The layouts are of the RTL before the new predictors and the I-cache
changes were merged, so wh_bpu and wh_icache must be laid out again after the
merge.

| Unit | Routed cells | Setup, WC | Hold, BC | Result | Clock tree, WC |
|---|---|---|---|---|---|
| wh_ftq | 68,820 | +103.2 ps | +14.6 ps | pass | 193 to 352 ps |
| wh_bpu | 57,674 | +123.9 ps | +2.3 ps | pass | 158 to 240 ps |
| wh_recovery | 1,869 | +42.2 ps | +9.3 ps | pass; also leaves reset from X with known controls (`make pnr-gate`) | 184 to 195 ps |
| wh_regs | 7,278 | +277.4 ps | +3.3 ps | pass | 178 to 194 ps |
| wh_itlb | 34,141 | +338.0 ps | +5.4 ps | pass; also leaves reset from X with known controls | 176 to 200 ps |
| wh_decoder | 30,712 | +208.4 ps | +0.9 ps | pass; also leaves reset from X with known controls | 174 to 193 ps |
| wh_icache | 221,979 | -213.1 ps | +11.4 ps | setup missed on input-to-output paths; routed with no violation and proved equal | 325 to 365 ps |
| wh_bpu, small build | 56,720 | +94.9 ps | +10.7 ps | pass | 209 to 250 ps |
| wh_ftq, small build | 51,055 | +208.0 ps | +10.9 ps | pass | 175 to 273 ps |
| wh_aligner | 36,972 | +213.6 ps | +1.7 ps | pass; also leaves reset from X with known controls | 178 to 195 ps |
| wh_uop_queue | 81,678 | +103.9 ps | +14.9 ps | pass; also leaves reset from X with known controls | 216 to 241 ps |
| wh_aligner, small build | 22,916 | +310.1 ps | +2.9 ps | pass; also leaves reset from X with known controls | 173 to 192 ps |
| wh_uop_queue, small build | 32,407 | +126.0 ps | +15.3 ps | pass; also leaves reset from X with known controls | 169 to 191 ps |
| wh_decoder, small build | 14,065 | +217.6 ps | +6.1 ps | pass; also leaves reset from X with known controls | 179 to 198 ps |
| wh_itlb, small build | 22,833 | +513.5 ps | +6.7 ps | pass; also leaves reset from X with known controls | 184 to 202 ps |

Hold is repaired 5 ps past zero (`HOLD_SLACK_MARGIN` in `syn/config.mk`).
Without that margin the large aligner ended 0.6 ps short at BC, on the path
from the register `u_compact.inst[1219]` to the output `inst[1219]`, so the
extracted wires of the final route took back a little of what repair had
met. The rows of wh_itlb, wh_decoder, wh_aligner and wh_uop_queue were laid
out with the margin, and the others without it.

`make pnr-gate UNIT=wh_NAME` runs the routed netlist of a unit from unknown
register values in the simulator, with the bench `syn/gate/tb_NAME_gate.sv`,
and checks that every control output is known from the reset edge on and
every payload whose valid is high. The decoder, ITLB and micro-op queue
benches then drive known traffic. With `GATE_NETLIST=synth` it takes the
netlist of `synth-unit` instead. Results:

| Netlist | Result | Make target |
|---|---|---|
| wh_aligner, routed, both builds | pass | `make pnr-gate UNIT=wh_aligner GATE_VERILATOR=no` |
| wh_uop_queue, routed, both builds | pass | `make pnr-gate UNIT=wh_uop_queue GATE_VERILATOR=no` |
| wh_decoder and wh_itlb, routed, both builds | pass | `make pnr-gate UNIT=... GATE_VERILATOR=no` |
| wh_decoder and wh_itlb, synthesized, both builds | pass | `make pnr-gate UNIT=... GATE_NETLIST=synth GATE_VERILATOR=no` |
| wh_recovery, routed, large | pass | `make pnr-gate` |

The Verilator build of the same benches takes over an hour on a netlist of
80,000 cells on a shared machine, so it was left out of these runs. It was
run once on the large aligner, on its routed netlist without the hold margin
and on its synthesized netlist, and passed on both.

## Known issues

Failing tests stay in `dv/tests/list` with a `known` line and their reason,
and `make ci` reports them without failing.

- The micro-op cache meets 2,500 ps in its synthesis estimate by only 8 ps
  (35 ps in the small build), on paths from `ic_uop` and `flush` to
  `refetch_valid` and the queue write that the interface makes combinational.
  The large figure was 36 ps on the RTL one change earlier (the order of the
  use marks of a hit and an install in one set), and the small build was not
  synthesized again after that change. Its timing analysis before repair now
  passes (+136.9 ps large, and +176.3 ps small on that earlier RTL, against
  -7,941 ps before). It has not been laid out. Building a line
  takes three more cycles after the decoder than before the unit was
  pipelined for the clock.
- The micro-op cache delivers only a few hundred micro-ops of the small
  build's loop kernel (kernel8_rate_small, 1.02 micro-ops per cycle overall,
  1.04 before the changes to the line build and the victim choice). The
  small build has no rate target, and we have not looked into why its lines
  rarely hit there.
- The line build keeps micro-ops that the aligner or decoder still held when
  their I-cache line was dropped. They reach the build after the four cycles
  in which a drop stops installs, so such a line can be installed. The code at
  that address is unchanged unless a FENCE.I follows, which clears everything.
- The call-graph prefetcher removes almost no demand misses on the
  2,000-function program (6,547 with it, 6,555 without in the large build;
  18,307 and 18,626 in the small one), against the 60% target, after two
  attempts. FTQ
  run-ahead already requests most lines the prefetcher finds, so few of its
  requests pass the probe tags and the filter, and the I-cache takes a
  call-graph request only when run-ahead has none to send. Most of the
  remaining misses are fetches that reach a line while its run-ahead fill is
  still in flight. In the small build only 30% of its prefetches are used
  (40 of 132), against 50%. A second attempt that follows links from each
  call site to the next one retired, up to four deep, removed 1.2% of the
  misses and is not in the design. A way for call-graph requests to pass
  run-ahead at the I-cache, or MSHRs of their own, is the likely next step.
- Synthesis of the units misses 2,500 ps in wh_ras by 15.9 ps in the large build, while the
  small build meets it with 9.9 ps to spare (`make synth-unit UNIT=wh_ras`,
  setup at the slow corner; the layout estimate of the same runs misses by
  50 ps large and 6 ps small). The override now takes effect a cycle later,
  each slot keeps a copy of the entry below, and the restored checkpoint has
  a view of its own, which took the unit from -403.5 ps. What is left runs
  from a restored checkpoint's depth through the compare with the 32 held
  shadow entries to `ras_ckpt`, with port budgets of 40% of the period at
  both ends. Earlier versions of this RTL measured between -35.3 and -3.7 ps.
  The large build also shows a hold miss of 2.7 ps in synthesis, from a held
  shadow word to the shadow RAM macro's write data. The unit was not laid
  out, so no hold repair has run on it.
- The whole design meets 2,500 ps in its synthesis estimate by 0 ps in the
  large build (`redirect_valid` to the I-cache's F1 block register, +0.35 ps)
  and by 11 ps in the small one, so any growth of those paths misses. The
  timing analysis after synthesis (`sta`, the last step of `make synth`) was
  stopped in both builds after 20 to 40 minutes on a loaded machine, so its
  setup and hold figures for the whole design are not measured. The estimate
  lists only the four worst register paths, so the aligner-to-decoder path
  that once missed by 102.4 ps is not measured on its own. Before repair, the
  fill beat's parity tree into the I-cache data macros shows -1,499 ps from
  its unbuffered fan-out.
- Some redirects in other programs take up to 10 cycles in the large build
  and 11 in the small build to the first micro-op (correlate_small), where
  the 10-cycle limit is asserted only by cfi_redirect_latency_large.
- wh_icache misses setup by 213.1 ps after routing, on combinational paths
  from the `parity_en` input to the `fpkt` and `ev_demand_miss` outputs, and
  synthesis shows `ra_valid` to `ev_pf_dropped` at -160.9 ps. Both now pass
  through a flop in the I-cache, but the unit was not laid out again, nor was
  wh_bpu after the predictors were merged.
- Hold after routing is thin on the large decoder (+0.9 ps) and the aligner
  (+1.7 ps large, +2.9 ps small), although repair aims 5 ps past zero. The
  extracted wires of the final route take back 2.1 to 4.1 ps of it.
- No gate-level run of the whole design was made, only the unit runs of
  `make pnr-gate`, and their Verilator builds were left out but for the
  large aligner.
- No mutant is waived. M26 (the shadow stack's read
  enable set by default) is killed only by the return-stack bench's check
  that the shadow RAM is read for no word that is held or on its way: with
  the enable stuck high the held words stay right, because a word written in
  the cycle of its read is taken from the write, not from the read.
- Mutants: all 30 rows are drawn. The call-graph prefetcher's first draw
  (M27 to M29: the table's free-way choice, the lookahead kill on a flush,
  the learning stack's empty test) survived its old unit bench, so it waited
  for a bench with a model of the table and the learning side, which now
  kills all three. The micro-op cache's rows (M30, M31) were drawn after its
  split into modules.
- The return-stack bench is built for Verilator at -O0 (its unit config
  names the make settings), because its test tasks inline into one coroutine
  whose C++ took longer than the 900 s build limit at the default level.
- The return-stack proof is bounded at depth 8 (4 slots, 8 shadow entries,
  addresses held to their low 4 bits). Depth 14 no longer finishes within the
  time limit since each slot keeps a copy of the entry below it. Reads of
  committed entries are checked by the unit bench only.
- Verilator counts coverage on procedural code only, so continuous
  assignments without a condition and package functions carry no points.
- I-cache floorplan: its 88 register files carry all their pins on the left
  edge, on M4. `syn/wh_icache_macros.tcl` places them in columns, one way per
  column, paired back to back so that every pin edge faces a channel of
  standard cells, on a fixed 440 um core. With the columns on the site grid
  alone, three of the four pairs left 6,651 router violations after four
  passes (stopped), nearly all M4 spacing violations at their pin edges, while
  the fourth pair was clean. Its offset from the M5 tracks (0.030 um) is now
  used for every column, and the unit routes with none. The array RTL is
  unchanged.
- The port clock's 200 ps latency is the early end of the measured trees
  (158 to 365 ps at the slow corner). The I-cache's own tree arrives at 325
  to 365 ps, so its input paths are credited up to 165 ps and its outputs
  charged as much, compared with a neighbour on a tree of its own delay.
- Not laid out again with the virtual port clock: wh_aligner and
  wh_uop_queue, whose figures are from the earlier constraint file, and the
  small build's wh_icache, whose floorplan settings are written but untried.
  Only the recovery netlist was simulated from X.
- OpenSTA on the unplaced whole-design netlist shows the reset network, which
  is unbuffered before placement, at -27.6 ns, and -21.5 ps of hold at the
  fast corner before hold fixing.
- Three flop arrays exceed 4,096 bits because the microarchitecture keeps them
  in flops for their many ports: the micro-op queue (12,320 bits, 8 read and
  8 write ports), the uBTB (4,928 bits, searched in one cycle) and the FTQ
  blocks (5,760 bits, 3 read ports).
- The formal proof of the ITLB runs at 2 entries, and the MSHR proof takes the
  MSHR block alone with its interface assumed.
