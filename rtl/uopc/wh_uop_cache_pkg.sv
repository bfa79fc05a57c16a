// Line format and helpers of the micro-op cache.
package wh_uop_cache_pkg;
  import wh_pkg::*;

  localparam int unsigned REL_W = 6;  // byte offset of a micro-op from the line's first instruction
  localparam int unsigned SLOT_CNT_W = 4;

  typedef logic [BLOCK_OFF_W:0] uc_off_t;

  typedef enum logic [1:0] {
    MODE_IC       = 2'd0,  // blocks go to the I-cache path, lookups count hits
    MODE_PROBE    = 2'd1,  // after a backend redirect, blocks go to both paths
    MODE_HANDOVER = 2'd2,  // the probe hit; refetch at the restart point
    MODE_UC       = 2'd3   // blocks go to the micro-op path
  } uc_mode_e;

  // Next position tables, indexed by VA[8:1] and tagged with VA[14:9]
  localparam int unsigned NEXT_IDX_W = 8;
  localparam int unsigned NEXT_TAG_W = 6;

  // One stored micro-op. The address fields are rebuilt at delivery from the
  // lookup address, so a line serves every virtual alias of its code.
  typedef struct packed {
    logic [REL_W-1:0] rel;
    logic [3:0]       len;
    logic             rvc;
    logic             fused;
    wh_fuse_e         fuse;
    wh_op_e           op;
    wh_op_e           op2;
    wh_reg_t          rd;
    wh_reg_t          rs1;
    wh_reg_t          rs2;
    wh_reg_t          rs3;
    logic [XLEN-1:0]  imm;
    logic [2:0]       rm;
    logic             aq;
    logic             rl;
    wh_cfi_e          cfi;
    logic             tgt_rel;  // target is cfi_pc + delta, else zero
    logic [VA_W-1:0]  delta;    // target minus the address of the transfer
    logic [31:0]      instr;
  } uc_uop_t;

  typedef struct packed {
    logic    par;  // even parity over the slot
    uc_uop_t uop;
  } uc_slot_t;

  typedef struct packed {
    logic cnt_par;
    logic [SLOT_CNT_W-1:0] cnt;
  } uc_head_t;

  // Micro-ops in a line, the most the count field holds
  localparam int unsigned UC_SLOTS = 8;
  localparam int unsigned UC_CNT_W = $clog2(UC_SLOTS + 1);

  // One micro-op of a line read in U2, with its addresses rebuilt
  typedef struct packed {
    uc_uop_t uop;
    uc_off_t start;  // offset in the block
    logic pred;  // the block's predicted transfer
    logic redirect;  // direct transfer that redirects early, the last kept
    logic [VA_W-1:0] pc;
    logic [VA_W-1:0] target;  // of its transfer
    logic [VA_W-1:0] npc;  // address after it
    logic [VA_W-1:0] cfi_pc;  // of its transfer instruction
  } uc_u2_slot_t;

  // U2 result, from the data check to the queue write
  typedef struct packed {
    logic valid;
    logic kill;  // removed by the flush in this cycle
    logic ovr;  // overridden in this cycle
    wh_ftq_ptr_t ptr;
    logic [BLOCK_OFF_W-1:0] off;  // lookup offset in the block
    logic [BLOCK_OFF_W-1:0] len;
    logic taken;
    logic [BLOCK_OFF_W-1:0] cfi_off;
    wh_cfi_e cfi_kind;
    logic [VA_W-1:0] target;  // predicted target of the block
    logic hit;
    logic line_ok;  // tag hit with good parity and count, before the cut and the check
    logic [SLOT_CNT_W-1:0] cnt;  // micro-ops stored in the line
    logic probe;
    logic resync;
    logic uc;  // looked up for the micro-op path
    logic page_end;  // looked up at the last parcel of a page
    logic [UC_CNT_W-1:0] nkeep;
    uc_u2_slot_t [UC_SLOTS-1:0] slot;
  } uc_u2_t;

  // Offset of the transfer inside a micro-op: the second instruction of a
  // fused pair carries the control transfer.
  function automatic logic [3:0] cfi_pos(input logic fused, input logic rvc, input wh_cfi_e cfi);
    if (fused && cfi != CFI_NONE) begin
      return rvc ? 4'd2 : 4'd4;
    end
    return 4'd0;
  endfunction

  // Kind of a transfer as predecode reports it. A fused AUIPC-JALR is decoded
  // with its target, as a direct call or jump, but predecode sees the JALR
  // alone, and the predictor learns the indirect kind from it.
  function automatic wh_cfi_e uc_pd_kind(input logic fused, input wh_fuse_e fuse,
                                         input wh_cfi_e cfi);
    if (fused && fuse == FUSE_AUIPC_JALR) begin
      return (cfi == CFI_CALL) ? CFI_ICALL : CFI_IND;
    end
    return cfi;
  endfunction

  // A fused AUIPC-JALR matches the kind the predictor learned from either
  // path: the indirect kind from predecode or the decoded kind from a
  // redirect that named the micro-op. An upset BTB entry can predict kind
  // CFI_NONE taken, and such a slot never matches, so that a non-transfer
  // never carries pred_taken.
  /* verilator lint_off UNUSEDSIGNAL */  // only the kind fields matter here
  function automatic logic kind_ok(input uc_uop_t u, input wh_cfi_e kind);
    return u.cfi != CFI_NONE && (u.cfi == kind || uc_pd_kind(u.fused, u.fuse, u.cfi) == kind);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_direct(input wh_cfi_e kind);
    return kind == CFI_BRANCH || kind == CFI_JUMP || kind == CFI_CALL;
  endfunction

  function automatic wh_ftq_ptr_t uc_ptr_inc(input wh_ftq_ptr_t p, input int unsigned entries);
    wh_ftq_ptr_t n;
    if (32'(p[FTQ_IDX_W-1:0]) == entries - 1) begin
      n = {~p[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    end else begin
      n = {p[FTQ_IDX_W], p[FTQ_IDX_W-1:0] + FTQ_IDX_W'(1)};
    end
    return n;
  endfunction

  // The flush removes the block at ptr
  /* verilator lint_off UNUSEDSIGNAL */  // only the scope of the flush matters here
  function automatic logic uc_killed(input wh_flush_t flush, input wh_ftq_ptr_t ptr);
    return flush.valid && (flush.all || !ftq_older(ptr, flush.ptr));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Parallel-prefix adder for addresses. Synthesis builds a ripple chain from
  // the plus operator, and a 48-bit ripple chain takes most of the period.
  function automatic logic [VA_W-1:0] uc_add(input logic [VA_W-1:0] a, input logic [VA_W-1:0] b,
                                             input logic carry_in);
    logic [VA_W-1:0] gen;
    logic [VA_W-1:0] prop;
    logic [VA_W-1:0] gen_next;
    logic [VA_W-1:0] prop_next;
    gen = a & b;
    prop = a ^ b;
    gen[0] = gen[0] | (prop[0] & carry_in);
    for (int span = 1; span < VA_W; span = span * 2) begin
      gen_next  = gen;
      prop_next = prop;
      for (int i = span; i < VA_W; i++) begin
        gen_next[i]  = gen[i] | (prop[i] & gen[i-span]);
        prop_next[i] = prop[i] & prop[i-span];
      end
      gen  = gen_next;
      prop = prop_next;
    end
    return a ^ b ^ {gen[VA_W-2:0], carry_in};
  endfunction

  // Sum of three addresses, through one carry-save level
  function automatic logic [VA_W-1:0] uc_add3(input logic [VA_W-1:0] a, input logic [VA_W-1:0] b,
                                              input logic [VA_W-1:0] c);
    logic [VA_W-1:0] sum;
    logic [VA_W-2:0] carry;
    sum = a ^ b ^ c;
    carry = (a[VA_W-2:0] & b[VA_W-2:0]) | (a[VA_W-2:0] & c[VA_W-2:0]) | (b[VA_W-2:0] & c[VA_W-2:0]);
    return uc_add(sum, {carry, 1'b0}, 1'b0);
  endfunction

endpackage
