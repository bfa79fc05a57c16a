Wetterhorn-IFU interface specification
======================================

Wetterhorn-IFU is an RV64GC instruction front end. The backend sends it
redirects and commits, and it returns micro-ops in program order. It fetches
code over an AXI4 read port and translates addresses through an external page
walker. This note gives everything that can be seen at its ports, so that the
block can be verified without its RTL.

Two builds ship. The large build delivers up to 8 micro-ops per cycle and
decodes 6 instructions per cycle; the small build delivers 4 and decodes 3.
The build is chosen by the configuration parameter ``CFG`` of ``wh_ifu``
(``WH_CFG_LARGE`` or ``WH_CFG_SMALL`` in ``wh_pkg``). The file lists
``rtl/wh_ifu_large.f`` and ``rtl/wh_ifu_small.f`` select the default.

Ports
-----

All ports are synchronous to ``clk``. The structs are defined in ``wh_pkg`` and
are type parameters of the top, with the package types as defaults.

================== ====== ===================== ==============================================
Port               Dir    Type                  Use
================== ====== ===================== ==============================================
clk                in     logic                 the only clock
rst_n              in     logic                 asynchronous reset, active low
boot_pc            in     [63:0]                first fetch address after reset
apb_req            in     wh_apb_req_t          APB4 slave request (PSEL, PENABLE, PWRITE, ...)
apb_rsp            out    wh_apb_rsp_t          PREADY, PRDATA, PSLVERR
m_axi_arvalid      out    logic                 AXI4 read address valid
m_axi_arready      in     logic                 AXI4 read address ready
m_axi_ar           out    wh_axi_ar_t           ARID, ARADDR, ARLEN, ARSIZE, ARBURST, ARCACHE, ARPROT
m_axi_rvalid       in     logic                 AXI4 read data valid
m_axi_rready       out    logic                 AXI4 read data ready
m_axi_r            in     wh_axi_r_t            RID, RDATA, RRESP, RLAST
deliver_valid      out    [DELIVER_W-1:0]       valid per delivery slot
deliver_uop        out    wh_uop_t [DELIVER_W]  micro-ops, slot 0 oldest
deliver_ready      in     logic                 the backend takes the whole group
redirect_valid     in     logic                 one redirect in this cycle
redirect           in     wh_redirect_t         cause, block, offset, target, mode
commit_valid       in     logic                 a commit in this cycle
commit             in     wh_commit_t           youngest fully committed FTQ block
walk_req_valid     out    logic                 page walk request
walk_req_ready     in     logic                 the walker takes the request
walk_req           out    wh_walk_req_t         VPN, ASID, mode, root PPN
walk_rsp_valid     in     logic                 walk response, one cycle
walk_rsp           in     wh_walk_rsp_t         leaf PTE fields, level, faults
err_irq            out    logic                 unread error-log record, while enabled
================== ====== ===================== ==============================================

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer. We number the rising edges of ``clk`` after ``rst_n`` rises from
1, and call the cycle after edge n cycle n. The synchronizer releases the
internal reset in cycle 2, and the state of the block first changes at edge 3.
While ``rst_n`` is low and until cycle 2 ends, no port starts or accepts a
transfer: ``m_axi_arvalid``, ``m_axi_rready``, every ``deliver_valid`` bit,
``walk_req_valid`` and ``apb_rsp.pready`` are low, also before the first clock
edge. Cycle 2 is taken by the boot restart, so a redirect, commit, walker
response or APB access presented before cycle 3 is ignored. From cycle 3 on
every port works normally, and ``m_axi_rready`` is high. The AXI peer and the walker are reset with the block, so nothing they
return after reset belongs to a request made before it.

The block is one reset domain. After reset, fetch starts at ``boot_pc`` in
M-mode with bare translation, and every cache, predictor and buffer is empty.
The predictor RAMs are cleared by a sweep that runs for a few thousand cycles
after reset. Fetch does not wait for it; prediction is simply weaker meanwhile.

Micro-op delivery
-----------------

The block presents up to ``DELIVER_W`` micro-ops per cycle in program order,
slot 0 oldest, with the valid bits contiguous from slot 0. All valid slots
transfer together when ``deliver_valid[0]`` and ``deliver_ready`` are high.
While a group waits, its valid slots keep their micro-ops, and later slots may
become valid as the queue fills behind them. Only a redirect drops the group.

In a cycle in which ``redirect_valid`` is high nothing transfers, whatever
``deliver_ready`` is, and every micro-op not yet transferred is dropped. The
first micro-op after a redirect is the instruction at its target. Micro-ops
are speculative. After a mispredict the backend discards the wrong-path
micro-ops it holds itself.

Micro-ops come from the I-cache path or, while UC_EN is set, from the
micro-op cache. Both give the same struct for the same instruction and
prediction, so the stream does not show which path delivered it, apart from
timing and the UOPS_IC and UOPS_UC counters. The first micro-op after a
redirect is at the delivery port in cycle 5 when its block hits the micro-op
cache, and in cycle 9 when it hits the I-cache (the redirect in cycle 0). A
micro-op cache hit takes cycle 6 when the branch predictor revises the
block's end in its third stage, or when the block's prediction disagrees with
the cached code after its first instruction.

Micro-op format
~~~~~~~~~~~~~~~

``wh_uop_t`` describes one instruction, or a fused pair of adjacent
instructions. Every field is defined for every micro-op, so a checker can
compare whole structs.

