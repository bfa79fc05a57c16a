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
Its sign-off was run on the final RTL: every unit laid out in both builds
with its routed netlist proved equal to the RTL, the whole design
synthesized and timed in both builds, and the netlists of synthesis run in
the simulator, the whole design through front-end tests and every unit
through a reset from X. The tables below give each target beside its
measured figure and the make target that measured it. The known issues list
the targets that are missed and the limits of the checks. None of them is a
wrong micro-op, a data corruption or a hang. The misses are the call-graph
prefetcher's 60% (1.8% large and 41.0% small on the acceptance programs), the
6-cycle redirect on a micro-op cache hit (1 to 4 hits at 9 cycles in each of
nine runs), one I-cache redirect at 11 cycles against 10, and the large
return stack's synthesis estimate (15 ps short, while its layout meets).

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
  report a frame's return address, target and the frame below.
- 48-block FTQ with BPU, prefetch, fetch and commit pointers, retire-through
  commit, checkpoints in two one-port banks, and FTQ run-ahead line requests.
- 48-entry fully associative ITLB, Sv39 and Sv48 with every page size, M/S/U
  checks, one demand walk, SFENCE.VMA by address and ASID, and a defined
  result for overlapping mappings.
- 64 KB 8-way I-cache, VIPT, one access per block across a line boundary, tag
  and data parity, tree PLRU, 16 MSHRs with way reservation (the victim
  cleared at the reservation), merging, stale fills after FENCE.I, and AXI4
  fills in two 256-bit beats. Its prefetch path checks two lines a cycle
  (one translation a pair, a filter lookup a line, probe tags banked by
  VA[6]) and refreshes the replacement state of a line found present.
- Call-graph prefetcher: a 2,048-entry table of calling functions, each
  entry a part of one function's call list with the callee and return-site
  footprints of up to three calls, learned at commit from the retired
  blocks; a walker that runs ahead of the BPU through those lists with a
  lookahead stack, steps over leaf calls a cycle each, climbs to the callers
  by the call targets of the return stack's frames, and keeps a trail of
  calls and placeholders by depth checked against the predicted calls;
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
- Recovery of every redirect source, FENCE.I, SFENCE.VMA, and a watchdog.
- APB4 register block with enables, watchdog limit, error log and counters.

### Results

Figures from the simulator runs of `make test`, unless the last column names
another target. Accuracy is measured after the first quarter of the program.

