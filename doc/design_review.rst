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
     - After block k's checkpoint is restored, a mispredict or predecode restart applies the redirecting instruction's own effect from its actual kind (pop, push of its address plus length, or both); an override applies the block's new effect.
     - ras/ras_large_1, ras/ras_small_1 (every restored stack walked against a model); bpu/bpu_ras_large, bpu/bpu_ras_small
   * - 9
     - After a redirect in I-cache mode, a target that hits the micro-op cache waits for the hit count and misses the 6-cycle figure.
     - M
     - The first block after a backend redirect goes to both paths; a hit is written in cycle 4 and enters micro-op mode. The probe lookup gives the line build its translation, and a predecode redirect no longer drops the line of the block it cuts, so a target reached by redirects is built on its first visit.
     - calls_redirect_latency_uc_large (every redirect to a hot target within 6 cycles); cfi_redirect_latency_uc_large, known: 1 of 18 redirects to a hot target takes 9 cycles from the I-cache path; cfi_redirect_latency_large (limit 10 on the I-cache path)
   * - 10
     - Stages held the ITLB CAM with the tag compare, and boundary finding with compaction, beyond the 2.5 ns stage; eight 32-bit instructions decoded as 6 + 2.
     - M
     - ITLB CAM in F0 with the PA registered; predecode from a registered packet in F3; a new F4 compacts from two blocks.
     - aligner/throughput_large, aligner/throughput_small; synthesis of the whole design (make synth) meets 2,500 ps
   * - 11
     - Two call-graph entries per call site leave half the call sites resident.
     - M
     - One entry per call site holds the callee line, the callee footprint and the return-site footprint.
     - cgp/table, cgp/relearn, cgp/random, cgp/random_small
   * - 12
     - The watchdog fired on a healthy design stalled by a full FTQ or a stale MSHR, and its restart replayed a held split instruction.
     - M
     - It counts only while something is owed and nothing legitimate is pending, and restarts at the restart point.
     - recovery/recovery_large_1; proof recovery; calls_watchdog_slow_small (limit 16 under a slow L2)
   * - 13
     - A miss stream under the prefetch cap gets one line per L2 latency.
     - M
     - FTQ run-ahead is demand class and may use every MSHR. Only call-graph prefetches are capped and throttled, and a demand merge turns such a fill into a demand fill.
     - icache/merge, icache/pf_cap, icache/stream, icache/cgp_paths, icache/cgp_paths_small; ftq/ftq_large_1; proof icache-mshr (ap_pf_cap)
   * - 14
     - C.JAL is RV32-only; in RV64 its encoding is C.ADDIW, which predecode would treat as a call.
     - m
     - Removed from the predecode list.
     - aligner/addiw_large; decoder/random_large
   * - 15
     - Unwinding needs a refill read and a commit check of the one-port shadow stack per return.
     - m
     - Four entries per word of a one-read, one-write RAM, with the held words in flops written through, so each side needs one read per four returns.
     - ras/ras_large_1 (unwind of 400 frames: every return predicted, one per cycle, no training stall)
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
     - An FTQ-full stall pauses the count only while every block has been fetched.
     - recovery/recovery_large_1 (a directed hang with a full FTQ); proof recovery
   * - R2-4
     - RAS slots are freed when their calls commit while older checkpoints still link to them; a wrong path then overwrites them.
     - C
     - Links and checkpoints carry an allocation number and absolute depth, and a link to a committed call reads the shadow stack.
     - ras/ras_large_1 (freed-slot case), random restore walks; proof ras (ap_slot_kept until a push past a full stack takes the slot, ap_restore_top before and after)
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

Review of the units still to come
---------------------------------

After the main fetch path was built, the plan for the direction and indirect
predictors, the return stack, the micro-op cache and the call-graph
prefetcher was read again against the specification. These rows are its
findings.

.. list-table::
   :header-rows: 1
   :widths: 5 36 4 30 25

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 16
     - A 32-bit branch at S+30 is predicted taken, so the line keyed S is built from block [S,S+34). Later the branch is predicted not taken, the block is [S,S+32), the line hits and is cut after the branch, and the next block restarts at offset 0, so its second parcel is decoded as an instruction. The mirror case drops the target's first instruction.
     - C
     - After a hit, the restart point is the end of the last micro-op written, taken from the boundaries stored in the line (S+34 here). The next block's lookup starts at that end less the block's length (offset 2 here, 0 in the mirror case). Every hit trains this advance into a table keyed by the lookup address, and an entry that does not continue the restart point refetches there.
     - uopc/uopc_restart_offset_large, uopc/uopc_restart_offset_small, uopc/uopc_all_large, uopc/uopc_all_small; uc_beq_end_large, uc_beq_end_small, uc_beq_end_share_large, uc_beq_end_share_small
   * - 17
     - A return retires in the same cycle as a FENCE.I redirect of the next block. Its shadow-stack pop still waits for training, so the speculative depth is set one too deep and later returns read the wrong shadow entry.
     - C
     - A commit-time restart restores block k's checkpoint, whose depth already counts the retired blocks whose shadow update is queued. Slots are freed only when their own call commits.
     - ras/ras_large_1 (commit_redirect case); shadow_return_refetch_large, shadow_return_refetch_next_small
   * - 18
     - An unwinding return mispredicts, and the landing code calls h before the return commits. h is numbered in the old depth, so its return reads a stale shadow entry after the call commits.
     - C
     - The shadow stack keeps an offset between the speculative numbering and its own. A resynchronization adds the dropped levels, so every depth made after the return maps to the right frame.
     - ras/ras_large_1 (call_after_unwind and unwind_misses cases); shadow_call_before_commit_large
   * - 19
     - longjmp returns to setjmp's call site, whose entry was popped, so no search finds it. Every following return mismatches and the error log overflows.
     - M
     - A failed scan marks the region below unsynchronized and nothing is predicted from it. The next return that reaches it searches the whole window a word per cycle and resynchronizes without a second record.
     - ras/ras_large_1 (longjmp across 20 frames, and the returns after it in the unwind_misses case); shadow_unwind_large, shadow_unwind_small
   * - 20
     - A phase of low accuracy throttles call-graph prefetch to zero MSHRs. Nothing is issued, so no accuracy is measured again and prefetch stays off.
     - M
     - The allowance never goes below one MSHR and climbs back one MSHR per good window.
     - cgp/throttle, cgp/throttle_small (floor, then a climb to the cap); assertion a_allow_floor

Review of the landed RTL
------------------------

The RTL of the main fetch path was read against the interface specification
and the platform's macro views. Each row gives a case that the landed RTL
got wrong, in the same form as above.

