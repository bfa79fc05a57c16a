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
reset ports. After an early redirect at an instruction split across a page
end, the FTQ keeps the instruction's second parcel in a block of its own, so
a later rewind completes it with the right parcel, and a call predicted while
every return-stack slot holds an uncommitted call no longer waits for a
commit. In micro-op mode a jump split across a page end goes to the I-cache
path even when the BPU overrides a younger block, and the watchdog counts
through fetch's own refetches and early redirects. A restore gives back its
checkpoint's return-stack top whatever a dropped path pushed, and a return
under a call that lost its slot is delivered not taken. The micro-op cache
installs every line that a decode group closes, checks installs for a copy
on the full tag and never matches a predicted slot of kind CFI_NONE. The
I-cache sends a packet in the cycle of its block's override, and the BPU
learns a fused transfer at its second instruction. The unit constraints now
split every boundary's period between its two sides and time the reset
release. The layout table says which rows are of which RTL. The tables below
give each target beside its measured figure and the make target that
measured it. The known issues list the targets that are missed and the
limits of the checks. None of them is a wrong micro-op, a data corruption or
a hang.

### Features

- 64-entry zero-bubble uBTB, and a block-keyed main BTB (8K entries, 4-way)
  that overrides it in the second cycle, with far targets through a region
  table.
- TAGE direction predictor (bimodal base and six tagged tables up to 256 bits
  of global history, four in the small build) and ITTAGE indirect target
  predictor (four tagged tables), overriding in the third cycle, with global,
  path and folded histories restored from per-block checkpoints.