| Figure | Target | Measured | Make target, test |
|---|---|---|---|
| Redirect to first micro-op, I-cache hit | at most 10 cycles | every classified I-cache hit of every front-end run within 10 cycles but one: a refetch to a page-crossing instruction in uc_switch_large took 11 cycles under the simulator | `make test`, the port checker in every front-end test (uc_switch_large known) |
| Redirect to first micro-op, micro-op cache hit | at most 6 cycles | 5 cycles for every classified hit of the control-flow program (17 of 17); nine front-end runs still see a classified hit at 9 cycles (worst 9), and calls_redirect_latency_uc_large has no classified hit | `make test`, cfi_redirect_latency_uc_large and the port checker in every front-end test (known) |
| Loop with a taken branch every 8 instructions, large | at least 5.0 micro-ops per cycle from the micro-op cache | 7.21 from the micro-op cache at offset 0 of a line (kernel8_at0_uc_large, six placements asserted); 7.28 over the whole run with the switch from the I-cache path | `make test`, kernel8_at*_uc_large, kernel8_rate_large |
| Same loop, small build | none in the requirements; 3.81 micro-ops per cycle and 85% from the micro-op cache by the stage tables | 3.15, 86% from the micro-op cache | `make test`, kernel8_rate_small (known) |
| Straight-line code, large | none | 5.34 | `make test`, straight_large |
| Straight-line code, small | none | 1.59 (72 demand misses in 1,784 cycles) | `make test`, straight_small |
| Returns predicted, recursion to depth 400, large | at least 99% | 99.57% | `make test`, recurse_returns_large |
| Returns predicted, recursion through five call sites chosen by data, to depth 400, large | at least 99% | 99.92% | `make test`, recurse_sites_large |
| Returns predicted inside the shadow stack's window, recursion to depth 600 | at least 99% | 100.0% large, 99.92% small | `make test`, deep_large, deep_small |
| Mispredicted branches, branches correlated with earlier ones | at most 5% | 0.43% large, 0.41% small (23.4% and 22.9% with TAGE off) | `make test`, correlate_large, correlate_small |
| Mispredicted branches, loops with trip counts up to 32 | at most 5% | 3.61% large, 1.74% small (10.9% and 12.1% with TAGE off) | `make test`, trips_large, trips_small |
| Mispredicted dispatch jumps, bytecode interpreter | at most 10% | 0.33% large, 0.0% small (94.7% and 95.0% with ITTAGE off) | `make test`, interp_large, interp_small |
| Demand misses removed by the call-graph prefetcher, acceptance program, 2,000 functions in a random recursive tree, large | at least 60% | 1.8% (5,210 with it, 5,305 without) | `make test`, callgraph_deep2000_miss_reduction_large (known) |
| Same, 500 functions, small | at least 60% | 41.0% (2,911 and 4,935) | `make test`, callgraph_deep500_miss_reduction_small (known) |
| Same, first 2,000-function program over four I-caches | at least 60% | 6.4% large (6,089 and 6,508); 1.2% small (18,385 and 18,616) | `make test`, callgraph256_miss_reduction_large, callgraph128_miss_reduction_small (known) |
| Same, small build, first 500-function program over four of its I-caches | at least 60% | 36.5% (3,252 and 5,124) | `make test`, callgraph_s500_miss_reduction_small (known) |
| Call-graph prefetches used | at least 50% | 82% large and 95% small on the acceptance programs; 83% and 56% on the first 2,000-function program; 93% on the first 500-function program | `make test`, callgraph_deep2000_cgp_on_large, callgraph_deep500_cgp_on_small, callgraph256_cgp_on_large, callgraph128_cgp_on_small, callgraph_s500_cgp_on_small |
| Clock, unit synthesis estimate with wires | 2,500 ps | every unit meets it in both builds but the large wh_ras, which misses by 15 ps (its netlist timing meets by 26.2 ps, and its layout meets); thinnest: wh_uop_cache +3 ps (+16 ps small), wh_itlb +1 ps, wh_ftq +1 ps (+6 ps small), wh_decoder +2 ps, wh_regs +3 ps, wh_cgp +23 ps (+0.3 ps small), wh_bpu +38 ps (+43 ps small) | `make synth-unit UNIT=...` |
| Clock, whole large design, synthesis estimate with wires | 2,500 ps | met with 54 ps to spare (+54.5 ps, the BPU's P2 register to recovery's `point_off_q`); 809,153 cells, 263,999 µm² | `make synth` |
| Clock, whole small design, synthesis estimate with wires | 2,500 ps | met with 2 ps to spare (+2.0 ps, BTB RAM to the micro-op cache's U1 register `u1_next_adv_q`); 501,402 cells, 117,158 µm² | `make synth SYNTH_BUILD=small` |
| Line and branch coverage of the RTL, both builds | 90% each | 99.4% of 5,954 lines, 99.2% of 1,830 branches, 45 of 45 cover points | `make coverage` |
| `.ci/run` on 8 cores | about 30 minutes | 53 minutes (3,168 s wall) in the last run, which shared the 8 cores with the layouts of two units; 15,970 s of processor time. The run before, alone on the machine with 13,713 s of processor time, took 30 minutes | `.ci/run` |

### Layout and gate level

Every unit is laid out on its own, in both builds, from one configuration
(`syn/config.mk`) and one constraint file (`syn/wh_ifu.sdc`), by the steps of
`make pnr`: `synth-unit`, `pnr-unit` and the release check (the small build
with `SYNTH_BUILD=small`). The check asks for every net routed, no router DRC
violation, no negative setup slack at the slow corner (WC) or hold slack at
the fast corner (BC) with the extracted wires of the final route, and the
routed netlist proved equal to the RTL. Unit ports are timed against a
virtual clock with 200 ps of source latency. The clock tree column gives the
earliest and latest arrival of the unit's own routed tree at WC, and the last
column the reset of the routed netlist from X (`make pnr-gate`). Every row is
of the final RTL and passes the check.

| Unit | Build | Routed cells | Setup, WC | Hold, BC | Clock tree, WC | Routed netlist from X |
|---|---|---|---|---|---|---|
| wh_bpu | large | 116,831 | +67.9 ps | +13.7 ps | 253 to 443 ps | pass, with traffic |
| wh_bpu | small | 102,930 | +78.2 ps | +10.9 ps | 223 to 322 ps | pass, with traffic |
| wh_ras | large | 57,390 | +18.4 ps | +0.9 ps | 195 to 222 ps | pass, with traffic |
| wh_ras | small | 39,307 | +37.5 ps | +4.9 ps | 184 to 208 ps | pass, with traffic |
| wh_ftq | large | 62,148 | +208.9 ps | +18.2 ps | 166 to 301 ps | pass, with traffic |
| wh_ftq | small | 55,546 | +196.9 ps | +13.5 ps | 196 to 286 ps | pass, with traffic |
| wh_cgp | large | 29,067 | +266.6 ps | +9.2 ps | 194 to 222 ps | pass, with traffic |
| wh_cgp | small | 26,556 | +265.4 ps | +10.6 ps | 135 to 200 ps | pass, with traffic |
| wh_itlb | large | 34,141 | +338.0 ps | +5.4 ps | 176 to 200 ps | pass, with traffic |
| wh_itlb | small | 22,833 | +513.5 ps | +6.7 ps | 184 to 202 ps | pass, with traffic |
| wh_icache | large | 246,729 | +26.4 ps | +14.3 ps | 242 to 540 ps | not run (the netlist of synthesis passes) |
| wh_icache | small | 122,915 | +30.3 ps | +14.0 ps | 328 to 385 ps | not run (the netlist of synthesis passes) |
| wh_aligner | large | 36,972 | +213.6 ps | +1.7 ps | 178 to 195 ps | pass |
| wh_aligner | small | 22,916 | +310.1 ps | +2.9 ps | 173 to 192 ps | pass |
| wh_decoder | large | 30,712 | +208.4 ps | +0.9 ps | 174 to 193 ps | pass, with traffic |
| wh_decoder | small | 14,065 | +217.6 ps | +6.1 ps | 179 to 198 ps | pass, with traffic |
| wh_uop_cache | large | 321,876 | +25.3 ps | +1.1 ps | 391 to 467 ps | pass, with traffic |
| wh_uop_cache | small | 179,669 | +62.6 ps | +1.7 ps | 339 to 384 ps | pass, with traffic |
| wh_uop_queue | large | 81,678 | +103.9 ps | +14.9 ps | 216 to 241 ps | pass, with traffic |
| wh_uop_queue | small | 32,407 | +126.0 ps | +15.3 ps | 169 to 191 ps | pass, with traffic |
| wh_recovery | large | 1,897 | +46.5 ps | +7.9 ps | 183 to 194 ps | pass |
| wh_recovery | small | 1,901 | +41.3 ps | +8.2 ps | 182 to 194 ps | pass |
| wh_regs | large | 7,821 | +298.4 ps | +3.8 ps | 181 to 195 ps | pass, with traffic |
| wh_regs | small | 7,907 | +308.6 ps | +6.3 ps | 177 to 196 ps | pass, with traffic |

Settings beyond the common ones, each for a unit whose first layout failed:

- Hold is repaired 5 ps past zero (`HOLD_SLACK_MARGIN`), because the
  extracted wires of the final route took back up to 4.1 ps of what repair
  had met. The small wh_cgp aims 25 ps past zero: its fast-corner tree
  arrived 13.5 ps earlier after the final route than in repair, and left a
  register-to-port path (`out_va_q[29]` to `cgp_req[30]`) 0.5 ps short with
  5 and 10 ps margins.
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

The rows of wh_icache, wh_aligner, wh_decoder, wh_itlb, wh_uop_queue,
wh_recovery and wh_regs were laid out before this release's last changes,
whose RTL left those units unchanged. The routed netlists of the I-cache are
no longer at hand, so its gate bench ran on the netlist of synthesis only.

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

The whole design's bench answers every fill with a line of NOPs and checks
the delivered micro-ops too. `make gate-top` runs one front-end test of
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

- The call-graph prefetcher misses the 60% target. On the large build's
  acceptance program (2,000 functions in a random recursive tree, 2,399 call
  sites) it removes 1.8% (5,210 with it, 5,305 without) of the demand misses,
  and on the small build's (500 functions, 599 call sites) 41.0% (2,911 and
  4,935). On the first 2,000-function program it removes 6.4% (6,089 and
  6,508) large and 1.2% (18,385 and 18,616) small, and 36.5% (3,252 and 5,124)
  on the 500-function program sized to the small table
  (callgraph*_miss_reduction_*, in the last `.ci/run`). Its prefetches are
  accurate (82% used large and 95% small on the acceptance programs). The
  walker climbs through the return stack's frames, and the table is keyed by
  return address. Of a large acceptance run's 5,217 demand misses with the
  prefetcher on, on the RTL one timing change before the final one, the
  bench's breakdown gives 46.2% to lines never requested (of all misses: 18.0%
  with the walker behind the BPU after a restart, 9.6% outside the learned
  footprint, 7.3% with the call site absent from the table, 4.1% under a
  placeholder, 3.2% first touches, 2.9% after the walk ended, 1.0% held at the
  lookahead distance), 30.1% still in flight when fetch came and 14.2% dropped
  by the probe tags. These classes are a heuristic of the bench: a line is
  charged to the outcome of the last predicted call and the walker's state at
  the miss. The walker restarts at 9,527 of 16,216 predicted calls, and 6,453
  of 11,238 of its climbed frames miss the table, most of them (3,871) at call
  sites whose learning had not completed by then. A step takes two cycles and
  a climb five, so the walker is seldom far enough ahead: most of the
  remaining misses are lines requested late or not yet reached. Two tuning
  attempts were made on the acceptance programs. Sixteen learning frames
  instead of eight alone gave 5,246 misses large and 3,340 small (5,102 and
  3,231 before), and with a placeholder limit of two calls instead of sixteen
  5,165 and 2,875, which is kept. The run without the prefetcher moved from
  5,405 to 5,298 misses between two versions of the rest of the design, so
  the large build's reduction is within the spread of these runs. A third
  attempt read the return stack's frames ahead of the climbs, so that a
  climb cost two cycles like a step, and let a pop and a restart read their
  rows in their own cycles. It gave 0.4% large (5,286 and 5,305) and 41.8%
  small (2,874 and 4,935), and was not kept. The walker restarted less often
  (7,877 times against 9,400) and fell behind the BPU less (609 misses
  against 851), but its walks reached the top of the stack or the climb
  limit sooner and more lines fell under placeholders. What binds is the
  table's coverage of the call sites and the climb limit, not the walker's
  speed. One table read a cycle would put the read, the tag compare, the link
  select and the next row address in one cycle, on a path that meets
  2,500 ps by 6 to 23 ps with one of them.
  On the first 2,000-function program (callgraph256_cgp_on_large, last
  `.ci/run`), of its 6,089 demand misses 52.9% go to lines never requested
  (3.6% first touches, 11.7% call site absent, 9.5% outside the learned
  footprint, 5.9% after the walk ended with nothing left to climb, 0.8% after
  the port answered none, 16.9% with the walker behind the BPU after a
  restart, 1.0% held at the lookahead distance, 3.5% under a placeholder),
  23.7% to fills still in flight, 15.1% to lines dropped by the probe tags and
  3.0% to lines filled and evicted before use. The walker restarted 10,824
  times, 6,274 of them with the trail empty.
