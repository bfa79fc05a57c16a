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
- Call-graph prefetcher: 2,048 call sites, each with its callee and
  return-site footprints and child and sibling links, a walker that runs
  ahead of the BPU over the learned call tree with a lookahead stack and a
  trail checked against the predicted calls, useful-bit replacement, and an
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
`make model` checks the fill-path models (no error found, 886,440 and
413,343 states, in the last run) and `make synth` (or `make synth-unit
UNIT=wh_ftq`) synthesizes and times the design; both run outside CI.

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
| Redirect to first micro-op, I-cache hit | at most 10 cycles | every one of 24,580 classified I-cache hits over the 165 front-end runs within 10 cycles (worst 10) | `make test`, the port checker in every front-end test |
| Redirect to first micro-op, micro-op cache hit | at most 6 cycles | 5 cycles for every hot redirect of the control-flow program (18 of 18); over all front-end runs, 56 of 165 see a classified hit at 9 or 10 cycles (each run stops at its first) | `make test`, cfi_redirect_latency_uc_large and the port checker in every front-end test (known) |
| Loop with a taken branch every 8 instructions, large | at least 5.0 micro-ops per cycle from the micro-op cache | 7.21 from the micro-op cache at offset 0 of a line (kernel8_at0_uc_large, six placements asserted); 6.20 over the whole run with the switch from the I-cache path | `make test`, kernel8_at*_uc_large, kernel8_rate_large |
| Same loop, small build | none | 1.02 | `make test`, kernel8_rate_small |
| Straight-line code, large | none | 5.31 | `make test`, straight_large |
| Returns predicted, recursion to depth 400, large | at least 99% | 99.57% | `make test`, recurse_returns_large |
| Returns predicted, recursion through five call sites chosen by data, to depth 400, large | at least 99% | 99.92% | `make test`, recurse_sites_large |
| Returns predicted inside the shadow stack's window, recursion to depth 600 | at least 99% | 100.0% large, 99.92% small | `make test`, deep_large, deep_small |
| Mispredicted branches, branches correlated with earlier ones | at most 5% | 0.44% large, 0.35% small (23.9% and 22.4% with TAGE off) | `make test`, correlate_large, correlate_small |
| Mispredicted branches, loops with trip counts up to 32 | at most 5% | 3.61% large, 1.18% small (10.9% and 10.4% with TAGE off) | `make test`, trips_large, trips_small |
| Mispredicted dispatch jumps, bytecode interpreter | at most 10% | 0.33% large, 0.0% small (94.7% and 95.0% with ITTAGE off) | `make test`, interp_large, interp_small |
| Demand misses removed by the call-graph prefetcher, 2,000 functions over four I-caches | at least 60% | 3.2% large (6,310 with it, 6,520 without); 1.4% small (18,395 and 18,649) | `make test`, callgraph256_miss_reduction_large, callgraph128_miss_reduction_small (known) |
| Same, small build, 500 functions over four of its I-caches | at least 60% | 26.4% (3,801 with it, 5,164 without) | `make test`, callgraph_s500_miss_reduction_small (known) |
| Call-graph prefetches used | at least 50% | 85% large (6,183 of 7,314); 55% small; 96% on the 500-function program | `make test`, callgraph256_cgp_on_large, callgraph128_cgp_on_small, callgraph_s500_cgp_on_small |
| Clock, unit synthesis estimate with wires | 2,500 ps | wh_cgp +21 ps, wh_ftq +12 ps, wh_uop_cache +3 ps (+52 ps small), wh_bpu +37 ps (+35 ps small build); wh_ras -15.9 ps large and +9.9 ps small | `make synth-unit UNIT=...` |
| Clock, whole large design, synthesis estimate with wires | 2,500 ps | met with 0 ps to spare (+0.35 ps, `redirect_valid` to the I-cache's F1 block register); 767,764 cells, 248,682 µm² | `make synth` |
| Clock, whole small design, synthesis estimate with wires | 2,500 ps | met with 11 ps to spare (+11.1 ps, BTB RAM to the micro-op cache's U1 block register); 468,050 cells, 110,753 µm² | `make synth SYNTH_BUILD=small` |
| Line and branch coverage of the RTL, both builds | 90% each | 99.5% of 5,675 lines, 99.0% of 1,746 branches, 35 of 35 cover points | `make coverage` |
| `.ci/run` on 8 cores | about 30 minutes | 35 minutes (2,110 s wall, 15,337 s of processor time) | `.ci/run` |

Units laid out one by one (one configuration and one constraint file; the
steps of `make pnr`, that is `synth-unit`, `pnr-unit` and the release check,
unit by unit; the small build with `SYNTH_BUILD=small`): every net routed, no
router DRC violation, the routed netlist proved equal to the RTL, slack after
routing at the slow (WC) and fast (BC) corners. Unit ports are timed against a
virtual clock with 200 ps of source latency, and the last column gives the
earliest and latest clock arrival of the unit's own routed tree at the slow
corner. The rows of wh_aligner, wh_decoder, wh_itlb, wh_uop_queue, wh_regs
and wh_recovery are of the final RTL. The rows of wh_ftq, wh_bpu and wh_icache
are of earlier RTL, and wh_ras, wh_cgp and wh_uop_cache have not been laid
out (see Known issues).

| Unit | Routed cells | Setup, WC | Hold, BC | Result | Clock tree, WC |
|---|---|---|---|---|---|
| wh_ftq | 68,820 | +103.2 ps | +14.6 ps | pass | 193 to 352 ps |
| wh_bpu | 57,674 | +123.9 ps | +2.3 ps | pass | 158 to 240 ps |
| wh_recovery | 1,897 | +46.5 ps | +7.9 ps | pass; also leaves reset from X with known controls (`make pnr-gate`, earlier RTL) | 183 to 194 ps |
| wh_regs | 7,821 | +298.4 ps | +3.8 ps | pass | 181 to 195 ps |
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
and `make ci` reports them without failing. Every known failing test fails on
a latency or a figure, none on a wrong micro-op or a hang.

Targets missed:

- The call-graph prefetcher removes 3.2% of the demand misses of the
  2,000-function program in the large build (6,310 with it, 6,520 without),
  against the 60% target, after two attempts at the call-tree walker
  (callgraph256_miss_reduction_large). The small build removes 1.4% on the
  same program (18,395 and 18,649), whose call sites are four times its
  table, and 26.4% on the 500-function program sized to its table (3,801 and
  5,164, callgraph_s500_miss_reduction_small). Its prefetches are accurate
  (85%, 55% and 96% used), but too few. The bench's breakdown of the large
  run's 13,487 demand misses with the prefetcher on: 77.1% to lines it never
  requested, 10.2% still in flight when fetch came, 6.7% dropped by the probe
  tags, 2.4% filled and evicted before use, 1.5% dropped at the MSHR match,
  1.3% still queued in the prefetcher, 0.4% with no MSHR free, 0.2% waiting
  at the I-cache port, 0.1% dropped by a flush, none by the filter, the ITLB
  or the cap. The walker restarts at 8,109 of 13,964 predicted calls. About
  5,000 of those walks ended because the start call's subtree and siblings
  were done, and the walker holds no frame above the start call, so it
  cannot climb to the caller's next call. About 2,700 restarts came with the
  trail empty while the walker was behind the BPU, and about 2,900 follow
  backend redirects. Seeding the lookahead stack from the return stack's
  frames is the likely next step. The first attempt (sibling links) is in the
  design. The second (a link to the next call at any depth, with a return
  count) gave 6,628 misses with 44% used and was taken back out.
- wh_ras misses 2,500 ps by 15.9 ps in its large build's synthesis estimate
  (the small build meets it by 9.9 ps), after the override was registered,
  each slot given a copy of the entry below and the restored checkpoint a
  view of its own, which took it from -403.5 ps. What is left runs from a
  restored checkpoint's depth through the compare with the 32 held shadow
  entries to `ras_ckpt`. Synthesis also shows a 2.7 ps hold miss from a held
  shadow word to the shadow RAM's write data. The unit has not been laid out.
- A redirect to a micro-op cache hit must reach the queue within 6 cycles.
  The port checker classifies every redirect of every front-end test from the
  ports and the bench's own records (interface specification, section
  Redirect latency), and 56 of the 165 simulator runs of `make test` see a
  classified hit that takes 9 or 10 cycles, so those runs are listed as known.
  Targets first reached through a mispredicted branch or a predecode redirect
  now keep their line and come back in 5 cycles (all 18 hot redirects of
  cfi_redirect_latency_uc_large). The slow cases go to targets whose lines
  were built long before in sets below their ways. We have not yet told apart
  a line whose stored end disagrees with the block's present prediction,
  which the specification lets miss, from a hit the design loses.
  calls_redirect_latency_uc_large fails for want of a sample, because three
  of its sets see more line starts than ways and the specification leaves the
  victim choice open. Every classified I-cache hit meets its 10 cycles.
- The small build's loop kernel runs at 1.02 micro-ops per cycle
  (kernel8_rate_small, 1.04 before this release's micro-op cache changes),
  and its micro-op cache delivers few of them. The small build has no rate
  target, and the cause is not known. The README's earlier 2.81 was measured
  before the micro-op cache was connected.

Sign-off not yet run on the final RTL:

- Layout (`make pnr` steps per unit): wh_aligner, wh_decoder, wh_itlb and
  wh_uop_queue pass in both builds on the final RTL, and wh_regs and
  wh_recovery in the large build. wh_bpu, wh_ftq, wh_icache, wh_ras, wh_cgp
  and wh_uop_cache changed after their last layout or were never laid out,
  and must be laid out in both builds, as must the small wh_regs and
  wh_recovery. The last layout of wh_icache missed setup by 213.1 ps on
  paths from the `parity_en` input, which now pass through a flop, and the
  small build's I-cache floorplan settings are untried.
- No gate-level run of the whole design was made. Per unit, the routed
  netlists of wh_aligner, wh_decoder, wh_itlb, wh_uop_queue (both builds) and
  wh_recovery leave reset from X with every control output known
  (`make pnr-gate`). Their Verilator builds were left out, but for the large
  aligner.
- The whole design meets 2,500 ps in its synthesis estimate by 0 ps in the
  large build (`redirect_valid` to the I-cache's F1 block register) and by
  11 ps in the small one (`make synth`), so any growth of those paths misses.
  The timing analysis after synthesis was stopped in both builds after 20 to
  40 minutes on a loaded machine, so its setup and hold figures are not
  measured, and the estimate lists only the four worst register paths.
- Thin margins in the unit synthesis estimates: wh_uop_cache meets 2,500 ps
  by 3 ps (52 ps small), and a version of its line build with the same logic
  on the worst paths but the drop history written another way missed by
  127 ps, wh_cgp by 21 ps with
  a 6.0 ps hold miss before layout, wh_icache by 27 ps, wh_ftq by 12 ps.
  Before repair, the I-cache shows -1,172 ps into its data macros (the fill
  beat's parity tree fan-out) and -479 ps to `cgp_ev`.
- Hold after routing is thin on the large decoder (+0.9 ps) and the aligner
  (+1.7 ps large, +2.9 ps small), although repair aims 5 ps past zero
  (`HOLD_SLACK_MARGIN` in `syn/config.mk`). The extracted wires of the final
  route take back 2.1 to 4.1 ps of it.

Limits of the checks:

- Proofs are bounded or small: the return stack at depth 8 with 4 slots, 8
  shadow entries and 4-bit addresses, assuming that an override comes alone
  and that a restored top is in flight or behind the commit point (depth 14
  no longer finishes); the call-graph prefetcher at depth 16 with 4 sets; the
  micro-op cache by induction at 2 sets and 2 ways, and its line build
  bounded at 8 steps with 4 block records and 3 drops kept, for micro-ops
  that wait in the aligner and decoder while their I-cache line is dropped;
  the ITLB at 2 entries;
  the MSHR block alone with its interface assumed. Reads of committed
  return-stack entries are checked by the unit bench only.
- The micro-op cache proof took 71 s in its last run, and 282 s and 829 s
  in earlier ones, against the 600 s limit of `make formal`. Every time limit in CI is wall-clock, so a
  heavily loaded machine can turn a slow proof or a long mutant run (M19)
  into a failure.
- The call-graph prefetcher retires a placeholder on the trail by the next
  trail entry, not by return-stack depth, because the BPU reports no
  predicted returns to it. No test reaches the rule that a table miss right
  after a placeholder adds nothing. Records dropped from a full learning
  queue, the port priority between walker and learning, and writes that
  change nothing are not checked. CGP_USED is bounded (at most CGP_ISSUED,
  at least 50% of it), not counted against a reference. The AXI port does not
  tell a call-graph fill apart, so the disable test reads CGP_ISSUED.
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
  is unbuffered before placement, at -27.6 ns.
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
- The port clock's 200 ps latency is the early end of the measured trees
  (158 to 365 ps at the slow corner). The I-cache's own tree arrives at 325
  to 365 ps, so its input paths are credited up to 165 ps and its outputs
  charged as much, compared with a neighbour on a tree of its own delay.
- `.ci/run` took 35 minutes on 8 cores (2,110 s wall), against about half
  an hour, and used 15,337 s of processor time, of which 9,283 s are the
  Verilator runs with coverage of every test and 5,001 s the simulator's
  front-end runs. On a 2-core machine that is over 125 minutes, past the
  120-minute limit of a CI run. The 13 call-graph runs are about 60% of the
  front-end work, and the ones that measure no figure (stress, bus error,
  faults, reset, BTB flip, FENCE.I in flight) could use a shorter program.