- Return stack: 32 speculative slots linked in allocation order, checkpointed
  per block, in which a push with every slot taken reuses the slot of the
  oldest call in flight, over a 512-entry shadow call stack of committed state
  that refills underflow, checks every committed return, logs a mismatch and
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
| Redirect to first micro-op, I-cache hit | at most 10 cycles | every classified I-cache hit of every front-end run within 10 cycles; at most 9 in the return-stack overflow runs, whose target blocks push while every slot holds an uncommitted call | `make test`, ras_push_full_*, ras_push_deep_*, page_split_loop_*, page_split_lui_*, and the port checker in every front-end test |
| Redirect to first micro-op, micro-op cache hit | at most 6 cycles | every classified hit of every front-end run within 6 cycles but in cfi_settings_large under Verilator, where a register write clears UC_EN after the redirect and the port checker keeps the class it gave at the redirect (5 for the control-flow program, 19 of 19 under the simulator and 20 of 20 under Verilator, and for the early-redirect programs, 24 to 40 hits a run); calls_redirect_latency_uc_large has no classified hit | `make test`, cfi_redirect_latency_uc_large, uc_early_*, uc_next_override_*, uc_short_blocks_*, uc_jump4_*, uc_fuse_branch_*, uc_three_lines_large, uc_tag_fold_large, uc_slt_branch_large, and the port checker in every front-end test (cfi_settings_large and calls_redirect_latency_uc_large known) |
| Loop with a taken branch every 8 instructions, large | at least 5.0 micro-ops per cycle from the micro-op cache | 7.45 over the whole run with the switch from the I-cache path (7.44 under Verilator); 7.21 to 7.22 from the micro-op cache at six placements in a line, 99.9% of the micro-ops from it | `make test`, kernel8_rate_large, kernel8_at*_uc_large |
| Same loop, small build | none in the requirements; 3.68 micro-ops per cycle and 74% from the micro-op cache by the stage tables for this program | 2.87, 81.0% from the micro-op cache | `make test`, kernel8_rate_small (known) |
| Straight-line code, large | none | 5.28 | `make test`, straight_large |
| Straight-line code, small | none | 1.61 (82 demand misses in 1,749 cycles) | `make test`, straight_small |
| Returns predicted, recursion to depth 400, large | at least 99% | 99.57% | `make test`, recurse_returns_large |
| Returns predicted, recursion through five call sites chosen by data, to depth 400, large | at least 99% | 99.92% | `make test`, recurse_sites_large |
| Returns predicted inside the shadow stack's window, recursion to depth 600 | at least 99% | 100.0% large, 99.92% small | `make test`, deep_large, deep_small |
| Returns to the top of the call stack predicted after a restore, recursion whose bottom mispredicts while a wrong path calls past every return-stack slot | every such return once its address has returned before (a restored checkpoint equals the stack before the speculation) | every one, in the nine ras_restore_* runs and the two ras_chain_restore_* runs, in both simulators | `make test`, ras_restore_*, ras_chain_restore_* |
| Mispredicted branches, branches whose outcomes repeat every eight iterations (correlate) | at most 5% | 0.43% large, 0.41% small (23.4% and 22.9% with TAGE off) | `make test`, correlate_large, correlate_small |
| Mispredicted branches, loops with trip counts up to 32 | at most 5% | 3.61% large, 1.74% small (10.9% and 12.1% with TAGE off) | `make test`, trips_large, trips_small |
| Mispredicted dispatch jumps, bytecode interpreter in its own handler layout | at most 10% | 0.33% large, 0.0% small (94.7% and 95.0% with ITTAGE off). ITTAGE's path history keeps bits 4:1 of each taken transfer's address, so handlers whose jumps share those bits are not told apart | `make test`, interp_large, interp_small |
| Demand misses removed by the call-graph prefetcher, acceptance program, 2,000 functions in a random recursive tree, large | at least 60% | 34.5% (3,569 with it, 5,449 without) | `make test`, callgraph_deep2000_miss_reduction_large (known) |
| Same, 500 functions, small | at least 60% | 73.8% (1,271 and 4,848) | `make test`, callgraph_deep500_miss_reduction_small |
| Same, small build, 2,000 functions over four of its I-caches (the requirements' shape) | at least 60% | 9.0% (16,138 and 17,743) | `make test`, callgraph_deep2000_128_miss_reduction_small (known) |
| Same, first 2,000-function program over four I-caches | at least 60% | 15.7% large (5,534 and 6,564); 8.3% small (17,430 and 19,009) | `make test`, callgraph256_miss_reduction_large, callgraph128_miss_reduction_small (known) |
| Same, small build, first 500-function program over four of its I-caches | at least 60% | 54.2% (2,417 and 5,273) | `make test`, callgraph_s500_miss_reduction_small (known) |
| Call-graph prefetches used | at least 50% | 87.2% large and 95.1% small on the acceptance programs; 67.9% small on the 2,000-function program over four small I-caches; 87.0% and 65.8% on the first 2,000-function program; 97.2% on the first 500-function program | `make test`, callgraph_deep2000_cgp_on_large, callgraph_deep500_cgp_on_small, callgraph_deep2000_128_cgp_on_small, callgraph256_cgp_on_large, callgraph128_cgp_on_small, callgraph_s500_cgp_on_small |
| Clock, unit synthesis estimate with wires | 2,500 ps | under the port budgets of `syn/wh_ifu.sdc`, met by wh_cgp (+52 ps large, +17 ps small), wh_ras (+24, +34), wh_regs (+4, +10), wh_decoder (+5, +12), wh_uop_queue (+5, +2), wh_aligner (+2, +3) and wh_itlb (+1, +4); missed by wh_bpu (-124, -148), wh_recovery (-70, -65), wh_ftq (-46, -46), wh_icache (-44, -24) and wh_uop_cache (-77, -4), each on a port path (known issues, Sign-off) | `make synth-unit UNIT=...` |
| Clock, whole large design, synthesis estimate with wires | 2,500 ps | met with 83 ps to spare, without relaxing the clock; 940,427 cells, 281,353 µm² | `make synth` |
| Clock, whole small design, synthesis estimate with wires | 2,500 ps | met with 0 ps to spare, without relaxing the clock; 595,104 cells, 129,761 µm² | `make synth SYNTH_BUILD=small` |
| Line and branch coverage of the RTL, both builds | 90% each | 99.6% of 7,008 lines, 99.3% of 2,078 branches, 46 of 46 cover points | `make coverage` |
| `.ci/run` on 8 cores | about 30 minutes | 22 minutes (1,328 s wall and 10,219 s of processor time, all 1,333 checks passed, on a clean clone of this version with no layout beside it; the slowest stages were the Verilator runs, 1,313 s, and the mutants, 1,308 s) | `make ci`, `.ci/run` |

### Layout and gate level

The whole design is past the size that the flow takes in one piece, so
`make pnr` lays out every unit on its own, in both builds, from one
configuration (`syn/config.mk`) and one constraint file (`syn/wh_ifu.sdc`).
For each unit and build it runs `synth-unit`, `pnr-unit`, the release check
and the routed netlist from X (`pnr-gate`), and then it runs the large
netlist of `make synth` through one front-end test (`gate-top`) and its
reset from X, so `make synth` goes first. It writes one line a check to
`build/results/pnr.txt`, 50 lines (two a unit and build, and the two
whole-design runs), and fails unless it holds them all and each is a pass;
`make pnr-tally PNR_FILE=...` counts a result file the same way. The check
asks for every net routed, no router DRC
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

Every row below is of this version's RTL under the crossing table of
`syn/wh_ifu.sdc`. Seven of the 24 layouts miss the release check: the
large and small wh_bpu and wh_recovery and the large wh_uop_cache miss
setup, each on paths to or from ports, and the
equivalence checks of both wh_cgp layouts end undecided, and their routed
netlists fail their reset benches (known issues, Sign-off). Every other row
passes, and every routed netlist whose
equivalence check finished was proved equal to the RTL. The wh_itlb,
wh_decoder, wh_aligner, wh_uop_queue and wh_regs rows are layouts of RTL
that this version leaves as it was, and were not made again; every other
unit was laid out again in both builds.

| Unit | Build | Routed cells | Setup, WC | Hold, BC | Clock tree, WC | Routed netlist from X |
|---|---|---|---|---|---|---|
| wh_bpu | large | 129,148 logic (348,286 in all) | **-55.2 ps** | +0.3 ps | 141 to 298 ps | pass, with traffic (control outputs known, 200 blocks, 16 overrides, 184 metadata writes, 16 calls) |
| wh_bpu | small | 116,661 logic (307,687 in all) | **-48.8 ps** | +0.8 ps | 144 to 230 ps | pass, with traffic (control outputs known, 200 blocks, 16 overrides, 184 metadata writes, 16 calls) |
| wh_ras | large | 101,914 logic (235,254 in all) | +23.9 ps | +7.5 ps | 244 to 280 ps | pass, with traffic (calls, a restore, an override and two frame reads) |
| wh_ras | small | 63,510 logic (146,635 in all) | +52.1 ps | +3.8 ps | 196 to 225 ps | pass, with traffic (calls, a restore, an override and two frame reads) |
| wh_ftq | large | 86,389 logic (181,502 in all) | +2.1 ps | +8.3 ps | 128 to 361 ps | pass, with traffic (control outputs known, 8 blocks fetched) |
| wh_ftq | small | 59,805 logic (136,064 in all) | +5.0 ps | +6.2 ps | 100 to 234 ps | pass, with traffic (control outputs known, 8 blocks fetched) |
| wh_cgp | large | 51,903 logic (193,708 in all) | +175.9 ps | +0.5 ps | 178 to 217 ps | **fail**: `ras_rd_valid` unknown from 5.18 us and `cgp_valid` from 5.21 us |
| wh_cgp | small | 45,645 logic (116,806 in all) | +122.0 ps | +9.7 ps | 142 to 216 ps | **fail**: `ras_rd_valid` unknown from 1.34 us and `cgp_valid` from 1.38 us |
| wh_itlb | large | 34,016 logic (79,553 in all) | +200.7 ps | +4.8 ps | 180 to 204 ps | pass, with traffic (control outputs known, 15 hits) |
| wh_itlb | small | 22,726 logic (52,621 in all) | +241.0 ps | +5.0 ps | 181 to 200 ps | pass, with traffic (control outputs known, 15 hits) |
| wh_icache | large | 312,332 logic (903,051 in all) | +1.5 ps | +13.2 ps | 400 to 520 ps | pass, with traffic (control outputs known, 10 packets, 8 bursts) |
| wh_icache | small | 149,760 logic (547,097 in all) | +2.6 ps | +7.0 ps | 225 to 423 ps | pass, with traffic (control outputs known, 10 packets, 6 bursts) |
| wh_aligner | large | 39,061 logic (83,066 in all) | +120.8 ps | +2.1 ps | 177 to 196 ps | pass |
| wh_aligner | small | 23,960 logic (50,597 in all) | +167.6 ps | +2.8 ps | 176 to 193 ps | pass |
| wh_decoder | large | 37,605 logic (65,145 in all) | +60.0 ps | +10.2 ps | 163 to 184 ps | pass, with traffic (control outputs known, 96 micro-ops) |
| wh_decoder | small | 15,788 logic (29,563 in all) | +58.9 ps | +2.4 ps | 177 to 195 ps | pass, with traffic (control outputs known, 48 micro-ops) |
| wh_uop_cache | large | 397,175 logic (1,010,890 in all) | **-14.3 ps** | +25.6 ps | 356 to 403 ps | pass, with traffic (control outputs known, 32 micro-ops from the I-cache path and 16 from the cache, 0 refetches) |
| wh_uop_cache | small | 236,866 logic (475,447 in all) | +4.2 ps | +25.1 ps | 298 to 387 ps | pass, with traffic (control outputs known, 40 micro-ops from the I-cache path and 16 from the cache, 0 refetches) |
| wh_uop_queue | large | 90,968 logic (200,812 in all) | +33.5 ps | +14.9 ps | 197 to 224 ps | pass, with traffic (control outputs known, 144 micro-ops delivered) |
| wh_uop_queue | small | 36,938 logic (81,358 in all) | +28.2 ps | +14.8 ps | 168 to 188 ps | pass, with traffic (control outputs known, 72 micro-ops delivered) |
| wh_recovery | large | 2,543 logic (4,154 in all) | **-92.1 ps** | +4.9 ps | 185 to 196 ps | pass, with traffic (control outputs known, 4 restart cycles) |
| wh_recovery | small | 2,539 logic (4,142 in all) | **-84.2 ps** | +5.2 ps | 186 to 197 ps | pass, with traffic (control outputs known, 4 restart cycles) |
| wh_regs | large | 8,734 logic (19,013 in all) | +114.7 ps | +3.3 ps | 179 to 193 ps | pass, with traffic (control outputs known, 9 transfers) |
| wh_regs | small | 8,799 logic (19,481 in all) | +142.4 ps | +5.3 ps | 180 to 196 ps | pass, with traffic (control outputs known, 9 transfers) |

Settings beyond the common ones, each for a unit whose first layout failed:

- Hold is repaired 5 ps past zero (`HOLD_SLACK_MARGIN`), because the
  extracted wires of the final route took back up to 4.1 ps of what repair
  had met. The small wh_cgp aims 25 ps past zero: its fast-corner tree
  arrived 13.5 ps earlier after the final route than in repair, and left a
  register-to-port path (`out_va_q[29]` to `cgp_req[30]`) 0.5 ps short with
  5 and 10 ps margins. wh_bpu aims 25 ps past zero too, after its first
  layouts of this version missed hold by 7.1 ps large and 8.5 ps small on
  the final route's wires, and so do the small wh_uop_queue (0.2 ps short
  from `count_q` to `deliver_valid` with 5 ps) and the large wh_decoder
  (3.2 ps short from its last stage to `uop`). The micro-op caches aim
  25 ps past zero as well, because the large one's write data paths into
  its data RAMs ended 13.7 ps short with 5 ps. With 25 ps the large layout
  of this RTL meets hold by 25.6 ps. The small one met 25 ps on the global
  route's wires, and the detailed route's extracted wires took 25.7 ps of
  it back on one of those paths (`ins_data_q` into a data RAM's write
  data), so its setup and hold are repaired once more on those wires after
  the detailed route, which left +25.2 ps. The large wh_bpu, wh_icache and
  wh_uop_cache and the small wh_bpu take the same repair after the detailed
  route (`PNR_ROUTED_REPAIR` in `tools/synth.mk`), because they miss setup
  on the extracted wires. It took the large wh_icache from -120.1 ps to
  -23.2 ps, and the large wh_uop_cache's layout of this RTL ends at
  -14.3 ps with it.