.. list-table::
   :header-rows: 1
   :widths: 5 36 4 30 25

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - ITLB-1
     - Software maps a page as private in one address space and as global in another (or changes its size without SFENCE.VMA). Both walks install, a lookup matches two entries, the one-hot assertion fires and the returned PA is the OR of two translations.
     - C
     - An install drops every valid entry whose page overlaps the new one in an address space where both apply, so the most recent walk wins. An assertion checks that no two valid entries overlap.
     - itlb_alias/directed_large, itlb_alias/directed_small, itlb_alias/mixed_large, itlb_alias/mixed_small; proof itlb (ap_no_overlap, ap_one_hit_dm, ap_one_hit_pf)
   * - RAM-1
     - The RAM wrappers and macro models held the last read word through idle and write cycles, but a macro that is not enabled gives undefined data. The FTQ's training stage kept sending the predecode word from its RAM while the BPU stalled it, so the silicon would train on garbage.
     - M
     - The models of both wrappers and of every macro give a new random word in every cycle that follows no read. The FTQ holds the predecode word in a register from the cycle after the read.
     - ram/ram_macros_large, ram/ram_macros_small (idle data must change); ftq/ftq_large_1, ftq/ftq_small_1 (a_train_stable); every top-level test
   * - BTB-1
     - Blocks predicted during the BTB's reset sweep carry no lookup result, so their training allocates a second entry for a block that is already in the set.
     - M
     - A record without a valid lookup result reads its set first and writes the matching way. Should two ways ever match, the lowest wins and training clears the other, and an assertion checks that no set holds two matching valid entries.
     - bpu/bpu_dup_large, bpu/bpu_dup_small (training from the first cycles after reset)
   * - CNT-1
     - A prefetch dropped in two stages of one cycle counted once in PF_DROPPED.
     - m
     - The prefetch pipeline reports a count of drops per cycle and the counter adds it.
     - icache/cgp_paths, icache/cgp_paths_small (a cycle with drops in two stages)
   * - FILE-1
     - The I-cache's top module held about 1,000 lines of logic.
     - m
     - The F0 and F1 stages moved to their own module and the F2 compare, miss, hold and packet logic to another.
     - every icache unit test, unchanged
   * - TEST-1
     - The top-level recursion test reported the share of returns predicted and asserted nothing, so a missed target passed.
     - M
     - Every measured target at the top level fails its test when missed. The recursion and unwind tests assert their targets.
     - recurse_returns_large, recurse_sites_large, unwind_returns_large
   * - PORT-1
     - Unit ports were timed against the clock at its pin, so a register clocked one insertion delay later lost that time, and wh_ftq (-43.6 ps) and wh_bpu (-127.5 ps) missed setup after routing.
     - M
     - Ports are timed on a virtual clock whose source latency is the measured clock insertion delay (200 ps), with the 40% budgets and separate minimum and maximum delays kept.
     - make pnr steps for wh_ftq and wh_bpu, large and small builds: both meet setup and hold at both corners
   * - LAYOUT-1
     - The I-cache's 88 register files carry every pin on one edge, and the unit did not route cleanly.
     - M
     - The macros stand in back-to-back columns with their pin edges on channels of standard cells, at the M5 track offset that routes cleanly. The unit now routes with no violation and is proved equal to its RTL. It still missed setup on input-to-output paths from the parity enable, which now passes through a flop; the layout was not run again.
     - make pnr steps for wh_icache (routing and equivalence pass, setup not yet)
   * - ALIGN-1
     - A BTB upset gives a predicted-taken slot of kind none, or a taken slot at offset 0 of the block that completes a split instruction. An ordinary instruction is delivered with pred_taken set and a wrong pred_npc, or fetch leaves the path with no redirect, and the backend never corrects it because it resolves only control transfers.
     - C
     - A slot matches only a real transfer of its kind and otherwise falls through, and the completing parcel of a split instruction redirects a slot that sits on it. Both are in F3, with two new assertions.
     - aligner/slot_none, aligner/slot_spill (both builds); callgraph_deep500_short_btb_flip_large
   * - UPSET-1
     - A RAM upset that keeps parity gives an I-cache tag equal to another way's, so a lookup hits in two ways and the data of both are ORed into the packet. An upset in a BTB tag makes two ways match one block, and the duplicate stays until that block is trained with a changed entry.
     - C
     - An I-cache lookup that matches two ways is a tag error: no hit and no packet from it, every matching way invalidated, IC_TAG_PARITY logged, and the block refetched. A BTB lookup predicts from the lowest matching way alone and clears the others in the next idle port cycle. The one-match assertions now hold in runs without flips, and new ones check the outcome under upsets.
     - icache/dup_tag, icache/dup_tag_small; bpu/bpu_plant_large, bpu/bpu_plant_small; callgraph_deep500_short_faults_large
   * - ITTAGE-1
     - The ITTAGE path history rotated instead of shifting, so it kept every taken transfer since reset and a dispatch jump never saw the same index twice in one context. The small build mispredicted 92% of an interpreter's dispatch jumps, close to its figure with ITTAGE off.
     - M
     - The path history is a shift register, so a transfer leaves it after eight more. Each table folds the path into its index in its own way, and every second allocation goes to the next free longer table, so two contexts that share a row in one table rarely share it in the others.
     - bpu/bpu_interp_large, bpu/bpu_interp_small; interp_large, interp_small
   * - RAS-1
     - The backend redirects a call, such as an indirect call with a wrong target. Recovery leaves inst_pc at zero on a backend restart, so the return stack pushed the call's length as its return address, and the call's return was mispredicted (calls_large predicted 89.5% of its returns).
     - M
     - The BPU writes the block start into every return-stack checkpoint it keeps, and the restart pushes that start plus the end of the call in the block.
     - ras/ras_large_1, ras/ras_small_1 (mispredict restarts with inst_pc at zero, restored stacks walked against the model); calls_large (98.0% of returns predicted)
   * - RAS-2
     - After an unwind the landing code calls a function three times that has never run. No BTB holds its return, and each call is fetched before the first return trains, about twenty cycles after it commits, so four returns in a row are mispredicted where the test plan allows two.
     - M
     - A return that redirects is written into the uBTB at its restart, with the block start from the checkpoint read, in a cycle without a training record.
     - shadow_unwind_large, shadow_unwind_small, shadow_call_before_commit_large
   * - RAS-3
     - Synthesis of the return stack missed 2,500 ps by 403.5 ps on the path from an override or a restored checkpoint, both late inputs, to ``ras_ckpt``. A pop there read the top's slot for its link, then the linked slot or the shadow stack for the entry, and a restored depth went through two subtractions before the held-word compare.
     - M
     - An override is registered and applied in the next cycle, in which the BPU writes no P1 block. Each slot keeps a copy of the entry below it, refreshed by every push of the call it links to, so a pop reads one slot. The restored checkpoint has a view of its own, chosen last, with its pushed address summed inside it. Held shadow entries carry their speculative depth from registers, and the link below a kept top is taken one level under it.
     - ``make synth-unit UNIT=wh_ras``, both builds; ras/ras_large_1, ras/ras_small_1 (restored stacks walked after overrides and restarts); proof ras (depth 8, with the delayed override)
   * - RAS-4
     - A loop calls a function 256 times or more (128 in the small build) while its caller's frame has committed. The stack's top keeps the number of that committed call, the numbers wrap, and the top reads as a call in flight again: it names the slot of a new call, a pop follows that call's link, and the caller's return is mispredicted. The new assertion on the link depth fired in calls_large and calls_small.
     - M
     - A top that is not in flight is carried as the call just behind the commit point, the same stand-in a pop below the commit point already uses, so every state and checkpoint names either a call in flight or that stand-in.
     - calls_large, calls_small (assertion ``a_link_one_below`` in every top-level test); ras/ras_large_1
   * - PD-1
     - A refetch or watchdog rewind lands inside a block, and the path that takes over sends a predecode summary of the rest of the block only. The FTQ stored it over the earlier summary, so training lost the block's first transfers and their history bits (correlated branches 7.7% mispredicted, interpreter dispatch 18.7%, with the micro-op cache on).
     - C
     - The FTQ merges a later summary of a block with its earlier one (the first two transfers of both in address order, and every branch), and after a rewind to a nonzero offset reads the stored summary back into the merge buffer before either path can send the rest.
     - ftq/ftq_large_1, ftq/ftq_large_2, ftq/ftq_small_1, ftq/ftq_small_2; correlate_large, correlate_small, interp_small, deep_small
   * - UOPC-1
     - A BPU override shortens a two-line block that the micro-op cache holds for its second line, so the block ends at or before the held offset. The hold stayed set, U0 skipped the block in every cycle, and fetch stopped until another flush.
     - C
     - The hold ends when an override ends the held block at or before the held offset, through the hold register only, so the fetch-port paths do not change.
     - uopc/uopc_override_held_large, uopc/uopc_override_held_small, uopc/uopc_all_large; loops_large, correlate_large
   * - BPU-1
     - The backend redirects a taken branch or jump. Recovery leaves inst_pc at zero on a backend restart, so the replay folded address bits of zero into the path history, and the ITTAGE indices of the next blocks differed from those of the same path reached without a redirect.
     - M
     - The replay takes the redirecting instruction's address bits from the block start in the checkpoint plus the restart offset, for every restart source.
     - bpu/bpu_repath_large, bpu/bpu_repath_small, bpu/bpu_repath_interp_large, bpu/bpu_repath_interp_small (backend restarts with inst_pc at zero, restored path checked against the model in the cycle after every restart); interp_large, interp_small
   * - BPU-2
     - A restart late in the P3 cycle chose between the kept and the overriding block's call address and return address on the way to ``call_pred``, so wh_bpu missed 2,500 ps by 81.0 ps in its synthesis estimate.
     - m
     - ``call_pred`` leaves the BPU from a register one cycle after P3. A restart in that cycle reaches the prefetcher as its own flush.
     - ``make synth-unit UNIT=wh_bpu``; bpu/bpu_ras_large, bpu/bpu_ras_small (every call prediction checked against its block); callgraph256_cgp_on_large
   * - BPU-3
     - No test had a direct transfer whose target lies in the next or the previous 2 MB region, so a wrong carry code in the block target went unseen.
     - m
     - No design change. A bench case and a program cross a 2 MB boundary in both directions.
     - bpu/bpu_cross_large, bpu/bpu_cross_small; cross_large, cross_small

   * - UOPC-2
     - A target is first reached by a redirect, and its block ends in a mispredicted branch or return, or in a predecode redirect. The flush dropped the micro-ops of that block still in the two build stages and the line being built, so the block was never built and every later redirect to it took 9 cycles from the I-cache path (1 of 18 hot redirects in the control-flow program, 2 of 96 in the call program).
     - M
     - Every flush, the backend's included, keeps the build's micro-ops of blocks older than the first block it drops. The line closes at the end it really has, when another block's micro-op arrives, when the micro-op path writes the queue, or two cycles after a backend flush or a rewind. FENCE.I and UC_EN cleared still drop everything.
     - cfi_redirect_latency_uc_large, calls_redirect_latency_uc_large (every hot redirect within 6 cycles); loops_uc_parity_large, calls_uc_parity_small (parity errors still read and logged); uopc/uopc_fence_build_large, uopc/uopc_fence_build_small
   * - UOPC-3
     - Lines are keyed by block start, so the call program's small functions in one 64-byte region fill one set. Blocks predicted through a return before the BTB knew it built two lines of code past the return each, and the round-robin victim then evicted a target reached only by redirects, which took 9 cycles again.
     - M
     - A line ends after any transfer other than a conditional branch, since no path from its start runs past one. The victim is the first invalid way, else the first way without a use mark (set by a tag hit or an install), else the rotating one.
     - calls_redirect_latency_uc_large; kernel8_at0_uc_large to kernel8_at62_uc_large, uc_evict_share_large, uc_evict_share_small
   * - UOPC-4
     - A loop runs through an instruction that crosses a page. Micro-op mode misses there every pass, and the I-cache path has taken the rest of the pass's blocks before UC_ENTER hits bring delivery back, so 5.4% of the micro-ops came from the micro-op cache (the test asks 20%).
     - M
     - A miss in micro-op mode at the last parcel of a page is taken as the page-crossing exclusion. The I-cache path takes that block and the next, and micro-op mode returns with the block after without counting hits.
     - uc_switch_share_large, uc_switch_share_small, uc_switch_sv39_large, uc_switch_sv39_small; uopc/uopc_page_cross_large, uopc/uopc_page_cross_small
   * - UOPC-5
     - Timing analysis before repair showed -7,941 ps from the U1 address register to the valid bits and to itlb_req_valid. The register drove the read address of all 216 data macros and the valid-bit write decode through one unbuffered net.
     - m
     - Each way's data RAMs take their read and write addresses from registers of their own, loaded only for that way. Every set compares the clear and install addresses itself, with no shared decoded word. A way's data RAMs read when its tag's offset bits match the lookup, so their read enables no longer wait for the translation.
     - make synth-unit UNIT=wh_uop_cache, both builds; every micro-op cache test
   * - UOPC-6
     - The small build writes four micro-ops a cycle, so a line that keeps more takes two cycles in U3, and U0 waited until U1 to U3 were empty before every lookup. A loop of four-micro-op blocks then ran from the micro-op cache at one block every four cycles, and kernel8_rate_small delivered 1.02 micro-ops per cycle, below the 2.8 of its I-cache path alone.
     - M
     - U0 starts a lookup every cycle and leaves a cycle idle only while U1 holds a lookup expected to need two writes, from a per-way record of its last hit and a per-set record of its last install (microarchitecture, section Micro-op cache).
     - kernel8_rate_small (known, below the rate of the stage tables), uc_*_small; uopc/uopc_loop_small, uopc/uopc_multi_line_small, uopc/uopc_all_small
   * - FTQ-1
     - With the FTQ full, the metadata write of the P3 block and the training read of the oldest retired block lie an even distance apart and meet in one bank in every cycle. The write went first, so training ran at half rate and retired blocks held entries that prediction needed.
     - M
     - A write that meets the training read in its bank goes through the write buffer when the buffer is free or draining.
     - ftq/ftq_large_1, ftq/ftq_small_1 (a_no_buffer_overflow, a_one_access_per_bank); kernel8_rate_large, kernel8_rate_small
   * - UOPC-7
     - A block is read at F2 and its micro-ops wait in the aligner and decoder behind a full queue. A fill evicts its line, or a later read of the line finds a data parity error and invalidates it. The micro-ops reach the line build after the four cycles in which a drop stopped installs, and the line is installed from code that the I-cache no longer holds.
     - C
     - Each block record of the line build counts the I-cache line drops from its lookup on, and the build keeps the sets of the last 8 drops. A micro-op whose line or next line was dropped since its block's lookup, or whose block counted more drops than are kept, starts no line and drops the open line of its block. Later drops are applied to the open and closed lines as before.
     - uc_drop_evict_large, uc_drop_evict_small (fill victims), uc_drop_parity_large, uc_drop_parity_small (data parity), each requiring micro-ops that reach the build after their line was dropped (``uc_drop_in_flight_fill``, ``uc_drop_in_flight_parity``); assertions ``sva_open_line_not_dropped`` and ``sva_closed_line_not_dropped`` in every test; proof uopc-build
   * - REDIR-1
     - The 10-cycle limit on an I-cache hit was asserted by cfi_redirect_latency_large alone, and the 6-cycle limit by the two micro-op cache latency runs, so slower redirects in other tests went unseen. correlate_small measured redirects of 10 cycles to targets that earlier redirects had reached.
     - M
     - A check, not a design change. The port checker classifies every redirect of every top-level test from the ports and the testbench's own records, and fails a micro-op cache hit over 6 cycles or an I-cache hit over 10 (interface specification, section Redirect latency).
     - every test in ``dv/tests/list``, both builds (measures ``redirect_uc_hit_latency_max`` and ``redirect_ic_hit_latency_max``); the runs it fails are listed as known
   * - UOPC-8
     - A backend redirect's first block hits in U1, and P3 overrides that block while it is in U2. U3 dropped the overridden entry, the probe fell back to the I-cache path, and the redirect took 10 cycles (kernel8_at0_uc_large, a RD_MISPREDICT to 800000c0 at cycle 4115; loops_large, to 80000078 at cycle 4430).
     - C
     - U3 takes the probe with the overriding block, cuts and checks it again in one cycle and writes it in the next, so its first micro-op is at the port in cycle 6. Other overridden entries are still dropped, because the lookup after them started from the old end.
     - kernel8_at0_uc_large to kernel8_at62_uc_large, kernel8_rate_large, loops_large, recurse_sites_large (port checker); assertions a_recheck_probe, a_recheck_once, a_no_write_in_recheck
   * - UOPC-9
     - A lookup's tag read meets the install of another line into its set. The lookup was made to miss in every way, so a target whose set was being filled with the lines of the blocks around it took 9 cycles (uc_beq_end_large, a RD_MISPREDICT to 80000076 at cycle 125).
     - C
     - Only the way being written is left out of the lookup, since its tag read returns the old tag while its data read returns the new line. The array reports the way it writes.
     - uc_beq_end_large, uc_beq_end_share_small
   * - UOPC-10
     - A redirect target's line holds a direct jump or call that its BTB entry does not know yet (recurse_large), or the BTB still predicts a taken jump on an instruction that was rewritten to an ADDI (uc_btb_stale_large, 23 of 38 classified hits at 9 cycles, the first a RD_MISPREDICT to 800000c0 at cycle 215). The prediction check made the probe miss, and the I-cache path delivered it.
     - C
     - U3 checks such a probe again and writes the micro-ops before the first one that disagrees with the prediction. The handover then refetches into I-cache mode at the restart point, and the I-cache path's predecode corrects the block.
     - uc_btb_stale_large, uc_btb_stale_small, uc_btb_stale_flip_large, uc_btb_stale_share_large, uc_btb_stale_share_small, recurse_large, recurse_sites_large
   * - UOPC-11
     - With UOPC-10 in place, the build started a line where the I-cache path resumed inside the probe's block, keyed where no lookup asks. In cfi_redirect_latency_uc_large such a line (the jump at 80000088) evicted the line of the target 8000008a, and the redirect to it at cycle 665 took 9 cycles.
     - C
     - A block that the micro-op path wrote in part counts as seen by the build, so no line starts inside it. A rewind into the block past its start keeps the mark.
     - cfi_redirect_latency_uc_large, uc_fuse_cut_small
   * - UOPC-12
     - The target's first instruction is itself a direct jump or call that the BTB does not predict, or a transfer that the BTB predicts with another kind or target, so no part of the line passes the check and the I-cache path delivers the redirect in 9 cycles (interp_large, fuse_large, uc_evict_large, uc_beq_end_share_large).
     - C
     - None yet. The micro-op path would need an early redirect of its own, as the aligner raises, to deliver such a block. The runs stay listed as known.
     - the known lines of ``dv/tests/list``
   * - UOPC-13
     - A block's first lookup meets an ITLB miss, so the build gets no physical page for it and its line is not built. The port checker takes the line as built once the walk has put the page in the ITLB, and the next redirect to the block takes 9 cycles (uc_switch_sv39_large, a RD_MISPREDICT to 80002434 at cycle 283).
     - C
     - None yet. The build would need the translation that the I-cache path gets after the walk. The runs stay listed as known.
     - the known lines of ``dv/tests/list``
   * - KNOWN-1
     - A known line excused every failure of its run, and a known run stopped at its first failing redirect, so kernel8_at0_uc_large to kernel8_at62_uc_large, listed for the redirect latency, never measured their 5.0 micro-ops per cycle and the micro-op cache share they assert, and other checks of the listed runs went unseen.
     - M
     - A check, not a design change. Every failure message of the front-end testbench carries the name of its check, a known line names the checks it excuses, a known run runs to the end of its program, and any failing line of another check, or one that names no check, fails the run (test plan, section Checks and known failures).
     - every known line of ``dv/tests/list``, under the simulator and Verilator; kernel8_at0_uc_large to kernel8_at62_uc_large measure 7.21 to 7.23 micro-ops per cycle
   * - KNOWN-2
     - uc_switch_large was listed for its slow micro-op cache hits on a check that also held the I-cache limit, so a refetch to a page-crossing instruction that took 11 cycles on an I-cache hit was reported as known and not seen.
     - M
     - A check, not a design change. The two limits are the checks ``redirect-latency-uc`` and ``redirect-latency-ic``, and a known line names the one it excuses.
     - uc_switch_large; every front-end test
   * - CHK-1
     - The port checker matched CTRL writes on the full APB address, while the register block ignores address bits 1:0, so in cfi_settings_large it missed a write that cleared UC_EN and took 50 redirects in I-cache mode for slow micro-op cache hits. It also claimed lines keyed after a full line of a block, which the interface specification does not claim.
     - m
     - A check, not a design change. The checker matches CTRL on the word address and claims a line only where a block started.
     - cfi_settings_large, interp_large, interp_pressure_large, indirect_large, indirect_fast_l2_large, indirect_mispredicts_large, indirect_pages_large
   * - CHK-2
     - bpu_ras_large raised the return stack's full flag on a random one cycle in four, and a call block sits in P1 for one cycle, so under Verilator's random stream no call ever met the flag and the test ended on too few return-stack events.
     - m
     - Every third call block holds the flag until it has stalled 1 to 3 cycles, and a call block written while the stack is full fails the test.
     - bpu/bpu_ras_large, bpu/bpu_ras_small, both simulators

