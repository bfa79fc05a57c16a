// Reset of the routed BPU netlist from unknown register values, then learned jumps and overrides.
module tb_bpu_gate;
  import wh_pkg::*;

  localparam string GATE_NAME = "tb_bpu_gate";
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int W = CFG.fetch_bytes;
  localparam int FTQ_N = CFG.ftq_entries;
  localparam int ALLOC_W = $clog2(CFG.ras_entries) + 3;
  localparam int DEPTH_W = $clog2(CFG.shadow_entries) + 2;
  localparam int FALL_CYCLES = 24;
  localparam int CHAIN_BLOCKS = 6;
  localparam logic [VA_W-1:0] BOOT_PC = VA_W'(64'h8000_0000);
  localparam logic [VA_W-1:0] CALL_START = VA_W'(64'h8000_1000);
  localparam logic [VA_W-1:0] CALLEE = VA_W'(64'h8000_2040);
  localparam int CALL_OFF = 4;
  localparam int JUMP_OFF = 8;

  // Ring of jumps, more than the uBTB holds, learned once the BTB sweep is done
  localparam int RING_BLOCKS = CFG.ubtb_entries + 8;
  localparam logic [VA_W-1:0] RING_START = VA_W'(64'h8001_0000);
  localparam int SWEEP_CYCLES = CFG.btb_sets + 64;

  // Return stack as the P1 block sees it: a frame at depth 3 on top
  localparam logic [ALLOC_W-1:0] TOP_ALLOC = ALLOC_W'(5);
  localparam logic [DEPTH_W-1:0] TOP_DEPTH = DEPTH_W'(3);
  localparam logic [ALLOC_W-1:0] NEXT_ALLOC = ALLOC_W'(6);
  localparam logic [VA_W-1:0] TOP_ADDR = VA_W'(64'h8000_3008);
  localparam logic [VA_W-1:0] TOP_CALLEE = VA_W'(64'h8000_0f00);
  localparam logic [ALLOC_W-1:0] BELOW_ALLOC = ALLOC_W'(4);

