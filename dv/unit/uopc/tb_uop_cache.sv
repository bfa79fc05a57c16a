// Directed tests of the micro-op cache against a model of the FTQ, the I-cache path, recovery and the queue.
module tb_uop_cache;
  import wh_pkg::*;

  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int unsigned IN_W = CFG.decode_w;
  localparam int unsigned DW = CFG.deliver_w;
  localparam int unsigned SETS = CFG.uc_sets;
  localparam int unsigned WAYS = CFG.uc_ways;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned IC_LATENCY = 5;
  localparam logic [VA_W-1:0] BASE = 48'h0000_8000_1000;
  localparam logic [PA_W-1:PAGE_OFF_W] PA_FLIP = 36'h0_0005_0;  // PA page = VA page ^ PA_FLIP

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  wh_flush_t flush;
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
  wh_uop_t ic_uop[IN_W];
  logic ic_wr_en;
  logic ic_drop;
  logic uq_ready;
  logic uq_wr_fire;
  wh_ftq_ptr_t uq_wr_last_ptr;
  logic [BLOCK_OFF_W:0] uq_wr_last_end;
  logic [DW-1:0] wr_valid;
  wh_uop_t wr_uop[DW];
  wh_ic_inval_t [1:0] ic_inval;
  logic refetch_valid;
  wh_ftq_ptr_t refetch_ptr;
  logic [BLOCK_OFF_W:0] refetch_off;
  logic busy;
  wh_err_t err;
  logic pd_valid;
  wh_ftq_ptr_t pd_ptr;
  wh_pd_info_t pd;

  wh_uop_cache #(
      .CFG  (CFG),
      .IN_W (IN_W),
      .uop_t(wh_uop_t)
  ) dut (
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
      .redirect_valid(rd_valid),
      .redirect(rd),
      .redirect_taken(rd_taken),
      .busy(busy),
      .pd_valid(pd_valid),
      .pd_ptr(pd_ptr),
      .pd(pd),
      .err(err)
  );

  // ---------------------------------------------------------------------------
  // PROGRAM IMAGE
  // ---------------------------------------------------------------------------
  typedef struct {
    int len;
    bit rvc;
    bit fused;
    wh_op_e op;
    wh_op_e op2;
    wh_cfi_e cfi;
    logic [VA_W-1:0] target;
  } inst_t;

  inst_t prog[logic [VA_W-1:0]];

  int errors = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) begin
      $display("ERROR: %0t: %s", $time, what);
    end
  endtask

  function automatic void put_alu(logic [VA_W-1:0] pc, bit rvc);
    prog[pc] = '{rvc ? 2 : 4, rvc, 1'b0, OP_ADD, OP_ILLEGAL, CFI_NONE, '0};
  endfunction

  function automatic void put_fused(logic [VA_W-1:0] pc);
    prog[pc] = '{8, 1'b0, 1'b1, OP_LUI, OP_ADDI, CFI_NONE, '0};
  endfunction

  function automatic void put_fused_call(logic [VA_W-1:0] pc, logic [VA_W-1:0] target);
    prog[pc] = '{8, 1'b0, 1'b1, OP_AUIPC, OP_JALR, CFI_CALL, target};
  endfunction

  function automatic void put_cfi(logic [VA_W-1:0] pc, bit rvc, wh_cfi_e kind,
                                  logic [VA_W-1:0] target);
    prog[pc] = '{
        rvc ? 2 : 4,
        rvc,
        1'b0,
        (kind == CFI_BRANCH) ? OP_BEQ : OP_JAL,
        OP_ILLEGAL,
        kind,
        target
    };
  endfunction

  // Straight code of n 4-byte instructions from pc
  function automatic void put_run(logic [VA_W-1:0] pc, int n);
    for (int i = 0; i < n; i++) begin
      put_alu(pc + VA_W'(4 * i), 1'b0);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // FTQ MODEL
  // ---------------------------------------------------------------------------
  wh_block_t blk[wh_ftq_ptr_t];
  wh_ftq_ptr_t bpu_ptr;
  wh_ftq_ptr_t fch_ptr;

  function automatic wh_ftq_ptr_t inc(wh_ftq_ptr_t p);
    if (32'(p[FTQ_IDX_W-1:0]) == CFG.ftq_entries - 1) begin
      return {~p[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    end
    return p + 1'b1;
  endfunction

  function automatic wh_block_t make_block(logic [VA_W-1:0] start, int len, bit taken, int cfi_off,
                                           wh_cfi_e kind, logic [VA_W-1:0] target);
    wh_block_t b;
    b = '0;
    b.start = start;
    b.len = BLOCK_OFF_W'(len);
    b.taken = taken;
    b.cfi_off = BLOCK_OFF_W'(cfi_off);
    b.cfi_kind = taken ? kind : CFI_NONE;
    b.target = taken ? target : '0;
    return b;
  endfunction

  // Blocks pushed and not yet delivered
  function automatic int outstanding();
    int n;
    wh_ftq_ptr_t p;
    n = 0;
    p = exp_ptr;
    while (p != bpu_ptr && n <= 2 * int'(CFG.ftq_entries)) begin
      p = inc(p);
      n++;
    end
    return n;
  endfunction

  task automatic push_block(wh_block_t b);
    blk[bpu_ptr] = b;
    bpu_ptr = inc(bpu_ptr);
  endtask

  assign fetch_valid = rst_n && fch_ptr != bpu_ptr;
  assign fetch_ptr   = fch_ptr;
  assign fetch_block = blk.exists(fch_ptr) ? blk[fch_ptr] : '0;

  // ---------------------------------------------------------------------------
  // RECOVERY MODEL
  // ---------------------------------------------------------------------------
  logic backend_valid;
  wh_ftq_ptr_t backend_ptr;
  logic ovr_flush_valid;  // override flush of the blocks from ovr_flush_ptr on
  wh_ftq_ptr_t ovr_flush_ptr;
  logic rd_valid;  // early redirect of the micro-op path
  wh_pd_redirect_t rd;
  int n_rd;
  logic rd_taken;
  wh_restart_t restart;
  wh_pd_redirect_t rd_taken_log[$];  // redirects taken, oldest first

  always_comb begin
    flush = '0;
    if (backend_valid) begin
      flush.valid = 1'b1;
      flush.src   = FL_BACKEND;
      flush.all   = 1'b1;
      flush.ptr   = backend_ptr;
    end else if (refetch_valid) begin
      flush.valid = 1'b1;
      flush.src   = FL_REFETCH;
      flush.ptr   = refetch_ptr;
      flush.off   = refetch_off;
    end else if (rd_valid) begin
      flush.valid = 1'b1;
      flush.src   = FL_PREDECODE;
      flush.ptr   = inc(rd.ptr);
    end else if (ovr_flush_valid) begin
      flush.valid = 1'b1;
      flush.src   = FL_OVERRIDE;
      flush.ptr   = ovr_flush_ptr;
    end
  end

  // Restart of prediction, as recovery forms it for the flush above
  assign rd_taken = rd_valid && !backend_valid && !refetch_valid;

  always_comb begin
    restart = '0;
    if (backend_valid) begin
      restart.valid = 1'b1;
      restart.src = FL_BACKEND;
      restart.ptr = backend_ptr;
      restart.commit_time = 1'b1;
      restart.cfi = CFI_NONE;
    end else if (rd_taken) begin
      restart.valid = 1'b1;
      restart.src = FL_PREDECODE;
      restart.ptr = rd.ptr;
      restart.off = rd.off;
      restart.len = rd.len;
      restart.pc = rd.target;
      restart.inst_pc = rd.inst_pc;
      restart.taken = rd.taken;
      restart.cfi = rd.cfi;
    end
  end

  function automatic logic killed(wh_ftq_ptr_t p);
    return flush.valid && (flush.all || !ftq_older(p, flush.ptr));
  endfunction

  // ---------------------------------------------------------------------------
  // TRANSLATION MODEL
  // ---------------------------------------------------------------------------
  logic [VPN_W-1:0] miss_vpn;  // one page that misses
  logic miss_vpn_valid;

  always_ff @(posedge clk) begin
    logic req;
    logic [VA_W-1:0] va;
    req = itlb_own ? itlb_req_valid : (ic_fetch_valid && ic_fetch_ready);
    va  = itlb_own ? itlb_req_va : fetch_block.start;
    itlb_rsp <= '0;
    if (req) begin
      if (miss_vpn_valid && va[VA_W-1:PAGE_OFF_W] == miss_vpn) begin
        itlb_rsp.miss <= 1'b1;
      end else begin
        itlb_rsp.hit <= 1'b1;
        itlb_rsp.pa  <= {va[VA_W-1:PAGE_OFF_W] ^ PA_FLIP, va[PAGE_OFF_W-1:0]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // EXPECTED STREAM
  // ---------------------------------------------------------------------------
  // Position of the next instruction owed, as block and byte offset
  wh_ftq_ptr_t exp_ptr;
  int exp_off;

  task automatic normalize(inout wh_ftq_ptr_t p, inout int off);
    while (blk.exists(
        p
    ) && p != bpu_ptr && off >= int'(blk[p].len)) begin
      off -= int'(blk[p].len);
      p = inc(p);
    end
  endtask

  function automatic wh_uop_t expected_uop(wh_ftq_ptr_t p, int off);
    wh_uop_t u;
    inst_t in;
    logic [VA_W-1:0] pc;
    int cpos;
    pc = blk[p].start + VA_W'(off);
    u  = '0;
    if (!prog.exists(pc)) begin
      return u;
    end
    in = prog[pc];
    u.pc = pc;
    u.ftq_ptr = p;
    u.ftq_off = BLOCK_OFF_W'(off);
    u.len = 4'(in.len);
    u.rvc = in.rvc;
    u.fused = in.fused;
    u.fuse = !in.fused ? FUSE_NONE : (in.op == OP_AUIPC) ? FUSE_AUIPC_JALR : FUSE_LUI_ADDI;
    u.op = in.op;
    u.op2 = in.op2;
    u.rd = '{1'b1, 1'b0, 5'(pc[6:2])};
    u.rs1 = '{1'b1, 1'b0, 5'(pc[7:3])};
    u.imm = 64'(pc) ^ 64'h5a5a;
    u.cfi = in.cfi;
    u.target = in.target;
    u.instr = 32'(pc) ^ 32'hdead_0000;
    // A fused transfer sits at its second instruction.
    cpos = off + ((in.fused && in.cfi != CFI_NONE) ? (in.rvc ? 2 : 4) : 0);
    u.pred_taken = blk[p].taken && int'(blk[p].cfi_off) == cpos;
    u.pred_npc = u.pred_taken ? blk[p].target : pc + VA_W'(in.len);
    return u;
  endfunction

  function automatic bit is_direct(wh_cfi_e kind);
    return kind == CFI_BRANCH || kind == CFI_JUMP || kind == CFI_CALL;
  endfunction

  // Early redirect owed at the instruction at off of block p, for a direct jump
  // or call in a block predicted to fall through, or a predicted-taken direct
  // transfer whose encoded target differs. A taken slot on another kind is a
  // miss, not a redirect.
  function automatic bit redirect_at(wh_ftq_ptr_t p, int off);
    inst_t in;
    logic [VA_W-1:0] pc;
    if (!blk.exists(p)) return 0;
    pc = blk[p].start + VA_W'(off);
    if (!prog.exists(pc)) return 0;
    in = prog[pc];
    if (blk[p].taken) begin
      return off == int'(blk[p].cfi_off) && in.cfi == blk[p].cfi_kind && is_direct(in.cfi) &&
          in.target != blk[p].target;
    end
    return in.cfi == CFI_JUMP || in.cfi == CFI_CALL;
  endfunction

  function automatic wh_pd_redirect_t redirect_of(wh_ftq_ptr_t p, int off);
    wh_pd_redirect_t r;
    inst_t in;
    in = prog[blk[p].start+VA_W'(off)];
    r = '0;
    r.ptr = p;
    r.off = BLOCK_OFF_W'(off);
    r.len = 4'(in.len);
    r.inst_pc = blk[p].start + VA_W'(off);
    r.target = in.target;
    r.taken = 1'b1;
    r.cfi = in.cfi;
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // I-CACHE PATH MODEL
  // ---------------------------------------------------------------------------
  // Blocks the I-cache took, with the cycle they may be delivered from
  longint ic_taken[wh_ftq_ptr_t];
  wh_ftq_ptr_t ic_ptr;
  int ic_off;
  longint cycle = 0;
  int ic_group_n;
  bit ic_span;  // a decode group runs on into the next block once it is read, as the aligner, one block at most

  always_comb begin
    wh_ftq_ptr_t p;
    int off;
    ic_uop_valid = '0;
    for (int j = 0; j < IN_W; j++) begin
      ic_uop[j] = '0;
    end
    ic_group_n = 0;
    p = ic_ptr;
    off = ic_off;
    while (blk.exists(
        p
    ) && p != bpu_ptr && off >= int'(blk[p].len)) begin
      off -= int'(blk[p].len);
      p = inc(p);
    end
    if (rst_n && ic_taken.exists(p) && ic_taken[p] <= cycle) begin
      bit spanned;
      spanned = 0;
      for (int j = 0; j < IN_W; j++) begin
        logic [VA_W-1:0] pc;
        if (ic_span && !spanned && off >= int'(blk[p].len) && inc(p) != bpu_ptr &&
            blk.exists(inc(p)) && ic_taken.exists(inc(p)) && ic_taken[inc(p)] <= cycle) begin
          off -= int'(blk[p].len);
          p = inc(p);
          spanned = 1;
        end
        pc = blk[p].start + VA_W'(off);
        // An instruction that runs past its block waits for the next block.
        if (off < int'(blk[p].len) && prog.exists(pc) &&
            off + prog[pc].len > int'(blk[p].len) &&
            !(ic_taken.exists(inc(p)) && ic_taken[inc(p)] <= cycle)) begin
          break;
        end
        if (off < int'(blk[p].len) && prog.exists(pc)) begin
          ic_uop[j] = expected_uop(p, off);
          ic_uop_valid[j] = 1'b1;
          ic_group_n = j + 1;
          off += prog[pc].len;
        end else begin
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // QUEUE MODEL AND CHECKS
  // ---------------------------------------------------------------------------
  int n_uc_uops;
  int n_ic_uops;
  int n_refetch_uc;
  int n_refetch_ic;
  int n_wait_bound;  // waits for the I-cache path that ran to their bound
  int n_err;
  wh_err_t last_err;
  logic [VA_W-1:0] forbid_pc;  // never delivered from the micro-op cache

  wh_uop_t q_uop[DW];
  logic [DW-1:0] q_valid;
  logic from_uc;

  always_comb begin
    from_uc = wr_valid != '0;
    for (int j = 0; j < DW; j++) begin
      q_uop[j]   = wr_uop[j];
      q_valid[j] = wr_valid[j];
      if (!from_uc && j < IN_W) begin
        q_uop[j]   = ic_uop[j];
        q_valid[j] = ic_uop_valid[j] && ic_wr_en;
      end
    end
  end

  logic [DW-1:0] q_keep;
  always_comb begin
    for (int j = 0; j < DW; j++) begin
      q_keep[j] = q_valid[j] && !killed(wh_ftq_ptr_t'(q_uop[j].ftq_ptr)) && (j == 0 || q_keep[j-1]);
    end
  end

  assign uq_wr_fire = q_keep[0] && uq_ready;
  always_comb begin
    uq_wr_last_ptr = '0;
    uq_wr_last_end = '0;
    for (int j = 0; j < DW; j++) begin
      if (q_keep[j]) begin
        uq_wr_last_ptr = q_uop[j].ftq_ptr;
        uq_wr_last_end = {1'b0, q_uop[j].ftq_off} + (BLOCK_OFF_W + 1)'(q_uop[j].len);
      end
    end
  end

  function automatic bit same_uop(wh_uop_t a, wh_uop_t b);
    return a.pc == b.pc && a.ftq_ptr == b.ftq_ptr && a.ftq_off == b.ftq_off && a.len == b.len &&
        a.rvc == b.rvc && a.fused == b.fused && a.fuse == b.fuse && a.op == b.op &&
        a.op2 == b.op2 && a.rd == b.rd && a.rs1 == b.rs1 && a.imm == b.imm && a.cfi == b.cfi &&
        a.target == b.target && a.pred_taken == b.pred_taken && a.pred_npc == b.pred_npc &&
        a.exc_valid == b.exc_valid && a.instr == b.instr;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // Early redirect against the stream. Block k is cut after the transfer
      // before this cycle's micro-ops are compared, and every younger block
      // is dropped.
      if (rd_valid && !backend_valid && !refetch_valid) begin
        wh_ftq_ptr_t p;
        int off;
        bit seen;
        n_rd++;
        p   = exp_ptr;
        off = exp_off;
        normalize(p, off);
        seen = 0;
        while (blk.exists(
            p
        ) && p == wh_ftq_ptr_t'(rd.ptr) && off < int'(blk[p].len) + 2 && prog.exists(
            blk[p].start + VA_W'(off)
        )) begin
          if (redirect_at(p, off)) begin
            seen = 1;
            break;
          end
          off += prog[blk[p].start+VA_W'(off)].len;
        end
        if (!seen) begin
          fail($sformatf(
               "early redirect of block %0d at offset %0d to %h with none owed",
               rd.ptr,
               rd.off,
               rd.target
               ));
        end else if (rd != redirect_of(p, off)) begin
          fail($sformatf("early redirect %p, expected %p", rd, redirect_of(p, off)));
        end else if (!from_uc || !uq_wr_fire) begin
          fail("early redirect raised without a micro-op cache write");
        end
        if (seen) begin
          blk[p].len = BLOCK_OFF_W'(off + int'(rd.len));
          blk[p].taken = 1'b1;
          blk[p].cfi_off = BLOCK_OFF_W'(off);
          blk[p].cfi_kind = rd.cfi;
          blk[p].target = rd.target;
          rd_taken_log.push_back(rd);
        end
        bpu_ptr = inc(wh_ftq_ptr_t'(rd.ptr));
      end

      // Written micro-ops against the stream
      if (uq_wr_fire) begin
        for (int j = 0; j < DW; j++) begin
          if (q_keep[j]) begin
            wh_uop_t e;
            normalize(exp_ptr, exp_off);
            e = expected_uop(exp_ptr, exp_off);
            if (from_uc && redirect_at(exp_ptr, exp_off) && !rd_valid) begin
              fail($sformatf("no early redirect for the transfer at %h", e.pc));
            end
            if (!same_uop(q_uop[j], e)) begin
              fail($sformatf(
                   "%s slot %0d: pc %h ptr %0d off %0d op %0d taken %0d npc %h tgt %h, expected pc %h ptr %0d off %0d op %0d taken %0d npc %h tgt %h",
                   from_uc ? "micro-op path" : "I-cache path",
                   j,
                   q_uop[j].pc,
                   q_uop[j].ftq_ptr,
                   q_uop[j].ftq_off,
                   q_uop[j].op,
                   q_uop[j].pred_taken,
                   q_uop[j].pred_npc,
                   q_uop[j].target,
                   e.pc,
                   e.ftq_ptr,
                   e.ftq_off,
                   e.op,
                   e.pred_taken,
                   e.pred_npc,
                   e.target
                   ));
            end
            // Fusion, interface: both instructions lie in one FTQ block.
            if (from_uc && q_uop[j].fused && blk.exists(exp_ptr) &&
                int'(q_uop[j].ftq_off) + (q_uop[j].rvc ? 2 : 4) >= int'(blk[exp_ptr].len)) begin
              fail($sformatf("fused micro-op at %h across the end of block %0d", q_uop[j].pc,
                             exp_ptr));
            end
            if (from_uc && q_uop[j].pc == forbid_pc) begin
              fail($sformatf("micro-op at %h delivered from the micro-op cache", forbid_pc));
            end
            exp_off += int'(q_uop[j].len);
            if (from_uc) n_uc_uops++;
            else n_ic_uops++;
          end
        end
        if (!from_uc) begin
          ic_off <= exp_off;
          ic_ptr <= exp_ptr;
        end
      end else if (ic_drop && ic_uop_valid != '0) begin
        // Copies the micro-op path has already written drain into nothing.
        ic_ptr <= exp_ptr;
        ic_off <= exp_off;
      end

      if (from_uc && ic_uop_valid != '0 && ic_wr_en) begin
        fail("both paths write in one cycle");
      end
      if (dut.wait_q == '1) n_wait_bound++;
      if (err.valid) begin
        n_err++;
        last_err <= err;
      end

      // FTQ fetch pointer
      if (fetch_valid && fetch_ready) begin
        fch_ptr <= inc(fch_ptr);
        if (ic_fetch_valid) begin
          ic_taken[fch_ptr] = cycle + IC_LATENCY;
        end
      end

      // Flushes
      if (flush.valid && flush.all) begin
        fch_ptr <= flush.ptr;
        exp_ptr <= flush.ptr;
        exp_off <= 0;
        ic_ptr  <= flush.ptr;
        ic_off  <= 0;
        ic_taken.delete();
      end else if (flush.valid && flush.src == FL_OVERRIDE) begin
        // The blocks from the flush on are written again. Older ones stay owed.
        wh_ftq_ptr_t next_fch;
        next_fch = (fetch_valid && fetch_ready) ? inc(fch_ptr) : fch_ptr;
        if (!ftq_older(next_fch, flush.ptr)) fch_ptr <= flush.ptr;
        bpu_ptr = flush.ptr;
        foreach (ic_taken[p]) begin
          if (!ftq_older(p, flush.ptr)) begin
            ic_taken.delete(p);
          end
        end
      end else if (flush.valid) begin
        fch_ptr <= flush.ptr;
        exp_ptr <= flush.ptr;
        exp_off <= int'(flush.off);
        ic_ptr  <= flush.ptr;
        ic_off  <= int'(flush.off);
        foreach (ic_taken[p]) begin
          if (!ftq_older(p, flush.ptr)) begin
            ic_taken.delete(p);
          end
        end
        if (refetch_valid) begin
          if (dut.req_to_uc) n_refetch_uc++;
          else n_refetch_ic++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PREDECODE SUMMARY CHECK
  // ---------------------------------------------------------------------------
  // The summary of a block the micro-op path finishes covers the micro-ops it
  // wrote for that block since the block's first line or the last flush: its
  // conditional branches and its first two transfers.
  wh_pd_info_t pd_acc;
  wh_ftq_ptr_t pd_acc_ptr;
  bit pd_acc_valid;
  wh_pd_info_t pd_done[wh_ftq_ptr_t];
  int n_pd;

  always @(posedge clk) begin
    if (!rst_n) begin
      pd_acc_valid = 1'b0;
      pd_done.delete();
    end else begin
      if (pd_valid) begin
        wh_pd_info_t e;
        e = (pd_acc_valid && pd_acc_ptr == pd_ptr) ?
            pd_acc : (pd_done.exists(pd_ptr) ? pd_done[pd_ptr] : '0);
        n_pd++;
        if (pd != e) begin
          fail($sformatf("predecode summary of block %0d: %h, expected %h", pd_ptr, pd, e));
        end
      end
      if (uq_wr_fire && from_uc) begin
        for (int j = 0; j < DW; j++) begin
          if (q_keep[j]) begin
            wh_uop_t u;
            u = q_uop[j];
            if (!pd_acc_valid || pd_acc_ptr != wh_ftq_ptr_t'(u.ftq_ptr)) begin
              if (pd_acc_valid) pd_done[pd_acc_ptr] = pd_acc;
              pd_acc = '0;
              pd_acc_ptr = u.ftq_ptr;
              pd_acc_valid = 1'b1;
            end
            if (u.cfi != CFI_NONE) begin
              int pos;
              wh_cfi_e kind;
              // Predecode sees the JALR of a fused call alone.
              pos  = (u.fuse == FUSE_AUIPC_JALR) ? (u.rvc ? 2 : 4) : 0;
              kind = (u.fuse != FUSE_AUIPC_JALR) ? u.cfi : (u.cfi == CFI_CALL) ? CFI_ICALL : CFI_IND;
              if (u.cfi == CFI_BRANCH) pd_acc.br_mask[u.ftq_off[BLOCK_OFF_W-1:1]] = 1'b1;
              for (int k = 0; k < 2; k++) begin
                if (!pd_acc.cfi_valid[k]) begin
                  pd_acc.cfi_valid[k] = 1'b1;
                  pd_acc.cfi_off[k] = u.ftq_off + BLOCK_OFF_W'(pos);
                  pd_acc.cfi_kind[k] = kind;
                  pd_acc.cfi_len[k] = u.len - 4'(pos);
                  pd_acc.cfi_target[k] = u.target;
                  break;
                end
              end
            end
          end
        end
      end
      if (flush.valid) begin
        if (pd_acc_valid) pd_done[pd_acc_ptr] = pd_acc;
        pd_acc_valid = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCES
  // ---------------------------------------------------------------------------
  task automatic backend_restart();
    @(negedge clk);
    backend_valid = 1'b1;
    backend_ptr   = bpu_ptr;
    @(negedge clk);
    backend_valid = 1'b0;
  endtask

  task automatic run_until_idle(int max_cycles);
    int idle;
    idle = 0;
    for (int c = 0; c < max_cycles && idle < 20; c++) begin
      @(negedge clk);
      if (fch_ptr == bpu_ptr && !busy && !uq_wr_fire && ic_uop_valid == '0) idle++;
      else idle = 0;
    end
    normalize(exp_ptr, exp_off);
    if (exp_ptr != bpu_ptr) begin
      fail($sformatf(
           "stream stopped at block %0d offset %0d, %0d blocks pushed", exp_ptr, exp_off, bpu_ptr));
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    backend_valid = 1'b0;
    ovr_flush_valid = 1'b0;
    ovr_flush_ptr = '0;
    fence_i = 1'b0;
    ovr_valid = 1'b0;
    ovr_ptr = '0;
    ovr_block = '0;
    ic_inval = '0;
    bpu_ptr = '0;
    fch_ptr = '0;
    exp_ptr = '0;
    exp_off = 0;
    ic_ptr = '0;
    ic_off = 0;
    blk.delete();
    ic_taken.delete();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    backend_restart();
  endtask

  // A loop body at s of n 4-byte instructions ending in a taken branch to s,
  // looped m times; the last pass falls through to a jump back to the loop.
  task automatic loop_blocks(logic [VA_W-1:0] s, int n, int m);
    for (int i = 0; i < m; i++) begin
      push_block(make_block(s, 4 * n, 1'b1, 4 * (n - 1), CFI_BRANCH, s));
    end
  endtask

  task automatic put_loop(logic [VA_W-1:0] s, int n);
    put_run(s, n - 1);
    put_cfi(s + VA_W'(4 * (n - 1)), 1'b0, CFI_BRANCH, s);
  endtask

  // Loops a block, one pass every few cycles as a backend would see it, until
  // the micro-op path delivers it
  task automatic warm(logic [VA_W-1:0] s, int n);
    int start;
    start = n_uc_uops;
    for (int i = 0; i < 40 && n_uc_uops - start < n; i++) begin
      loop_blocks(s, n, 1);
      repeat (6) @(negedge clk);
    end
    run_until_idle(400);
    if (n_uc_uops - start < n) fail($sformatf("the loop at %h never reached the micro-op path", s));
  endtask

  // ---------------------------------------------------------------------------
  // EARLY REDIRECT SEQUENCES
  // ---------------------------------------------------------------------------
  // A backend redirect raised in the cycle of the next early redirect
  bit kill_next_rd;
  int n_rd_killed;

  always @(negedge clk) begin
    if (rst_n && kill_next_rd && rd_valid) begin
      kill_next_rd = 0;
      n_rd_killed++;
      backend_valid = 1'b1;
      backend_ptr   = bpu_ptr;
      @(negedge clk);
      backend_valid = 1'b0;
    end
  end

  // A transfer at s to t, alone in its line, and a block at t that jumps
  // back. Both run from the micro-op cache once warm.
  task automatic put_jump_pair(logic [VA_W-1:0] s, logic [VA_W-1:0] t, bit rvc, wh_cfi_e kind);
    put_cfi(s, rvc, kind, t);
    put_run(s + (rvc ? 2 : 4), 8);
    put_run(t, 3);
    put_cfi(t + 12, 1'b0, CFI_JUMP, s);
  endtask

  task automatic warm_jump_pair(logic [VA_W-1:0] s, logic [VA_W-1:0] t, bit rvc, wh_cfi_e kind);
    int start;
    start = n_uc_uops;
    for (int i = 0; i < 40 && n_uc_uops - start < 10; i++) begin
      push_block(make_block(s, rvc ? 2 : 4, 1'b1, 0, kind, t));
      push_block(make_block(t, 16, 1'b1, 12, CFI_JUMP, s));
      repeat (6) @(negedge clk);
    end
    run_until_idle(400);
    if (n_uc_uops - start < 10)
      fail($sformatf("the jump at %h never reached the micro-op path", s));
  endtask

  task automatic wait_redirect(int count, int limit, string what);
    for (int c = 0; c < limit && n_rd < count; c++) @(negedge clk);
    if (n_rd < count) fail($sformatf("%s: no early redirect", what));
  endtask

  // After a backend redirect, block s predicted to fall through (or taken
  // with the wrong target) hits a line that starts with the transfer; the
  // micro-op path delivers it and redirects to t.
  task automatic early_hit(logic [VA_W-1:0] s, logic [VA_W-1:0] t, wh_block_t b, string what);
    int rds;
    int uc;
    rds = n_rd;
    uc  = n_uc_uops;
    backend_restart();
    push_block(b);
    wait_redirect(rds + 1, 40, what);
    if (n_uc_uops == uc)
      fail($sformatf("%s: the transfer did not come from the micro-op cache", what));
    if (rd_taken_log.size() > 0 && rd_taken_log[$].target != t) begin
      fail($sformatf("%s: redirect to %h, expected %h", what, rd_taken_log[$].target, t));
    end
    push_block(make_block(t, 16, 1'b1, 12, CFI_JUMP, s));
    push_block(make_block(s, b.len, b.taken, b.cfi_off, b.cfi_kind, b.target));
    wait_redirect(rds + 2, 60, {what, ", again in micro-op mode"});
    push_block(make_block(t, 16, 1'b1, 12, CFI_JUMP, s));
    run_until_idle(400);
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  string test_name;
  int uc_before;
  int refetch_before;
  int rd_before;
  int ic_before;

  // Every scenario in turn, from reset, so that one run exercises the whole unit
  localparam string SCENARIOS[26] = '{
      "loop",
      "restart_offset",
      "fused_cut",
      "pred_check",
      "multi_line",
      "inclusion",
      "fence_build",
      "parity",
      "double_match",
      "reset",
      "page_cross",
      "page_cross_end",
      "victim",
      "inval_build",
      "summary",
      "override",
      "override_held",
      "disable",
      "itlb_miss",
      "rate",
      "override_record",
      "build_burst",
      "taken_forward",
      "three_lines",
      "fold_pair",
      "build_flood"
  };

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "loop";
    uc_enter = 4'd2;
    uq_ready = 1'b1;
    ic_fetch_ready = 1'b1;
    if (test_name == "all") begin
      foreach (SCENARIOS[i]) begin
        start_scenario();
        run_scenario(SCENARIOS[i]);
        run_until_idle(200);
        report(SCENARIOS[i]);
      end
    end else begin
      start_scenario();
      run_scenario(test_name);
      run_until_idle(200);
      report(test_name);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  task automatic start_scenario();
    uc_en = 1'b1;
    parity_en = 1'b1;
    miss_vpn_valid = 1'b0;
    miss_vpn = '0;
    n_uc_uops = 0;
    n_ic_uops = 0;
    n_refetch_uc = 0;
    n_refetch_ic = 0;
    n_err = 0;
    n_pd = 0;
    n_rd = 0;
    n_rd_killed = 0;
    rd_taken_log.delete();
    kill_next_rd = 0;
    forbid_pc = '1;
    ic_span = 0;
    prog.delete();
    reset_dut();
  endtask

  task automatic report(string name);
    $display(
        "%s: micro-op path %0d, I-cache path %0d; refetches to micro-op mode %0d, to I-cache mode %0d; parity errors %0d; summaries %0d; early redirects %0d, %0d preempted",
        name, n_uc_uops, n_ic_uops, n_refetch_uc, n_refetch_ic, n_err, n_pd, n_rd, n_rd_killed);
  endtask

  task automatic run_scenario(string name);
    case (name)
      // Build from the I-cache path, switch over, and deliver a full line per block
      "loop": begin
        put_loop(BASE, 8);
        warm(BASE, 8);
        uc_before = n_uc_uops;
        loop_blocks(BASE, 8, 20);
        run_until_idle(400);
        if (n_uc_uops - uc_before != 20 * 8) begin
          fail($sformatf(
               "%0d of %0d micro-ops came from the micro-op cache", n_uc_uops - uc_before, 20 * 8));
        end
        if (dut.mode_q != 2'd3) fail("not in micro-op mode after a warm loop");
      end

      // A line built from [S, S+34) with the branch at S+30 taken serves the
      // block [S, S+32) with it not taken; the next block restarts 2 bytes in.
      // Then the mirror: built from [S, S+32), served to [S, S+34).
      "restart_offset": begin
        logic [VA_W-1:0] s;
        logic [VA_W-1:0] t;
        s = BASE + 48'h100;
        t = BASE + 48'h400;
        put_fused(s);
        put_run(s + 8, 5);
        put_alu(s + 28, 1'b1);
        put_cfi(s + 30, 1'b0, CFI_BRANCH, t);
        put_run(s + 34, 3);
        put_run(t, 3);
        put_cfi(t + 12, 1'b0, CFI_BRANCH, s);
        for (int i = 0; i < 6; i++) begin
          push_block(make_block(s, 34, 1'b1, 30, CFI_BRANCH, t));
          push_block(make_block(t, 16, 1'b1, 12, CFI_BRANCH, s));
        end
        run_until_idle(400);
        uc_before = n_uc_uops;
        for (int i = 0; i < 4; i++) begin
          push_block(make_block(s, 32, 1'b0, 0, CFI_NONE, '0));
          push_block(make_block(s + 32, 16, 1'b1, 14, CFI_JUMP, t));
          put_cfi(s + 46, 1'b1, CFI_JUMP, t);
          push_block(make_block(t, 16, 1'b1, 12, CFI_BRANCH, s));
        end
        run_until_idle(600);
        if (n_uc_uops == uc_before) fail("no micro-op cache delivery with the shorter block");
        // Mirror: the longer block again, now served from a line built while short
        uc_before = n_uc_uops;
        for (int i = 0; i < 4; i++) begin
          push_block(make_block(s, 34, 1'b1, 30, CFI_BRANCH, t));
          push_block(make_block(t, 16, 1'b1, 12, CFI_BRANCH, s));
        end
        run_until_idle(600);
        if (n_uc_uops == uc_before) fail("no micro-op cache delivery with the longer block");
      end

      // A later, shorter block with the same start ends inside a fused pair.
      "fused_cut": begin
        logic [VA_W-1:0] s;
        s = BASE + 48'h200;
        put_run(s, 5);
        put_fused(s + 20);
        put_cfi(s + 28, 1'b0, CFI_BRANCH, s);
        warm(s, 8);
        refetch_before = n_refetch_ic;
        uc_before = n_uc_uops;
        // Block ends at S+24, between the two halves of the pair
        push_block(make_block(s, 24, 1'b0, 0, CFI_NONE, '0));
        push_block(make_block(s + 24, 8, 1'b0, 0, CFI_NONE, '0));
        run_until_idle(400);
        if (n_refetch_ic == refetch_before) fail("a cut inside a fused pair did not miss");
      end

      // A fused call whose first instruction is split across the block end is
      // neither delivered nor redirected from the micro-op cache, because its
      // second instruction belongs to the next block.
      "fused_call_cut": begin
        logic [VA_W-1:0] s;
        logic [VA_W-1:0] t;
        s = BASE + 48'hb000;
        t = s + 48'h100;
        put_run(s, 6);
        put_fused_call(s + 24, t);
        put_run(s + 32, 2);
        put_cfi(s + 40, 1'b0, CFI_JUMP, s);
        put_run(t, 3);
        put_cfi(t + 12, 1'b0, CFI_JUMP, s);
        for (int i = 0; i < 12; i++) begin
          push_block(make_block(s, 32, 1'b1, 28, CFI_ICALL, t));
          push_block(make_block(t, 16, 1'b1, 12, CFI_JUMP, s));
          repeat (6) @(negedge clk);
        end
        run_until_idle(400);
        if (n_uc_uops == 0) fail("the call never reached the micro-op path");
        refetch_before = n_refetch_ic;
        for (int i = 0; i < 4; i++) begin
          while (outstanding() > int'(CFG.ftq_entries) / 2) @(negedge clk);
          push_block(make_block(s, 26, 1'b0, 0, CFI_NONE, '0));
          push_block(make_block(s + 26, 6, 1'b0, 0, CFI_NONE, '0));
          push_block(make_block(s + 32, 12, 1'b1, 8, CFI_JUMP, s));
          repeat (6) @(negedge clk);
        end
        run_until_idle(400);
        if (n_refetch_ic == refetch_before) fail("a fused call across the block end did not miss");
      end

      // A predicted-taken slot on an ordinary instruction misses; a wrong
      // direct target redirects early to the encoded one.
      "pred_check": begin
        logic [VA_W-1:0] s;
        s = BASE + 48'h300;
        put_loop(s, 8);
        warm(s, 8);
        refetch_before = n_refetch_ic;
        push_block(make_block(s, 12, 1'b1, 8, CFI_JUMP, s));
        run_until_idle(400);
        if (n_refetch_ic == refetch_before) fail("a taken slot on an ALU instruction hit");
        warm(s, 8);
        rd_before = n_rd;
        push_block(make_block(s, 32, 1'b1, 28, CFI_BRANCH, s + 48'h40));
        put_run(s + 48'h40, 2);
        push_block(make_block(s + 48'h40, 8, 1'b0, 0, CFI_NONE, '0));
        run_until_idle(400);
        if (n_rd == rd_before) fail("a wrong direct target did not redirect early");
      end

      // Twelve compressed instructions need two lines, looked up in turn
      "multi_line": begin
        logic [VA_W-1:0] s;
        s = BASE + 48'h500;
        for (int i = 0; i < 11; i++) put_alu(s + VA_W'(2 * i), 1'b1);
        put_cfi(s + 22, 1'b1, CFI_BRANCH, s);
        for (int i = 0; i < 16; i++) begin
          push_block(make_block(s, 24, 1'b1, 22, CFI_BRANCH, s));
          repeat (6) @(negedge clk);
        end
        run_until_idle(600);
        uc_before = n_uc_uops;
        for (int i = 0; i < 10; i++) push_block(make_block(s, 24, 1'b1, 22, CFI_BRANCH, s));
        run_until_idle(600);
        if (n_uc_uops - uc_before != 120) begin
          fail($sformatf(
               "%0d of 120 micro-ops of two-line blocks from the micro-op cache",
               n_uc_uops - uc_before
               ));
        end
      end

      // An I-cache line drop clears its own set and the set before it
      "inclusion": begin
        logic [VA_W-1:0] s;
        s = BASE + 48'h640;
        put_loop(s, 8);
        warm(s, 8);
        for (int k = 0; k < 2; k++) begin
          @(negedge clk);
          ic_inval[0].valid = 1'b1;
          ic_inval[0].set   = 7'(s[12:6] + 7'(k));
          @(negedge clk);
          ic_inval = '0;
          @(negedge clk);
          if (dut.u_array.valid_q[s[LINE_OFF_W+:SET_W]] != '0) begin
            fail($sformatf("line survived a drop of I-cache set %0d", s[12:6] + 7'(k)));
          end
          warm(s, 8);
        end
        // A drop two sets away leaves it
        @(negedge clk);
        ic_inval[1].valid = 1'b1;
        ic_inval[1].set   = 7'(s[12:6] + 7'd2);
        @(negedge clk);
        ic_inval = '0;
        @(negedge clk);
        if (dut.u_array.valid_q[s[LINE_OFF_W+:SET_W]] == '0)
          fail("unrelated drop cleared the line");
      end

      // FENCE.I while a line is being built leaves nothing behind
      "fence_build": begin
        logic [VA_W-1:0] s;
        s = BASE + 48'h700;
        put_loop(s, 8);
        loop_blocks(s, 8, 1);
        while (!(ic_uop_valid != '0 && ic_wr_en)) @(negedge clk);
        @(negedge clk);
        fence_i = 1'b1;
        backend_restart();
        fence_i = 1'b0;
        repeat (10) @(negedge clk);
        if (dut.u_array.valid_q != '0) fail("a line survived FENCE.I");
        warm(s, 8);
        @(negedge clk);
        fence_i = 1'b1;
        backend_restart();
        fence_i   = 1'b0;
        uc_before = n_uc_uops;
        loop_blocks(s, 8, 1);
        run_until_idle(200);
        if (n_uc_uops != uc_before) fail("code cached before FENCE.I was delivered after it");
      end

      // Parity flips in the tag and data arrays of every way
      "parity": begin
        logic [VA_W-1:0] s;
        s = BASE + 48'h800;
        put_loop(s, 8);
        for (int w = 0; w < WAYS; w++) begin
          for (int kind = 0; kind < 2; kind++) begin
            int way;
            int errs;
            warm(s, 8);
            way = -1;
            for (int v = 0; v < WAYS; v++) begin
              if (dut.u_array.valid_q[s[LINE_OFF_W+:SET_W]][v]) way = v;
            end
            if (way < 0) begin
              fail("no line to flip");
              break;
            end
            flip(way, kind, s[LINE_OFF_W+:SET_W], kind ? w * 7 + 1 : (w * 7) % 8);
            errs = n_err;
            refetch_before = n_refetch_ic;
            loop_blocks(s, 8, 2);
            run_until_idle(400);
            if (n_err == errs) fail($sformatf("%s parity flip not logged", kind ? "data" : "tag"));
            else if (last_err.kind != ERR_UC_PARITY ||
                     last_err.addr != {s[VA_W-1:PAGE_OFF_W] ^ PA_FLIP, s[PAGE_OFF_W-1:0]}) begin
              fail($sformatf("parity record kind %0d address %h", last_err.kind, last_err.addr));
            end
            if (n_refetch_ic == refetch_before) fail("parity error did not hand over");
          end
        end
      end

      // Two lines of one set whose tags differ in two bits. Two flips make
      // the second tag equal to the first with good parity, and the next
      // lookup must trust neither way.
      "double_match": begin
        logic [VA_W-1:0] s;
        logic [VA_W-1:0] twin;
        logic [SET_W-1:0] set;
        logic [WAYS-1:0] first_ways;
        int way_s;
        int way_twin;
        int errs;
        s = BASE + 48'ha00;
        twin = s ^ (VA_W'(3) << (LINE_OFF_W + SET_W));
        set = s[LINE_OFF_W+:SET_W];
        put_loop(s, 8);
        put_loop(twin, 8);
        warm(s, 8);
        way_s = -1;
        way_twin = -1;
        for (int v = 0; v < WAYS; v++) begin
          if (dut.u_array.valid_q[set][v]) way_s = v;
        end
        first_ways = dut.u_array.valid_q[set];
        warm(twin, 8);
        for (int v = 0; v < WAYS; v++) begin
          if (dut.u_array.valid_q[set][v] && !first_ways[v]) way_twin = v;
        end
        if ($countones(first_ways) != 1 || way_s < 0 || way_twin < 0) begin
          fail($sformatf("set %0d holds ways %b, not one line a loop", set, first_ways));
        end else begin
          flip(way_twin, 0, set, LINE_OFF_W - 1);
          flip(way_twin, 0, set, LINE_OFF_W);
          errs = n_err;
          uc_before = n_uc_uops;
          ic_before = n_ic_uops;
          loop_blocks(s, 8, 1);
          for (int c = 0; c < 100 && n_err == errs; c++) @(negedge clk);
          if (n_err == errs) begin
            fail("a double match was not logged");
          end else if (dut.u_array.valid_q[set][way_s] || dut.u_array.valid_q[set][way_twin]) begin
            fail($sformatf("ways %0d and %0d still valid after a double match", way_s, way_twin));
          end
          run_until_idle(400);
          if (n_err - errs != 1) fail($sformatf("%0d records for one double match", n_err - errs));
          if (last_err.kind != ERR_UC_PARITY ||
              last_err.addr != {s[VA_W-1:PAGE_OFF_W] ^ PA_FLIP, s[PAGE_OFF_W-1:0]}) begin
            fail($sformatf("record kind %0d address %h", last_err.kind, last_err.addr));
          end
          if (n_uc_uops != uc_before || n_ic_uops - ic_before != 8) begin
            fail($sformatf(
                 "%0d micro-ops from the micro-op path, %0d of 8 from the I-cache path",
                 n_uc_uops - uc_before,
                 n_ic_uops - ic_before
                 ));
          end
        end
      end

      // Reset in the middle of micro-op delivery
      "reset": begin
        logic [VA_W-1:0] s;
        s = BASE + 48'h900;
        put_loop(s, 8);
        warm(s, 8);
        loop_blocks(s, 8, 10);
        repeat (7) @(negedge clk);
        reset_dut();
        if (dut.u_array.valid_q != '0 || dut.mode_q == 2'd3) fail("state survived reset");
        warm(s, 8);
        uc_before = n_uc_uops;
        loop_blocks(s, 8, 4);
        run_until_idle(200);
        if (n_uc_uops - uc_before != 32) fail("no micro-op delivery after reset");
      end

      // The last instruction of a page runs into the next page and is never
      // cached; the line before it ends short.
      "page_cross": begin
        logic [VA_W-1:0] s;
        s = BASE + 48'hfe0;
        put_fused(s);
        put_fused(s + 8);
        put_fused(s + 16);
        put_alu(s + 24, 1'b0);
        put_alu(s + 28, 1'b1);
        put_alu(s + 30, 1'b0);
        put_run(s + 34, 3);
        put_cfi(s + 46, 1'b1, CFI_JUMP, s);
        forbid_pc = s + 30;
        for (int i = 0; i < 30; i++) begin
          push_block(make_block(s, 32, 1'b0, 0, CFI_NONE, '0));
          push_block(make_block(s + 32, 16, 1'b1, 14, CFI_JUMP, s));
          repeat (6) @(negedge clk);
        end
        run_until_idle(800);
        if (n_uc_uops == 0) fail("nothing of the page's code came from the micro-op cache");
      end

      // A 32-bit instruction across the page end sits alone in a 2-byte block
      // after a block that ends on an instruction boundary, so the restart
      // point before it names the end of the block before. The I-cache path
      // must take the next page's block too, in ordinary time.
      "page_cross_end": begin
        logic [VA_W-1:0] s;
        int w;
        w = int'(CFG.fetch_bytes);
        s = BASE + 48'hfde;
        put_run(s, 8);
        put_alu(s + 32, 1'b0);
        put_cfi(s + 36, 1'b1, CFI_JUMP, s);
        n_wait_bound = 0;
        for (int i = 0; i < 30; i++) begin
          while (outstanding() > int'(CFG.ftq_entries) / 2) @(negedge clk);
          for (int o = 0; o < 32; o += w) push_block(make_block(s + VA_W'(o), w, 1'b0, 0, CFI_NONE, '0));
          push_block(make_block(s + 32, 2, 1'b0, 0, CFI_NONE, '0));
          push_block(make_block(s + 34, 4, 1'b1, 2, CFI_JUMP, s));
          repeat (8) @(negedge clk);
        end
        run_until_idle(800);
        if (n_uc_uops == 0) fail("nothing of the page's code came from the micro-op cache");
        if (n_wait_bound != 0) begin
          fail($sformatf("the micro-op path waited %0d times for the I-cache path to its bound",
                         n_wait_bound));
        end
      end

      // A block ends on the first parcel of an instruction whose second parcel
      // is a 2-byte block at the page end, so the restart point after it lies
      // 2 bytes past the end of its block.
      "half_block_end": begin
        logic [VA_W-1:0] s;
        int w;
        w = int'(CFG.fetch_bytes);
        s = BASE + 48'hffe - VA_W'(w);
        put_alu(s, 1'b1);
        put_run(s + 2, w / 4);
        put_cfi(BASE + 48'h1000, 1'b1, CFI_JUMP, s);
        n_wait_bound = 0;
        for (int i = 0; i < 30; i++) begin
          while (outstanding() > int'(CFG.ftq_entries) / 2) @(negedge clk);
          push_block(make_block(s, w, 1'b0, 0, CFI_NONE, '0));
          push_block(make_block(BASE + 48'hffe, 2, 1'b0, 0, CFI_NONE, '0));
          push_block(make_block(BASE + 48'h1000, 2, 1'b1, 0, CFI_JUMP, s));
          repeat (8) @(negedge clk);
        end
        run_until_idle(800);
        if (n_uc_uops == 0) fail("nothing of the page's code came from the micro-op cache");
        if (n_wait_bound != 0) begin
          fail($sformatf("the micro-op path waited %0d times for the I-cache path to its bound",
                         n_wait_bound));
        end
      end

      // Lines of one set fill its ways one by one before any is replaced
      "victim": begin
        logic [VA_W-1:0] s[WAYS+1];
        logic [SET_W-1:0] set;
        for (int k = 0; k <= WAYS; k++) begin
          s[k] = BASE + 48'h2000 + VA_W'(k * (SETS << LINE_OFF_W));
          put_loop(s[k], 8);
        end
        set = s[0][LINE_OFF_W+:SET_W];
        for (int k = 0; k <= WAYS; k++) begin
          int expect_lines;
          warm(s[k], 8);
          expect_lines = (k < WAYS) ? k + 1 : WAYS;
          if ($countones(dut.u_array.valid_q[set]) != expect_lines) begin
            fail($sformatf(
                 "%0d valid ways in the set after %0d distinct lines, expected %0d",
                 $countones(
                     dut.u_array.valid_q[set]
                 ),
                 k + 1,
                 expect_lines
                 ));
          end
        end
      end

      // An I-cache line drop after the first micro-op of a line reached the
      // queue keeps that line out, at every distance from it, for the line's
      // own I-cache set and the next one. A drop two sets away keeps it in.
      "inval_build": begin
        logic [VA_W-1:0] s;
        logic [VA_W-1:0] probe;
        s = BASE + 48'ha40;
        probe = BASE + 48'hb40;
        put_loop(s, 8);
        put_loop(probe, 8);
        // Distance -1 sends no drop, and the line must then be installed.
        for (int d = -1; d < 10; d++) begin
          for (int k = 0; k < 3; k++) begin
            reset_dut();
            loop_blocks(probe, 8, 1);
            run_until_idle(200);
            loop_blocks(s, 8, 1);
            while (!(ic_uop_valid != '0 && ic_wr_en)) @(negedge clk);
            if (d >= 0) begin
              repeat (d) @(negedge clk);
              ic_inval[k%2].valid = 1'b1;
              ic_inval[k%2].set   = 7'(s[12:6] + 7'(k));
              @(negedge clk);
              ic_inval = '0;
            end
            run_until_idle(200);
            if ((d < 0 || k == 2) && dut.u_array.valid_q[s[LINE_OFF_W+:SET_W]] == '0) begin
              fail($sformatf(
                   "a line built %s was not installed",
                   d < 0 ? "without a drop" : "across an unrelated drop"
                   ));
            end
            if (d >= 0 && k < 2 && dut.u_array.valid_q[s[LINE_OFF_W+:SET_W]] != '0) begin
              fail($sformatf(
                   "a line built across a drop of I-cache set %0d, %0d cycles in, was installed",
                   s[12:6] + 7'(k),
                   d
                   ));
            end
          end
        end
      end

      // A block over two lines with a branch in each: the summary of the
      // block holds both
      "summary": begin
        logic [VA_W-1:0] s;
        s = BASE + 48'hc00;
        for (int i = 0; i < 11; i++) put_alu(s + VA_W'(2 * i), 1'b1);
        put_cfi(s + 4, 1'b1, CFI_BRANCH, s + 48'h40);
        put_cfi(s + 22, 1'b1, CFI_BRANCH, s);
        for (int i = 0; i < 16; i++) begin
          push_block(make_block(s, 24, 1'b1, 22, CFI_BRANCH, s));
          repeat (6) @(negedge clk);
        end
        run_until_idle(600);
        uc_before = n_uc_uops;
        for (int i = 0; i < 10; i++) push_block(make_block(s, 24, 1'b1, 22, CFI_BRANCH, s));
        run_until_idle(600);
        if (n_uc_uops - uc_before != 120) begin
          fail($sformatf(
               "%0d of 120 micro-ops of two-line blocks from the micro-op cache",
               n_uc_uops - uc_before
               ));
        end
        if (n_pd == 0) fail("no predecode summary from the micro-op path");
      end

      // Overrides that keep a block's prediction, on the block at the fetch
      // port and on the ones behind it, while two blocks that branch to each
      // other run from either path
      "override": begin
        logic [VA_W-1:0] s;
        logic [VA_W-1:0] t;
        s = BASE + 48'hd00;
        t = BASE + 48'he40;
        put_run(s, 7);
        put_cfi(s + 28, 1'b0, CFI_BRANCH, t);
        put_run(t, 3);
        put_cfi(t + 12, 1'b0, CFI_BRANCH, s);
        for (int i = 0; i < 8; i++) begin
          push_block(make_block(s, 32, 1'b1, 28, CFI_BRANCH, t));
          push_block(make_block(t, 16, 1'b1, 12, CFI_BRANCH, s));
          repeat (6) @(negedge clk);
        end
        run_until_idle(400);
        uc_before = n_uc_uops;
        for (int i = 0; i < 48; i++) begin
          wh_ftq_ptr_t k;
          while (outstanding() > int'(CFG.ftq_entries) / 2) @(negedge clk);
          push_block(make_block(s, 32, 1'b1, 28, CFI_BRANCH, t));
          push_block(make_block(t, 16, 1'b1, 12, CFI_BRANCH, s));
          @(negedge clk);
          k = fch_ptr;
          for (int back = 0; back < i % 4; back++) begin
            if (blk.exists(k - 1'b1)) k = k - 1'b1;
          end
          if (blk.exists(k)) begin
            ovr_valid = 1'b1;
            ovr_ptr   = k;
            ovr_block = blk[k];
            @(negedge clk);
            ovr_valid = 1'b0;
          end
          repeat (i % 3) @(negedge clk);
        end
        run_until_idle(600);
        if (n_uc_uops == uc_before) fail("no micro-op cache delivery under overrides");
        // An override of the last block pushed, at every distance from its
        // push: nothing behind it can resynchronize the stream.
        for (int d = 0; d < 8; d++) begin
          wh_ftq_ptr_t k;
          push_block(make_block(s, 32, 1'b1, 28, CFI_BRANCH, t));
          k = bpu_ptr;
          push_block(make_block(t, 16, 1'b1, 12, CFI_BRANCH, s));
          repeat (d) @(negedge clk);
          ovr_valid = 1'b1;
          ovr_ptr   = k;
          ovr_block = blk[k];
          @(negedge clk);
          ovr_valid = 1'b0;
          run_until_idle(200);
        end
      end

      // An override that ends a two-line block inside its first line, one or
      // two cycles after the block was written, as the BPU sends it. The
      // block may sit at the fetch port or be held for its second line, and
      // a full queue may stop the lookups around it.
      "override_held": begin
        logic [VA_W-1:0] s;
        logic [VA_W-1:0] t;
        s = BASE + 48'h6000;
        t = BASE + 48'h6100;
        for (int i = 0; i < 11; i++) put_alu(s + VA_W'(2 * i), 1'b1);
        put_cfi(s + 14, 1'b1, CFI_BRANCH, t);
        put_cfi(s + 22, 1'b1, CFI_BRANCH, s);
        put_run(t, 3);
        put_cfi(t + 12, 1'b0, CFI_BRANCH, s);
        for (int i = 0; i < 16; i++) begin
          push_block(make_block(s, 24, 1'b1, 22, CFI_BRANCH, s));
          repeat (6) @(negedge clk);
        end
        run_until_idle(600);
        if (dut.mode_q != 2'd3) fail("not in micro-op mode after the two-line loop");
        uc_before = n_uc_uops;
        for (int ahead = 0; ahead < 2; ahead++) begin
          for (int d = 0; d < 3; d++) begin
            for (int stall = 0; stall < 5; stall++) begin
              wh_ftq_ptr_t k;
              for (int i = 0; i < ahead; i++) begin
                push_block(make_block(s, 24, 1'b1, 22, CFI_BRANCH, s));
              end
              k = bpu_ptr;
              push_block(make_block(s, 24, 1'b1, 22, CFI_BRANCH, s));
              for (int c = 0; c < 8; c++) begin
                if (stall > 0 && c == stall - 1) uq_ready = 1'b0;
                if (c == d) begin
                  blk[k] = make_block(s, 16, 1'b1, 14, CFI_BRANCH, t);
                  ovr_valid = 1'b1;
                  ovr_ptr = k;
                  ovr_block = blk[k];
                end
                @(negedge clk);
                if (c == d) begin
                  ovr_valid = 1'b0;
                  push_block(make_block(t, 16, 1'b1, 12, CFI_BRANCH, s));
                end
              end
              uq_ready = 1'b1;
              run_until_idle(300);
            end
          end
        end
        if (n_uc_uops == uc_before)
          fail("no micro-op cache delivery under overrides of held blocks");
      end

      // Clearing UC_EN in micro-op mode hands the stream back to the I-cache
      // path, and setting it again returns
      "disable": begin
        logic [VA_W-1:0] s;
        s = BASE + 48'hf00;
        put_loop(s, 8);
        warm(s, 8);
        loop_blocks(s, 8, 6);
        repeat (3) @(negedge clk);
        uc_en = 1'b0;
        run_until_idle(400);
        uc_before = n_uc_uops;
        loop_blocks(s, 8, 6);
        run_until_idle(400);
        if (n_uc_uops != uc_before) fail("micro-op cache delivery with UC_EN clear");
        uc_en = 1'b1;
        warm(s, 8);
      end

      // Lines of a block whose translation missed are never installed
      "itlb_miss": begin
        logic [VA_W-1:0] s;
        s = BASE + 48'h4000;
        put_loop(s, 8);
        miss_vpn = s[VA_W-1:PAGE_OFF_W];
        miss_vpn_valid = 1'b1;
        for (int i = 0; i < 12; i++) begin
          loop_blocks(s, 8, 1);
          repeat (6) @(negedge clk);
        end
        run_until_idle(400);
        if (dut.u_array.valid_q[s[LINE_OFF_W+:SET_W]] != '0)
          fail("a line installed without a translation");
        if (n_uc_uops != 0) fail("micro-op cache delivery without a translation");
        miss_vpn_valid = 1'b0;
        warm(s, 8);
      end

      // The specification's loop rate: a taken branch every 8 instructions
      // runs at 5.0 micro-ops per cycle or more from the micro-op cache in
      // the large build. The small build is reported only.
      "rate": begin
        logic [VA_W-1:0] s;
        longint first_cycle;
        longint last_cycle;
        int uops;
        real rate;
        s = BASE + 48'h5000;
        put_loop(s, 8);
        warm(s, 8);
        loop_blocks(s, 8, 40);
        while (!(uq_wr_fire && from_uc)) @(negedge clk);
        first_cycle = cycle;
        uops = 0;
        last_cycle = cycle;
        while (fch_ptr != bpu_ptr || busy) begin
          if (uq_wr_fire && from_uc) begin
            uops += $countones(q_keep);
            last_cycle = cycle;
          end
          @(negedge clk);
        end
        rate = real'(uops) / real'(last_cycle - first_cycle + 1);
        $display("rate: %0d micro-ops in %0d cycles, %.2f per cycle", uops,
                 last_cycle - first_cycle + 1, rate);
        if (uops != 40 * 8)
          fail($sformatf("%0d of %0d loop micro-ops from the micro-op cache", uops, 40 * 8));
        if (CFG.deliver_w >= 8 && rate < 5.0) fail($sformatf("loop rate %.2f below 5.0", rate));
      end

      // Lines that start with a JAL, a C.J and a call the block does not
      // predict. The transfer is delivered from the micro-op cache and
      // redirects early to its target, with the call's return address.
      "early_jump": begin
        logic [VA_W-1:0] s;
        logic [VA_W-1:0] t;
        for (int v = 0; v < 3; v++) begin
          bit rvc;
          wh_cfi_e kind;
          rvc = v == 1;
          kind = v == 2 ? CFI_CALL : CFI_JUMP;
          s = BASE + 48'h7000 + VA_W'(v) * 48'h200;
          t = s + 48'h100;
          put_jump_pair(s, t, rvc, kind);
          warm_jump_pair(s, t, rvc, kind);
          early_hit(s, t, make_block(s, 32, 1'b0, 0, CFI_NONE, '0), $sformatf(
                    "early_jump %s", v == 0 ? "JAL" : (v == 1 ? "C.J" : "call")));
          if (rd_taken_log.size() > 0 && rd_taken_log[$].cfi != kind) begin
            fail("early_jump: redirect of another kind");
          end
        end

        // A JAL whose first parcel is the block's last. The block is cut 2
        // bytes past its predicted end, and the next entry starts at offset 0.
        s = BASE + 48'h7800;
        t = BASE + 48'h7900;
        put_fused(s);
        put_run(s + 8, 5);
        put_alu(s + 28, 1'b1);
        put_cfi(s + 30, 1'b0, CFI_JUMP, t);
        put_run(t, 3);
        put_cfi(t + 12, 1'b0, CFI_JUMP, s);
        for (int i = 0; i < 12; i++) begin
          push_block(make_block(s, 34, 1'b1, 30, CFI_JUMP, t));
          push_block(make_block(t, 16, 1'b1, 12, CFI_JUMP, s));
          repeat (6) @(negedge clk);
        end
        run_until_idle(400);
        early_hit(s, t, make_block(s, 32, 1'b0, 0, CFI_NONE, '0), "early_jump at the block end");
      end

      // Predicted-taken direct transfers whose predicted target differs from
      // the encoded one, for a JAL and a conditional branch
      "early_target": begin
        logic [VA_W-1:0] s;
        logic [VA_W-1:0] t;
        s = BASE + 48'h8000;
        t = s + 48'h100;
        put_jump_pair(s, t, 1'b0, CFI_JUMP);
        warm_jump_pair(s, t, 1'b0, CFI_JUMP);
        early_hit(s, t, make_block(s, 4, 1'b1, 0, CFI_JUMP, t + 48'h40), "early_target JAL");
        s = BASE + 48'h8400;
        put_loop(s, 8);
        warm(s, 8);
        rd_before = n_rd;
        push_block(make_block(s, 32, 1'b1, 28, CFI_BRANCH, s + 48'h40));
        wait_redirect(rd_before + 1, 40, "early_target branch");
        loop_blocks(s, 8, 2);
        run_until_idle(400);
      end

      // A predicted-taken slot on an ALU instruction stays a miss at the
      // restart point, with no early redirect.
      "early_taken_alu": begin
        logic [VA_W-1:0] s;
        s = BASE + 48'h8800;
        put_loop(s, 8);
        warm(s, 8);
        refetch_before = n_refetch_ic;
        rd_before = n_rd;
        push_block(make_block(s, 12, 1'b1, 8, CFI_JUMP, s));
        run_until_idle(400);
        if (n_refetch_ic == refetch_before) fail("a taken slot on an ALU instruction hit");
        if (n_rd != rd_before) fail("a taken slot on an ALU instruction redirected early");
      end

      // A backend redirect in the cycle of the early redirect wins; the
      // stream goes on from the backend's target.
      "early_priority": begin
        logic [VA_W-1:0] s;
        logic [VA_W-1:0] t;
        logic [VA_W-1:0] u;
        s = BASE + 48'h9000;
        t = s + 48'h100;
        u = s + 48'h300;
        put_jump_pair(s, t, 1'b0, CFI_CALL);
        put_loop(u, 4);
        warm_jump_pair(s, t, 1'b0, CFI_CALL);
        for (int i = 0; i < 2; i++) begin
          backend_restart();
          kill_next_rd = 1;
          push_block(make_block(s, 32, 1'b0, 0, CFI_NONE, '0));
          for (int c = 0; c < 40 && kill_next_rd; c++) @(negedge clk);
          if (kill_next_rd) begin
            fail("early_priority: no early redirect to preempt");
            kill_next_rd = 0;
          end
          @(negedge clk);
          loop_blocks(u, 4, 3);
          run_until_idle(400);
        end
        if (n_rd != 0) fail($sformatf("early_priority: %0d preempted redirects taken", n_rd));
      end

      // Block k right after a backend redirect, overridden at P2 or P3. The
      // early redirect follows the prediction P3 left, whether the override
      // adds the jump or removes it.
      "early_override": begin
        logic [VA_W-1:0] s;
        logic [VA_W-1:0] t;
        s = BASE + 48'h9800;
        t = s + 48'h100;
        put_jump_pair(s, t, 1'b0, CFI_JUMP);
        warm_jump_pair(s, t, 1'b0, CFI_JUMP);
        for (int d = 1; d <= 2; d++) begin
          for (int add = 0; add < 2; add++) begin
            wh_ftq_ptr_t k;
            rd_before = n_rd;
            backend_restart();
            k = bpu_ptr;
            push_block(add ? make_block(s, 4, 1'b1, 0, CFI_JUMP, t) : make_block(
                       s, 32, 1'b0, 0, CFI_NONE, '0));
            repeat (d) @(negedge clk);
            blk[k] = add ? make_block(s, 32, 1'b0, 0, CFI_NONE, '0) :
                make_block(s, 4, 1'b1, 0, CFI_JUMP, t);
            ovr_valid = 1'b1;
            ovr_ptr = k;
            ovr_block = blk[k];
            @(negedge clk);
            ovr_valid = 1'b0;
            if (!add) push_block(make_block(t, 16, 1'b1, 12, CFI_JUMP, s));
            else wait_redirect(rd_before + 1, 40, $sformatf("early_override at P%0d", d + 1));
            if (add) push_block(make_block(t, 16, 1'b1, 12, CFI_JUMP, s));
            run_until_idle(400);
            if (!add && n_rd != rd_before) begin
              fail($sformatf(
                   "early_override at P%0d: redirect for a prediction the override repaired", d + 1
                   ));
            end
          end
        end
      end

      // The line is dropped before a backend redirect to it. The I-cache
      // path delivers the block, and the micro-op path raises nothing for it.
      "early_miss": begin
        logic [VA_W-1:0] s;
        logic [VA_W-1:0] t;
        s = BASE + 48'ha000;
        t = s + 48'h100;
        put_jump_pair(s, t, 1'b0, CFI_CALL);
        warm_jump_pair(s, t, 1'b0, CFI_CALL);
        @(negedge clk);
        ic_inval[0].valid = 1'b1;
        ic_inval[0].set   = 7'(s[12:6]);
        @(negedge clk);
        ic_inval  = '0;
        rd_before = n_rd;
        ic_before = n_ic_uops;
        backend_restart();
        push_block(make_block(s, 4, 1'b1, 0, CFI_CALL, t));
        run_until_idle(400);
        if (n_ic_uops == ic_before)
          fail("early_miss: the dropped line's block did not come from the I-cache");
        if (n_rd != rd_before)
          fail("early_miss: the micro-op path redirected for a block it missed");
        // The I-cache path built the line again, so it is dropped once more.
        @(negedge clk);
        ic_inval[0].valid = 1'b1;
        ic_inval[0].set   = 7'(s[12:6]);
        @(negedge clk);
        ic_inval  = '0;
        rd_before = n_rd;
        backend_restart();
        push_block(make_block(s, 32, 1'b0, 0, CFI_NONE, '0));
        run_until_idle(400);
        if (n_rd != rd_before)
          fail("early_miss: the micro-op path redirected for a block it did not deliver");
      end

      // The translation record of a block comes in the cycle of an override
      // flush of the next block, as after a redirect whose target block the
      // BPU overrides with the same prediction. The flush keeps the block,
      // so its line is built, and a redirect to it hits.
      "override_record": begin
        logic [VA_W-1:0] t;
        wh_ftq_ptr_t k;
        t = BASE + 48'h7030;
        put_run(t, 4);
        put_run(t + 16, 3);
        put_cfi(t + 28, 1'b0, CFI_JUMP, t);
        k = bpu_ptr;
        push_block(make_block(t, 16, 1'b0, 0, CFI_NONE, '0));
        push_block(make_block(t + 16, 16, 1'b1, 12, CFI_JUMP, t));
        while (!(dut.u_lookup.u1_valid_q && dut.u_lookup.u1_ptr_q == k)) @(negedge clk);
        if (!dut.info_valid) fail("override_record: no translation record in the block's U1");
        ovr_valid = 1'b1;
        ovr_ptr = k;
        ovr_block = blk[k];
        ovr_flush_valid = 1'b1;
        ovr_flush_ptr = inc(k);
        @(negedge clk);
        ovr_valid = 1'b0;
        ovr_flush_valid = 1'b0;
        push_block(make_block(t + 16, 16, 1'b1, 12, CFI_JUMP, t));
        run_until_idle(200);
        if (dut.u_array.valid_q[t[LINE_OFF_W+:SET_W]] == '0) begin
          fail("override_record: no line built for the block kept by the override flush");
        end
        uc_before = n_uc_uops;
        backend_restart();
        push_block(make_block(t, 16, 1'b0, 0, CFI_NONE, '0));
        push_block(make_block(t + 16, 16, 1'b1, 12, CFI_JUMP, t));
        run_until_idle(200);
        if (n_uc_uops == uc_before) fail("override_record: the redirect to the block missed");
      end

      // Two decode groups that each close two lines, one after the other, so
      // the second group's lines come while the first group's second line
      // still waits to install. Each block is a line of its own in a set of
      // its own, and every line installs.
      "build_burst": begin
        logic [VA_W-1:0] s[4];
        int n[4];
        ic_span = 1;
        for (int i = 0; i < 4; i++) begin
          s[i] = BASE + 48'h8000 + VA_W'(i * 64);
          n[i] = (i % 2 == 0) ? int'(IN_W) - 1 : 1;
        end
        for (int i = 0; i < 4; i++) begin
          put_run(s[i], n[i] - 1);
          put_cfi(s[i] + VA_W'(4 * (n[i] - 1)), 1'b0, CFI_JUMP, (i < 3) ? s[i+1] : s[0]);
        end
        uq_ready = 1'b0;
        for (int i = 0; i < 4; i++) begin
          push_block(make_block(s[i], 4 * n[i], 1'b1, 4 * (n[i] - 1), CFI_JUMP,
                                (i < 3) ? s[i+1] : s[0]));
        end
        repeat (IC_LATENCY + 12) @(negedge clk);
        uq_ready = 1'b1;
        run_until_idle(200);
        for (int i = 0; i < 4; i++) begin
          if (dut.u_array.valid_q[s[i][LINE_OFF_W+:SET_W]] == '0) begin
            fail($sformatf("build_burst: the line of block %0d at %h was not installed", i, s[i]));
          end
        end
      end

      // A block learned as a fall-through block of eight instructions is
      // predicted taken after the code changes, to a 4-byte block just before
      // it. The learned reach lies past that block, and the lookup of the
      // block after a taken one starts at its target, so it is still looked
      // up and built.
      "taken_forward": begin
        logic [VA_W-1:0] a;
        logic [VA_W-1:0] b;
        a = BASE + 48'h7100;
        b = a - 48'h4;
        put_loop(a, 8);
        warm(a, 8);
        @(negedge clk);
        fence_i = 1'b1;
        backend_restart();
        fence_i = 1'b0;
        prog.delete();
        put_alu(a, 1'b0);
        put_cfi(a + 4, 1'b0, CFI_JUMP, b);
        put_cfi(b, 1'b0, CFI_JUMP, a);
        push_block(make_block(a, 8, 1'b1, 4, CFI_JUMP, b));
        push_block(make_block(b, 4, 1'b1, 0, CFI_JUMP, a));
        run_until_idle(200);
        if (dut.u_array.valid_q[b[LINE_OFF_W+:SET_W]] == '0) begin
          fail("taken_forward: the block after the taken block was not built");
        end
      end

      // A decode group closes three lines: a full line of block a, the line
      // of its last micro-op, and the line of block b after it, which ends
      // in a jump. The one-instruction block before a sets the groups so.
      "three_lines": begin
        logic [VA_W-1:0] a;
        logic [VA_W-1:0] b;
        logic [VA_W-1:0] keys[4];
        a = BASE + 48'h9002;
        b = a + 48'h12;
        ic_span = 1;
        put_alu(a - 2, 1'b1);
        for (int i = 0; i < 9; i++) begin
          put_alu(a + VA_W'(2 * i), 1'b1);
        end
        put_alu(b, 1'b1);
        put_cfi(b + 2, 1'b1, CFI_JUMP, a - 2);
        uq_ready = 1'b0;
        push_block(make_block(a - 2, 2, 1'b0, 0, CFI_NONE, '0));
        push_block(make_block(a, 18, 1'b0, 0, CFI_NONE, '0));
        push_block(make_block(b, 4, 1'b1, 2, CFI_JUMP, a - 2));
        repeat (IC_LATENCY + 8) @(negedge clk);
        uq_ready = 1'b1;
        run_until_idle(200);
        keys = '{a - 2, a, a + 16, b};
        foreach (keys[i]) begin
          if (!uc_holds(keys[i])) begin
            fail($sformatf("three_lines: the line keyed at %h was not installed", keys[i]));
          end
        end
      end

      // Two loops in one set whose tags differ in bits 8 apart, so their
      // 8-bit tag folds are equal. Both lines are installed and both hit.
      "fold_pair": begin
        logic [VA_W-1:0] a;
        logic [VA_W-1:0] b;
        a = BASE + 48'h9440;
        b = a + 48'h10_1000;
        put_loop(a, 4);
        put_loop(b, 4);
        warm(a, 4);
        warm(b, 4);
        if (!uc_holds(a) || !uc_holds(b)) begin
          fail($sformatf("fold_pair: the lines at %h and %h are not both held", a, b));
        end
        warm(a, 4);
      end

      // Sixteen short blocks, each ending in a jump to the next, come in
      // groups of two blocks, so the build closes two lines a cycle and
      // installs one. The I-cache path waits for the queue, and every line
      // is installed.
      "build_flood": begin
        logic [VA_W-1:0] s[16];
        int n;
        int held_cycles;
        n = int'(IN_W) / 2;
        ic_span = 1;
        for (int i = 0; i < 16; i++) begin
          s[i] = BASE + 48'ha000 + VA_W'(i * 64);
        end
        for (int i = 0; i < 16; i++) begin
          for (int k = 0; k + 1 < n; k++) begin
            put_alu(s[i] + VA_W'(2 * k), 1'b1);
          end
          put_cfi(s[i] + VA_W'(2 * (n - 1)), 1'b1, CFI_JUMP, (i < 15) ? s[i+1] : s[0]);
        end
        uq_ready = 1'b0;
        for (int i = 0; i < 16; i++) begin
          push_block(make_block(s[i], 2 * n, 1'b1, 2 * (n - 1), CFI_JUMP,
                                (i < 15) ? s[i+1] : s[0]));
        end
        repeat (IC_LATENCY + 20) @(negedge clk);
        uq_ready = 1'b1;
        held_cycles = 0;
        for (int c = 0; c < 60; c++) begin
          @(negedge clk);
          if (!dut.build_ready) held_cycles++;
        end
        run_until_idle(200);
        if (held_cycles == 0) fail("build_flood: the I-cache path never waited for the line build");
        for (int i = 0; i < 16; i++) begin
          if (!uc_holds(s[i])) begin
            fail($sformatf("build_flood: the line of block %0d at %h was not installed", i, s[i]));
          end
        end
      end

      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // Tag word of one way and set
  function automatic logic [PA_W-1:0] way_tag(int way, int set);
    case (way)
      0: return PA_W'(dut.u_array.g_way[0].u_tag.g_store.mem[set]);
      1: return PA_W'(dut.u_array.g_way[1].u_tag.g_store.mem[set]);
      2: return PA_W'(dut.u_array.g_way[2].u_tag.g_store.mem[set]);
      3: return PA_W'(dut.u_array.g_way[3].u_tag.g_store.mem[set]);
      4: return PA_W'(dut.u_array.g_way[4%WAYS].u_tag.g_store.mem[set]);
      5: return PA_W'(dut.u_array.g_way[5%WAYS].u_tag.g_store.mem[set]);
      6: return PA_W'(dut.u_array.g_way[6%WAYS].u_tag.g_store.mem[set]);
      default: return PA_W'(dut.u_array.g_way[7%WAYS].u_tag.g_store.mem[set]);
    endcase
  endfunction

  // A valid way holds the line keyed at va, under the translation model
  function automatic bit uc_holds(logic [VA_W-1:0] va);
    logic [PA_W-1:0] pa;
    logic [PA_W-1:0] tag;
    int set;
    pa = {va[VA_W-1:PAGE_OFF_W] ^ PA_FLIP, va[PAGE_OFF_W-1:0]};
    set = int'(va[LINE_OFF_W+:SET_W]);
    tag = PA_W'({pa[PA_W-1:LINE_OFF_W+SET_W], pa[LINE_OFF_W-1:1]});
    for (int w = 0; w < int'(WAYS); w++) begin
      if (dut.u_array.valid_q[set][w] &&
          (way_tag(w, set) & ((PA_W'(1) << (PA_W - SET_W - 1)) - 1'b1)) == tag) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Flips one stored bit of the tag (kind 0) or data (kind 1) word of a way
  task automatic flip(int way, int kind, int row, int bit_index);
    case (way)
      0:
      if (kind == 0) dut.u_array.g_way[0].u_tag.flip(row, bit_index);
      else dut.u_array.g_way[0].u_data.flip(row, bit_index);
      1:
      if (kind == 0) dut.u_array.g_way[1].u_tag.flip(row, bit_index);
      else dut.u_array.g_way[1].u_data.flip(row, bit_index);
      2:
      if (kind == 0) dut.u_array.g_way[2].u_tag.flip(row, bit_index);
      else dut.u_array.g_way[2].u_data.flip(row, bit_index);
      3:
      if (kind == 0) dut.u_array.g_way[3].u_tag.flip(row, bit_index);
      else dut.u_array.g_way[3].u_data.flip(row, bit_index);
      default: ;
    endcase
    if (WAYS > 4) begin
      case (way)
        4:
        if (kind == 0) dut.u_array.g_way[4%WAYS].u_tag.flip(row, bit_index);
        else dut.u_array.g_way[4%WAYS].u_data.flip(row, bit_index);
        5:
        if (kind == 0) dut.u_array.g_way[5%WAYS].u_tag.flip(row, bit_index);
        else dut.u_array.g_way[5%WAYS].u_data.flip(row, bit_index);
        6:
        if (kind == 0) dut.u_array.g_way[6%WAYS].u_tag.flip(row, bit_index);
        else dut.u_array.g_way[6%WAYS].u_data.flip(row, bit_index);
        7:
        if (kind == 0) dut.u_array.g_way[7%WAYS].u_tag.flip(row, bit_index);
        else dut.u_array.g_way[7%WAYS].u_data.flip(row, bit_index);
        default: ;
      endcase
    end
  endtask

  initial begin
    #20000000;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
