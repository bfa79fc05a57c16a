Wetterhorn-IFU microarchitecture
================================

The front end is decoupled. The branch prediction unit (BPU) runs ahead of
fetch and writes fetch blocks into the fetch target queue (FTQ). Fetch drains
the FTQ in program order through the ITLB, the instruction cache, the aligner
and the decoder, and writes the micro-op queue, whose read side is the
delivery port. The FTQ also sends run-ahead line requests to the I-cache fill
buffers. Recovery control owns every flush and every restart.

::

   redirect, commit --> wh_recovery --> flush, restart to every unit
   wh_bpu (uBTB, BTB, TAGE, ITTAGE) --> wh_ftq --+--> wh_itlb + wh_icache --> wh_aligner --> wh_decoder --> wh_uop_queue --> delivery
                                            +--> run-ahead --> wh_icache MSHRs --> AXI read

The micro-op cache, the return stacks, the call-graph prefetcher and the
register block are later work (see the README's known issues).

Units
-----

============== ============================================================ =========================================
Unit           Job                                                          Storage
============== ============================================================ =========================================
wh_bpu         uBTB, main BTB, TAGE, ITTAGE, histories, stages P1 to P3     BTB and predictors in RAM, uBTB in flops
wh_ftq         fetch blocks, four pointers, checkpoints, training dispatch  blocks in flops, metadata in RAM
wh_itlb        fully associative TLB, demand and prefetch ports, walker     flops
wh_icache      tags, data, probe tags, MSHRs, AXI manager, parity           RAMs, valid bits in flops
wh_aligner     predecode, boundaries, split instructions, early redirect    flops
wh_decoder     decode lanes, fusion                                         none
wh_uop_queue   in-order output queue                                        flops
wh_recovery    redirect arbitration, FENCE.I, SFENCE.VMA, watchdog          flops
wh_ifu         top level                                                    none
============== ============================================================ =========================================

RAMs go through ``wh_ram_1rw`` (one port) and ``wh_ram_1r1w`` (one read and one
write port). Both read with one cycle of latency and write whole words.
Arrays over 4,096 bits map to the ASAP7 fakeram macros in synthesis, and
smaller ones to flops. RAM contents are never reset and never read before
they are written or swept. The reset synchronizer is ``wh_reset_sync`` and the
clock gate ``wh_clock_gate``.

Configuration
-------------

``wh_cfg_t`` in ``wh_pkg`` holds every size. Two values ship.

=========================== ========================= =========================
Parameter                   Large                     Small
=========================== ========================= =========================
fetch window                32 B                      16 B
decode width                6                         3
delivery width              8                         4
I-cache                     64 KB, 8-way, 128 sets    32 KB, 4-way, 128 sets
fill MSHRs (prefetch cap)   16 (8)                    8 (4)
main BTB                    2,048 sets x 4 ways       512 sets x 4 ways
uBTB                        64                        64
bimodal table               8,192                     4,096
TAGE tagged tables          6 x 1,024 per slot        4 x 512 per slot
ITTAGE tables               4 x 256                   4 x 128
FTQ                         48                        24
ITLB                        48                        32
micro-op queue              32                        16
VA, PA                      48, 48 bits               48, 48 bits
AXI                         256-bit data, 4-bit ID    256-bit data, 4-bit ID
=========================== ========================= =========================

Fetch blocks
------------

A fetch block is a byte range from any 2-byte aligned start. It ends just
after the first predicted-taken transfer, and otherwise after one window or at
the 4 KB page end, whichever comes first. A block never crosses a page, so it
needs one translation, but it may cross one 64-byte line, so a loop placed
anywhere in a line still fits one block. A predicted-taken transfer whose first
parcel is the window's last parcel extends the block by 2 bytes, so every
transfer can be predicted in the block that holds its first parcel.

Every instruction belongs to the block that holds its first parcel. When a
block ends on the first parcel of a 32-bit instruction, the aligner keeps the
parcel and completes the instruction with the first parcel of the next block,
which is sequential by construction. A block may therefore hold no
instruction start, and the retire-through commit port lets such a block
retire.

Delivery keeps a restart point: the FTQ block and byte offset of the next
instruction owed to the micro-op queue. Watchdog restarts resume exactly
there, and the aligner drops the bytes before it.

Pipeline
--------

========= =====================================================================
Stage     Work
========= =====================================================================
P1        uBTB lookup of the block start and the next start in one cycle; block
          written to the FTQ; BTB and predictor indices sent to their RAMs
P2        BTB tag match; an override where it disagrees with the uBTB;
          predictor tags compared
P3        TAGE and ITTAGE selection; an override where the block changes;
          metadata and checkpoint written to the FTQ once
F0        FTQ fetch pointer (bypassed from P1 when the FTQ is empty); ITLB CAM
          lookup; tag and data RAM addresses
F1        tag and data RAMs of every way read; PA registered
F2        tag compare, way select, parity check; a miss holds the block here
F3        predecode of the window into a parcel buffer
F4        compaction of up to DECODE_W instructions from one or two blocks;
          early-redirect compare
F5, F6    decode lanes; fusion and compaction
then      micro-op queue write, visible at the delivery port a cycle later
========= =====================================================================

A backend redirect arrives in cycle 0. P1 runs at the target in cycle 1 with
F0 bypassed from it, so the first micro-op reaches the delivery port in cycle
9 on an I-cache hit.

Direction and indirect predictors
---------------------------------

The direction predictor is a TAGE predictor: a bimodal base table and
``tage_tables`` tagged tables indexed with geometric lengths of global
history. The indirect target predictor is an ITTAGE predictor with
``ittage_tables`` tagged tables that also hash the path history. Both are
looked up for every block, by block start, and predict per slot in the BTB's
keying, where slot 0 holds a conditional and slot 1 any transfer. Returns keep the
return stack's prediction and never use ITTAGE.

Tables
~~~~~~

Every table is a one-port RAM behind ``wh_ram_1rw``. Each tagged direction
table has one RAM per slot.

=============== ============================ ============================ =====================================================
Table           Large                        Small                        Row
=============== ============================ ============================ =====================================================
bimodal         8,192 rows in 2 banks        4,096 rows in 2 banks        two 2-bit counters, one per slot
TAGE tagged     6 x 1,024 rows, per slot     4 x 512 rows, per slot       valid, 9-bit tag, 3-bit counter, u bit, 2-bit epoch
ITTAGE          4 x 256 rows                 4 x 128 rows                 valid, 9-bit tag, target[47:1], 2-bit confidence,
                                                                          u bit, 2-bit epoch
=============== ============================ ============================ =====================================================

=============== =============================== ===============================
History length  Large                           Small
=============== =============================== ===============================
TAGE T1 to Tn   16, 28, 48, 84, 147, 256        16, 40, 102, 256
ITTAGE I1 to I4 16, 28, 48, 84                  16, 28, 48, 84
=============== =============================== ===============================

After reset a sweep writes every row in ``bim_entries / 2`` cycles, with both
bimodal counters at 1 (weakly not taken) and the tagged rows invalid. The
tables are neither read nor trained before the sweep ends, and P3 keeps the
BTB's prediction until then.

Histories and hashes
~~~~~~~~~~~~~~~~~~~~

The global history gets one bit per predicted conditional branch (1 when
taken), in program order. We write h[i] for the bit i places back, so h[0] is
the newest. The path history is 16 bits, and every taken transfer at address
a turns it into ``{path[13:0], path[15:14]} ^ a[4:1]``.

Each tagged table keeps three folded histories in flops: an index fold as
wide as the table index (10 and 9 bits for TAGE, 8 and 7 for ITTAGE), tag
fold A of 9 bits and tag fold B of 8 bits. A fold of history length L and
width W is the XOR over i < L of h[i] shifted left by i mod W. It is updated
bit by bit, by rotating left by one, XORing the new bit into bit 0 and the bit
that leaves the window (h[L-1] before the shift) into bit L mod W. Up to five
bits enter in one cycle.

With p = start[47:1], n the index width of the table and F the table's folds:

============ =========================================================================
Hash         Value
============ =========================================================================
bimodal      i = p[B-1:0] ^ p[2B-1:B] with B = 13 (large) or 12 (small), bank i[0] and
             row i[B-1:1]
TAGE index   p[n-1:0] ^ p[2n-1:n] ^ F.index
ITTAGE index p[n-1:0] ^ p[2n-1:n] ^ F.index ^ P, where P folds path bit i into bit i mod n
tag          p[n+8:n] ^ F.tagA ^ (F.tagB << 1), for both predictors
============ =========================================================================

Lookup
~~~~~~

P1 forms every index from the block start and the fold registers, so the
history update and the hash never share a cycle with the RAM address. P2
compares the tags, and P3 selects. The first block after a restart reads the
bimodal table only, because its folds are being restored in that cycle.

For each slot, the provider is the longest table whose row is valid and
matches the tag, and the alternate is the next longest match, or the bimodal
counter when there is none. A row is useful when its u bit is set and its
epoch equals the current epoch. A provider whose counter is 3 or 4 and whose
row is not useful counts as newly allocated.

* Without a provider, the direction is the bimodal counter's upper bit.
* With a provider, it is the provider counter's upper bit, except that a newly
  allocated provider gives way to the alternate while the 4-bit use-alternate
  counter is 8 or more.
* With ``tage_en`` low, the bimodal counter alone decides. Both enables are
  registered, so a change takes effect one cycle later.

The ITTAGE provider is the longest matching table, and its target is the
prediction. Without a match, or with ``ittage_en`` low, the BTB's stored target
stands. A return (CFI_RET or CFI_CORET) predicts the return stack's top when
the block's ``ras_ckpt.top_valid`` is set, at P1, P2 and P3 alike, each with
the checkpoint carried with that block.

P3 forms the block again from the entry that P2 used, with the directions of
its conditional slots and the slot 1 target replaced as above. When the
result differs from the block that P2 left in the FTQ, P3 overrides it
through ``ftq_ovr_*`` in the third cycle, exactly like the P2 override, and
the P2 block is dropped. Blocks that reach P3 in the cycle after a restart
never override.

Training
~~~~~~~~

The metadata of a block holds a snapshot of its lookup: the indices and tags,
the provider's row, the alternate and final directions, the useful bits of
every table, the bimodal counters and the ITTAGE provider's row. Training
computes new rows from the snapshot and the outcome, and writes only rows
that change. A slot has an outcome when it holds a conditional that executed
in the block. The indirect outcome is the target of a taken CFI_IND or
CFI_ICALL in slot 1.

* Each bimodal counter with an outcome moves one step toward it (0 to 3).
* With TAGE enabled and read, the provider's counter moves one step toward
  the outcome (0 to 7). When the provider and alternate directions differ, u
  is set to whether the provider was right and the epoch to the current one.
* The use-alternate counter (reset 0) counts up when a newly allocated
  provider and the alternate disagree and the alternate was right, and down
  when they disagree and the provider was right (0 to 15). Slot 0 goes first.
* When the final direction was wrong, the shortest table longer than the
  provider whose row is not useful gets a valid row with the tag, counter 4
  (taken) or 3 (not taken), u clear and the current epoch. When no such row
  exists, nothing is allocated.
* With ITTAGE enabled and read, a correct provider target counts its
  confidence up to 3, sets u and refreshes the epoch. A wrong target with
  confidence 0 is replaced by the new one, otherwise confidence counts down.
* Without a provider, or with a wrong provider target, the shortest ITTAGE
  table longer than the provider whose row is not useful gets the tag and
  target with confidence 0 and u clear.

The 2-bit epoch advances after every 2,048 training records, which ages
every u bit at once. A row written four epochs ago looks useful again, and
we accept that rare case. The direction bit written to the uBTB and the BTB
is the upper bit of the updated bimodal counter when the bimodal table was
read, and the outcome otherwise. P2 therefore agrees with P3 on a steady loop,
and the loop runs at one block per cycle without overrides.

Writes wait in a queue of two records and drain in cycles when P1 does not
read the tables. A full queue makes P1 skip one cycle. The cycle after a
restart never skips, so a record that finds the queue full then is dropped.
Lookups do not see queued writes.

Checkpoints and restarts
~~~~~~~~~~~~~~~~~~~~~~~~

The checkpoint of a block holds the history pointer, the path, all ten folds
(index, tag A and tag B, each zero-extended to 10, 9 and 8 bits), the five
history bits that leave each table's window at the block's pointer, the
conditional slots it was predicted to hold and its ``wh_ras_ckpt_t``. A
restart at block k restores k's checkpoint and reapplies k's conditionals
before the redirect offset and the redirecting branch's outcome. The folds
take the same bits as the history buffer. An override restores the state
carried with the overridden block and applies its new effect. Restarts and
overrides take the leaving bits from the carried copy, so that no fold
update waits for a history buffer read at a pointer that arrives late.

Return stack and call prediction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================= ========================================================================
Port                    Meaning
======================= ========================================================================
``ras_act``             effect of the block written by P1 (``ras_op_of`` of its taken transfer,
                        RAS_NONE when it falls through), return address start + len
``ras_full``            a P1 block that pushes (RAS_PUSH) waits, with ``ras_full_stall`` high
``ras_ovr_*``           in every override cycle, the checkpoint carried with the block and its
                        new effect
``ras_ckpt_rd``         with ``ckpt_rd_valid``, the return-stack checkpoint stored with block k
``call_pred``           at P3, once per unkilled block whose final prediction is a taken
                        CFI_CALL or CFI_ICALL, with its pointer, call address, target and
                        return address
======================= ========================================================================

BTB allocation
~~~~~~~~~~~~~~

A lookup that finds two matching ways takes the lower one and records the
other, and that block's training clears it. Training without a lookup hit (a
miss, a block predicted during the BTB sweep, or a hit forwarded from a write
still waiting for its way) reads the set in an idle port cycle before it
writes. It then writes the way that holds the block, else the lowest free
way, else the way chosen at lookup. A set never holds a block twice. BTB
writes wait in a queue of eight, which a lookup of a waiting block reads
first, and training takes a record only when the queue has a row for it.

