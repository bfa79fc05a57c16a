// Builds micro-op cache lines from the micro-ops the I-cache path writes into the queue.
module wh_uop_cache_build
  import wh_pkg::*;
  import wh_uop_cache_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter int unsigned IN_W = CFG.decode_w,
    parameter type uop_t = wh_uop_t,
    localparam int unsigned SETS = CFG.uc_sets,
    localparam int unsigned SLOTS = CFG.uc_line_uops,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TAG_W = PA_W - LINE_OFF_W - SET_W + LINE_OFF_W - 1,
    localparam int unsigned DATA_W = $bits(uc_head_t) + SLOTS * $bits(uc_slot_t)
) (
    input logic clk,
    input logic rst_n,
    input logic en,
    /* verilator lint_off UNUSEDSIGNAL */  // the flush offset does not matter here
    input wh_flush_t flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input wh_ic_inval_t [1:0] ic_inval,

    // Translation of each block looked up on the I-cache path
    input logic info_valid,
    input wh_ftq_ptr_t info_ptr,
    input logic [PPN_W-1:0] info_ppn,
    input logic info_ok,  // translated without fault
    input logic info_hit,  // the lookup at the block's first instruction hit
    input logic [BLOCK_OFF_W-1:0] info_len,

    // Micro-ops taken by the queue from the I-cache path in this cycle
    input logic [IN_W-1:0] in_valid,
    input uop_t in_uop[IN_W],

    // Line to install
    output logic line_valid,
    output logic [SET_W-1:0] line_set,
    output logic [TAG_W-1:0] line_tag,
    output logic [DATA_W-1:0] line_data,

    // Block of the last micro-op taken in this cycle
    output logic [BLOCK_OFF_W-1:0] wr_last_len,
    output logic wr_last_len_ok,

    // First instruction of a block, seen from the I-cache path
    output logic first_valid,
    output logic [14:1] first_idx,  // VA[14:1] of the block start
    output logic first_in  // the block's first instruction starts 2 bytes in
);

  localparam int unsigned INFO_N = 16;  // blocks between the I-cache lookup and the queue write
  localparam int unsigned INFO_W = $clog2(INFO_N);
  localparam int unsigned CNT_W = $clog2(SLOTS + 1);

  typedef struct packed {
    logic valid;
    wh_ftq_ptr_t ptr;
    logic [PPN_W-1:0] ppn;
    logic ok;
    logic hit;
    logic [BLOCK_OFF_W-1:0] len;
  } info_t;

  typedef struct packed {
    logic open;
    logic skip;  // a copy is already cached, do not install
    logic [CNT_W-1:0] cnt;
    wh_ftq_ptr_t ptr;
    logic [VA_W-1:0] base;
    logic [VA_W-1:0] next_pc;
    logic [PA_W-1:0] pa;
    uc_slot_t [SLOTS-1:0] slot;
  } line_buf_t;

  // ---------------------------------------------------------------------------
  // BLOCK TRANSLATIONS
  // ---------------------------------------------------------------------------
  info_t info_q[INFO_N];
  logic [INFO_W-1:0] info_rr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < INFO_N; i++) begin
        info_q[i] <= '0;
      end
      info_rr_q <= '0;
    end else if (flush.valid) begin
      // Blocks older than a partial flush are still being delivered.
      for (int i = 0; i < INFO_N; i++) begin
        if (flush.all || !ftq_older(info_q[i].ptr, flush.ptr)) begin
          info_q[i].valid <= 1'b0;
        end
      end
    end else if (info_valid) begin
      logic found;
      found = 1'b0;
      for (int i = 0; i < INFO_N; i++) begin
        if (info_q[i].valid && info_q[i].ptr == info_ptr) begin
          found = 1'b1;
          info_q[i] <= '{1'b1, info_ptr, info_ppn, info_ok, info_hit, info_len};
        end
      end
      if (!found) begin
        info_q[info_rr_q] <= '{1'b1, info_ptr, info_ppn, info_ok, info_hit, info_len};
        info_rr_q <= info_rr_q + INFO_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INCOMING MICRO-OPS
  // ---------------------------------------------------------------------------
  info_t in_info[IN_W];
  logic [IN_W-1:0] in_found;
  logic [IN_W-1:0] in_page_cross;
  logic [IN_W-1:0] in_last;
  uc_uop_t in_pack[IN_W];

  always_comb begin
    for (int j = 0; j < IN_W; j++) begin
      logic [VA_W-1:0] cfi_pc;
      logic [BLOCK_OFF_W:0] end_off;
      in_info[j]  = '0;
      in_found[j] = 1'b0;
      for (int i = 0; i < INFO_N; i++) begin
        if (info_q[i].valid && info_q[i].ptr == wh_ftq_ptr_t'(in_uop[j].ftq_ptr)) begin
          in_info[j]  = info_q[i];
          in_found[j] = 1'b1;
        end
      end
      in_page_cross[j] = ({1'b0, in_uop[j].pc[PAGE_OFF_W-1:0]} + (PAGE_OFF_W + 1)'(in_uop[j].len))
          > (PAGE_OFF_W + 1)'(1 << PAGE_OFF_W);
      end_off = {1'b0, in_uop[j].ftq_off} + (BLOCK_OFF_W + 1)'(in_uop[j].len);
      in_last[j] = end_off >= {1'b0, in_info[j].len};

      in_pack[j] = '0;
      in_pack[j].len = in_uop[j].len;
      in_pack[j].rvc = in_uop[j].rvc;
      in_pack[j].fused = in_uop[j].fused;
      in_pack[j].fuse = in_uop[j].fuse;
      in_pack[j].op = in_uop[j].op;
      in_pack[j].op2 = in_uop[j].op2;
      in_pack[j].rd = in_uop[j].rd;
      in_pack[j].rs1 = in_uop[j].rs1;
      in_pack[j].rs2 = in_uop[j].rs2;
      in_pack[j].rs3 = in_uop[j].rs3;
      in_pack[j].imm = in_uop[j].imm;
      in_pack[j].rm = in_uop[j].rm;
      in_pack[j].aq = in_uop[j].aq;
      in_pack[j].rl = in_uop[j].rl;
      in_pack[j].cfi = in_uop[j].cfi;
      in_pack[j].instr = in_uop[j].instr;
      cfi_pc = in_uop[j].pc + VA_W'(cfi_pos(in_uop[j].fused, in_uop[j].rvc, in_uop[j].cfi));
      in_pack[j].tgt_rel = in_uop[j].target != '0;
      in_pack[j].delta = in_uop[j].target - cfi_pc;
    end
  end

  always_comb begin
    wr_last_len = '0;
    wr_last_len_ok = 1'b0;
    for (int j = 0; j < IN_W; j++) begin
      if (in_valid[j]) begin
        wr_last_len = in_info[j].len;
        wr_last_len_ok = in_found[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LINE ASSEMBLY
  // ---------------------------------------------------------------------------
  // A line starts only at the first micro-op of a block or right after a full
  // line, so that it begins where a lookup at the restart point can find it.
  // One line is installed per cycle; a second one closed in the same cycle is
  // dropped.
  logic buf_open_q;
  line_buf_t buf_data_q;
  line_buf_t buf_n;
  logic seen_valid_q;
  wh_ftq_ptr_t seen_ptr_q;
  logic seen_valid_n;
  wh_ftq_ptr_t seen_ptr_n;
  logic [1:0] emit;
  /* verilator lint_off UNUSEDSIGNAL */  // the assembly state of a closed line
  line_buf_t emit_buf[2];
  /* verilator lint_on UNUSEDSIGNAL */
  logic first_n;
  logic [14:1] first_idx_n;
  logic first_in_n;

  // Micro-op cache sets cleared by an I-cache line: its own and the one before
  function automatic logic inval_hits(input wh_ic_inval_t [1:0] inval, input logic [SET_W-1:0] set);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (inval[i].valid && (set == inval[i].set[SET_W-1:0] ||
                             set == SET_W'(inval[i].set[SET_W-1:0] - SET_W'(1)))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  always_comb begin
    line_buf_t b;
    logic sv;
    wh_ftq_ptr_t sp;
    logic new_blk;
    logic bad;
    logic cont;
    logic full;
    logic can_start;
    uc_slot_t s;
    new_blk = 1'b0;
    bad = 1'b0;
    cont = 1'b0;
    full = 1'b0;
    can_start = 1'b0;
    s = '0;
    b = buf_data_q;
    b.open = buf_open_q;
    sv = seen_valid_q;
    sp = seen_ptr_q;
    emit = '0;
    emit_buf[0] = '0;
    emit_buf[1] = '0;
    first_n = 1'b0;
    first_idx_n = '0;
    first_in_n = 1'b0;

    for (int j = 0; j < IN_W; j++) begin
      if (in_valid[j]) begin
        new_blk = !(sv && sp == wh_ftq_ptr_t'(in_uop[j].ftq_ptr));
        if (new_blk && !first_n) begin
          first_n = 1'b1;
          first_idx_n = 14'(in_uop[j].pc[14:1] - 14'(in_uop[j].ftq_off[BLOCK_OFF_W-1:1]));
          first_in_n = in_uop[j].ftq_off == BLOCK_OFF_W'(2);
        end
        sv = 1'b1;
        sp = wh_ftq_ptr_t'(in_uop[j].ftq_ptr);
        bad = !in_found[j] || !in_info[j].ok || in_uop[j].exc_valid || in_page_cross[j];
        cont = b.open && !new_blk && in_uop[j].pc == b.next_pc;
        full = b.cnt == CNT_W'(SLOTS);
        can_start = !bad && (new_blk || (cont && full));
        // A line whose block lost its translation record is dropped rather
        // than installed short, since a shorter copy would block the full one.
        if (b.open && (!cont || full || bad)) begin
          if (!b.skip && b.cnt != '0 && (in_found[j] || new_blk)) begin
            if (!emit[0]) begin
              emit[0] = 1'b1;
              emit_buf[0] = b;
            end else if (!emit[1]) begin
              emit[1] = 1'b1;
              emit_buf[1] = b;
            end
          end
          b.open = 1'b0;
        end
        if (!b.open && can_start) begin
          b = '0;
          b.open = 1'b1;
          b.skip = new_blk && in_info[j].hit;
          b.ptr = wh_ftq_ptr_t'(in_uop[j].ftq_ptr);
          b.base = in_uop[j].pc;
          b.pa = {in_info[j].ppn, in_uop[j].pc[PAGE_OFF_W-1:0]};
        end
        if (b.open) begin
          s.uop = in_pack[j];
          s.uop.rel = REL_W'(in_uop[j].pc - b.base);
          s.par = ^s.uop;
          b.slot[b.cnt[CNT_W-2:0]] = s;
          b.cnt = b.cnt + CNT_W'(1);
          b.next_pc = in_uop[j].pc + VA_W'(in_uop[j].len);
          if (in_last[j]) begin
            if (!b.skip) begin
              if (!emit[0]) begin
                emit[0] = 1'b1;
                emit_buf[0] = b;
              end else if (!emit[1]) begin
                emit[1] = 1'b1;
                emit_buf[1] = b;
              end
            end
            b.open = 1'b0;
          end
        end
      end
    end

    // Lines of an I-cache line that was just dropped are not installed.
    if (b.open && inval_hits(ic_inval, b.base[LINE_OFF_W+:SET_W])) begin
      b.open = 1'b0;
    end
    for (int e = 0; e < 2; e++) begin
      if (emit[e] && inval_hits(ic_inval, emit_buf[e].base[LINE_OFF_W+:SET_W])) begin
        emit[e] = 1'b0;
      end
    end

    // The output queue fills from its first entry.
    if (emit == 2'b10) begin
      emit = 2'b01;
      emit_buf[0] = emit_buf[1];
    end

    if (!en || flush.valid) begin
      b.open = 1'b0;
      emit = '0;
      sv = 1'b0;
      first_n = 1'b0;
    end

    buf_n = b;
    seen_valid_n = sv;
    seen_ptr_n = sp;
  end

  // Up to two lines close in a cycle, the second when a block ends right
  // after a full line. They wait here and install one per cycle.
  typedef struct packed {
    logic [SET_W-1:0]  set;
    logic [TAG_W-1:0]  tag;
    logic [DATA_W-1:0] data;
  } out_line_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the assembly state of a closed line
  function automatic out_line_t out_of(input line_buf_t lb);
    out_line_t o;
    uc_head_t  head;
    head.cnt = SLOT_CNT_W'(lb.cnt);
    head.cnt_par = ^head.cnt;
    o.set = lb.base[LINE_OFF_W+:SET_W];
    o.tag = {lb.pa[PA_W-1:LINE_OFF_W+SET_W], lb.pa[LINE_OFF_W-1:1]};
    o.data = {head, lb.slot};
    return o;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [1:0] out_valid_q;
  out_line_t out_q[2];
  logic [1:0] out_valid_n;
  out_line_t out_n[2];
  logic keep_second;

  assign keep_second = out_valid_q[1] && !flush.valid && !inval_hits(ic_inval, out_q[1].set);

  always_comb begin
    out_valid_n = '0;
    out_n[0] = out_q[1];
    out_n[1] = out_q[1];
    if (keep_second) begin
      out_valid_n[0] = 1'b1;
      if (emit[0]) begin
        out_valid_n[1] = 1'b1;
        out_n[1] = out_of(emit_buf[0]);
      end
    end else begin
      out_valid_n = emit;
      out_n[0] = out_of(emit_buf[0]);
      out_n[1] = out_of(emit_buf[1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_open_q   <= 1'b0;
      seen_valid_q <= 1'b0;
      out_valid_q  <= '0;
      first_valid  <= 1'b0;
    end else begin
      first_valid  <= first_n;
      buf_open_q   <= buf_n.open;
      seen_valid_q <= seen_valid_n;
      out_valid_q  <= out_valid_n;
    end
  end

  always_ff @(posedge clk) begin
    buf_data_q <= buf_n;
    seen_ptr_q <= seen_ptr_n;
    first_idx  <= first_idx_n;
    first_in   <= first_in_n;
    out_q[0]   <= out_n[0];
    out_q[1]   <= out_n[1];
  end

  assign line_valid = out_valid_q[0];
  assign line_set   = out_q[0].set;
  assign line_tag   = out_q[0].tag;
  assign line_data  = out_q[0].data;


  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) buf_open_q |-> buf_data_q.cnt <= CNT_W'(SLOTS));
  a_in_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid & (in_valid + 1'b1)) == '0);
  a_line_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) emit[0] |-> emit_buf[0].cnt != '0);
  a_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) emit[1] |-> emit[0]);
  a_queue_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_q[1] |-> out_valid_q[0]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