=========== ================================================================
Field       Content
=========== ================================================================
pc          address of the first parcel of the (first) instruction, low 48 bits
ftq_ptr     FTQ block that holds the first parcel, ``{wrap, index}`` (see below)
ftq_off     byte offset of ``pc`` in that block
len         2 or 4, or the sum of a fused pair
rvc         the first instruction is compressed
fused, fuse a fused pair and its idiom (``FUSE_NONE`` otherwise)
op          code of the instruction (of its expansion, if compressed)
op2         code of the second instruction of a fused pair, else ``OP_ILLEGAL``
rd, rs1-3   ``{valid, fp, idx}`` register specifiers
imm         64-bit immediate
rm          rounding-mode field of FP instructions that have one
aq, rl      ordering bits of LR, SC and AMOs
cfi         kind of control transfer
target      encoded target of a direct transfer
pred_taken  the front end predicted this transfer taken
pred_npc    predicted address of the next instruction
exc_valid   the micro-op carries an exception
exc_cause   1 (access fault), 2 (illegal instruction) or 12 (page fault);
            0 when ``exc_valid`` is clear
tval        trap value
instr       raw bits of the first instruction, compressed ones zero-extended
=========== ================================================================

An instruction belongs to the block that holds its first parcel, even when its
second parcel was fetched with the next block. After an early redirect of the
front end at an instruction split across a page end, the block that holds
its second parcel stays in the FTQ, so the micro-ops of the redirect target
carry the pointer after that block. ``ftq_ptr`` has 7 bits in both builds,
the wrap bit above the index. The index counts from 0 to the FTQ size minus 1
and then returns to 0 with the wrap bit inverted.

Registers. A source is valid when the instruction reads that operand by its
format, a read of ``x0`` included (valid with index 0). ``rd`` is valid when
the instruction writes a destination, except that an integer destination
``x0`` gives ``rd.valid = 0``. ``fp`` marks the floating-point file. Fields that
are not valid are all zero.

============================================================ ============================
Instructions                                                 Registers
============================================================ ============================
integer R-type, branches, stores, SC, AMOs, SFENCE.VMA       rs1, rs2 (integer)
I-type, loads, JALR, LR, CSRRW, CSRRS, CSRRC                 rs1 (integer)
LUI, AUIPC, JAL, CSR immediate forms                         none as source
FENCE, FENCE.I, ECALL, EBREAK, MRET, SRET, WFI               no registers
FLW, FLD                                                     rd fp, rs1 integer
FSW, FSD                                                     rs1 integer, rs2 fp
FMADD, FMSUB, FNMSUB, FNMADD                                 rd, rs1, rs2, rs3 fp
FADD, FSUB, FMUL, FDIV, FSGNJ*, FMIN, FMAX                   rd, rs1, rs2 fp
FSQRT, FCVT.S.D, FCVT.D.S                                    rd, rs1 fp
FEQ, FLT, FLE                                                rd integer, rs1, rs2 fp
FCLASS, FMV.X.W, FMV.X.D, FCVT.{W,WU,L,LU}.{S,D}             rd integer, rs1 fp
FMV.W.X, FMV.D.X, FCVT.{S,D}.{W,WU,L,LU}                     rd fp, rs1 integer
============================================================ ============================

Immediates. ``imm`` is the sign-extended immediate of the format: I for loads
(FLW and FLD included), OP-IMM, JALR and ADDIW; S for stores (FSW and FSD
included); the byte offset for branches and JAL; the value
``imm[31:12] << 12``, sign-extended, for LUI and AUIPC. Shifts by an
immediate carry the shift amount, zero-extended. CSR instructions carry the
CSR address in ``imm[11:0]`` and the 5-bit immediate of the immediate forms in
``imm[16:12]`` (zero for the register forms). FENCE carries ``instr[31:20]``
zero-extended. Every other instruction, R-type, AMO and FP included, has
``imm = 0``. A compressed instruction carries the immediate of its expansion.

``rm`` is ``instr[14:12]`` for FADD, FSUB, FMUL, FDIV, FSQRT, the FMADD family
and every FCVT, and zero otherwise. ``aq`` and ``rl`` are ``instr[26]`` and
``instr[25]`` for LR, SC and AMOs, and zero otherwise.

Control transfers. We use the return-address hints of the ISA, with
``link(r)`` true for ``x1`` and ``x5``.

================================================ =============
Instruction                                      cfi
================================================ =============
conditional branch                               CFI_BRANCH
JAL, C.J with ``link(rd)``                       CFI_CALL
JAL, C.J otherwise                               CFI_JUMP
JALR with ``link(rd)``, ``link(rs1)``, rd != rs1 CFI_CORET
JALR with ``link(rd)`` otherwise                 CFI_ICALL
JALR with ``link(rs1)`` and not ``link(rd)``     CFI_RET
other JALR                                       CFI_IND
anything else                                    CFI_NONE
================================================ =============

A compressed instruction is classified by its expansion (C.JR rs1 is
``JALR x0, 0(rs1)``, C.JALR rs1 is ``JALR x1, 0(rs1)``).

``target`` is ``pc + offset`` (low 48 bits) for branches and JAL and zero
otherwise. ``pred_taken`` is set when the front end predicted this
instruction as the taken transfer that ends its block. ``pred_npc`` is the
predicted target when ``pred_taken`` is set and ``pc + len`` otherwise.
The backend resolves a control transfer by comparing ``pred_npc`` with the
real next address.