Review of the call-graph prefetcher redesign
---------------------------------------------

The first call-graph prefetcher requested a callee's footprint when the BPU
predicted the call, at the moment FTQ run-ahead asked for the same lines, and
removed 0.1% of the demand misses of the 2,000-function program. The redesign
walks the learned call tree ahead of the BPU. One reviewer read the
requirements and the whole plan for this change, and the rows below keep the
review's numbers.

.. list-table::
   :header-rows: 1
   :widths: 5 36 4 30 25

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 21
     - Block k holds call S. The uBTB predicts it falling through and the BTB overrides at P2. If every flush emptied the walker, S would reach P3 with an empty trail and the walk would restart there, two cycles after run-ahead asked for the callee's line, so the walker would never lead by more than one call.
     - C
     - Only a backend redirect, FENCE.I and CGP_EN clear empty the walker. Overrides and predecode redirects are left to the trail compare.
     - cgp/trail, cgp/trail_small (override kept, backend redirect, FENCE.I and disable empty), cgp/drop, cgp/drop_small (watchdog and refetch flushes keep the walk); callgraph256_cgp_on_large
   * - 22
     - The walker starts at A with the trail [A] and steps to A's child B, trail [A, B]. The BPU then predicts B, which does not match the head A, so the walker restarts at every call.
     - C
     - The call the walk starts at is not put on the trail.
     - cgp/trail, cgp/trail_small; callgraph256_cgp_on_large
   * - 23
     - The program has 2,767 call sites for 2,048 entries, visited in one order every round. Under LRU every over-full set misses every round, each miss stops the walk, and it restarts with no lead.
     - C
     - Each entry has a useful bit, set at allocation and by every learning write that finds it. A miss allocates only an invalid or a not-useful way, and about one miss in eight clears one useful bit. A table miss leaves a placeholder on the trail and the walker goes on with the caller's return site and sibling. The placeholder retires the BPU's calls up to the trail entry behind it rather than by return-stack depth, because the prefetcher sees no predicted returns.
     - cgp/useful, cgp/useful_small, cgp/links, cgp/links_small (link to a replaced entry, placeholder); callgraph256_miss_reduction_large and the bench's miss breakdown
   * - 24
     - The walker issues line L at t=0, run-ahead asks for L at t=6, and a demand miss at t=20 merges into the MSHR, which becomes a demand fill with no call-graph bit. The prefetch saved cycles but counted as unused, so the throttle closed.
     - M
     - A demand miss that merges into a call-graph MSHR whose address was sent counts as a use for the throttle and CGP_USED. A run-ahead request for a line an MSHR holds is dropped, so the call-graph line keeps its bit and counts at its first hit.
     - icache/cgp_paths, icache/cgp_paths_small; callgraph_deep500_short_cgp_merge_large, callgraph_deep500_short_cgp_merge_small (CGP_USED over APB)
   * - 25
     - S calls f, whose first instruction calls X. The learning write that allocates S reads its set, and the one that writes S's child link reads it a cycle later, before the first write lands, and allocates S again.
     - M
     - Learning collects every field of a call site in its commit-side frame and writes the entry once. One read-modify-write is in flight at a time, so no read passes a write to its set.
     - cgp/learn_first, cgp/learn_first_small; assertion a_one_access

