Wetterhorn-IFU microarchitecture
================================

The front end is decoupled. The branch prediction unit (BPU) runs ahead of
fetch and writes fetch blocks into the fetch target queue (FTQ). Two paths
drain the FTQ in program order. The I-cache path goes through the ITLB, the
instruction cache, the aligner and the decoder. The micro-op cache path reads
decoded lines that the I-cache path built earlier. Both write the micro-op
queue, whose read side is the delivery port. The FTQ also sends run-ahead line
requests to the I-cache fill buffers, and the call-graph prefetcher requests
the lines of predicted callees and their return sites. Recovery control owns
every flush and every restart.

::

   redirect, commit --> wh_recovery --> flush, restart to every unit
   wh_bpu (uBTB, BTB, TAGE, ITTAGE) --> wh_ftq --+--> wh_uop_cache ------------------------------------------+
                                                 +--> wh_itlb + wh_icache --> wh_aligner --> wh_decoder ---+--> wh_uop_queue --> delivery
                                            +--> run-ahead --> wh_icache MSHRs --> AXI read
   wh_bpu call at P3, wh_ftq retired blocks --> wh_cgp --> wh_icache MSHRs

Units
-----

============== ============================================================ =========================================
Unit           Job                                                          Storage
============== ============================================================ =========================================
wh_bpu         uBTB, main BTB, TAGE, ITTAGE, histories, stages P1 to P3     BTB and predictors in RAM, uBTB in flops
wh_ftq         fetch blocks, four pointers, checkpoints, training dispatch  blocks in flops, metadata in RAM
wh_itlb        fully associative TLB, demand and prefetch ports, walker     flops
wh_icache      tags, data, probe tags, MSHRs, AXI manager, parity           RAMs, valid bits in flops
wh_cgp         table of calling functions, learning, call-graph walker,     table in RAM, queues in flops
               footprint queue, throttle
wh_aligner     predecode, boundaries, split instructions, early redirect    flops
wh_decoder     decode lanes, fusion                                         none
wh_uop_cache   decoded lines, lookup pipeline, line build, path switching   RAMs, valid bits in flops
wh_uop_queue   in-order output queue, one write port for both paths         flops
wh_recovery    redirect arbitration, FENCE.I, SFENCE.VMA, watchdog          flops
wh_ras         speculative return stack, shadow call stack                  slots in flops, shadow in RAM
wh_regs        APB4 settings, error log, event counters, err_irq            flops
wh_ifu         top level                                                    none
============== ============================================================ =========================================

RAMs go through ``wh_ram_1rw`` (one port) and ``wh_ram_1r1w`` (one read and one
write port). Both read with one cycle of latency and write whole words. Read
data is valid only in the cycle after the read, as with the platform macros,
so a unit that needs the word longer keeps it in a register of its own.
Arrays over 4,096 bits map to the ASAP7 fakeram macros in synthesis, and
smaller ones to flops. Both wrappers place their macros through one module,
``wh_ram_tiles``, which picks the macro shape and splits the address into
rows and the word into columns. RAM contents are never reset and never read before
they are written or swept. The reset synchronizer is ``wh_reset_sync``. The
design has no clock gate, and a register that holds its value uses an enable.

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
call-graph table            2,048 (512 x 4 ways)      512 (128 x 4 ways)
main BTB                    2,048 sets x 4 ways       512 sets x 4 ways
uBTB                        64                        64
micro-op cache              64 sets x 8 ways          32 sets x 4 ways
                            (4,096 micro-ops)         (1,024 micro-ops)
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

A fused compare and branch or AUIPC and JALR is predicted at its second
instruction, where predecode finds the transfer, so a block predicted taken
there ends after the pair and holds both instructions. The backend
names a fused micro-op by its first instruction and gives the pair's length.
That instruction is 32 bits long in both idioms, so training moves such a
mispredict 4 bytes on, with the second instruction's length and, for a JALR,
the indirect kind that predecode reports. The history replay of the restart
takes the same position, so the path history matches a predicted block.

Every instruction belongs to the block that holds its first parcel. When a
block ends on the first parcel of a 32-bit instruction, the aligner keeps the
parcel and completes the instruction with the first parcel of the next block,
which is sequential by construction. This holds too when an early redirect
has cut such a block and a rewind fetches it again, because the FTQ keeps the
second parcel in a tail block of its own. A block may therefore hold no
instruction start, and the retire-through commit port lets such a block
retire.

Delivery keeps a restart point: the FTQ block and byte offset of the next
instruction owed to the micro-op queue. Watchdog restarts resume exactly
there, and the aligner drops the bytes before it. The point is named by the
block of the last instruction written and that instruction's end. It therefore
lies at the end of its block when the next block starts with a new
instruction, and 2 bytes past the end when the last instruction was split
across it. Every user of the restart point accepts both forms, so no unit has
to know the next block's pointer.

Pipeline
--------

========= =====================================================================
Stage     Work
========= =====================================================================
P1        uBTB lookup of the block start and the next start in one cycle; block
          offered to the FTQ; BTB and predictor indices sent to their RAMs;
          write-queue search, page and window limits and the carries of the
          block start registered for P2
P2        BTB tag match beside a block formed from every way and from the
          forwarded write; an override where it disagrees with the uBTB in
          more than a not-taken slot-0 conditional; predictor tags compared
          and providers found; the P3 block formed for each pair of slot
          directions
P3        TAGE directions and ITTAGE target applied; an override where the
          block changes; metadata and checkpoint written to the FTQ once
F0        FTQ fetch pointer (bypassed from P1 when the FTQ is empty); ITLB CAM
          lookup; tag and data RAM addresses
F1        tag and data RAMs of every way read; PA registered
F2        tag compare, way select, parity check; a miss holds the block here
F3        predecode of the window into a parcel buffer
F4        compaction of up to DECODE_W instructions from one or two blocks;
          early-redirect compare
F5, F6    decode lanes; fusion and compaction
then      micro-op queue write, visible at the delivery port a cycle later
U0        FTQ fetch pointer (bypassed from P1, as F0 is); lookup address at the
          restart point; ITLB CAM lookup in micro-op mode; tag RAMs read
U1        tag compare against the registered PA, tag parity; hit way's data
          RAM read
U2        data parity, cut at the block end, prediction check, next offset
U3        micro-op queue write, visible at the delivery port a cycle later
========= =====================================================================

A backend redirect arrives in cycle 0. P1 runs at the target in cycle 1 with
F0 and U0 bypassed from it, so the first micro-op reaches the delivery port in
cycle 5 on a micro-op cache hit and in cycle 9 on an I-cache hit. When P3
overrides the target's block or the block's prediction disagrees with its
line, the micro-op cache path needs one more cycle (cycle 6), as described
under Path switching.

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

Every table is a group of one-port RAM banks in ``wh_bpu_table_bank``, which
also holds the group's sweep and steers training writes into cycles without
a read. After reset each group sweeps its own rows, the bimodal banks in
``bim_entries / 2`` cycles with both counters at 1 (weakly not taken), and
the tagged tables of TAGE and ITTAGE with every row invalid. The
tables are neither read nor trained before the sweep ends, and P3 keeps the
BTB's prediction until then.

Histories and hashes
~~~~~~~~~~~~~~~~~~~~

The global history gets one bit per predicted conditional branch (1 when
taken), in program order. A not-taken conditional that only the main BTB
holds, in a block that the uBTB predicted without it, gets no bit. P2 does not
override for it, because no field that fetch reads changes, and an override
would drop the next block's write. That block may hold the second parcel of
the branch itself, when the target's block ends at a page end on its first
parcel, and a cycle lost there misses the redirect limit. The block's
checkpoint then keeps the conditionals of the block as written, so that a
restart replays the history that was built. We write h[i] for the bit i places back, so h[0] is
the newest. The path history is 16 bits, and every taken transfer at address
a turns it into ``{path[13:0], 2'b00} ^ a[4:1]``. A transfer has left the
path eight taken transfers later, so a program that repeats also repeats its
ITTAGE indices. A rotating path would keep every transfer since reset, and
a dispatch jump would then see a new index on most passes through its loop.

On a restart the path of block k's checkpoint is replayed with the
redirecting instruction when it is a taken transfer. A backend restart
carries no instruction address, so the BPU takes a[4:1] from the block start
in the checkpoint plus the restart offset, for predecode restarts too.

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
ITTAGE index p[n-1:0] ^ p[2n-1:n] ^ F.index ^ P, where table t folds path bit i into bit
             (i + t * floor(i / n)) mod n
tag          p[n+8:n] ^ F.tagA ^ (F.tagB << 1), for both predictors
============ =========================================================================

Lookup
~~~~~~

P1 forms every index from the block start and the fold registers, so the
history update and the hash never share a cycle with the RAM address. P2
compares the tags and finds the providers, and P3 applies the enables and the
use-alternate counter. The first block after a restart reads the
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
the checkpoint carried with that block. When ``ras_ckpt.top_lost`` is set
instead, the top's call lost its slot and the return is not predicted. P2 and
P3 form the block as if the entry held no return in slot 1, so the block falls
through past it and the return is delivered with ``pred_taken`` low. P1 keeps
the uBTB's block, which P2 or P3 then overrides.

P3 forms the block again from the entry that P2 used, with the directions of
its conditional slots and the slot 1 target replaced as above. When the
result differs from the block that P2 left in the FTQ, P3 overrides it
through ``ftq_ovr_*`` in the third cycle, exactly like the P2 override, and
the P2 block is dropped. Blocks that reach P3 in the cycle after a restart
never override.

A restart outranks an override of the same cycle. The block that such an
override names is always one that the restart drops, because a restart
names a block that fetch has already read. ``ftq_ovr_valid`` is therefore
raised without regard to the restart, which arrives late in the cycle, and
every reader (recovery, the FTQ, the I-cache and the micro-op cache) lets
the restart's flush win. The micro-op cache then leaves out the
next-position training of the overridden block in U2, as it does in any
override cycle. The BPU's own state and ``ras_ovr_valid`` take the override
only without a restart.

The directions come late in the P3 cycle, so the block of each of the four
pairs of slot directions is formed at P2, with the carried top as a return's
target, compared there with the block that goes on to P3, and registered. P3
puts in the ITTAGE target where slot 1 takes one and compares that target
alone, and the directions then pick one pair's block and override. Only that
choice lies between the direction predictor and ``ftq_ovr_ptr``.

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
* Without a provider, or with a wrong provider target, an ITTAGE table
  longer than the provider whose row is not useful gets the tag and target
  with confidence 0 and u clear. It is the shortest such table, except that
  every second allocation takes the next one where there is one. A pass bit
  (reset 0) toggles on each allocation.

Each ITTAGE table folds the path in its own way, so two paths that share a
row in one table seldom share it in the others. Two dispatch contexts that
still meet in the shortest free row would replace each other on every pass,
because neither turns useful before the other comes back. The alternating
allocation moves one of them to a longer table.

The 2-bit epoch advances after every 2,048 training records, which ages
every u bit at once. A row written four epochs ago looks useful again, and
we accept that rare case. The direction bit written to the uBTB and the BTB
is the upper bit of the updated bimodal counter when the bimodal table was
read, and the outcome otherwise. P2 therefore agrees with P3 on a steady loop,
and the loop runs at one block per cycle without overrides.

The uBTB write is registered. The index, tag and entry wait one cycle and
are then written together with the valid bit, so a lookup reads either the
old entry or a miss and never a mix. The training search in the waiting cycle
does see the pending write, whose tag hits at its index with its entry. The
tag it replaces is still found there, and the write that follows overwrites
the pending one, which costs only a later miss. Until the write lands, its
index also counts as valid and used for the victim choice, so the uBTB never
holds a tag twice.

Each uBTB entry also keeps the shape of its block: length, taken bit, kind
and offset of the taken transfer, the slot 0 conditional, and whether a
return in slot 1 is taken. The tag is the whole block start, so the shape
depends on the entry alone, and it is formed from the waiting write before
it lands. P1 sends the FTQ the shape of the hit entry, or the window on a
miss, and forms only the target and the next start itself. The write port
to the FTQ then leaves the start register through the tag compare and one
select.

A return that redirects (a mispredict restart of kind CFI_RET or CFI_CORET)
is also written into the uBTB without waiting for its block to train. The
restart gives its offset, length and target, and the checkpoint read of the
next cycle gives the block start. The write then takes the training search
and write port in the first cycle without a training record, and training
accepts no record while it waits. It keeps slot 0 of an existing entry when
that branch lies before the return, and it is skipped when the entry already
holds the return or when the target needs a region row.

Writes wait in a queue of two records and drain in cycles when P1 does not
read the tables. A full queue makes P1 skip one cycle. The two cycles after
a restart never skip, so that the target's block and the next one are
predicted back to back, and a record that finds the queue full then is
dropped.
Lookups do not see queued writes.

Checkpoints and restarts
~~~~~~~~~~~~~~~~~~~~~~~~

The checkpoint of a block holds the history pointer, the path, all ten folds
(index, tag A and tag B, each zero-extended to 10, 9 and 8 bits), the five
history bits that leave each table's window at the block's pointer, the
conditional slots it was predicted to hold and its ``wh_ras_ckpt_t``, whose
``start`` field the BPU sets to the block start. A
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
``ras_ovr_*``           in every override cycle, the checkpoint carried with the block and its
                        new effect
``ras_ckpt_rd``         with ``ckpt_rd_valid``, the return-stack checkpoint stored with block k
``call_pred``           from a register in the cycle after P3, once per block that P3 did
                        not kill and whose final prediction is a taken CFI_CALL or
                        CFI_ICALL, with its pointer, call address, target, return
                        address and ``caller``, the frame on top of the return stack
                        before the call's push (``ras_top_frame`` of the block's
                        checkpoint), with that frame's return address, call
                        target and the frame below, read in P2 (``caller_*``)