Illegal instructions. An encoding that RV64IMAFDC, Zicsr, Zifencei and the
privileged instructions MRET, SRET, WFI and SFENCE.VMA do not define, or that
the ISA manual calls reserved, is illegal. This includes the all-zero parcel,
C.ADDI4SPN with a zero immediate, C.LWSP and C.LDSP with ``rd = x0``,
C.ADDI16SP with a zero immediate, C.LUI with a zero immediate, C.JR with
``rs1 = x0``, C.ADDIW with ``rd = x0``, compressed encodings that exist only in
RV32 or RV128, W-form shifts with ``shamt[5]`` set, and FP instructions whose
static rounding mode is 5 or 6. A parcel that opens a 48-bit or longer
encoding is an illegal 4-byte instruction. HINT encodings are legal and decode
as their base instruction, and the reserved fields of FENCE and FENCE.I are
ignored, as the ISA manual says. CSR addresses are not checked. An illegal instruction gives
``exc_valid``, cause 2, ``tval`` equal to its raw bits, ``op = OP_ILLEGAL``, no
registers, ``imm = 0``, ``cfi = CFI_NONE``, ``target = 0``, ``pred_taken = 0`` and
``pred_npc = pc + len``.

Fetch faults. A page fault (cause 12) or access fault (cause 1) on a fetch
gives a micro-op with ``op = OP_ILLEGAL``, ``instr = 0``, ``rvc = 0``, no registers,
``imm = 0``, ``cfi = CFI_NONE``, ``target = 0``, ``pred_taken = 0`` and
``pred_npc = pc + len``. ``len`` is 2 when the first parcel faulted and 4 when
only the second parcel of a 32-bit instruction did. ``tval`` is the address of
the parcel that faulted: ``pc``, or ``pc + 2`` for the second parcel. The
48-bit address is sign-extended from bit 47 under Sv39 or Sv48 and
zero-extended in bare translation (M-mode, or ``satp`` in bare mode). The one
exception is a fetch address that does not fit 48 bits (see Redirects), whose
fault carries the full 64-bit address. Nothing more of the block is delivered
after a micro-op with a fetch fault, and the next micro-op starts a later
block.

Fusion
~~~~~~

Two instructions fuse into one micro-op when they sit in adjacent lanes of
one decode group and in the same FTQ block, neither carries an exception, and
together they match one of the idioms below, on their expanded forms. Pairs
are formed from lane 0 upwards, and the second instruction of a pair does not
start another. An instruction split across the end of its block and the
instruction after it never fuse, since the second one belongs to the next
block. Whether an adjacent pair lands in one decode group depends on
timing, so an unfused pair that could have fused is correct too.

In the table ``rd1`` is the first instruction's destination, which must not be
``x0``, and ``sum`` is the 64-bit sum of both sign-extended immediates.

=============== ======================================== ========================================
Idiom           Pair                                     Micro-op
=============== ======================================== ========================================
LUI_ADDI        LUI rd1; ADDI rd1, rd1, i                op LUI, op2 ADDI, rd, imm = sum
AUIPC_ADDI      AUIPC rd1; ADDI rd1, rd1, i              op AUIPC, op2 ADDI, rd, imm = sum
AUIPC_JALR      AUIPC rd1; JALR rd1, i(rd1)              op AUIPC, op2 JALR, rd, imm = sum,
                                                         target = pc + sum, cfi CALL or JUMP
AUIPC_LOAD      AUIPC rd1; LB..LD, LBU..LWU rd1, i(rd1)  op AUIPC, op2 the load, rd, imm = sum
SLLI_ADD        SLLI rd1, a, s; ADD rd1, rd1, b          op SLLI, op2 ADD, rd, rs1 = a, rs2 = b,
                (or ADD rd1, b, rd1), b != rd1           imm = s
SLT_BRANCH      SLT, SLTU, SLTI or SLTIU rd1;            op the compare, op2 the branch, rd = rd1,
                BEQ or BNE rd1, x0 (either order)        sources of the compare, imm of the
                                                         compare (0 for SLT, SLTU), target of the
                                                         branch, cfi CFI_BRANCH
=============== ======================================== ========================================

AUIPC_JALR gives ``CFI_CALL`` when ``rd1`` is ``x1`` or ``x5`` and ``CFI_JUMP``
otherwise, and its target has bit 0 cleared, as JALR's has. The idioms with no source listed have no valid source. A fused
micro-op takes ``pc``, ``ftq_off``, ``rvc`` and ``instr`` from the first
instruction, has ``len`` equal to the sum, takes ``pred_taken`` and
``pred_npc`` from the second, and has ``rm``, ``aq``, ``rl``, ``exc_valid`` and
``tval`` zero. Its ``cfi`` is ``CFI_NONE`` unless the idiom is a control
transfer.

Redirects
---------

The backend sends at most one redirect per cycle as a one-cycle pulse of
``redirect_valid``. Every redirect names an FTQ block and a byte offset taken
from the micro-ops the block delivered, gives the address where fetch resumes,
and carries the privilege and ``satp`` in force from that address on. The
front end keeps them until the next redirect. A change of either is always
followed by a redirect.

===================== ========================== =============================================
Cause                 Raised                     ftq_ptr, ftq_off
===================== ========================== =============================================
RD_MISPREDICT         at execute                 the mispredicted transfer
RD_TRAP               at commit                  the trapping instruction, or the instruction
                                                 at which an interrupt is taken
RD_XRET               at commit                  the instruction after the xRET
RD_FENCE_I            at commit                  the instruction after the FENCE.I
RD_SFENCE_VMA         at commit                  the instruction after the SFENCE.VMA
RD_REFETCH            at commit                  the first instruction to fetch again
===================== ========================== =============================================

"The instruction after" X is named by X's ``ftq_ptr`` and ``ftq_off + len``,
which may equal the length of the block. A mispredict gives ``taken`` (actual
direction), ``cfi`` (actual kind) and ``len`` of the transfer, and ``target``
is the correct next address. A mispredict of a fused AUIPC_JALR names the
fused micro-op, with its ``ftq_off`` and ``len``. A commit-time redirect gives
``cfi = CFI_NONE``. A mispredict is sent only for a transfer whose
``pred_npc`` was wrong.

