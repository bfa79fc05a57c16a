Wetterhorn-IFU microarchitecture
================================

The front end is decoupled. The branch prediction unit (BPU) runs ahead of
fetch and writes fetch blocks into the fetch target queue (FTQ). Two paths
drain the FTQ in program order. The I-cache path goes through the ITLB, the
instruction cache, the aligner and the decoder. The micro-op cache path reads
decoded lines that the I-cache path built earlier. Both write the micro-op
queue, whose read side is the delivery port. The FTQ also sends run-ahead line
requests to the I-cache fill buffers. Recovery control owns every flush and
every restart.

::

   redirect, commit --> wh_recovery --> flush, restart to every unit
   wh_bpu (uBTB, BTB, history) --> wh_ftq --+--> wh_uop_cache ------------------------------------------+
                                            +--> wh_itlb + wh_icache --> wh_aligner --> wh_decoder ---+--> wh_uop_queue --> delivery
                                            +--> run-ahead --> wh_icache MSHRs --> AXI read

The TAGE and ITTAGE predictors, the return stacks and the call-graph
prefetcher are later work (see the README's known issues).

Units
-----

============== ============================================================ =================================
Unit           Job                                                          Storage
============== ============================================================ =================================
wh_bpu         uBTB, main BTB, global and path history, stages P1 to P3     BTB in RAM, uBTB in flops
wh_ftq         fetch blocks, four pointers, checkpoints, training dispatch  blocks in flops, metadata in RAM
wh_itlb        fully associative TLB, demand and prefetch ports, walker     flops
wh_icache      tags, data, probe tags, MSHRs, AXI manager, parity           RAMs, valid bits in flops
wh_aligner     predecode, boundaries, split instructions, early redirect    flops
wh_decoder     decode lanes, fusion                                         none
wh_uop_cache   decoded lines, lookup pipeline, line build, path switching   RAMs, valid bits in flops
wh_uop_queue   in-order output queue, one write port for both paths         flops
wh_recovery    redirect arbitration, FENCE.I, SFENCE.VMA, watchdog          flops
wh_ifu         top level                                                    none
============== ============================================================ =================================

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
micro-op cache              64 sets x 8 ways          32 sets x 4 ways
                            (4,096 micro-ops)         (1,024 micro-ops)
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
          written to the FTQ; BTB index sent to its RAM
P2        BTB tag match; an override where it disagrees with the uBTB
P3        placeholder for the direction predictor's override; metadata and
          checkpoint written to the FTQ once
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
cycle 5 on a micro-op cache hit and in cycle 9 on an I-cache hit.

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
  inside the previous block's last instruction is looked up 2 bytes in.
* A hit is cut at the current block's end. An end that falls inside a fused
  micro-op is a miss, because delivering the pair would run its second
  instruction twice and cutting it would lose the first.
* The offset of the next block is computed at every hit from the kept
  micro-ops (end of the last kept instruction minus the block's end), never
  from a flag fixed when the line was built, because one line serves blocks
  with different ends.
* Before the queue write, a predicted-taken slot must sit on a transfer of the
  predicted kind, and a direct transfer must have the predicted target.
  Otherwise the lookup is a miss. The micro-op path skips predecode, and the
  backend resolves only control transfers, so without this check a BTB entry
  trained by another process would deliver an ordinary instruction as a taken
  jump and the wrong path would commit.
* A block that needs more than one line looks them up one after another at
  the next instruction address.
* A line never holds an instruction that crosses a page. Its second half was
  translated separately, and an SFENCE.VMA would not reach it.

U0 cannot wait for U2 to learn where the next lookup starts, so it predicts
it. A 256-entry table, tagged with VA[14:9], gives the distance from a lookup
address to the next lookup, learned at every hit. A second table, filled from
the I-cache path, tells whether a block's first instruction starts 2 bytes in.
U3 writes an entry only when it continues the restart point. A wrong guess
costs a refetch at the restart point, which stays in micro-op mode.

Lines are built from the micro-ops that the I-cache path writes into the queue.
The physical page of each block comes from the translation seen at its lookup
on the I-cache path, kept for 16 blocks. A line starts at the first micro-op
of a block or right after a full line, so it begins where a lookup will ask
for it. It ends at the block end, when full, and before a page-crossing
instruction. A block with a fault micro-op is not built from that micro-op on.
A line whose tag matches a valid way (compared on an 8-bit fold held in flops)
is not installed again. Up to two lines close in a cycle and install one per
cycle.

Path switching
^^^^^^^^^^^^^^

=========== ============================= =====================================
Mode        Blocks go to                  Leaves when
=========== ============================= =====================================
I-cache     I-cache path; lookups count   UC_ENTER consecutive hits (0 acts as
            hits                          1): micro-op mode
probe       both paths                    the first block's lookup is written
                                          (a refetch into micro-op mode) or
                                          misses (I-cache)
micro-op    micro-op cache                a miss at the restart point, a parity
                                          error, a failed prediction check, an
                                          ITLB miss or fault, UC_EN cleared
=========== ============================= =====================================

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
before the restart point and ends after it is dropped with a refetch.

An override of a block in U0 or U1 rewrites it in place, as in the I-cache
stages. An override of a block in U2 drops the entry and refetches at the
restart point.

Inclusion and fences
^^^^^^^^^^^^^^^^^^^^

When an I-cache line loses its valid bit, ``uc_inval`` clears every line in
the micro-op cache sets of that line and of the line before it, which may hold
an instruction that ends in this one. A line being built in those sets is
dropped. FENCE.I clears every valid bit, also against an install in the same
cycle, and drops the line being built, so nothing delivered after a FENCE.I
comes from code cached before it.

A parity error invalidates the way (tag) or line (data), logs a UC_PARITY
record with the physical address of the lookup, and the lookup misses.
Parity is checked while PARITY_EN is set. UOPS_UC counts the micro-ops written
from the micro-op path.

Recovery and watchdog
~~~~~~~~~~~~~~~~~~~~~

FENCE.I clears the I-cache and micro-op cache valid bits, marks busy MSHRs
stale and empties the run-ahead filter. SFENCE.VMA drops the matching ITLB entries and discards an
in-flight walk's response. Both then redirect like any backend redirect.

The watchdog counts cycles in which nothing is delivered while something is
owed (the fetch pointer is behind the BPU pointer, the aligner holds a
parcel, or the micro-op path holds a lookup or a pending refetch), the
micro-op queue has room, and nothing legitimate is pending: no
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
micro-op cache parity          way or line invalidated, delivery goes on    yes
                               from the I-cache at the restart point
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

The TAGE and ITTAGE predictors, the return stacks and the call-graph
prefetcher are later work. The reviews of the plan settled rules that they
must follow, and we keep them here so that the units are built to them.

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
