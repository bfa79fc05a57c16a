// Concurrent checks of redirect priority, flush and restart fields, fences and the watchdog bound, bound into wh_recovery.
module wh_recovery_sva
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter type redirect_t = wh_redirect_t,
    parameter int unsigned WD_FLOOR = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [XLEN-1:0] boot_pc,
    input logic redirect_valid,
    input redirect_t redirect,
    input logic pd_redirect_valid,
    input wh_pd_redirect_t pd_redirect,
    input logic uc_redirect_valid,
    input wh_pd_redirect_t uc_redirect,
    input logic uc_redirect_taken,
    input logic bpu_ovr_valid,
    input wh_ftq_ptr_t bpu_ovr_ptr,
    input logic uc_refetch_valid,
    input wh_ftq_ptr_t uc_refetch_ptr,
    input logic [BLOCK_OFF_W:0] uc_refetch_off,
    input logic uq_wr_fire,
    input wh_ftq_ptr_t uq_wr_last_ptr,
    input logic [BLOCK_OFF_W:0] uq_wr_last_end,
    input logic uq_room,
    input logic uq_deliver_fire,
    input logic ftq_full,
    input logic ftq_owed,
    input logic aligner_holds_parcel,
    input logic ic_demand_wait,
    input logic itlb_walk_busy,
    input logic uc_busy,
    input wh_flush_t flush,
    input wh_restart_t restart,
    input wh_sfence_t sfence,
    input logic fence_i,
    input logic wd_en,
    input logic [15:0] wd_limit,
    input wh_err_t wd_err
);

  localparam int unsigned ENTRIES = CFG.ftq_entries;
  localparam int unsigned RUN_W = 16;

  function automatic wh_ftq_ptr_t inc(wh_ftq_ptr_t p);
    if (32'(p[FTQ_IDX_W-1:0]) == ENTRIES - 1) return {~p[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    return p + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  logic boot_q;
  wh_ftq_ptr_t point_ptr_q;
  logic [BLOCK_OFF_W:0] point_off_q;
  logic [RUN_W-1:0] run_q;
  logic commit_time;
  wh_ftq_ptr_t backend_first;
  logic wd_holds;
  logic wd_counts;
  logic wd_expect;
  logic any_redirect;
  logic take_backend;
  logic take_refetch;
  logic take_predecode;
  logic take_override;
  logic early_valid;
  logic uc_wins;
  wh_pd_redirect_t early;

  assign commit_time = redirect.cause != RD_MISPREDICT;
  assign backend_first = (commit_time && redirect.ftq_off == '0) ? redirect.ftq_ptr : inc(
      redirect.ftq_ptr
  );
  // A wait on a fill or walk, or a full FTQ or RAS with every block
  // fetched, pauses the count. Any other failing condition, a disabled
  // watchdog, a backend redirect or a watchdog restart restarts it. A
  // refetch or an early redirect does neither, and the instruction at its
  // restart point is owed until the queue is written.
  logic wd_pause;
  logic own_flush_q;
  logic [RUN_W-1:0] limit;

  // The limit applies a cycle after the setting.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit <= '1;
    end else begin
      limit <= (wd_limit < RUN_W'(WD_FLOOR)) ? RUN_W'(WD_FLOOR) : wd_limit;
    end
  end

  assign wd_holds = wd_en && (ftq_owed || aligner_holds_parcel || uc_busy || own_flush_q) &&
      uq_room && !uq_wr_fire && !uq_deliver_fire;
  assign wd_pause = ic_demand_wait || itlb_walk_busy || (ftq_full && !ftq_owed);
  assign wd_counts = wd_holds && !wd_pause;
  assign wd_expect = wd_en && !boot_q && !redirect_valid && run_q >= limit;
  assign take_backend = !boot_q && redirect_valid;
  assign take_refetch = !boot_q && !redirect_valid && !wd_err.valid && uc_refetch_valid;
  // The early redirects of both paths share a level, the older block first
  // and the micro-op path on a tie.
  assign early_valid = pd_redirect_valid || uc_redirect_valid;
  assign uc_wins = uc_redirect_valid && (!pd_redirect_valid || !ftq_older(
      pd_redirect.ptr, uc_redirect.ptr
  ));
  assign early = uc_wins ? uc_redirect : pd_redirect;
  assign take_predecode = !boot_q && !redirect_valid && !wd_err.valid && !uc_refetch_valid &&
      early_valid;
  assign take_override = !boot_q && !redirect_valid && !wd_err.valid && !uc_refetch_valid &&
      !early_valid && bpu_ovr_valid;
  assign any_redirect = boot_q || redirect_valid || wd_err.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_q <= 1'b1;
      point_ptr_q <= '0;
      point_off_q <= '0;
      run_q <= '0;
      own_flush_q <= 1'b0;
    end else begin
      boot_q <= 1'b0;
      if (take_refetch || take_predecode) own_flush_q <= 1'b1;
      else if (any_redirect || uq_wr_fire) own_flush_q <= 1'b0;
      if (boot_q) begin
        point_ptr_q <= '0;
        point_off_q <= '0;
      end else if (redirect_valid) begin
        point_ptr_q <= backend_first;
        point_off_q <= '0;
      end else if (take_refetch) begin
        point_ptr_q <= uc_refetch_ptr;
        point_off_q <= uc_refetch_off;
      end else if (uq_wr_fire && !wd_err.valid) begin
        point_ptr_q <= uq_wr_last_ptr;
        point_off_q <= uq_wr_last_end;
      end
      if (any_redirect || !wd_holds) run_q <= '0;
      else if (wd_counts) run_q <= run_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */

  // Priority: reset, backend, watchdog, predecode, override
  sva_rec_boot :
  assert property (@(posedge clk) disable iff (!rst_n)
    boot_q |-> flush.valid && flush.all && flush.src == FL_BACKEND && restart.valid &&
        restart.src == FL_BACKEND && restart.ptr == '0 && restart.commit_time &&
        restart.pc == boot_pc[VA_W-1:0] && !fence_i && !sfence.valid && !wd_err.valid);
  sva_rec_backend :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_backend |-> flush.valid && flush.all && flush.src == FL_BACKEND &&
        flush.ptr == backend_first && restart.valid && restart.src == FL_BACKEND &&
        restart.ptr == redirect.ftq_ptr && restart.off == redirect.ftq_off &&
        restart.pc == redirect.target[VA_W-1:0] && restart.commit_time == commit_time &&
        !wd_err.valid);
  sva_rec_watchdog :
  assert property (@(posedge clk) disable iff (!rst_n)
    wd_expect || (wd_err.valid && !boot_q && !redirect_valid) |-> flush.valid && !flush.all && flush.src == FL_WATCHDOG &&
        flush.ptr == point_ptr_q && flush.off == point_off_q && !restart.valid &&
        wd_err.valid && wd_err.kind == ERR_WATCHDOG);
  sva_rec_refetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_refetch |-> flush.valid && !flush.all && flush.src == FL_REFETCH &&
        flush.ptr == uc_refetch_ptr && flush.off == uc_refetch_off && !restart.valid);
  sva_rec_predecode :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_predecode |-> flush.valid && !flush.all && flush.src == FL_PREDECODE &&
        flush.ptr == inc(
      early.ptr
  ) && restart.valid && restart.src == FL_PREDECODE && restart.ptr == early.ptr && restart.off ==
      early.off && restart.len == early.len && restart.pc == early.target && restart.taken ==
      early.taken && restart.cfi == early.cfi && !restart.commit_time && !wd_err.valid);
  sva_rec_uc_taken :
  assert property (@(posedge clk) disable iff (!rst_n) uc_redirect_taken == (take_predecode && uc_wins));
  // Block k stays in flight; only younger blocks are flushed.
  sva_rec_override_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) take_override |-> flush.ptr == inc(
      bpu_ovr_ptr
  ));
  sva_rec_override :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_override |-> flush.valid && !flush.all && flush.src == FL_OVERRIDE && !restart.valid &&
        !wd_err.valid);
  sva_rec_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !boot_q && !redirect_valid && !wd_err.valid && !uc_refetch_valid && !pd_redirect_valid &&
        !uc_redirect_valid && !bpu_ovr_valid |->
        !flush.valid && !restart.valid && !wd_err.valid);

  // Restart goes with a backend or predecode flush only
  sva_rec_restart_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart.valid |-> flush.valid && restart.src == flush.src &&
        (flush.src == FL_BACKEND || flush.src == FL_PREDECODE));
  sva_rec_flush_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush.valid && (flush.src == FL_BACKEND || flush.src == FL_PREDECODE) |-> restart.valid);
  sva_rec_all_backend :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush.valid |-> flush.all == (flush.src == FL_BACKEND));

  // Fences ride on their own backend redirect
  sva_rec_fence_i :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_i == (take_backend && redirect.cause == RD_FENCE_I));
  sva_rec_sfence :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfence.valid == (take_backend && redirect.cause == RD_SFENCE_VMA));
  sva_rec_sfence_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfence.valid |-> sfence.va_valid == redirect.sfence_va_valid &&
        sfence.asid_valid == redirect.sfence_asid_valid &&
        (!sfence.va_valid || sfence.va == redirect.sfence_va[VA_W-1:0]) &&
        (!sfence.asid_valid || sfence.asid == redirect.sfence_asid));

  // Watchdog: it fires once the run reaches the limit (above) and only when enabled
  sva_rec_wd_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) wd_err.valid |-> wd_en);
  sva_rec_wd_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) wd_err.valid |-> run_q >= limit);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wh_recovery wh_recovery_sva #(
    .CFG(CFG),
    .redirect_t(redirect_t),
    .WD_FLOOR(WD_FLOOR)
) u_recovery_sva (.*);