For a commit-time redirect everything before the named instruction has
committed, and everything from it on is discarded. With a nonzero offset, the
named block retires through the redirect.

``target`` has 64 bits and fetch uses its low 48. A target that does not fit
48 bits (bits 63:48 not zero in bare translation, not copies of bit 47 under
Sv39 or Sv48) is fetched as a fault: an access fault in bare translation and a
page fault otherwise, with ``tval`` equal to the 64-bit target. Under Sv39 an
address whose bits 47:38 are not all equal is a page fault.

The rule holds for every fetch address, the fall-through of straight code
included. Code that runs off the last bare page faults at ``pc`` 0 with
``tval`` ``0x1_0000_0000_0000``, and code that runs off the top of the lower
half under Sv48 faults at ``pc`` ``0x8000_0000_0000`` with ``tval``
``0x0000_8000_0000_0000``.

RD_FENCE_I makes fetch see every store made before it. Nothing delivered
after the redirect comes from code cached before it. RD_SFENCE_VMA carries the
operands of the instruction: ``sfence_va_valid`` and ``sfence_va`` when rs1 is
not ``x0``, ``sfence_asid_valid`` and ``sfence_asid`` when rs2 is not ``x0``.
Translations are then dropped as the ISA specifies (all; by ASID except global
ones; by address; or both).

Redirect latency
~~~~~~~~~~~~~~~~

The requirements allow 6 cycles from a redirect to the first micro-op on a
micro-op cache hit and 10 on an I-cache hit, both with an ITLB hit. We count
from the cycle in which ``redirect_valid`` is high to the first later cycle
with ``deliver_valid[0]`` high, so the cycles given under Micro-op delivery
meet them. The testbench applies both limits to every redirect of every
top-level test that it can classify. Both limits assume an FTQ entry is free
for the target's block. While every entry holds an older block, the target
waits for one to retire and train. A redirect that may meet a full FTQ is
left out of both classes, because the ports do not show when training frees
an entry. We take a block to hold its entry until a younger block is named at
the commit port and the older retired blocks have freed theirs at one a cycle,
and the FTQ to be full when those blocks and the block where fetch resumes
(the named block after a commit-time redirect at offset zero, the next one
otherwise) outnumber its entries.

The return stack never delays a redirect. The redirecting call and a call or
co-routine return in the target's block push at once, however many calls in
flight the stack holds.

The ports do not show which path delivered a micro-op, and this specification
leaves the victim choice of every cache and of the ITLB open. A redirect is
therefore classified when it arrives, from what the ports have shown since
reset, and a hit is claimed only where no victim choice could have removed
the code. A line counts against its set from ARVALID, whether or not the fill
succeeds, because the fill reserves a way before the address transfers.

The target's page is translated when one of these holds:

- Translation is bare (M-mode, or ``satp`` in bare mode).
- A walk for the page returned a leaf that is valid, executable, accessed,
  aligned and of the right privilege for the current mode, in the current
  address space or global. No SFENCE.VMA has dropped it by the ISA rules, no
  later install overlapped it, and the ITLB has never had to hold more pages
  than it has entries since the last SFENCE.VMA that dropped everything.

Neither class holds RD_FENCE_I, which empties both caches, or a target that
does not fit 48 bits. A redirect is a micro-op cache hit when the target's
page is translated, UC_EN is set, and a line keyed at the target must still
be held:

- A block started at the target at the delivery port, its first instruction
  does not cross a page, and it held no micro-op with an exception. The
  target translated to the same physical address then as it does now, since
  lines are keyed by physical address. No walk of the target's page was
  requested between the redirect before that block and the block, because a
  block whose micro-op cache lookup met an ITLB miss has no physical page in
  the line build and is not built in that pass.
- A micro-op of a later block was presented before the next redirect, so the
  line closed, and no redirect that discards the block came within 6 cycles
  of it. The line build runs behind the queue, and this specification does
  not give its timing, so we also take the line as installed only 8 cycles
  after that micro-op.
- Since then UC_EN stayed set and there was no FENCE.I, no reset and no RAM
  bit flip, and no SFENCE.VMA if the block was fetched under translation.
- The target's micro-op cache set has seen at most ``uc_ways`` line starts
  since the last FENCE.I or reset. The target's micro-op cache set is
  VA[11:6] in the large build and VA[10:6] in the small one. Every first
  micro-op of a block and every micro-op after a full line counts, whichever
  path delivered it.
- No I-cache set whose lines clear that micro-op cache set on eviction (the
  same index and the next, modulo ``uc_sets``) has held more than ``ic_ways``
  lines since the last FENCE.I or reset.