Unit interfaces
---------------

Flush and restart
~~~~~~~~~~~~~~~~~

Recovery drives one flush broadcast (``wh_flush_t``) and one restart
(``wh_restart_t``). Both are combinational in the cycle their cause arrives,
and every unit applies them at the clock edge that ends that cycle. A flush
with ``all`` set drops every in-flight block and empties the micro-op queue.
Otherwise it drops every item whose FTQ pointer is not older than ``ptr``, and
the micro-op queue is left alone.

=============== =========== ========================================================
Source          Priority    Flush, restart
=============== =========== ========================================================
reset           1           everything; boot restart at ``boot_pc``
backend         2           ``all``; restart at the target from block k's checkpoint
watchdog        3           ``ptr``, ``off`` = restart point; no restart
predecode       4           ``ptr = k+1``; restart at the corrected target
BPU override    5           ``ptr = k+1``; k is updated in flight
=============== =========== ========================================================

A lower-priority source in the same cycle is dropped, because its block is
flushed by the higher one. On a watchdog flush the FTQ moves its fetch pointer
back to the restart block and keeps every entry. The aligner then drops the
bytes before the restart offset, which may lie past the end of that block.

The restart names block k, whose checkpoint the FTQ reads in the same cycle
and returns to the BPU one cycle later. It also describes the redirecting
instruction (offset, length, actual direction and kind), so that the BPU can
reapply the history of block k up to that instruction.

