Test plan
=========

We check the front end at three levels. Each unit that carries hard state has
its own testbench with an independent model written from this specification.
The top-level bench runs RISC-V programs against a backend model and checks
every micro-op that survives the flushes against the transaction-level
reference model. Proofs at small sizes and protocol models cover what random
simulation reaches least often. Every test runs under the simulator and is
built and run under Verilator, from fixed seeds, and a planted fault in a copy
of the RTL (the mutant table) must be caught by the test its row names.

Top-level bench
---------------

The bench (``dv/tb/env``) holds an AXI4 memory and L2 model, a page walker
model, an APB agent with a register model, and a backend model. The backend
follows the instruction trace of the program, resolves control transfers after
a random delay, which builds wrong-path depth, commits retire-through, takes
traps on fault micro-ops and issues FENCE.I and SFENCE.VMA where the trace has
them. The reference model (``dv/tb/ref``) decodes the trace, fuses pairs and
keeps the committed call stack. Port checks bound to the top cover the AXI,
walker, APB and delivery handshakes and the latency of every redirect, and
the invariants proved in ``formal/`` are bound into their units.

Every test of ``dv/tests/list`` belongs to one of the groups below. A name
with ``*`` stands for every test that matches it, and ``_large``/``_small``
for a test in each build.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Group
     - Tests
     - What it shows
   * - every program, both builds
     - ``calls``, ``cfi``, ``fuse``, ``indirect``, ``loops``, ``recurse``,
       ``rvc_split``, ``straight`` and ``unwind``, each ``_large``/``_small``
     - the stream is right under random latency (4 to 40 cycles), any order
       of IDs and backpressure on AR and delivery
   * - AXI ordering and latency
     - ``loops_in_order_large``, ``calls_slow_l2_small``,
       ``indirect_fast_l2_large``
     - fill ordering and the MSHRs under extreme latencies
   * - backpressure
     - ``calls_pressure_large``, ``fuse_pressure_small``, ``cfi_refetch_large``
     - backpressure on every port, deep wrong paths and random refetches
   * - redirects around overrides
     - ``correlate_override_redirect_*``, ``correlate_override_predecode_small``,
       ``page_ends_override_predecode_large``
     - backend redirects one to three cycles after delivery, refetches and
       interrupts while the direction predictor overrides many blocks,
       predecode redirects after BTB flips among the overrides, and
       overrides while the FTQ is full
   * - random initial state
     - ``rvc_split_init_*``, ``calls_init_large``, ``recurse_sites_init_large``,
       ``uc_drop_evict_init_large``, ``smc_uc_init_small`` (known: ``err_irq``
       high in the first cycle of reset)
     - nothing relies on initial values
   * - translation
     - ``calls_sv39_user_large``, ``recurse_sv48_super_small``,
       ``indirect_pages_large``, ``straight_sv48_user_small``,
       ``calls_direct_trap_large``, ``indirect_interrupts_large``,
       ``recurse_interrupts_small``
     - Sv39, Sv48, superpages, user mode, planted page and access faults,
       direct traps and interrupts
   * - demand-fill bus errors
     - ``calls_bus_error_large``, ``loops_bus_error_small``,
       ``rvc_split_bus_split_large``, ``straight_bus_error_direct_small``
     - SLVERR and DECERR fault exactly the instruction whose parcel lies in the
       line, including the second parcel of a split instruction
   * - reset in traffic
     - ``loops_reset_large``, ``calls_reset_small``
     - reset of the block in mid-traffic, held 1 to 20 cycles, with traffic on
       every port in the first cycle after ``rst_n`` rises
   * - parity flips
     - ``straight_parity_large``, ``calls_parity_small``,
       ``loops_parity_all_large``, ``calls_parity_all_small``,
       ``loops_parity_all_turn_large``
     - flips in the RAMs leave the stream unchanged, and the ``_all`` runs
       require a flip in every RAM of the build (``+flip_all_rams``). The
       ``_turn`` run flips the RAMs in turn (``+flip_in_turn``), so two
       flips can meet in one tag row, keep its parity good and make two ways
       match one lookup
   * - corner cases
     - ``rvc_split_page_fault_split_*``, ``straight_fence_i_in_flight_large``,
       ``rvc_split_sfence_crossing_large``, ``rvc_split_sfence_unmap_large``,
       ``rvc_split_sfence_unmap_uc_small``,
       ``calls_redirect_on_parity_fill_large``,
       ``loops_redirect_on_parity_refill_large``,
       ``calls_redirect_on_parity_refill_small``
     - see Corner cases below
   * - measurements
     - ``loops_rate_large``, ``cfi_redirect_latency_large``,
       ``kernel8_rate_*``, ``kernel8_pressure_large``,
       ``recurse_returns_large``, ``unwind_returns_large``
     - redirect latency on an I-cache hit (limit 10), micro-ops per cycle on
       the loop kernel (at least 5.0 in the large build, and the 3.68 with
       74% from the micro-op cache that the stage tables give for the small
       build), returns predicted on recursion to depth 400 (at least 99% in
       the large build), one SHADOW_MISMATCH per unwind
   * - registers, error log, interrupt, counters, watchdog
     - ``straight_regs_large``, ``loops_regs_reset_small``,
       ``cfi_settings_large``, ``fuse_gap_bus_error_large``,
       ``rvc_split_gap_bus_error_small``, ``loops_demand_bus_log_large``,
       ``calls_demand_bus_log_small``, ``loops_data_parity_large``,
       ``recurse_data_parity_small``, ``calls_err_irq_large``,
       ``fuse_err_irq_small``, ``indirect_mispredicts_large``,
       ``cfi_mispredicts_small``, ``straight_watchdog_large``,
       ``calls_watchdog_slow_small``, ``loops_watchdog_large``
     - the register map, log records, ``err_irq`` and the mispredict count at
       the ports. A bus error that only run-ahead, prefetch or a wrong path
       reaches is logged as PREFETCH_BUS and faults nothing. A small watchdog
       limit leaves the stream unchanged
   * - return stack and predictors
     - ``recurse_sites_*``, ``correlate_*``, ``trips_*``, ``interp_*``,
       ``shadow_*``, ``deep_*``, ``cross_*``, ``recurse_bottom_*``
     - the accuracy targets below, the shadow-stack records and counter
       against the reference, recursion deeper than the shadow stack, and
       deep calls, unwinds and wrong-path calls under random latency,
       backpressure and redirects
   * - micro-op cache and prefetch: the I-cache path alone
     - ``*_ic_only_*``
     - calls, loops, rvc_split and fuse in both builds with UC_EN clear, so
       that the I-cache path keeps its own runs now that the micro-op cache is
       on after reset
   * - micro-op cache and prefetch: loop kernel at six offsets
     - ``kernel8_at*_uc_large``
     - 5.0 micro-ops per cycle from the micro-op cache, large build
   * - micro-op cache and prefetch: redirect latency
     - ``cfi_redirect_latency_*``, ``calls_redirect_latency_*``
     - at least one classified sample of the class each run asks for, with
       the limits that every test applies
   * - micro-op cache and prefetch: instruction misses
     - ``callgraph*``
     - the call-graph prefetcher removes 60% of the demand misses of the
       acceptance programs and half of its prefetches are used; a shorter
       program of the same shape under random latency, out-of-order IDs,
       backpressure, bus errors, TLB faults, parity flips and reset in
       traffic matches the reference
   * - micro-op cache and prefetch: corner cases
     - ``smc_*``, ``callgraph_deep500_short_fence_in_flight_*``,
       ``loops_uc_parity_large``, ``calls_uc_parity_small``,
       ``calls_redirect_on_parity_fill_uc_*``,
       ``rvc_split_sfence_crossing_uc_large``
     - code stores with FENCE.I while micro-op lines are built, FENCE.I with
       a fill of the patched line on the bus, parity flips in the micro-op
       cache, a redirect in the cycle a fill lands, SFENCE.VMA during a
       page-crossing fetch
   * - directed front-end cases
     - the block of ``dv/tests/list`` on directed inputs at page, window and
       block ends
     - see Directed front-end cases below
   * - random programs around page ends
     - ``page_ends_*``
     - see Random programs around page ends below
   * - micro-op cache: directed cases
     - ``uc_*``
     - a line hit by blocks with other ends, a BTB entry that predicts a
       taken jump on an ordinary instruction of a cached line, a fused pair
       cut by a shorter block, inclusion after I-cache evictions, path
       switches inside a block and inside split instructions, and line drops
       between the I-cache read and the line build

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tests
     - Case and the check that shows it was reached
   * - ``rvc_split_page_fault_split_*``
     - a 32-bit instruction across a page end whose second page faults. The
       fault micro-op has ``len`` 4 and ``tval`` at the second parcel
       (``stream``)
   * - ``rvc_split_sfence_crossing_large``,
       ``rvc_split_sfence_crossing_uc_large``
     - the second page of each crossing instruction faults first, and the
       trap handler's SFENCE.VMA maps it before the instruction is fetched
       again
   * - ``rvc_split_sfence_unmap_large``, ``rvc_split_sfence_unmap_uc_small``
     - the reverse order. With ``+refault_split`` the SFENCE.VMA of every
       trap (interrupts at 20 per mille of commits) unmaps the second page of
       each crossing instruction that has committed since its page was last
       mapped, so an instruction fetched with a good translation must fault
       on its next fetch. A run with no such fault fails ``case``
       (``split_refaults``, 1 large and 2 small in both simulators)
   * - ``straight_fence_i_in_flight_large``,
       ``callgraph_deep500_short_fence_in_flight_*``, ``smc_evict_*``
     - FENCE.I with fills in flight. The bench counts the FENCE.I that
       commit while a fill of a line they patch is on the bus
       (``fences_over_fills``), whose data is the old code. Only
       ``smc_evict``, whose patched line is evicted before each FENCE.I and
       called right after it, reaches that (38 of 40 in both builds under the
       simulator, 37 under Verilator), and requires 10
       (``+fence_line_in_flight_min``). The call-graph runs show 0 in both
       builds under the simulator. The ports do not tell a run-ahead or
       call-graph fill from a demand fill
   * - ``calls_redirect_on_parity_fill_*``,
       ``loops_redirect_on_parity_refill_large``,
       ``calls_redirect_on_parity_refill_small``
     - a refetch in the cycle a fill's last beat lands (``+refetch_on_fill``).
       Parity is checked on reads of the arrays, so a fill with a parity
       error is the refill of a line that a data parity error dropped. The
       ``_refill`` runs flip a bit in every I-cache row every 600 cycles with
       the micro-op cache off, and count the refetches sent as a line filled
       before lands again (``refill_redirects``, 18 large and 5 small under
       the simulator, 15 and 4 under Verilator), at least one being required
       (``+refill_redirect_min``). The
       ``_parity_fill`` runs flip bits of random RAMs and count nothing
   * - ``deep_*``
     - recursion deeper than the shadow stack, see Return stack and
       predictor tests