======================= ========================================================================

The return stack also has a read port for the call-graph prefetcher's
walker. Its rules are given under Return stack, Walker read port.

======================== ====== ========================== ===================================================
Port                     Dir    Type                       Meaning
======================== ====== ========================== ===================================================
``walk_rd_valid``        in     logic                      a frame read, at most one a cycle
``walk_rd_frame``        in     ``wh_ras_frame_t``         the frame to read (valid, alloc, depth)
``walk_rsp_valid``       out    logic                      the answer, exactly one cycle after the request
``walk_rsp``             out    ``wh_ras_frame_rsp_t``     found, return address, call target, frame below
``walk_restore_valid``   out    logic                      a checkpoint is restored in this cycle
``walk_restore_alloc``   out    [RAS_FRAME_ALLOC_W-1:0]    next allocation number of the restored checkpoint
``call_rd_valid``        in     logic                      a caller-frame read of the P2 block
``call_rd_frame``        in     ``wh_ras_frame_t``         the frame on top of the P2 block's checkpoint
``call_rsp``             out    ``wh_ras_frame_rsp_t``     the answer, the next cycle, by the walker port's rules
======================== ====== ========================== ===================================================

BTB allocation
~~~~~~~~~~~~~~

Training without a lookup hit (a miss, a block predicted during the BTB
sweep, or a hit forwarded from a write still waiting for its way) reads the
set in an idle port cycle before it writes. It then writes the way that holds
the block, else the lowest free way, else the way chosen at lookup. BTB
writes wait in a queue of eight, which a lookup of a waiting block reads
first, and training takes a record only when the queue has a row for it.

Training never puts a block in a set twice, but the BTB has no parity, and an
upset in a tag can make two ways match one block. The lookup then predicts
from the lowest matching way alone, never mixing fields of two ways, and
records the higher ones. They are cleared in the next cycle the port is free
of lookups and queued writes. One set waits for this repair at a time, and a
duplicate found meanwhile is recorded again at its next lookup. A queued
write that lands in a recorded way first takes it out of the repair, and the
block's training also clears the second way its lookup saw. Should the lowest
way hold another block's entry, the result is a misprediction that predecode
or the backend corrects.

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
micro-op path   4           ``ptr = k+1``; restart at the encoded target
BPU override    5           ``ptr = k+1``; k is updated in flight
=============== =========== ========================================================

A lower-priority source in the same cycle is dropped, because its block is
flushed by the higher one. When predecode and the micro-op path both raise an
early redirect in one cycle, the one for the older block is taken, and the
micro-op path's on a tie. Recovery tells the micro-op cache when it took its
redirect (``uc_redirect_taken``). On a watchdog flush the FTQ moves its fetch pointer
back to the restart block and keeps every entry. The aligner then drops the
bytes before the restart offset, which may lie past the end of that block.

The micro-op queue applies the flush to its own write. Both writers offer
their micro-ops before the flush, so neither the decoder's ready nor the
queue's write report to recovery and the micro-op cache (``uq_wr_fire``,
``uq_wr_last_ptr``, ``uq_wr_last_end``) depends on it. The I-cache path yields
the port to a micro-op cache entry even when a flush drops that entry, and
writes in the next cycle. Recovery and the micro-op cache give their own flush
priority over the report:

* A reset, backend or refetch flush sets the restart point.
* A watchdog flush keeps it, because every micro-op offered with it lies at or
  past the point and is dropped.
* An early redirect or an override never drops a micro-op offered in its
  cycle, so the report is exact for them.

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
* An early redirect from predecode or the micro-op path cuts k like a
  mispredict, after the redirecting transfer, which may end 2 bytes past the
  predicted end. The fetch pointer restarts at k+1, because k is already
  fetched, or at k+2 after a tail block (below).
* A block that a mispredict or predecode redirect cut is fetched again only
  by a refetch or watchdog rewind to a restart point inside it, and then as
  cut, ending at the redirecting transfer with its resolved direction and
  target. The uncut copy could end inside that instruction or run past it.
* A cut never passes the block's room, which is the page end or the window
  plus 2 bytes from its start. When the redirecting instruction is split
  across that end, the stored length stops at the room and training still
  gets the instruction's real end. An early redirect then also writes a tail
  block at k+1, which starts at the end of the room, is 2 bytes long and
  falls through, and the forward pointers restart at k+2. The tail's start
  is added and written in the cycle after the redirect, from registers, when
  no pointer names the entry. A refetch or
  watchdog rewind through k fetches k as falling through, so the aligner
  completes the instruction from the tail, as in the first fetch, and a
  transfer redirects again from there. No instruction starts in the tail,
  and no restart point names it. It retires through the commit of a younger
  block and leaves the queue without a training record, so it never changes
  the predictor entry of a real block with the same start.
* A backend restart writes no tail. Its flush empties the micro-op queue
  and moves the restart point to the target's block, so no rewind passes
  through k again, and the target's block stays at k+1.
* The tail always replaces an entry that is in the queue. The early
  redirect of an instruction split across a page end comes from predecode,
  which completed the instruction with the parcel of k+1, and a micro-op
  line never holds such an instruction.
* An override of k rewrites it and rolls the BPU pointer back to k+1. The
  BPU offers its P1 block before it knows of the override, and the FTQ drops
  a write that comes in the override cycle. P1 predicts that block again
  from the override's next start a cycle later. If fetch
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
training, and a redirect's read must win. A block's write goes through the
buffer when it meets the training read in one bank and the buffer is free or
draining. With the queue full the two pointers lie an even distance apart and
meet in one bank in every cycle, so training would otherwise run at half rate
while retired blocks hold their entries.

ITLB
~~~~

The demand port looks up the CAM in F0 and returns a registered result in F1:
a translation, a fault, or a miss. A miss starts a walk when none is
outstanding, and the I-cache looks up again when the walk ends. The prefetch
port has the same timing, never walks, and its misses and faults drop the
prefetch. A walk that ends in a fault leaves a one-entry record, which answers
the replayed lookup of the waiting block. The next backend redirect clears it,
so faults are never cached past the trap they cause.

An install drops, in the same cycle, every entry whose page overlaps the new
one in an address space where both apply (either page is global, or the
ASIDs are equal). Software can map one page as global in one address space
and private in another, or change a page's size without SFENCE.VMA, and the
CAM would otherwise match two entries and OR their translations. The compare
is one more pass over the CAM with the walked VPN, level and ASID, the same
shape as the SFENCE.VMA match.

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
valid bit is cleared when its MSHR reserves the way, so that neither a lookup
nor a prefetch probe finds a line that is about to be overwritten, and a
prefetch of that line goes on into another way. A line is therefore never
valid in two ways. The tag is written and made valid after the last beat if
neither beat had an error. FENCE.I clears every
valid bit and marks busy MSHRs stale. A stale MSHR still collects its beats, so
its ID and way stay busy, but it installs nothing and wakes nothing.

The MSHR whose fill wakes the block waiting at F2 stays busy, with its way
reserved, until that block leaves F2, so that no other fill can take the way
and clear the line before the replayed lookup reads it. A miss that finds no
free MSHR or way in the cycle a fill ends looks up again at once rather than
waiting for a later fill, which might never come. The fill-path models in
``model/`` check these rules and the ones above, and the I-cache unit tests
replay each of their counterexamples.

Run-ahead and call-graph requests pass, in order, a recent-request filter,
the ITLB prefetch port, the probe tags and the MSHR match before they
allocate. A call-graph request (``wh_cgp_req_t``) names up to two aligned
128-byte pairs of one 4 KB page, each with a mask of its lines
(``wh_line_pair_req_t``). When both pairs hold lines they differ in VA[7],
and the prefetcher may take them from two footprints. The four lines are
checked in one cycle. The page is translated once, each pair has its own
filter lookup, and the probe tags are banked by VA[7:6], the low two bits of
the set, so every line reads its own bank at its own row. A leaf call of the
acceptance program needs about four lines while the BPU passes it in five or
six blocks, so one check a cycle shared with run-ahead would only keep pace
with the BPU. Fills are still allocated at most one a cycle, because most
checked lines are dropped as present or already requested.

The path has these stages:

* Each port has a one-entry holding slot, and a request is looked up in the
  recent-request filter as it enters its slot. The filter holds the last 8
  pairs taken, each with its line mask, and a line it knows is dropped.
  Run-ahead requests are a single line, so they pass the filter before they
  take their turn. The pairs taken in a cycle also clear their lines from
  the other slot and from the requests entering, so a line that both ports
  ask for is checked once.
* P0 takes one slot a cycle, by the turn rule below, sends the page to the
  ITLB prefetch port and reads the probe bank of every line. The probe tags
  are four banks of flops by VA[7:6], under the size at which arrays become
  macros. Each bank is a whole copy of the lookup tag bank of its set parity
  (64 x 37 bits a way in the large build), read at the row and VA[7], and
  written alike, so synthesis keeps one set of flops with three read ports.
* P1 compares every line with the translation and the probe tags. A way
  counts only if it was valid at the read and still is, so a victim reserved
  since the read is absent. An install into the set since the read drops the
  line rather than risk a second copy. Lines that pass enter an 8-entry
  in-order queue, up to four a cycle.
* The queue head is matched against the MSHRs and allocates when an MSHR and
  a way are free and no demand miss waits. A match or an install into its set
  since the probe drops the head, and so does a flush in an earlier cycle.

A request is taken only when the queue has room for its lines and every
line still in P1, so P1 never stalls. A call-graph request also leaves one
place of the queue free, which keeps room for run-ahead. Every dropped line
is counted, up to ten in one cycle. PF_DROPPED takes at most seven a cycle
(``pf_dropped`` 3 bits), so the rest is carried into the following cycles.

A call-graph line that the probe finds present is dropped, and it marks its
way most recently used in the set's tree PLRU (probe refresh). Without that,
a line found present when the walker asked for it could be evicted before
fetch reached it. The update takes a cycle in which demand does not touch
the replacement state. Each bank keeps up to 4 waiting updates, oldest
first, and an update still waiting 4 cycles after its probe is dropped. A miss or a fault in the ITLB drops the request silently. A backend
redirect or FENCE.I drops the requests in that pipeline, because their fills
would go out with the privilege of the new path. Both slots and P1 are
emptied, and every line in the queue or entering it is marked dead and
dropped when it reaches the head. The queue head may still allocate in the
flush cycle itself, and the ports still take requests in that cycle, which
are dropped uncounted. We keep the flush out of the ready signals, the probe
enables, the ITLB prefetch request and the queue enables, because it
arrives late in the cycle. Every other drop is counted, so a cycle with drops
in two stages adds two to PF_DROPPED.

