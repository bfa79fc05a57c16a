// Directed test of recovery for boot, redirect priority, fences, the restart point and the watchdog.
module tb_recovery;
  import wh_pkg::*;

  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int N = int'(CFG.ftq_entries);
  localparam int WD_LIMIT = 1024;
  localparam int WD_FLOOR = 64;  // interface, register fields

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic [XLEN-1:0] boot_pc;
  logic redirect_valid;
  wh_redirect_t redirect;
  logic pd_redirect_valid;
  wh_pd_redirect_t pd_redirect;
  logic uc_redirect_valid;
  wh_pd_redirect_t uc_redirect;
  logic uc_redirect_taken;
  logic bpu_ovr_valid;
  logic bpu_wrap;
  wh_ftq_ptr_t bpu_ovr_ptr;
  logic uq_wr_fire;
  wh_ftq_ptr_t uq_wr_last_ptr;
  logic [BLOCK_OFF_W:0] uq_wr_last_end;
  logic uq_room;
  logic uq_deliver_fire;
  logic ftq_full;
  logic ftq_owed;
  logic aligner_holds_parcel;
  logic ic_demand_wait;
  logic itlb_walk_busy;
  logic uc_refetch_valid;
  wh_ftq_ptr_t uc_refetch_ptr;
  logic [BLOCK_OFF_W:0] uc_refetch_off;
  logic uc_busy;
  wh_flush_t flush;
  wh_restart_t restart;
  wh_sfence_t sfence;
  logic fence_i;
  wh_priv_e priv;
  wh_satp_t satp;
  logic [XLEN-1:0] hi_tval;
  wh_err_t wd_err;
  logic [15:0] wd_limit = 16'(WD_LIMIT);

  wh_recovery #(
      .CFG(CFG),
      .redirect_t(wh_redirect_t)
  ) dut (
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
      .bpu_wrap(bpu_wrap),
      .uc_refetch_valid(uc_refetch_valid),
      .uc_refetch_ptr(uc_refetch_ptr),
      .uc_refetch_off(uc_refetch_off),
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
      .uc_busy(uc_busy),
      .wd_en(1'b1),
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
  // HELPERS
  // ---------------------------------------------------------------------------
  int errors = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR: %0t: %s", $time, what);
    end
  endtask

  task automatic idle_inputs();
    redirect_valid = 1'b0;
    redirect = '0;
    pd_redirect_valid = 1'b0;
    pd_redirect = '0;
    uc_redirect_valid = 1'b0;
    uc_redirect = '0;
    bpu_ovr_valid = 1'b0;
    bpu_ovr_ptr = '0;
    bpu_wrap = 1'b0;
    uc_refetch_valid = 1'b0;
    uc_refetch_ptr = '0;
    uc_refetch_off = '0;
    uq_wr_fire = 1'b0;
    uq_wr_last_ptr = '0;
    uq_wr_last_end = '0;
    uq_deliver_fire = 1'b0;
  endtask

  // Next ptr in FTQ order
  function automatic wh_ftq_ptr_t inc(wh_ftq_ptr_t p);
    return (int'(p[FTQ_IDX_W-1:0]) == N - 1) ? {~p[FTQ_IDX_W], 6'd0} : p + 7'd1;
  endfunction

  // The restart point as the design holds it, for a refetch that must name it
  function automatic wh_ftq_ptr_t point_ptr();
    return dut.point_ptr_q;
  endfunction

  function automatic logic [BLOCK_OFF_W:0] point_off();
    return dut.point_off_q;
  endfunction

  wh_ftq_ptr_t fired_ptr;
  logic [BLOCK_OFF_W:0] fired_off;

  // Runs until a watchdog flush or the cycle budget; returns the cycle count.
  task automatic run_until_watchdog(input int budget, output int waited);
    waited = -1;
    for (int c = 1; c <= budget; c++) begin
      @(posedge clk);
      if (flush.valid && flush.src == FL_WATCHDOG) begin
        check(wd_err.valid && wd_err.kind == ERR_WATCHDOG,
              "watchdog flush without its error event");
        waited = c;
        fired_ptr = flush.ptr;
        fired_off = flush.off;
        @(negedge clk);
        return;
      end
      check(!wd_err.valid, "error event without a watchdog flush");
      @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------------
  initial begin
    int waited;
    wh_ftq_ptr_t k;
    logic [15:0] small_limits[5] = '{16'd0, 16'd1, 16'd3, 16'd8, 16'(WD_FLOOR - 1)};

    boot_pc = 64'h0000_0000_8000_0040;
    idle_inputs();
    uq_room = 1'b1;
    ftq_full = 1'b0;
    ftq_owed = 1'b0;
    aligner_holds_parcel = 1'b0;
    ic_demand_wait = 1'b0;
    itlb_walk_busy = 1'b0;
    uc_busy = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Boot restart in the first cycle out of reset
    @(posedge clk);
    check(flush.valid && flush.all && flush.src == FL_BACKEND, "boot flush");
    check(restart.valid && restart.commit_time && restart.ptr == '0 && restart.off == '0,
          "boot restart");
    check(restart.pc == boot_pc[VA_W-1:0] && !restart.hi_fault, "boot pc");
    check(priv == PRIV_M && satp == '0, "boot privilege");
    @(negedge clk);
    check(!flush.valid && !restart.valid, "boot restart lasts one cycle");

    // Mispredict with every lower source in the same cycle
    k = 7'h05;
    redirect_valid = 1'b1;
    redirect.cause = RD_MISPREDICT;
    redirect.ftq_ptr = k;
    redirect.ftq_off = 6'd10;
    redirect.target = 64'h0000_0000_0000_4000;
    redirect.taken = 1'b1;
    redirect.cfi = CFI_BRANCH;
    redirect.len = 4'd4;
    redirect.priv = PRIV_S;
    redirect.satp = '{mode: SATP_SV39, asid: 16'h12, ppn: 44'h345};
    pd_redirect_valid = 1'b1;
    pd_redirect.ptr = 7'h03;
    bpu_ovr_valid = 1'b1;
    bpu_ovr_ptr = 7'h07;
    uq_wr_fire = 1'b1;
    uq_wr_last_ptr = 7'h04;
    uq_wr_last_end = 7'd12;
    @(posedge clk);
    check(flush.valid && flush.all && flush.src == FL_BACKEND && flush.ptr == inc(k),
          "mispredict flush");
    check(restart.valid && !restart.commit_time && restart.ptr == k && restart.off == 6'd10,
          "mispredict restart");
    check(
        restart.pc == 48'h4000 && restart.taken && restart.cfi == CFI_BRANCH && restart.len == 4'd4,
        "mispredict outcome");
    check(!restart.hi_fault && !fence_i && !sfence.valid, "mispredict side effects");
    @(negedge clk);
    idle_inputs();
    check(priv == PRIV_S && satp.mode == SATP_SV39 && hi_tval == 64'h4000,
          "privilege follows the redirect");

    // Predecode beats an override
    pd_redirect_valid = 1'b1;
    pd_redirect.ptr = inc(k);
    pd_redirect.off = 6'd6;
    pd_redirect.len = 4'd2;
    pd_redirect.target = 48'h9000;
    pd_redirect.inst_pc = 48'h4006;
    pd_redirect.taken = 1'b1;
    pd_redirect.cfi = CFI_JUMP;
    bpu_ovr_valid = 1'b1;
    bpu_ovr_ptr = 7'h09;
    @(posedge clk);
    check(flush.valid && !flush.all && flush.src == FL_PREDECODE && flush.ptr == inc(inc(k)),
          "predecode flush");
    check(
        restart.valid && restart.src == FL_PREDECODE && restart.inst_pc == 48'h4006 && restart.pc == 48'h9000,
        "predecode restart");
    @(negedge clk);
    pd_redirect_valid = 1'b0;
    @(posedge clk);
    // The override keeps block k in flight and drops only younger blocks.
    check(flush.valid && flush.src == FL_OVERRIDE && flush.ptr == inc(7'h09) && !restart.valid,
          "override flush");
    @(negedge clk);
    idle_inputs();

    // Commit-time redirects: off 0 keeps the block, off > 0 moves past it
    redirect_valid = 1'b1;
    redirect.cause = RD_FENCE_I;
    redirect.ftq_ptr = 7'h0a;
    redirect.ftq_off = 6'd0;
    redirect.target = 64'hffff_8000_0000_0000;
    redirect.priv = PRIV_S;
    redirect.satp = '{mode: SATP_SV48, asid: 16'h1, ppn: 44'h1};
    @(posedge clk);
    check(fence_i && !sfence.valid && flush.ptr == 7'h0a && restart.commit_time,
          "fence.i redirect");
    check(!restart.hi_fault, "canonical Sv48 target");
    @(negedge clk);
    redirect.cause = RD_SFENCE_VMA;
    redirect.ftq_off = 6'd8;
    redirect.target = 64'h0001_0000_0000_0000;
    redirect.priv = PRIV_M;
    redirect.sfence_va_valid = 1'b1;
    redirect.sfence_va = 64'h1234_5000;
    redirect.sfence_asid_valid = 1'b1;
    redirect.sfence_asid = 16'h77;
    @(posedge clk);
    check(
        sfence.valid && sfence.va_valid && sfence.va == 48'h1234_5000 && sfence.asid == 16'h77 && !fence_i,
        "sfence pulse");
    check(flush.ptr == 7'h0b && restart.hi_fault, "bare target above 48 bits");
    @(negedge clk);
    idle_inputs();
    check(hi_tval == 64'h0001_0000_0000_0000 && priv == PRIV_M, "tval of the last redirect");

    // Restart point follows queue writes; the watchdog restarts there.
    uq_wr_fire = 1'b1;
    uq_wr_last_ptr = 7'h0c;
    uq_wr_last_end = 7'd36;
    @(negedge clk);
    idle_inputs();

    // A delivery hang fills the FTQ while blocks are still owed. The full
    // FTQ must not stop the count.
    ftq_owed = 1'b1;
    ftq_full = 1'b1;
    run_until_watchdog(3 * WD_LIMIT, waited);
    check(waited == WD_LIMIT + 1, $sformatf(
          "hang with a full FTQ: watchdog after %0d cycles", waited));
    check(fired_ptr == 7'h0c && fired_off == 7'd36, "watchdog restarts at the restart point");

    // Everything fetched and a parcel waits behind a full FTQ: a slow backend,
    // not a hang.
    ftq_owed = 1'b0;
    aligner_holds_parcel = 1'b1;
    run_until_watchdog(3 * WD_LIMIT, waited);
    check(waited < 0, "watchdog fired behind a slow backend");

    // A demand fill pauses the count, progress clears it.
    ftq_full = 1'b0;
    ftq_owed = 1'b1;
    ic_demand_wait = 1'b1;
    run_until_watchdog(2 * WD_LIMIT, waited);
    check(waited < 0, "watchdog fired during a demand fill");
    ic_demand_wait = 1'b0;
    repeat (WD_LIMIT / 2) @(negedge clk);
    uq_deliver_fire = 1'b1;
    @(negedge clk);
    uq_deliver_fire = 1'b0;
    run_until_watchdog(3 * WD_LIMIT, waited);
    check(waited == WD_LIMIT + 1, $sformatf("watchdog after progress: %0d cycles", waited));

    // A micro-op cache refetch at the restart point beats predecode and an
    // override, loses to a backend redirect, and moves nothing but the fetch
    // side.
    uq_wr_fire = 1'b1;
    uq_wr_last_ptr = 7'h0e;
    uq_wr_last_end = 7'd34;
    @(negedge clk);
    idle_inputs();
    uc_refetch_valid = 1'b1;
    uc_refetch_ptr = 7'h0e;
    uc_refetch_off = 7'd34;
    pd_redirect_valid = 1'b1;
    pd_redirect.ptr = 7'h0f;
    bpu_ovr_valid = 1'b1;
    bpu_ovr_ptr = 7'h10;
    @(posedge clk);
    check(
        flush.valid && !flush.all && flush.src == FL_REFETCH && flush.ptr == 7'h0e &&
          flush.off == 7'd34,
        "refetch flush at the restart point");
    check(!restart.valid && !wd_err.valid && !fence_i && !sfence.valid, "refetch side effects");
    @(negedge clk);
    pd_redirect_valid = 1'b0;
    bpu_ovr_valid = 1'b0;
    redirect_valid = 1'b1;
    redirect.cause = RD_MISPREDICT;
    redirect.ftq_ptr = 7'h0e;
    redirect.ftq_off = 6'd4;
    redirect.priv = PRIV_M;
    @(posedge clk);
    check(flush.src == FL_BACKEND && flush.all, "backend beats a refetch");
    @(negedge clk);
    idle_inputs();

    // Blocks held by the micro-op path are owed, so a hang there is caught.
    uc_busy = 1'b1;
    run_until_watchdog(3 * WD_LIMIT, waited);
    check(waited == WD_LIMIT + 1, $sformatf("hang in the micro-op path: %0d cycles", waited));
    check(fired_ptr == 7'h0f && fired_off == 7'd0, "watchdog after a mispredict restarts at k+1");

    // A refetch in the cycle the watchdog fires loses to it.
    run_until_watchdog(WD_LIMIT, waited);
    check(waited < 0, "watchdog fired early");
    uc_refetch_valid = 1'b1;
    uc_refetch_ptr   = 7'h0f;
    @(posedge clk);
    check(flush.src == FL_WATCHDOG && wd_err.valid, "watchdog beats a refetch");
    @(negedge clk);
    idle_inputs();
    uc_busy  = 1'b0;

    // A backend redirect in the firing cycle wins.
    ftq_owed = 1'b1;
    run_until_watchdog(WD_LIMIT - 1, waited);
    redirect_valid = 1'b1;
    redirect.cause = RD_TRAP;
    redirect.ftq_ptr = 7'h0d;
    redirect.ftq_off = 6'd2;
    redirect.priv = PRIV_M;
    @(posedge clk);
    check(flush.src == FL_BACKEND && !wd_err.valid, "backend beats the watchdog");
    @(negedge clk);
    idle_inputs();
    ftq_owed = 1'b0;
    @(negedge clk);

    // EARLY REDIRECT OF THE MICRO-OP PATH
    // Alone it gives predecode's flush and restart, with the call's kind and address
    // for the return stack's push
    uc_redirect_valid = 1'b1;
    uc_redirect.ptr = 7'h11;
    uc_redirect.off = 6'd30;
    uc_redirect.len = 4'd4;
    uc_redirect.inst_pc = 48'h7000_101e;
    uc_redirect.target = 48'h7000_4000;
    uc_redirect.taken = 1'b1;
    uc_redirect.cfi = CFI_CALL;
    @(posedge clk);
    check(
        flush.valid && !flush.all && flush.src == FL_PREDECODE && flush.ptr == 7'h12 &&
          flush.off == '0,
        "micro-op early redirect flush");
    check(
        restart.valid && restart.src == FL_PREDECODE && restart.ptr == 7'h11 &&
          restart.off == 6'd30 && restart.len == 4'd4 && restart.inst_pc == 48'h7000_101e &&
          restart.pc == 48'h7000_4000 && restart.taken && restart.cfi == CFI_CALL &&
          !restart.commit_time,
        "micro-op early redirect restart");
    check(uc_redirect_taken, "micro-op early redirect taken");
    @(negedge clk);
    idle_inputs();

    // With both paths in one cycle the older block wins, in either order
    for (int older_uc = 0; older_uc < 2; older_uc++) begin
      uc_redirect_valid = 1'b1;
      uc_redirect.ptr = older_uc ? 7'h13 : 7'h14;
      uc_redirect.inst_pc = 48'h5000;
      uc_redirect.target = 48'h5100;
      uc_redirect.cfi = CFI_JUMP;
      uc_redirect.taken = 1'b1;
      uc_redirect.len = 4'd4;
      pd_redirect_valid = 1'b1;
      pd_redirect.ptr = older_uc ? 7'h14 : 7'h13;
      pd_redirect.inst_pc = 48'h6000;
      pd_redirect.target = 48'h6100;
      pd_redirect.cfi = CFI_JUMP;
      pd_redirect.taken = 1'b1;
      pd_redirect.len = 4'd2;
      @(posedge clk);
      check(
          flush.valid && flush.src == FL_PREDECODE && flush.ptr == 7'h14 &&
            restart.ptr == 7'h13 && restart.pc == (older_uc ? 48'h5100 : 48'h6100),
          $sformatf("older early redirect wins (%s older)", older_uc ? "micro-op" : "predecode"));
      check(uc_redirect_taken == (older_uc == 1), "micro-op early redirect taken only when older");
      @(negedge clk);
      idle_inputs();
    end

    // A backend redirect beats it, and it beats an override
    uc_redirect_valid = 1'b1;
    uc_redirect.ptr = 7'h15;
    uc_redirect.target = 48'h5200;
    bpu_ovr_valid = 1'b1;
    bpu_ovr_ptr = 7'h16;
    @(posedge clk);
    check(flush.src == FL_PREDECODE && flush.ptr == 7'h16 && restart.pc == 48'h5200,
          "micro-op early redirect beats an override");
    @(negedge clk);
    bpu_ovr_valid = 1'b0;
    redirect_valid = 1'b1;
    redirect.cause = RD_MISPREDICT;
    redirect.ftq_ptr = 7'h17;
    redirect.ftq_off = 6'd2;
    redirect.target = 64'h8000;
    redirect.priv = PRIV_M;
    @(posedge clk);
    check(flush.src == FL_BACKEND && flush.all && restart.pc == 48'h8000,
          "backend beats a micro-op early redirect");
    check(!uc_redirect_taken, "micro-op early redirect taken under a backend redirect");
    @(negedge clk);
    idle_inputs();

    // TRAP VALUE OF STRAIGHT CODE PAST THE END
    // 2^48 in bare translation, the first non-canonical address under Sv48
    bpu_wrap = 1'b1;
    @(negedge clk);
    bpu_wrap = 1'b0;
    check(hi_tval == 64'h0001_0000_0000_0000, $sformatf("bare wrap tval %h", hi_tval));
    redirect_valid = 1'b1;
    redirect.cause = RD_XRET;
    redirect.ftq_ptr = 7'h02;
    redirect.ftq_off = 6'd4;
    redirect.priv = PRIV_S;
    redirect.satp.mode = 4'(SATP_SV48);
    redirect.target = 64'h0000_7fff_ffff_ff00;
    bpu_wrap = 1'b1;
    @(negedge clk);
    idle_inputs();
    check(hi_tval == 64'h0000_7fff_ffff_ff00, "backend redirect beats the wrap");
    bpu_wrap = 1'b1;
    @(negedge clk);
    bpu_wrap = 1'b0;
    check(hi_tval == 64'h0000_8000_0000_0000, $sformatf("Sv48 wrap tval %h", hi_tval));

    // SMALL LIMITS
    // A limit below the floor acts as the floor.
    aligner_holds_parcel = 1'b0;
    @(negedge clk);
    foreach (small_limits[i]) begin
      wd_limit = small_limits[i];
      ftq_owed = 1'b1;
      run_until_watchdog(2 * WD_FLOOR, waited);
      check(waited == WD_FLOOR + 1, $sformatf("limit %0d: watchdog after %0d cycles",
                                              small_limits[i], waited));
      ftq_owed = 1'b0;
      @(negedge clk);
    end
    wd_limit = 16'(WD_FLOOR + 36);
    ftq_owed = 1'b1;
    run_until_watchdog(4 * WD_FLOOR, waited);
    check(waited == WD_FLOOR + 37, $sformatf("limit %0d: watchdog after %0d cycles", wd_limit,
                                             waited));

    // A refetch that wins over an early redirect restarts neither the count
    // nor the bound of the bench's assertions.
    run_until_watchdog(20, waited);
    check(waited < 0, "watchdog fired early before a refetch");
    uc_refetch_valid = 1'b1;
    uc_refetch_ptr = point_ptr();
    uc_refetch_off = point_off();
    pd_redirect_valid = 1'b1;
    pd_redirect.ptr = inc(point_ptr());
    @(posedge clk);
    check(flush.src == FL_REFETCH, "refetch beats predecode");
    @(negedge clk);
    idle_inputs();
    run_until_watchdog(4 * WD_FLOOR, waited);
    check(waited == WD_FLOOR + 36 - 20, $sformatf("watchdog %0d cycles after a refetch", waited));
    ftq_owed = 1'b0;
    @(negedge clk);

    // Refetches at the restart point, each followed by an early redirect,
    // with nothing written to the queue: a hang that the watchdog ends.
    wd_limit = 16'(WD_FLOOR);
    ftq_owed = 1'b1;
    waited   = -1;
    for (int c = 1; c <= 4 * WD_FLOOR && waited < 0; c++) begin
      uc_refetch_valid = (c % 11) == 0;
      uc_refetch_ptr = point_ptr();
      uc_refetch_off = point_off();
      pd_redirect_valid = (c % 11) == 4;
      pd_redirect.ptr = inc(point_ptr());
      @(posedge clk);
      if (flush.valid && flush.src == FL_WATCHDOG) begin
        waited = c;
      end
      @(negedge clk);
    end
    idle_inputs();
    check(waited == WD_FLOOR + 1, $sformatf(
          "refetch and early redirect loop: watchdog after %0d cycles", waited));
    ftq_owed = 1'b0;
    @(negedge clk);

    // A loop of an early redirect, two refetches and an override at one
    // restart point, with nothing owed in the cycle after each early redirect
    // and nothing written: fetch went round its own flushes, so the cycle
    // with nothing owed must not restart the count.
    uq_wr_fire = 1'b1;
    uq_wr_last_ptr = 7'h08;
    uq_wr_last_end = 7'd8;
    @(negedge clk);
    idle_inputs();
    waited = -1;
    for (int c = 1; c <= 4 * WD_FLOOR && waited < 0; c++) begin
      ftq_owed = (c % 16) != 2;
      pd_redirect_valid = (c % 16) == 1;
      pd_redirect.ptr = point_ptr();
      pd_redirect.off = 6'(point_off());
      uc_refetch_valid = (c % 16) == 5 || (c % 16) == 9;
      uc_refetch_ptr = point_ptr();
      uc_refetch_off = point_off();
      bpu_ovr_valid = (c % 16) == 15;
      bpu_ovr_ptr = 7'h0c;
      @(posedge clk);
      if (flush.valid && flush.src == FL_WATCHDOG) begin
        waited = c;
        fired_ptr = flush.ptr;
        fired_off = flush.off;
      end
      @(negedge clk);
    end
    idle_inputs();
    ftq_owed = 1'b0;
    check(waited == WD_FLOOR + 1, $sformatf(
          "early redirect, refetch and override loop: watchdog after %0d cycles", waited));
    check(waited < 0 || (fired_ptr == 7'h08 && fired_off == 7'd8),
          "watchdog restarts the loop at its restart point");
    @(negedge clk);

    // An early redirect and then nothing owed: the redirecting instruction
    // never reached the queue, so the count runs to the limit.
    pd_redirect_valid = 1'b1;
    pd_redirect.ptr   = point_ptr();
    @(negedge clk);
    idle_inputs();
    run_until_watchdog(2 * WD_FLOOR, waited);
    check(waited == WD_FLOOR + 1, $sformatf(
          "early redirect with nothing written: watchdog after %0d cycles", waited));

    // Nothing owed after a queue write, with or without an early redirect
    // before it, is idle and never ends in a restart.
    pd_redirect_valid = 1'b1;
    pd_redirect.ptr   = point_ptr();
    @(negedge clk);
    idle_inputs();
    uq_wr_fire = 1'b1;
    uq_wr_last_ptr = 7'h0a;
    uq_wr_last_end = 7'd4;
    @(negedge clk);
    idle_inputs();
    run_until_watchdog(4 * WD_FLOOR, waited);
    check(waited < 0, "watchdog fired on an idle front end after a queue write");
    wd_limit = 16'(WD_LIMIT);
    @(negedge clk);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("recovery test failed");
    end
    $finish;
  end

endmodule