The figures in this table come from runs of these tests alone
(``dv/scripts/run_tests.py --simulators sim,verilator --only NAME``, the
runner of ``make top``), on the list's seeds. Every new run passed in both
simulators.

Redirect latency
~~~~~~~~~~~~~~~~

The port checker counts the cycles from each backend redirect to the first
micro-op valid at the port, which must be the instruction at the target. It
classifies the redirect when it arrives as a micro-op cache hit, an I-cache
hit or neither, by the rules of the interface specification, section
Redirect latency, and fails the test when a micro-op cache hit takes more
than 6 cycles or an I-cache hit more than 10. The check runs in every test of
``dv/tests/list`` in both builds, with no plusarg.
``cfi_redirect_latency_large`` and ``cfi_redirect_latency_ic_large`` also
run the backend model's own limit on cache hits (``+redirect_limit=10``).

The classification uses only the ports and the testbench's own records: the
ARs and R beats of every fill, the walks and their leaves, the micro-ops
presented, the CTRL writes and the RAM bit flips it made. It claims a hit
only where no victim choice could have removed the code, so large programs
give few samples. Every run reports:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Measure
     - Content
   * - ``redirect_uc_hit_samples``, ``redirect_ic_hit_samples``
     - redirects measured in each class
   * - ``redirect_uc_hit_latency_max``, ``redirect_ic_hit_latency_max``
     - worst latency in each class, ``none`` without a sample
   * - ``redirect_uc_hit_over_limit``, ``redirect_ic_hit_over_limit``
     - samples over 6 and over 10 cycles
   * - ``redirect_uc_sets_over_ways``
     - micro-op cache sets that saw more line starts than ways, whose
       targets can no longer be classified as micro-op cache hits
   * - ``redirect_unclassified_REASON``
     - redirects left out, by the first rule that failed: ``fence_i``,
       ``target_range``, ``itlb_miss``, ``line_not_filled``, ``ram_flip``,
       ``set_full``, ``ftq_full``, ``fetch_fault``, ``fill_into_set``,
       ``superseded``

The checker matches CTRL writes on the word address, as the register block
ignores address bits 1:0. It claims no micro-op cache line keyed after a full
line of a block, which the specification does not claim, and it leaves out
the blocks of a page walked since the redirect, which the line build does not
build in that pass.

The micro-op cache class and the I-cache class are separate checks, so a
known line for one does not excuse the other. Every classified I-cache hit of
every front-end run takes at most 10 cycles, and every classified micro-op
cache hit at most 6, but in the runs listed as known on
``redirect-latency-uc``. ``calls_redirect_latency_uc_large`` measures no
micro-op cache hit at all, because three of its sets see more line starts
than ways. ``cfi_settings_large`` takes 9 under Verilator on a redirect after
which a CTRL write clears UC_EN, which the design answers from the I-cache
path while the checker keeps the class it gave at the redirect.

Micro-op cache and prefetch measurements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two programs come from generators in ``dv/tests/cases``, which the case flow
runs with a fixed seed before it compiles them.

- ``callgraph.py`` writes 2,000 functions in a random call graph with no
  cycle, in a random order in memory. A driver calls every root once a round
  and ``main`` runs four rounds, so every function runs at least four times.
  ``callgraph256`` has 256 KB of code for the large build and ``callgraph128``
  128 KB for the small one (463,000 and 227,000 instructions).
  ``callgraph_s500`` is the same generator scaled to the small build's
  table of 512 call sites: 500 functions in 128 KB, four times the small
  I-cache (223,000 instructions).
- ``callgraph.py`` also writes the prefetcher's acceptance programs, whose
  shape was fixed before anything was measured on them. Each is a random
  recursive tree: every function but ``f0`` has one caller, drawn uniformly
  from the functions before it, and about one function in five also gets a
  call from a second caller before it, as long as no function runs more
  than three times a round. Callees are then shared and reached from
  different return sites. ``main`` calls ``f0`` once a round.
  ``callgraph_deep2000`` has 2,000 functions in 256 KB for the large build
  and ``callgraph_deep500`` 500 functions in 128 KB for the small one, four
  times each build's I-cache, over four rounds. ``callgraph_deep500_short``
  is the 500-function program with three rounds.
  ``callgraph_deep500_short_fence`` also rewrites an instruction and
  executes FENCE.I before each round, then calls a function whose callee is
  the patched one.
- ``kernel8_at.py`` writes the loop of eight blocks, each of seven operations
  and a taken branch, with every block at byte offset 0, 2, 16, 32, 48 or 62
  of its line.

The generator prints the figures of each program it writes. A call's depth
is its place on the stack below the function that runs the round (the driver,
or ``f0`` in a tree), so a call made by that function has depth 1. The mean
is taken over every call of one round, each counted as often as it runs. The
generator fails, and the case flow with it, when the mean depth of
``callgraph_deep2000`` is below 6 or that of a 500-function tree below 5.

.. list-table::
   :header-rows: 1
   :widths: 28 12 8 14 12 14

   * - Program
     - Call sites
     - Roots
     - Calls a round
     - Mean depth
     - Instructions
   * - ``callgraph_deep2000``
     - 2,399
     - 1
     - 3,243
     - 7.13
     - 427,524
   * - ``callgraph_deep500``
     - 599
     - 1
     - 787
     - 5.67
     - 207,964
   * - ``callgraph_deep500_short``
     - 599
     - 1
     - 787
     - 5.67
     - 155,976
   * - ``callgraph256``, ``callgraph128``
     - 2,767
     - 739
     - 3,494
     - 2.69
     - 462,652 and 226,624
   * - ``callgraph_s500``
     - 698
     - 196
     - 841
     - 2.48
     - 223,260

Call sites count the call instructions in the functions and the driver. The
large table holds 2,048 call sites and the small one 512, so both acceptance
programs have more call sites than their build's table.

The warm-up is a share of the expected stream, given by
``+window_start_pm``. When the backend has committed that share, the APB
requester writes CNT_CLEAR for every counter, and the closing reads at the end
of the run give the counts over the rest. For the call-graph programs the
warm-up is 250 per mille, which is the first of the four rounds. Random APB
traffic is off (``+apb_pm=0``) in these runs, because it may clear counters.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - How it is measured
   * - micro-ops per cycle from the micro-op cache
     - the backend's delivery rate between 10% and 90% of the stream must be
       at least 5.0 (``+min_rate_milli=5000``), and UOPS_UC must be at least
       90% of UOPS_IC plus UOPS_UC after a warm-up of 10% (``+min_uc_pct=90``)
   * - redirect latency
     - every test, see below. ``+uc_redirect_limit`` and
       ``+ic_redirect_limit`` make a run fail when it measured no sample of
       that class, and can only lower the limit
   * - demand misses removed by the prefetcher
     - two runs from one seed, with CGP_EN clear (``+apb_init=ctrl:0x1fd``) and
       set, FTQ run-ahead on in both. The line ``compare NAME TEST BASELINE
       MEASURE PCT`` of ``dv/tests/list`` then requires DEMAND_MISSES of the
       enabled run to be at least 60% below the disabled one. It fails when
       either run failed
   * - prefetches used
     - CGP_USED at least 50% of CGP_ISSUED in the enabled run
       (``+min_cgp_used_pct=50``). No prefetch issued is a failure
   * - acceptance
     - ``callgraph_deep2000`` in the large build and ``callgraph_deep500`` in
       the small one, each run with CGP_EN clear and set from one seed, with
       the ``compare`` line at 60% and ``+min_cgp_used_pct=50``. The
       shallow programs (``callgraph256``, ``callgraph128``,
       ``callgraph_s500``) keep their pairs in the suite as measured figures
   * - no call-graph fill after CGP_EN is cleared
     - ``+cgp_off_at=N`` makes the requester read CGP_ISSUED at cycle N-1000,
       read it again and clear CGP_EN at cycle N, and read it once more 64
       cycles later (``+cgp_off_settle``). The count must rise before the
       write, so that the write falls while walks are issuing, and the
       closing read must equal the last sample. The AXI port does not tell a
       call-graph fill from another, so the counter stands in for it. The
       settling time covers requests the I-cache took before the write
   * - demand merges count as used
     - with FTQ run-ahead off (``+apb_init=ctrl:0x1fb``) and 150 to 300
       cycles of memory latency, most call-graph lines are still in flight
       when fetch needs them, so most uses are merges. CGP_USED must reach
       50% of CGP_ISSUED, and with ``+cgp_used_bound`` it must not exceed
       CGP_ISSUED over the whole run (a fill is used once at most). The
       ports do not show which fills a demand joined, so this is a bound and
       not an exact count

A limit with no sample to apply it to fails the run. For the bus errors on
prefetched lines, ``+axi_err_late`` makes the first lines requested after the
warm-up answer with SLVERR from then on. Warmed-up prefetches tend to reach
them first, but the ports do not tell a prefetch from a demand fill, so the
run requires at least one PREFETCH_BUS record, a DEMAND_BUS record for every
line whose access fault committed, and the stream to match the reference.

The prefetcher's figures are measured on the acceptance programs. The
call-graph runs that measure no figure use ``callgraph_deep500_short``,
whose first round learns the table and whose other two rounds walk it. Every
run must also match the reference one for one.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Test
     - Checks
   * - ``callgraph_deep2000_cgp_off_large``, ``callgraph_deep2000_cgp_on_large``
     - DEMAND_MISSES over the last three rounds with CGP_EN clear and set,
       and CGP_USED at least 50% of CGP_ISSUED with it set
   * - ``callgraph_deep2000_miss_reduction_large``
     - DEMAND_MISSES of the enabled run at least 60% below the disabled one
   * - ``callgraph_deep500_cgp_off_small``, ``callgraph_deep500_cgp_on_small``,
       ``callgraph_deep500_miss_reduction_small``
     - the same on ``callgraph_deep500`` in the small build
   * - ``callgraph_deep500_short_cgp_off_in_walk_large`` and ``_small``,
       ``callgraph_s500_cgp_off_in_walk_large``
     - CGP_EN cleared in the second round of the tree (``+cgp_off_at``), with
       the CGP_ISSUED checks above. The large run also stays on
       ``callgraph_s500``, because under Verilator the tree's walker issued
       nothing in the 1,000 cycles before the write at cycle 30,000
   * - ``callgraph_deep500_short_cgp_merge_large`` and ``_small``
     - run-ahead off and 150 to 300 cycles of latency, CGP_USED at least 50%
       of CGP_ISSUED and never above it
   * - ``callgraph_deep500_short_stress_large`` and ``_small``
     - random latency, out-of-order IDs, backpressure on AR and delivery,
       late resolution or refetches
   * - ``callgraph_deep500_short_pf_bus_error_large`` and ``_small``
     - SLVERR on 12 lines first requested after the first round
       (``+window_start_pm=333``), with the records above
   * - ``callgraph_deep500_short_faults_large``
     - Sv39 user mode with three faulting pages, parity flips and two
       bus-error lines
   * - ``callgraph_deep500_short_reset_small``
     - two resets, each 20,000 to 120,000 cycles after the last, in Sv39
       supervisor mode, so that both fall inside the program
   * - ``callgraph_deep500_short_btb_flip_large``
     - bit flips in the BPU's RAMs only (``+flip_ram=u_bpu``)
   * - ``callgraph_deep500_short_fence_in_flight_large`` and ``_small``
     - FENCE.I before every round, 30 to 60 cycles of latency. No FENCE.I
       met a fill of the patched line on the bus (``fences_over_fills`` 0
       in both builds under the simulator), so ``smc_evict_*`` holds that
       case