Review of the walker's climb
----------------------------

The call-tree walker removed 3.2% of the demand misses of the first
2,000-function program. Most remaining misses were on lines never requested,
and most restarts came because a walk could not climb above the call it
started at. The table is now keyed by return address, and the walker climbs
through the return stack's frames. One reviewer read the requirements and
the whole plan for this change.

.. list-table::
   :header-rows: 1
   :widths: 5 36 4 30 25

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 26
     - main calls A, B and C, and B is absent from the table. The walk leaves a placeholder for B and ends, because main has no frame above. The placeholder then absorbs every call of B's subtree, C and C's subtree, so the trail never mismatches and the walker idles until the next backend redirect.
     - C
     - A walk that ends removes a placeholder at the trail's tail. A placeholder absorbs a call only while the walk runs and an entry lies behind it, and otherwise the call restarts the walker. A restart at a call that misses the table leaves a placeholder and climbs.
     - cgp/placeholder, cgp/links (unit bench, both builds); assertions a_no_tail_placeholder_idle and a_absorb_needs_live_walk; callgraph256_cgp_on_large and the bench's miss breakdown (never_under_placeholder)
   * - 27
     - A loop calls A. Learning has read A's set and its write is pending. The walker asks for the same set at every step. If walker reads waited for writes and writes yielded to the walker, neither would move, learning would stop and FTQ training would back up until the BPU stalls.
     - C
     - A learning write takes the table port in its cycle, two cycles after its read, whatever else asks. A full record queue puts the learning read ahead of the walker. Walker reads never wait for a write.
     - cgp/contention (unit bench, both builds); assertion a_one_access
   * - 28
     - The acceptance program first proposed fitted the table, so no callee was shared, and 18.6% of random call sites still fell in over-full sets of a 4-way table. It was also chosen after the first program's result.
     - M
     - The acceptance program is a random recursive tree with about one function in five called from a second site, about 2,400 call sites for 2,048 entries, settled before measuring. The specification states the table's resident share for random call sites (74.1% with 4 ways).
     - callgraph_deep2000_miss_reduction_large, callgraph_deep500_miss_reduction_small, callgraph_deep2000_cgp_on_large, callgraph_deep500_cgp_on_small (known, the figures are missed)
   * - 29
     - A redirect lands at depth 6 with every frame committed. The return stack's port answered committed frames only from the few words held near commit, so the walk ended after 2 to 4 levels. After a longjmp it would answer frames that the longjmp unwound.
     - M
     - The return stack holds at least the climb limit of committed entries in flops for the port, and the port answers none while the committed stack is unsynchronized.
     - cgp/climb, cgp/climb_small (unit bench, committed frames and the unsynchronized case); the return stack's unit bench
   * - 30
     - A predecode redirect squashes a call that took slot 5 with allocation number 37, which is also the climb point. The correct path's call takes slot 5 and number 37 again, so a later climb reads the wrong frame. Reads in flight at a backend redirect could also queue lines of the abandoned path.
     - m
     - Every walk carries a 2-bit number. Footprints of an older walk are dropped at the queue head, and a restart, a backend redirect, FENCE.I and CGP_EN clear drop the reads in flight. A restore drops a climb point, and ignores a frame answer, whose allocation number is not older than the restored pointer.
     - cgp/restore, cgp/numbers (unit bench, both builds); formal/cgp (ap_emptied, bounded, depth 32)