`include "wh_gate_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  wh_flush_t flush;
  wh_restart_t restart;
  logic ftq_wr_valid;
  logic ftq_wr_ready;
  wh_block_t ftq_wr_block;
  wh_ftq_ptr_t ftq_wr_ptr;
  logic ftq_ovr_valid;
  wh_ftq_ptr_t ftq_ovr_ptr;
  wh_block_t ftq_ovr_block;
  logic ftq_meta_valid;
  wh_ftq_ptr_t ftq_meta_ptr;
  logic [BPU_META_W-1:0] ftq_meta;
  logic [BPU_CKPT_W-1:0] ftq_ckpt;
  logic ckpt_rd_valid;
  logic [BPU_CKPT_W-1:0] ckpt_rd_data;
  logic train_valid;
  logic train_ready;
  wh_train_t train;
  logic ras_full_stall;
  logic tage_en;
  logic ittage_en;
  wh_ras_ckpt_t ras_ckpt;
  logic ras_full;
  logic ras_act_valid;
  wh_ras_act_t ras_act;
  logic ras_ovr_valid;
  wh_ras_ckpt_t ras_ovr_ckpt;
  wh_ras_act_t ras_ovr_act;
  logic ras_ckpt_rd_valid;
  wh_ras_ckpt_t ras_ckpt_rd;
  logic ras_caller_rd_valid;
  wh_ras_frame_t ras_caller_rd_frame;
  wh_ras_frame_rsp_t ras_caller_rsp;
  logic call_pred_valid;
  wh_call_pred_t call_pred;

  wh_bpu dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .restart(restart),
      .ftq_wr_valid(ftq_wr_valid),
      .ftq_wr_ready(ftq_wr_ready),
      .ftq_wr_block(ftq_wr_block),
      .ftq_wr_ptr(ftq_wr_ptr),
      .ftq_ovr_valid(ftq_ovr_valid),
      .ftq_ovr_ptr(ftq_ovr_ptr),
      .ftq_ovr_block(ftq_ovr_block),
      .ftq_meta_valid(ftq_meta_valid),
      .ftq_meta_ptr(ftq_meta_ptr),
      .ftq_meta(ftq_meta),
      .ftq_ckpt(ftq_ckpt),
      .ckpt_rd_valid(ckpt_rd_valid),
      .ckpt_rd_data(ckpt_rd_data),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .ras_full_stall(ras_full_stall),
      .tage_en(tage_en),
      .ittage_en(ittage_en),
      .ras_ckpt(ras_ckpt),
      .ras_full(ras_full),
      .ras_act_valid(ras_act_valid),
      .ras_act(ras_act),
      .ras_ovr_valid(ras_ovr_valid),
      .ras_ovr_ckpt(ras_ovr_ckpt),
      .ras_ovr_act(ras_ovr_act),
      .ras_ckpt_rd_valid(ras_ckpt_rd_valid),
      .ras_ckpt_rd(ras_ckpt_rd),
      .ras_caller_rd_valid(ras_caller_rd_valid),
      .ras_caller_rd_frame(ras_caller_rd_frame),
      .ras_caller_rsp(ras_caller_rsp),
      .call_pred_valid(call_pred_valid),
      .call_pred(call_pred)
  );

  // ---------------------------------------------------------------------------
  // INPUTS
  // ---------------------------------------------------------------------------
  initial begin
    flush = '0;
    restart = '0;
    ftq_wr_ready = 1'b1;
    train_valid = 1'b0;
    train = '0;
    tage_en = 1'b1;
    ittage_en = 1'b1;
    ras_full = 1'b0;
    ras_ckpt = '0;
    ras_ckpt.top_valid = 1'b1;
    ras_ckpt.top_addr = TOP_ADDR;
    ras_ckpt.state = RAS_STATE_W'({TOP_ALLOC, TOP_DEPTH, NEXT_ALLOC});
  end

  // ---------------------------------------------------------------------------
  // FTQ STAND-IN
  // ---------------------------------------------------------------------------
  // Outputs are sampled a step after the falling edge, when they have
  // settled, and the stand-in's registers take those samples at the rising
  // edge, to avoid a race with the netlist's own registers.
  function automatic wh_ftq_ptr_t ptr_inc(wh_ftq_ptr_t ptr);
    if (32'(ptr[FTQ_IDX_W-1:0]) == FTQ_N - 1) return {~ptr[FTQ_IDX_W], FTQ_IDX_W'(0)};
    return ptr + wh_ftq_ptr_t'(1);
  endfunction

  wh_ftq_ptr_t ptr_q;
  logic [BPU_CKPT_W-1:0] ckpt_mem[1 << FTQ_IDX_W];
  bit booted;

  bit seen_fire;
  bit seen_meta;
  wh_ftq_ptr_t seen_meta_ptr;
  logic [BPU_CKPT_W-1:0] seen_ckpt;
  bit seen_caller_rd;
  wh_ras_frame_t seen_caller_frame;

  assign ftq_wr_ptr = (ftq_ovr_valid === 1'b1) ? ptr_inc(ftq_ovr_ptr) : ptr_q;

  always @(negedge clk) begin
    #1;
    seen_fire = (ftq_wr_valid === 1'b1) && (ftq_wr_ready === 1'b1);
    seen_meta = ftq_meta_valid === 1'b1;
    seen_meta_ptr = ftq_meta_ptr;
    seen_ckpt = ftq_ckpt;
    seen_caller_rd = ras_caller_rd_valid === 1'b1;
    seen_caller_frame = ras_caller_rd_frame;
  end

  // The return stack answers its one frame, and none for any other.
  function automatic wh_ras_frame_rsp_t caller_answer(input wh_ras_frame_t frame);
    wh_ras_frame_rsp_t rsp;
    rsp = '0;
    if (frame.valid && frame.alloc == RAS_FRAME_ALLOC_W'(TOP_ALLOC) &&
        frame.depth == RAS_FRAME_DEPTH_W'(TOP_DEPTH)) begin
      rsp.found = 1'b1;
      rsp.ret_addr = TOP_ADDR;
      rsp.target = TOP_CALLEE;
      rsp.below.valid = 1'b1;
      rsp.below.alloc = RAS_FRAME_ALLOC_W'(BELOW_ALLOC);
      rsp.below.depth = RAS_FRAME_DEPTH_W'(TOP_DEPTH - DEPTH_W'(1));
    end
    return rsp;
  endfunction

  always @(posedge clk) begin
    if (seen_caller_rd) ras_caller_rsp <= caller_answer(seen_caller_frame);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= '0;
      ckpt_rd_valid <= 1'b0;
      ckpt_rd_data <= '0;
      booted <= 1'b0;
    end else begin
      if (restart.valid) ptr_q <= booted ? ptr_inc(restart.ptr) : '0;
      else if (seen_fire) ptr_q <= ptr_inc(ftq_wr_ptr);
      else ptr_q <= ftq_wr_ptr;
      ckpt_rd_valid <= restart.valid && booted;
      if (restart.valid && booted) ckpt_rd_data <= ckpt_mem[restart.ptr[FTQ_IDX_W-1:0]];
      if (restart.valid) booted <= 1'b1;
      if (seen_meta) ckpt_mem[seen_meta_ptr[FTQ_IDX_W-1:0]] <= seen_ckpt;
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Every valid, ready and stall must be known from the reset edge on, and a
  // payload whenever its valid is high.
  int fires = 0;
  int metas = 0;
  int calls = 0;
  int overrides = 0;
  int chain_seen = 0;
  bit chain_on = 1'b0;
  logic [VA_W-1:0] fall_next = BOOT_PC;
  bit fall_on = 1'b0;
  wh_ftq_ptr_t last_meta_ptr = '0;
  wh_block_t chain[CHAIN_BLOCKS];

  always @(negedge clk) begin
    #1;
    if (checking) begin
      check_known("ftq_wr_valid", $isunknown(ftq_wr_valid));
      check_known("ftq_ovr_valid", $isunknown(ftq_ovr_valid));
      check_known("ftq_meta_valid", $isunknown(ftq_meta_valid));
      check_known("train_ready", $isunknown(train_ready));
      check_known("ras_full_stall", $isunknown(ras_full_stall));
      check_known("ras_act_valid", $isunknown(ras_act_valid));
      check_known("ras_ovr_valid", $isunknown(ras_ovr_valid));
      check_known("ras_ckpt_rd_valid", $isunknown(ras_ckpt_rd_valid));
      check_known("call_pred_valid", $isunknown(call_pred_valid));
      check_known("ras_caller_rd_valid", $isunknown(ras_caller_rd_valid));
      if (ras_caller_rd_valid === 1'b1) begin
        check_known("ras_caller_rd_frame", $isunknown(ras_caller_rd_frame));
      end
      if (ftq_wr_valid === 1'b1) check_known("ftq_wr_block", $isunknown(ftq_wr_block));
      if (ras_act_valid === 1'b1) check_known("ras_act", $isunknown(ras_act));
      if (ras_act_valid === 1'b1 && ras_act.op == RAS_PUSH) begin
        check_true("ras_act.target", ras_act.target == CALLEE);
      end
      if (ftq_ovr_valid === 1'b1) begin
        check_known("ftq_ovr_ptr", $isunknown(ftq_ovr_ptr));
        check_known("ftq_ovr_block", $isunknown(ftq_ovr_block));
        check_known("ras_ovr_ckpt", $isunknown(ras_ovr_ckpt));
        check_known("ras_ovr_act", $isunknown(ras_ovr_act));
        check_true("override block", ring_jump(ftq_ovr_block));
        overrides++;
      end
      if (ftq_meta_valid === 1'b1) begin
        check_known("ftq_meta_ptr", $isunknown(ftq_meta_ptr));
        check_known("ftq_ckpt", $isunknown(ftq_ckpt));
        check_known("ftq_meta", $isunknown(ftq_meta));
        last_meta_ptr = ftq_meta_ptr;
        metas++;
      end
      if (ras_ckpt_rd_valid === 1'b1) check_known("ras_ckpt_rd", $isunknown(ras_ckpt_rd));
      if (call_pred_valid === 1'b1) begin
        check_known("call_pred", $isunknown(call_pred));
        check_true("call_pred.site", call_pred.site == CALL_START + VA_W'(CALL_OFF));
        check_true("call_pred.callee", call_pred.callee == CALLEE);
        check_true("call_pred.ret_addr", call_pred.ret_addr == CALL_START + VA_W'(CALL_OFF + 4));
        check_true("call_pred.caller",
                   call_pred.caller.valid &&
                   call_pred.caller.alloc == RAS_FRAME_ALLOC_W'(TOP_ALLOC) &&
                   call_pred.caller.depth == RAS_FRAME_DEPTH_W'(TOP_DEPTH));
        check_true("call_pred.caller_found", call_pred.caller_found);
        check_true("call_pred.caller_ret", call_pred.caller_ret == TOP_ADDR);
        check_true("call_pred.caller_target", call_pred.caller_target == TOP_CALLEE);
        check_true("call_pred.caller_below",
                   call_pred.caller_below.valid &&
                   call_pred.caller_below.alloc == RAS_FRAME_ALLOC_W'(BELOW_ALLOC) &&
                   call_pred.caller_below.depth == RAS_FRAME_DEPTH_W'(TOP_DEPTH - DEPTH_W'(1)));
        calls++;
      end

      if (ftq_wr_valid === 1'b1 && ftq_wr_ready === 1'b1) begin
        fires++;
        if (fall_on) begin
          check_true($sformatf("fall-through block %0d", fires),
                     ftq_wr_block.start == fall_next && !ftq_wr_block.taken &&
                     ftq_wr_block.len == BLOCK_OFF_W'(W));
          fall_next = ftq_wr_block.start + VA_W'(ftq_wr_block.len);
        end
        if (chain_on && chain_seen < CHAIN_BLOCKS) begin
          chain[chain_seen] = ftq_wr_block;
          chain_seen++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic logic [VA_W-1:0] ring_start(input int index);
    return RING_START + VA_W'((index % RING_BLOCKS) * 2 * W);
  endfunction

  // Every override in the bench is a ring block that the uBTB lost and the
  // BTB still holds.
  function automatic bit ring_jump(input wh_block_t block);
    int index;
    bit placed;
    bit jump;
    index  = int'((block.start - RING_START) / VA_W'(2 * W));
    placed = block.start >= RING_START && index < RING_BLOCKS;
    placed = placed && block.start == ring_start(index) && block.target == ring_start(index + 1);
    jump   = block.taken && block.cfi_kind == CFI_JUMP && block.cfi_off == BLOCK_OFF_W'(JUMP_OFF);
    return placed && jump && block.len == BLOCK_OFF_W'(JUMP_OFF + 4);
  endfunction

  // The boot restart is commit-time and carries no transfer, as recovery
  // sends it. A later one is a mispredicted jump at the end of block ptr.
  task automatic start_at(input logic [VA_W-1:0] pc, input wh_ftq_ptr_t ptr, input bit boot);
    @(negedge clk) begin
      restart = '0;
      restart.valid = 1'b1;
      restart.src = FL_BACKEND;
      restart.ptr = ptr;
      restart.pc = pc;
      restart.cfi = CFI_NONE;
      restart.commit_time = boot;
      if (!boot) begin
        restart.taken = 1'b1;
        restart.cfi   = CFI_JUMP;
        restart.len   = 4'd4;
      end
      flush = '0;
      flush.valid = 1'b1;
      flush.src = FL_BACKEND;
      flush.all = 1'b1;
      ftq_wr_ready = 1'b1;
    end
    @(negedge clk) begin
      restart = '0;
      flush   = '0;
    end
  endtask

  // A retired block whose one transfer, taken, was found by a redirect.
  function automatic wh_train_t redirect_record(input logic [VA_W-1:0] start, input int off,
                                                input wh_cfi_e kind, input logic [VA_W-1:0] target);
    wh_train_t t;
    t = '0;
    t.start = start;
    t.len = BLOCK_OFF_W'(off + 4);
    t.pred.start = start;
    t.pred.len = BLOCK_OFF_W'(W);
    t.pd_valid = 1'b1;
    t.pd.cfi_valid[0] = 1'b1;
    t.pd.cfi_off[0] = BLOCK_OFF_W'(off);
    t.pd.cfi_kind[0] = kind;
    t.pd.cfi_target[0] = target;
    t.pd.cfi_len[0] = 4'd4;
    t.mispredict = 1'b1;
    t.mis_off = BLOCK_OFF_W'(off);
    t.mis_taken = 1'b1;
    t.mis_cfi = kind;
    t.mis_target = target;
    return t;
  endfunction

  // Ready is sampled after the inputs settle, before the edge that takes the
  // record.
  task automatic send_train(input wh_train_t record);
    bit taken;
    @(negedge clk) begin
      train = record;
      train_valid = 1'b1;
    end
    do begin
      #1 taken = train_ready === 1'b1;
      @(negedge clk);
    end while (!taken);
    train_valid = 1'b0;
    train = '0;
  endtask

  task automatic check_chain_block(input int index, input logic [VA_W-1:0] start, input int off,
                                   input wh_cfi_e kind, input logic [VA_W-1:0] target);
    wh_block_t block;
    block = chain[index];
    check_true($sformatf("chain block %0d at %h", index, start),
               block.start == start && block.taken && block.cfi_kind == kind &&
               block.cfi_off == BLOCK_OFF_W'(off) && block.target == target &&
               block.len == BLOCK_OFF_W'(off + 4));
  endtask

  initial begin
    string summary;
    gate_reset();

    // Fall-through blocks from the boot address
    fall_on = 1'b1;
    start_at(BOOT_PC, '0, 1'b1);
    repeat (FALL_CYCLES) @(posedge clk);
    @(negedge clk) ftq_wr_ready = 1'b0;
    @(negedge clk) fall_on = 1'b0;
    check_true("fall-through blocks written", fires >= FALL_CYCLES / 2);

    // A call and the jump back, learned by the uBTB during the sweep. The
    // restart names the last block with metadata, whose checkpoint the
    // stand-in holds.
    send_train(redirect_record(CALL_START, CALL_OFF, CFI_CALL, CALLEE));
    send_train(redirect_record(CALLEE, JUMP_OFF, CFI_JUMP, CALL_START));
    repeat (4) @(posedge clk);

    chain_on = 1'b1;
    start_at(CALL_START, last_meta_ptr, 1'b0);
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk) ftq_wr_ready = 1'b0;
    repeat (8) @(posedge clk);

    check_true($sformatf("%0d of %0d chain blocks written", chain_seen, CHAIN_BLOCKS),
               chain_seen == CHAIN_BLOCKS);
    for (int i = 0; i + 1 < chain_seen; i += 2) begin
      check_chain_block(i, CALL_START, CALL_OFF, CFI_CALL, CALLEE);
      check_chain_block(i + 1, CALLEE, JUMP_OFF, CFI_JUMP, CALL_START);
    end
    check_true("no call predicted", calls != 0);

    // The ring, learned after the sweep, runs with BTB overrides where the
    // uBTB has lost its blocks.
    repeat (SWEEP_CYCLES) @(posedge clk);
    for (int i = 0; i < RING_BLOCKS; i++) begin
      send_train(redirect_record(ring_start(i), JUMP_OFF, CFI_JUMP, ring_start(i + 1)));
    end
    repeat (8) @(posedge clk);
    start_at(ring_start(0), last_meta_ptr, 1'b0);
    repeat (2 * RING_BLOCKS) @(posedge clk);
    @(negedge clk) ftq_wr_ready = 1'b0;
    repeat (8) @(posedge clk);
    check_true("no override", overrides != 0);
    check_true("no metadata written", metas != 0);
    summary = $sformatf("%0d blocks, %0d overrides, %0d metadata writes, %0d calls", fires,
                        overrides, metas, calls);
    gate_finish(summary);
  end
endmodule