Run-ahead requests are the demand class and may use every MSHR. Call-graph
requests are the prefetch class and hold at most ``pf_cap`` MSHRs. A demand
miss waiting for an MSHR goes before both. When run-ahead and the call-graph
port both have a request that can be taken, they take turns: a turn bit
passes to the other port each time one of them is taken while the other
waited. A call-graph request that the cap holds back does not take its turn,
and run-ahead goes on.

Only MSHRs count against the cap. Most checked lines are dropped as present,
so lines in P1 or in the queue would hold back the walker for fills that
never start. The rule is:

* P0 takes a call-graph request while the class holds fewer than ``pf_cap``
  MSHRs, whatever waits in P1 and the queue.
* A call-graph line at the queue head whose class holds ``pf_cap`` MSHRs
  waits there and is not dropped. When other lines wait behind it, it moves
  to the back of the queue, so run-ahead never waits for the class.
* With ``pf_cap`` at zero the class is off, and a call-graph line at the
  head is dropped.

A line taken past the cap therefore waits in the queue until a fill of its
class ends.

A demand miss to a line that a prefetch-class MSHR holds merges into it, and
the MSHR becomes a demand fill and leaves the prefetch class. A run-ahead
request for a line that an MSHR holds is dropped at the MSHR match, whatever
the MSHR's class, so a call-graph fill that run-ahead also wanted keeps its
class and is counted at the first demand hit. No two MSHRs ever hold one
line, whatever their class (an assertion and the MSHR proof check this).

Each line carries two bits beside its valid bit. The prefetched bit is set by
any fill that no demand waited on, and the call-graph bit only by such a fill
of the prefetch class. A demand hit clears both, even when a flush takes the
block in the cycle of its lookup. The call-graph bit drives the ``cgp_ev``
events the throttle counts:

* issued, when a prefetch-class fill is sent on AR,
* used, on the first demand hit on a call-graph line, and when a demand miss
  merges into a prefetch-class MSHR whose address was sent on AR, because
  the prefetch was then earlier than the demand,
* unused, when a call-graph line loses its valid bit as a victim (at the
  reservation) or to a parity error before any demand hit.

A merge into a prefetch-class MSHR before its address was sent counts neither
as issued nor as used.

The used event is one bit a cycle, so two uses in one cycle (both lines of a
block, or a hit and a merge) count once, and so do two losses. FENCE.I
clears the call-graph bits without counting them, since the throttle needs a
sample, not every line.

The I-cache reports every line that loses its valid bit to the micro-op
cache on ``uc_inval``, with its set (VA[12:6]). Port 0 carries the victim
cleared when its MSHR reserves the way, from flops a cycle after the
reservation, and port 1 a parity invalidation. The victim's old bytes stay in
the way until the first beat, which comes later than that, so the late report
still reaches the micro-op cache before any byte of the line changes. When both
lines of a crossing block are invalidated in one cycle, line B is reported a
cycle later. FENCE.I is not reported, because the micro-op cache takes it
directly.

Every tag and every 32-byte data half carries a parity bit. A valid way whose
tag fails parity never hits. It is invalidated and logged as a tag parity
error with the address of the line looked up. A parity error in a data half
the block uses invalidates the hitting way, is logged, and replays the block,
which then misses and fetches the line again.

Parity sees only an odd number of flipped bits. An even number can leave a
tag with good parity that equals another way's tag, and a lookup then finds
its line in two ways. Fills never install a line twice, so we take such a
lookup as an upset and trust neither copy. Nothing from it is delivered or
counts as a hit, every matching way is invalidated, a tag parity error is
logged, and the block misses. The refill brings back one copy. Assertions
check that a lookup with two matching ways never completes as a hit or leaves
in a packet, and that none of those ways is valid in the next cycle. A flip
that turns a tag into that of a line held nowhere else gives a wrong hit,
which parity cannot detect.

An override of the block in F2 never delays its packet on a hit. F2 checks
the lookup against the halves and lines of both the old and the new length,
and when all of them hit the packet leaves in the override's cycle with the
new block. A new length that needs a line or half that missed or failed
parity makes the block read again and go through miss handling. The rule
matters after a redirect to an instruction split across a page end. The
target's block holds only the first parcel, and the next block, which the
BPU often overrides at P2 and P3 while it is in F1 and F2, brings the
second, so a held packet would cost the redirect a cycle.

The top level of the I-cache only connects its parts. ``wh_icache_front``
holds F0, F1, the holding slot and the choice of each lookup, and
``wh_icache_f2`` the compare, miss handling, hold for replay and packet.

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

A restart point can lie 2 bytes past the end of its block, after an
instruction split across that end. The aligner then drops the whole block and
the first parcel of the next one, but only when the block falls through,
because only then is the next block sequential. The dropped parcel is the
second half of an instruction that was delivered with the block before. A
predicted-taken slot on it is stale, so predecode judges it even though
nothing is emitted there. It redirects early with a fall-through at that
parcel, which cuts the block after it and fetches again from the first owed
instruction. A block cut inside a transfer at its room is fetched as falling
through, and the block after it is its tail, so the rule covers it too.

Decoder and micro-op queue
~~~~~~~~~~~~~~~~~~~~~~~~~~

F5 expands compressed instructions and decodes each lane. F6 fuses adjacent
lanes and compacts the group. The micro-op queue takes a group when it has
room for a full one and delivers up to DELIVER_W micro-ops a cycle.

The direct target of a branch or jump is formed in F5 without waiting for the
decode. Each lane picks the offset field by format from the raw bits (B, J,
CB or CJ, told apart by the compressed flag and one opcode bit) and adds it
to PC bits 20:0. The upper PC bits are incremented when that sum carries out
and the offset is positive, and decremented when it does not carry and the
offset is negative. The decode then only chooses whether the target is kept.
The AUIPC sum used by AUIPC-JALR fusion is split the same way at bit 32, and
F6 adds the JALR's I immediate to its low 12 bits only. We do this because a
plain 48-bit adder after the decode missed the period on the path from the
aligner's output register to F5 in the full design.

The step of the upper bits is written as a flip of the trailing ones (up) or
zeros (down) rather than with an adder, because synthesis otherwise merges
the selected increment and decrement back into one long carry chain.

Micro-op cache
~~~~~~~~~~~~~~

The micro-op cache holds up to 8 micro-ops of consecutive instructions of one
block per line. A line is keyed by the physical address of its first
instruction and indexed by VA[11:6] (large) or VA[10:6] (small), which lie in
the page offset. It stores, for every micro-op, its byte offset in the line,
its length and kind, the decoded fields, and the distance from the transfer to
its direct target, so that one line serves every virtual alias of its code.
Tags and lines sit in one-read, one-write RAMs per way, each with parity
(one bit per tag, one per micro-op slot and one for the count). Valid bits are
flops and are reset.

Both paths write the queue through one port in restart-point order. The
restart point is the block and byte offset after the last micro-op written,
as recovery tracks it. We keep these rules:

* Lookups use the restart point, never the block start. A block that starts
  inside the previous block's last instruction is looked up 2 bytes in. A
  block after a taken one is always looked up from its start.
* A hit is cut at the current block's end. An end that falls inside a fused
  micro-op is a miss, because delivering the pair would run its second
  instruction twice and cutting it would lose the first. This includes an
  end inside the pair's first instruction, whose second instruction then
  belongs to the next block, even when the pair would redirect early. The
  I-cache path then delivers the two instructions unfused, each with its own
  block.