Review of the table of calling functions and the micro-op path's early redirect
--------------------------------------------------------------------------------

The walker keyed by return address removed 1.8% of the demand misses of the
large acceptance program. The table now holds one entry per calling function
with its calls in order, each return-stack frame carries its call's target
so that the walker climbs by function, the trail absorbs the calls of a
skipped subtree by depth, and a probed line's replacement state is
refreshed. The micro-op path also gets an early redirect of its own. One
reviewer read the requirements and the whole plan for each change.

.. list-table::
   :header-rows: 1
   :widths: 5 36 4 30 25

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 31
     - main calls down to depth 12 and returns to depth 3. The frames at depths 1 to 4 were only in the shadow stack RAM, which held no targets, so the frames refilled into flops have none. The next call of the function at depth 3 then has a caller frame without a target, the walker cannot find that function's parts, and every later call of it restarts a walk that covers only its callee.
     - M
     - The shadow stack RAM holds each frame's call target beside its return address, and refills carry it into the flops.
     - ras/ras_targets, ras/ras_targets_small (frames refilled from the shadow stack); cgp/climb, cgp/climb_small (climbs through refilled frames); formal/ras (ras-walk, the walker answer with its target)
   * - 32
     - A leaf call of the acceptance program needs about three callee lines and a return-site line, while the BPU passes it in five or six blocks. With one line a cycle through the filter, the ITLB prefetch port and the probe tags, shared with run-ahead, the walker only keeps pace with the BPU.
     - M
     - The call-graph port takes two lines of one 128-byte pair at once. The pair is translated once, each line has its own filter lookup, and the probe tags are banked by VA[6]. Run-ahead requests pass the filter before their turn. Fills are still allocated at most one a cycle.
     - icache/cgp_pair, icache/cgp_ra_pair and their _small runs; formal/icache (icache-prefetch, the line account and drop bound); callgraph_deep2000_cgp_on_large, callgraph_deep500_cgp_on_small
   * - 33
     - Three slots with a 47-bit callee and a full tag make an entry of about 275 bits, so 2,048 entries take 563 Kbit, more than the I-cache's data array and with no budget in the plan.
     - M
     - Callees are stored as 20 low-order bits with a 2-bit carry code against the function's entry, with three slots and an 11-bit partial tag, so an entry is 164 bits and the table 335,872 bits, the size of the call-site table it replaces. The specification states the departure from the requirements' call-site table.
     - the entry format in the microarchitecture notes (section Call-graph prefetcher, Table), 164 bits in ``wh_cgp_pkg``; cgp/reach, cgp/reach_small (callee codes and calls that cannot be learned)
   * - 34
     - A restart at call C in function P finds P missing. The walker reads C's callee and climbs to P's caller. P's next call matches none of the trail's slots and no placeholder is at its head, so it restarts the walker, and for all of P's run the walker is at most one call ahead. If the restart also put C on the trail, a missing callee's first call would be compared with C and restart the walker inside it.
     - M
     - When the restart function misses, a placeholder with its caller frame's depth goes on the trail ahead of the climb, so P's later calls are absorbed by depth. A restart never puts its own call on the trail.
     - cgp/missing_restart, cgp/missing_restart_small, cgp/missing, cgp/missing_small
   * - 35
     - A demand miss to line Y reserves way w, which holds line X, and X stays valid until Y's first beat. The walker asks for X, the probe finds it, the prefetch is dropped and the refresh marks a way that is already lost. X is overwritten, and fetch misses on it later.
     - m
     - A victim's valid bit is cleared when its MSHR reserves the way, so a lookup or a probe finds the line absent and a prefetch fetches it into another way. A line is never valid in two ways.
     - icache/victim_reserve, icache/victim_reserve_small; assertion a_victim_cleared
   * - 36
     - A backend redirect lands at a line that starts with a JAL the BTB does not predict. P3 and the micro-op path's compare of block k fall in the same cycle, so k's checkpoint is still in the P stages, and an early redirect would restore the row that index k held one FTQ lap earlier. A P3 override of k in that cycle could also change the prediction the compare used.
     - C
     - The micro-op path raises its early redirect in the queue-write stage, after the parity check, against k's prediction as P3 left it, and recovery takes k's checkpoint and metadata from the P stages or the FTQ's write buffer while they are there.
     - uopc/uopc_early_override, uopc/uopc_early_priority and their _small runs; uc_early_large, uc_early_small, uc_early_refetch_large, uc_early_refetch_small
   * - 37
     - Block k starts at S and is predicted to fall through to S+32. The hit line was built when a 32-bit JAL at S+30 was predicted taken, so the next block's restart offset computed at the hit is 2. The early redirect makes the block at the JAL's target T the next entry, and a restart at T+2 splits T's first instruction.
     - C
     - An early redirect from either path cuts entry k after the redirecting transfer, which may end 2 bytes past the predicted end, and sets the restart point to offset 0 of the next entry.
     - uopc/uopc_early_jump, uopc/uopc_early_jump_small (a JAL that ends 2 bytes past the block); uc_early_large, uc_early_small
   * - 38
     - A predicted-taken JAL with a stale BTB target hits. One rule made a differing direct target a miss at the restart point and another made it an early redirect, so the design and the reference model could each follow a different one.
     - m
     - A differing direct target is an early redirect. Only a predicted-taken slot on an instruction that is not a transfer of its kind stays a miss at the restart point.
     - uopc/uopc_early_target, uopc/uopc_early_taken_alu and their _small runs; uc_early_stale_large, uc_early_stale_small