- The large wh_icache's clock tree is built with a bound of 100 ps on its
  skew (`PNR_TREE_SKEW` in `tools/synth.mk`). Left free, the tree spanned
  303 to 561 ps at WC and launched the tag bank select `u_tags.a_odd_q`,
  on its way through the tag compare to `uc_inval`, 357 ps after the port
  clock, which missed by 23.2 ps. With the bound the tree spans 399 to
  513 ps and the layout meets by 1.3 ps. The same bound made wh_bpu worse
  (-65.8 ps large, -52.3 ps small), so it is not used there.
- The register files of wh_icache, wh_ras and wh_uop_cache carry their pins
  on one edge. Scripts in `syn/` place them in rows or columns with every
  pin edge facing standard cells, at an offset from the M5 tracks that
  routes at the pins. With the default macro placement, the large wh_ras
  left 779 router violations at the pin edges of its shadow register files.
  The micro-op cache's columns each hold one data tile of every way, because
  columns of one way sent every data bit across the core and left the global
  route 197,000 tracks short. It is placed at a density of 0.40, because at
  0.60 hold repair found no room for its buffers beside the registers that
  take the ports and ended at -136.1 ps. The placer raises a density
  under 0.44 to 0.44 in both of its cores, so 0.35 gives the same layout.
- The large wh_bpu is laid out at 55% utilization with its clock pin at the
  middle of the top edge. Its RAM macros are 82% of its area, so the default
  40% left the rows 12% full, the clock pin landed at a corner, and the tree
  arrived 496 ps late at the worst register. That layout missed setup by
  159.4 ps from the P2 block start to `ras_ovr_valid`, although the same
  logic meets with about 137 ps to spare on a tree that arrives at 200 ps.