* The offset of the next block is computed at every hit from the kept
  micro-ops (end of the last kept instruction minus the block's end), never
  from a flag fixed when the line was built, because one line serves blocks
  with different ends.
* Before the queue write, a predicted-taken slot must sit on a transfer of the
  predicted kind. Otherwise the lookup is a miss at the restart point. The
  micro-op path skips predecode, and the backend resolves only control
  transfers, so without this check a BTB entry trained by another process
  would deliver an ordinary instruction as a taken jump and the wrong path
  would commit.
* A hit line holds its transfers' kinds and direct targets, so the micro-op
  path redirects early as predecode does. When a hit block predicted to fall
  through holds a direct jump or call (JAL, C.J), or a predicted-taken direct
  transfer has another target than the line's, the path writes the
  micro-ops up to and including that transfer and raises an early redirect
  to the encoded target. See Micro-op path early redirect below.
* A block that needs more than one line looks them up one after another at
  the next instruction address. In micro-op mode the block leaves the fetch
  port at its first lookup and is held in U1 for the next one.
* A line never holds an instruction that crosses a page. Its second half was
  translated separately, and an SFENCE.VMA would not reach it.

For every block it delivers, the micro-op path sends the FTQ the predecode
summary that the aligner would have sent: the first two transfers with their
offsets, kinds, lengths and direct targets, and the conditional-branch mask.
It is built from the kept micro-ops and summed over both lines of a long
block. Without it a block from the micro-op cache trains as if it held no
transfer, so its BTB entry wears out and a loop branch mispredicts on every
pass. When both paths send a summary in the same cycle, the micro-op path's
is kept.

A refetch inside a block hands the rest of it to the other path, and each
path then sends a summary of its own part only. The FTQ merges a summary with
the stored one when its block is among the last four blocks that received a
summary. The I-cache path often runs several blocks ahead of the restart
point, so by the time a refetch or watchdog restart lands inside a block, its
summary may have left those four. Two cycles after such a rewind, the FTQ
reads the block's stored summary back into the four, which is before either
path can send the rest of the block. The read uses the training port, and
training waits that cycle. The merged summary holds the first two transfers of
both in address order and the branches of both. If the later summary replaced
the earlier one, training would drop the block's first transfers from its BTB
entry, so their history bits would leave the global history and the branches
that correlate with them would be mispredicted.

U0 cannot wait for U2 to learn where the next lookup starts, so it predicts
it. A 256-entry table, tagged with VA[14:9], gives the distance from a lookup
address to the next lookup, learned at every hit. A second table, filled from
the I-cache path, tells whether a block's first instruction starts 2 bytes in.
U3 writes an entry only when it continues the restart point. A wrong guess
costs a refetch at the restart point, which stays in micro-op mode.

The block after a predicted-taken block starts at its target, so its lookup
starts at offset 0 whatever the table holds. A hit of a fall-through block
ends at most 2 bytes past the block, so a learned distance that reaches
further was learned for a longer block at the same address and is not used.
The offset then comes from the second table. Passing such a distance on
would skip the next block's lookup, and a block without a lookup has no
translation record and is never built. A distance that ends short of the
block, as a line ends before an instruction that crosses the page, says
nothing of the next block either, and the second table gives its offset too.
Otherwise the I-cache path would look that block up at offset 0 although its
first instruction starts 2 bytes in, and its line would never hit.

U0 starts a lookup every cycle in both builds. The small build writes four
micro-ops a cycle, so a line that keeps more takes two cycles in U3, and the
lookup behind it would reach U2 in the first of them and be lost. U0 therefore
starts nothing in a cycle in which U1 holds a lookup that is expected to need
two writes. The expectation comes from two records:

* per way, whether its last hit kept more than four micro-ops, and the offset
  in the line at which that lookup started, written a cycle after U2;
* per set, the offset of its last install and whether that line holds more
  than four micro-ops, for the first hit of a new line.

U1 compares the offset of its lookup with both. A wrong guess either leaves
one cycle idle or costs the lookup behind a refetch at the restart point,
which stays in micro-op mode.

Lines are built from the micro-ops that the I-cache path writes into the queue.
The physical page of each block comes from the translation seen at its lookup
by a block that the I-cache path takes, kept for 16 blocks. The probe after a
redirect is such a lookup, so a target that is only ever reached by redirects
is built too. The record is written in a flush cycle as in any other,
because the lookup gives none for a block that the flush drops. An override
flushes from the block after the one it replaces, and that block is often a
redirect's target, looked up in the same cycle. The first-instruction record
of a kept block is kept in a flush cycle for the same reason. A lookup that
meets an ITLB miss records no translation, so the block is not built in that
pass, and a later pass with a translation builds it. A line starts at the first micro-op of a block or right after a full
line, so it begins where a lookup will ask for it. It ends at the block end,
when full, after any transfer other than a conditional branch, and before a
page-crossing instruction. No path from the
line's start runs past a jump, call, return or indirect jump, so the tail of a
block predicted through one would only take a way. A block with a fault
micro-op is not built from that micro-op on.

A flush of any kind, the backend's included, keeps the micro-ops of blocks
older than the first block it drops, in both build stages and in the line
being built. They were written to the queue and are the code at their
addresses. The line then closes at the end it really has: with the first
micro-op of another block, when the micro-op path writes the queue, or two
cycles after a backend flush, a refetch or a watchdog restart, once the
micro-ops still in flight have been assembled. Without this, a block whose
first visit ended in a mispredicted branch or a predecode redirect was never
built, and the next redirect to its start missed the 6-cycle figure. FENCE.I
and clearing UC_EN drop everything in flight, because the code may have
changed.

A lookup whose tag read meets an install into its set leaves out only the
way being written. That way's tag RAM returns the old tag while its data RAM
returns the new line in U1, so it cannot hit. The other ways of the set hit as
usual, which matters for a target whose set is being filled by the lines of
the blocks around it.

A block that the micro-op path wrote in part counts as seen by the build, so
the I-cache path's micro-ops after a handover inside it start no line. Such a
line would be keyed where no lookup asks, and in the control-flow program it
evicted a redirect target's line. The mark is staged like the build's other
markers, and a rewind into the block past its start keeps it.

Every line that closes is installed, unless a drop or a flush removes it or
a valid way of its set already holds its tag. A decode group holds micro-ops
of at most two blocks, so it starts at most two lines and closes at most
three: the line left open before it and the two it starts. The closed lines
wait in a queue of six entries, which installs one line per cycle from its
first entry. New lines go behind the waiting ones, never straight into the
first entry, and every line is written at most 9 cycles after the queue write
that closed it. A lookup 8 cycles after a later block reached the delivery
port therefore finds the line, as the interface requires.

The I-cache path holds its queue write while the lines still to close might
not find an entry. We count the open line, one line for each block of the two
groups in the build (none for a block whose first lookup hit, since its line
is not built) and two for the new group, against the entries that the queue
frees before the new group closes its lines, two cycles after its write.
The queue installs one line a cycle, so a run of groups that each close two
lines (two short blocks that both miss, for example) holds the I-cache path
about every other cycle. The entries a closed line takes depend
only on which entries were in use, so neither the I-cache line drops nor the
flush of the cycle steer the line data. They mark the line instead, which
still takes its entry and does not install.

The copy check compares the full tag, so no lookup can match two ways. Each
way's tag RAM has a second copy, written alike, which synthesis keeps as a
second read port on the same flops. The copy is read for the line in the
queue's second entry, a cycle before that line is checked, so the compare
starts from registers. The lines written since the read are forwarded into
the check. A valid way whose copy fails parity may hold the line under a tag
that the copy no longer shows, so the new line takes that way, ahead of the
victim choice below, unless another way holds its tag.

A new line takes the first invalid way, else the first way not marked as
used, else a rotating one. A tag hit and an install mark their way, and a
mark that would fill the set clears the set's other marks. Lines keyed at many
block starts in one 64-byte region share a set, and a round-robin victim
evicted a target reached only by redirects while lines built once on a path
not taken again stayed.

Micro-op path early redirect
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A hit line holds the kinds and direct targets of its transfers, so the
micro-op path finds what predecode would find. U2 checks every kept micro-op
of a hit against the block's prediction and registers the result. The hit
redirects early on the first of these:

* a direct jump or call (JAL, C.J, or a fused AUIPC and JALR) ahead of the
  predicted end, or anywhere in a block predicted to fall through;
* the predicted direct transfer, when its encoded target or its end differs
  from the prediction.

The line is cut after that transfer, which is written with its encoded
target as ``pred_npc``, and the queue write that finishes the block raises
the redirect (``wh_pd_redirect_t``). It is raised in the queue-write stage,
after the line's parity check, so a line that fails parity redirects
nothing. A predicted-taken slot on a micro-op that is not a transfer of its
kind stays a miss at the restart point.

The redirect restores what a predecode redirect restores: the BPU and its
histories from block k's checkpoint, and the return stack, with a call's push
from its actual kind. Block k's metadata and checkpoint are written into the
FTQ at P1 + 3, the earliest cycle in which its queue write can come, and the
FTQ serves a checkpoint read from that write, then from its write buffer,
then from its RAM. A redirect for a block still in the P stages or the write
buffer therefore restores the right row. The compare uses block k as it
stood after U1. If P3 overrides k in its U2 cycle, a probe is cut and checked
again in U3 before it writes, and any other lookup is dropped and refetched.
U3 never comes before P1 + 3, so no override of k can arrive after its write.

The redirect cuts k after the transfer and resets the next block's lookup
offset to 0, in place of the offset computed at the hit, because the next
block now starts at the encoded target. The restart point stays at k's cut
end, which is offset 0 of k+1. After a backend redirect both paths hold the
first block, and only the path that delivers it may redirect for it. When
the micro-op path delivers it, the handover drops the I-cache path's copy of
k. When it is taken, the micro-op cache also drops the other copies of k in
U0 to U2, such as the next line of a long block.

A fused transfer is on the predicted slot only when the slot lies at its
second instruction, as predecode sees it (see Fetch blocks). A fused AUIPC
and JALR matches both the kind the decoder gives it (call or jump) and the
indirect kind that predecode reports. The micro-op path's predecode summary
and its restart give such a pair the indirect kind.

A predicted-taken slot of kind CFI_NONE, which only an upset BTB entry
gives, matches no micro-op. The line that holds it misses, and predecode on
the I-cache path redirects to the fall-through, so a non-transfer is never
delivered predicted taken.

Path switching
^^^^^^^^^^^^^^

=========== ============================= =====================================
Mode        Blocks go to                  Leaves when
=========== ============================= =====================================
I-cache     I-cache path; lookups count   UC_ENTER consecutive hits (0 acts as
            hits                          1), or the second block taken after
                                          a page-end miss: micro-op mode
probe       both paths                    the first block's lookup is written
                                          (a refetch into micro-op mode) or
                                          misses (I-cache)
micro-op    micro-op cache                a miss at the restart point, a parity
                                          error, a failed prediction check, an
                                          ITLB miss or fault, UC_EN cleared
=========== ============================= =====================================

A miss in micro-op mode at the last parcel of a page (offset 0xFFE) is taken
as the page-crossing exclusion, not as cold code. The I-cache path takes the
block of that lookup and the next block, which holds the instruction's second
half, and micro-op mode returns with the block after, without UC_ENTER hits.
Otherwise every pass through such code waits for the hit count, and by then
the I-cache path has taken the blocks that the hits were for. If the miss was
cold code after all, the first lookup in micro-op mode misses and leaves
again, so the rule costs at most one refetch. When the restart point lies at
the end of the block before the lookup, the refetch starts with that block,
which owes nothing, and the I-cache path takes it as well. Otherwise it would
hold the first parcel of the crossing instruction when micro-op mode returns,
and fetch would wait for the watchdog on every pass.

Every backend redirect enters the probe mode, so the first block after it is
delivered from the micro-op cache in cycle 5 when it hits. The refetch that
follows at the restart point drops the I-cache path's copies of the blocks
after the probe, so no copy older than a later refetch point can reach the
aligner.
Leaving micro-op mode is a refetch at the restart point: recovery broadcasts a
flush with source FL_REFETCH and the restart point, which the FTQ and the
aligner handle as they handle the watchdog's. The I-cache path then walks and
faults as before.

Entering micro-op mode needs neither a refetch nor a drain. The micro-op path
looks up nothing while the I-cache path still owes blocks it took, and U3
writes only at the restart point, so delivery stays in program order. A group
from the decoder that lies before the restart point is a copy that the micro-op
path has already written and is dropped. In micro-op mode, once the I-cache
path owes nothing, whatever it still holds is dropped. A group that starts
before the restart point and ends after it is held at the decoder, and a
refetch at the restart point drops it in the next cycle.

An override of a block in U0 or U1 rewrites it in place, as in the I-cache
stages. This includes a block held for its next line. An override that ends
the held block at or before the offset of that line leaves nothing to look
up, so the hold ends and fetch goes on at the next block.

The probe gets a second check in U3 when P3 overrides its block in U2, or
when its line is good but the prediction check fails. The P3 override of the
redirect's first block lands in U2, and a block whose BTB entry does not yet
know a direct jump or call, or still predicts a transfer on an instruction
that was rewritten, fails the check. Either way the redirect would go to the
I-cache path at 9 or 10 cycles. U3 takes the probe with the block as it is
now and spends one cycle on the cut and the check, from the stored micro-ops
and their absolute targets:

* If the whole cut passes, it is written as a hit, and the first micro-op
  is at the port in cycle 6.
* Otherwise the micro-ops before the first one that breaks a rule are
  written (a direct jump or call off the predicted slot, a transfer that does
  not match the prediction, a fused pair across the end). The handover then
  refetches into I-cache mode at the restart point, so the I-cache path takes
  the rest of the block and its predecode corrects the prediction.
* If that first micro-op is the block's first, nothing is written and the
  probe misses as before.

An override of any other block in U2 drops the entry and refetches at the
restart point, because the lookup of the block after it started from the
old end.

The I-cache path owes the blocks it took until the restart point passes the
end of the last one, or for at most 63 cycles without a queue write. When it
stops inside that block with nothing at the decoder for 4 cycles, it holds the
first part of an instruction that runs into a block it will never take in
micro-op mode. The wait ends there and the micro-op path refetches at the
restart point. A restart point 2 bytes past the end of the block before the
last one counts as offset 2 of the last one in both checks.

An early redirect from the I-cache path in micro-op mode while that path
still owes a block comes from that block, such as the block after a page-end
miss that completes a jump. Its flush ends the debt while the redirecting
instruction is still in decode, so the mode returns to I-cache, and the
I-cache path writes that instruction and fetches the target. Any other
flush ends the debt as well, except an override that keeps the last block
taken. The owed blocks are still on their way after such an override, and an
early redirect of one of them must still hand the mode back. Otherwise the
redirecting instruction would be dropped as a copy, and the micro-op path
would refetch before it without end when that instruction crosses a page. An
override of the last block itself rewrites the block in place in the I-cache
stages, so the debt takes the block's new length from the override.

Inclusion and fences
^^^^^^^^^^^^^^^^^^^^

When an I-cache line loses its valid bit, ``uc_inval`` clears every line in
the micro-op cache sets of that line and of the line before it, which may hold
an instruction that ends in this one. FENCE.I clears every valid bit, also
against an install in the same cycle, and drops everything in the line build,
so nothing delivered after a FENCE.I comes from code cached before it.

The I-cache raises ``uc_inval`` late in its cycle, so the clear of the valid
bits is taken from a register and lands a cycle after the report. The line
build and the cancelling of an install still use the report in its own cycle.
While a set's clear is pending, the tag lookup, the U2 data check and the
choice of a victim and of a copy see that set as empty, so the micro-op cache
behaves as if the clear had landed with the report. A drop that hits a
closed line waiting to install marks that line, which moves up and does not
install, so the drop does not steer the line data.

Clearing the sets is not enough for the micro-ops still on their way. A block
leaves F2 and reaches the line build 5 cycles later at the earliest, and the
install follows 5 cycles after that, so the path from the read to the install
takes at least 10 cycles. The aligner and the decoder can hold a block for any
time behind a full queue or while a split instruction waits for its next
block. The longest wait from F2 to the build seen in the runs was 71 cycles in
the large build and 82 in the small one (``uc_read_to_build_max`` of
uc_drop_parity_large and uc_drop_parity_small, ``make test``). The rule is
that no line is installed from a micro-op whose I-cache line was dropped after
its block was read, nor from one whose instruction ends in the next line when
that line was dropped. We keep it as follows:

* Every block the I-cache path takes gets a record in the build at its
  micro-op cache lookup (U1), which comes a cycle before the I-cache reads it.
  From the cycle before the lookup on, the record counts the drops reported
  on ``uc_inval`` (fill victims, tag and data parity invalidations), and the
  count saturates one above the history depth.
* The build keeps the sets of the last 8 drops (``DROP_HIST``). When a
  micro-op reaches the build, it is stale if one of the drops counted by its
  block hit its own I-cache line or the next one, or if its block counted
  more drops than the history holds.
* A stale micro-op starts no line, and the open line of its block is dropped
  rather than installed short.
* Drops from the cycle of the queue write on are applied to the open line,
  the closed lines waiting to install and the install itself, as before.

A history of fixed depth alone would not cover a stall, so the count stands in
for it. A block that counted more drops than the history holds is never built
on that pass. We accept that, because it takes more than eight fills or parity
errors while the block is in flight. The record cannot tell a victim from the
block's own line, so a block that missed and whose fill evicted a line of its
set is not built on that pass either. FENCE.I needs no record, because it
comes with a backend flush that empties the aligner and decoder.

A parity error invalidates the way (tag) or line (data), logs a UC_PARITY
record with the physical address of the lookup, and the lookup misses.
Parity is checked while PARITY_EN is set. UOPS_UC counts the micro-ops written
from the micro-op path.

The build never installs a line twice, so a lookup that matches two ways has
met an even number of flips in one tag, which parity cannot see. We treat it
as the I-cache does. The lookup misses, every matching way is invalidated, one
UC_PARITY record is logged and the block comes from the I-cache path. This
holds whether or not PARITY_EN is set, because the match itself is wrong. A
flip that turns a tag into that of a line held nowhere else in the set still
gives a wrong hit.

Loop kernel rate, small build
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

We derive the rate of kernel8_rate_small from the stage tables: one block per
cycle, a 16-byte window, four micro-ops written per cycle, eight per line and
four ways. The program runs two loops.

* The first loop takes a branch every eight instructions. Each of its eight
  blocks is eight 4-byte instructions at the start of a 64-byte line, and
  the 16-byte window splits it into two fetch blocks of four micro-ops, the
  second ending in the taken branch. A pass is 16 blocks in 16 cycles, which
  is 4.0 micro-ops per cycle, and its 16 lines take two ways in each of eight
  sets.
* The second loop has 40 instructions of mixed length in nine blocks. Five of
  its lines fall in one set, so at least one lookup misses in every pass and
  the pass goes back to the I-cache path, which decodes at most three a
  cycle. From the micro-op cache alone it would take 15 cycles, 2.67 per
  cycle, and we take the lower figure.

The bench measures from 10% to 90% of the trace, which holds 111,210
instructions of the first loop and 23,202 of the second. That gives 134,412
micro-ops in 36,503 cycles, 3.68 micro-ops per cycle. From the same start to
the end of the run the first loop alone is 73.5% of the micro-ops. The test
asserts these figures, 3.68 micro-ops per cycle and at least 74% of the
micro-ops from the micro-op cache. Neither figure counts the FTQ, which must hold every block
from its prediction until its training, so the rate also needs the backend to
commit a block within about 20 cycles of its delivery.

Synthesis
^^^^^^^^^

The unit is split by function. ``wh_uop_cache`` keeps the mode and the
restart point, ``wh_uop_cache_lookup`` takes blocks and compares tags (U0 and
U1), ``wh_uop_cache_check`` reads and checks the line (U2) and hands its
result on as one packed record (``uc_u2_t`` in ``wh_uop_cache_pkg``),
``wh_uop_cache_deliver`` writes the queue and the predecode summary (U3),
``wh_uop_cache_build`` assembles lines and ``wh_uop_cache_array`` holds the
arrays, the valid bits and the victim choice.

In the synthesis estimate the unit met 2,500 ps on the branches that last
changed it, with 40 ps to spare in the large build and 20 ps in the small
one after the lookup changes, and with 3 ps and 52 ps after the line-build
changes (``make synth-unit UNIT=wh_uop_cache``, with ``SYNTH_BUILD=small``
for the small build). The merged RTL is given in the README.
``fetch_block``, ``ovr_block`` and ``ic_uop`` arrive 40% into the cycle, so we
keep tables and wide adders off the paths behind them:

* A block that needs a second line is taken at its first lookup and held in
  U1, and U0 looks up its next line from there. ``fetch_ready`` then
  depends on no table. The next-position table is read in U0, its tag is
  compared in U1, and it is trained a cycle after the hit.
* The ITLB is asked with the block's start for every block taken in micro-op
  mode, because only the page is used and the lookup offset comes late.
* Micro-ops from the I-cache path are registered, then prepared (translation
  record, target offset, parity, next address, continuity with the
  micro-op before), and only then assembled into lines. A closed line waits
  a cycle in the install queue while the copy of its set's tags is read, and
  is then checked for a copy and given a way one cycle before it is written.
  It is written 5 cycles after the queue write that closed it at the
  earliest. I-cache line drops in these cycles are kept and applied to the
  lines they hit.
* A lookup in micro-op mode waits only on the refetch requests of micro-op
  mode. A mixed group from the I-cache path also raises one, but only while
  that path owes blocks, which stops lookups anyway. With the check of
  ``ic_uop`` against the restart point on the way to ``itlb_req_valid``,
  the unit missed the period by 93 ps.
* The refetch of a mixed group leaves from a register a cycle after the
  check, which held the large build 12 ps short on the way from ``ic_uop``
  to ``refetch_valid``. The group waits at the decoder for that cycle.
* Address sums use a parallel-prefix adder, because synthesis builds a ripple
  chain from the plus operator. The target and next address of every slot
  are formed in U2, so the queue write is a multiplexer.
* The early redirect leaves from registers, because its crossing to recovery
  comes early in the cycle. Its fields are chosen from the U2 slots when U3
  loads, with the address of each slot's transfer formed in U2, and chosen
  again after a recheck. With the slot multiplexer and the address sum behind
  the U3 registers, the large layout missed setup at that port by 440.8 ps.
* Each way's data RAMs (27 macros a way in the large build) take their read
  and write addresses from registers of their own. A read address copy loads
  only when its way is valid in the lookup's snapshot, and a write address
  copy only when its way is chosen, so synthesis does not merge them. One
  shared U1 address register drove every macro's address pins and the
  valid-bit clear decode through one unbuffered net, which timing analysis
  before repair showed at -7,941 ps. Every set compares the clear and install
  addresses itself, so no decoded word fans out to all sets.
* A way's data RAMs read when the way is valid and the offset bits of its tag,
  which lie in the page offset, match the lookup. The hit way is always among
  them, and the read enables of the macros do not wait for the ITLB, whose
  result arrives late in U1.

The lookup latency is unchanged: U0 lookup, U1 tag compare, U2 data and
parity, U3 queue write. The tightest paths left run through the line
assembly in the build (``buf_data_q`` to the closed-line queue ``out_q``), and
from ``ic_uop`` to ``ic_drop``, which the interface makes combinational.

Call-graph prefetcher
~~~~~~~~~~~~~~~~~~~~~

FTQ run-ahead can run no further ahead than the BPU, and the BPU predicts
about as fast as fetch consumes, so after a call into cold code run-ahead
asks for a line only a few cycles before fetch needs it. A prefetcher that
acts on the call the BPU has just predicted asks for the same lines at the
same moment. We therefore keep a learned call graph and walk it ahead of the
BPU: from a predicted call, the walker visits the calls that are expected to
follow and requests their callee and return-site lines while the BPU is
still several calls behind. When the walk has used up the calls of the
function it started in, it climbs through the return stack's frames to the
callers and goes on with their next calls.

The table holds one entry per function that makes calls, with its calls in
program order, not one per call site. The acceptance program has about 2,400
call sites for 2,048 entries, so a table of call sites could not hold them,
and each missing site cost its whole subtree together with every later call
of its caller. About half of a random call tree's functions are leaves, and
a leaf needs no entry of its own, because its footprint is kept in each of
its callers' call lists. A missing entry then costs only the calls below
that one function.

This departs from the requirements' table of 2K call-site entries, each with
its callee and a footprint. Our table keeps 2K entries and gives every
learned call site its callee and both footprints, but an entry is a part of
a calling function's call list. Its bits stay those of the call-site table
it replaces (164 bits an entry).

Table
^^^^^

The table is a ``wh_ram_1rw`` of 512 rows (128 in the small build), each
holding the four ways of a set. It is keyed by a function's entry address
``E``, the target of the calls into it. An entry holds one part of the
function's call list. A function has at most four parts, and part ``p`` of
``E`` lives at ``key_of(E, p)`` in ``wh_cgp_pkg``. With ``e = E[47:1]`` and
``S`` the set bits (9 large, 7 small), the set is ``e[S-1:0] ^ e[2S-1:S]``
with ``p`` XORed into its top two bits, and the 11-bit tag is
``e[S+10:S] ^ e[46:36]`` with ``p`` XORed into its top two bits. The parts of
one function therefore fall into four different sets. An entry holds:

============ ====== =========================================================
Field        Bits   Content
============ ====== =========================================================
valid        1      entry in use
useful       1      entry is kept when its set is over-full
tag          11     partial tag of the entry address and part
cont         1      the function made more calls than this part holds
slot 0 to 2  3 x 50 the part's calls in program order, slot 0 first
============ ====== =========================================================

================ ====== =====================================================
Slot field       Bits   Content
================ ====== =====================================================
valid            1      a learned call
ret_off          10     return address minus ``E``, in parcels
code             2      callee's VA[47:21] against ``E``'s: same, plus one,
                        minus one (``cgp_code_e``)
callee_lo        20     callee VA[20:1]
callee_fp        8      lines callee + 0 to + 7 that the callee's own code
                        touched, its callees excluded
ret_fp           8      lines ret + 0 to + 7 touched after the return, up to
                        the caller's next call or return
calls            1      the callee made calls and has an entry of its own
================ ====== =====================================================

The return address of a slot is ``E + 2 * ret_off`` and its line is the base
of ``ret_fp``. The callee is rebuilt from ``E``'s upper bits, the code and
``callee_lo`` (``callee_of``), and its line is the base of ``callee_fp``. A
call is not learned, and takes no slot, when its return address lies before
``E`` or 2 KB or more past it, or when its callee is out of the code's reach
(``CC_FAR``). Later calls of the same function still take slots. Calls
beyond the twelfth of a function are not learned, and part 3 never has
``cont`` set.

========================================== ================ ================
Storage                                    Large            Small
========================================== ================ ================
table entries                              2,048            512
table bits                                 335,872          83,968
learning frames (16), flops                4,128            4,128
learning record queue (4), flops           800              800
walker lookahead stack, trail, footprint   1,736, 944,      868, 472,
queue, flops                               416              416
other walker and call registers, flops     about 900        about 900
return-stack frame targets (slots, held    27,824           8,272
entries, shadow RAM), bits
========================================== ================ ================

After reset a sweep clears one row per cycle, and the table predicts and
learns nothing until it ends.

Replacement keeps a stable subset resident when more parts recur in a set
than it has ways. A learning write allocates an invalid way, else the lowest
way whose useful bit is clear. When every way is valid and useful it
allocates nothing, and about one such write in eight, chosen by a
free-running LFSR (its low three bits zero), instead clears the useful bit
of the way that LFSR bits 7:3 pick. An entry is allocated with its useful
bit set, and every learning write that finds it sets it again. A write that
would leave its row unchanged is skipped.

For parts spread at random over S sets of W ways, the number in one set is
close to Poisson with mean N/S, and the share that can be resident is
E[min(X, W)] / (N/S). The deep acceptance program has 2,000 functions, of
which 1,098 make calls, with 2,399 calls in 1,309 parts. With the table's
hash on the program's own addresses 1,220 of the 1,309 parts fit their sets
(93.2%, and 92.8% by the Poisson estimate), against 74.1% for a table of the
2,399 call sites. The small acceptance program has 276 calling functions of
500, with 599 calls in 323 parts, of which 301 fit (93.2%). No function of
either program makes more than ten calls.

Learning
^^^^^^^^

Learning takes the FTQ's retired blocks. ``train_ready`` is always high, so it
never stalls the BPU's training. For each block we take its final transfer
(the mispredicted one when a redirect named the block). A block is an event
when that transfer is a taken call or indirect call (a call), a return, or a
co-routine return. The return address of a call is the end of its block,
which is the call's own end once the BTB has learned the call's length, and
its callee is the transfer's target.

A commit-side stack of 16 frames holds the open functions. A frame holds the
function's entry address, the return address of the call that entered it,
the footprint of its own code (based at its entry line), a made-calls bit,
the number of the part being built and its slots, and the slot whose
return-site footprint is open, if any. Every retired block adds the lines of
its first and last byte to the top frame's own footprint and to its open
return-site footprint, where they lie 0 to 7 lines past the footprint's
base. Then:

* a call from the top frame F to G closes F's open return-site footprint.
  When F's part already holds three slots, the part is queued with ``cont``
  set and F goes on in its next part (after part 3 no call is learned). The
  call takes the next slot with its return offset and callee when it can be
  learned, and sets F's made-calls bit. A frame for G is pushed with G's
  entry, the return address, an empty footprint and part 0. A push onto a
  full stack drops the bottom frame, which writes nothing.
* a return pops the top frame G. When its target equals G's return address,
  G's part is queued with ``cont`` clear if G made calls, and the new top
  frame F takes G's own footprint and made-calls bit into its newest slot
  (``callee_fp`` and ``calls``). That slot's return-site footprint then opens,
  based at the return target's line. A return whose target differs from G's
  return address drops every frame, and nothing is written for them. A
  return with the stack empty does nothing.
* a co-routine return drops every frame.

A function that made no call writes nothing. At a function's return its
newest slot is written with the return-site footprint gathered so far. A
part therefore never mixes the calls of two functions, and a function's
calls stay in program order. We also keep these rules:

* a function that made calls writes its part at its return even when none
  of the part's slots is valid (every call in it could not be learned);
* a call that finds the part full moves the function to its next part even
  when the call itself is not learned, and every call, learned or not,
  closes the open return-site footprint;
* the block that ends with a return adds its lines to the returning
  function's footprints before the pop, and a block of length zero adds no
  line;
* retired blocks that arrive during the reset sweep are not learned.

Learning registers a block as it arrives, forms its lines, return offset and
callee code in the next cycle against each frame that can then be on top
(the top, the frame below it, or the frame being pushed), and updates the
stack in the third, so a completed part reaches the queue three cycles after
its last block. The stack is a shift register whose top is its first frame,
so each cycle touches only the top frame and its neighbour.

Completed parts wait in a 4-entry queue. A part that finds the queue full is
dropped. A write is one read-modify-write of one row. It reads the row,
builds the new row in the next cycle (a hit overwrites its way whole, a miss
allocates as above) and writes it in the cycle after that, only when it
changed. One write is in flight at a time.

The table has one port. The reset sweep comes first. A learning write takes
the port in its cycle, whatever else asks, so a read of learning is always
followed by its write two cycles later. Otherwise the walker's read goes
first, and a learning read takes the port when the walker does not ask for
it or when the record queue is full. The walker never waits for a learning
write to land before it reads the same set, because a stale entry costs at
most one prefetch. Neither side can wait for the other without bound: a
record at the head of a full queue is read in the next cycle free of the
sweep and a write, and written two cycles later, and the walker loses at
most two port cycles to each record.

Walker
^^^^^^

A call predicted at P3 reaches the prefetcher in ``call_pred`` with its
return address, its callee, and its caller frame f, the frame on top of the
return stack before the call's push. The report carries f's link (``caller``,
with f's depth), f's return address and call target (``caller_ret``,
``caller_target``; the target is the entry of the function P that makes the
call), the link of the frame under f (``caller_below``), and whether f's
address and target are held (``caller_found``). The depth of a call is its
return-stack depth after its push, f's depth plus one (1 when ``caller`` is
not valid). The walker tracks the depth of every call it visits.

A restart at a predicted call C, with callee G and depth d, reads P's parts
from part 0 until one holds a valid slot whose ``ret_off`` equals
``(C.ret_addr - P) / 2``, and goes on from that slot as below. The restart's
own call is never put on the trail, because the BPU has already predicted
it.

* When the slot's callee differs from G (an indirect call), G is used and
  its footprint is taken as unknown: the walker queues G's entry line and the
  next line and reads G's part 0. On a hit it walks G's calls as for a
  calling callee, and on a miss it puts a placeholder of depth d on the
  trail. It then queues the slot's return-site footprint and goes on at P's
  next slot, as after any calling callee.
* When P's entry misses (part 0, or a later part read in the search),
  ``caller_found`` is clear, or C's return address lies outside P's reach,
  the walker queues G's entry line and the next line, reads G's part 0 and
  walks G's calls on a hit, then puts a placeholder of depth d - 1 (f's
  depth) on the trail and climbs. P's later calls are deeper than the
  placeholder and are absorbed by it.