Review of the walker's lead and of BTB prefill
----------------------------------------------

With the table of calling functions the walker removed 28.7% of the large
acceptance program's demand misses, and most of the misses left were lines
requested too late. The plan now restarts the walker at a backend redirect,
asks for a walker faster than the BPU, allows a lookahead of 16 trail
entries and widens the prefetch path. It also adds BTB prefill from
predecoded lines. One reviewer read the requirements and the whole plan for
each change. Prefill is not built yet, so its rows have no covering test.

.. list-table::
   :header-rows: 1
   :widths: 5 36 4 30 25

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 39
     - An indirect call in P is predicted to G' and the backend redirects to G. In the restore cycle the return stack pushes the call with target G, but a frame read in that cycle answers from the registers before the restore, where the slot still holds the squashed push with target G'. The walker walks G' or idles, and loses its lead at every indirect-call mispredict.
     - M
     - A redirect whose instruction is a call is taken as a restart at that call, with the redirect target as its callee and the restored top below the push as its caller frame.
     - cgp/redirect, cgp/redirect_small (a redirect at and before each of four calls of one function); ras/ras_walk_large, ras/ras_walk_small (the restored pointer at every restore)
   * - 40
     - P calls A, then B only when x is set, then C, and its part was learned on a run that skipped B. The branch on x is mispredicted, the walker restarts in P and goes on at C, and the BPU's call to B then finds no slot in P. Taking P as missing leaves a placeholder and climbs, so C and its subtree are absorbed and their queued lines emptied.
     - M
     - When P's entry is found but holds no slot for the call, the walker queues the callee's entry lines, walks the callee and goes on at P's first slot past the call's return offset. Only a missing P leaves a placeholder.
     - cgp/many_calls, cgp/many_calls_small (restarts at the two calls that no part holds); cgp/redirect (the slot past a redirect's target)
   * - 41
     - The BPU is in a leaf at depth 40 with two speculative frames above it, and each of the next twelve callers has made its last call. With about eight committed frames in flops for the walker port, a climb ends after about eleven frames, short of the limit of 16, and the walker idles until the BPU unwinds.
     - M
     - The return stack holds at least 16 committed frames (8 small) in flops below each side's top for the walker port, outside the restored checkpoint's view.
     - ras/ras_walk_large, ras/ras_walk_small, ras/ras_targets, ras/ras_targets_small; cgp/climb, cgp/climb_small
   * - 42
     - A leaf slot queues a callee footprint of three lines and a return-site footprint of one. With one aligned pair a cycle from one footprint, a leaf costs three request cycles, the queue fills in about six cycles, and with run-ahead taking turns after a redirect the walker gets a leaf every four to six cycles, the BPU's own rate.
     - M
     - The prefetch path checks up to four lines of one page a cycle (probe tags banked by VA[7:6], a filter lookup per pair, one translation a request), the walker sends two pairs a request, and the footprint queue takes three writes a cycle. Fills are still allocated one a cycle.
     - icache/cgp_quad, icache/cgp_quad_small, icache/cgp_pair, icache/cgp_ra_pair, icache/cap_hold; cgp/pairs, cgp/pairs_small, cgp/stall, cgp/stall_small; callgraph_deep2000_cgp_on_large, callgraph_deep500_cgp_on_small
   * - 43
     - Line M begins with the second half of an ADDI whose upper parcel reads as C.J. A fill made for a block at M+0 takes the parcel-0 chain and writes a C.J at offset 0. Every later BTB miss at M forms a block ending at that C.J and predecode redirects each time while M stays cached, because nothing repairs the row.
     - M
     - A row is invalidated when predecode, the micro-op path's check or the backend corrects a block it formed. Transfers before the meeting point of the two boundary chains are kept only from a known instruction start.
     - not covered: prefill is not built
   * - 44
     - A redirect enters a cold function in line L. The BPU predicts sequential windows through L, L+1 and L+2 a block a cycle, and L's demand fill lands about 18 cycles later, when the BPU is far past L, so predecode redirects exactly as it would without prefill.
     - M
     - Prefill's benefit is placed on lines that reach the I-cache before the BPU (call-graph fills ahead of it, cached lines whose blocks the BTB has lost) and measured on a program whose blocks outnumber the BTB while its call graph fits the call-graph table.
     - not covered: prefill is not built
   * - 45
     - L2 returns the first beats of eight MSHRs in eight cycles and their second beats in the next eight, so eight lines complete in consecutive cycles, not one every two cycles, and each line's first half is already in its way.
     - M
     - The fill-path predecoder works beat by beat, 32 bytes a cycle, with about 130 bits of state per MSHR between the beats, and rows wait in a small queue that drops a row when full.
     - not covered: prefill is not built

The lead itself, the cycles from a redirect to the walker's first trail
compare and the lines fetched before their fill, is measured by the
prefetcher monitor and not checked. No test fails when the walker falls
behind the BPU.

Cases of the timing changes
---------------------------

To shorten paths through several units, the micro-op cache and the
micro-op queue now report a queue write before the flush, the micro-op
cache clears a set's valid bits a cycle after an I-cache line drop, the
I-cache takes prefetch requests in a flush cycle and drops them, and the
shadow call stack takes training records through a one-record input
register. The cases below were worked through for these changes when they
were made. No separate review was held for them.

.. list-table::
   :header-rows: 1
   :widths: 5 36 4 30 25

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 46
     - A watchdog flush comes in the cycle the queue writes a group. The write report now names the group as offered, before the flush drops it, so recovery would move its restart point past micro-ops that were never delivered and the restart would skip them.
     - H
     - Recovery keeps its restart point on a watchdog flush. Reset, backend and refetch flushes set the point themselves, and an early redirect or an override never drops a micro-op offered with it (top-level assertion).
     - formal-recovery (cover cp_fire_over_write), formal-uopq (ap_write_report); loops_watchdog_large, wd_limit*
   * - 47
     - An I-cache line drop in cycle t clears the micro-op cache set's valid bits only at t+1. A lookup, the U2 data check or a victim choice in t+1 would still see the lines built from the dropped line and could deliver them after a FENCE.I.
     - H
     - While the clear is pending, the tag lookup, the data check and the victim choice see the dropped sets as empty. Drops stay unregistered in the line build and for cancelling an install.
     - formal-uopc (sets seen empty the cycle after a drop; induction at 2 sets, so other sets are not shown untouched), sva_drop_pending_empty; uc_drop_evict_*, uc_drop_parity_*, smc_uc_*
   * - 48
     - A waiting second line of the line build is hit by a drop. Removing it steered the line data by a late signal; keeping it unmarked would install micro-ops of a dropped line.
     - H
     - The line moves up as before and is marked, and a marked line never installs.
     - formal-uopc-build; uc_drop_evict_*, uopc/uopc_inclusion_large
   * - 49
     - A run-ahead or call-graph request is taken in the cycle of a flush or FENCE.I, now that the ports no longer look at the flush. It could allocate a fill for a line the FENCE.I has just made stale, or count as dropped twice.
     - M
     - Requests taken in that cycle are dropped with the holding slots and not counted, as when they were refused. An MSHR allocated in the flush cycle is marked stale by the FENCE.I as any other.
     - formal-icache-prefetch; icache unit bench; straight_fence_i_in_flight_*, callgraph_deep500_short_fence_in_flight_*

Cases found in the laid-out RTL
-------------------------------

The front-end tests of the laid-out RTL found the cases below. Their fixes
are in the RTL now.

.. list-table::
   :header-rows: 1
   :widths: 5 36 4 30 25

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 50
     - A redirect at a 32-bit instruction split across a page end cuts block k at the page end, and the next block is predicted from the redirect target. A refetch or watchdog rewind through k then completes the instruction with the target block's first parcel, and a restart point 2 bytes past the end of k drops that parcel.
     - C
     - An early redirect keeps the second parcel in a 2-byte tail block at k+1 that falls through, and the pointers resume at k+2. A block cut inside a transfer at its room is fetched as falling through, so the aligner completes the transfer from the tail. The tail is never trained. A backend restart needs no tail, because no rewind passes through k after its flush, and keeps the target's block at k+1 for the micro-op cache's probe.
     - ftq/ftq_large_1, ftq/ftq_large_2, ftq/ftq_small_1, ftq/ftq_small_2 (the block after a cut at the room starts at the room's end); proof ftq (ap_tail_decided, ap_tail_resume, ap_tail_untrained); page_end_tail_irq_large, page_end_tail_irq_small, page_end_tail_refetch_large, page_end_tail_uc_small; page_end_call_irq_large, page_end_call_refetch_small, page_end_jump_irq_small; page_split_rewind_large, page_split_rewind_small; page_ends_* (random programs around page ends)
   * - 51
     - Every return-stack slot holds a call that has not committed, and a redirect's target block holds a call or a co-routine return. P1 held the block until a commit reached the stack, so the redirect took 12 to 14 cycles against the 10 of an I-cache hit.
     - M
     - The redirecting call and the target block's push never wait. Each takes the slot of the call one lap older, the oldest in flight. A restore gives back its checkpoint's top whatever took its slot (61), and any other lost call predicts nothing until it commits (52). Calls in flight stay within the FTQ entries plus three, which the allocation numbers' lap bits cover in both builds (elaboration check and assertion).
     - ras/ras_full_push_large, ras/ras_full_push_small (a redirect's call and its target block's call push past a full stack at once); bpu/bpu_ras_large, bpu/bpu_ras_small (no bubble in a call loop, the restart's target call written past a full stack); proof ras (ap_take_by_redirect, cover cp_push_past_full); coroutine_small, shadow_call_before_commit_small
   * - 52
     - A wrong path predicts calls past the real top of a recursion until every return-stack slot holds a call in flight, and its pushes go on taking the slots of the oldest calls, among them the top of the checkpoint that the branch's redirect restores. The restored top is lost, so the stack predicted nothing for its return, which took the BTB's target (main's return address) instead of the restored frame. A pop of a lost top named the call below as committed, and read a stale committed frame when the committed stack was deeper than that call.
     - C
     - P1 holds a block that pushes while every slot holds a call in flight (``full``, from registers), unless it is the first block after a restart or override, so only a redirect's call and its target block take a slot of a call in flight. A pop of a lost top names the call number one below it at the depth below, which predicts nothing until that call commits. The watchdog pauses while P1 waits for a slot and every FTQ block has been fetched.
     - ras/ras_full_push_large, ras/ras_full_push_small (a dropped path that fills the stack waits, and the restore predicts its top and every frame under it; lost frames over a stale committed one predict nothing); bpu/bpu_ras_large, bpu/bpu_ras_small (a call block waits on a full stack, a redirect's target does not); proof ras (ap_take_by_target, ap_take_by_redirect, cover cp_restore_after_full); ras_push_full_*, ras_push_deep_* (redirect limits); ras_restore_* (every return to the top of the call stack predicted, the restored top among them), recurse_bottom_*
   * - 53
     - A redirect goes to a block that holds only the first parcel of a branch split across a page end. The uBTB misses it, and the main BTB holds the branch as not taken, so P2 overrides the target's block with the same fall-through block plus the slot-0 conditional. The FTQ drops the next block's write of that cycle, the block holding the second parcel comes a cycle later, and the branch reaches the delivery port 11 cycles after the redirect against the 10 of an I-cache hit.
     - M
     - P2 compares its block with the P1 block without the slot-0 conditional fields, which no fetch stage reads, so it no longer overrides for such a branch. The block as written keeps its history bits, as it already did for a not-taken conditional in slot 1 that only the main BTB holds, and the checkpoint takes the P1 block's conditionals in that case, so that a replay rebuilds the same history.
     - bpu/bpu_page_end_large, bpu/bpu_page_end_small (the next block is written in the cycle after the target's block); bpu/bpu_pred_large, bpu/bpu_pred_small (histories and checkpoints against the model); page_ends_uc1_large
   * - 54
     - A redirect's target block k is looked up in the cycle in which the BPU overrides k and flushes from k+1. The line build wrote no translation record in a flush cycle, even for a block the flush keeps, so k's micro-ops were marked bad, its line was never built and the next redirect to k took 9 cycles against 6.
     - M
     - The record is written in every cycle, because the lookup gives none for a block that the flush of its cycle drops (assertion). The first-instruction record of a kept block is kept in a flush cycle too.
     - uopc/uopc_override_record_large, uopc/uopc_override_record_small; formal-uopc-build; page_ends_uc1_large
   * - 55
     - A decode group closes two lines while the line build's output queue still holds a second line from the group before, as a callee's return line and the one-micro-op line at the return point after a full line and its tail. The queue of two entries kept only the group's first line, so the return point's line was lost.
     - M
     - Closed lines wait in an install queue, which holds six lines and drops none (58). The entries a line takes depend only on registered use bits, and the drop and flush of the cycle mark a closed line instead of removing it, so no late signal steers the line data.
     - uopc/uopc_build_burst_large, uopc/uopc_build_burst_small (two groups in a row that close two lines each); formal-uopc, formal-uopc-build; page_ends_large, page_ends_uc1_large
   * - 56
     - A block learned at one address as a long fall-through block is later predicted taken back to a 4-byte block just before it. The next-position table forwards the learned reach past the end of the taken block, which lies past the 4-byte block, so that block's lookup is skipped, it gets no translation record and is never built.
     - M
     - After a taken block the next lookup starts at offset 0, at the target. A learned reach more than 2 bytes past a fall-through block is not forwarded, since no hit of that block reaches further.
     - uopc/uopc_taken_forward_large, uopc/uopc_taken_forward_small; stale_jump_smc_after_fence_small
   * - 57
     - In micro-op mode a miss at a page end hands a jump split across it to the I-cache path, which owes the block that ends on the jump's first parcel and the 2-byte tail block. A BPU override of a younger block in the cycle before the jump's predecode redirect cleared that debt, so the redirect no longer returned the mode to the I-cache path, the decoder dropped the jump as a copy, and the micro-op path refetched at the restart point, which missed at the page end again. Fetch repeated this without writing the queue, and the watchdog count started again at every early redirect, so it never restarted fetch.
     - C
     - An override that keeps the I-cache path's last block leaves the debt in place, and an override of that block itself gives the debt the block's new length, because it rewrites the block in place in the I-cache stages. The watchdog count runs through refetches and early redirects, and the instruction at the restart point of one stays owed until the next queue write, so a loop of them that writes nothing ends in a watchdog restart.
     - recovery/recovery_large_1, recovery/recovery_small_1 (an early redirect, refetch and override loop with nothing owed in the cycle after each early redirect ends in a watchdog restart); proof recovery; page_ends_5003_uc1_large, page_end_jal_uc1_large, page_end_jal_uc1_small; recurse_small (an override that lengthens the last block taken)
   * - 58
     - A decode group closes three lines (a full line, a line closed by a jump after it and the next block's one-jump line). The line build keeps two closed lines of a group, so the third is dropped, and a later redirect to it misses the 6 cycles of a micro-op cache hit.
     - M
     - The line assembly closes up to three lines a cycle, one more than a group of two blocks starts, into an install queue of six entries that writes every line within 9 cycles of its close. The I-cache path holds its queue write while the lines that the groups in flight can close might not find an entry.
     - uopc/uopc_three_lines_large, uopc/uopc_three_lines_small; uopc/uopc_build_flood_large, uopc/uopc_build_flood_small (groups that close two lines a cycle, where the I-cache path waits); proof uopc-build (the third closed line); uc_three_lines_large, page_ends_2004_large, page_ends_uc1_2013_large
   * - 59
     - Two lines of one micro-op cache set have the same 8-bit tag fold. The array takes every build of the second as a line it already holds, so it is never installed while the first stays, and a redirect to it misses the 6 cycles of a micro-op cache hit.
     - M
     - The copy check compares the full tag, read a cycle ahead from a second copy of the tag RAMs that synthesis merges with the first as a second read port, with the installs since the read forwarded. A valid way whose copy fails parity takes the new line, unless another way holds its tag, so no two valid ways of a set hold one tag.
     - uopc/uopc_fold_pair_large, uopc/uopc_fold_pair_small; proof uopc (no two valid ways of a set hold one tag); uc_tag_fold_large, page_ends_2031_large, page_ends_uc1_2037_large
   * - 60
     - A redirect goes to a block that holds only the first parcel of an instruction split across a page end, and the BPU overrides the next block with a different block while its packet is in the I-cache's F2 stage. F2 holds the packet a cycle so that it leaves with the new block, and the instruction reaches the delivery port 11 cycles after the redirect on an I-cache hit, against 10.
     - M
     - The packet leaves in the override's cycle with the new block when the lookup passed every line and half of both lengths, and only a new length that needs a line or half that missed or failed parity reads again. The new geometry enters the lookup check beside the old one, so the tag compare gains no level on its way to the packet's valid, and the new block reaches the packet through one select on its way to the aligner's input register.
     - icache/override_page_end, icache/override_page_end_small (the next block overridden in its first F2 cycle follows the first parcel's block at once); icache/override, icache/override_small; icache/random_large_ovr, icache/random_small_ovr (packets that leave in their override's cycle checked against the new block); uc_switch_large, page_split_lui_large, page_split_lui_small, page_split_lui_ic_large, page_split_lui_ic_small
   * - 61
     - A wrong path fills every return-stack slot with calls in flight, and its redirect's target block pushes at once and takes the slot of the oldest call in flight, which is the top of an older branch's checkpoint. Restoring that checkpoint found the slot under another call number, so the top predicted nothing and the return took the BTB's target, which can be the return address of another call site.
     - C
     - A restore, by a restart or an override, whose top call is in flight and lost takes the top entry carried in the checkpoint and writes it back into the slot under the call's own number at the end of the restore cycle. The written-back slot links to the call number one below at the depth below, and its copy of the address below is marked unknown, as is every copy that a push took from an entry that was not valid. A lost call under the restored top sets ``top_lost``, and P2 and P3 form the block as if the entry held no return, so the return is delivered not taken.
     - ras/ras_lost_top_large, ras/ras_lost_top_small (restart and override restores of a top whose slot a target block's push took, and a lost frame under the restored top); bpu/bpu_ras_large, bpu/bpu_ras_small (a return under a lost top overridden to fall through); proof ras (ap_restore_top, ap_slot_exact, cover cp_restore_lost); ras_chain_restore_large, ras_chain_restore_small
   * - 62
     - The backend names a fused compare and branch or AUIPC and JALR by its first instruction and gives the pair's length. Training took a mispredict of the pair as a transfer of one instruction's length at the first instruction, so the learned block ended between the two instructions. The I-cache path cut the pair, predecode fell through past the slot, and the micro-op line keyed at the pair's start held the compare alone, so a redirect to the compare missed the prediction check and took 9 cycles from the I-cache path.
     - M
     - A fused transfer is predicted at its second instruction, where predecode finds it. Training moves such a mispredict 4 bytes on, with the second instruction's length and, for a JALR, the indirect kind, before the training input register, and the history replay of a backend restart takes the same position. The micro-op path's check takes a slot only at the transfer's own position, so a pair across the block end is always a miss.
     - bpu/bpu_fused_large, bpu/bpu_fused_small (every fused form, with and without the predecode summary); the expected predictions of every uopc unit test; uc_fuse_branch_large, uc_fuse_branch_small, uc_slt_branch_large
   * - 63
     - An upset BTB entry predicts a block taken at a slot of kind CFI_NONE. Predecode on the I-cache path refuses such a slot and redirects to the fall-through, but the micro-op path's prediction check compared the micro-op's kind with the slot's, so every non-transfer matched, and U3 delivered the instruction with ``pred_taken`` set and the entry's target as ``pred_npc``.
     - C
     - A slot of kind CFI_NONE matches no micro-op, so the line misses and the I-cache path's predecode makes the redirect, and U3 counts such a slot as a flaw. An assertion at U3's write port checks that ``pred_taken`` rides only on a transfer.
     - correlate_override_predecode_small (BTB flips among overrides); assertion a_pred_on_transfer and the front-end check of ``pred_taken`` on a non-transfer in every test
   * - 64
     - A lookup hits a line that ends short of its block, as a line ends before an instruction that crosses the page. The lookup passed offset 0 on to the next block, whose first instruction starts 2 bytes in, so the I-cache path looked that block up at its start and its line never hit.
     - M
     - A learned distance that ends short of the block is not forwarded, and the next block's offset comes from the table of first-instruction offsets, as after a distance that reaches past a fall-through block (56).
     - No directed test. The page-end programs (page_ends_*) run such lines.
