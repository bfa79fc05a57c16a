// Call-graph prefetcher: table of calling functions, learning writes, call-graph walker and line-pair requests.
module wh_cgp
  import wh_pkg::*;
  import wh_cgp_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter type line_req_t = wh_cgp_req_t,
    parameter int unsigned PH_LIMIT = 2,  // calls a placeholder absorbs before a restart
    parameter int unsigned FQ_DEPTH = 8,
    parameter int unsigned PAIRS = 2,  // line pairs a request may carry
    localparam int unsigned CAP_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic fence_i,
    // Only a backend redirect matters here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_flush_t flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [4:0] lookahead,

    // Predicted calls from the BPU at P3
    input logic call_pred_valid,
    input wh_call_pred_t call_pred,

    // Backend restart and the return-stack checkpoint it restores
    input wh_restart_t restart,
    input logic ras_ckpt_valid,
    // Only the checkpoint's block start and top frame are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_ras_ckpt_t ras_ckpt,
    /* verilator lint_on UNUSEDSIGNAL */

    // Return-stack walker port
    output logic ras_rd_valid,
    output wh_ras_frame_t ras_rd_frame,
    input logic ras_rsp_valid,
    input wh_ras_frame_rsp_t ras_rsp,
    input logic ras_restore_valid,
    input logic [RAS_FRAME_ALLOC_W-1:0] ras_restore_alloc,

    // Retired blocks from the FTQ
    input logic train_valid,
    output logic train_ready,
    input wh_train_t train,

    // Line-pair requests to the I-cache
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
  localparam int unsigned WALK_DEPTH = lookahead_max(CFG);
  localparam int unsigned WALK_STACK = lookahead_stack(CFG);
  localparam int unsigned FQ_W = $clog2(FQ_DEPTH + 1);
  localparam int unsigned ALLOC_W = $clog2(CFG.ras_entries) + 3;

  typedef cgp_entry_t [WAYS-1:0] row_t;

  logic flush_backend;
  logic clear;

  // A backend redirect can change privilege, so nothing walked before it is
  // sent after it. A watchdog restart or a refetch resumes on the same path
  // and is left to the trail compare.
  assign flush_backend = flush.valid && flush.all && (flush.src == FL_BACKEND);
  assign clear = fence_i || flush_backend || !enable;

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
  logic op_full;
  logic op_pop;
  cgp_learn_t op;

  // Blocks retired during the sweep are not learned, because the table
  // learns nothing until the sweep ends.
  wh_cgp_learn #(
      .STACK_DEPTH(LEARN_FRAMES)
  ) u_learn (
      .clk(clk),
      .rst_n(rst_n),
      .train_valid(train_valid && !sweep_q),
      .train_ready(train_ready),
      .train(train),
      .op_valid(op_valid),
      .op_full(op_full),
      .op_pop(op_pop),
      .op(op)
  );

  // ---------------------------------------------------------------------------
  // TABLE PORT
  // ---------------------------------------------------------------------------
  // One access per cycle: the sweep, a learning write, the walker's read,
  // then a learning read. A learning op reads its row, builds the new row in
  // the next cycle and writes it in the cycle after that, only when it
  // differs. The write takes the port whatever else asks, and a full record
  // queue puts the learning read ahead of the walker, so neither side waits
  // for the other without bound. Walker reads never wait for a write to
  // their set, because a stale entry costs at most one prefetch.
  // Only the set of a learning part's key addresses the table here.
  /* verilator lint_off UNUSEDSIGNAL */
  cgp_key_t op_key;
  /* verilator lint_on UNUSEDSIGNAL */
  logic walk_rd_req;
  logic [SET_W-1:0] walk_rd_set;
  logic walk_grant;
  logic lr_cmp_q;
  cgp_learn_t lr_op_q;
  logic wr_pend_q;
  logic [SET_W-1:0] wr_row_q;
  row_t wr_data_q;

  logic learn_first;
  logic port_write;
  logic port_read_lr;
  logic ram_req;
  logic ram_we;
  logic [SET_W-1:0] ram_addr;
  logic [ROW_W-1:0] ram_wdata;
  logic [ROW_W-1:0] ram_rdata;
  row_t rd_row;

  assign learn_first = op_full || !walk_rd_req;
  assign port_write = !sweep_q && wr_pend_q;
  assign port_read_lr = !sweep_q && !wr_pend_q && !lr_cmp_q && op_valid && learn_first;
  assign walk_grant = !sweep_q && walk_rd_req && !port_write && !port_read_lr;
  assign op_pop = port_read_lr;

  always_comb begin
    ram_req = sweep_q || walk_grant || port_write || port_read_lr;
    ram_we = sweep_q || port_write;
    ram_wdata = sweep_q ? '0 : wr_data_q;
    if (sweep_q) begin
      ram_addr = sweep_row_q;
    end else if (walk_grant) begin
      ram_addr = walk_rd_set;
    end else if (port_write) begin
      ram_addr = wr_row_q;
    end else begin
      ram_addr = op_key.set[SET_W-1:0];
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
  // A hit rewrites its way and marks it useful. A miss allocates an invalid
  // way, else one that is not useful. With every way useful it allocates
  // nothing, and one such miss in eight clears the useful bit of a way
  // picked by the LFSR, so that a set holding more recurring parts than
  // ways keeps a stable subset resident.
  logic [7:0] lfsr_q;
  cgp_key_t lr_key;
  logic [CGP_TAG_W-1:0] lr_tag;
  logic [WAYS-1:0] lr_hit;
  logic [WAY_W-1:0] lr_hit_way;
  logic [WAYS-1:0] lr_free;
  logic [WAYS-1:0] lr_spare;
  logic [WAY_W-1:0] lr_free_way;
  logic lr_found;
  logic [WAY_W-1:0] lr_way;
  logic lr_age;
  logic [WAY_W-1:0] lr_age_way;
  cgp_entry_t lr_new;
  row_t lr_row;
  logic lr_change;

  assign lr_key = key_of(lr_op_q.entry, lr_op_q.part, SET_W);
  assign op_key = key_of(op.entry, op.part, SET_W);
  assign lr_tag = lr_key.tag;
  assign lr_age_way = WAY_W'(lfsr_q[7:3]);

  always_comb begin
    lr_hit_way = '0;
    lr_free_way = '0;
    lr_found = 1'b0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      lr_hit[w]   = rd_row[w].valid && rd_row[w].tag == lr_tag;
      lr_free[w]  = !rd_row[w].valid;
      lr_spare[w] = !rd_row[w].useful;
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (lr_spare[w]) begin
        lr_free_way = WAY_W'(w);
        lr_found = 1'b1;
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (lr_free[w]) begin
        lr_free_way = WAY_W'(w);
        lr_found = 1'b1;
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
    lr_age = !(|lr_hit) && !lr_found && (lfsr_q[2:0] == 3'd0);
    lr_new.valid = 1'b1;
    lr_new.useful = 1'b1;
    lr_new.tag = lr_tag;
    lr_new.cont = lr_op_q.cont;
    lr_new.slot = lr_op_q.slot;
    lr_row = rd_row;
    if ((|lr_hit) || lr_found) begin
      lr_row[lr_way] = lr_new;
    end else if (lr_age) begin
      lr_row[lr_age_way].useful = 1'b0;
    end
    lr_change = lr_row != rd_row;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= 8'h5a;
      lr_cmp_q <= 1'b0;
      wr_pend_q <= 1'b0;
    end else begin
      lfsr_q   <= {lfsr_q[6:0], lfsr_q[7] ^ lfsr_q[5] ^ lfsr_q[4] ^ lfsr_q[3]};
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
      wr_row_q  <= lr_key.set[SET_W-1:0];
      wr_data_q <= lr_row;
    end
  end

  // ---------------------------------------------------------------------------
  // WALKER
  // ---------------------------------------------------------------------------
  logic [FQ_W-1:0] fq_cnt_q;
  logic [FQ_W-1:0] fq_free;
  logic [1:0] fq_push;
  cgp_fp_req_t [1:0] fq_data;
  logic new_walk;
  /* verilator lint_off UNUSEDSIGNAL */
  walk_t walk;
  /* verilator lint_on UNUSEDSIGNAL */

  wh_restart_t walk_restart;

  assign fq_free = FQ_W'(FQ_DEPTH) - fq_cnt_q;
  assign walk_restart = (enable && !fence_i) ? restart : '0;

  wh_cgp_walk #(
      .WAYS(WAYS),
      .SET_W(SET_W),
      .DEPTH(WALK_DEPTH),
      .STACK(WALK_STACK),
      .ALLOC_W(ALLOC_W),
      .FQ_CNT_W(FQ_W),
      .PH_LIMIT(PH_LIMIT)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .active(!sweep_q),
      .lookahead(lookahead),
      .call_pred_valid(call_pred_valid),
      .call_pred(call_pred),
      .redirect(walk_restart),
      .ckpt_valid(ras_ckpt_valid),
      .ckpt_top(ras_top_frame(CFG, ras_ckpt.state)),
      .ckpt_start(ras_ckpt.start),
      .ras_rd_valid(ras_rd_valid),
      .ras_rd_frame(ras_rd_frame),
      .ras_rsp_valid(ras_rsp_valid),
      .ras_rsp(ras_rsp),
      .ras_restore_valid(ras_restore_valid),
      .ras_restore_alloc(ras_restore_alloc),
      .rd_req(walk_rd_req),
      .rd_set(walk_rd_set),
      .rd_grant(walk_grant),
      .rd_row(rd_row),
      .fq_free(fq_free),
      .fq_push(fq_push),
      .fq_data(fq_data),
      .restart(new_walk),
      .walk(walk)
  );

  // ---------------------------------------------------------------------------
  // FOOTPRINT QUEUE
  // ---------------------------------------------------------------------------
  // The head footprint sends the aligned pair of its lowest line, with the
  // pair's second line when the footprint holds it too. The request comes
  // from a register, because its address drives the I-cache's filter and
  // probe read in the same cycle. A restart drops every queued footprint,
  // since they belong to the walk it ends.
  cgp_fp_req_t [FQ_DEPTH-1:0] fq_q;
  logic fq_done;
  logic [FQ_W-1:0] fq_base;
  logic [FP_OFF_W-1:0] pick;
  vline_t pick_line;
  logic pick_pair;  // the next line, in the same pair, is wanted too
  footprint_t first_left;
  logic [FP_OFF_W-1:0] next_pick;
  vline_t next_line;
  logic next_pair;
  logic second_ok;
  footprint_t head_left;
  logic take_line;
  logic out_valid_q;
  line_req_t out_req_q;

  always_comb begin
    pick = '0;
    for (int b = FP_LINES - 1; b >= 0; b--) begin
      if (fq_q[0].fp[b]) begin
        pick = FP_OFF_W'(b);
      end
    end
    pick_line = fq_q[0].base + vline_t'(pick);
    pick_pair = !pick_line[0] && (pick != FP_OFF_W'(FP_LINES - 1)) && fq_q[0].fp[pick+FP_OFF_W'(1)];
    first_left = fq_q[0].fp;
    first_left[pick] = 1'b0;
    if (pick_pair) begin
      first_left[pick+FP_OFF_W'(1)] = 1'b0;
    end
  end

  // Second pair: the head's next line when it lies in the following pair
  // of the same page, so that the two pairs meet different probe banks
  always_comb begin
    next_pick = '0;
    for (int b = FP_LINES - 1; b >= 0; b--) begin
      if (first_left[b]) begin
        next_pick = FP_OFF_W'(b);
      end
    end
    next_line = fq_q[0].base + vline_t'(next_pick);
    next_pair = !next_line[0] && (next_pick != FP_OFF_W'(FP_LINES - 1))
        && first_left[next_pick+FP_OFF_W'(1)];
    second_ok = (PAIRS > 1) && (first_left != '0)
        && (next_line[VLINE_W-1:1] == pick_line[VLINE_W-1:1] + (VLINE_W - 1)'(1))
        && (next_line[VLINE_W-1:6] == pick_line[VLINE_W-1:6]);
    head_left = first_left;
    if (second_ok) begin
      head_left[next_pick] = 1'b0;
      if (next_pair) begin
        head_left[next_pick+FP_OFF_W'(1)] = 1'b0;
      end
    end
  end

  assign take_line = (fq_cnt_q != '0) && (!out_valid_q || cgp_ready);
  assign fq_done   = take_line && (head_left == '0);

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
      out_req_q.first.pair  <= pick_line[VLINE_W-1:1];
      out_req_q.first.lines <= pick_line[0] ? 2'b10 : {pick_pair, 1'b1};
      out_req_q.second.pair <= next_line[VLINE_W-1:1];
      out_req_q.second.lines <= !second_ok ? 2'b00 : next_line[0] ? 2'b10 : {next_pair, 1'b1};
    end
  end

  assign cgp_valid = out_valid_q && enable;
  assign cgp_req   = out_req_q;

  // The walker pushes only into room it saw, so the pushes always fit.
  assign fq_base   = fq_cnt_q - FQ_W'(fq_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_cnt_q <= '0;
    end else if (clear || new_walk) begin
      fq_cnt_q <= '0;
    end else begin
      fq_cnt_q <= fq_base + FQ_W'(fq_push[0]) + FQ_W'(fq_push[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (fq_done) begin
      for (int i = 0; i < FQ_DEPTH - 1; i++) begin
        fq_q[i] <= fq_q[i+1];
      end
    end else if (take_line) begin
      fq_q[0].fp <= head_left;
    end
    if (fq_push[0]) begin
      fq_q[fq_base[FQ_W-2:0]] <= fq_data[0];
    end
    if (fq_push[1]) begin
      fq_q[fq_base[FQ_W-2:0]+(FQ_W-1)'(fq_push[0])] <= fq_data[1];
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
    assert (SETS * WAYS == CFG.cgp_entries && (1 << SET_W) == SETS && SET_W <= KEY_SET_W)
    else $error("call-graph table size must be a power-of-two number of rows");
    assert (FQ_DEPTH == (1 << (FQ_W - 1)))
    else $error("footprint queue depth must be a power of two");
  end

  a_req_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    cgp_valid && !cgp_ready && !clear |=> !enable || (cgp_valid && $stable(
      cgp_req
  )));
  a_req_lines :
  assert property (@(posedge clk) disable iff (in_reset) cgp_valid |-> cgp_req.first.lines != '0);
  a_head_has_lines :
  assert property (@(posedge clk) disable iff (in_reset) fq_cnt_q != '0 |-> fq_q[0].fp != '0);
  a_one_access :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(
      {sweep_q, walk_grant, port_write, port_read_lr}
  ));
  a_fq_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(fq_cnt_q) <= FQ_DEPTH);
  a_fq_fits :
  assert property (@(posedge clk) disable iff (in_reset)
    32'(fq_base) + 32'(fq_push[0]) + 32'(fq_push[1]) <= FQ_DEPTH);
  a_push_has_lines :
  assert property (@(posedge clk) disable iff (in_reset)
    (fq_push[0] -> fq_data[0].fp != '0) && (fq_push[1] -> fq_data[1].fp != '0));
  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (in_reset) !enable |-> !cgp_valid);
`endif

endmodule