* When P's parts are present but C is not among them (a call that was not
  learned), G is walked in the same way, and the walk then resumes at P's
  first slot past C's return offset. The search stops at the first part
  that holds a slot past the offset, and after P's last part, where P's
  calls are done. P stays on the lookahead stack while G is walked, with no
  return-site footprint to queue at its pop. Only a missing caller leaves a
  placeholder.

At a slot S, a call from F to G at depth d, the walker queues G's callee
footprint and puts S on the trail with its return address and depth. When S
has ``calls`` set, S goes on the lookahead stack with its return-site
footprint and the place of F's next slot, and the walker reads G's part 0.
Otherwise it queues S's return-site footprint in the same cycle and moves to
F's next slot without a table read. Most callees of the acceptance programs
are leaves, so most steps take one cycle and read no row. A calling slot
asks for its callee's part 0 in its own cycle, the last step of a part
asks for the function's next part in its own cycle, and a restart asks for
P's part 0 in the cycle the call arrives, so none of them waits a cycle for
the read. The lookahead stack keeps the rest of F's part, so a pop reads no row.

F's next slot is the next valid slot of the part. After the part's last
slot the walker reads F's next part when ``cont`` is set, and otherwise F's
calls are done. It then pops the lookahead stack, queues the popped slot's
return-site footprint and goes on at the popped function's next slot. With
the stack empty it climbs.

