// Reset of the routed micro-op cache netlist from unknown register values, then a loop built and served.
module tb_uop_cache_gate;
  import wh_pkg::*;

  localparam string GATE_NAME = "tb_uop_cache_gate";
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int IN_W = CFG.decode_w;
  localparam int DW = CFG.deliver_w;
  localparam int UOP_W = $bits(wh_uop_t);
  localparam int IC_LATENCY = 5;
  localparam int LOOP_LEN = 8;  // instructions in the loop body
  localparam int LOOP_PASSES = 40;
  localparam int PUSH_GAP = 6;  // cycles between passes
  localparam int IN_FLIGHT = 8;  // blocks pushed and not yet delivered
  localparam logic [VA_W-1:0] LOOP_PC = 48'h0000_8000_1000;

  `include "wh_gate_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  // The netlist carries the micro-op lanes as one vector, lane 0 at the top.
  wh_flush_t flush;
  wh_restart_t restart;
  logic fence_i;
  logic uc_en;
  logic parity_en;
  logic [3:0] uc_enter;
  logic fetch_valid;
  logic fetch_ready;
  wh_ftq_ptr_t fetch_ptr;
  wh_block_t fetch_block;
  logic ic_fetch_valid;
  logic ic_fetch_ready;
  logic ovr_valid;
  wh_ftq_ptr_t ovr_ptr;
  wh_block_t ovr_block;
  logic itlb_own;
  logic itlb_req_valid;
  logic [VA_W-1:0] itlb_req_va;
  logic itlb_req_hi_fault;
  wh_xlate_t itlb_rsp;
  logic [IN_W-1:0] ic_uop_valid;
  wh_uop_t ic_lane[IN_W];
  logic [IN_W*UOP_W-1:0] ic_uop;
  logic ic_wr_en;
  logic ic_drop;
  logic uq_ready;
  logic uq_wr_fire;
  wh_ftq_ptr_t uq_wr_last_ptr;
  logic [BLOCK_OFF_W:0] uq_wr_last_end;
  logic [DW-1:0] wr_valid;
  logic [DW*UOP_W-1:0] wr_uop;
  wh_ic_inval_t [1:0] ic_inval;
  logic refetch_valid;
  wh_ftq_ptr_t refetch_ptr;
  logic [BLOCK_OFF_W:0] refetch_off;
  logic redirect_valid;
  wh_pd_redirect_t redirect;
  logic redirect_taken;
  logic busy;
  logic pd_valid;
  wh_ftq_ptr_t pd_ptr;
  wh_pd_info_t pd;
  wh_err_t err;

  always_comb begin
    for (int lane = 0; lane < IN_W; lane++) ic_uop[(IN_W-1-lane)*UOP_W+:UOP_W] = ic_lane[lane];
  end

  function automatic wh_uop_t wr_lane(int lane);
    return wr_uop[(DW-1-lane)*UOP_W+:UOP_W];
  endfunction

  wh_uop_cache dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .restart(restart),
      .fence_i(fence_i),
      .uc_en(uc_en),
      .parity_en(parity_en),
      .uc_enter(uc_enter),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_ptr(fetch_ptr),
      .fetch_block(fetch_block),
      .ic_fetch_valid(ic_fetch_valid),
      .ic_fetch_ready(ic_fetch_ready),
      .ovr_valid(ovr_valid),
      .ovr_ptr(ovr_ptr),
      .ovr_block(ovr_block),
      .itlb_own(itlb_own),
      .itlb_req_valid(itlb_req_valid),
      .itlb_req_va(itlb_req_va),
      .itlb_req_hi_fault(itlb_req_hi_fault),
      .itlb_rsp(itlb_rsp),
      .ic_uop_valid(ic_uop_valid),
      .ic_uop(ic_uop),
      .ic_wr_en(ic_wr_en),
      .ic_drop(ic_drop),
      .uq_ready(uq_ready),
      .uq_wr_fire(uq_wr_fire),
      .uq_wr_last_ptr(uq_wr_last_ptr),
      .uq_wr_last_end(uq_wr_last_end),
      .wr_valid(wr_valid),
      .wr_uop(wr_uop),
      .ic_inval(ic_inval),
      .refetch_valid(refetch_valid),
      .refetch_ptr(refetch_ptr),
      .refetch_off(refetch_off),
      .redirect_valid(redirect_valid),
      .redirect(redirect),
      .redirect_taken(redirect_taken),
      .busy(busy),
      .pd_valid(pd_valid),
      .pd_ptr(pd_ptr),
      .pd(pd),
      .err(err)
  );

  // ---------------------------------------------------------------------------
  // IDLE INPUTS
  // ---------------------------------------------------------------------------
  initial begin
    fence_i = 1'b0;
    uc_en = 1'b1;
    parity_en = 1'b1;
    uc_enter = 4'd2;
    ic_fetch_ready = 1'b1;
    ovr_valid = 1'b0;
    ovr_ptr = '0;
    ovr_block = '0;
    uq_ready = 1'b1;
    ic_inval = '0;
  end

  // ---------------------------------------------------------------------------
  // LOOP PROGRAM
  // ---------------------------------------------------------------------------
  // Every block is one pass of a loop of 4-byte instructions whose last one
  // branches back to the start.
  function automatic wh_block_t loop_block();
    wh_block_t b;
    b = '0;
    b.start = LOOP_PC;
    b.len = BLOCK_OFF_W'(4 * LOOP_LEN);
    b.taken = 1'b1;
    b.cfi_off = BLOCK_OFF_W'(4 * (LOOP_LEN - 1));
    b.cfi_kind = CFI_BRANCH;
    b.target = LOOP_PC;
    return b;
  endfunction

  function automatic wh_uop_t expected_uop(wh_ftq_ptr_t ptr, int off);
    wh_uop_t u;
    logic [VA_W-1:0] pc;
    bit last;
    pc = LOOP_PC + VA_W'(off);
    last = off == 4 * (LOOP_LEN - 1);
    u = '0;
    u.pc = pc;
    u.ftq_ptr = ptr;
    u.ftq_off = BLOCK_OFF_W'(off);
    u.len = 4'd4;
    u.fuse = FUSE_NONE;
    u.op = last ? OP_BEQ : OP_ADD;
    u.op2 = OP_ILLEGAL;
    u.rd = '{1'b1, 1'b0, 5'(pc[6:2])};
    u.rs1 = '{1'b1, 1'b0, 5'(pc[7:3])};
    u.imm = 64'(pc) ^ 64'h5a5a;
    u.cfi = last ? CFI_BRANCH : CFI_NONE;
    u.target = last ? LOOP_PC : '0;
    u.instr = 32'(pc) ^ 32'hdead_0000;
    u.pred_taken = last;
    u.pred_npc = last ? LOOP_PC : pc + VA_W'(4);
    return u;
  endfunction

  // ---------------------------------------------------------------------------
  // FTQ MODEL
  // ---------------------------------------------------------------------------
  wh_ftq_ptr_t bpu_ptr = '0;
  wh_ftq_ptr_t fch_ptr = '0;
  bit started = 1'b0;

  function automatic wh_ftq_ptr_t inc(wh_ftq_ptr_t ptr);
    if (32'(ptr[FTQ_IDX_W-1:0]) == CFG.ftq_entries - 1) begin
      return {~ptr[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    end
    return ptr + 1'b1;
  endfunction

  assign fetch_valid = started && fch_ptr != bpu_ptr;
  assign fetch_ptr   = fch_ptr;
  assign fetch_block = loop_block();

  // ---------------------------------------------------------------------------
  // RECOVERY MODEL
  // ---------------------------------------------------------------------------
  logic backend_valid = 1'b0;

  // An early redirect of the micro-op path is taken when nothing outranks it.
  always_comb begin
    flush = '0;
    restart = '0;
    redirect_taken = 1'b0;
    if (backend_valid) begin
      flush.valid = 1'b1;
      flush.src   = FL_BACKEND;
      flush.all   = 1'b1;
      flush.ptr   = bpu_ptr;
    end else if (refetch_valid === 1'b1) begin
      flush.valid = 1'b1;
      flush.src   = FL_REFETCH;
      flush.ptr   = refetch_ptr;
      flush.off   = refetch_off;
    end else if (redirect_valid === 1'b1) begin
      flush.valid = 1'b1;
      flush.src = FL_PREDECODE;
      flush.ptr = 32'(redirect.ptr[FTQ_IDX_W-1:0]) == CFG.ftq_entries - 1 ?
          {~redirect.ptr[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}} : redirect.ptr + 1'b1;
      restart.valid = 1'b1;
      restart.src = FL_PREDECODE;
      restart.ptr = redirect.ptr;
      restart.off = redirect.off;
      restart.len = redirect.len;
      restart.pc = redirect.target;
      restart.taken = redirect.taken;
      restart.cfi = redirect.cfi;
      redirect_taken = 1'b1;
    end
  end

  function automatic logic killed(wh_ftq_ptr_t ptr);
    return flush.valid && (flush.all || !ftq_older(ptr, flush.ptr));
  endfunction

  // ---------------------------------------------------------------------------
  // TRANSLATION MODEL
  // ---------------------------------------------------------------------------
  // Every page hits, with the physical page equal to the virtual one.
  always_ff @(posedge clk) begin
    logic request;
    logic [VA_W-1:0] va;
    request = itlb_own ? itlb_req_valid : (ic_fetch_valid && ic_fetch_ready);
    va = itlb_own ? itlb_req_va : fetch_block.start;
    itlb_rsp <= '0;
    if (request === 1'b1) begin
      itlb_rsp.hit <= 1'b1;
      itlb_rsp.pa  <= PA_W'(va);
    end
  end

  // ---------------------------------------------------------------------------
  // I-CACHE PATH MODEL
  // ---------------------------------------------------------------------------
  // A block taken by the I-cache is offered as micro-ops IC_LATENCY cycles
  // later, IN_W at a time, from the first byte still owed.
  longint ic_taken[wh_ftq_ptr_t];
  wh_ftq_ptr_t ic_ptr = '0;
  int ic_off = 0;
  longint cycle = 0;

  always_comb begin
    wh_ftq_ptr_t ptr;
    int off;
    ic_uop_valid = '0;
    for (int lane = 0; lane < IN_W; lane++) ic_lane[lane] = '0;
    ptr = ic_ptr;
    off = ic_off;
    if (ptr != bpu_ptr && off >= 4 * LOOP_LEN) begin
      off -= 4 * LOOP_LEN;
      ptr = inc(ptr);
    end
    if (rst_n && ic_taken.exists(ptr) && ic_taken[ptr] <= cycle) begin
      for (int lane = 0; lane < IN_W && off < 4 * LOOP_LEN; lane++) begin
        ic_lane[lane] = expected_uop(ptr, off);
        ic_uop_valid[lane] = 1'b1;
        off += 4;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // QUEUE MODEL
  // ---------------------------------------------------------------------------
  wh_ftq_ptr_t exp_ptr = '0;
  int exp_off = 0;
  int uc_uops = 0;
  int ic_uops = 0;
  int refetches = 0;

  wh_uop_t q_uop[DW];
  logic [DW-1:0] q_valid;
  logic [DW-1:0] q_keep;
  logic from_uc;

  always_comb begin
    from_uc = wr_valid != '0;
    for (int lane = 0; lane < DW; lane++) begin
      q_uop[lane]   = wr_lane(lane);
      q_valid[lane] = wr_valid[lane];
      if (!from_uc && lane < IN_W) begin
        q_uop[lane]   = ic_lane[lane];
        q_valid[lane] = ic_uop_valid[lane] && ic_wr_en;
      end
    end
    for (int lane = 0; lane < DW; lane++) begin
      q_keep[lane] = q_valid[lane] && !killed(wh_ftq_ptr_t'(q_uop[lane].ftq_ptr)) &&
          (lane == 0 || q_keep[lane-1]);
    end
  end

  assign uq_wr_fire = q_keep[0] && uq_ready;

  always_comb begin
    uq_wr_last_ptr = '0;
    uq_wr_last_end = '0;
    for (int lane = 0; lane < DW; lane++) begin
      if (q_keep[lane]) begin
        uq_wr_last_ptr = q_uop[lane].ftq_ptr;
        uq_wr_last_end = {1'b0, q_uop[lane].ftq_off} + (BLOCK_OFF_W + 1)'(q_uop[lane].len);
      end
    end
  end

  // Fields that the line format keeps
  function automatic bit same_uop(wh_uop_t a, wh_uop_t b);
    return a.pc === b.pc && a.ftq_ptr === b.ftq_ptr && a.ftq_off === b.ftq_off &&
        a.len === b.len && a.rvc === b.rvc && a.fused === b.fused && a.fuse === b.fuse &&
        a.op === b.op && a.op2 === b.op2 && a.rd === b.rd && a.rs1 === b.rs1 && a.imm === b.imm &&
        a.cfi === b.cfi && a.target === b.target && a.pred_taken === b.pred_taken &&
        a.pred_npc === b.pred_npc && a.exc_valid === b.exc_valid && a.instr === b.instr;
  endfunction

  // The written micro-ops must continue the loop's stream.
  always @(posedge clk) begin
    if (rst_n && checking) begin
      cycle <= cycle + 1;

      if (uq_wr_fire === 1'b1) begin
        for (int lane = 0; lane < DW; lane++) begin
          if (q_keep[lane] === 1'b1) begin
            string path;
            path = from_uc ? "micro-op path" : "I-cache path";
            if (exp_off >= 4 * LOOP_LEN) begin
              exp_off -= 4 * LOOP_LEN;
              exp_ptr = inc(exp_ptr);
            end
            check_true($sformatf("%s lane %0d off the loop at pc %h", path, lane, q_uop[lane].pc),
                       same_uop(q_uop[lane], expected_uop(exp_ptr, exp_off)));
            exp_off += 4;
            if (from_uc) uc_uops++;
            else ic_uops++;
          end
        end
        if (!from_uc) begin
          ic_ptr <= exp_ptr;
          ic_off <= exp_off;
        end
      end else if (ic_drop === 1'b1 && ic_uop_valid != '0) begin
        // Copies already written by the micro-op path drain into nothing.
        ic_ptr <= exp_ptr;
        ic_off <= exp_off;
      end

      if (fetch_valid && fetch_ready === 1'b1) begin
        fch_ptr <= inc(fch_ptr);
        if (ic_fetch_valid === 1'b1) ic_taken[fch_ptr] = cycle + IC_LATENCY;
      end

      if (flush.valid) begin
        fch_ptr <= flush.ptr;
        exp_ptr <= flush.ptr;
        exp_off <= flush.all ? 0 : int'(flush.off);
        ic_ptr  <= flush.ptr;
        ic_off  <= flush.all ? 0 : int'(flush.off);
        foreach (ic_taken[ptr]) begin
          if (flush.all || !ftq_older(ptr, flush.ptr)) ic_taken.delete(ptr);
        end
        if (!flush.all) refetches++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Every valid, ready, drop and count must be known from the reset edge on,
  // and a payload whenever its valid is high.
  always @(negedge clk) begin
    if (checking) begin
      check_known("fetch_ready", $isunknown(fetch_ready));
      check_known("ic_fetch_valid", $isunknown(ic_fetch_valid));
      check_known("itlb_own", $isunknown(itlb_own));
      check_known("itlb_req_valid", $isunknown(itlb_req_valid));
      check_known("ic_wr_en", $isunknown(ic_wr_en));
      check_known("ic_drop", $isunknown(ic_drop));
      check_known("wr_valid", $isunknown(wr_valid));
      check_known("refetch_valid", $isunknown(refetch_valid));
      check_known("redirect_valid", $isunknown(redirect_valid));
      check_known("busy", $isunknown(busy));
      check_known("pd_valid", $isunknown(pd_valid));
      check_known("err.valid", $isunknown(err.valid));
      if (itlb_req_valid === 1'b1) begin
        check_known("itlb_req", $isunknown({itlb_req_va, itlb_req_hi_fault}));
      end
      for (int lane = 0; lane < DW; lane++) begin
        if (wr_valid[lane] === 1'b1) check_known("wr_uop", $isunknown(wr_lane(lane)));
      end
      if (refetch_valid === 1'b1) check_known("refetch", $isunknown({refetch_ptr, refetch_off}));
      if (redirect_valid === 1'b1) check_known("redirect", $isunknown(redirect));
      if (pd_valid === 1'b1) check_known("pd", $isunknown({pd_ptr, pd}));
      if (err.valid === 1'b1) check_known("err", $isunknown(err));
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // After the idle run a backend restart sets the stream's start, and the
  // loop is pushed a pass at a time until the micro-op path has served two.
  function automatic int in_flight();
    int count;
    wh_ftq_ptr_t ptr;
    count = 0;
    ptr   = exp_ptr;
    while (ptr != bpu_ptr && count <= IN_FLIGHT) begin
      ptr = inc(ptr);
      count++;
    end
    return count;
  endfunction

  initial begin
    int idle;
    gate_reset();

    @(negedge clk) backend_valid = 1'b1;
    @(negedge clk) backend_valid = 1'b0;
    started = 1'b1;

    for (int pass = 0; pass < LOOP_PASSES && uc_uops < 2 * LOOP_LEN; pass++) begin
      if (in_flight() < IN_FLIGHT) bpu_ptr = inc(bpu_ptr);
      repeat (PUSH_GAP) @(negedge clk);
    end

    idle = 0;
    for (int c = 0; c < 400 && idle < 20; c++) begin
      @(negedge clk);
      if (fch_ptr == bpu_ptr && busy === 1'b0 && uq_wr_fire === 1'b0 && ic_uop_valid == '0) idle++;
      else idle = 0;
    end
    if (exp_off >= 4 * LOOP_LEN) begin
      exp_off -= 4 * LOOP_LEN;
      exp_ptr = inc(exp_ptr);
    end
    check_true($sformatf(
               "stream stopped at block %0d offset %0d of %0d blocks", exp_ptr, exp_off, bpu_ptr),
               exp_ptr == bpu_ptr && exp_off == 0);
    check_true("no micro-op from the I-cache path", ic_uops != 0);
    check_true("no micro-op from the micro-op cache", uc_uops != 0);
    gate_finish($sformatf(
                "%0d micro-ops from the I-cache path and %0d from the cache, %0d refetches",
                ic_uops,
                uc_uops,
                refetches
                ));
  end
endmodule