- The large wh_ftq is placed at a density of 0.50. At 0.60 a layout of the
  previous RTL missed hold by 31.9 ps from the `meta` and `ckpt` inputs into
  the metadata RAMs and the checkpoint buffer, where repair found no room
  for padding.
- The large wh_ras met setup after one RTL change: the restored checkpoint's
  lookup in the held shadow entries now passes one choice on its way to
  `ras_ckpt`, instead of three in a row.

The layouts ran on a machine loaded 15 to 60 times over, and the flow's
stages took from under a minute (wh_decoder, wh_regs) to 21 minutes (the
large wh_icache) without synthesis or equivalence.

`make pnr-gate UNIT=wh_NAME` runs a unit's routed netlist from unknown
register values in the simulator, with the bench `syn/gate/tb_NAME_gate.sv`,
and checks that every control output is known from the reset edge on and
every payload whose valid is high. Benches marked "with traffic" then drive
known traffic and check it against their own expectations. With
`GATE_NETLIST=synth` the same bench runs on the netlist of `synth-unit`.
Every unit's bench passed on its netlist of synthesis in both builds, on
the previous RTL for wh_bpu, wh_ras, wh_ftq, wh_cgp, wh_icache,
wh_recovery and wh_uop_cache (not repeated on this RTL, whose routed
netlists are in the table above), and
`make pnr-gate UNIT=wh_ifu GATE_NETLIST=synth` runs the reset of the whole
design:

