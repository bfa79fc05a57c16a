// Formal harness of the FTQ at four entries with a legal redirect, commit and override environment.
module wh_ftq_formal
  import wh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Source of this cycle's flush and restart, as recovery would send them
    input logic [2:0] src_sel,
    input wh_ftq_ptr_t src_ptr,
    input logic [BLOCK_OFF_W-1:0] src_off,
    input logic [3:0] src_len,
    input logic src_taken,
    input logic [VA_W-1:0] src_pc,

    input logic commit_valid,
    input wh_commit_t commit,
    input logic wr_valid,
    input wh_block_t wr_block,
    input logic ovr_valid,
    input wh_ftq_ptr_t ovr_ptr,
    input wh_block_t ovr_block,
    input logic meta_valid,
    input wh_ftq_ptr_t meta_ptr,
    input logic [BPU_META_W-1:0] meta,
    input logic [BPU_CKPT_W-1:0] ckpt,
    input logic train_ready,
    input logic fetch_ready,
    input logic ra_ready,
    input logic pd_valid,
    input wh_ftq_ptr_t pd_ptr,
    input wh_pd_info_t pd
);

  // ---------------------------------------------------------------------------
  // REDUCED CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam wh_cfg_t CFG = '{
      fetch_bytes: 16,
      decode_w: 3,
      deliver_w: 4,
      ic_sets: 128,
      ic_ways: 4,
      mshrs: 8,
      pf_mshr_cap: 4,
      uc_sets: 32,
      uc_ways: 4,
      uc_line_uops: 8,
      btb_sets: 512,
      btb_ways: 4,
      ubtb_entries: 64,
      bim_entries: 4096,
      tage_tables: 4,
      tage_entries: 512,
      tage_max_hist: 256,
      ittage_tables: 4,
      ittage_entries: 128,
      ras_entries: 16,
      shadow_entries: 128,
      shadow_scan: 4,
      cgp_entries: 512,
      cgp_ways: 4,
      ftq_entries: 6,
      itlb_entries: 32,
      uopq_entries: 16
  };
  localparam int unsigned ENTRIES = CFG.ftq_entries;
  localparam int unsigned IDX_W = $clog2(ENTRIES);

  typedef logic [FTQ_IDX_W+1:0] age_t;

  function automatic wh_ftq_ptr_t inc(wh_ftq_ptr_t p);
    if (32'(p[FTQ_IDX_W-1:0]) == ENTRIES - 1) return {~p[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    return p + 1'b1;
  endfunction

  // Positions counted from the training head
  function automatic age_t age(wh_ftq_ptr_t a, wh_ftq_ptr_t b);
    age_t base;
    base = (a[FTQ_IDX_W] != b[FTQ_IDX_W]) ? age_t'(ENTRIES) : '0;
    return base + age_t'(a[FTQ_IDX_W-1:0]) - age_t'(b[FTQ_IDX_W-1:0]);
  endfunction

  function automatic logic in_range(wh_ftq_ptr_t p);
    return 32'(p[FTQ_IDX_W-1:0]) < ENTRIES;
  endfunction

  // ---------------------------------------------------------------------------
  // DESIGN UNDER TEST
  // ---------------------------------------------------------------------------
  wh_flush_t flush;
  wh_restart_t restart;
  logic wr_ready;
  wh_ftq_ptr_t wr_ptr;
  logic ckpt_rd_valid;
  logic [BPU_CKPT_W-1:0] ckpt_rd_data;
  logic train_valid;
  wh_train_t train;
  logic fetch_valid;
  wh_ftq_ptr_t fetch_ptr;
  wh_block_t fetch_block;
  logic ra_valid;
  wh_line_req_t ra_req;
  logic full;
  logic owed;

  wh_ftq #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .restart(restart),
      .commit_valid(commit_valid),
      .commit(commit),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_block(wr_block),
      .wr_ptr(wr_ptr),
      .ovr_valid(ovr_valid),
      .ovr_ptr(ovr_ptr),
      .ovr_block(ovr_block),
      .meta_valid(meta_valid),
      .meta_ptr(meta_ptr),
      .meta(meta),
      .ckpt(ckpt),
      .ckpt_rd_valid(ckpt_rd_valid),
      .ckpt_rd_data(ckpt_rd_data),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_ptr(fetch_ptr),
      .fetch_block(fetch_block),
      .ra_valid(ra_valid),
      .ra_ready(ra_ready),
      .ra_req(ra_req),
      .pd_valid(pd_valid),
      .pd_ptr(pd_ptr),
      .pd(pd),
      .full(full),
      .owed(owed)
  );

  // Queue pointers, read only to constrain the environment and to state order
  wh_ftq_ptr_t head;
  wh_ftq_ptr_t ret;
  wh_ftq_ptr_t fch;
  wh_ftq_ptr_t pf;
  wh_ftq_ptr_t bpu;
  logic dispatch;
  logic [IDX_W-1:0] dispatch_idx;

  assign head = u_dut.head_q;
  assign ret = u_dut.ret_q;
  assign fch = u_dut.fch_q;
  assign pf = u_dut.pf_q;
  assign bpu = u_dut.bpu_q;
  assign dispatch = u_dut.t0_issue;
  assign dispatch_idx = head[IDX_W-1:0];

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);

  // ---------------------------------------------------------------------------
  // SHADOW ENTRY STATE
  // ---------------------------------------------------------------------------
  // Each entry is free, live or retired, kept from the port events alone.
  typedef enum logic [1:0] {
    ST_FREE,
    ST_LIVE,
    ST_RETIRED
  } st_e;

  st_e st_q[ENTRIES];
  logic [ENTRIES-1:0] wrap_q;
  logic [ENTRIES-1:0] fetched_q;  // delivered to fetch since written
  logic [ENTRIES-1:0] tail_q;  // tail block written by a restart

  function automatic wh_ftq_ptr_t entry_ptr(int i, logic [ENTRIES-1:0] wraps);
    wh_ftq_ptr_t p;
    p = '0;
    p[FTQ_IDX_W] = wraps[i];
    p[IDX_W-1:0] = IDX_W'(i);
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // REDIRECT ENVIRONMENT
  // ---------------------------------------------------------------------------
  localparam logic [2:0] SEL_NONE = 3'd0;
  localparam logic [2:0] SEL_MISPREDICT = 3'd1;
  localparam logic [2:0] SEL_COMMIT_TIME = 3'd2;
  localparam logic [2:0] SEL_PREDECODE = 3'd3;
  localparam logic [2:0] SEL_WATCHDOG = 3'd4;
  localparam logic [2:0] SEL_REFETCH = 3'd5;

  logic src_fetched;
  assign src_fetched = fetched_q[src_ptr[IDX_W-1:0]] && st_q[src_ptr[IDX_W-1:0]] != ST_FREE;

  always_comb begin
    flush = '0;
    restart = '0;
    restart.cfi = CFI_NONE;
    unique case (src_sel)
      SEL_MISPREDICT, SEL_COMMIT_TIME: begin
        flush.valid = 1'b1;
        flush.src = FL_BACKEND;
        flush.all = 1'b1;
        restart.valid = 1'b1;
        restart.src = FL_BACKEND;
        restart.commit_time = src_sel == SEL_COMMIT_TIME;
      end
      SEL_PREDECODE: begin
        flush.valid = 1'b1;
        flush.src = FL_PREDECODE;
        flush.ptr = inc(src_ptr);
        restart.valid = 1'b1;
        restart.src = FL_PREDECODE;
      end
      SEL_WATCHDOG, SEL_REFETCH: begin
        flush.valid = 1'b1;
        flush.src   = src_sel == SEL_WATCHDOG ? FL_WATCHDOG : FL_REFETCH;
        flush.ptr   = src_ptr;
        flush.off   = {1'b0, src_off};
      end
      default: ;
    endcase
    if (restart.valid) begin
      restart.ptr = src_ptr;
      restart.off = src_off;
      restart.pc = src_pc;
      restart.taken = src_taken;
      restart.len = src_len;
    end
  end

  // First dropped entry of a restart
  wh_ftq_ptr_t rst_first;
  assign rst_first = (restart.commit_time && src_off == '0) ? src_ptr : inc(src_ptr);

  // An early redirect at an instruction that ends past its block's room
  // leaves a tail block at k+1. The room compare is taken from the design,
  // to keep block starts out of the proof.
  logic tail_expect;
  wh_ftq_ptr_t src_next;
  assign src_next = inc(src_ptr);
  assign tail_expect = src_sel == SEL_PREDECODE && u_dut.rst_past_room;

  // Legal sources: the named block was fetched and has not retired, except
  // that a commit-time redirect may name the end of a retired block.
  always_comb begin
    if (rst_n) begin
      assume (src_sel <= SEL_REFETCH);
      assume (in_range(src_ptr));
      assume (src_len == 4'd2 || src_len == 4'd4);
      // No instruction starts in a tail block, so no redirect names it.
      if (src_sel == SEL_MISPREDICT || src_sel == SEL_PREDECODE || src_sel == SEL_COMMIT_TIME) begin
        assume (!(tail_q[src_ptr[IDX_W-1:0]] && st_q[src_ptr[IDX_W-1:0]] != ST_FREE));
      end
      if (src_sel == SEL_MISPREDICT || src_sel == SEL_PREDECODE) begin
        assume (src_fetched && age(src_ptr, head) < age(bpu, head));
        assume (age(ret, head) <= age(src_ptr, head));
        assume (src_off < 6'd32);
      end
      if (src_sel == SEL_PREDECODE) begin
        assume (age(src_ptr, head) < age(fch, head));
        // Predecode completed a split instruction with the parcel of k+1.
        if (u_dut.rst_past_room) assume (age(src_next, head) < age(bpu, head));
      end
      if (src_sel == SEL_COMMIT_TIME) begin
        if (src_off == '0) begin
          assume ((src_fetched && age(src_ptr, head) < age(bpu, head) && age(ret, head) <=
                   age(src_ptr, head)) || (src_ptr == bpu && ret == bpu && fch == bpu));
        end else begin
          assume (src_fetched && age(src_ptr, head) < age(bpu, head) &&
                  age(ret, head) <= age(src_ptr, head) + 1'b1);
        end
      end
      if (src_sel == SEL_WATCHDOG || src_sel == SEL_REFETCH) begin
        assume (age(ret, head) <= age(src_ptr, head) + 1'b1);
        assume (age(src_ptr, head) <= age(fch, head));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PREDICTOR AND BACKEND ENVIRONMENT
  // ---------------------------------------------------------------------------
  // An override names a block written one or two cycles earlier and not
  // dropped since.
  logic w1_valid_q;
  logic w2_valid_q;
  wh_ftq_ptr_t w1_ptr_q;
  wh_ftq_ptr_t w2_ptr_q;
  logic wr_take;
  logic ovr_take;
  logic drop_valid;
  wh_ftq_ptr_t drop_first;

  assign wr_take = wr_valid && wr_ready && !restart.valid && !ovr_valid;
  assign ovr_take = ovr_valid && !restart.valid;
  assign drop_valid = restart.valid || ovr_take;
  assign drop_first = restart.valid ? rst_first : inc(ovr_ptr);

  function automatic logic survives(wh_ftq_ptr_t p, logic valid, logic dv, wh_ftq_ptr_t first,
                                    wh_ftq_ptr_t base);
    return valid && !(dv && age(p, base) >= age(first, base));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid_q <= 1'b0;
      w2_valid_q <= 1'b0;
      w1_ptr_q   <= '0;
      w2_ptr_q   <= '0;
    end else begin
      w2_valid_q <= survives(w1_ptr_q, w1_valid_q, drop_valid, drop_first, head);
      w2_ptr_q   <= w1_ptr_q;
      w1_valid_q <= wr_take;
      w1_ptr_q   <= wr_ptr;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!wr_valid || (wr_block.len != '0 && 32'(wr_block.len) <= MAX_BLOCK_BYTES));
      if (ovr_valid) begin
        assume ((w1_valid_q && ovr_ptr == w1_ptr_q) || (w2_valid_q && ovr_ptr == w2_ptr_q));
        assume (age(ret, head) <= age(ovr_ptr, head));
        assume (ovr_block.len != '0 && 32'(ovr_block.len) <= MAX_BLOCK_BYTES);
      end
      assume (!meta_valid || in_range(meta_ptr));
      assume (!pd_valid || in_range(pd_ptr));
      // Retire-through commit of fetched blocks only, never of a block that
      // this cycle's redirect or override drops
      if (commit_valid) begin
        assume (in_range(commit.ftq_ptr));
        assume (fetched_q[commit.ftq_ptr[IDX_W-1:0]] && st_q[commit.ftq_ptr[IDX_W-1:0]] != ST_FREE);
        assume (age(commit.ftq_ptr, head) < age(bpu, head));
        assume (age(commit.ftq_ptr, head) <= age(fch, head));
        assume (age(ret, head) <= age(commit.ftq_ptr, head) + 1'b1);
        if (restart.valid) assume (age(commit.ftq_ptr, head) < age(rst_first, head));
        if (ovr_take) assume (age(commit.ftq_ptr, head) < age(ovr_ptr, head));
        if (flush.valid && !restart.valid) begin
          assume (age(commit.ftq_ptr, head) <= age(flush.ptr, head));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SHADOW UPDATE
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] drop_now;
  logic [ENTRIES-1:0] retire_now;

  always_comb begin
    wh_ftq_ptr_t commit_first;
    commit_first = inc(commit.ftq_ptr);
    for (int i = 0; i < ENTRIES; i++) begin
      wh_ftq_ptr_t p;
      p = entry_ptr(i, wrap_q);
      drop_now[i] = st_q[i] != ST_FREE && drop_valid && age(p, head) >= age(drop_first, head);
      retire_now[i] = st_q[i] == ST_LIVE && !drop_now[i] &&
          ((commit_valid && age(p, head) < age(commit_first, head)) ||
           (restart.valid && restart.commit_time && age(p, head) < age(rst_first, head)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) st_q[i] <= ST_FREE;
      wrap_q <= '0;
      fetched_q <= '0;
      tail_q <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (drop_now[i]) st_q[i] <= ST_FREE;
        else if (retire_now[i]) st_q[i] <= ST_RETIRED;
        if (dispatch && 32'(dispatch_idx) == i) st_q[i] <= ST_FREE;
        if (wr_take && 32'(wr_ptr[IDX_W-1:0]) == i) begin
          st_q[i] <= ST_LIVE;
          wrap_q[i] <= wr_ptr[FTQ_IDX_W];
          fetched_q[i] <= 1'b0;
          tail_q[i] <= 1'b0;
        end
        if (tail_expect && 32'(rst_first[IDX_W-1:0]) == i) begin
          st_q[i] <= ST_LIVE;
          wrap_q[i] <= rst_first[FTQ_IDX_W];
          fetched_q[i] <= 1'b0;
          tail_q[i] <= 1'b1;
        end
        if (fetch_valid && fetch_ready && 32'(fetch_ptr[IDX_W-1:0]) == i) fetched_q[i] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] busy;
  logic [ENTRIES-1:0] retired;
  logic [ENTRIES-1:0] state_legal;
  logic [ENTRIES-1:0] shadow_busy_ok;
  logic [ENTRIES-1:0] shadow_retired_ok;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      age_t pos;
      pos = age(entry_ptr(i, wrap_q), head);
      busy[i] = st_q[i] != ST_FREE;
      retired[i] = st_q[i] == ST_RETIRED;
      state_legal[i] = st_q[i] inside {ST_FREE, ST_LIVE, ST_RETIRED};
      shadow_busy_ok[i] = !busy[i] || pos < age(bpu, head);
      shadow_retired_ok[i] = (st_q[i] == ST_RETIRED) == (busy[i] && pos < age(ret, head));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Every entry leaves exactly once
      if (wr_take) ap_write_free : assert (!busy[wr_ptr[IDX_W-1:0]] || drop_now[wr_ptr[IDX_W-1:0]]);
      if (dispatch)
        ap_dispatch_retired : assert (st_q[dispatch_idx] == ST_RETIRED && !drop_now[dispatch_idx]);
      ap_drop_not_retired : assert ((drop_now & retired) == '0);
      ap_busy_count : assert (($countones(busy) == 32'(age(bpu, head))) && (&shadow_busy_ok));
      ap_retired_match : assert (&shadow_retired_ok);
      ap_state_legal : assert (&state_legal);

      // Pointer order
      ap_order_commit_fetch : assert (age(ret, head) <= age(fch, head) + 1'b1);
      ap_order_fetch_bpu : assert (age(fch, head) <= age(bpu, head));
      ap_order_prefetch :
      assert (age(fch, head) <= age(pf, head) && age(pf, head) <= age(bpu, head));
      ap_order_commit_bpu :
      assert (age(ret, head) <= age(bpu, head) && age(bpu, head) <= age_t'(ENTRIES));
      ap_pointers_in_range :
      assert (in_range(head) && in_range(ret) && in_range(fch) && in_range(pf) && in_range(bpu));

      // No write when full
      ap_full : assert (full == (&busy));
      ap_no_write_full : assert (!(full && wr_ready));

      // Bypass only when empty, fetch otherwise only of written entries
      if (fetch_valid && !owed) begin
        ap_bypass_empty :
        assert (fch == bpu && wr_valid && wr_ready && !ovr_valid &&
                                  fetch_ptr == wr_ptr && fetch_block == wr_block);
      end
      if (fetch_valid && owed) begin
        ap_fetch_live : assert (busy[fetch_ptr[IDX_W-1:0]] && fetch_ptr == fch);
      end
      ap_owed : assert (owed == (fch != bpu));
    end
  end

  // A write offered with an override is dropped, and the predictor pointer
  // moves to the block after the overridden one.
  always_ff @(posedge clk) begin
    if (rst_n && $past(rst_n) && $past(ovr_take)) begin
      ap_override_drops_write : assert (bpu == inc($past(ovr_ptr)));
    end
  end

  // A restart resumes after its tail block, which leaves without training.
  logic [ENTRIES-1:0] tail_ok;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      tail_ok[i] = st_q[i] == ST_FREE || u_dut.tail_q[i] == tail_q[i];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      ap_tail_decided : assert (u_dut.rst_tail == tail_expect);
      ap_tail_shadow : assert (&tail_ok);
    end
    if (rst_n && $past(rst_n) && $past(tail_expect)) begin
      ap_tail_resume : assert (bpu == inc(inc($past(src_ptr))) && fch == bpu && pf == bpu);
    end
    if (rst_n && $past(rst_n) && $past(dispatch && tail_q[dispatch_idx])) begin
      ap_tail_untrained : assert (!train_valid);
    end
  end

  // Reachability of the interesting cases
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cp_full_write : cover (full && wr_valid && dispatch);
      cp_override_drop : cover (ovr_take && drop_now != '0 && (|retired));
      cp_write_with_override : cover (ovr_take && wr_valid && wr_ready && !full);
      cp_rewind :
      cover (flush.src == FL_WATCHDOG && !restart.valid && flush.valid && flush.ptr != fch && owed);
      cp_commit_time_drop :
      cover (restart.valid && restart.commit_time && drop_now != '0 && retire_now != '0);
      cp_bypass : cover (fetch_valid && fetch_ready && !owed);
      cp_wrap : cover (bpu[FTQ_IDX_W] && head[FTQ_IDX_W] && dispatch);
      cp_tail : cover (tail_expect);
      cp_tail_fetched : cover (fetch_valid && fetch_ready && owed && tail_q[fetch_ptr[IDX_W-1:0]]);
      cp_tail_freed : cover (dispatch && tail_q[dispatch_idx]);
    end
  end

endmodule