The shallow programs keep their disabled and enabled pairs and comparisons as
measured figures.

``run_tests.py`` writes the RAM list of the RTL under test into its output
folder before it builds the benches, so a RAM wrapper that a new unit adds
takes part in the ``+flip_pm`` flips with no further step. The copy in
``dv/tb/env`` is used only when that step fails, and the run says so.
``+flip_ram=TEXT`` limits the flips to the RAMs whose instance path holds
TEXT, such as ``u_bpu`` for the BTB.

Micro-op cache directed cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each case is a small assembly program in ``dv/tests/cases`` whose loop runs
the case several thousand times, with UC_ENTER at 1 (``+apb_init=uc_enter:1``)
so that lines are built and hit early. The plain runs add backpressure,
latency, random refetches or translation and must match the reference one for
one. The ``_share`` runs have random APB traffic off and require UOPS_UC to be
at least 20% of UOPS_IC plus UOPS_UC after a warm-up of 10%
(``+min_uc_pct=20``). That floor is not a performance figure. It only shows
that the micro-op cache delivered the case, which the stream match alone
cannot tell.

Two plain runs also show that the program reached both forms of its case.
``+watch_taken=PC,...`` requires the micro-op at each PC to commit at least
``+watch_min`` times predicted taken and as often predicted not taken, and
``+watch_fused=PC,...`` as often fused and unfused. The PCs are those of the
linked programs (``.dis`` in ``build/cases``), so they must follow any change
of a program's layout.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Program
     - Case
   * - ``uc_beq_end``
     - A 32-bit BEQ at byte 30 of a block started by a jump, so its first
       parcel is the last parcel of the 32-byte window, and of the second
       16-byte window in the small build. Its direction is taken for 256
       iterations, not taken for 256 and then follows an LFSR, so the line is
       built with the branch predicted taken and hit with it predicted not
       taken. A second copy starts not taken, and its BEQ also crosses an
       I-cache line. A wrong restart after the BEQ decodes its second parcel or
       drops the first instruction of its target.
   * - ``uc_btb_stale``
     - A loop whose fourth instruction is rewritten between a JAL and an ADDI
       every 96 iterations, with FENCE.I. The BTB keeps the taken jump that
       the JAL rounds trained, so the ADDI rounds look up a line of the same
       address with a taken slot on an ordinary instruction. Long commit
       delays keep the entry stale for many iterations, and one run adds BTB
       upsets (``+flip_ram=u_bpu``).
   * - ``uc_fuse_cut``
     - A 32-bit instruction that ends a block 2 bytes into the next one, so
       that block starts 2 bytes before its first instruction and ends
       between a LUI and its ADDI. A jump to that first instruction gives a
       block 2 bytes longer, which holds the fused pair. Entries alternate in
       rounds and at random, once for each window size.
   * - ``uc_evict``
     - A loop from byte 54 of one I-cache line into the next, with an ADDI
       across the line end. After each round, twelve lines of the same
       I-cache set, twice over, evict the loop's second line, and in the next
       round its first line. The loop is then hit again. The code never
       changes, so the stream shows that the line is built again and hit
       correctly, but not that the eviction cleared it.
   * - ``uc_switch``
     - Eight compressed instructions from byte 52 of a line and then 32-bit
       ones, running into a second and third I-cache line, with an XORI
       across the end of the second line and an ADDI across the page end.
       Every other round evicts the third line, which clears the micro-op
       lines of the second. In the large build the first block then hits its
       first micro-op line and misses its second. The page-crossing ADDI is
       never cached, so every iteration switches paths inside a block and
       inside that instruction. Two runs use Sv39 with 4 KB pages.
   * - ``uc_drop_evict``
     - Forty rounds of calls to twelve functions whose bodies share one
       I-cache set, more than the ways of either build, with the delivery
       port held back 40% of the time. Each call's fill evicts a line that a
       block read a few calls before, while that block's micro-ops still
       wait in the aligner and decoder. ``+uc_drop_fill_min=20`` requires at
       least 20 micro-ops that reach the line build after their I-cache line
       was dropped, counted by ``formal/sva/wh_ifu_uc_drop_sva.sv`` from the
       F2 packet, and the line build's assertions show that no line built
       from them is installed.
   * - ``uc_drop_parity``
     - Five passes over a straight body larger than the micro-op cache and
       smaller than the I-cache, with a data parity flip planted in every
       I-cache row every 1,200 cycles (``+data_flip_period=1200``), so a
       later read of a line finds the error and invalidates it while micro-ops
       of an earlier read of it are in flight. ``+uc_drop_parity_min=10``
       requires at least 10 such micro-ops.
   * - ``uc_early``
     - 24 sites, each at the start of its own 64-byte line (8 JAL, 8 C.J and
       8 calls). Each site is reached once, then a branch the BTB has never
       seen sends the backend back to it before the site's block can train
       the BTB, so the redirect lands on a built line that starts with a
       direct transfer the BTB does not predict. ``uc_early_large`` and
       ``uc_early_small`` require at least 20 micro-op cache hit samples
       within 6 cycles (``+uc_redirect_samples_min=20``) and every return
       predicted after warm-up (``+return_hit_min_pm=1000``), which checks the
       call's return-stack push. ``uc_early_refetch_*`` add a refetch when each
       mispredicted branch commits, 3 to 6 cycles after the mispredict, so
       that some meet the early redirect in one cycle. That meeting is
       arranged by timing and not confirmed at a signal.
   * - ``uc_early_stale``
     - Each of 12 rounds rewrites a site's JAL to a new target, with FENCE.I,
       so the BTB still holds the previous round's target and the hit redirects
       early on the differing target (``uc_early_stale_large`` and ``_small``,
       at least 10 samples).
   * - ``uc_next_override``
     - Eight sites, each in a line of its own, with a random BNEZ to a block
       of C.NOP and C.JR ra two instructions on, so mispredicts redirect to
       that block. The return lands on a block with a random BNEZ, whose
       first prediction the direction predictor often corrects. Each site is
       visited twice a round, and a FENCE.I empties both caches every round
       while the predictors keep the sites, so a target's line must be built
       in the round's first visits.
   * - ``uc_short_blocks``
     - Four segments, each a block of twelve micro-ops and three blocks of
       one C.J, so that decode falls behind fetch in the long block and then
       takes two short blocks a group. Every round runs the chain, empties
       both caches with a FENCE.I, runs it once more, and then calls one of
       its blocks at random through a table, so the indirect call
       mispredicts to a block whose line only that pass could build.
   * - ``uc_jump4``
     - Six loops whose head is a block holding only a taken 32-bit JAL, BEQ
       or call, run 2 to 8 times at random, so the closing branch
       mispredicts back to the head. A FENCE.I every round empties both
       caches while the predictors keep the loops.
   * - ``uc_fuse_branch``
     - A loop of eight ALU instructions and two fused compare-and-branch
       pairs. The first branch goes either way at random and skips one
       instruction when taken, so its mispredicts redirect to the compare of
       the closing pair, which is taken seven times in eight. A FENCE.I
       every round empties both caches while the predictors keep the loop,
       so the line keyed at the compare is built again each round from a
       block that the trained BTB entry shapes.
   * - ``uc_three_lines``
     - A jump to a block of ten instructions at 0x80000FAA, eight of them in
       its first line, which falls through to a C.NOP and a JALR at
       0x80000FCA. Decode falls behind in the long block, so one group takes
       its last four instructions and the next block's two and closes three
       lines: the full line from 0x80000FAA, the two-instruction line at
       0x80000FC4 and the line at 0x80000FCA. A BNEZ then branches to
       0x80000FCA at random, so its mispredicts redirect to the third line.
       A FENCE.I every round empties both caches, so each round builds the
       lines in one pass.
   * - ``uc_tag_fold``
     - Two pairs of blocks of a C.ADDI and a JAL whose keys share a set and
       differ only in address bits 15 and 1 (0x80003A44 and 0x8000BA46 in
       set 41, 0x8000ADEC and 0x80002DEE in set 55). Every round jumps to
       the first block of each pair and then takes a BNEZ at random to the
       second, so its mispredicts redirect to a line that earlier rounds
       built. The two tags of a pair fold to the same 8 bits, so a copy
       check on less than the full tag would take the second line as held
       and never install it.
   * - ``uc_slt_branch``
     - A loop at 0x80000E24 of eight ALU instructions and two pairs that the
       decoder fuses: an SLTI on a xorshift value with a BEQ over one
       instruction, taken at random, and at 0x80000E50 an SLTI on a count
       with the BNE that closes the loop, taken seven times in eight. The
       BEQ's mispredicts redirect to the second SLTI. After each exit a
       FENCE.I empties both caches and a JAL enters the loop again.

The ``uc_next_override``, ``uc_short_blocks``, ``uc_jump4``,
``uc_fuse_branch``, ``uc_three_lines``, ``uc_tag_fold`` and ``uc_slt_branch``
runs require a micro-op cache hit sample (``+uc_redirect_limit=6``), and each
target they redirect to must be delivered within 6 cycles once the checker
has seen its line built. A miss on such a target takes 9 cycles from the
I-cache path. None of these runs is listed as known.

We could not build the address-space case with QEMU user mode, which runs no
SFENCE.VMA or ASID change, and the specification does not give the BTB tag
width that two aliasing regions need. ``uc_btb_stale`` reaches the same
state, a taken BTB entry on an ordinary instruction of a cached line, with
code written at one address instead.