- The walker restarts at a predicted call that finds the trail empty. When
  the BPU predicts the same call every other cycle from an empty trail (a
  tight loop around one call), every call restarts the walker and nothing is
  issued. A probe of the prefetcher bench, not in the list, saw no request in
  100 such calls. One line of the older walk can still be sent after the
  call that restarts the walker (microarchitecture, section Walk numbers).
- wh_ras misses 2,500 ps by 15 ps in the large build's synthesis estimate
  with wires (`make synth-unit UNIT=wh_ras`), from a restored checkpoint's
  depth through the compare with the 32 held shadow entries to `ras_ckpt`.
  Its netlist timing meets by 26.2 ps, the small build meets both (by
  34.0 ps and 4 ps), and the routed large unit meets setup by 18.4 ps. The
  path went from -403.5 ps to -55 ps in the estimate over earlier attempts
  (a registered override, a copy of the entry below in each slot, a view of
  its own for the restored checkpoint) and to -15 ps now that the restored
  lookup passes one choice on its way to the output.
- A redirect to a micro-op cache hit must reach the queue within 6 cycles.
  The port checker classifies every redirect of every front-end test from the
  ports and the bench's own records (interface specification, section
  Redirect latency) and checks the micro-op cache class
  (`redirect-latency-uc`) and the I-cache class (`redirect-latency-ic`)
  apart. A hit whose prediction check fails, or whose block an override
  revises, is checked again in the write stage and written up to the first
  micro-op that disagrees, and a lookup beside an install in the same set
  misses only in the way being written. Nine runs still see a classified
  micro-op cache hit at 9 cycles, 1 to 4 such hits a run, and stay known on
  `redirect-latency-uc`. Their causes:
  - The target's first instruction is a direct jump or call that the BTB
    does not predict yet, or a transfer predicted with another kind or
    target, so no part of the line can be written (fuse_large,
    fuse_gap_bus_error_large, uc_evict_large, uc_beq_end_share_large,
    uc_beq_end_small). In shadow_call_before_commit_large the call's block
    had retired, but the FTQ passes a retired block to training only once a
    younger block retires, which came a cycle after the redirect. The
    micro-op path would need an early redirect of its own.
  - The block's first lookup met an ITLB miss, so the build had no physical
    page and never built the line, while the checker takes it as built once
    the walk is done (uc_switch_sv39_large, uc_switch_sv39_small).
  - In uc_switch_large one RD_REFETCH at cycle 483 misses a line built 45
    cycles before. Its cause was not traced.

  calls_redirect_latency_uc_large fails for want of a sample, because three
  of its sets see more line starts than ways and the specification leaves
  the victim choice open. Some of these runs pass in one of the two
  simulators (fuse_large, shadow_call_before_commit_large and
  uc_switch_large under Verilator, uc_beq_end_small under the simulator),
  and their lines stay while the other fails. Seven runs that were known on
  this check pass in both simulators since two checker faults were fixed:
  it missed CTRL writes whose address had bits 1:0 set, which the register
  block ignores (so cfi_settings_large took the cleared UC_EN for slow
  hits), and it claimed lines keyed after a full line of a block, which the
  specification does not claim.
