// Formal harness of recovery: source priority, flush and restart fields, fences and the watchdog bound.
module wh_recovery_formal
  import wh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [XLEN-1:0] boot_pc,
    input logic redirect_valid,
    input wh_redirect_t redirect,
    input logic pd_redirect_valid,
    input wh_pd_redirect_t pd_redirect,
    input logic uc_redirect_valid,
    input wh_pd_redirect_t uc_redirect,
    input logic bpu_ovr_valid,
    input wh_ftq_ptr_t bpu_ovr_ptr,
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
    input logic wd_en,
    input logic [15:0] wd_limit
);

  localparam wh_cfg_t CFG = WH_CFG_SMALL;
  localparam int unsigned ENTRIES = CFG.ftq_entries;
  localparam int unsigned RUN_W = 16;
  localparam int unsigned WD_FLOOR = 3;  // small, so that the bound is reachable

  function automatic wh_ftq_ptr_t inc(wh_ftq_ptr_t p);
    if (32'(p[FTQ_IDX_W-1:0]) == ENTRIES - 1) return {~p[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    return p + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // DESIGN UNDER TEST
  // ---------------------------------------------------------------------------
  wh_flush_t flush;
  wh_restart_t restart;
  wh_sfence_t sfence;
  logic fence_i;
  wh_priv_e priv;
  wh_satp_t satp;
  logic [XLEN-1:0] hi_tval;
  wh_err_t wd_err;
  logic uc_redirect_taken;

  wh_recovery #(
      .CFG(CFG),
      .WD_FLOOR(WD_FLOOR)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .boot_pc(boot_pc),
      .redirect_valid(redirect_valid),
      .redirect(redirect),
      .pd_redirect_valid(pd_redirect_valid),
      .pd_redirect(pd_redirect),
      .uc_redirect_valid(uc_redirect_valid),
      .uc_redirect(uc_redirect),
      .uc_redirect_taken(uc_redirect_taken),
      .bpu_ovr_valid(bpu_ovr_valid),
      .bpu_ovr_ptr(bpu_ovr_ptr),
      .bpu_wrap(1'b0),
      .uc_refetch_valid(1'b0),
      .uc_refetch_ptr('0),
      .uc_refetch_off('0),
      .uq_wr_fire(uq_wr_fire),
      .uq_wr_last_ptr(uq_wr_last_ptr),
      .uq_wr_last_end(uq_wr_last_end),
      .uq_room(uq_room),
      .uq_deliver_fire(uq_deliver_fire),
      .ftq_full(ftq_full),
      .ftq_owed(ftq_owed),
      .aligner_holds_parcel(aligner_holds_parcel),
      .ic_demand_wait(ic_demand_wait),
      .itlb_walk_busy(itlb_walk_busy),
      .uc_busy(1'b0),
      .wd_en(wd_en),
      .wd_limit(wd_limit),
      .flush(flush),
      .restart(restart),
      .sfence(sfence),
      .fence_i(fence_i),
      .priv(priv),
      .satp(satp),
      .hi_tval(hi_tval),
      .wd_err(wd_err)
  );

  // ---------------------------------------------------------------------------
  // RESET AND ENVIRONMENT
  // ---------------------------------------------------------------------------
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);

  always_comb begin
    if (rst_n) begin
      assume (redirect.priv inside {PRIV_U, PRIV_S, PRIV_M});
      assume (32'(redirect.ftq_ptr[FTQ_IDX_W-1:0]) < ENTRIES);
      assume (redirect.cause <= RD_REFETCH);
      assume (32'(pd_redirect.ptr[FTQ_IDX_W-1:0]) < ENTRIES);
      assume (32'(uc_redirect.ptr[FTQ_IDX_W-1:0]) < ENTRIES);
      assume (32'(bpu_ovr_ptr[FTQ_IDX_W-1:0]) < ENTRIES);
      assume (32'(uq_wr_last_ptr[FTQ_IDX_W-1:0]) < ENTRIES);
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  // First cycle out of reset, restart point and watchdog run length
  logic boot_q;
  wh_ftq_ptr_t point_ptr_q;
  logic [BLOCK_OFF_W:0] point_off_q;
  logic [RUN_W-1:0] run_q;

  logic commit_time;
  wh_ftq_ptr_t backend_first;
  logic wd_counts;
  logic wd_holds;
  logic wd_expect;
  logic any_redirect;
  logic uc_wins;
  wh_pd_redirect_t early;

  // The early redirects of both paths share a level, and the older block
  // wins, the micro-op path on a tie.
  assign uc_wins = uc_redirect_valid && (!pd_redirect_valid || !ftq_older(
      pd_redirect.ptr, uc_redirect.ptr
  ));
  assign early = uc_wins ? uc_redirect : pd_redirect;

  assign commit_time = redirect.cause != RD_MISPREDICT;
  assign backend_first = (commit_time && redirect.ftq_off == '0) ? redirect.ftq_ptr : inc(
      redirect.ftq_ptr
  );

  // A cycle counts when something is owed, the queue has room and nothing
  // moves. A wait on a fill or walk, or a full FTQ or RAS with every block
  // fetched, pauses the count, and any other failing condition, a reset, a
  // backend redirect, a watchdog restart or a disabled watchdog restarts it
  // from zero. After an early redirect the instruction at the restart point
  // is owed until the queue is written.
  logic wd_pause;
  logic own_flush_q;
  logic take_early;
  logic [RUN_W-1:0] limit;

  // The limit applies a cycle after the setting.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit <= '1;
    end else begin
      limit <= (wd_limit < RUN_W'(WD_FLOOR)) ? RUN_W'(WD_FLOOR) : wd_limit;
    end
  end

  assign take_early = !boot_q && !redirect_valid && !wd_err.valid &&
      (pd_redirect_valid || uc_redirect_valid);
  assign wd_holds = wd_en && (ftq_owed || aligner_holds_parcel || own_flush_q) && uq_room &&
      !uq_wr_fire && !uq_deliver_fire;
  assign wd_pause = ic_demand_wait || itlb_walk_busy || (ftq_full && !ftq_owed);
  assign wd_counts = wd_holds && !wd_pause;
  assign wd_expect = wd_en && !boot_q && !redirect_valid && run_q >= limit;
  assign any_redirect = boot_q || redirect_valid || wd_err.valid;

  // The queue reports its write as offered. A watchdog flush in the same
  // cycle drops that write, so the point holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_q <= 1'b1;
      point_ptr_q <= '0;
      point_off_q <= '0;
      run_q <= '0;
      own_flush_q <= 1'b0;
    end else begin
      boot_q <= 1'b0;
      if (take_early) own_flush_q <= 1'b1;
      else if (any_redirect || uq_wr_fire) own_flush_q <= 1'b0;
      if (boot_q) begin
        point_ptr_q <= '0;
        point_off_q <= '0;
      end else if (redirect_valid) begin
        point_ptr_q <= backend_first;
        point_off_q <= '0;
      end else if (uq_wr_fire && !wd_expect) begin
        point_ptr_q <= uq_wr_last_ptr;
        point_off_q <= uq_wr_last_end;
      end
      if (any_redirect || !wd_holds) run_q <= '0;
      else if (wd_counts) run_q <= run_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Priority: reset, backend, watchdog, predecode, override. The watchdog
      // must fire once the run reaches the limit; whether it fires earlier
      // is the separate check below.
      if (boot_q) begin
        ap_boot :
        assert (flush.valid && flush.all && flush.src == FL_BACKEND && restart.valid &&
                          restart.src == FL_BACKEND && restart.ptr == '0 && restart.commit_time &&
                          restart.pc == boot_pc[VA_W-1:0] && !fence_i && !sfence.valid &&
                          !wd_err.valid);
      end else if (redirect_valid) begin
        ap_backend :
        assert (flush.valid && flush.all && flush.src == FL_BACKEND &&
                             flush.ptr == backend_first && restart.valid &&
                             restart.src == FL_BACKEND && restart.ptr == redirect.ftq_ptr &&
                             restart.off == redirect.ftq_off &&
                             restart.pc == redirect.target[VA_W-1:0] &&
                             restart.commit_time == commit_time && !wd_err.valid);
      end else if (wd_expect || wd_err.valid) begin
        ap_watchdog :
        assert (flush.valid && !flush.all && flush.src == FL_WATCHDOG &&
                              flush.ptr == point_ptr_q && flush.off == point_off_q &&
                              !restart.valid && wd_err.valid && wd_err.kind == ERR_WATCHDOG);
      end else if (pd_redirect_valid || uc_redirect_valid) begin
        ap_predecode :
        assert (flush.valid && !flush.all && flush.src == FL_PREDECODE && flush.ptr == inc(
            early.ptr
        ) && restart.valid && restart.src == FL_PREDECODE && restart.ptr == early.ptr &&
            restart.off == early.off && restart.len == early.len && restart.pc == early.target &&
            restart.taken == early.taken && restart.cfi == early.cfi && !restart.commit_time &&
            !wd_err.valid && uc_redirect_taken == uc_wins);
      end else if (bpu_ovr_valid) begin
        ap_override :
        assert (flush.valid && !flush.all && flush.src == FL_OVERRIDE &&
                              !restart.valid && !wd_err.valid);
        // Block k stays in flight; only younger blocks are flushed.
        ap_override_ptr : assert (flush.ptr == inc(bpu_ovr_ptr));
      end else begin
        ap_quiet : assert (!flush.valid && !restart.valid && !wd_err.valid);
      end
      if (!(pd_redirect_valid || uc_redirect_valid) || boot_q || redirect_valid || wd_expect ||
          wd_err.valid) begin
        ap_uc_not_taken : assert (!uc_redirect_taken);
      end

      // Restart goes with a backend or predecode flush only
      ap_restart_flush :
      assert (restart.valid == (flush.valid &&
                                 (flush.src == FL_BACKEND || flush.src == FL_PREDECODE)) &&
                                 (!restart.valid || restart.src == flush.src));
      ap_all_backend : assert (!flush.valid || flush.all == (flush.src == FL_BACKEND));

      // Fences ride on their own backend redirect
      ap_fence_i : assert (fence_i == (!boot_q && redirect_valid && redirect.cause == RD_FENCE_I));
      ap_sfence :
      assert (sfence.valid == (!boot_q && redirect_valid &&
                                           redirect.cause == RD_SFENCE_VMA) &&
                          (!sfence.valid || (sfence.va_valid == redirect.sfence_va_valid &&
                           sfence.asid_valid == redirect.sfence_asid_valid &&
                           (!sfence.va_valid || sfence.va == redirect.sfence_va[VA_W-1:0]) &&
                           (!sfence.asid_valid || sfence.asid == redirect.sfence_asid))));

      // Watchdog: it fires whenever the run reaches the limit (above), and
      // the design's count never falls behind the run
      ap_wd_enabled : assert (!wd_err.valid || wd_en);
      ap_wd_track : assert (u_dut.wd_count_q == run_q);
      ap_state_track :
      assert (u_dut.boot_q == boot_q && u_dut.point_ptr_q == point_ptr_q &&
                               u_dut.point_off_q == point_off_q &&
                               u_dut.wd_own_flush_q == own_flush_q);
      ap_wd_not_early : assert (!wd_err.valid || run_q >= limit);
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cp_all_sources : cover (!boot_q && redirect_valid && pd_redirect_valid && bpu_ovr_valid);
      cp_both_early :
      cover (!boot_q && !redirect_valid && pd_redirect_valid && uc_redirect_valid && !uc_wins);
      cp_uc_early : cover (uc_redirect_taken && bpu_ovr_valid);
      cp_count : cover (run_q == RUN_W'(4) && wd_pause);
      cp_fire : cover (wd_err.valid && wd_limit == 16'd4);
      cp_fire_floor : cover (wd_err.valid && wd_limit == 16'd1);
      cp_fire_over_write : cover (wd_err.valid && uq_wr_fire);
    end
  end

endmodule