FTQ
~~~

The FTQ index, with a wrap bit for age compares, is each block's checkpoint
ID and travels with every micro-op. The four pointers (BPU write, prefetch,
fetch, commit) keep ``commit <= fetch <= BPU`` with the prefetch pointer
between fetch and BPU.

* A mispredict at (k, off) cuts block k after the branch and keeps the
  resolved outcome for training. Younger blocks are dropped, and the three
  forward pointers restart at k+1.
* A commit-time redirect at (k, off) drops k when the offset is zero. With a
  nonzero offset, k is cut there and retires through the redirect. The
  pointers restart at the first dropped block.
* A predecode redirect cuts k like a mispredict. The fetch pointer restarts at
  k+1, because k is already fetched.
* An override of k rewrites it and rolls the BPU pointer back to k+1. If fetch
  has read k, the copy of k in the I-cache stages takes the new block in
  place, fetch goes on at k+1, and recovery flushes only younger blocks. The
  override comes one or two cycles after k was written, so k is then in F0 to
  F2 at the latest, and the RAM read of F1 covers any block with k's start.
  Refetching k instead would cost two cycles after every redirect whose
  target block the uBTB does not know.
* Retired blocks are dispatched for training at one per cycle and then freed.

Fetch addresses and predictions sit in flops. Training metadata and
checkpoints sit in RAM, split into two one-port banks by index parity with a
one-entry write buffer, because every block is written once and read once for
training, and a redirect's read must win.