Otherwise it is an I-cache hit when the target's page is translated and the
following hold for the target's line, and for the next line when the target
lies in the upper 32 bytes of its line (the block read spans both, and the
next line's page must be translated too):

- A burst issued after the last FENCE.I filled the line with OKAY on both
  beats, and the testbench has flipped no RAM bit since.
- Its I-cache set has held at most ``ic_ways`` lines since the last FENCE.I
  or reset. Once a translated fetch may have filled, every set with the same
  page-offset index bits counts, because fills carry physical addresses.

A classified redirect gives no sample when another redirect or reset comes
before its first micro-op, or when the first micro-op carries a fetch fault,
since faults are never cached. An I-cache hit also gives none when a fill beat
is written into the target's set (by page-offset index) before the first
micro-op, because a lookup that meets a fill into its row waits for the fill.

Every other redirect is not classified. These are redirects whose target line
was never filled, was filled before a FENCE.I, may have been evicted or saw a
RAM bit flip, whose page may not be in the ITLB, whose target does not fit
48 bits, that may meet a full FTQ, RD_FENCE_I itself, and redirects in reset.
Backpressure at the delivery port does not matter, because the redirect
empties the micro-op queue and ``deliver_valid[0]`` does not wait for
``deliver_ready``. Exception redirects (RD_TRAP) and the other
causes are classified like mispredicts.

Micro-ops that are written into the queue and flushed before they reach the
port are not seen, so the lines they start do not count against a set. A
target in a micro-op cache set near ``uc_ways`` line starts may therefore be
taken as held when it is not.

Commit
------

The commit port is retire-through. ``commit.ftq_ptr`` names the youngest FTQ
block all of whose instructions have committed, and every older block retires
with it. The pointer never moves backwards. A block can hold no instruction
start at all (a 2-byte block at a page end whose only parcel completes the
previous block's instruction), so the backend may name block ``j-1`` as soon as
an instruction of block ``j`` commits. Commits may be sent in the cycle of a
redirect. A commit naming a block that the same cycle's redirect discards is
not allowed.

Page walker
-----------

At most one walk is outstanding. ``walk_req_valid`` stays low while a walk
is outstanding, so the walker may hold ``walk_req_ready`` high. A request
transfers when ``walk_req_valid`` and ``walk_req_ready`` are both high, and
the walker returns exactly one response for it, any number of cycles later,
as a one-cycle ``walk_rsp_valid`` pulse. The request carries the VPN, the
ASID, the translation mode and the root page number from ``satp``.

The response gives the leaf PTE fields, its ``level`` (0 for 4 KB, 1 for 2 MB,
2 for 1 GB, 3 for 512 GB pages), ``page_fault`` for an invalid or malformed
walk and ``access_fault`` for a PMA or PMP fault during the walk. The front end
then checks that the page is executable and accessed, that U pages are not
executed in S-mode and only U pages in U-mode, and that a superpage's low PPN
bits are zero. A failed check is a page fault. A walker ``access_fault`` is an
access fault.

Faulting translations are not cached, so a later fetch of the same page walks
again. SFENCE.VMA discards the response of a walk in flight, and fetch walks
again. Prefetches never start a walk.

The privileged architecture leaves the result unspecified when software maps
one page as global in one address space and non-global in another, or
changes a page's size without SFENCE.VMA. The front end still gives one
defined translation, and the most recent walk wins:

- Installing a translation removes every held translation whose page
  overlaps it in an address space where both apply, that is, either one is
  global or both have the same ASID.
- A lookup therefore matches at most one held translation. It returns the
  most recently walked translation that covers the address and applies to the
  current ASID, or it misses and walks again.

AXI4 read manager
-----------------

Only the AR and R channels exist. Each line fill is one burst.

============ =========================================================
Signal       Value
============ =========================================================
ARID         number of the fill buffer (MSHR) that owns the fill
ARADDR       64-byte aligned physical address of the line
ARLEN        1 (two beats)
ARSIZE       5 (32 bytes a beat)
ARBURST      INCR
ARCACHE      4'b1111
ARPROT       {1 (instruction), 0 (secure), 1 in M- or S-mode else 0}
============ =========================================================

The large build has 16 fill buffers (IDs 0 to 15) and the small build 8. Each
ID has at most one burst outstanding. The first beat carries bytes 0 to 31 of
the line. Beats of different IDs may interleave and return in any order.
``m_axi_rready`` is high whenever the block is out of reset.

An SLVERR or DECERR on either beat of a fill leaves the line uncached. If a
fetch needed the line, the instruction whose first parcel lies in it, or the
32-bit instruction whose second parcel does, is delivered as an access fault
with ``tval`` equal to that parcel's address. A fill that no fetch needed (a
run-ahead or prefetch fill) is only logged.

Requests that meet
------------------

============================================== ================================================
Case                                           Outcome
============================================== ================================================
Fetch misses a line that a fill is bringing    It waits for that fill. No second burst is
                                               issued, and no two bursts are ever outstanding
                                               for one line.
Two misses to one set                          Each takes its own way. When every way of the
                                               set waits on a fill, the later miss waits.
FENCE.I with fills in flight                   The fills complete on AXI but nothing from them
                                               is cached or delivered. A fetch of such a line
                                               issues a new burst after the old one ends.
SFENCE.VMA with a walk in flight               The response is discarded and fetch walks again.
SFENCE.VMA during a page-crossing fetch        The part of the instruction not yet translated
                                               uses the new translation.
Redirect in the cycle a fill lands             The fill is cached (or, with a parity or bus
                                               error, dropped as usual). The redirect target is
                                               fetched normally.
I-cache data parity error                      The line is dropped and fetched again. The
                                               delivered stream does not change.
I-cache tag parity error                       That way counts as a miss.
I-cache line found in two ways                 Both ways are dropped and the line is fetched
                                               again, with an IC_TAG_PARITY record. The
                                               delivered stream does not change.
Micro-op cache line found in two ways          Both ways are dropped and the block is
                                               delivered from the I-cache, with a UC_PARITY
                                               record. The delivered stream does not change.
Redirect and commit in one cycle               Both take effect.
Demand miss while run-ahead fills hold every   The demand takes the first fill buffer that
fill buffer                                    frees; run-ahead requests wait behind it.
Fill buffer made stale by FENCE.I              Its ID is not reused until both of its beats
                                               have returned.
============================================== ================================================

Watchdog
--------

The watchdog restarts fetch when delivery has stopped for no reason. It counts
cycles in which the front end owes micro-ops (it holds predicted blocks not
yet fetched or the first half of an instruction, or it has taken a refetch or
early redirect of its own and no micro-op has entered the queue since), the
micro-op queue has room, and nothing enters or leaves the queue. When WD_EN is
set and the count reaches the limit, the watchdog logs a WATCHDOG record,
counts it, and restarts fetch at the next instruction owed to the micro-op
queue.

In each cycle the count does one of three things:

- It starts again from zero when nothing is owed, the queue is full, a
  micro-op enters or leaves the queue, or WD_EN is clear, and in the cycle of
  a redirect and of a watchdog restart. Refetches and early redirects that
  fetch takes from its own predecode or micro-op cache leave it counting,
  because the instruction of an early redirect enters the queue soon after
  unless fetch has stopped.
- It pauses, keeping its value, while fetch waits on a fill or a walk, and
  while the FTQ is full or the BPU holds a call for a free return-stack slot,
  and every block in the FTQ has been fetched.
- Otherwise it goes up by one.

The limit is WD_LIMIT, raised to a floor given in the register fields. A
restart reaches the micro-op queue in fewer counted cycles than the floor, so
fetch makes progress at every limit. A restart never changes the delivered
stream, and a small limit costs bandwidth, not correctness.

Registers
---------

The register block is an APB4 slave on ``clk`` with a 4 KB space
(``paddr[11:0]``) and 32-bit data. It holds the enables and settings of the
front end, a small error log that drives ``err_irq``, and event counters. The C
header ``sw/wh_ifu_regs.h`` gives the same map.

APB4 transfers
~~~~~~~~~~~~~~

We decode and read a transfer in its setup phase, so every access phase ends
in its first cycle with ``PREADY`` high. Address bits 1:0 are ignored, as are
``PPROT`` and, on reads, ``PSTRB``. A write changes only the byte lanes whose
``PSTRB`` bit is set.

- A read returns the value the register holds in the setup cycle.
- A write takes effect at the clock edge that ends its access phase. The
  ``settings`` outputs show it from the next cycle on.
- Reserved bits read as zero, and writes to them are ignored. The
  write-only registers read as zero.
- ``PSLVERR`` is raised with ``PREADY`` for an address outside the map and for
  a write to a read-only register. Such a write changes nothing, and such a
  read returns zero.

``PREADY`` stays low, and the slave sees no transfer, until the ports open in
cycle 3 (see Reset). A setup phase in cycle 3 or later completes without a
wait state. An access phase that already stands when the ports open is
decoded in cycle 3 and completes in cycle 4, with one wait state.

Register map
~~~~~~~~~~~~

======== ================ ====== ===========================================
Offset   Name             Access Content
======== ================ ====== ===========================================
0x000    ID               RO     ``0x57480100``: ``"WH"``, version 1.0
0x004    BUILD            RO     widths of this build
0x010    CTRL             RW     enables
0x014    WD_LIMIT         RW     watchdog limit in cycles
0x018    UC_ENTER         RW     micro-op cache hits before the path switches
0x01C    PF_CAP           RW     MSHRs open to call-graph prefetches
0x020    THR_WINDOW       RW     prefetch throttle window
0x024    THR_LEVEL        RW     prefetch throttle thresholds
0x028    CGP_LOOKAHEAD    RW     call-graph walker distance
0x040    ERR_STATUS       RO     records held, overflow
0x044    ERR_CMD          WO     pop the oldest record, clear the overflow
0x048    ERR_DROPPED      RO     events lost to a full log
0x050    ERR_INFO         RO     oldest record: kind and repeats
0x054    ERR_ADDR_LO      RO     oldest record: address bits 31:0
0x058    ERR_ADDR_HI      RO     oldest record: address bits 47:32
0x080    CNT_CLEAR        WO     clear chosen counters
0x100    CNT_n_LO         RO     counter n bits 31:0, at 0x100 + 8n
0x104    CNT_n_HI         RO     counter n bits 47:32, at 0x104 + 8n
======== ================ ====== ===========================================

Every other offset is unmapped, and counters exist for n from 0 to 11 only
(up to offset 0x15C).

Fields
~~~~~~

=============== ======= =========== =============================================
Register        Bits    Reset       Field
=============== ======= =========== =============================================
BUILD           7:0                 FETCH_BYTES, fetch window in bytes
BUILD           11:8                DECODE_W, instructions decoded per cycle
BUILD           15:12               DELIVER_W, micro-ops delivered per cycle
BUILD           23:16               PF_CAP_MAX, the build's call-graph MSHR cap
CTRL            0       1           UC_EN, micro-op cache; 0 delivers from the
                                    I-cache path only
CTRL            1       1           CGP_EN, call-graph prefetcher
CTRL            2       1           FTQ_PF_EN, FTQ run-ahead
CTRL            3       1           TAGE_EN
CTRL            4       1           ITTAGE_EN
CTRL            5       1           PARITY_EN, parity checking
CTRL            6       1           WD_EN, watchdog
CTRL            7       1           IRQ_EN, error interrupt
CTRL            8       1           RAS_EN, return stack
WD_LIMIT        15:0    1024        LIMIT, in cycles; values below 64 act
                                    as 64
UC_ENTER        3:0     4           HITS, consecutive lookup hits on the I-cache
                                    path before micro-op mode; 0 acts as 1.
                                    Not counted on the return after a miss
                                    at the last parcel of a page
PF_CAP          7:0     PF_CAP_MAX  CAP
THR_WINDOW      15:0    256         WINDOW, throttle window
THR_LEVEL       15:0    64          LO, low throttle threshold
THR_LEVEL       31:16   192         HI, high throttle threshold
CGP_LOOKAHEAD   4:0     16          DIST, call sites the walker may run ahead
                                    of the BPU; values above the build's
                                    maximum (16 large, 8 small) act as the
                                    maximum
ERR_STATUS      2:0     0           HELD, records in the log (0 to 4)
ERR_STATUS      8       0           OVERFLOW, an event was dropped
ERR_CMD         0                   POP, write 1 to drop the oldest record
ERR_CMD         1                   CLEAR, write 1 to clear OVERFLOW and ERR_DROPPED
ERR_DROPPED     31:0    0           COUNT, saturates at 0xFFFFFFFF
ERR_INFO        3:0     0           KIND (``wh_err_kind_e``)
ERR_INFO        31:16   0           REPEATS, saturates at 0xFFFF
CNT_CLEAR       11:0                one bit per counter, write 1 to clear
=============== ======= =========== =============================================

BUILD reads ``0x00088620`` in the large build and ``0x00044310`` in the small
build. Everything is enabled after reset.

A write to PF_CAP stores the smaller of byte 0 and PF_CAP_MAX, so a request
above the build's cap saturates to it (8 in the large build, 4 in the small
one). The throttle thresholds are not checked against each other or against
the window.

