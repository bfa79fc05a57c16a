// Concurrent checks of FTQ entry lifetime, pointer order, full and bypass, bound into wh_ftq.
module wh_ftq_sva
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input wh_restart_t restart,
    input logic rst_tail,
    input logic commit_valid,
    input wh_commit_t commit,
    input logic wr_valid,
    input logic wr_ready,
    input wh_block_t wr_block,
    input wh_ftq_ptr_t wr_ptr,
    input logic ovr_valid,
    input wh_ftq_ptr_t ovr_ptr,
    input logic fetch_valid,
    input logic fetch_ready,
    input wh_ftq_ptr_t fetch_ptr,
    input wh_block_t fetch_block,
    input logic full,
    input logic owed,
    input wh_ftq_ptr_t head_q,
    input wh_ftq_ptr_t ret_q,
    input wh_ftq_ptr_t fch_q,
    input wh_ftq_ptr_t pf_q,
    input wh_ftq_ptr_t bpu_q,
    input logic t0_issue
);

  localparam int unsigned ENTRIES = CFG.ftq_entries;
  localparam int unsigned IDX_W = $clog2(ENTRIES);

  typedef logic [FTQ_IDX_W+1:0] age_t;

  typedef enum logic [1:0] {
    ST_FREE,
    ST_LIVE,
    ST_RETIRED
  } st_e;

  function automatic wh_ftq_ptr_t inc(wh_ftq_ptr_t p);
    if (32'(p[FTQ_IDX_W-1:0]) == ENTRIES - 1) return {~p[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    return p + 1'b1;
  endfunction

  function automatic age_t age(wh_ftq_ptr_t a, wh_ftq_ptr_t b);
    age_t base;
    base = (a[FTQ_IDX_W] != b[FTQ_IDX_W]) ? age_t'(ENTRIES) : '0;
    return base + age_t'(a[FTQ_IDX_W-1:0]) - age_t'(b[FTQ_IDX_W-1:0]);
  endfunction

  function automatic logic in_range(wh_ftq_ptr_t p);
    return 32'(p[FTQ_IDX_W-1:0]) < ENTRIES;
  endfunction

  // ---------------------------------------------------------------------------
  // SHADOW ENTRY STATE
  // ---------------------------------------------------------------------------
  st_e st_q[ENTRIES];
  logic [ENTRIES-1:0] wrap_q;
  logic wr_take;
  logic ovr_take;
  logic drop_valid;
  wh_ftq_ptr_t rst_first;
  wh_ftq_ptr_t drop_first;
  wh_ftq_ptr_t commit_first;
  logic [ENTRIES-1:0] drop_now;
  logic [ENTRIES-1:0] retire_now;
  logic [ENTRIES-1:0] busy;
  logic [ENTRIES-1:0] retired;
  logic [ENTRIES-1:0] busy_ok;
  logic [ENTRIES-1:0] retired_ok;
  logic [IDX_W-1:0] wr_idx;
  logic [IDX_W-1:0] head_idx;
  logic [IDX_W-1:0] fetch_idx;

  assign wr_idx = wr_ptr[IDX_W-1:0];
  assign head_idx = head_q[IDX_W-1:0];
  assign fetch_idx = fetch_ptr[IDX_W-1:0];
  assign wr_take = wr_valid && wr_ready && !restart.valid && !ovr_valid;
  assign ovr_take = ovr_valid && !restart.valid;
  assign drop_valid = restart.valid || ovr_take;
  assign rst_first = (restart.commit_time && restart.off == '0) ? restart.ptr : inc(restart.ptr);
  assign drop_first = restart.valid ? rst_first : inc(ovr_ptr);
  assign commit_first = inc(commit.ftq_ptr);

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      wh_ftq_ptr_t p;
      age_t pos;
      p = '0;
      p[FTQ_IDX_W] = wrap_q[i];
      p[IDX_W-1:0] = IDX_W'(i);
      pos = age(p, head_q);
      busy[i] = st_q[i] != ST_FREE;
      retired[i] = st_q[i] == ST_RETIRED;
      drop_now[i] = busy[i] && drop_valid && pos >= age(drop_first, head_q);
      retire_now[i] = st_q[i] == ST_LIVE && !drop_now[i] &&
          ((commit_valid && pos < age(commit_first, head_q)) ||
           (restart.valid && restart.commit_time && pos < age(rst_first, head_q)));
      busy_ok[i] = !busy[i] || pos < age(bpu_q, head_q);
      retired_ok[i] = retired[i] == (busy[i] && pos < age(ret_q, head_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) st_q[i] <= ST_FREE;
      wrap_q <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (drop_now[i]) st_q[i] <= ST_FREE;
        else if (retire_now[i]) st_q[i] <= ST_RETIRED;
        if (t0_issue && 32'(head_idx) == i) st_q[i] <= ST_FREE;
        if (wr_take && 32'(wr_idx) == i) begin
          st_q[i]   <= ST_LIVE;
          wrap_q[i] <= wr_ptr[FTQ_IDX_W];
        end
        // A tail block is written by the restart itself.
        if (rst_tail && 32'(rst_first[IDX_W-1:0]) == i) begin
          st_q[i]   <= ST_LIVE;
          wrap_q[i] <= rst_first[FTQ_IDX_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */

  // Every entry leaves exactly once, by training dispatch after retiring or
  // by a flush before it
  sva_ftq_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take |-> !busy[wr_idx] || drop_now[wr_idx]);
  sva_ftq_dispatch_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
    t0_issue |-> retired[head_idx] && !drop_now[head_idx]);
  sva_ftq_drop_not_retired :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> (drop_now & retired) == '0);
  sva_ftq_busy_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      busy
  ) == 32'(age(
      bpu_q, head_q
  )) && (&busy_ok));
  sva_ftq_retired_match :
  assert property (@(posedge clk) disable iff (!rst_n) &retired_ok);

  // Pointer order
  sva_ftq_order_commit_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) age(
      ret_q, head_q
  ) <= age(
      fch_q, head_q
  ) + 1'b1);
  sva_ftq_order_fetch_bpu :
  assert property (@(posedge clk) disable iff (!rst_n) age(fch_q, head_q) <= age(bpu_q, head_q));
  sva_ftq_order_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n) age(
      fch_q, head_q
  ) <= age(
      pf_q, head_q
  ) && age(
      pf_q, head_q
  ) <= age(
      bpu_q, head_q
  ));
  sva_ftq_order_commit_bpu :
  assert property (@(posedge clk) disable iff (!rst_n) age(
      ret_q, head_q
  ) <= age(
      bpu_q, head_q
  ) && age(
      bpu_q, head_q
  ) <= age_t'(ENTRIES));
  sva_ftq_pointers_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_range(
      head_q
  ) && in_range(
      ret_q
  ) && in_range(
      fch_q
  ) && in_range(
      pf_q
  ) && in_range(
      bpu_q
  ));

  // No write when full
  sva_ftq_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == (&busy));
  sva_ftq_no_write_full :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !wr_ready);

  // Bypass only when empty
  sva_ftq_bypass_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_valid && !owed |-> fch_q == bpu_q && wr_valid && wr_ready && !ovr_valid &&
        fetch_ptr == wr_ptr && fetch_block == wr_block);
  sva_ftq_fetch_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_valid && owed |-> busy[fetch_idx] && fetch_ptr == fch_q);
  sva_ftq_owed :
  assert property (@(posedge clk) disable iff (!rst_n) owed == (fch_q != bpu_q));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wh_ftq wh_ftq_sva #(.CFG(CFG)) u_ftq_sva (.*);
