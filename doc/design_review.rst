Design review
=============

The plan was reviewed before any RTL by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
only faults they could show. A second reading of the plan added the cases
marked R2. Each row gives the failing case, its severity, the fix now in the
design (or why there is none) and the test or run that covers it. A row whose
test does not exist yet says so.

Severity: C critical (wrong instructions, deadlock or a missed requirement),
M major (a budget or a recovery fails), m minor.

.. list-table::
   :header-rows: 1
   :widths: 4 34 3 30 29

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 1
     - The uBTB predicts block k as falling through and fetch reads k from the
       P1 bypass. The BTB or the direction predictor then finds a taken branch
       in k and rewrites it, but only younger blocks are squashed, so the stale
       copy of k is delivered past the branch.
     - C
     - An override of a block that fetch has read updates or squashes every
       copy of it in the fetch stages.
     - not yet
   * - 2
     - A 2-byte block whose only parcel completes the previous block's
       instruction is named by no micro-op. A commit port that counts blocks
       retires the wrong ones and the FTQ fills and deadlocks.
     - C
     - Retire-through commit port. A taken transfer that starts in the
       window's last parcel extends its block by 2 bytes.
     - not yet
   * - 3
     - A micro-op cache line ends with an instruction that runs into the next
       block, whose lookup then misses, and the I-cache path decodes the second
       parcel as an instruction.
     - C
     - A restart point (block and byte offset of the next instruction owed);
       lookups and every restart use it.
     - not yet
   * - 4
     - A page-crossing instruction cached in a micro-op line survives an
       SFENCE.VMA that unmaps its second page.
     - C
     - A micro-op line never holds a page-crossing instruction.
     - micro-op cache not built yet
   * - 5
     - Two misses to one set pick the same victim, or a stale fill writes a way
       refilled since FENCE.I, so a valid tag sits over another line's bytes.
     - C
     - Set and way reserved per MSHR at allocation; victim choice skips
       reserved ways, stale ones included; stale fills install nothing.
     - not yet
   * - 6
     - Loop bodies placed past offset 32 of a line split into two blocks, giving
       4.0 micro-ops per cycle.
     - C
     - A block may cross one line. Tags banked by set parity, data in
       independently indexed 32-byte halves.
     - not yet
   * - 7
     - The FTQ checkpoint RAM is one-port, and every block needs a write and a
       training read, so the FTQ settles at half a block per cycle.
     - C
     - Metadata collected in flops and written once, into two one-port banks
       by index parity with a one-entry write buffer.
     - not yet
   * - 8
     - A return with no BTB entry mispredicts; the restore drops its pop, and
       every later return is predicted one frame high.
     - M
     - After a restore, the redirecting instruction's own RAS effect is applied
       from its actual kind.
     - return stack not built yet
   * - 9
     - After a redirect in I-cache mode, a target that hits the micro-op cache
       waits for the hit count and misses the 6-cycle figure.
     - M
     - The first block after a backend redirect goes to both paths.
     - micro-op cache not built yet
   * - 10
     - Stages held the ITLB CAM and tag compare together, and boundary finding
       with compaction, over the 2.5 ns stage; a block of eight 32-bit
       instructions decoded as 6 + 2.
     - M
     - ITLB CAM in F0 with the PA registered; predecode alone in F3; a new F4
       compacts from two blocks.
     - not yet
   * - 11
     - Two call-graph entries per call site leave half the call sites resident.
     - M
     - One entry per call site holds both footprints.
     - call-graph prefetcher not built yet
   * - 12
     - The watchdog fired on a healthy design stalled by a full FTQ or a stale
       MSHR, and its restart replayed a held split instruction.
     - M
     - It counts only while something is owed and nothing legitimate is
       pending, and restarts at the restart point.
     - not yet
   * - 13
     - A miss stream under the prefetch cap gets one line per L2 latency.
     - M
     - FTQ run-ahead is demand class and may use every MSHR.
     - not yet
   * - 14
     - C.JAL is RV32-only; in RV64 its encoding is C.ADDIW, which predecode
       would treat as a call.
     - m
     - Removed from the predecode list.
     - not yet
   * - 15
     - Unwinding needs a refill read and a commit check of the one-port shadow
       stack per return.
     - m
     - Several entries per word with the top word in flops.
     - return stack not built yet
   * - R2-1
     - A BTB entry trained by another process predicts a taken jump on an
       ordinary instruction. The micro-op cache path skips predecode, so the
       wrong instructions after it are delivered and never corrected.
     - C
     - Micro-op cache lines will store instruction boundaries, transfer kinds
       and direct targets, and compare them with the block's prediction before
       the queue write; a disagreement is a miss at the restart point.
     - micro-op cache not built yet
   * - R2-2
     - A cached fused pair straddles the end of a later, shorter block with
       the same start, so an instruction runs twice or is lost.
     - C
     - A hit line will be cut at the block's end, and an end inside a fused
       micro-op is a miss.
     - micro-op cache not built yet
   * - R2-3
     - A delivery hang fills the FTQ; the FTQ-full stall then stops the
       watchdog for good.
     - M
     - An FTQ-full or RAS-full stall pauses the count only while every block
       has been fetched.
     - not yet
   * - R2-4
     - RAS slots are freed when their calls commit while older checkpoints still
       link to them; a wrong path then overwrites them.
     - C
     - Links and checkpoints will carry an allocation number and absolute
       depth; a link to a committed call reads the shadow stack.
     - return stack not built yet
   * - R2-5
     - Fill writes take priority over lookups, so sixteen fills in flight push
       the redirect latency to 41 cycles and halve the streaming rate.
     - M
     - Tag and data banks are one-read, one-write RAMs; fills and lookups go
       ahead in the same cycle.
     - not yet
   * - R2-6
     - A BTB override of the redirect target's block refetches it and misses
       both latency figures.
     - M
     - to be decided
     - not yet