ITLB
~~~~

The demand port looks up the CAM in F0 and returns a registered result in F1:
a translation, a fault, or a miss. A miss starts a walk when none is
outstanding, and the I-cache looks up again when the walk ends. The prefetch
port has the same timing, never walks, and its misses and faults drop the
prefetch. A walk that ends in a fault leaves a one-entry record, which answers
the replayed lookup of the waiting block. The next backend redirect clears it,
so faults are never cached past the trap they cause.

I-cache
~~~~~~~

The cache is virtually indexed by VA[12:6] and physically tagged. The index
has one bit above the page offset, so a synonym can hold two copies. That is
harmless for a read-only cache, since FENCE.I clears everything.

One access serves a whole block, including one that crosses a line. F1
always reads the 64 bytes from the start's 32-byte half on, so an override
that changes a block's length needs no second read. The tag
array is banked by set parity so the block's two sets are read together, and
each way's data is held as lower and upper 32-byte banks with their own index.
The banks are one-read, one-write RAMs, so fill writes and lookups go ahead in
the same cycle. A lookup of a row being written sees the old word, and the
block then waits on the fill, whose wake-up replays it.

Each MSHR reserves its set and way when it allocates. Victim choice skips every
reserved way, stale ones included, and a miss waits when every way of its set
is reserved. Beats are written straight into the reserved way. The victim's
valid bit is cleared with the first beat, and the tag is written and made
valid after the last beat if neither beat had an error. FENCE.I clears every
valid bit and marks busy MSHRs stale. A stale MSHR still collects its beats, so
its ID and way stay busy, but it installs nothing and wakes nothing.