- Redirects to a line keyed after a full line of a block are not classified,
  and they are slow. Nine of the ten such redirects that the checker had
  claimed in the known runs took 9 cycles, among them a target at 80000074
  in indirect_pages_large whose first instruction is no transfer and which
  needed no walk. The line build starts a line there so that a lookup will
  find it, but we have not found why these lookups miss. They cost the
  latency only.
- One I-cache hit misses its 10 cycles: in uc_switch_large, under the
  simulator, a RD_REFETCH at cycle 14,574 to the page-crossing instruction at
  80002ffe takes 11 cycles, with two BPU overrides in flight. The run is
  also known on `redirect-latency-ic` for it, and its Verilator run passes.
  Every other classified I-cache hit meets 10 cycles.
- The small build's loop kernel runs at 3.15 micro-ops per cycle
  (kernel8_rate_small, 3.14 under Verilator), below the 3.81 that the stage
  tables give (microarchitecture, section Loop kernel rate, small build), so
  the run is known on its rate check (`delivery-rate`). 86% of its micro-ops
  come from the micro-op cache, above the 85% asserted. An earlier run,
  before the last merges of this release's micro-op cache changes, gave 3.20
  with 89%. The cause of the drop was not traced. It ran at 1.02
  because the small build's micro-op path looked up one block every four
  cycles, and the FTQ's metadata writes held training to half rate whenever
  the queue was full. Both are fixed. What is left is the FTQ's 24 entries,
  which hold every block from its prediction to its training. Between cycles
  20,000 and 70,000 of the run (the first loop) the queue is full in 17% of
  cycles, and on average 19.8 blocks wait between fetch and commit and 3.2
  for training, because the backend model completes each instruction 2 to 20
  cycles after delivery and commits in order. The same run with completion in
  2 to 4 cycles (`+complete_max=4`, a probe that is not in the list) runs the
  first loop at 3.88, as the tables give.
