Design review
=============

The plan was reviewed before any RTL by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
only faults they could show. A second reading of the plan added the cases
marked R2. Each row gives the failing case, its severity, the fix now in the
design (or why there is none) and the test or run that covers it. A row whose
test does not exist yet says so. Unit tests are named as ``unit/TEST`` from
``dv/unit/*/unit.cfg``, top-level tests by their name in ``dv/tests/list``,
proofs by their run in ``formal/`` and models by their file in ``model/``.

Severity: C critical (wrong instructions, deadlock or a missed requirement),
M major (a budget or a recovery fails), m minor.

.. list-table::
   :header-rows: 1
   :widths: 5 36 4 30 25

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 1
     - The uBTB predicts block k as falling through and fetch reads k from the P1 bypass. The BTB or the direction predictor then finds a taken branch in k and rewrites it, but only younger blocks are squashed, so the stale copy of k is delivered past the branch.
     - C
     - An override of a block that fetch has read rewrites the copy in the fetch stages in place (see R2-6); younger blocks are flushed.
     - icache/override, icache/override_small, icache/random_large_ovr; ftq/ftq_large_1; proof recovery; every top-level test
   * - 2
     - A 2-byte block whose only parcel completes the previous block's instruction is named by no micro-op. A commit port that counts blocks retires the wrong ones and the FTQ fills and deadlocks. A taken jump in the window's last parcel cannot be predicted.
     - C
     - Retire-through commit port. A taken transfer that starts in the window's last parcel extends its block by 2 bytes.
     - aligner/half_block_large; ftq/ftq_large_1, ftq/ftq_small_1; bpu/bpu_large_1; proof ftq; rvc_split_large, rvc_split_small
   * - 3
     - A line ends with an instruction that runs into the next block, whose lookup misses, and the I-cache path then decodes the second parcel as an instruction.
     - C
     - A restart point (block and byte offset of the next instruction owed). Every restart resumes there, and the aligner drops the bytes before it. Micro-op cache lookups use it, both paths write the queue only in restart-point order, and every switch is a refetch there.
     - aligner/split_restart_large; recovery/recovery_large_1; loops_watchdog_large, straight_watchdog_large; uopc/uopc_restart_offset_large, uopc/uopc_restart_offset_small, uopc/uopc_page_cross_large
   * - 4
     - A page-crossing instruction cached in a micro-op line survives an SFENCE.VMA that unmaps its second page.
     - C
     - A micro-op line never holds a page-crossing instruction; the line ends before it.
     - uopc/uopc_page_cross_large, uopc/uopc_page_cross_small (the instruction never comes from the micro-op cache); the SFENCE.VMA half by the I-cache path's rvc_split_sfence_crossing_large
   * - 5
     - Two misses to one set pick the same victim, or a stale fill writes a way refilled since FENCE.I, so a valid tag sits over another line's bytes.
     - C
     - Set and way reserved per MSHR at allocation. Victim choice skips reserved ways, stale ones included. Stale fills install nothing.
     - icache/set_conflict, icache/fence_ra; proof icache-mshr; model fill_protocol.m; straight_fence_i_in_flight_large
   * - 6
     - Loop bodies placed past offset 32 of a line split into two blocks, giving 4.0 micro-ops per cycle.
     - C
     - A block may cross one line. Tags are banked by set parity and data held in independently indexed 32-byte halves.
     - icache/parity_cross, icache/stream; bpu/bpu_large_1; loops_rate_large
   * - 7
     - The FTQ checkpoint RAM is one-port, and every block needs a write and a training read, so the FTQ settles at half a block per cycle.
     - C
     - Metadata collected in flops and written once, into two one-port banks by index parity with a one-entry write buffer. A redirect's read wins.
     - ftq/ftq_large_1, ftq/ftq_large_2; straight_large (over 5 micro-ops per cycle)
   * - 8
     - A return with no BTB entry mispredicts; the restore drops its pop, and every later return is predicted one frame high.
     - M
     - After a restore, the redirecting instruction's own RAS effect is applied from its actual kind (a rule of the return stack).
     - not yet: the return stack is not built
   * - 9
     - After a redirect in I-cache mode, a target that hits the micro-op cache waits for the hit count and misses the 6-cycle figure.
     - M
     - The first block after a backend redirect goes to both paths; a hit is written in cycle 4 and enters micro-op mode.
     - cfi_redirect_latency_large (limit 10 on the I-cache path); the 6-cycle figure on a micro-op cache hit has no top-level test yet
   * - 10
     - Stages held the ITLB CAM with the tag compare, and boundary finding with compaction, beyond the 2.5 ns stage; eight 32-bit instructions decoded as 6 + 2.
     - M
     - ITLB CAM in F0 with the PA registered; predecode from a registered packet in F3; a new F4 compacts from two blocks.
     - aligner/throughput_large, aligner/throughput_small; synthesis of the whole design (make synth) meets 2,500 ps
   * - 11
     - Two call-graph entries per call site leave half the call sites resident.
     - M
     - One entry per call site holds both footprints.
     - not yet: the call-graph prefetcher is not built
   * - 12
     - The watchdog fired on a healthy design stalled by a full FTQ or a stale MSHR, and its restart replayed a held split instruction.
     - M
     - It counts only while something is owed and nothing legitimate is pending, and restarts at the restart point.
     - recovery/recovery_large_1; proof recovery; calls_watchdog_slow_small (limit 16 under a slow L2)
   * - 13
     - A miss stream under the prefetch cap gets one line per L2 latency.
     - M
     - FTQ run-ahead is demand class and may use every MSHR. Only call-graph prefetches are capped.
     - icache/merge, icache/pf_cap, icache/stream; ftq/ftq_large_1
   * - 14
     - C.JAL is RV32-only; in RV64 its encoding is C.ADDIW, which predecode would treat as a call.
     - m
     - Removed from the predecode list.
     - aligner/addiw_large; decoder/random_large
   * - 15
     - Unwinding needs a refill read and a commit check of the one-port shadow stack per return.
     - m
     - Several entries per word with the top word in flops (a rule of the return stack).
     - not yet: the return stack is not built
   * - 16
     - A 32-bit BEQ at S+30 is built into a line while predicted taken in block [S,S+34). Later the block is [S,S+32) with the BEQ not taken, and a spill flag fixed at build time restarts the next block at its start instead of 2 bytes in (and the mirror case).
     - C
     - The next block's offset is computed at every hit from the kept micro-ops: end of the last kept instruction minus the block's end.
     - uopc/uopc_restart_offset_large, uopc/uopc_restart_offset_small (both directions)
   * - R2-1
     - A BTB entry trained by another process predicts a taken jump on an ordinary instruction. The micro-op cache path skips predecode, so the wrong instructions after it are delivered and never corrected.
     - C
     - Micro-op lines store boundaries, transfer kinds and direct targets. A predicted-taken slot must be the last kept micro-op and a transfer of the predicted kind and target, and a direct jump anywhere else is a miss at the restart point.
     - uopc/uopc_pred_check_large, uopc/uopc_pred_check_small; on the I-cache path, aligner/slot_non_cfi_large
   * - R2-2
     - A cached fused pair straddles the end of a later, shorter block with the same start, so an instruction runs twice or is lost.
     - C
     - A hit line is cut at the block's end, and an end inside a fused micro-op is a miss.
     - uopc/uopc_fused_cut_large, uopc/uopc_fused_cut_small
   * - R2-3
     - A delivery hang fills the FTQ; the FTQ-full stall then stops the watchdog for good.
     - M
     - An FTQ-full or RAS-full stall pauses the count only while every block has been fetched.
     - recovery/recovery_large_1 (a directed hang with a full FTQ); proof recovery
   * - R2-4
     - RAS slots are freed when their calls commit while older checkpoints still link to them; a wrong path then overwrites them.
     - C
     - Links and checkpoints will carry an allocation number and absolute depth; a link to a committed call reads the shadow stack.
     - not yet: the return stack is not built
   * - R2-5
     - Fill writes take priority over lookups, so sixteen fills in flight push the redirect latency to 41 cycles and halve the streaming rate.
     - M
     - Tag and data banks are one-read, one-write RAMs; fills and lookups go ahead in the same cycle. A lookup of a row written in that cycle sees the old word and waits on the fill.
     - icache/latency, icache/stream, icache/stream_interleaved; model fetch_pipeline.m; calls_slow_l2_small
   * - R2-6
     - A BTB override of the redirect target's block refetches it and misses both latency figures.
     - M
     - The in-flight copy of the overridden block is updated in the I-cache stages, fetch goes on after it, and only younger blocks are flushed.
     - icache/override, icache/override_small; proof recovery (ap_override_ptr); cfi_redirect_latency_large (9 cycles, limit 10)