The throttle moves the number of fill buffers open to call-graph prefetches
between 1 and PF_CAP_MAX. A window closes after THR_WINDOW call-graph lines
have been either hit by a fetch for the first time or lost unused (a window of
0 acts as 1). If at least HI of them were hit, one more fill buffer opens, and
if fewer than LO were, one closes. The fill buffers open are the smaller of
that number and PF_CAP. The microarchitecture's "Call-graph prefetcher"
section gives the details.

Error log
~~~~~~~~~

The log holds up to four records of errors the front end recovered from. A
record has a kind, a 48-bit address and a repeat count.

=================== ===== ============================================ =====================
Kind                Value Event                                        Address
=================== ===== ============================================ =====================
IC_TAG_PARITY       1     tag parity error in a fetch lookup, or a     physical line address
                          line found in two ways
IC_DATA_PARITY      2     data parity error in a fetch lookup          physical line address
UC_PARITY           3     parity error in a micro-op cache lookup, or  physical address of
                          a line found in two ways                     the line's first
                                                                       instruction
DEMAND_BUS          4     SLVERR or DECERR on a fill that a fetch      physical line address
                          waited on, right path or wrong
PREFETCH_BUS        5     SLVERR or DECERR on a run-ahead or           physical line address
                          call-graph fill that no fetch waited on, or
                          on a fill made stale by FENCE.I