Directed front-end cases
~~~~~~~~~~~~~~~~~~~~~~~~

Each case is a small program in ``dv/tests/cases`` that places code at a
page, window or block end, or a bench option that sends the backend input at
the point of interest. Every run must match the reference one for one, and
the runs with ``+shadow_check`` also compare the SHADOW_MISMATCH records and
counter (see Return stack and predictor tests).

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Tests
     - Case
   * - ``page_end_call_*``, ``page_end_jump_*``
     - a call, and a jump back, whose second parcel lies in the next page.
       The ``_irq`` and ``_refetch`` runs add interrupts or backend
       refetches, so that rewinds pass through the block cut at the page
       end. The ``_watchdog`` runs set WD_LIMIT to 8 (the 64-cycle floor)
       with the backend ready in half of the cycles, but the watchdog
       restarted in none of them (CNT_WATCHDOG reads 0), so they show only
       that the short limit leaves the stream unchanged
   * - ``page_end_tail_*``
     - an ADDI across a page end whose second parcel is a C.J that the
       predictor learns as a taken block at the page start, entered in turn
       at the C.J and through the ADDI. The predecode redirect cuts the block
       before the page end inside the ADDI, and interrupts, refetches or the
       micro-op path rewind through it
   * - ``page_end_jal_uc1_*``
     - a loop from ``page_end_jal.py`` that draws a bit, skips three C.NOPs
       with a BEQ when it is clear and closes with a BNE when it is set, and
       otherwise runs an ADDI and a JAL ra across the page end at 0x80016000
       (small) or 0x8009E000 (large), so that the BNE's wrong path also
       delivers the ADDI and the JAL. UC_ENTER is 1, WD_LIMIT 1024, the
       backend is ready in 80% of cycles and resolves and completes 2 to 4
       cycles after delivery. A hang ends on the bench's watchdog of 5,000
       cycles, and the run needs every ADDI and JAL delivered
   * - ``window_end_call_large``, ``space_window_call_large``
     - a JAL at the window's last parcel, which extends its block by 2 bytes,
       and an AUIPC at offset 28 with its JALR at offset 32 of one block.
       The ``space_`` run puts the two at one virtual address in two
       address spaces
   * - ``fuse_block_end_large``, ``fuse_block_end_small``
     - an AUIPC and JALR pair entered once at the AUIPC and twice through
       the code before it, which puts the AUIPC at the last parcel of the
       window (offset 30, and 14 in the small build's ``fuse_block_end16``).
       The pair fuses only when it lies in one block
   * - ``space_stale_jump_*``, ``space_stale_cjump_large``,
       ``space_stale_jump_ic_only_large``
     - a taken JAL or C.J that starts a block in one address space, and an
       ADDI across the same address in the other, so the BTB predicts a
       transfer on the ADDI's second parcel
   * - ``stale_jump_smc_*``
     - the same with one address space, a FENCE.I rewriting the JAL into the
       ADDI
   * - ``stale_branch_align_*``
     - a taken BEQ learned at one alignment, entered a window earlier where
       its first parcel is the second parcel of a split ADDI
   * - ``page_cross_jalr_*``, ``page_cross_icall_*``, ``page_cross_return_small``,
       ``page_cross_csr_small``
     - a JALR, an indirect call, a return target and a CSRRWI across a page
       end with the micro-op cache on. The runs require no watchdog restart
       (``+watchdog_max=0``)
   * - ``page_cross_jalr_no_wd_large``, ``page_cross_icall_no_wd_small``
     - the same with WD_EN clear, so a hang is caught by the bench's own
       watchdog of 5,000 cycles
   * - ``call_rvc_refetch_*``
     - a compressed call at offset 6 of its block, refetched once at its
       commit after a mispredict (``+refetch_at_transfer``), so the BTB
       learns it at the wrong length
   * - ``space_call_len_*``, ``call_len_smc_*``
     - a 4-byte and a compressed call at one address, in two address spaces
       or rewritten by FENCE.I. The shadow stack must push each call's own
       return address
   * - ``shadow_empty_x_*``, ``shadow_empty_search_*``,
       ``shadow_empty_below_*``, ``shadow_fall_through_*``
     - scripts of calls and returns from ``shadow_script.py`` that empty the
       shadow stack by a mismatch, by a search and by returns below it, and
       a return to its own fall-through. The entries pushed afterwards are
       known and must be compared
   * - ``coroutine_*``
     - two co-routines that resume each other with JALR ra, 0(t0) and
       JALR t0, 0(ra), eight times a round. ``coroutine_no_ras_*`` run with
       RAS_EN clear. In ``coroutine_shadow_large`` the swaps run in a
       function whose return unwinds past the last co-routine entry, one
       SHADOW_MISMATCH, and main's epilogue retires after it
   * - ``ras_push_full_*``
     - a chain of calls four deeper than the return-stack slots (36 large,
       20 small), then a branch taken at random whose targets both push: a
       call in a line of its own and the call after the branch, and in the
       ``_coret`` runs a co-routine return at the far target. The fifth
       function reaches its call through a jump to one of 32 lines in one
       I-cache set, so the jump mispredicts and the line misses. The first
       four calls commit during the fill, and the rest of the chain fills
       every slot with calls in flight when the branch resolves. Branches
       resolve 2 to 4 cycles and instructions complete 40 to 60 cycles after
       delivery, with 40 to 60 cycles of memory latency. The runs take the
       micro-op cache on and off (``_no_uc``), require a sample of the
       class they target, no shadow-stack mismatch and 99% of returns
       predicted (``+window_hit_min_pm=990``)
   * - ``ras_push_deep_*``
     - the same chain sixteen calls deeper than the slots and without the
       gate, so that the chain's own calls fill every slot and wait for
       commits, and the returns follow at once. At least 99% of returns must be
       predicted, with no shadow-stack mismatch
   * - ``ras_restore_*``
     - a recursion from ``ras_restore.py`` to 12 frames with main's (6 in
       the small build), whose BGE skips the call at the bottom and goes to
       the return point of the call it skips. The predictors miss the
       bottom on some passes, and the wrong path then calls on until the
       BGE resolves, which can take it past every slot of the stack. On the
       way back each frame takes a BNE on a xorshift generator two times in
       five into a call of g, which calls h with JAL t0. The backend is
       always ready, resolves branches 4 to 14 cycles and completes
       instructions 2 to 4 cycles after delivery. Every return to the top
       of the reference's call stack must be predicted
       (``+return_top_miss_max=0``), the top that the BGE's restore brings
       back among them, with no shadow-stack mismatch. The ``_deep`` runs
       resolve branches 20 to 40 cycles after delivery, so that the wrong
       path goes further, and the ``_deep_no_uc`` runs clear UC_EN as well.
       ``ras_restore_1511_large`` runs the large program from another seed.
       In the ``_lap`` runs main first calls a leaf until the call that the
       restore brings back to the top falls in the slot given by the pass
       count, so that over the passes it takes every slot, the last one of
       a lap and the first of the next among them
   * - ``ras_chain_restore_*``, ``ras_chain_top_*``
     - two call sites in main that call f in turn, from ``ras_chain.py``.
       f starts with a BNE on a xorshift bit that leads to a chain of calls
       (31 functions large in ``ras_chain32``, 15 small in ``ras_chain16``),
       so that main's call and the chain hold every return-stack slot, and
       otherwise falls through to a C.JR ra. The last function holds a BNE
       that is never taken on the correct path and a C.J to a call of a
       leaf. Main's calls complete 160 cycles after delivery and f's BNE
       resolves 120 cycles after it (``+complete_at``, ``+resolve_at``),
       while the last BNE is resolved on the wrong path as taken to the
       leaf's call 2 cycles after delivery (``+wrong_path_redirect``), so
       that the call pushes at once from a redirect target into a full
       stack. When f's BNE was predicted taken and is not, the C.JR ra after
       its restore must be predicted to the return address of main's call.
       ``ras_chain_restore_*`` checks every return first after a restore
       from cycle 4,000 on (``+return_top_restore_miss_max=0``,
       ``+return_top_from=4000``). ``ras_chain_top_*`` runs the same seeds
       and checks every return to the top of the reference's call stack
       (``+return_top_miss_max=0``). Both ``ras_chain_top_*`` runs are listed
       as known on ``prediction``, because f's C.JR ra is predicted not taken
       at times with no restore before it, for a cause not traced
   * - ``wd_limit0_*`` to ``wd_limit12_small``
     - WD_LIMIT at 0, 1, 3, 8, 10 and 12, all below its floor of 64, on
       ``calls``, ``indirect`` and ``uc_early`` under the bench's watchdog of
       3,000 cycles
   * - ``commit_cycle2_*``, ``commit_cycle1_*``
     - a commit presented in cycle 1 or 2 after reset
       (``+early_commit_cycle``), which the block must ignore
   * - ``top_of_space_*``
     - straight code whose page ends at the top of the address space, under
       Sv48 (``0x8000_0000_0000``) and bare (``0x1_0000_0000_0000``). The
       fetch after it must fault with the full address as ``tval``
   * - ``page_cross_exit_*``
     - a loop exit that falls through to a LUI across the page end, so the
       mispredict redirect names an instruction across a page. The runs
       require an I-cache hit sample (``+ic_redirect_limit=10``)
   * - ``page_split_rewind_*``
     - a loop of short ADDIs that runs into an ADDI at 0x80002FFE whose
       upper half is a C.J at 0x80003000. Each of 40 rounds enters through
       the C.J, so the predictors learn a taken block at the page start, and
       then takes a trap into the loop (an ECALL with ``+trap_direct``),
       whose first pass predicts the C.J again. The loop starts at
       0x80002F00 (large) and at 0x80002FA6 (small, ``page_split_rewind16``
       with UC_ENTER 3). The backend resolves and completes 2 to 4 cycles
       after delivery. ``page_split_rewind_ic_*`` run the same with UC_EN
       clear
   * - ``page_split_jal_*``, ``page_split_branch_*``
     - the same loop up to a JAL or a BNE at 0x80002FFE, from
       ``page_split.py``. The JAL's round enters the loop 2 bytes further in
       each time, so the block that holds it starts at a new address and
       predecode redirects its first pass. The BNE is taken on about half of
       the passes. ``_refetch`` runs refetch after every mispredicted BNE at
       its commit, which names the point 2 bytes past the page end, and
       ``_at_transfer`` runs refetch at the BNE. ``page_split_jal_refetch_*``
       refetch after one commit in five (``+refetch_pm=200``), so some
       refetches name the point 2 bytes past the page end after the taken
       JAL. ``_ic`` runs clear UC_EN.
       The runs require no watchdog restart (``+watchdog_max=0``). We found
       no legal input that makes the watchdog restart at that point, because
       a slow backend fills the queue, which clears the count (with
       ``+deliver_ready_pct=5`` and WD_LIMIT 8 the count read 0), so it is
       reached by refetches only
   * - ``page_split_loop_*``
     - a loop of ALU instructions from 0x80003FE0 up to a BNE at 0x80003FFE
       that is split across the page end, then four ALU instructions and a
       jump to a C.J at 0x80002000, which leads to the code that draws the
       next trip count. The BNE is taken 0 to 8 times at each entry, drawn
       by a shift register, so it is predicted either way. Interrupts are
       taken only in front of the BNE (``+interrupt_pc``, 100 per mille of
       its commits, ``+trap_direct``), so every interrupt restarts fetch at
       the BNE, whose block holds only its first parcel. Both lines are
       filled early, so each restart is an I-cache hit and must reach the
       port within 10 cycles. The runs require an I-cache hit sample
       (``+ic_redirect_limit=10``), and ``_ic`` runs clear UC_EN.
       ``page_split_loop_any_small`` takes interrupts in front of any
       instruction (20 per mille), so restarts also land on the block that
       starts at the page end, whose JAL sits on the small build's last
       window parcel
   * - ``page_split_lui_*``
     - a LUI split across each of the page ends at 0x80011000, 0x80012000
       and 0x80013000, from ``page_split_lui.py``, after ALU instructions
       and C.NOPs from P-0x20. A BNE at P+2 is taken at random to a JAL at
       P+0x40, and a JAL at P+6 goes to the same place, a chain of 120
       blocks of one ALU instruction and a jump from 0x80020020. The chain
       ends in a countdown loop at 0x80000800, which then jumps to the LUI at
       P-2 of the next page end in turn, 24 times each. An interrupt is taken
       in front of the LUI on each visit (``+interrupt_pc`` with the three
       addresses, ``+interrupt_gap=600``, ``+trap_direct``), so 72 restarts
       land on a block that holds only the LUI's first parcel, with both
       lines in the I-cache. The BNE's random direction makes the BPU change
       the block at the page start at P2 and again at P3 on some visits. The
       runs require an I-cache hit sample (``+ic_redirect_limit=10``), and
       ``_ic`` runs clear UC_EN