| Netlist of synthesis | Result | Make target |
|---|---|---|
| every unit, both builds | pass | `make pnr-gate UNIT=wh_NAME GATE_NETLIST=synth GATE_VERILATOR=no` |
| wh_ifu, large | pass: 67 cycles checked, 24 fills, 262 micro-ops delivered | `make pnr-gate UNIT=wh_ifu GATE_NETLIST=synth GATE_VERILATOR=no` |
| wh_ifu, small | pass: 67 cycles checked, 6 fills, 96 micro-ops delivered | the same with `SYNTH_BUILD=small` |

The runs of the whole design, and `make gate-top` on straight_large and
straight_small below, are of this version's RTL. loops_reset_large is of
the previous version's RTL and was not repeated. The whole
design's bench answers every fill with a line of NOPs and checks the
delivered micro-ops too. `make gate-top` runs one front-end test of
`dv/tests/list` on the whole design's netlist from `make synth`, from X, in
place of the RTL. The bench is then built with `WH_GATE_LEVEL`, which leaves
out the RAM flips, the prefetcher's miss monitor and the bound assertions of
`formal/sva`, and its port checker watches the netlist's ports. Results, each
with the same cycle count as the RTL run:

| Netlist and test | Result | Make target |
|---|---|---|
| large, straight_large | pass, 886 cycles, 2,189 of 2,189 trace entries matched | `make gate-top` |
| large, loops_reset_large | pass, 23,299 cycles with three resets in traffic, 17,226 of 17,226 trace entries matched (179 s, 2.8 GB peak) | `make gate-top GATE_TEST=loops_reset_large` |
| small, straight_small | pass, 1,749 cycles, 2,189 of 2,189 trace entries matched (12 s) | `make gate-top SYNTH_BUILD=small` |

The gate-level runs above leave out the Verilator build of their benches,
which takes over an hour on a netlist of 80,000 cells. It was run on
wh_regs and wh_recovery in both builds, on their routed and synthesized
netlists, where it passed, and once on the large aligner.

### Known issues

Failing tests stay in `dv/tests/list` with a `known` line that names the
check it excuses and gives the reason, and `make ci` reports them without
failing. Any other failing check of such a run fails it. Every known failing
test fails on a latency, a prediction or a figure, but smc_uc_init_small,
which fails on `err_irq` in the first cycle of reset (below), and none on a
wrong micro-op or a hang.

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
- `make pnr` fails on seven of the 24 unit layouts of this version: wh_bpu
  and wh_recovery in both builds and the large wh_uop_cache miss setup on
  paths to or from ports, and the equivalence checks of both wh_cgp layouts
  end undecided, whose routed netlists also fail their reset benches.
  Sign-off below gives each worst path. The whole design meets 2,500 ps in
  its synthesis estimate by 83 ps large and 0 ps small.
