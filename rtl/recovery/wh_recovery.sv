// Redirect arbitration, flush and restart broadcast, fences, privilege state and the watchdog.
module wh_recovery
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter type redirect_t = wh_redirect_t,
    parameter int unsigned WD_FLOOR = 64  // smallest limit in effect
) (
    input logic clk,
    input logic rst_n,
    input logic [XLEN-1:0] boot_pc,

    // Redirect sources
    input logic redirect_valid,
    input redirect_t redirect,
    input logic pd_redirect_valid,
    input wh_pd_redirect_t pd_redirect,
    input logic uc_redirect_valid,  // early redirect of the micro-op path
    input wh_pd_redirect_t uc_redirect,
    output logic uc_redirect_taken,
    input logic bpu_ovr_valid,
    input wh_ftq_ptr_t bpu_ovr_ptr,
    input logic bpu_wrap,  // straight code ran past the end of the address space
    input logic uc_refetch_valid,  // hand delivery over at the restart point
    input wh_ftq_ptr_t uc_refetch_ptr,
    input logic [BLOCK_OFF_W:0] uc_refetch_off,

    // Micro-op queue progress
    input logic uq_wr_fire,  // group offered before the flush
    input wh_ftq_ptr_t uq_wr_last_ptr,
    input logic [BLOCK_OFF_W:0] uq_wr_last_end,
    input logic uq_room,
    input logic uq_deliver_fire,

    // Stall reasons seen by the watchdog
    input logic ftq_full,
    input logic ftq_owed,
    input logic aligner_holds_parcel,
    input logic ic_demand_wait,
    input logic itlb_walk_busy,
    input logic uc_busy,

    // Watchdog settings from the register block
    input logic wd_en,
    input logic [15:0] wd_limit,

    // Broadcast
    output wh_flush_t flush,
    output wh_restart_t restart,
    output wh_sfence_t sfence,
    output logic fence_i,
    output wh_priv_e priv,
    output wh_satp_t satp,
    output logic [XLEN-1:0] hi_tval,
    output wh_err_t wd_err
);

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned FTQ_ENTRIES = CFG.ftq_entries;
  localparam int unsigned WD_W = 16;

  function automatic wh_ftq_ptr_t ptr_inc(wh_ftq_ptr_t p);
    wh_ftq_ptr_t n;
    if (32'(p[FTQ_IDX_W-1:0]) == FTQ_ENTRIES - 1) begin
      n = {~p[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    end else begin
      n = {p[FTQ_IDX_W], p[FTQ_IDX_W-1:0] + FTQ_IDX_W'(1)};
    end
    return n;
  endfunction

  // Bits 63:48 must be zero under bare translation and copies of bit 47
  // under Sv39 and Sv48.
  function automatic logic target_hi_fault(logic [XLEN-1:0] target, wh_priv_e p, logic [3:0] mode);
    logic bare;
    bare = (p == PRIV_M) || (mode == SATP_BARE);
    if (bare) begin
      return target[XLEN-1:VA_W] != '0;
    end
    return target[XLEN-1:VA_W] != {(XLEN - VA_W) {target[VA_W-1]}};
  endfunction

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic boot_q;  // first cycle out of reset
  wh_priv_e priv_q;
  wh_satp_t satp_q;
  logic [XLEN-1:0] hi_tval_q;
  wh_ftq_ptr_t point_ptr_q;  // restart point
  logic [BLOCK_OFF_W:0] point_off_q;
  logic [WD_W-1:0] wd_count_q;

  // ---------------------------------------------------------------------------
  // SOURCE DECODE
  // ---------------------------------------------------------------------------
  logic backend;
  logic commit_time;
  wh_ftq_ptr_t backend_next_ptr;
  logic wd_fire;
  logic take_boot;
  logic take_backend;
  logic take_watchdog;
  logic take_refetch;
  logic take_predecode;
  logic take_uc_redirect;
  logic take_override;
  logic early_valid;
  wh_pd_redirect_t early;

  assign backend = redirect_valid;
  assign commit_time = redirect.cause != RD_MISPREDICT;

  // First block of the new path: a mispredict keeps its own block, and a
  // commit-time redirect keeps its block only if part of it committed.
  logic backend_keeps;

  assign backend_keeps = commit_time && redirect.ftq_off == '0;
  assign backend_next_ptr = backend_keeps ? wh_ftq_ptr_t'(redirect.ftq_ptr) : ptr_inc(
      wh_ftq_ptr_t'(redirect.ftq_ptr)
  );

  // Limits below the floor act as the floor. A restart needs several
  // counted cycles to reach the queue even on a hit, so a smaller limit
  // would restart fetch again before it delivers. The limit is registered,
  // and a new one applies a cycle after the register block shows it, so
  // that the setting does not reach the flush through the compare.
  logic [WD_W-1:0] wd_limit_q;
  logic [WD_W-1:0] wd_limit_eff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_limit_q <= '1;
    end else begin
      wd_limit_q <= (wd_limit < WD_W'(WD_FLOOR)) ? WD_W'(WD_FLOOR) : wd_limit;
    end
  end

  assign wd_limit_eff = wd_limit_q;
  assign wd_fire = wd_en && wd_count_q >= wd_limit_eff;

  // Priority: reset, backend, watchdog, refetch, early redirect, override. A
  // predecode redirect lost to a refetch is raised again when its block is
  // fetched again. The early redirects of the two paths share one level, and
  // the older block wins, because the younger one is on the path it drops.
  // On a tie the micro-op path wins, as the I-cache path's copy of a block
  // that the micro-op path writes is never delivered.
  logic refetch_or_higher;
  logic uc_first;

  assign uc_first = uc_redirect_valid && (!pd_redirect_valid || !ftq_older(
      pd_redirect.ptr, uc_redirect.ptr
  ));
  assign early_valid = pd_redirect_valid || uc_redirect_valid;
  assign early = uc_first ? uc_redirect : pd_redirect;

  // Both first dropped blocks are formed beside the age compare, which then
  // only selects one.
  wh_ftq_ptr_t early_next;
  assign early_next = uc_first ? ptr_inc(uc_redirect.ptr) : ptr_inc(pd_redirect.ptr);

  assign take_boot = boot_q;
  assign take_backend = !take_boot && backend;
  assign take_watchdog = !take_boot && !backend && wd_fire;
  assign take_refetch = !take_boot && !backend && !wd_fire && uc_refetch_valid;
  assign refetch_or_higher = take_boot || backend || wd_fire || uc_refetch_valid;
  assign take_predecode = !refetch_or_higher && early_valid;
  assign take_uc_redirect = take_predecode && uc_first;
  assign take_override = !refetch_or_higher && !early_valid && bpu_ovr_valid;
  assign uc_redirect_taken = take_uc_redirect;

  // ---------------------------------------------------------------------------
  // FLUSH AND RESTART
  // ---------------------------------------------------------------------------
  // The backend redirect and the override arrive late, so the flush and the
  // restart of the other sources are formed without them, and the two late
  // valids only enable one-hot selects of finished results.
  logic mid_valid;  // watchdog, refetch or early redirect
  logic sel_backend;
  logic sel_backend_keep;  // the redirect's own block is the first dropped
  logic sel_backend_next;
  logic sel_mid;
  logic sel_override;
  logic pd_quiet;  // an early redirect that only the backend can outrank
  wh_flush_t mid_flush;
  wh_flush_t override_flush;
  wh_restart_t boot_restart;
  wh_restart_t backend_restart;
  wh_restart_t pd_restart;

  assign mid_valid = wd_fire || uc_refetch_valid || early_valid;
  assign pd_quiet = !take_boot && !wd_fire && !uc_refetch_valid && early_valid;
  assign sel_backend = take_backend;
  assign sel_backend_keep = take_backend && backend_keeps;
  assign sel_backend_next = take_backend && !backend_keeps;
  assign sel_mid = !take_boot && !backend && mid_valid;
  assign sel_override = take_override;

  // The boot and backend flushes drop every block and name FL_BACKEND, which
  // is zero, so only the pointer below is theirs.
  always_comb begin
    mid_flush = '0;
    if (wd_fire) begin
      mid_flush.src = FL_WATCHDOG;
      mid_flush.ptr = point_ptr_q;
      mid_flush.off = point_off_q;
    end else if (uc_refetch_valid) begin
      mid_flush.src = FL_REFETCH;
      mid_flush.ptr = uc_refetch_ptr;
      mid_flush.off = uc_refetch_off;
    end else begin
      mid_flush.src = FL_PREDECODE;
      mid_flush.ptr = early_next;
    end

    override_flush = '0;
    override_flush.src = FL_OVERRIDE;
    override_flush.ptr = ptr_inc(bpu_ovr_ptr);
  end

  // Boot is a commit-time restart of an empty queue at entry 0, so every unit
  // resynchronizes without a checkpoint. A backend restart leaves inst_pc at
  // zero: the predictor reapplies the redirecting instruction from ptr and off.
  always_comb begin
    boot_restart = '0;
    boot_restart.src = FL_BACKEND;
    boot_restart.cfi = CFI_NONE;
    boot_restart.pc = boot_pc[VA_W-1:0];
    boot_restart.hi_fault = boot_pc[XLEN-1:VA_W] != '0;
    boot_restart.commit_time = 1'b1;

    backend_restart = '0;
    backend_restart.src = FL_BACKEND;
    backend_restart.ptr = wh_ftq_ptr_t'(redirect.ftq_ptr);
    backend_restart.off = redirect.ftq_off;
    backend_restart.pc = redirect.target[VA_W-1:0];
    backend_restart.hi_fault = target_hi_fault(redirect.target, redirect.priv, redirect.satp.mode);
    backend_restart.taken = redirect.taken;
    backend_restart.cfi = redirect.cfi;
    backend_restart.len = redirect.len;
    backend_restart.commit_time = commit_time;

    pd_restart = '0;
    pd_restart.src = FL_PREDECODE;
    pd_restart.ptr = early.ptr;
    pd_restart.off = early.off;
    pd_restart.pc = early.target;
    pd_restart.taken = early.taken;
    pd_restart.cfi = early.cfi;
    pd_restart.len = early.len;
    pd_restart.inst_pc = early.inst_pc;
  end

  // One-hot selects, so that no source's result waits for a lower one. An
  // idle cycle gives all zeros (CFI_NONE is zero).
  localparam int unsigned FLUSH_W = $bits(wh_flush_t);
  localparam int unsigned RESTART_W = $bits(wh_restart_t);
  localparam int unsigned PTR_W = $bits(wh_ftq_ptr_t);

  always_comb begin
    flush = wh_flush_t'(({FLUSH_W{sel_mid}} & mid_flush) |
                        ({FLUSH_W{sel_override}} & override_flush));
    flush.valid = take_boot || mid_valid || backend || bpu_ovr_valid;
    flush.all = take_boot || backend;
    flush.ptr = ({PTR_W{sel_backend_keep}} & wh_ftq_ptr_t'(redirect.ftq_ptr)) |
        ({PTR_W{sel_backend_next}} & ptr_inc(wh_ftq_ptr_t'(redirect.ftq_ptr))) |
        ({PTR_W{sel_mid}} & mid_flush.ptr) | ({PTR_W{sel_override}} & override_flush.ptr);

    restart = wh_restart_t'(({RESTART_W{take_boot}} & boot_restart) |
                            ({RESTART_W{sel_backend}} & backend_restart) |
                            ({RESTART_W{take_predecode}} & pd_restart));
    restart.valid = take_boot || pd_quiet || backend;
  end

  // ---------------------------------------------------------------------------
  // FENCES
  // ---------------------------------------------------------------------------
  assign fence_i = take_backend && redirect.cause == RD_FENCE_I;

  always_comb begin
    sfence = '0;
    sfence.valid = take_backend && redirect.cause == RD_SFENCE_VMA;
    sfence.va_valid = redirect.sfence_va_valid;
    sfence.va = redirect.sfence_va[VA_W-1:0];
    sfence.asid_valid = redirect.sfence_asid_valid;
    sfence.asid = redirect.sfence_asid;
  end

  // ---------------------------------------------------------------------------
  // PRIVILEGE, SATP, TVAL
  // ---------------------------------------------------------------------------
  // The first address past the end: 2^48 in bare translation, and the
  // first non-canonical address above the lower half under translation.
  logic xlate_bare;
  logic [XLEN-1:0] wrap_tval;

  assign xlate_bare = (priv_q == PRIV_M) || (satp_q.mode == 4'(SATP_BARE));
  assign wrap_tval = xlate_bare ? (XLEN'(1) << VA_W) : (XLEN'(1) << (VA_W - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_q <= 1'b1;
      priv_q <= PRIV_M;
      satp_q <= '0;
      hi_tval_q <= '0;
    end else begin
      boot_q <= 1'b0;
      if (take_boot) begin
        hi_tval_q <= boot_pc;
      end else if (take_backend) begin
        priv_q <= redirect.priv;
        satp_q <= redirect.satp;
        hi_tval_q <= redirect.target;
      end else if (bpu_wrap) begin
        hi_tval_q <= wrap_tval;
      end
    end
  end

  assign priv = priv_q;
  assign satp = satp_q;
  assign hi_tval = hi_tval_q;

  // ---------------------------------------------------------------------------
  // RESTART POINT
  // ---------------------------------------------------------------------------
  // The queue reports its write before the flush. A watchdog flush drops the
  // whole group, since the group lies past the point, so the point holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_ptr_q <= '0;
      point_off_q <= '0;
    end else if (take_boot) begin
      point_ptr_q <= '0;
      point_off_q <= '0;
    end else if (take_backend) begin
      point_ptr_q <= backend_next_ptr;
      point_off_q <= '0;
    end else if (take_refetch) begin
      point_ptr_q <= uc_refetch_ptr;
      point_off_q <= uc_refetch_off;
    end else if (uq_wr_fire && !take_watchdog) begin
      point_ptr_q <= uq_wr_last_ptr;
      point_off_q <= uq_wr_last_end;
    end
  end

  // ---------------------------------------------------------------------------
  // WATCHDOG
  // ---------------------------------------------------------------------------
  // An FTQ-full stall is legitimate only once every block has been fetched.
  // While blocks are still owed, a full FTQ is the symptom of a delivery hang
  // rather than a cause, so it must not stop the count. Refetches and early
  // redirects leave the count running, because a loop of them that writes
  // nothing to the queue is a hang too.
  logic wd_own_flush_q;  // own refetch or early redirect, no queue write since
  logic wd_owed;
  logic wd_pending;
  logic wd_progress;
  logic wd_clear;

  // Such a flush empties every stage for a cycle, and the instruction at the
  // restart point stays owed until the queue is written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_own_flush_q <= 1'b0;
    end else if (take_refetch || take_predecode) begin
      wd_own_flush_q <= 1'b1;
    end else if (take_boot || take_backend || take_watchdog || uq_wr_fire) begin
      wd_own_flush_q <= 1'b0;
    end
  end

  assign wd_owed = ftq_owed || aligner_holds_parcel || uc_busy || wd_own_flush_q;
  assign wd_pending = ic_demand_wait || itlb_walk_busy || (ftq_full && !ftq_owed);
  assign wd_progress = uq_wr_fire || uq_deliver_fire;
  assign wd_clear = take_boot || take_backend || take_watchdog || wd_progress || !wd_owed ||
      !uq_room || !wd_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_count_q <= '0;
    end else if (wd_clear) begin
      wd_count_q <= '0;
    end else if (!wd_pending) begin
      wd_count_q <= wd_count_q + WD_W'(1);
    end
  end

  always_comb begin
    wd_err = '0;
    wd_err.valid = take_watchdog;
    wd_err.kind = ERR_WATCHDOG;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {take_boot, take_backend, take_watchdog, take_refetch, take_predecode, take_override}
  ));
  a_flush_iff_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush.valid == (take_boot || take_backend || take_watchdog || take_refetch || take_predecode ||
                    take_override));
  a_refetch_at_point :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_refetch |-> (uc_refetch_ptr == point_ptr_q && uc_refetch_off == point_off_q) ||
        (uc_refetch_ptr == ptr_inc(
      point_ptr_q
  ) && uc_refetch_off == '0));
  a_refetch_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    uc_refetch_valid |-> 32'(uc_refetch_ptr[FTQ_IDX_W-1:0]) < FTQ_ENTRIES);
  a_restart_with_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart.valid == (flush.valid && (flush.src == FL_BACKEND || flush.src == FL_PREDECODE)));
  a_restart_src :
  assert property (@(posedge clk) disable iff (!rst_n) restart.valid |-> restart.src == flush.src);
  a_all_iff_backend :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush.valid |-> (flush.all == (flush.src == FL_BACKEND)));
  a_boot_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    boot_q |-> (restart.valid && restart.commit_time && restart.ptr == '0 && flush.all));
  a_boot_once :
  assert property (@(posedge clk) disable iff (!rst_n) !boot_q |=> !boot_q);
  a_fences_with_backend :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fence_i || sfence.valid) |-> (flush.valid && flush.src == FL_BACKEND));
  a_one_fence :
  assert property (@(posedge clk) disable iff (!rst_n) !(fence_i && sfence.valid));
  a_wd_err_with_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    wd_err.valid == (flush.valid && flush.src == FL_WATCHDOG));
  // Software may lower the limit below the count; the count then fires at once.
  a_wd_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      wd_limit_eff
  ) && $past(
      wd_count_q <= wd_limit_eff
  ) |-> wd_count_q <= wd_limit_eff);
  a_wd_cleared_after_fire :
  assert property (@(posedge clk) disable iff (!rst_n) take_watchdog |=> wd_count_q == '0);
  a_priv_legal :
  assert property (@(posedge clk) disable iff (!rst_n) priv_q inside {PRIV_U, PRIV_S, PRIV_M});
  a_redirect_priv_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    redirect_valid |-> redirect.priv inside {PRIV_U, PRIV_S, PRIV_M});
  a_redirect_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    redirect_valid |-> 32'(redirect.ftq_ptr[FTQ_IDX_W-1:0]) < FTQ_ENTRIES);
  a_pd_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    pd_redirect_valid |-> 32'(pd_redirect.ptr[FTQ_IDX_W-1:0]) < FTQ_ENTRIES);
  a_uc_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    uc_redirect_valid |-> 32'(uc_redirect.ptr[FTQ_IDX_W-1:0]) < FTQ_ENTRIES);
  // Only the path that delivers a block redirects for it.
  a_one_path_per_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    pd_redirect_valid && uc_redirect_valid |-> pd_redirect.ptr != uc_redirect.ptr);
  a_early_taken_older :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_predecode && pd_redirect_valid && uc_redirect_valid |-> !ftq_older(
      uc_first ? pd_redirect.ptr : uc_redirect.ptr, restart.ptr
  ));
  a_point_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(point_ptr_q[FTQ_IDX_W-1:0]) < FTQ_ENTRIES);

  // An own refetch or early redirect leaves micro-ops owed until one enters
  // the queue. A restart from outside or from the watchdog drops what was
  // owed, and the count starts again from zero there anyway. The window is
  // split in two because Verilator ends an empty repetition a cycle late.
  a_wd_own_flush_owes :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_refetch || take_predecode |=> wd_owed);
  a_wd_own_flush_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take_refetch || take_predecode) ##1
        !(uq_wr_fire || take_boot || take_backend || take_watchdog) [*1:$] |=> wd_owed);

  // Such a flush does not clear the count itself. The limit is not reached
  // in its cycle, so the count cannot wrap.
  a_wd_own_flush_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take_refetch || take_predecode) && wd_en && wd_owed && uq_room && !uq_wr_fire &&
        !uq_deliver_fire |=> wd_count_q >= $past(
      wd_count_q
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