A missing part of a calling callee (its part 0, or a continuation part) puts
a placeholder on the trail, and the walk goes on at F's next slot (after a
missing continuation part, F's calls are done). The placeholder of a missing
part 0 has the depth of the call into the callee, and that of a missing
continuation part the depth of the call into F, so the calls of the skipped
subtree are deeper than it.

The lookahead stack holds 8 entries in the large build and 4 in the small
one. A push onto a full stack drops its bottom entry, so the walk climbs
early above that depth. Empty footprints are not queued.

Climbing
^^^^^^^^

At a restart the walker keeps f as its climb point, with f's return
address R_f, depth and the link below it. To climb from P it reads the frame
under f through the return stack's walker read port (``ras_rd``). The port
answers in the next cycle with that frame's return address, call target Q,
the function that P returns into, and the link under it, or with none (see
Return stack rules, Walker read port). With an answer, the walker reads Q's
parts in order until one holds the slot at offset ``(R_f - Q) / 2``, queues
that slot's return-site footprint, and goes on at Q's next slot. Q's calls
have the depth of f, because f is the frame of one of them. The answered frame's return address, depth and
link become the next climb point. A missing entry of Q, or a missing slot,
climbs again. An answer of none, or a climb point with no frame under it,
ends the walk.

The walker climbs at most ``D`` frames above its start call (see Distance),
and the walk ends when it has. A climbed slot itself is not put on the
trail, because its call was predicted before the start call, but the calls
after it are.

A restore of the return stack (BPU override or predecode redirect) does not
end the walk. The return stack reports the restored allocation pointer
(``ras_restore``), and when the climb point names a frame whose allocation
number is not older than that pointer, the frame was pushed on the squashed
path and the correct path will hand its number out again, so the climb point
is dropped. A climb read answered after that is ignored. Only the climb
point's own frame is compared. The frames under it are older than it, so
they survive any restore that it survives.

Walk numbers
^^^^^^^^^^^^

Every walk carries a 2-bit number, advanced at a restart, a backend redirect,
FENCE.I and a CGP_EN clear. A table read or frame read in flight carries the
number of the walk that made it, and its answer is dropped when the number
has moved on since. A restart empties the footprint queue. The request
that the output register holds, and the one it loads in the cycle the call
arrives, still belong to the older walk, so up to two requests of it can be
sent after the call that restarts the walker. After FENCE.I or CGP_EN clear
the walker idles until the next predicted call. A backend redirect restarts
it (see Lead).

Distance
^^^^^^^^

The lookahead distance ``D`` is the smaller of the CGP_LOOKAHEAD register
and the build's maximum, 16 large and 8 small. The walker starts a step to a
slot other than the restart's, and a climb, only while the trail holds fewer
than ``D`` entries, and a placeholder also waits for room on the trail. It
waits while the trail is full and goes on as the BPU's predicted calls retire
the trail's head. A full footprint queue also
stalls it, so no footprint is dropped.

Trail
^^^^^

The trail lists, oldest first, the slots that the walker has visited and the
BPU has not yet predicted, each with its return address and depth, and
placeholders with the depth of the call whose subtree they skip. It holds
``D`` entries at most.

Each predicted call C is compared with the trail. A slot entry matches when
its return address and depth both equal C's. The oldest match and every
entry ahead of it retire. Without a match:

* with a placeholder of depth ``d_ph`` at the head and C deeper than
  ``d_ph``, C lies inside the skipped subtree and is absorbed;
* with a placeholder at the head and C no deeper than it, the placeholder
  retires and C is compared with the entries behind it;
* otherwise, or with the trail empty while the walker is not visiting C
  itself, the walker restarts at C. The walker visits C when C is the slot
  it is at (with ``D`` above zero), or when C is the walk's own restart call
  predicted again.

A restart empties the trail and the lookahead stack, drops the walker's
reads in flight and starts again at C.

A placeholder must never leave the walker idle while the BPU runs a long
skipped subtree. Once a placeholder at the head has absorbed two calls, or
once the walk has ended, the next call that it would absorb restarts the
walker there instead, and that walk climbs back out
through the return stack. A walk never ends with a placeholder as the last
trail entry: the placeholder is removed, because no entry behind it would
ever retire it. The limit of two was measured on the acceptance programs: a
limit of eight gave 3,857 demand misses large and 1,984 small, and two gave
3,903 and 1,838 (``make test``, callgraph_deep2000_cgp_on_large and
callgraph_deep500_cgp_on_small).

A flush with ``all`` set (a backend redirect), FENCE.I and CGP_EN clear
empty the trail, the lookahead stack, the climb point, the footprint queue
and the request register. A BPU override, a predecode redirect, a watchdog
restart and a refetch empty nothing. The blocks that an override squashes
never reached P3, the trail compare finds any change of path that the
others make, and the climb point is checked against the restored return
stack as above.

Issue
^^^^^

The footprint queue holds 8 footprints (base line and bitmap) and takes two
a cycle. Its head sends requests on the I-cache's call-graph port through a
request register, as ``wh_cgp_req_t``. The first pair is the aligned
128-byte pair of the head's lowest remaining line, with both of the pair's
lines when both are in the footprint. The request also carries the head's
next pair as its second pair, when the head's next remaining line lies in
the pair that follows the first one in the same page. A footprint leaves
when its last line is taken. Requests that the throttle or the cap
hold back wait in the register.

================================ ===============================================
Event                            Effect on the prefetcher
================================ ===============================================
FENCE.I                          trail, stack, climb point, footprint queue,
                                 request emptied, walk number advanced
backend redirect                 the same, so no fill carries the old
                                 privilege, then a restart at the redirect
BPU override, predecode redirect nothing, but a climb point pushed on the
                                 squashed path is dropped
any other flush                  nothing
CGP_EN clear                     the same as FENCE.I, nothing issued, while
                                 learning goes on
