// Call-graph prefetcher: call-site table, RAS lookahead, return-directed queue and line issue.
module wh_cgp
  import wh_pkg::*;
  import wh_cgp_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter type line_req_t = wh_line_req_t,
    parameter int unsigned ISSUE_DEPTH = 4,
    parameter int unsigned RET_DEPTH = 4,
    localparam int unsigned CAP_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic fence_i,
    // Only the extent of a flush matters here, not its source or offset.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_flush_t flush,
    /* verilator lint_on UNUSEDSIGNAL */

    // Predicted calls from the BPU at P3
    input logic call_pred_valid,
    input wh_call_pred_t call_pred,

    // FTQ fetch handshake
    input logic fetch_fire,
    input wh_ftq_ptr_t fetch_ptr,

    // Retired blocks from the FTQ
    input logic train_valid,
    output logic train_ready,
    input wh_train_t train,

    // Line requests to the I-cache
    output logic cgp_valid,
    input logic cgp_ready,
    output line_req_t cgp_req,

    // Throttle, which counts outcomes only
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_cgp_events_t cgp_ev,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [15:0] throttle_window,
    input logic [15:0] throttle_hi,
    input logic [15:0] throttle_lo,
    input logic [CAP_W-1:0] pf_cap_setting,
    output logic [CAP_W-1:0] pf_cap
);

  localparam int unsigned WAYS = CFG.cgp_ways;
  localparam int unsigned SETS = CFG.cgp_entries / CFG.cgp_ways;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned ENTRY_W = $bits(cgp_entry_t);
  localparam int unsigned ROW_W = WAYS * ENTRY_W;
  localparam int unsigned IQ_W = $clog2(ISSUE_DEPTH + 1);
  localparam int unsigned RQ_W = $clog2(RET_DEPTH + 1);

  typedef cgp_entry_t [WAYS-1:0] row_t;

  // A return-site footprint and the block of the call that predicted it
  typedef struct packed {
    wh_ftq_ptr_t ptr;
    cgp_fp_req_t req;
  } ret_wait_t;

  // Each takes the bits of the site it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] index_of(logic [VA_W-2:0] site);
    return site[SET_W-1:0];
  endfunction

  function automatic logic [CGP_TAG_W-1:0] tag_of(logic [VA_W-2:0] site);
    return site[SET_W+:CGP_TAG_W] ^ site[VA_W-2-:CGP_TAG_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic flush_all;
  logic clear;

  // A backend redirect changes privilege, so nothing requested before it is
  // sent after it.
  assign flush_all = flush.valid && flush.all;
  assign clear = fence_i || flush_all || !enable;

  // ---------------------------------------------------------------------------
  // RESET SWEEP
  // ---------------------------------------------------------------------------
  // The table is cleared one row per cycle after reset and predicts nothing
  // until the sweep ends.
  logic sweep_q;
  logic [SET_W-1:0] sweep_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_q) begin
      sweep_row_q <= sweep_row_q + SET_W'(1);
      if (32'(sweep_row_q) == SETS - 1) begin
        sweep_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LEARNING
  // ---------------------------------------------------------------------------
  logic op_valid;
  logic op_pop;
  cgp_learn_t op;

  wh_cgp_learn u_learn (
      .clk(clk),
      .rst_n(rst_n),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .op_valid(op_valid),
      .op_pop(op_pop),
      .op(op)
  );

  // ---------------------------------------------------------------------------
  // TABLE PORT
  // ---------------------------------------------------------------------------
  // One access per cycle: the sweep, then a lookahead read, then a pending
  // learning write, then a learning read. A learning op reads its row, builds
  // the new row in the next cycle and writes it only when it differs, so one
  // op is in flight at a time.
  logic la_q;
  wh_call_pred_t la_call_q;
  logic la_cmp_q;
  wh_call_pred_t la_cmp_call_q;
  logic lr_cmp_q;
  cgp_learn_t lr_op_q;
  logic wr_pend_q;
  logic [SET_W-1:0] wr_row_q;
  row_t wr_data_q;

  logic port_read_la;
  logic port_write;
  logic port_read_lr;
  logic ram_req;
  logic ram_we;
  logic [SET_W-1:0] ram_addr;
  logic [ROW_W-1:0] ram_wdata;
  logic [ROW_W-1:0] ram_rdata;
  row_t rd_row;

  assign port_read_la = !sweep_q && la_q;
  assign port_write = !sweep_q && !la_q && wr_pend_q;
  assign port_read_lr = !sweep_q && !la_q && !wr_pend_q && !lr_cmp_q && op_valid;
  assign op_pop = port_read_lr;

  always_comb begin
    ram_req = sweep_q || port_read_la || port_write || port_read_lr;
    ram_we = sweep_q || port_write;
    ram_wdata = sweep_q ? '0 : wr_data_q;
    if (sweep_q) begin
      ram_addr = sweep_row_q;
    end else if (la_q) begin
      ram_addr = index_of(la_call_q.site[VA_W-1:1]);
    end else if (wr_pend_q) begin
      ram_addr = wr_row_q;
    end else begin
      ram_addr = index_of(op.site);
    end
  end

  wh_ram_1rw #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) u_table (
      .clk(clk),
      .req(ram_req),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign rd_row = row_t'(ram_rdata);

  // ---------------------------------------------------------------------------
  // LEARNING UPDATE
  // ---------------------------------------------------------------------------
  // A callee footprint allocates on a miss. A return-site footprint allocates
  // only when it holds a line. The victim is an invalid way, else one picked
  // by a free-running LFSR.
  logic [7:0] lfsr_q;
  logic [WAYS-1:0] lr_hit;
  logic [WAY_W-1:0] lr_hit_way;
  logic [WAYS-1:0] lr_free;
  logic [WAY_W-1:0] lr_free_way;
  logic [WAY_W-1:0] lr_way;
  logic lr_alloc;
  cgp_entry_t lr_old;
  cgp_entry_t lr_new;
  row_t lr_row;
  logic lr_change;

  always_comb begin
    lr_hit_way = '0;
    lr_free_way = WAY_W'(lfsr_q);
    for (int w = WAYS - 1; w >= 0; w--) begin
      lr_hit[w]  = rd_row[w].valid && rd_row[w].tag == tag_of(lr_op_q.site);
      lr_free[w] = !rd_row[w].valid;
      if (lr_free[w]) begin
        lr_free_way = WAY_W'(w);
      end
    end
    for (int w = 0; w < WAYS; w++) begin
      if (lr_hit[w]) begin
        lr_hit_way = WAY_W'(w);
      end
    end
  end

  always_comb begin
    lr_way = (|lr_hit) ? lr_hit_way : lr_free_way;
    lr_alloc = !(|lr_hit) && (!lr_op_q.ret_site || lr_op_q.fp != '0);
    lr_old = rd_row[lr_way];
    lr_new = lr_old;
    if (!(|lr_hit)) begin
      lr_new.valid = 1'b1;
      lr_new.tag = tag_of(lr_op_q.site);
      lr_new.callee = lr_op_q.callee;
      lr_new.callee_fp = '0;
      lr_new.ret_fp = '0;
    end
    if (lr_op_q.ret_site) begin
      lr_new.ret_fp = lr_op_q.fp;
    end else begin
      lr_new.callee = lr_op_q.callee;
      lr_new.callee_fp = lr_op_q.fp;
    end
    lr_row = rd_row;
    lr_row[lr_way] = lr_new;
    lr_change = ((|lr_hit) || lr_alloc) && (lr_new != lr_old);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= 8'h5a;
      lr_cmp_q <= 1'b0;
      wr_pend_q <= 1'b0;
    end else begin
      lfsr_q <= {lfsr_q[6:0], lfsr_q[7] ^ lfsr_q[5] ^ lfsr_q[4] ^ lfsr_q[3]};
      lr_cmp_q <= port_read_lr;
      if (lr_cmp_q) begin
        wr_pend_q <= lr_change;
      end else if (port_write) begin
        wr_pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (port_read_lr) begin
      lr_op_q <= op;
    end
    if (lr_cmp_q) begin
      wr_row_q  <= index_of(lr_op_q.site);
      wr_data_q <= lr_row;
    end
  end

  // ---------------------------------------------------------------------------
  // RAS LOOKAHEAD
  // ---------------------------------------------------------------------------
  // A predicted call is registered, reads its row in the next cycle and is
  // compared in the one after. A hit whose learned callee is the predicted
  // one requests the callee footprint, and the return-site footprint waits
  // for fetch to reach the callee.
  logic la_kill_q;
  logic la_kill_cmp;
  logic [WAYS-1:0] la_hit;
  vline_t la_callee;
  footprint_t la_callee_fp;
  footprint_t la_ret_fp;
  logic la_any;
  logic callee_push;
  logic ret_push;
  cgp_fp_req_t callee_req;
  ret_wait_t ret_req;

  function automatic logic ptr_flushed(logic valid, logic all, wh_ftq_ptr_t first, wh_ftq_ptr_t p);
    return valid && (all || !ftq_older(p, first));
  endfunction

  assign la_kill_q   = clear || ptr_flushed(flush.valid, flush.all, flush.ptr, la_call_q.ptr);
  assign la_kill_cmp = clear || ptr_flushed(flush.valid, flush.all, flush.ptr, la_cmp_call_q.ptr);

  always_comb begin
    la_callee = '0;
    la_callee_fp = '0;
    la_ret_fp = '0;
    for (int w = 0; w < WAYS; w++) begin
      la_hit[w] = rd_row[w].valid && rd_row[w].tag == tag_of(la_cmp_call_q.site[VA_W-1:1]);
      if (la_hit[w]) begin
        la_callee = rd_row[w].callee;
        la_callee_fp = rd_row[w].callee_fp;
        la_ret_fp = rd_row[w].ret_fp;
      end
    end
    la_any = la_cmp_q && !la_kill_cmp && (|la_hit);
    callee_req.base = line_of(la_cmp_call_q.callee);
    callee_req.fp = la_callee_fp;
    ret_req.ptr = la_cmp_call_q.ptr;
    ret_req.req.base = line_of(la_cmp_call_q.ret_addr);
    ret_req.req.fp = la_ret_fp;
    callee_push = la_any && (la_callee == line_of(la_cmp_call_q.callee))
               && (la_callee_fp != '0);
    ret_push = la_any && (la_ret_fp != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      la_q <= 1'b0;
      la_cmp_q <= 1'b0;
    end else begin
      la_q <= call_pred_valid && !clear && !sweep_q && !ptr_flushed(flush.valid, flush.all, flush.ptr, call_pred.ptr);
      la_cmp_q <= port_read_la && !la_kill_q;
    end
  end

  always_ff @(posedge clk) begin
    if (call_pred_valid) begin
      la_call_q <= call_pred;
    end
    if (port_read_la) begin
      la_cmp_call_q <= la_call_q;
    end
  end

  // ---------------------------------------------------------------------------
  // RETURN-DIRECTED QUEUE
  // ---------------------------------------------------------------------------
  // Entries are in program order, so a partial flush removes a tail. The
  // head leaves once fetch takes a block younger than its call's block.
  ret_wait_t [RET_DEPTH-1:0] rq_q;
  logic [RQ_W-1:0] rq_cnt_q;
  logic [RET_DEPTH-1:0] rq_keep;
  logic [RQ_W-1:0] rq_kept;
  logic rq_fire;
  logic rq_pop;
  logic rq_room;
  logic [RQ_W-1:0] rq_base;

  // An entry stays only behind kept entries. A call whose block has long
  // been fetched can carry a pointer that aliases after the FTQ wraps, and
  // then compares as younger than the flush while an older entry does not.
  always_comb begin
    rq_kept = '0;
    for (int i = 0; i < RET_DEPTH; i++) begin
      rq_keep[i] = (RQ_W'(i) < rq_cnt_q) && !ptr_flushed(flush.valid, flush.all, flush.ptr, rq_q[i].ptr);
      if (i > 0) begin
        rq_keep[i] = rq_keep[i] && rq_keep[i-1];
      end
      rq_kept = rq_kept + RQ_W'(rq_keep[i]);
    end
  end

  assign rq_fire = rq_keep[0] && fetch_fire && ftq_older(rq_q[0].ptr, fetch_ptr);
  assign rq_base = rq_kept - RQ_W'(rq_pop);
  assign rq_room = 32'(rq_base) < RET_DEPTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_cnt_q <= '0;
    end else if (clear) begin
      rq_cnt_q <= '0;
    end else begin
      rq_cnt_q <= rq_base + RQ_W'(ret_push && rq_room);
    end
  end

  always_ff @(posedge clk) begin
    if (rq_pop) begin
      for (int i = 0; i < RET_DEPTH - 1; i++) begin
        rq_q[i] <= rq_q[i+1];
      end
    end
    if (ret_push && rq_room) begin
      rq_q[rq_base[RQ_W-2:0]] <= ret_req;
    end
  end

  // ---------------------------------------------------------------------------
  // ISSUE QUEUE
  // ---------------------------------------------------------------------------
  // A callee footprint goes first; a return-site footprint that fires in the
  // same cycle stays at the head of its queue for a cycle. A footprint that
  // finds the issue queue full is dropped. The line sent to the I-cache comes
  // from a register, because its address drives the I-cache's filter and
  // probe read in the same cycle.
  cgp_fp_req_t [ISSUE_DEPTH-1:0] iq_q;
  logic [IQ_W-1:0] iq_cnt_q;
  logic iq_push;
  cgp_fp_req_t iq_in;
  logic iq_done;
  logic [IQ_W-1:0] iq_base;
  logic iq_room;
  logic [FP_OFF_W-1:0] pick;
  footprint_t head_left;
  logic take_line;
  logic out_valid_q;
  logic [VA_W-1:0] out_va_q;

  always_comb begin
    pick = '0;
    for (int b = FP_LINES - 1; b >= 0; b--) begin
      if (iq_q[0].fp[b]) begin
        pick = FP_OFF_W'(b);
      end
    end
    head_left = iq_q[0].fp;
    head_left[pick] = 1'b0;
  end

  assign take_line = (iq_cnt_q != '0) && (!out_valid_q || cgp_ready);
  assign iq_done = take_line && (head_left == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (clear) begin
      out_valid_q <= 1'b0;
    end else if (take_line) begin
      out_valid_q <= 1'b1;
    end else if (cgp_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_line) begin
      out_va_q <= {iq_q[0].base + vline_t'(pick), {LINE_OFF_W{1'b0}}};
    end
  end

  assign cgp_valid = out_valid_q && enable;
  assign cgp_req.va = out_va_q;
  assign cgp_req.prefetch = 1'b1;

  assign iq_base = iq_cnt_q - IQ_W'(iq_done);
  assign iq_room = 32'(iq_base) < ISSUE_DEPTH;
  assign rq_pop = rq_fire && !callee_push && iq_room;
  assign iq_push = (callee_push || rq_pop) && iq_room;
  assign iq_in = callee_push ? callee_req : rq_q[0].req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_cnt_q <= '0;
    end else if (clear) begin
      iq_cnt_q <= '0;
    end else begin
      iq_cnt_q <= iq_base + IQ_W'(iq_push);
    end
  end

  always_ff @(posedge clk) begin
    if (iq_done) begin
      for (int i = 0; i < ISSUE_DEPTH - 1; i++) begin
        iq_q[i] <= iq_q[i+1];
      end
    end else if (take_line) begin
      iq_q[0].fp <= head_left;
    end
    if (iq_push) begin
      iq_q[iq_base[IQ_W-2:0]] <= iq_in;
    end
  end

  // ---------------------------------------------------------------------------
  // THROTTLE
  // ---------------------------------------------------------------------------
  wh_cgp_throttle #(
      .CAP(CFG.pf_mshr_cap)
  ) u_throttle (
      .clk(clk),
      .rst_n(rst_n),
      .used(cgp_ev.used),
      .unused(cgp_ev.unused),
      .window(throttle_window),
      .level_hi(throttle_hi),
      .level_lo(throttle_lo),
      .cap_setting(pf_cap_setting),
      .pf_cap(pf_cap)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  initial begin
    assert (SETS * WAYS == CFG.cgp_entries && (1 << SET_W) == SETS)
    else $error("call-graph table size must be a power-of-two number of rows");
    assert (ISSUE_DEPTH == (1 << (IQ_W - 1)) && RET_DEPTH == (1 << (RQ_W - 1)))
    else $error("queue depths must be powers of two");
  end

  a_req_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    cgp_valid && !cgp_ready && !clear |=> cgp_valid && $stable(cgp_req));
  a_req_line :
  assert property (@(posedge clk) disable iff (in_reset)
    cgp_valid |-> cgp_req.va[LINE_OFF_W-1:0] == '0 && cgp_req.prefetch);
  a_head_has_lines :
  assert property (@(posedge clk) disable iff (in_reset) iq_cnt_q != '0 |-> iq_q[0].fp != '0);
  a_one_access :
  assert property (@(posedge clk) disable iff (in_reset)
    $onehot0({sweep_q, port_read_la, port_write, port_read_lr}));
  a_no_write_in_read :
  assert property (@(posedge clk) disable iff (in_reset) ram_we |-> !port_read_la);
  a_issue_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(iq_cnt_q) <= ISSUE_DEPTH);
  a_ret_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(rq_cnt_q) <= RET_DEPTH);
  a_kept_prefix :
  assert property (@(posedge clk) disable iff (in_reset)
    (rq_keep & (rq_keep + 1'b1)) == '0);
  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (in_reset) !enable |-> !cgp_valid);
`endif

endmodule