No run of these cases is listed as known but ``ras_chain_top_*``.

The bench options of these cases are:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Option
     - Effect
   * - ``+early_commit_cycle=N``, ``+early_commit_ptr=P``
     - a commit through FTQ pointer P in cycle N after the first reset,
       before the block takes commits. These runs add ``+no_reset_poke``,
       which drops the bench's traffic of the first cycle after reset, so
       that the commit is the only input
   * - ``+refetch_at_transfer``
     - a mispredicted transfer is refetched once when it commits
   * - ``+interrupt_pc=X``
     - interrupts (``+interrupt_pm``) are taken only in front of the
       instruction at X, or at any address of a comma-separated list
   * - ``+interrupt_gap=N``
     - an interrupt is taken only N or more cycles after the last one, so the
       instruction that it restarts runs on. With ``+interrupt_pm=1000`` the
       first listed instruction to commit after the gap takes the next one
   * - ``+block_check``
     - every micro-op must lie in the window and page of its block's start
   * - ``+wrong_path_check``
     - every micro-op delivered off the path, except fused pairs and fetch
       faults, must decode the code in memory at its ``pc``. Only bare
       translation without ``+va_offset`` or a second address space is
       checked, because there ``pc`` is the physical address
   * - ``+watchdog_max=N``
     - the closing read of CNT_WATCHDOG may show at most N restarts
   * - ``+alt_base``, ``+alt_pages``, ``+alt_va``, ``+alt_asid``
     - a second address space: ``alt_pages`` pages of the image from
       ``alt_base`` appear at ``alt_va`` under ASID ``alt_asid``, which maps
       every other page as the test's ASID does. It needs a translated mode
   * - ``+va_offset=X``
     - X is added to every traced address, modulo 2\ :sup:`64`
   * - ``+return_top_miss_max=N``
     - at most N mispredicted returns among those that go to the top of the
       reference's call stack inside the shadow window, counted once a
       return has committed from the same block start and address before,
       because the BTB then holds it. The first one past N fails
       ``prediction`` with its address, its prediction and the top. The run
       reports ``return_top_checked`` and ``return_top_misses``, and fails
       when it checked none
   * - ``+return_top_restore_miss_max=N``
     - the same check on the returns taken first after a mispredict
       redirect alone: the first of them mispredicted past N fails
       ``prediction``, and the run fails when it checked none
   * - ``+flip_in_turn``
     - with ``+flip_all_rams``, the RAMs take their flips in turn from a
       random first one
   * - ``+complete_at=X:N,...``, ``+resolve_at=X:N,...``
     - the micro-op at X completes, or resolves when it is mispredicted, N
       cycles after its delivery instead of the random delay
   * - ``+wrong_path_redirect=X:T,...``
     - a transfer at X delivered on a wrong path is resolved there as going
       to T. Unless it was predicted to T, the backend sends a mispredict
       for it after its resolve delay, and fetch stays on the wrong path
       until the older mispredict resolves. The run fails ``case`` when no
       such mispredict was sent
   * - ``+return_top_from=N``
     - ``+return_top_miss_max`` checks only returns that commit from cycle N
       on, because the BTB's reset sweep can clear entries trained before.
       The run also reports ``return_top_restores`` and
       ``return_top_restore_misses``, the checked returns that were the first
       micro-op after a mispredict redirect

Random programs around page ends
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``page_ends.py`` writes random programs whose code crosses twelve 4 KB page
ends. The number in a program's name seeds it (``page_ends_1471``), and the
test that runs it has the same seed. Each page end holds a loop, or a
function that a loop in its page calls, made of random 16-bit and 32-bit ALU
instructions from up to 0x3C0 bytes before the end to a short tail after it.
At the end sits one element:

- a 32-bit instruction at offset 0xFFE whose second parcel is a 16-bit
  instruction of its own (C.J, C.BEQZ or C.BNEZ, C.JR, C.JALR or an ALU
  instruction), which other entries run as the first instruction of a block;
- a 32-bit JAL, conditional branch, JALR, ALU instruction, loop-closing
  branch or return across the end;
- a C.J at the page start, a call whose return address is the page start, a
  return at the page start, or a LUI or AUIPC at 0xFFC with its ADDI in the
  next page.

A dispatcher picks one of the entry stubs 100 times with a shift register.
A stub enters a site at its loop head, at its element or at the page start,
with a trip count of 1 to 16, so the predictors learn blocks that start at a
page start and then meet the same bytes as the second parcel of a split
instruction. The runs add the rewinds that fetch a block again from a
restart point:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tests
     - Settings
   * - ``page_ends_large``, ``page_ends_small``
     - UC_ENTER at its reset value and at 3, refetches and interrupts at 5
       per mille of commits
   * - ``page_ends_uc1_large``
     - UC_ENTER 1, interrupts at 10 per mille taken without the stub
       (``+trap_direct``), delivery ready 80% of cycles
   * - ``page_ends_watchdog_small``
     - UC_ENTER 1, WD_LIMIT 0 (its floor), refetches, branches resolved up
       to 30 cycles after delivery
   * - ``page_ends_ic_only_large``, ``page_ends_ic_only_small``
     - UC_EN clear, refetches at 10 and interrupts at 5 per mille, WD_LIMIT 0
       in the small build
   * - ``page_ends_2004_large``, ``page_ends_2019_large``,
       ``page_ends_2031_large``
     - the settings of ``page_ends_large`` on the programs of seeds 2004,
       2019 and 2031
   * - ``page_ends_uc1_2013_large``, ``page_ends_uc1_2037_large``
     - the settings of ``page_ends_uc1_large`` on the programs of seeds 2013
       and 2037
   * - ``page_ends_5009_large``, ``page_ends_5018_large``,
       ``page_ends_5003_uc1_large``, ``page_ends_5005_ic_only_large``
     - programs of other seeds under the settings of ``page_ends_large``,
       ``page_ends_uc1_large`` and ``page_ends_ic_only_large``
   * - ``page_ends_5016_uc3_large``
     - UC_ENTER 3, refetches and interrupts at 5 per mille, branches resolved
       up to 30 cycles after delivery

Every run also checks the wrong-path micro-ops against the code in memory
(``+wrong_path_check``).

The numbered runs keep seeds whose programs reach rare redirects at page
ends. In ``page_ends_2004_large`` and ``page_ends_uc1_2013_large`` a
redirect target's line is the third line that one decode group closes, and
in ``page_ends_2031_large`` and ``page_ends_uc1_2037_large`` it shares its
set with a line whose tag folds to the same 8 bits. ``page_ends_2019_large``
and the seeds from 5003 reach redirects to a loop's closing branch split
across a page end after a refetch, an interrupt or a trap return, and to a
JAL alone in its block. In ``page_ends_5003_uc1_large`` the I-cache path
owes a JAL split across a page end in micro-op mode while the BPU overrides
a younger block. No run of the table is listed as known.

Cover points
~~~~~~~~~~~~

The port checker carries the cover points, and ``make coverage`` sums them
over every test. Each must be reached:

- AR held by backpressure, an R beat with an error, beats of two IDs back to
  back within a burst;
- a full delivery group taken, a group waiting, a redirect dropping a waiting
  group;
- a redirect of each cause, a commit in the cycle of a redirect;
- a walk request waiting, a walk answered with a page fault;
- an APB error response, ``err_irq`` high;
- micro-ops with an access fault, a page fault, and a fault on the second
  parcel only; a fused micro-op; a 32-bit instruction across a line and
  across a page;
- a return delivered predicted taken, a mispredict redirect of a return, and
  a refetch redirect sent in the cycle of a commit (these three are in the
  top-level bench itself);
- a redirect to a hot target, FENCE.I with a fill in flight, a redirect in
  the cycle a fill's last beat lands.

Checks and known failures
~~~~~~~~~~~~~~~~~~~~~~~~~