reset                            everything emptied, table swept
================================ ===============================================

Lead
^^^^

A line is useful only when its fill completes before fetch asks for it, so
the walker must stay ahead of the BPU by more than a fill's latency. We keep
three rules for that lead:

* A backend redirect restarts the walker at once. The restart carries the
  redirecting instruction's offset and length, and a cycle later the BPU's
  restored return-stack checkpoint gives the block start and the top frame
  f. The walker reads f on the walker port in the next cycle, and the answer
  (f's return address, its call target P and the frame below) enters the
  trail compare as a predicted call would, four cycles after the redirect.
  A redirecting call (a taken CALL or ICALL) is a restart at that call with
  f as its caller. Any other redirect reads P's parts for the first slot
  past the target's offset and goes on from there, with that slot and those
  after it put on the trail, and climbs when P has no later call. A missing
  P leaves a placeholder of f's depth before the climb. A commit-time
  restart (trap, xret, fences) does not restart the walker, an empty stack
  restarts it only for a call, and a call that the BPU predicts first
  supersedes the redirect.
* The walker is faster than the BPU. A leaf slot takes one cycle. A calling
  slot and the last step of a part ask for their next row in their own
  cycle, so a descent or a continuation adds only the cycle of the read's
  answer when the table port and the footprint queue are free. A pop takes
  a cycle, and a climb four (frame read, answer, table read, answer).
* The lookahead distance reaches 16 trail entries in the large build and 8
  in the small one, and CGP_LOOKAHEAD resets to 16. On the large program a
  distance of 8 gave 3,873 demand misses, 12 gave 3,768 and 16 gave 3,640.

The testbench's prefetcher monitor counts, inside the measurement window,
the walker's idle, held and stalled cycles, its reads, climbs and restart
causes, and each requested line's lead from its request and from its fill's
first beat to its first fetch lookup. On the large program most of the
remaining misses are lines fetched before their fill (14,429 of the 31,449
requested lines that were fetched in the window). The walker waits for
room in the footprint queue in a quarter of the window's cycles, because
the I-cache's call-graph port refuses a request in 38% of them, and it then
falls behind the BPU and restarts with an empty trail (2,066 times in the
window).

The changes were measured one at a time on callgraph_deep2000_cgp_on_large
and callgraph_deep500_cgp_on_small against their runs without the
prefetcher (5,391 and 4,848 demand misses, 5,347 large from the I-cache
that takes two pairs a cycle on):

================================================================ ============= =============
Change                                                           Large         Small
================================================================ ============= =============
distance 8 and 4                                                 3,843 (28.7%) 1,805 (62.8%)
distance 16 and 8                                                3,773 (30.0%) 1,667 (65.6%)
backend restart, resume past a call not learned                  3,773 (30.0%) 1,577 (67.5%)
next part read in the last step's cycle                          3,640 (32.5%) 1,608 (66.8%)
I-cache taking two pairs a cycle, one pair sent                  3,811 (28.7%) 1,628 (66.4%)
two pairs sent                                                   3,603 (32.6%) 2,091 (56.9%)
cap on held MSHRs, committed frames, one pair small, two large   3,559 (33.4%) 1,342 (72.3%)
cap on held MSHRs, committed frames, two pairs                   3,559 (33.4%) 1,271 (73.8%)
================================================================ ============= =============

The last two rows take the I-cache's cap, which counts only the MSHRs that
call-graph fills hold, and the return stack's committed frames on the
walker port. A frame read issued from the climb state itself, one cycle
earlier, gave 3,802 and 1,688 against 3,773 and 1,577 and was not kept.
On the last row's design a footprint queue of 16 gave 3,516 and 1,282, a
gain too small for its 416 flops, and a distance of 12 gave 3,608 large.

Throttle
^^^^^^^^

The throttle keeps an allowance A of prefetch-class MSHRs, from 1 to the
build's cap (8 large, 4 small), and starts at the cap. The I-cache's
``pf_cap`` is the smaller of A and the PF_CAP register. The rule is:

* every cycle, the used and unused events of call-graph lines are added to a
  count of outcomes, and the used events to a count of uses.
* when the outcomes reach THR_WINDOW (a window of 0 acts as 1), the window
  closes and both counts restart from zero.
* at the close, A grows by one if the uses are at least THR_LEVEL.HI and A is
  below the cap, and shrinks by one if the uses are below THR_LEVEL.LO and A
  is above 1.

A never goes below 1. With no prefetch issued no line could be used or
unused, so no window would close again and prefetch would stay off.

Recovery and watchdog
~~~~~~~~~~~~~~~~~~~~~

FENCE.I clears the I-cache and micro-op cache valid bits, marks busy MSHRs
stale and empties the run-ahead filter and the call-graph walker. SFENCE.VMA
drops the matching ITLB entries and discards an in-flight walk's response.
Both then redirect like any backend redirect.

The watchdog counts cycles in which nothing is delivered while something is
owed (the fetch pointer is behind the BPU pointer, the aligner holds a
parcel, the micro-op path holds a lookup or a pending refetch, or fetch has
taken a refetch or early redirect of its own and written nothing to the queue
since), the micro-op queue has room, and nothing legitimate is pending: no
fetch waiting on a fill, an MSHR or a walk. An FTQ-full stall, or a P1
block waiting for a return-stack slot, counts as legitimate only while every
FTQ block has been fetched. Otherwise a
delivery hang would fill the FTQ and stop the count for good. At the limit it
logs, flushes and restarts at the restart point. Limits below the parameter
``WD_FLOOR`` of ``wh_recovery`` act as that floor. Refetches and early
redirects do not restart the count. Their flush can leave nothing else owed
for a cycle, which is why they count as owed until the next queue write, and
a loop of them that writes nothing to the queue ends in a watchdog restart.

Errors
------

============================== ============================================ ========
Event                          Action                                       Logged
============================== ============================================ ========
I-cache tag parity             that way invalidated, access is a miss       yes
I-cache line in two ways       both ways invalidated, access is a miss,     yes
                               logged as tag parity
I-cache data parity            line invalidated, block fetched again        yes
micro-op cache parity          way or line invalidated, delivery goes on    yes
                               from the I-cache at the restart point
micro-op cache line in two     both ways invalidated, delivery goes on      yes
ways                           from the I-cache at the restart point,
                               logged as UC_PARITY
demand fill bus error          access fault on the instruction that needed  yes
                               the line
run-ahead or call-graph        nothing else                                 yes
prefetch bus error
ITLB or walker fault           page fault or access fault micro-op          no
watchdog                       flush and restart                            yes
predictor RAM upset            a misprediction, corrected by predecode or   no
                               the backend
BTB block in two ways          lowest way predicts, the others cleared      no
============================== ============================================ ========

Return stack rules
------------------

The reviews of the plan settled rules for the return stack, and we keep them
here with its design.

Return stack
~~~~~~~~~~~~

``wh_ras`` keeps two stacks. The speculative stack holds, in flops, the calls
that the BPU has predicted and that have not committed. The shadow call stack
holds the committed calls in RAM, indexed by absolute depth, and follows the
training stream of retired blocks. A return pops the speculative stack, and
once it passes the oldest call in flight it reads the shadow stack.

========================== ================ ================
Parameter                  Large            Small
========================== ================ ================
speculative slots          32               16
shadow entries             512              128
shadow RAM                 128 x 380 bits   32 x 380 bits
held shadow words          8                8
walker words               4                0
resynchronization scan     4                4
checkpoint state           27 bits          23 bits
========================== ================ ================

Speculative stack
^^^^^^^^^^^^^^^^^

We name a call by its allocation number and its absolute depth, and call the
pair a link. A push takes the next slot in allocation order and writes the
return address, the link to the call below and its own allocation number. The
state ahead of a block is the link of its top call and the next allocation
number, and this state is the checkpoint that the BPU keeps per block, next to
the top entry (``top_valid``, ``top_addr``).

A link is live while its allocation number lies between the oldest call that
has not committed and the next allocation number of the state that holds it.
A live link reads its slot. Every other link names a committed call, and reads
the shadow stack at its depth, and below a committed call lies the committed
stack. A push always takes the slot of its allocation number. While fewer calls
are in flight than there are slots, that slot holds a committed call or one of
a dropped path, and restoring a checkpoint gives back the stack as it was
before the block. This covers the case where two calls commit and a wrong path
then reuses their slots: an older checkpoint that links to them finds them
committed and reads the shadow stack.

While every slot holds a call in flight, the stack raises ``full`` and the BPU
holds a P1 block that pushes until a commit reaches the stack. ``full`` is
formed from the registered state and the commit count alone, and the BPU
gates it with the block's own push (``ras_full_stall``). Two pushes go ahead
regardless, because the return stack never delays a redirect: the
redirecting call of a restart or override, and the push of the redirect's
target block, which is the first P1 block after the restart or override.
Each of them takes the slot of the call exactly one lap older, which is the
oldest call that still holds one. No other push takes the slot of a call in
flight. The slot taken can hold the top of an older checkpoint, or a call
under it, when the redirect's path is dropped later.

Each slot keeps the allocation number of its call, and a live link whose slot
holds another number is lost. Pushes take slots in allocation order, so
without a write-back (below) every call in flight older than a lost call is
lost too, and the call below a lost top has either committed or lost its
slot. A write-back puts an older call over a younger one that is still in
flight, and after it that order no longer holds. A pop of a lost call names
the call number below it, which can then be a kept call of another path.
That costs a mispredicted return, never a wrong instruction.

A restore gives back the top of its checkpoint whatever took its slot. The
checkpoint carries the top entry, and when its top call is in flight and
lost, the stack writes ``top_addr`` back into the slot under the call's own
number. A restart's checkpoint arrives late, so the restore cycle takes the
top entry from the checkpoint whenever it carries one and the redirecting
instruction does not pop, and the write-back comes at the end of that cycle,
before the pushes of the cycle. An override's write-back comes at the end of
the override cycle, so the registered state finds its top in the slot in the
next cycle. It wins over a push of the same cycle, which applies the
override before it and is dropped by this one.

The call below the top and the call target are not in the checkpoint. The
written-back slot links to the call number one below at the depth below, as
a pop of a lost top does, its copy of the return address below is marked
unknown, and the walker and caller ports find no frame in it. Every copy of a
return address below that a push took from an entry that was not valid is
marked unknown too, because the call it names can be written back later.

Under the restored top a lost call still predicts nothing. The stack then
sets ``top_lost`` with ``top_valid`` low, and the BPU predicts the return
not taken instead of taking the BTB's target. A pop of a lost top names the
allocation number one below the lost call, at the depth below. That link
is lost while its call is in flight and predicts nothing, and once that call commits, the call below has committed too and the link
reads the shadow stack at its depth. When the lost call is the oldest in
flight, the pop reads the shadow stack at once. The shadow stack follows the
training stream alone, so its return checks and error log never see a lost
slot. A frame read on the walker or caller port for a lost call finds
nothing.

A call is in flight from its push until its commit reaches the stack, and in
that time its block is held by the FTQ or sits in the training path (the FTQ's
training register, and the shadow stack's skid register and update stage).
Calls in flight therefore number at most the FTQ entries plus three (51 in the
large build, 27 in the small one). Allocation numbers are three bits wider than
the slot index. An age must compare exactly over the calls in flight ahead of
the commit point and as many behind it, since a checkpoint's top may fall that
far behind while its block waits, so twice the bound plus one must stay below
half the number space (103 against 128 large, 55 against 64 small). The bound
also keeps the lap bits exact, because no number pushed while a call is in
flight lies eight laps past it. The RTL checks the inequality at elaboration
and the bound by assertion.

A state whose top names a committed call carries it as the call just behind
the commit point, as a pop below the commit point already does. Call numbers
wrap after eight times the slots, and a committed number kept that long would
otherwise read as a call in flight again. The link below a kept top is named
the same way when its call has committed, because a pop makes it the top and
a push copies it into the new slot. A run of co-routine returns pops to the
same call below at every step and would otherwise carry its number forward
until it wraps. Every top is then either in flight or less than the calls a
live checkpoint can span behind the commit point, so the sign of its age tells
which.

Each slot also keeps a copy of the return address of the call below it, so
that a pop reads one slot instead of following a link into a second one. The
copy is exact while the call below holds its slot, and a push refreshes it in
every slot that links to the pushed call number, because a restore can hand
the same number out again.

The stack is updated at these edges:

* P1: the block's action (push, pop, pop then push, or nothing).
* BPU override of block k: the override is registered and applied in the
  next cycle. k's checkpoint is restored, the new action of k is applied, and
  then the action of the P1 block of that cycle. The BPU writes no P1 block in
  an override cycle, so no block sees the stack in between.
* Restart: in the next cycle, block k's checkpoint arrives from the FTQ and
  is used at once. A mispredict or predecode restart then applies the
  redirecting instruction's own effect from its actual kind, so a return that
  the BPU missed still pops and a call pushes its return address. A commit-time
  restart names the first instruction that did not commit and applies nothing.
  The boot restart has no checkpoint and starts from the committed depth.

A backend restart carries no instruction address, so the return address of a
redirecting call is the block start plus the end of the call in the block
(``off + len``). The BPU writes the block start into the ``start`` field of
every return-stack checkpoint it keeps, and the restart reads it back with
the state.

``ras_ckpt`` describes the stack ahead of the P1 block of the same cycle, with
the restored checkpoint bypassed into it, and the override of the cycle
before. The restored checkpoint arrives late in its cycle, so its top and the
entry below are formed in a view of their own (``wh_ras_view``), apart from
the view of the registered states, and chosen at the end. Each view compares
every slot and every held shadow entry with the state at once, and the held
entries carry their depth in speculative numbering, formed from registers,
so a restored depth meets only equality compares. The restored view's
committed lookup, whose compare and wide select take most of the cycle's
input-to-output budget, is chosen last of all, after every other source of
the top entry, so it passes a single choice on its way to ``ras_ckpt``. With
RAS_EN clear ``top_valid`` and ``top_lost`` stay low and both stacks keep
running. A checkpoint taken then carries no top entry, so its restore writes
nothing back.

Shadow stack
^^^^^^^^^^^^

A retired block ends with at most one taken call or return. Its effect comes
from the mispredict outcome when a redirect named the block, and otherwise
from the predicted taken transfer. Either counts only when it lies inside the
retired length. The target of a return is the mispredict target, or the
predicted target when the return was not mispredicted. The return address of
a call is its address plus its own length, which is the outcome's length for a
mispredict. For a predicted transfer the block's predecode summary gives the
length and kind when it lists the transfer, because the BTB slot may describe
other code at the same address, and the slot's size is used otherwise.

Transfers that the predecode summary lists ahead of that one went to their
fall-through, since any other target would have redirected and cut the block
there. They are applied first, each with its fall-through as its target and
return address. A committed call pushes, and a committed return pops and
compares its target with the popped entry.

The updates of a retired block, up to three, wait in a decode register and a
queue of two behind it, and are applied one at a time. A block with updates
that arrives while they are in use waits, decoded, in an input register, and
a block without any is taken and dropped. The return stack's ``train_ready``
is the input register's empty flag, so it comes from a flop and does not
depend on any ``train_valid``. The training stream is held while the input
register is full.

The RAM holds four entries per word in a one-read, one-write wrapper. Every
write goes through a copy of its word in one of eight held words and on to the
RAM in the same cycle, so the RAM is never behind. The commit side keeps the
word of the committed top and the two below it held, and once the stack has
wrapped also the word above it, whose entries from the last lap are still in
the window. The speculative side keeps held the three words below its own top.
The read port serves a resynchronization search first, then the commit side,
then the speculative side. A long unwind pops one entry a cycle on each side,
so each side needs one read every four returns, and commit pops, checks and
refills never hold each other up.

When a committed return's target differs from the popped entry, a
SHADOW_MISMATCH record is logged and the stack resynchronizes. If the target
equals one of the three entries below the popped one, the entries above it are
dropped with it. The speculative side keeps its own depth numbering, and the
shadow stack keeps the offset between the two. The speculative side popped
one level at the unwinding return, so the offset grows by the extra levels
dropped. Every depth made since the unwinding return, in slots and in the
checkpoints of the blocks behind it, then maps to the right frame, including
calls made after the return and before it committed.

Until the unwinding return commits, the speculative side still shows the
dropped frames. Calls and returns of the landing code are predicted from
their slots, but a return of the landing frame fetched before the commit is
mispredicted. The landing code often runs a function for the first time, and
no BTB holds its return yet. Because the BPU writes a return that redirected
into the uBTB at its restart, a function called again before its first
return trains is predicted the second time.

A longjmp returns to a call site whose entry was popped when setjmp returned,
so the scan finds nothing. The depth left after the pop becomes the floor of
an unsynchronized region. Returns are not predicted from it, and returns above
it are checked as usual. The next committed return that reaches the floor
stops the training stream and searches the whole window, one RAM word a cycle
from the top down. A hit at depth j leaves depth j - 1 and moves the offset as
above. A miss pops one level and lowers the floor. Neither logs.

Any step that leaves the window empty also leaves the stack synchronized, so
calls pushed after it are compared when they return. A scan hit while the
stack is unsynchronized may land under the floor, and the floor then moves
down to the depth the cut leaves. Entries above the floor are always ones
pushed since the mismatch that set it.

The shadow stack is circular. Past 512 levels (128 in the small build) the
oldest entries are overwritten, and a return below the surviving window is
neither predicted nor checked and logs nothing.

A commit-time redirect restores block k's checkpoint. Everything before k has
committed, so the checkpoint's depth is the committed depth, including
retired blocks whose shadow update is still in the training stream or the
decode register.

Walker read port
^^^^^^^^^^^^^^^^

The call-graph walker climbs above the call it starts at by reading frames
of the return stack. A frame (``wh_ras_frame_t``) names a call the way a link
does, by its allocation number and its absolute depth in speculative
numbering, with a valid bit. Every predicted call reports its caller's frame,
which is the top of the block's checkpoint before the call's push, with that
frame's return address, call target and the frame below it. Each answer names
the frame below the one read, so the walker can go on climbing.

Every frame holds its call's target beside its return address: the
speculative slots, the committed entries held in flops and the shadow stack
RAM, so that a frame refilled from the RAM keeps its target. A call pushed at
P1 takes the target of its block as the block former gives it, before P1
puts the return-stack top into a return's target, because the top of a
restored checkpoint arrives too late for the slots' write. A co-routine return
pushed at P1 therefore keeps the uBTB's stored target rather than the popped
address. A call pushed by an
override takes the final block's target, the call that a restart pushes from
its actual kind takes the restart address, and a committed call takes its
block's final transfer target.
The 47 target bits of each entry widen a shadow RAM word of four entries from
192 to 380 bits.

The caller frame of a predicted call is read through a second port with the
walker port's rules (``call_rd``). The BPU asks it in every block's P2 cycle
for the frame on top of the block's checkpoint (``ras_top_frame`` of the
state), the return stack registers the answer at the end of that cycle, and
the BPU registers it into ``call_pred`` with the block's other fields at the
end of P3. The top frame was pushed before the block left P1, so its slot is
already written when the port reads it. The port reads registers only, so it
stays off the override and restore paths.

We use these widths. The frame type is sized for the large build, and the
small build uses its low bits. Every frame that the return stack produces
has the unused high bits zero, and they are ignored in a request.

================================= ======== ========
Field                             Large    Small
================================= ======== ========
allocation number bits (W)        8        7
depth bits                        11       9
speculative slots                 32       16
committed entries held for reads  17       9
================================= ======== ========

A request (``walk_rd_valid`` with ``walk_rd_frame``) is answered in the next
cycle with ``walk_rsp_valid`` high, from a register, and the answer describes
the return stack as its registers stood at the start of the request cycle,
before any push, pop, commit or restore of that cycle. There is no
backpressure. RAS_EN does not change the answers. A request during reset is
ignored, and ``walk_rsp_valid`` is low during reset and in the cycle after
it ends.

The answer depends on the age of the frame's allocation number ``A``. We write
``C`` for the allocation number of the oldest call that has not committed,
``N`` for the next allocation number of the current state, and
``age(x) = (x - C) mod 2^W``.

* Bottom. A frame with valid clear or depth zero is answered with ``found``
  clear.
* Live frame, ``age(A) < age(N)``. The frame is found when slot ``A mod
  slots`` still holds allocation number ``A`` and the depth of its call equals
  the frame's depth. Then ``ret_addr`` is the slot's return address,
  ``target`` its call's target, and ``below`` is the slot's link to the call
  under it. Otherwise (the slot was
  reused by another call) ``found`` is clear.
* Committed frame, ``age(A)`` of ``2^(W-1)`` or more (``A`` older than ``C``).
  The frame is found when the committed stack is synchronized and a held
  committed entry inside the surviving window has the frame's depth in
  speculative numbering. Then ``ret_addr`` and ``target`` are that entry's,
  and ``below`` is the frame one level down, with allocation number ``C - 1``
  and depth one less, which is how the return stack names a committed link.
  Otherwise ``found`` is clear. While the committed stack is unsynchronized (after a longjmp, until
  the search ends) every committed frame is answered with ``found`` clear.
* Any other number (``age(A)`` from ``age(N)`` to ``2^(W-1) - 1``) names a
  call of a squashed path beyond the current state and is answered with
  ``found`` clear.

A frame whose call target is not held is answered with ``found`` clear, as
if the frame were not held.

``below.valid`` is clear when the depth under the frame is zero. With
``found`` clear the other fields of ``walk_rsp`` are zero. Depths wrap
modulo 2^11 (2^9 in the small build), and after a resynchronization the
committed bottom no longer has depth zero. A frame whose depth is zero
is therefore taken as the bottom even when a call lies under it, and the
real bottom at a nonzero depth is answered with ``found`` clear. Either way
a climb ends early and no wrong address is given.

The commit side of the shadow stack keeps held the word of the committed top
and the two words below it, and the speculative side the three words at and
below its own top. In the large build the two words under each side's three
are kept as well, in four walker words that only the two read ports compare.
The top and at least 16 committed entries under each side's top are then held
in flops in the large build, and 8 in the small one, which covers a climb of
16 frames (8 small). The walker words are filled by reads that take the RAM
port only when neither side needs it, and every push writes through them.
Each held entry, the walker words' included, carries its depth in
speculative numbering and its window check, formed from registers, so a
frame read meets only equality compares.
After a committed return crosses down into a new word, the word below is read
from the RAM like any other refill, and its entries are answered with
``found`` clear until the read returns, two cycles later when the read port
is free. A committed depth below the surviving window
(more than 512 levels under the committed top, 128 in the small build) is
never found.

A committed frame is named by its depth alone. When its call's return
commits and another call then commits at the same depth, a read of the old
frame answers the new call's return address. The walker restarts at every
predicted call that its trail does not expect, so it does not keep a climb
point that long in normal operation. For the same reason a frame must not
be kept across more than ``2^(W-1)`` allocations, after which its number can
look live again.

``walk_restore_valid`` is high in every cycle in which a checkpoint is
restored, which is the cycle after every restart (including the boot
restart) and the cycle after a BPU override. ``walk_restore_alloc`` is then
the next allocation number stored in the restored checkpoint (the commit
point ``C`` for a restart without one), before the push of the redirecting
instruction's own call, so that call takes this number. It is taken from the
checkpoint read in the same cycle, through one multiplexer, and arrives
late. A checkpoint of a flushed path can name a number behind ``C``. The
restored state then starts at ``C``, and the older number given here only
makes the walker drop more frames.

A frame whose allocation number ``A`` is not older than the restored
pointer ``P`` may be handed out again on the correct path. ``A`` is older than ``P`` when
``(P - A) mod 2^W`` lies from 1 to ``2^(W-1)``, and not older otherwise (equal
to ``P`` or ahead of it). The walker must drop such a frame in the restore
cycle, and must not request it in the next cycle, because a request then can
be answered from the slot that the correct path's call has just taken. An
answer to a request of the restore cycle describes the stack before the
restore, so its ``below`` frame is checked against the same pointer.