- Five units miss 2,500 ps in their synthesis estimates under the port
  budgets of `syn/wh_ifu.sdc` (`make synth-unit`), each on a port path that
  is part of a path through several units (see Sign-off): wh_bpu by 124 ps
  large and 148 ps small, wh_recovery by 70 ps and 65 ps, wh_ftq by 46 ps
  in both, wh_icache by 44 ps and 24 ps, and wh_uop_cache by 77 ps and
  4 ps. These figures are of this RTL, from the synthesis step of its
  layouts; the I-cache's and the micro-op cache's layouts meet setup in
  spite of them, but for the large micro-op cache.
  The BPU forms the blocks of the four direction pairs at P2 and lets the
  directions pick one last, forms one P1 block and puts the return-stack top
  in last, and recovery forms its flush and restart from one-hot selects of
  finished results, so that the late valid bits only enable them. wh_ras
  meets (+24 ps large, +34 ps small). The micro-op cache's worst paths run
  from `fetch_block` to `itlb_req_va`, a multiplexer between two ports
  whose estimate moved by tens of picoseconds between RTL variants, and the
  BPU's estimates moved by up to about 90 ps between runs on one RTL.
- A redirect to a micro-op cache hit must reach the queue within 6 cycles.
  The port checker classifies every redirect of every front-end test from the
  ports and the bench's own records (interface specification, section
  Redirect latency) and checks the micro-op cache class
  (`redirect-latency-uc`) and the I-cache class (`redirect-latency-ic`)
  apart. calls_redirect_latency_uc_large still fails for want of a sample,
  because three of its sets see more line starts than ways and the
  specification leaves the victim choice open.
- An early redirect from a probe costs about 2 cycles on its target block,
  because the handover refetch drops the I-cache path's copy of the
  redirecting block. A fused AUIPC and JALR that the return-stack hints make a
  return still misses the micro-op cache.
- The small build's loop kernel runs at 2.87 micro-ops per cycle
  (kernel8_rate_small, in both simulators), below the 3.68 that the stage
  tables give for the program (microarchitecture, section Loop kernel rate,
  small build), so the run is known on its rate check (`delivery-rate`).
  81.0% of its micro-ops come from the micro-op cache, above the 74%
  asserted. The first loop runs at 3.35 instead of 4.0, because the 24-entry
  FTQ holds 23 or 24 blocks in every cycle of it (full in 16.3% of cycles),
  20.0 of them between fetch and commit and 3.2 waiting for training: the
  backend model completes each instruction 2 to 20 cycles after delivery and
  commits in order. With completion in 2 to 4 cycles (`+complete_max=4`, a
  probe that is not in the list) it runs at 4.00. The second loop falls
  short of 2.67. Five of its lines fall in one set of four ways, and after
  the UC_ENTER hits the I-cache path still owes about 9 blocks, so micro-op
  mode starts near the line the set has just lost and misses within two
  lookups.