Every failure message of the top-level bench starts with a prefix, and the
runner (``run_tests.py``, also for the Verilator runs of ``make coverage``)
gives each failing line of a log one of the checks below. An assertion in the
RTL or in the bound proof properties has no prefix and is reported with its
label.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Check
     - Message prefix
     - What fails it
   * - ``stream``
     - ``check:``, ``backend:``, ``stream:``, ``micro-op mismatch:``
     - a micro-op against the reference model or the trace, a watched case
       not reached, the shadow-stack records and counter
   * - ``progress``
     - ``progress:``
     - no commit within the bench's cycle watchdog, the cycle limit, closing
       register reads that did not finish
   * - ``protocol``
     - ``port:``, ``axi:``, ``apb:``, ``walker:``
     - a handshake or port rule, ARPROT, a second walk, a reused ARID
   * - ``registers``
     - ``registers:``
     - register values, error log records, ``err_irq`` and counters
   * - ``prediction``
     - ``prediction:``
     - the accuracy targets, returns to the top of the call stack and the
       shadow-stack mismatch count
   * - ``redirect-latency-uc``
     - ``redirect-latency-uc:``
     - a classified micro-op cache hit over 6 cycles, or no such sample in a
       run that asks for one
   * - ``redirect-latency-ic``
     - ``redirect-latency-ic:``
     - a classified I-cache hit over 10 cycles, or no such sample in a run
       that asks for one
   * - ``redirect-latency``
     - ``redirect-latency:``
     - the latency tests' own limit (``+redirect_limit``) on a hit the
       backend model sees
   * - ``delivery-rate``
     - ``delivery-rate:``
     - micro-ops per cycle below ``+min_rate_milli``, or not measured
   * - ``uc-share``
     - ``uc-share:``
     - UOPS_UC below ``+min_uc_pct``, or not measured
   * - ``prefetch-use``
     - ``prefetch-use:``
     - CGP_USED below ``+min_cgp_used_pct`` of CGP_ISSUED, or not measured
   * - ``miss-reduction``
     - (``compare`` line)
     - DEMAND_MISSES not reduced by the required share
   * - ``case``
     - ``case:``
     - a run that did not reach the case it was written for: a disable of
       the prefetcher that met no walk in progress, too few FENCE.I over a
       fill of a patched line (``+fence_line_in_flight_min``), too few
       refetches as a refill lands (``+refill_redirect_min``), no fault after
       SFENCE.VMA unmapped a page (``+refault_split``), a RAM that took no
       flip (``+flip_all_rams``)
   * - ``assertion``
     - (none, the label)
     - a concurrent assertion of the RTL or of ``formal/sva``
   * - ``setup``
     - ``setup:``
     - the bench could not load the program or build its environment
   * - ``run``
     - (none)
     - a run that timed out, crashed, did not build, printed no ``TEST
       PASSED`` line or exited non-zero, and a ``compare`` line whose test
       failed or gave no figure

A ``known NAME CHECK REASON`` line in ``dv/tests/list`` excuses only the
failures of the checks it names (several are joined by commas). The run is
reported as known when every failing line belongs to those checks, and as a
failure with the first line of any other check otherwise. A failing line
that matches no prefix fails the run as unparsed, which no known line can
name. A run listed as known whose checks all passed is reported as a pass,
with a note that its known line can go.