The MSHR whose fill wakes the block waiting at F2 stays busy, with its way
reserved, until that block leaves F2, so that no other fill can take the way
and clear the line before the replayed lookup reads it. A miss that finds no
free MSHR or way in the cycle a fill ends looks up again at once rather than
waiting for a later fill, which might never come. The fill-path models in
``model/`` check these rules and the ones above, and the I-cache unit tests
replay each of their counterexamples.

Run-ahead requests pass a recent-request filter, the ITLB prefetch port, the
probe tags and the MSHR match before they allocate. A backend redirect drops
the requests in that pipeline, because their fills would go out with the
privilege of the new path.

Aligner
~~~~~~~

F3 predecodes the packet: instruction lengths, boundaries from the first owed
parcel, and the kind and direct target of every control transfer. F4 fills up
to DECODE_W lanes, drawing from the next block when the first runs short, and
compares the predecode result with the block's prediction. It redirects early
when a block predicted to fall through holds a direct jump or call (JAL, C.J;
RV64C has no C.JAL, whose encoding is C.ADDIW), when a predicted direct target
differs from the encoded one, and when a predicted-taken slot does not sit on
a transfer of the predicted kind.

Decoder and micro-op queue
~~~~~~~~~~~~~~~~~~~~~~~~~~

F5 expands compressed instructions and decodes each lane. F6 fuses adjacent
lanes and compacts the group. The micro-op queue takes a group when it has
room for a full one and delivers up to DELIVER_W micro-ops a cycle.