- While every return-stack slot holds a call in flight, a redirect's own
  call and the call of its target block still push at once and take the
  slot of the oldest call in flight, and every other block that pushes waits
  for a commit. A restore gives back its checkpoint's top whatever took its
  slot, but a call under that top whose slot was taken stays lost until it
  commits. A pop that reaches it predicts nothing, from the stack or from
  the BTB, so the return is delivered not taken. The walker and
  call-report ports find no frame for a lost call, which costs the
  call-graph prefetcher those frames. The overflow runs (ras_push_full_*,
  ras_push_deep_*) predict 99.95% to 99.98% of their returns in both
  simulators, and every return to the top of the call stack after a
  restore is predicted in the ras_restore_* runs, and in the call-chain
  runs (ras_chain_restore_*), whose wrong paths push into the full stack
  over the top of an older checkpoint. The same runs checking every return
  to the top of the call stack (ras_chain_top_*, known) see f's return
  predicted not taken at times with no restore before it, first at cycle
  4,484 large and 4,086 small under the simulator. The cause was not traced.
  Main BTB training can drop the return from the entry of a block whose
  conditional branch was taken, and P2 then overrides the uBTB's correct
  return with that entry, so the return is predicted not taken. Probes of
  two random recursions (recurse_bottom.py, small build, seeds 6006 and
  6122, with the restore runs' exact check, not in the list) saw two and
  three such returns early in each run, on the RTL before this version's
  return-stack change.
- A seed does not give the same run in both simulators. The models step on
  every falling edge of `clk`, and under the simulator the clock's change
  from X to 0 at time zero counts as one, so the models take a step at time
  zero that draws from the shared generator. Reset is then released a cycle
  earlier and every later draw differs. A run that fails under one simulator
  only (cfi_settings_large) gets other stimuli under the other one.
- cfi_settings_large takes 9 cycles under Verilator from a mispredict
  redirect at cycle 1136 to 0x8000008a, which the port checker classifies
  as a micro-op cache hit, against 6. A CTRL write clears UC_EN in the next
  cycle, before the micro-op cache writes the probe, so the block comes
  from the I-cache path at cycle 1145, as UC_EN off requires. The checker
  keeps a redirect's class when UC_EN is cleared before its first
  micro-op. The run passes under the simulator.
- smc_uc_init_small, started from a random state, has `err_irq` high in the
  first cycle of reset and low from the next. The testbench now starts the
  reset synchronizer released after the random state is written, which
  cleared the same failure on the other seeds that showed it, and the cause
  on this seed was not traced.
- Two checks of the testbench are thin on some seeds, as a soak of 1,005
  runs showed: the parity runs that flip every RAM pick the RAMs at random,
  so about 5% of seeds of calls_parity_all_small leave one of its 63 RAMs
  unflipped and fail their case check, and uc_drop_parity_small's floor of
  10 micro-ops reaching the line build after a drop is met by 5 to 60
  across seeds.
- The micro-op cache's line build does not build a block that saw more than
  eight I-cache line drops while its micro-ops were in flight, or whose own
  miss evicted a line of its set. That costs a pass on the I-cache path, not
  a wrong micro-op.
- Two weaknesses were found by reading this version's RTL and were not run
  or mended. In the micro-op cache, the I-cache path's debt is kept across
  an override only when the override keeps the last block that the path
  took. If the path has taken X and X+1, the mode has gone to the micro-op
  cache and P3 then overrides X, the override squashes X+1 and the debt ends
  while X is still in F1 or F2, so X's micro-ops are dropped as copies. An
  early redirect from X then brings back the loop of the micro-op path's
  refetch before it, which the watchdog ends (it counts through fetch's own
  flushes). In the return stack, an override's or restart's write-back of a
  lost top puts an older call over a younger call still in flight, so slots
  are no longer lost in allocation order, and a later pop of a lost call
  names the call number below it, which can be a kept call of another path.
  That return is then mispredicted. It needs more calls in flight than the
  stack has slots.

Sign-off:

- The gate-level runs of the whole design use the netlist of synthesis, which
  has no layout, and the cell models without timing. No routed netlist of
  the whole design exists, because the units are laid out one by one. On a
  netlist the front-end bench checks the ports and the micro-op stream only,
  without the invariants of `formal/sva`. The Verilator half of the
  gate-level runs was left out for every unit but wh_regs and wh_recovery.
- `make synth` ran once on this RTL in each build and meets 2,500 ps in its
  synthesis estimate by 83 ps large and by 0 ps small, whose latest path
  runs from `u_bpu.learn_q` to the uBTB's `pend_idx`. The timing analysis
  after synthesis, with ideal clocks and no wires, shows -467.6 ps large
  and -408.0 ps small from `redirect_valid` into the FTQ's metadata RAM,
  and the reset synchronizer's unbuffered output counts there as a large
  recovery violation, as before. `make gate-top` and the whole design's
  `make pnr-gate UNIT=wh_ifu GATE_NETLIST=synth` pass on the netlists of
  this RTL in both builds (section Layout and gate level).
- Thin margins in the unit synthesis estimates: wh_itlb meets 2,500 ps by
  1 ps (4 ps small), wh_aligner by 2 ps (3 ps small), wh_regs by 4 ps,
  wh_decoder by 5 ps and wh_uop_queue by 5 ps (2 ps small).
- Some paths through several units need more than the 2,500 ps period on
  their sides together. The port budgets give each shortfall to one unit,
  which then misses by it. The worst paths of the missing units are:
  - wh_bpu: the return-stack checkpoint's top bits (`ras_ckpt[161]`, in at
    1,050 ps) through the P1 block's return target to `ftq_wr_block`;
  - wh_recovery: `bpu_ovr_valid` to `flush`, the override arriving at
    1,100 ps and broadcast as a flush in the same cycle;
  - wh_ftq: `wr_valid` to `fetch_valid`, the write bypass of the block that
    P1 writes;
  - wh_uop_cache: `fetch_block` to `itlb_req_va`, the block start sent to
    the ITLB in micro-op mode;
  - wh_icache: `ovr_block` to `fpkt_valid`, the overridden block's length
    checked against the lines F2 holds, so that the packet leaves in the
    override's cycle.

  The budget script lists 36 paths through several units over the period
  at bit level, among them the override and restart valid bits through
  recovery's flush into the micro-op cache, the aligner and the FTQ, and
  the FTQ's checkpoint read through the return stack and the BPU's return
  target into the FTQ's write bypass. The needs are taken per bus from
  `ports.txt`, so a bit that only ends at a register is charged the worst
  path of its bus, and a need measured under a loose budget is longer than
  synthesis could make it. The list therefore overstates. Regenerated from
  the runs of this version's RTL under the current table, the shortfalls
  grow (wh_uop_cache 1,029 ps, wh_bpu 687 ps), so the table in the SDC is
  the one generated from the previous RTL's runs, under which the unit
  estimates above were measured. Closing these paths needs a register on
  the flush and restart broadcast or per-bit needs from synthesis, and
  neither was done. The table budgets the return stack's `ras_full` at
  1,040 ps, from a run in which it came from logic; it now comes from
  registers.