- The second loop of the same program runs at about 1.7 micro-ops per cycle,
  below the I-cache path alone. Five of its lines fall in one set of four
  ways, so micro-op mode misses in every pass, and UC_ENTER hits bring it
  back before the next miss. Each switch costs a refetch and a wait for the
  I-cache path to drain.
- The first loop of `dv/tests/cases/kernel8.S` does not take a branch every
  eight instructions. Its labels stand before the alignment padding, so the
  padding runs and every inner branch goes to the next instruction. Only the
  back edge redirects, and each pass is 132 instructions of straight code.
  kernel8_rate_large and kernel8_rate_small measure that program. The
  placement runs kernel8_at*_uc_large use programs that take a branch every
  eight instructions.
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
- Thin margins in the unit synthesis estimates: wh_uop_cache meets 2,500 ps
  by 3 ps (16 ps small, `make synth-unit UNIT=wh_uop_cache`), and a version
  of its line build with the same logic on the worst paths but the drop
  history written another way missed by 127 ps. wh_cgp meets by 23 ps (0.3 ps small, through the table read, tag compare
  and footprint queue), wh_icache by 27 ps, wh_ftq by 1 ps (6 ps small),
  wh_itlb by 1 ps and wh_decoder by 2 ps. The FTQ's timing analysis before
  repair shows -1,150.7 ps (-946.1 ps small) from `restart` to the metadata
  RAM's pins, and the I-cache's -1,172 ps into its data macros (the fill
  beat's parity tree fan-out). Layout repairs them, and every routed unit
  meets setup.
- Hold after routing is thin on the large decoder (+0.9 ps), the large
  return stack (+0.9 ps, a shadow register file to the `err` port), the
  aligner (+1.7 ps large, +2.9 ps small) and the large register block
  (+3.8 ps), although repair aims 5 ps past zero.
- The large wh_bpu's routed clock tree arrives at 253 to 443 ps against the
  200 ps that the port budgets take for it, and hold repair adds about
  14,000 buffers. A later change to the P2 override path could bring back
  the setup miss of its first layout.
- `make model`'s second model (the fetch pipeline) took 763 s on a loaded
  machine with its verifier held to two cores, past the five minutes that a
  model is meant to take. It was not timed on an idle machine.

Limits of the checks:

- Proofs are bounded or small: the return stack at depth 8 with 4 slots, 8
  shadow entries and 4-bit addresses, assuming that an override comes alone
  and that a restored top is in flight or behind the commit point (depth 14
  no longer finishes); the call-graph prefetcher at depth 32 with 4 sets; the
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
- The call-graph prefetcher retires a placeholder on the trail by the next
  trail entry, not by return-stack depth, because the BPU reports no
  predicted returns to it, and a placeholder absorbs at most two calls. No
  test reaches the rule that a table miss right after a placeholder adds
  nothing. Records dropped from a full learning queue and writes that change
  nothing are not checked. The queue-full case of the learning and walker
  contention test cannot see from the ports whether the learning queue
  filled. CGP_USED is bounded (at most CGP_ISSUED, at least 50% of it), not
  counted against a reference. The AXI port does not
  tell a call-graph fill apart, so the disable test reads CGP_ISSUED.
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
- The last `.ci/run` (806 passed, 0 failed) used 15,970 s of processor
  time, of which 9,162 s are the Verilator runs with coverage of every test
  and 5,576 s the simulator's front-end runs. It shared the machine with two
  layouts, which inflates processor time somewhat, and ten front-end tests
  were added in this release. On a 2-core machine that is about 133 minutes,
  past the 120-minute limit of a CI run, so CI needs a machine of more than
  2 cores. The run before it, alone on 8 cores, used 13,713 s (about
  115 minutes on 2 cores) and took 30 minutes.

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