Recovery and watchdog
~~~~~~~~~~~~~~~~~~~~~

FENCE.I clears the I-cache valid bits, marks busy MSHRs stale and empties the
run-ahead filter. SFENCE.VMA drops the matching ITLB entries and discards an
in-flight walk's response. Both then redirect like any backend redirect.

The watchdog counts cycles in which nothing is delivered while something is
owed (the fetch pointer is behind the BPU pointer, or the aligner holds a
parcel), the micro-op queue has room, and nothing legitimate is pending: no
fetch waiting on a fill, an MSHR or a walk. An FTQ-full or RAS-full stall
counts as legitimate only while every FTQ block has been fetched. Otherwise a
delivery hang would fill the FTQ and stop the count for good. At the limit it
logs, flushes and restarts at the restart point.

Errors
------

============================== ============================================ ========
Event                          Action                                       Logged
============================== ============================================ ========
I-cache tag parity             that way invalidated, access is a miss       yes
I-cache data parity            line invalidated, block fetched again        yes
demand fill bus error          access fault on the instruction that needed  yes
                               the line
run-ahead or prefetch bus      nothing else                                 yes
error
ITLB or walker fault           page fault or access fault micro-op          no
watchdog                       flush and restart                            yes
predictor RAM upset            a misprediction, corrected by predecode or   no
                               the backend
============================== ============================================ ========

Rules for the units still to come
---------------------------------

The micro-op cache, the return stacks and the call-graph prefetcher are later
work. The reviews of the plan settled rules
that they must follow, and we keep them here so that the units are built to
them.

Micro-op cache
~~~~~~~~~~~~~~

* A line stores, beside its micro-ops, the instruction boundaries, the kind of
  every control transfer and its direct target. Before the queue write the
  hit is compared with the block's prediction. A predicted-taken slot that
  does not sit on a transfer of its kind, or a direct target that differs, is
  treated as a miss at the restart point, so the I-cache path and predecode
  correct it. Without this, a BTB entry trained by another process (or an
  upset) makes the micro-op cache deliver an ordinary instruction as a taken
  jump, and the wrong path commits, because the backend resolves only
  control transfers.
* A hit line is cut at the current block's end. A line is keyed by the
  address of its first instruction, not by its block, so a later and shorter
  block with that start may end inside the line. If the end falls inside a
  fused micro-op, the lookup is a miss, because delivering the pair would run
  its second instruction twice and cutting it would lose the first.
* A line never holds a page-crossing instruction, lookups use the restart
  point, and the first block after a backend redirect goes to both paths.

Return stack
~~~~~~~~~~~~

* Every link between speculative RAS slots and every checkpoint carries the
  allocation number and absolute depth of the call it names. When a link names
  a call that has committed since, the pop reads the shadow stack at that
  depth instead of the slot, because committed slots are freed and a wrong path
  may reuse them while an older checkpoint still links to them.
* After a restore, the redirecting instruction's own RAS effect is applied from
  its actual kind, and every commit-time redirect sets the speculative side's
  committed depth to the committed depth.