- wh_ftq meets setup by 2.1 ps large and 5.0 ps small, from `wr_valid` to
  `fetch_valid`. The checkpoint bank selects reach `ckpt_rd_data` with
  10.7 ps to spare large.
- Hold after routing is thin on the aligner (+2.1 ps large, +2.8 ps small),
  the small decoder (+2.4 ps), the large register block (+3.3 ps), the
  small return stack (+3.8 ps) and the large call-graph prefetcher
  (+0.5 ps), although repair aims 5 ps past zero, and on wh_bpu (+0.3 ps large,
  +0.8 ps small), which aims 25 ps past zero.
- Seven layouts of this version miss the release check (`make pnr`,
  section Layout and gate level), so `make pnr` fails. The worst paths:
  - wh_bpu, large -55.2 ps and small -48.8 ps, from the return-stack
    checkpoint's top bits (`ras_ckpt[161]`) through the P1 block to
    `ftq_wr_block`. The BPU forms the uBTB block's shape when the entry is
    written, compares the uBTB tags a cycle ahead and raises
    `ftq_ovr_valid` without the restart, which every reader already ranks
    below it (microarchitecture, Branch prediction pipeline).
  - wh_recovery, large -92.1 ps and small -84.2 ps, from `bpu_ovr_valid`
    and the backend `redirect` to `flush` and from `redirect_valid` to the
    restart's valid bit. These paths are one to five cells from input to
    output, and the crossing table gives them 0 ps (`bpu_ovr_valid` at
    1,100 ps to `flush` at 1,150 ps, `redirect_valid` at 1,000 ps to the
    restart's valid at 1,050 ps), less than the port buffers alone take.
    The table hands wh_recovery the shortfall of the chains through it:
    the backend redirect or BPU override through recovery to the registers
    of every flush and restart reader needs more than the period in the
    unit budgets. Closing them needs shorter flush and restart paths in the
    readers, with a table set again from them, or the override and backend
    valids carried to the readers themselves. Neither was done. Layouts
    with the repair after the detailed route gave -98.4 ps and -92.5 ps.
  - wh_uop_cache, large -14.3 ps, from `fetch_block` to `itlb_req_va`, the
    block start sent to the ITLB in micro-op mode. This path runs from port
    to port and is the only failing endpoint. The unit's tree reaches its
    registers at 356 to 403 ps at WC. On earlier RTL, larger or smaller sink
    clusters, another slew aim, larger buffers and inverters gave trees of
    379 to 555 ps, none shorter than the default.
  The large units' trees reach their registers at 360 to 620 ps at WC,
  against the 200 ps of port clock latency that the budgets assume, which
  costs their register-to-port paths up to about 400 ps.
- The wh_cgp layouts meet setup and hold in both builds, but their
  equivalence checks end undecided (exit 2). On the synthesized large
  netlist the check also ends undecided after 1,200 s, with the registers
  kept as written by synthesis, and after 1,500 s with the reset named, the
  checker finding no relation between the registers of the two designs.
  The large routed netlist also fails its reset bench: `ras_rd_valid`
  turns unknown from 5.18 us and `cgp_valid` from 5.21 us, and on the small
  one from 1.34 us and 1.38 us, while the synthesized netlists pass the same
  bench. Neither was traced.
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
- `make formal` limits each prover process to 600 s of processor time, with
  a wall-clock limit of 1,800 s against a hang. The return-stack runs use
  bitwuzla and the micro-op cache proof boolector, because yices runs past
  that limit on them (Formal proofs, section Sizes and results, gives each
  run's time). The limits of the tests and mutants are wall-clock, so a
  heavily loaded machine can turn a long mutant run (M19) or a long test
  into a failure.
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
  is unbuffered before placement, at -61.7 ns (-42.4 ns small).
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
- A full `.ci/run` takes 1,328 s of wall time for 10,219 s of processor
  time on 8 otherwise idle cores, so on a 2-core machine it is about an hour
  and a half.

## Folders

| Folder | Content |
|---|---|
| rtl/ | the design, one module per file, and the two file lists |
| dv/ | unit testbenches, the top-level testbench and reference model, test programs, mutant table |
| doc/ | interface specification, microarchitecture, design review, test plan |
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