SHADOW_MISMATCH     6     a committed return whose target differs from virtual address of the
                          the committed call stack, once per unwind    return instruction
WATCHDOG            7     the watchdog restarted fetch                 0
=================== ===== ============================================ =====================

Line addresses are 64-byte aligned. A fill logs once, even when both of its
beats carry an error. An event reaches the log at most 12 cycles after the
lookup that caused it, or after the last R beat of the fill, and a read whose
setup phase comes later sees it. Events that arrive together are taken one at
a time, and each has one outcome:

- It merges into the newest record when kind and address are equal, and
  REPEATS of that record goes up by one.
- Otherwise it takes a new record with REPEATS zero, if the log has room.
- Otherwise it is dropped. OVERFLOW is set and ERR_DROPPED goes up by one.

No event is lost without being counted. ERR_INFO, ERR_ADDR_LO and ERR_ADDR_HI
show the oldest record, and they read as zero while the log is empty. Reading
them has no side effect. A POP written in the access phase of cycle a removes
the oldest record at the edge that ends cycle a. It applies before the events
logged at that edge, so such an event never merges into the popped record and
can use the room that the pop frees. A POP to an empty log does nothing.
CLEAR acts at the same edge, and events dropped at that edge count after it.

``err_irq`` is high in every cycle in which the log holds a record and IRQ_EN
is set, both as a read in that cycle would see them. It comes from a flop.

Shadow call stack
~~~~~~~~~~~~~~~~~

The front end keeps the call stack of the committed instruction stream. A
committed call (``CFI_CALL``, ``CFI_ICALL``) pushes its return address, the
address after the call. A committed return (``CFI_RET``) pops an entry and
compares it with the return's actual target. A co-routine return
(``CFI_CORET``) pops and compares, and then pushes its own return address.
This holds whether or not the transfer was predicted, including a call or
return whose target is the address after it. Calls and returns on discarded
paths have no effect, and neither does RAS_EN.

A return whose target differs from the popped entry logs one SHADOW_MISMATCH
record with the virtual address of the return, and SHADOW_MISMATCHES goes up
by one. The stack then resynchronizes without further records:

- If the target equals one of the three entries below the popped one, the
  entries above the matching one are dropped and the matching one is popped
  too, as an unwinding return would. The returns that follow are compared
  with the entries below it.
- Otherwise (a longjmp, for example) the entries left are unknown from the
  current depth down. Calls and returns above that depth are compared as
  usual. The first return that pops at that depth logs nothing and is looked
  for in all the remaining entries, nearest first. On a match the stack is cut
  below the matching entry and is known again. Without one it loses one more
  level and stays unknown.

A mismatch or a search that leaves no entry leaves the stack empty and known.
Entries pushed after a resynchronization are known. When an unwind to one of
the three entries below the popped one cuts the stack under the unknown depth,
the unknown depth moves down to the cut.

The stack holds the specification's 512 levels in the large build and 128 in
the small one. Deeper calls overwrite the oldest entries, and a return that
pops below the entries left is not compared and logs nothing.

A record follows the commit of the block that ends with the return, in
commit order. It does not follow within the 12 cycles of the other error
kinds, because the FTQ passes a retired block on for training only when a
younger block retires, and the training stream takes one block a cycle at
most. A longjmp search reads one RAM word (four entries) a cycle, so a search
of a full stack holds the training stream for up to 130 cycles in the large
build.

Event counters
~~~~~~~~~~~~~~

The counters are 48 bits wide and wrap. An event is counted at most 12 cycles
after it happens.