A ``known NAME REASON`` line in a unit configuration (``dv/unit/*/unit.cfg``)
names no check. The unit runner and the Verilator runner would excuse every
failure of that test, a time-out, an assertion and a wrong result included,
in both simulators. No unit configuration holds such a line now, and one
added later must be read with that in mind.

A run stops at its first failure unless it sets ``+error_limit``. The runner
gives every run listed as known ``+error_limit=100000``, so that it goes on to
the end of its program and its other checks see the whole run. When a run
does stop early, the targets read at its end (delivery rate, micro-op cache
share, prefetches used) fail as not measured, and the run prints a ``note:``
line with the cycle and stream position where it stopped.

Requirements and their tests
----------------------------

Each requirement that the tests must show is listed with the runs that show
it and the check that decides it. Unless a known line says otherwise, every run also
passes ``stream``, ``protocol`` and ``assertion``.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Requirement
     - Tests
     - Deciding check
   * - micro-ops that survive flushes match the reference one for one
     - every test
     - ``stream``
   * - under random AXI latency, out-of-order IDs and backpressure
     - every program group, ``loops_in_order_large``, ``calls_slow_l2_small``,
       ``indirect_fast_l2_large``, the pressure runs,
       ``callgraph_deep500_short_stress_*``
     - ``stream``, ``protocol``
   * - SLVERR on chosen lines, and a demand-fill bus error faults exactly
       that instruction
     - ``calls_bus_error_large``, ``loops_bus_error_small``,
       ``rvc_split_bus_split_large``, ``straight_bus_error_direct_small``,
       ``loops_demand_bus_log_large``, ``calls_demand_bus_log_small``
       (SLVERR only)
     - ``stream`` (the reference requires the access-fault micro-op at every
       instruction with a parcel in the line and nowhere else), and
       ``registers`` (DEMAND_BUS records) in the ``_log_`` runs
   * - a data parity error refetches
     - ``loops_data_parity_large``, ``recurse_data_parity_small``,
       ``loops_redirect_on_parity_refill_large``,
       ``calls_redirect_on_parity_refill_small``
     - ``stream``, ``registers`` (IC_DATA_PARITY), and in the ``_refill``
       runs ``case`` on the refills counted by ``refill_redirects``
   * - a prefetch error is only logged
     - ``fuse_gap_bus_error_large``, ``rvc_split_gap_bus_error_small``,
       ``callgraph_deep500_short_pf_bus_error_*``
     - ``stream`` (no fault micro-op), ``registers`` (PREFETCH_BUS)
   * - parity flips in every array
     - ``loops_parity_all_large``, ``calls_parity_all_small``, with
       ``straight_parity_large``, ``calls_parity_small``,
       ``callgraph_deep500_short_faults_large``
     - ``stream``, and ``case`` for a RAM that took no flip
   * - TLB faults
     - the translation group, ``rvc_split_page_fault_split_*``,
       ``callgraph_deep500_short_faults_large``
     - ``stream``
   * - reset under traffic
     - ``loops_reset_large``, ``calls_reset_small``,
       ``loops_regs_reset_small``, ``callgraph_deep500_short_reset_small``
     - ``stream``, ``protocol``
   * - 99% of returns predicted on recursion to depth 400
     - ``recurse_returns_large``, ``recurse_sites_large``
     - ``prediction`` (``+return_hit_min_pm=990``)
   * - an unwind of several frames logs the mismatch and resynchronizes, and
       the following returns are predicted again
     - ``unwind_returns_large``, ``shadow_unwind_*``,
       ``shadow_call_before_commit_large``
     - ``stream`` (records and counter against the reference),
       ``prediction`` (``+unwind_miss_max=2``)
   * - 2,000 functions over four I-caches, 60% of demand misses removed and
       50% of prefetches used
     - ``callgraph_deep2000_cgp_on_large``, ``callgraph_deep2000_cgp_off_large``,
       ``callgraph_deep2000_miss_reduction_large``, and the same shape in the
       other call-graph pairs
     - ``miss-reduction`` (known), ``prefetch-use``
   * - loop kernel with a taken branch every eight instructions, 5.0
       micro-ops per cycle from the micro-op cache, large build
     - ``kernel8_at*_uc_large``
     - ``delivery-rate``, ``uc-share``
   * - redirect within 6 cycles on a micro-op cache hit and 10 on an I-cache
       hit
     - every test, ``cfi_redirect_latency_*``, ``calls_redirect_latency_*``
     - ``redirect-latency-uc`` and ``redirect-latency-ic`` (known in the runs
       named under Redirect latency)
   * - every FTQ entry commits or flushes exactly once
     - the ``ftq`` proof, and its properties bound into ``wh_ftq`` in every
       top-level test and the FTQ bench
     - the proof, ``assertion``
   * - no two MSHRs hold the same line
     - the ``icache-mshr`` proof and its bound properties, and the port
       checker's rule of one burst a line in every top-level test
     - the proof, ``assertion``, ``protocol``
   * - nothing delivered after a FENCE.I comes from code cached before it
     - ``smc_*``, ``uc_btb_stale_*``, ``straight_fence_i_in_flight_large``,
       ``callgraph_deep500_short_fence_in_flight_*``
     - ``stream``, whose reference applies the code stores at each FENCE.I
   * - a restored return-stack checkpoint equals the stack before the
       speculation
     - the ``ras`` and ``ras-walk`` proofs (bounded), the return-stack bench,
       ``ras_restore_*``, ``ras_chain_restore_*``
     - the proofs, ``assertion``, the bench's model, ``prediction``
   * - a 32-bit instruction across a page whose second page faults
     - ``rvc_split_page_fault_split_*``
     - ``stream``
   * - FENCE.I while a prefetch of the same line is in flight
     - ``smc_evict_*``
     - ``stream``, ``case``
   * - SFENCE.VMA during a page-crossing fetch
     - ``rvc_split_sfence_crossing_*``, ``rvc_split_sfence_unmap_*``
     - ``stream``, ``case``
   * - a redirect in the cycle a fill with a parity error lands
     - ``loops_redirect_on_parity_refill_large``,
       ``calls_redirect_on_parity_refill_small``
     - ``stream``, ``case``
   * - recursion deeper than the shadow stack
     - ``deep_*``
     - ``stream``, ``prediction``
   * - no port accepts a transfer while the block is in reset
     - every test, from the first edge and across every reset
     - ``protocol`` (the port checker's reset rules)
   * - each reset alone, in mid-traffic, and with an access in the first
       cycle after it
     - the reset runs above, since the block is one reset domain (interface
       specification, section Reset)
     - ``stream``, ``protocol``, ``registers``
   * - random initial state
     - ``rvc_split_init_*``, ``calls_init_large``, ``recurse_sites_init_large``
     - ``stream``, ``protocol``

These requirements are not met or not fully shown:

- ``calls_redirect_latency_uc_large`` has no sample of the 6-cycle limit on
  a micro-op cache hit (known).
- The call-graph prefetcher misses its 60% on the large build's acceptance
  program and on the earlier programs (``miss-reduction``, known). The small
  build's acceptance program meets it.
- In the first cycle after ``rst_n`` rises the bench drives a redirect, a
  commit, a walker response, AR ready and an APB setup phase, which the
  block must ignore, and the APB transfer must then complete in cycle 4
  (``protocol``). No redirect, commit or walker response is presented in
  cycle 3, the first cycle in which the block takes them.
- The ports do not tell a prefetch from a demand fill, so the FENCE.I case
  shows a fill of the patched line on the bus, not which unit issued it.
- Arrays kept in flops (the uBTB, the ITLB, the FTQ's blocks, the return
  stack's slots, the queues) take no flips. The flips reach every RAM
  wrapper.
- A unit configuration's known line would excuse the whole test (see Checks
  and known failures). None is listed.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Directed cases beside the random runs
   * - bpu
     - one block per cycle from the uBTB, override timing, block formation at
       page and window ends, the 2-byte extension, training that writes only
       changes, training during the reset sweep, far-target regions, two
       ways given one tag (the lookup takes the lowest way whole and the other
       is cleared and stays clear), and an indirect dispatch that follows a
       13-op bytecode sequence, whose ITTAGE indices must repeat whenever the
       last four ops repeat and which at most 10% of dispatches may miss after
       warm-up (``bpu_interp_large``, ``bpu_interp_small``); backend restarts
       with ``inst_pc`` at zero, as recovery sends them, with the restored path
       history checked against the model in the cycle after every restart
       (``bpu_repath_*``); jumps whose targets lie in the next and the
       previous 2 MB region (``bpu_cross_large``, ``bpu_cross_small``); and
       mispredicts of every fused transfer form, named at the pair's first
       instruction, after which the block from the same start must end after
       the pair, taken at its second instruction (``bpu_fused_large``,
       ``bpu_fused_small``). ``bpu_ras_*`` also require a return under a
       return-stack top marked lost to be overridden to fall through, so the
       BTB's target is never kept
   * - ftq
     - every redirect kind, overrides of fetched blocks, rewinds, bypass, full
       queue, checkpoints, run-ahead lines, retire-through commit, a block's
       summaries merged, and a stored summary read back after a rewind inside
       its block
   * - itlb
     - both ports, every page size, permission and canonical checks, walks,
       SFENCE.VMA by address and ASID, faults never cached; in ``itlb_alias``,
       one page mapped globally and privately and at two sizes, against a
       list of the held translations in install order
   * - icache
     - crossing blocks, merging, set conflicts, FENCE.I with fills in flight,
       parity on both lines, a tag flipped to equal another way's with good
       and bad parity, streaming, latency under fills, overrides in
       flight, walk retry, events, the prefetch cap, and the six fill-path
       decisions of the protocol models; the call-graph port's pairs (both
       lines absent, both present, one of each, the upper line alone) with
       one translation and the lower line fetched first, run-ahead and a pair
       asking for one line in the same cycle and a cycle apart (one check, one
       fill), a line dropped as present that is then not the next victim
       (probe refresh, with a control set that shows it would have been), and
       a reserved victim that is invalid at once, reported on the inclusion
       port, and fetched into another way by a probe and by a lookup
       (``cgp_pair``, ``cgp_ra_pair``, ``probe_refresh``, ``victim_reserve``,
       each also ``_small``); a block that holds the first parcel of an
       instruction split across a page end, followed by the block that holds
       the second, which is overridden in its first F2 cycle and must leave F2
       in the next cycle (``override_page_end``, ``override_page_end_small``)
   * - aligner
     - splits across block, line and page, split faults, half blocks, every
       early-redirect case, C.ADDIW, throughput, the held-parcel signal
   * - decoder
     - every compressed form, reserved encodings, every fusion idiom and its
       near misses, random words against an independent decode table, and
       direct targets and AUIPC sums from PCs on both sides of the bit 21 and
       bit 32 carries and at both ends of the address space
   * - uopc
     - lookups at the restart point and at other offsets of a cached line,
       a fused pair cut by a shorter block, the prediction check, blocks
       longer than one micro-op line, inclusion after I-cache evictions,
       FENCE.I during a line build, parity on tags and data, reset, page-crossing
       instructions never cached, victims, invalidation during a build, the
       predecode summary, overrides (one held), UC_EN clear, an ITLB miss and the
       delivery rate. ``uopc_all_*`` runs every scenario from reset in turn.
       Two lines of one set whose tags differ in two bits, flipped so that
       both ways match with good parity: the lookup must trust neither, log
       UC_PARITY and clear both ways (``uopc_double_match``,
       ``uopc_double_match_small``).
       The line build: the translation record of a block that comes in the
       cycle of an override flush of the next block, after which the block's
       line must be installed and a redirect to it must hit
       (``uopc_override_record_*``); two decode groups in a row that each
       close two lines of blocks in sets of their own, every line installed
       (``uopc_build_burst_*``, with groups that run across blocks); a
       block learned as a long fall-through block and then predicted taken to
       a 4-byte block just before it, which must still be looked up and built
       (``uopc_taken_forward_*``); a one-instruction block, a block of nine
       compressed instructions and a block that ends in a jump, so that one
       decode group closes a full line, the line of the long block's last
       instruction and the next block's line, every one installed
       (``uopc_three_lines_*``); two loops of one set whose tags differ in two
       bits 8 apart, so that their 8-bit folds are equal, both held and both
       run from the micro-op cache (``uopc_fold_pair_*``); and sixteen short
       blocks that each end in a jump, two to a decode group, so that the build
       closes two lines a cycle against one install, where the I-cache path
       must wait and every line must be installed (``uopc_build_flood_*``).
       The early redirect: a hit that holds an unpredicted JAL, C.J and call,
       and a JAL ending 2 bytes past the block (``uopc_early_jump``), a wrong
       direct target of a jump and of a branch (``uopc_early_target``), a
       predicted-taken slot on an ALU micro-op, which stays a miss
       (``uopc_early_taken_alu``), a backend redirect in the same cycle
       (``uopc_early_priority``), an override at P2 or P3 right after a
       backend redirect (``uopc_early_override``), and a block the path
       misses, for which it raises nothing (``uopc_early_miss``), each also
       ``_small``. The recovery bench takes the micro-op path's redirect
       alone, against predecode in both orders (the older block wins),
       against a backend redirect and against an override
   * - uopq, recovery, regs, ram
     - queue order under flushes; source priority, the watchdog hang with
       a full FTQ, a loop of early redirects, refetches and overrides that
       writes nothing and an early redirect followed by nothing, each ending
       in a watchdog restart, and an idle front end after a queue write,
       which never restarts; the register map, log and counters; the RAM
       tiling, and read data that changes in every cycle after no read
   * - cgp
     - the cases of the table below, section Call-graph prefetcher
   * - ras
     - the walker read port: frames in flight and committed ones inside and
       beyond the held window, frames of a squashed path after a restart and
       their numbers taken again, the restored pointer at every restore, and
       committed frames answered none after a longjmp until the stack
       resynchronizes (``ras_walk_large``, ``ras_walk_small``, Design review,
       rows 29 and 30). The bench climbs from the top frame with the stack
       idle and compares every answer with its model stack. Calls in flight,
       the committed top and the 16 committed entries under it (8 in the
       small build) must be found; deeper
       committed entries may be answered none, and a found one must be right.
       In the random runs the top frame is read in 30% of the cycles that restore
       nothing, and a found answer must give the model's top at the start of
       the request cycle, before that cycle's push or pop. Every answer also
       checks the frame's call target, and the caller port is checked for
       every predicted call. ``ras_targets`` and ``ras_targets_small`` check
       the targets of frames in flight, committed frames inside and beyond
       the held window, frames refilled after 16 returns, frames after a
       mispredict restore, an override, a commit-time restore and an early
       redirect of an unpredicted call, and none while unsynchronized.
       ``ras_lost_top_large`` and ``ras_lost_top_small`` let a redirect
       target's push into a full stack take the slot of an older checkpoint's
       top, then restore that checkpoint by a restart and by an override,
       each of which must give the top back. A third case leaves a lost frame
       under the restored top, which must predict nothing and be marked lost

Call-graph prefetcher
~~~~~~~~~~~~~~~~~~~~~

The bench keeps a transaction-level model of the table of calling
functions, the learning stack and the walker, and feeds it the same retired
blocks and predicted calls as the design. The model builds each function's
parts from its calls and returns, with the own and return-site footprints of
every slot, and writes them under the set and tag of the specification's
hash, which the bench computes itself. Its walker keeps the restart through
the caller's parts, the lookahead stack, the trail with slots and
placeholders by depth, the count of absorbed calls, the climb point and the
number of frames climbed, and it stops where the design's must wait for the
BPU. Expected requests are the model's footprints in walk order, each turned
into the aligned pairs of its lines, lowest first, and compared in set and
order with the pairs taken on ``cgp_req`` after each predicted call. The
cycle of a request is not checked. Every check goes through the ports, and
the table is checked through the walks it produces.

The bench also plays the return stack's walker read port. Each test sets up
the frames of its path, by allocation number and depth, each with its
return address and call target, with the committed ones numbered just
behind the oldest call in flight as the return stack numbers them. A read is
answered in the next cycle with the frame's return address, call target and
the frame below, or with none for an unknown frame, the bottom, a frame
without a target, and a committed frame while the bench marks the stack
unsynchronized. Each predicted call carries its caller frame's fields as the
BPU reports them.

A restart advances the walk number. The model then keeps, of the older
walk, the requests already taken, and accepts up to two more (the one
offered and the one the request register loads as the call arrives).

The useful bits make replacement depend on the LFSR. When a learning write
finds every way of a set valid and useful, the model marks the set uncertain
and keeps each part written to it as a candidate. The bench then looks up
each candidate at lookahead distance 0 and rebuilds the set from the ones
found, which must be at most four and at least one.

================ ===================================================================
Test             Checks
================ ===================================================================
table            a tree of functions learned once and run by the BPU from its root,
                 at several distances
restart_parts    a restart at each call of a function of three parts, with calling
                 and leaf callees
descent          calls into calling functions, walked down and popped back
leaf             leaf callees with no entry, whose footprints come from the
                 caller's slots
missing          a calling function whose entry is missing: a placeholder at the
                 depth of the call into it absorbs the calls of its subtree, and the
                 next call at its depth is matched (Design review, row 34)
missing_restart  the restart's own function missing: the callee's entry lines, a
                 placeholder at the caller frame's depth and a climb; the restart's
                 call is never on the trail (row 34)
ph_limit         a missing function of many calls run by the BPU while the walker
                 waits: the restart after the placeholder's limit, then at the same
                 count every time
climb            climbs across speculative, committed and refilled frames, and into
                 second parts (row 31)
no_target        a frame without a target answers none and ends the climb; a caller
                 frame without one leaves the restart's function unknown
indirect         an indirect call predicted to another callee than its slot holds:
                 a calling callee with an entry, a leaf, and a calling callee
                 without one
recursion        a function that calls itself, walked to the lookahead depth
many_calls       a function of 14 calls: four parts hold the first twelve, the last
                 two are not learned
coret            a co-routine return and a return to another address drop every
                 open frame; the functions keep the parts of an earlier run
empty            a chain deeper than the 16 learning frames: the bottom frames write
                 nothing, and returns past them find the stack empty
reach            calls that take no slot (a return address 2 KB or more past the
                 entry, before it, a callee out of reach) beside callees one 2 MB
                 region above and below (row 33)
relearn          the same tree learned again with changed footprints, then retired
                 as mispredicted indirect calls
random           random trees with random distances, mispredicted calls and I-cache
                 back-pressure
pairs            entries on even and odd lines, footprints that use one or both
                 lines of a pair, with back-pressure
lookahead        CGP_LOOKAHEAD from 0 to 15, above 8 the small build's maximum, and
                 the build's maximum set while the walker waits
overflow         a chain of calling functions deeper than the lookahead stack: the
                 bottom entry is dropped and the walk climbs early
trail            a skipped trail entry, a call the trail does not hold, and the head
                 predicted after an override, a predecode redirect and while
                 requests wait
redirect         a backend redirect restarts the walk from the restored top frame,
                 at a redirecting call and past the target of another redirect, in
                 the first, second, third and fourth call of a function
drop             FENCE.I, a backend redirect and a disable empty the walker during a
                 held walk; the other events empty nothing
stall            a walk held back for a long time: the full footprint queue stalls
                 the walker and nothing is dropped
reset, sweep     reset with requests waiting; a function retired and a call
                 predicted during the sweep leave nothing
victim, useful   a fifth function in a full set gets in only after an aging step and
                 replaces exactly one; six functions recurring in one set keep four
                 resident with few changes
restore          a restore while the walker waits before a climb drops a climb point
                 that is not older than the restored pointer, and the frame under it
                 is never read; the restore in the cycle of the climb read and of
                 the predicted call (row 30)
numbers          the older walk's reads and footprints dropped after a restart, a
                 backend redirect, FENCE.I and a disable (row 30)
contention       P's call of a leaf predicted every sixth and every third cycle, each
                 restarting the walker, while P is learned again with a new line,
                 which must be requested within 40 cycles of P's return (row 27)
throttle         the allowance against the window rule, the floor of one, the cap
                 and PF_CAP
================ ===================================================================

Each test runs in both builds. The top-level bench's random register
writes also set CGP_LOOKAHEAD from 0 to 18, past the large build's maximum.
Tests of the earlier bench for the table of
call sites are gone with that table: ``frames``, ``links`` and
``learn_first`` checked call-site records and their child and sibling
links, ``graph`` and ``climb_tree`` are covered by ``random`` and ``climb``,
and ``placeholder`` by ``missing`` and ``missing_restart``.

The same call predicted every third cycle with an empty trail restarts the
walker each time, and in a probe with that spacing no request was sent. This
follows the trail rules, and it is a weakness of the walker in a tight loop.
A part dropped from a full learning queue, and an unlearnable call after a
full part, are not tested. A call that cannot be learned, followed by the
return of its callee, must leave the earlier slot's return-site footprint
closed; the bench does not check that case.

Prediction accuracy targets
---------------------------

These thresholds were fixed before the predictors were first run, and are
never lowered from results. Each is measured after a warm-up of the first
quarter of the program's dynamic control transfers, by the backend model, and
each test also runs the program with the predictor disabled through CTRL and
requires the enabled run to do better.

================================== ===================================== ==========
Program                            Measure                               Target
================================== ===================================== ==========
branches correlated with earlier   mispredicted conditional branches     at most 5%
branches
loops with trip counts up to 32    mispredicted conditional branches     at most 5%
interpreter dispatch loop          mispredicted indirect jumps           at most 10%
recursion to depth 400, large      returns predicted                     at least 99%
recursion through several call     returns predicted                     at least 99%
sites to depth 400, large
================================== ===================================== ==========

We measure each target in one simulation. The program runs first with the
predictor under test disabled through CTRL (``+baseline_ctrl``), the block is
reset, and the program runs again with every enable set. Both runs are
checked against the reference, and only the second is held to the target.
It must also do strictly better than the first. TAGE is disabled with CTRL
0x1F7, ITTAGE with 0x1EF and the return stack with 0x0FF.

Return stack and predictor tests
--------------------------------

The reference keeps the front end's shadow stack beside the ideal call
stack: 512 entries in the large build and 128 in the small one, fed by
committed calls and returns, with the oldest entry overwritten when it is
full. A committed return whose target is not the top entry is one
SHADOW_MISMATCH event at the address of the return. If the target is one of
the top four entries, that entry and the ones above it are dropped.
Otherwise the stack is unsynchronized, and the next committed return
searches the whole stack for its target without a second event. A return
that finds the stack empty, because the program went deeper than the stack
or never called, is not checked. With ``+shadow_check`` the bench counts the
events and compares them at the end of the test with SHADOW_MISMATCHES,
read over APB, and with the SHADOW_MISMATCH records popped from the log.
Every record must name a return the reference flagged, the records may not
hold more events than the reference, and unless events were dropped every
flagged return must have a record.
A retired block goes on to training, and logs its mismatch, only once a
younger block retires. The reference therefore leaves out a mismatch whose
block is still the last one retired at the end of the run, and reports it as
``shadow_mismatches_untrained``.

A return is predicted again after an unwind when at most 2 of the returns
that commit after the unwind, and before the next one, are mispredicted
(``+unwind_miss_max=2``). Inside the shadow window of the deep recursion at
least 99% of the returns after the warm-up must be predicted.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it shows
   * - ``recurse_returns_large``
     - recursion to depth 400, at least 99% of returns predicted
   * - ``recurse_sites_large``
     - recursion to depth 400 through several call sites chosen by data,
       which the BTB alone predicts at about 50%. At least 99% of returns
       must be predicted
   * - ``correlate_large``, ``correlate_small``
     - branches taken exactly when two earlier branches were, at most 5%
       conditional branches mispredicted
   * - ``trips_large``, ``trips_small``
     - inner loops with trip counts from 2 to 32, at most 5% mispredicted
   * - ``interp_large``, ``interp_small``
     - a bytecode dispatch loop whose jump target follows the opcode
       sequence, at most 10% indirect jumps mispredicted
   * - ``cross_large``, ``cross_small``
     - a loop across the 2 MB boundary at 0x80200000, whose conditional
       branch and jump go forward from below it and back from above, each
       branch committed at least 20 times predicted taken and 20 times not
   * - ``unwind_returns_large``
     - ``__builtin_longjmp`` across 8 to 28 frames, one SHADOW_MISMATCH per
       unwind (6 in all), returns predicted again after each
   * - ``shadow_unwind_large``, ``shadow_unwind_small``
     - returns that skip 1, 2 and 3 frames (inside the scanned entries), one
       that skips 21 frames, and a longjmp across 21 frames whose entry was
       popped. That is 20 events, and returns are predicted again after each
   * - ``shadow_call_before_commit_large``
     - commits held back 40 to 60 cycles, so the call that follows a
       skipping return is fetched and predicted before that return commits,
       and its own return must still be predicted
   * - ``shadow_return_refetch_large``, ``recurse_sites_return_refetch_small``
     - a refetch redirect naming the instruction after every committed
       return, sent in the cycle the return's block commits
   * - ``shadow_return_refetch_next_small``,
       ``recurse_sites_return_refetch_next_large``
     - the same refetch naming the next instruction by its own block and
       offset (``+refetch_return_next``), so the return's block retires only
       because everything before the named instruction has committed
   * - ``deep_large``, ``deep_small``
     - recursion to 200 and 600 levels, deeper than the shadow stack of
       either build. The stream is right, no SHADOW_MISMATCH is logged, and
       returns inside the window are predicted
   * - ``*_pressure_*``, ``recurse_sites_init_large``
     - the new programs under backpressure, long resolve delays (wrong paths
       through many calls), random refetches and interrupts, Sv39, and a
       random initial state, matched one for one with the reference
   * - ``recurse_bottom_*``
     - random recursions whose bottom mispredicts, with wrong paths that push
       past a full return stack, see below

``recurse_bottom.py`` writes random recursions that never hold more frames
than the return stack has slots. The number in a program's name seeds it, and the test that runs
it has the same seed. ``recurse_bottom16`` programs are sized for the small
build's 16 slots and ``recurse_bottom32`` programs for the large build's 32.
In each of 240 rounds ``main`` draws a depth from a shift register and calls
a function that calls itself down to that depth. The branch that ends the
recursion is therefore taken at a depth that no predictor can learn, and the
wrong path past a mispredicted bottom goes on calling, one block a cycle,
and can push past a full stack before the branch resolves. On the way back
each level takes a detour of one to three nested calls a few times in eight,
drawn from the same register, and then returns.

The seed also draws the range of depths, the detour's depth and rate, the
size of the returns and the padding and alignment of the function. The
deepest round holds one frame fewer than the slots, with the program's own
call of ``main`` and the detour counted, so every return's frame is in the
stack that a restore gives back. The runs use the backend of the
return-stack restore case (always ready, branches resolved 4 to 14 cycles
and instructions completed 2 to 4 cycles after delivery) with the micro-op
cache on and off (``_ic``). They require no shadow-stack mismatch and 99% of
the returns in the shadow window predicted. That share lets a few
mispredicted returns of a restored stack pass, so a run shows only a loss
that recurs through the program.

Cases from the reviews of the plan
----------------------------------

These come from the reviews of the plan and are now directed tests. The
redirect to a micro-op cache hit is now
``cfi_redirect_latency_uc_large`` and ``calls_redirect_latency_uc_large``, and
the 2,000-function program is ``callgraph256_miss_reduction_large`` and
``callgraph128_miss_reduction_small``. The BTB entry from another address
space is reached by ``uc_btb_stale`` with code rewritten at one address, and
the fused pair by ``uc_fuse_cut`` (see Micro-op cache directed cases). The
page-crossing case is ``rvc_split_sfence_unmap_uc_small`` (UC_ENTER 1) and
``rvc_split_sfence_unmap_large`` (see Corner cases).

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Case
   * - micro-op cache
     - A BTB entry from another address space predicts a taken jump at an
       ordinary instruction of a cached line: the hit must turn into a miss and
       predecode must correct it.
   * - micro-op cache
     - A fused pair cached from a block that starts at its first instruction
       is looked up by a later block that ends between the two instructions:
       the lookup must miss, and each instruction must be delivered once.
   * - micro-op cache
     - A page-crossing instruction is never cached; after SFENCE.VMA unmaps its
       second page, the fetch faults.
   * - return stack
     - Two calls commit and their slots are freed while an older branch's
       checkpoint links to them; a wrong path of 32 calls reuses the slots; the
       restore must give back both return addresses. At the top this is
       reached only at random, by ``recurse_sites_pressure_small`` and
       ``shadow_call_before_commit_large``. The directed case stays with the
       unit's bench.

The other planned cases of the return stack are now top-level tests. A
return with no BTB entry that mispredicts, with every later return predicted
at the right depth, is covered by ``recurse_sites_large`` (the first return
to each site has no entry) and by the unwind tests. Recursion to depth 400 is
covered by ``recurse_returns_large`` and ``recurse_sites_large``. One return
per cycle during a long unwind is not measured at the top yet.