=== =========================== ===================================================
n   Counter                     Counts
=== =========================== ===================================================
0   BLOCKS                      fetch blocks predicted, wrong path included
1   UOPS_IC                     micro-ops written into the micro-op queue from the
                                I-cache path, at most DECODE_W a cycle
2   UOPS_UC                     micro-ops written into the micro-op queue from the
                                micro-op cache, at most DELIVER_W a cycle
3   DEMAND_MISSES               lines that a fetch missed and that started a fill
                                or joined one, at most two a cycle
4   PF_ISSUED                   run-ahead and call-graph fills sent on AR
5   PF_USED                     first fetch hits on lines that a run-ahead or
                                call-graph fill brought in
6   PF_DROPPED                  run-ahead and call-graph requests dropped by the
                                filter, the ITLB, the probe tags, the
                                fill-buffer match or a lack of fill buffers.
                                Drops in several stages of one cycle each
                                count, and past seven a cycle they are
                                counted in the cycles after.
7   MISPREDICTS                 RD_MISPREDICT redirects
8   SHADOW_MISMATCHES           SHADOW_MISMATCH events, one for each
9   WATCHDOG                    watchdog restarts, one for each WATCHDOG event
10  CGP_ISSUED                  call-graph fills sent on AR
11  CGP_USED                    first fetch hits on lines that a call-graph fill
                                brought in, and demand misses that merge into
                                a call-graph fill already sent on AR; at most
                                one a cycle
=== =========================== ===================================================

A read of CNT_n_LO returns bits 31:0 and, in the same setup cycle, copies bits
47:32 into the counter's own shadow. CNT_n_HI returns the shadow, so a 64-bit
read that takes the low word first is consistent. The shadow is zero after
reset and after a clear.

A CNT_CLEAR write in the access phase of cycle a zeroes the chosen counters
and their shadows at the edge that ends cycle a. Events presented before
cycle a that are not yet counted are discarded, and events from cycle a on
are counted.

Call-graph prefetcher unit
--------------------------

The unit bench drives ``wh_cgp`` alone. Its parameters are ``CFG``
(``WH_CFG_LARGE`` by default), the type ``line_req_t``
(``wh_cgp_req_t``), ``FQ_DEPTH``, the depth of the footprint queue (8), and
``PAIRS``, the line pairs a request may carry (2). Every port is synchronous to ``clk``, and the behaviour behind them is
given in the microarchitecture notes, section Call-graph prefetcher.

================== ======= =================== ===========================================
Port               Dir     Type                Use
================== ======= =================== ===========================================
clk                in      logic               clock
rst_n              in      logic               asynchronous reset, active low
enable             in      logic               CGP_EN; low empties the walker and issues
                                               nothing, learning goes on
fence_i            in      logic               FENCE.I, empties the walker
flush              in      wh_flush_t          a flush with ``valid``, ``all`` and
                                               ``src`` FL_BACKEND set empties the
                                               walker, any other is ignored
lookahead          in      [4:0]               CGP_LOOKAHEAD.DIST
call_pred_valid    in      logic               a call predicted at P3
call_pred          in      wh_call_pred_t      its return address, callee, and the
                                               caller frame's link, return address,
                                               call target and link below
restart            in      wh_restart_t        a restart of prediction; a backend one
                                               that is not at commit time restarts
                                               the walker
ras_ckpt_valid     in      logic               the return-stack checkpoint that a
                                               restart restores, a cycle after it
ras_ckpt           in      wh_ras_ckpt_t       its block start and top frame
ras_rd_valid       out     logic               a frame read on the return stack's
                                               walker port, at most one a cycle
ras_rd_frame       out     wh_ras_frame_t      the frame read
ras_rsp_valid      in      logic               the answer, the cycle after the read
ras_rsp            in      wh_ras_frame_rsp_t  return address, call target and frame
                                               below, or none (``found`` clear)
ras_restore_valid  in      logic               the return stack restored a checkpoint
ras_restore_alloc  in      [7:0]               its restored allocation pointer
train_valid        in      logic               a retired block
train_ready        out     logic               always high
train              in      wh_train_t          the retired block
cgp_valid          out     logic               a request for one to four lines
cgp_ready          in      logic               the I-cache takes it whole; a request
                                               taken in a FENCE.I or backend flush
                                               cycle is dropped
cgp_req            out     line_req_t          up to two 128-byte pairs (VA[47:7]) of
                                               one page, each with a mask of its
                                               lines, bit b for VA[6] = b
cgp_ev             in      wh_cgp_events_t     issued, used and unused events
throttle_window    in      [15:0]              THR_WINDOW.WINDOW
throttle_hi        in      [15:0]              THR_LEVEL.HI
throttle_lo        in      [15:0]              THR_LEVEL.LO
pf_cap_setting     in      [4:0]               PF_CAP.CAP
pf_cap             out     [4:0]               MSHRs open to the prefetch class
================== ======= =================== ===========================================

The figures a bench needs are:

=================================== ================ ================
Figure                              Large            Small
=================================== ================ ================
table rows x ways                   512 x 4          128 x 4
parts of a function, slots a part   4, 3             4, 3
set bits of ``key_of``              9                7
climb limit above the start call    16               8
walk number                         2 bits           2 bits
lookahead distance maximum, trail   16               8
lookahead stack                     8                4
footprint queue                     8                8
learning frames                     16               16
learning record queue               4                4
calls a placeholder absorbs         2                2
aging of useful bits                1 miss in 8      1 miss in 8
reset sweep                         512 cycles       128 cycles
=================================== ================ ================

A request stays on ``cgp_req`` until taken, unless the walker is emptied.
Lines of one footprint are sent lowest first, up to two pairs at a time
(a second pair only when it is the first one's next pair in the same page),
and footprints in walk order. A mask never names a line outside its footprint.
