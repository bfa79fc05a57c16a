// Branch prediction unit: uBTB at P1, main BTB override at P2, TAGE and ITTAGE override at P3, history and training.
module wh_bpu
  import wh_pkg::*;
  import wh_bpu_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Flushes that reach the BPU come with a restart, so flush is only checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_flush_t   flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input wh_restart_t restart,

    // Block writes
    output logic ftq_wr_valid,
    input logic ftq_wr_ready,
    output wh_block_t ftq_wr_block,
    input wh_ftq_ptr_t ftq_wr_ptr,

    // Overrides
    output logic ftq_ovr_valid,
    output wh_ftq_ptr_t ftq_ovr_ptr,
    output wh_block_t ftq_ovr_block,

    // Metadata and checkpoint, once per block
    output logic ftq_meta_valid,
    output wh_ftq_ptr_t ftq_meta_ptr,
    output logic [BPU_META_W-1:0] ftq_meta,
    output logic [BPU_CKPT_W-1:0] ftq_ckpt,
    input logic ckpt_rd_valid,
    // The checkpoint layout is narrower than the FTQ's row.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [BPU_CKPT_W-1:0] ckpt_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Training
    input logic train_valid,
    output logic train_ready,
    input wh_train_t train,

    // P1 waits for a return-stack slot
    output logic ras_full_stall,

    // Translation mode for the end of the address space, and a P1 start
    // that straight code reached past it
    input  logic xlate,
    output logic wrap,

    // Settings
    input logic tage_en,
    input logic ittage_en,

    // Return stack: state ahead of the P1 block, and each block's effect on it
    input wh_ras_ckpt_t ras_ckpt,
    input logic ras_full,
    output logic ras_act_valid,
    output wh_ras_act_t ras_act,
    output logic ras_ovr_valid,
    output wh_ras_ckpt_t ras_ovr_ckpt,
    output wh_ras_act_t ras_ovr_act,
    output logic ras_ckpt_rd_valid,
    output wh_ras_ckpt_t ras_ckpt_rd,

    // Return stack: caller frame of the P2 block, answered at P3
    output logic ras_caller_rd_valid,
    output wh_ras_frame_t ras_caller_rd_frame,
    input wh_ras_frame_rsp_t ras_caller_rsp,

    // Calls predicted at P3, for the call-graph prefetcher
    output logic call_pred_valid,
    output wh_call_pred_t call_pred
);

  localparam int unsigned UBTB_IDX_W = $clog2(CFG.ubtb_entries);
  localparam int unsigned WQ_DEPTH = 8;
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned PQ_DEPTH = 2;
  localparam int unsigned BTB_CANDS = CFG.btb_ways + 1;

  typedef struct packed {
    wh_ftq_ptr_t ptr;
    logic [VA_W-1:0] start;
    wh_bpu_limits_t limits;
    wh_block_t block;
    wh_bpu_conds_t conds;
    logic [GH_PTR_W-1:0] gh_ptr;
    logic [PATH_W-1:0] path;
    wh_bpu_folds_t folds;
    wh_ras_ckpt_t ras;
    logic ubtb_hit;
    wh_bpu_entry_t ubtb_entry;
    logic [TGT_UP_W-1:0] far_upper;
    logic btb_read;
  } p2_t;

  typedef struct packed {
    wh_ftq_ptr_t ptr;
    wh_block_t block;
    wh_bpu_conds_t conds;
    logic [GH_PTR_W-1:0] gh_ptr;
    logic [PATH_W-1:0] path;
    wh_bpu_folds_t folds;
    wh_bpu_outs_t outs;
    wh_ras_ckpt_t ras;
    wh_bpu_entry_t entry;
    wh_bpu_meta_t meta;
  } p3_t;

  // The block of one pair of directions, formed at P2 for P3
  typedef struct packed {
    wh_block_t block;
    logic [VA_W-1:0] next_pc;
    logic page_end;
    logic tgt_taken;
    wh_bpu_hupd_t hupd;
    wh_bpu_conds_t conds;
    logic differs;  // from the P2 block outside the target
    logic tgt_differs;
  } pair_t;

  // Blocks older than the redirect, and the redirecting block itself unless
  // it is dropped whole, stay in the FTQ and still need their metadata.
  function automatic logic survives(input wh_ftq_ptr_t ptr, input wh_ftq_ptr_t restart_ptr,
                                    input logic whole_dropped);
    return ftq_older(ptr, restart_ptr) || ((ptr == restart_ptr) && !whole_dropped);
  endfunction

  function automatic logic is_ret(input wh_cfi_e kind);
    return (kind == CFI_RET) || (kind == CFI_CORET);
  endfunction

  function automatic logic is_ind(input wh_cfi_e kind);
    return (kind == CFI_IND) || (kind == CFI_ICALL);
  endfunction

  // A taken block ends right after its transfer, so start + len is the
  // return address. The function reads the start, length and transfer
  // fields and the target only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wh_ras_act_t ras_act_of(input wh_block_t b);
    wh_ras_act_t act;
    act.op = b.taken ? ras_op_of(b.cfi_kind) : RAS_NONE;
    act.ret_addr = b.start + VA_W'(b.len);
    act.target = b.target;
    return act;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // P1 STATE
  // ---------------------------------------------------------------------------
  logic p1_active;
  logic [VA_W-1:0] p1_pc;
  logic [VA_W-1:0] p1_pc_next;
  logic p1_hi_fault;
  logic p1_wrap_q;  // p1_hi_fault comes from straight code past the end
  logic p1_try;
  logic p1_fire;

  logic ovr_fire;
  logic [VA_W-1:0] ovr_next_pc;
  logic ovr_next_hi_fault;

  logic [VA_W-1:0] p1_next_pc;
  logic p1_next_hi_fault;
  wh_block_t p1_block;
  wh_bpu_hupd_t p1_hupd;
  wh_bpu_conds_t p1_conds;
  wh_bpu_limits_t p1_limits;

  // The block limits travel with the block, so that P2 and P3 start from
  // registers.
  assign p1_limits = limits_of(p1_pc, CFG.fetch_bytes / 2);

  // The uBTB compares the next start a cycle ahead.
  always_comb begin
    p1_pc_next = p1_pc;
    if (restart.valid) begin
      p1_pc_next = restart.pc;
    end else if (ovr_fire) begin
      p1_pc_next = ovr_next_pc;
    end else if (p1_fire) begin
      p1_pc_next = p1_next_pc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_pc <= '0;
    end else begin
      p1_pc <= p1_pc_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_active <= 1'b0;
      p1_hi_fault <= 1'b0;
      p1_wrap_q <= 1'b0;
    end else if (restart.valid) begin
      p1_active <= 1'b1;
      p1_hi_fault <= restart.hi_fault;
      p1_wrap_q <= 1'b0;
    end else if (ovr_fire) begin
      p1_hi_fault <= ovr_next_hi_fault;
      p1_wrap_q <= ovr_next_hi_fault && !ftq_ovr_block.hi_fault;
    end else if (p1_fire) begin
      p1_hi_fault <= p1_next_hi_fault;
      p1_wrap_q <= p1_next_hi_fault && !p1_hi_fault;
    end
  end

  // A fault that follows a faulting block keeps that block's trap value.
  assign wrap = p1_active && p1_wrap_q;

  // ---------------------------------------------------------------------------
  // P1 LOOKUP
  // ---------------------------------------------------------------------------
  logic ubtb_hit;
  wh_bpu_entry_t ubtb_entry;
  wh_bpu_shape_t ubtb_shape;
  logic [TGT_UP_W-1:0] p1_far_upper;
  logic [GH_PTR_W-1:0] hist_gh_ptr;
  logic [PATH_W-1:0] hist_path;
  wh_bpu_folds_t hist_folds;
  wh_bpu_outs_t p2_outs;
  logic hist_replay;
  logic [PATH_W-1:0] idx_path;
  wh_bpu_folds_t idx_folds;

  logic ubtb_train_hit;
  logic [UBTB_IDX_W-1:0] ubtb_train_idx;
  wh_bpu_entry_t ubtb_train_entry;
  logic [UBTB_TAG_W-1:0] train_tag;
  logic ubtb_write;
  logic [UBTB_TAG_W-1:0] ubtb_search_tag;
  logic ubtb_wr_valid;
  logic [UBTB_IDX_W-1:0] ubtb_wr_idx;
  wh_bpu_entry_t ubtb_wr_entry;
  logic learn_q;
  logic [UBTB_IDX_W-1:0] ubtb_write_idx;
  wh_bpu_entry_t ubtb_write_entry;

  wh_bpu_ubtb #(
      .CFG(CFG)
  ) u_ubtb (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_tag(p1_pc[VA_W-1:1]),
      .next_tag(p1_pc_next[VA_W-1:1]),
      .lookup_fire(p1_fire),
      .lookup_hit(ubtb_hit),
      .lookup_entry(ubtb_entry),
      .lookup_shape(ubtb_shape),
      .train_tag(ubtb_search_tag),
      .train_hit(ubtb_train_hit),
      .train_idx(ubtb_train_idx),
      .train_entry(ubtb_train_entry),
      .write_valid(ubtb_wr_valid),
      .write_idx(ubtb_wr_idx),
      .write_tag(ubtb_search_tag),
      .write_entry(ubtb_wr_entry)
  );

  // The block is formed without the return stack's top, which arrives late
  // in the cycle and then passes one select into a return's target.
  wh_block_t p1_own_block;
  logic [VA_W-1:0] p1_own_next_pc;
  // The former's target and next start are read, and its shape fields only
  // by the assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  logic p1_tgt_taken;
  /* verilator lint_on UNUSEDSIGNAL */
  logic p1_top_taken;  // a taken return whose target is the top's
  // The page end of a fall-through serves the P3 pairs only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic p1_page_end;
  /* verilator lint_on UNUSEDSIGNAL */

  wh_bpu_block_form u_p1_form (
      .start(p1_pc),
      .limits(p1_limits),
      .hit(ubtb_hit),
      .entry(ubtb_entry),
      .far_upper(p1_far_upper),
      .hi_fault(p1_hi_fault),
      .xlate(xlate),
      .tgt_valid(1'b0),
      .tgt('0),
      .block(p1_own_block),
      .next_pc(p1_own_next_pc),
      .next_hi_fault(p1_next_hi_fault),
      .tgt_taken(p1_tgt_taken),
      .page_end(p1_page_end),
      .hupd(p1_hupd),
      .conds(p1_conds)
  );

  // The block sent to the FTQ takes its shape from the uBTB, so that the
  // start meets only the tag compare and the entry select on its way to the
  // port. A miss falls through to the end of the window.
  wh_block_t p1_shaped;

  always_comb begin
    p1_shaped = p1_own_block;
    p1_shaped.len = ubtb_hit ? ubtb_shape.len : BLOCK_OFF_W'({p1_limits.window, 1'b0});
    p1_shaped.taken = ubtb_shape.taken;
    p1_shaped.cfi_off = ubtb_shape.cfi_off;
    p1_shaped.cfi_kind = ubtb_shape.cfi_kind;
    p1_shaped.br_valid = ubtb_shape.br_valid;
    p1_shaped.br_off = ubtb_shape.br_off;
  end

  // The top's valid bit is the last select, after the block's own choice.
  logic p1_use_top;

  assign p1_top_taken = ubtb_shape.ret_taken;
  assign p1_use_top   = p1_top_taken && ras_ckpt.top_valid;

  always_comb begin
    p1_block   = p1_shaped;
    p1_next_pc = p1_own_next_pc;
    if (p1_use_top) begin
      p1_block.target = ras_ckpt.top_addr;
      p1_next_pc = ras_ckpt.top_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // P1 WRITE
  // ---------------------------------------------------------------------------
  logic btb_queue_full;
  logic btb_sweep_done;
  logic btb_yield;
  logic btb_read;
  logic pred_queue_full;
  logic pred_ready;
  logic pred_read;
  logic p1_target_q;  // the P1 block is the target of a restart or override
  wh_ras_op_e p1_op;
  logic p1_push;

  // A full training queue takes this cycle's table ports, so P1 waits a
  // cycle. The port is given without the override, which comes from this
  // cycle's BTB compare and is too late to steer the RAM address, so an
  // override cycle wastes its read. A restart cycle still leaves the port to
  // the training queue, because the queue drains mostly there. The two
  // cycles after a restart never yield, to keep the redirect latency: an
  // instruction across the end of the target's block needs the next block
  // as early. The BTB queue cannot overflow then, because training takes a
  // record only when the queue has a row for it, and the predictor queue
  // drops the record.
  logic replay_next_q;  // second cycle after a restart

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_next_q <= 1'b0;
    end else begin
      replay_next_q <= hist_replay;
    end
  end

  assign btb_yield = (btb_queue_full || pred_queue_full) && btb_sweep_done && !hist_replay &&
      !replay_next_q;

  // A block that pushes waits while every return-stack slot holds a call in
  // flight, so that a dropped path cannot take the slot of a call that an
  // older checkpoint links to. A redirect's target block goes ahead at once
  // and takes the oldest call's slot instead, to keep the redirect latency.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_target_q <= 1'b0;
    end else if (restart.valid || ovr_fire) begin
      p1_target_q <= 1'b1;
    end else if (p1_fire) begin
      p1_target_q <= 1'b0;
    end
  end

  assign p1_op = ras_op_of(p1_block.cfi_kind);
  assign p1_push = p1_block.taken && (p1_op == RAS_PUSH || p1_op == RAS_POP_PUSH);
  assign ras_full_stall = p1_active && !btb_yield && !restart.valid && ras_full && !p1_target_q &&
      p1_push;

  // The write is offered without the override, whose compare settles late
  // in the cycle, and the FTQ drops it when an override comes with it.
  assign p1_try = p1_active && !btb_yield && !restart.valid && !ras_full_stall;
  assign p1_fire = p1_try && ftq_wr_ready && !ovr_fire;
  assign btb_read = p1_active && btb_sweep_done && !btb_yield && ftq_wr_ready && !restart.valid;
  assign pred_read = btb_read && pred_ready;

  assign ftq_wr_valid = p1_try;
  assign ftq_wr_block = p1_block;

  assign ras_act_valid = p1_fire;

  // The P1 push takes its call target from the block formed without the
  // return stack's top, so that the restored checkpoint, which arrives late,
  // does not reach the return stack's slots through this unit. Only a
  // co-routine return's target differs, and it is then the uBTB's.
  assign ras_act = ras_act_of(p1_shaped);

  // ---------------------------------------------------------------------------
  // P2 STAGE
  // ---------------------------------------------------------------------------
  logic p2_valid;
  p2_t  p2;
  logic p2_kill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= p1_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_fire) begin
      p2.ptr <= ftq_wr_ptr;
      p2.start <= p1_pc;
      p2.limits <= p1_limits;
      p2.block <= p1_block;
      p2.conds <= p1_conds;
      p2.gh_ptr <= hist_gh_ptr;
      p2.path <= hist_path;
      p2.folds <= hist_folds;
      p2.ras <= ras_ckpt;
      p2.ras.start <= p1_pc;
      p2.ubtb_hit <= ubtb_hit;
      p2.ubtb_entry <= ubtb_entry;
      p2.far_upper <= p1_far_upper;
      p2.btb_read <= btb_read;
    end
  end

  // ---------------------------------------------------------------------------
  // P2 MAIN BTB
  // ---------------------------------------------------------------------------
  logic btb_hit;
  logic [WAY_W-1:0] btb_way;
  wh_bpu_entry_t btb_entry;
  logic [WAY_W-1:0] btb_alloc_way;
  logic btb_hit_known;
  logic btb_dup;
  logic [WAY_W-1:0] btb_dup_way;
  wh_bpu_entry_t btb_cand_entry[BTB_CANDS];
  logic [BTB_CANDS-1:0] btb_cand_sel;
  logic [WQ_CNT_W-1:0] btb_queue_count;
  logic btb_push;
  logic [VA_W-1:0] btb_push_start;
  logic [WAY_W-1:0] btb_push_way;
  logic btb_push_alloc;
  logic btb_push_clear;
  logic [WAY_W-1:0] btb_push_clear_way;
  wh_bpu_entry_t btb_push_entry;

  wh_bpu_btb #(
      .CFG(CFG),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_btb (
      .clk(clk),
      .rst_n(rst_n),
      .read_req(btb_read),
      .read_start(p1_pc),
      .match_start(p2.start),
      .match_read(p2_valid && p2.btb_read),
      .hit(btb_hit),
      .hit_way(btb_way),
      .hit_entry(btb_entry),
      .alloc_way(btb_alloc_way),
      .hit_known(btb_hit_known),
      .dup(btb_dup),
      .dup_way(btb_dup_way),
      .cand_entry(btb_cand_entry),
      .cand_sel(btb_cand_sel),
      .push_valid(btb_push),
      .push_start(btb_push_start),
      .push_way(btb_push_way),
      .push_alloc(btb_push_alloc),
      .push_clear(btb_push_clear),
      .push_clear_way(btb_push_clear_way),
      .push_entry(btb_push_entry),
      .queue_count(btb_queue_count),
      .queue_full(btb_queue_full),
      .sweep_done(btb_sweep_done)
  );

  // Every way's word, and the forwarded write, is formed into a block and
  // compared with the P1 block beside the tag match, which then only
  // selects among finished results. The override and the blocks that leave
  // P2 would otherwise wait for the tag match and the block former in a row.
  localparam int unsigned BLOCK_W = $bits(wh_block_t);
  localparam int unsigned ENTRY_W = $bits(wh_bpu_entry_t);
  localparam int unsigned HUPD_W = $bits(wh_bpu_hupd_t);
  localparam int unsigned CONDS_W = $bits(wh_bpu_conds_t);

  logic [TGT_UP_W-1:0] region_rows[REGION_N];

  wh_bpu_entry_t cand_entry[BTB_CANDS];
  logic [TGT_UP_W-1:0] cand_upper[BTB_CANDS];
  wh_block_t cand_block[BTB_CANDS];
  logic [VA_W-1:0] cand_next_pc[BTB_CANDS];
  logic [BTB_CANDS-1:0] cand_next_hi_fault;
  wh_bpu_hupd_t cand_hupd[BTB_CANDS];
  wh_bpu_conds_t cand_conds[BTB_CANDS];
  logic [BTB_CANDS-1:0] cand_differs;
  logic [BTB_CANDS-1:0] cand_br_only;
  // A BTB override's target is the entry's or the carried top's.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BTB_CANDS-1:0] cand_tgt_taken;
  logic [BTB_CANDS-1:0] cand_page_end;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar c = 0; c < BTB_CANDS; c++) begin : g_p2_cand
    // The uBTB direction bit of a conditional slot it shares with the BTB
    // entry wins, so that the two agree on a steady loop.
    always_comb begin
      cand_entry[c] = btb_cand_entry[c];
      for (int s = 0; s < 2; s++) begin
        if (p2.ubtb_hit && p2.ubtb_entry.slot[s].valid && btb_cand_entry[c].slot[s].valid &&
            (p2.ubtb_entry.slot[s].kind == CFI_BRANCH) &&
            (btb_cand_entry[c].slot[s].kind == CFI_BRANCH) &&
            (p2.ubtb_entry.slot[s].off == btb_cand_entry[c].slot[s].off)) begin
          cand_entry[c].slot[s].dir = p2.ubtb_entry.slot[s].dir;
        end
      end
    end

    assign cand_upper[c] = region_rows[cand_entry[c].slot[1].region];

    // A return whose stack top lost its slot predicts nothing, so the block
    // is formed as if the entry did not hold it.
    wh_bpu_entry_t cand_form;

    always_comb begin
      cand_form = cand_entry[c];
      if (p2.ras.top_lost && is_ret(cand_entry[c].slot[1].kind)) begin
        cand_form.slot[1].valid = 1'b0;
      end
    end

    wh_bpu_block_form u_form (
        .start(p2.start),
        .limits(p2.limits),
        .hit(1'b1),
        .entry(cand_form),
        .far_upper(cand_upper[c]),
        .hi_fault(p2.block.hi_fault),
        .xlate(xlate),
        .tgt_valid(p2.ras.top_valid && is_ret(cand_entry[c].slot[1].kind)),
        .tgt(p2.ras.top_addr),
        .block(cand_block[c]),
        .next_pc(cand_next_pc[c]),
        .next_hi_fault(cand_next_hi_fault[c]),
        .tgt_taken(cand_tgt_taken[c]),
        .page_end(cand_page_end[c]),
        .hupd(cand_hupd[c]),
        .conds(cand_conds[c])
    );

    // A not-taken conditional in slot 0 that only the main BTB holds changes
    // no field that fetch reads, so it does not drop the P1 write. The
    // history keeps the P1 block's bits, as for such a branch in slot 1.
    wh_block_t cand_moved;

    always_comb begin
      cand_moved = cand_block[c];
      cand_moved.br_valid = p2.block.br_valid;
      cand_moved.br_off = p2.block.br_off;
    end

    assign cand_differs[c] = cand_moved != p2.block;
    assign cand_br_only[c] = !cand_differs[c] && (cand_block[c] != p2.block);
  end

  wh_bpu_entry_t p2_entry;
  logic [TGT_UP_W-1:0] p2_far_upper;
  wh_block_t p2_btb_block;
  logic [VA_W-1:0] p2_btb_next_pc;
  wh_bpu_hupd_t p2_btb_hupd;
  wh_bpu_conds_t p2_btb_conds;

  // One-hot selects
  always_comb begin
    logic [ENTRY_W-1:0] entry_bits;
    logic [TGT_UP_W-1:0] upper_bits;
    logic [BLOCK_W-1:0] block_bits;
    logic [VA_W-1:0] next_bits;
    logic [HUPD_W-1:0] hupd_bits;
    logic [CONDS_W-1:0] conds_bits;
    entry_bits = '0;
    upper_bits = '0;
    block_bits = '0;
    next_bits = '0;
    hupd_bits = '0;
    conds_bits = '0;
    for (int c = 0; c < BTB_CANDS; c++) begin
      entry_bits |= cand_entry[c] & {ENTRY_W{btb_cand_sel[c]}};
      upper_bits |= cand_upper[c] & {TGT_UP_W{btb_cand_sel[c]}};
      block_bits |= cand_block[c] & {BLOCK_W{btb_cand_sel[c]}};
      next_bits |= cand_next_pc[c] & {VA_W{btb_cand_sel[c]}};
      hupd_bits |= cand_hupd[c] & {HUPD_W{btb_cand_sel[c]}};
      conds_bits |= cand_conds[c] & {CONDS_W{btb_cand_sel[c]}};
    end
    p2_entry = wh_bpu_entry_t'(entry_bits);
    p2_far_upper = upper_bits;
    p2_btb_block = wh_block_t'(block_bits);
    p2_btb_next_pc = next_bits;
    p2_btb_hupd = wh_bpu_hupd_t'(hupd_bits);
    p2_btb_conds = wh_bpu_conds_t'(conds_bits);
  end

  logic p2_ovr;
  wh_block_t p2_block;
  wh_bpu_conds_t p2_conds;

  logic p2_br_only;

  // Without the override the checkpoint keeps the conditionals of the block
  // as written, so that a replay rebuilds the history it built.
  assign p2_ovr = p2_valid && ((btb_cand_sel & cand_differs) != '0);
  assign p2_br_only = (btb_cand_sel & cand_br_only) != '0;
  assign p2_block = btb_hit ? p2_btb_block : p2.block;
  assign p2_conds = (btb_hit && !p2_br_only) ? p2_btb_conds : p2.conds;

  // ---------------------------------------------------------------------------
  // P3 BLOCKS AHEAD
  // ---------------------------------------------------------------------------
  // The block that P3 may form is formed here for each pair of directions,
  // with the carried top as a return's target, and compared with the block
  // that goes on to P3. P3 then only puts in an ITTAGE target and picks a
  // pair, so the late directions meet one choice of registers on the way to
  // the override. Slots that are not conditional, or not read from the
  // direction predictor, form the same block for either value of their bit.
  localparam int unsigned DIR_PAIRS = 4;

  logic tage_p2_read;
  wh_bpu_entry_t p2_sel_entry;
  logic p2_sel_hit;
  logic [TGT_UP_W-1:0] p2_sel_upper;
  pair_t p2_pair[DIR_PAIRS];

  assign p2_sel_entry = btb_hit ? p2_entry : p2.ubtb_entry;
  assign p2_sel_hit   = btb_hit || p2.ubtb_hit;
  assign p2_sel_upper = btb_hit ? p2_far_upper : p2.far_upper;

  for (genvar c = 0; c < DIR_PAIRS; c++) begin : g_p2_pair
    wh_bpu_entry_t pair_entry;
    wh_block_t pair_block;
    wh_block_t pair_rest;
    wh_block_t p2_rest;
    // The fault of the next start is worked out at P3 from page_end.
    /* verilator lint_off UNUSEDSIGNAL */
    logic pair_next_hi_fault;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      pair_entry = p2_sel_entry;
      for (int s = 0; s < 2; s++) begin
        if (tage_p2_read && (p2_sel_entry.slot[s].kind == CFI_BRANCH)) begin
          pair_entry.slot[s].dir = c[s];
        end
      end
      if (p2.ras.top_lost && is_ret(p2_sel_entry.slot[1].kind)) begin
        pair_entry.slot[1].valid = 1'b0;
      end
    end

    wh_bpu_block_form u_form (
        .start(p2.start),
        .limits(p2.limits),
        .hit(p2_sel_hit),
        .entry(pair_entry),
        .far_upper(p2_sel_upper),
        .hi_fault(p2.block.hi_fault),
        .xlate(xlate),
        .tgt_valid(p2.ras.top_valid && is_ret(p2_sel_entry.slot[1].kind)),
        .tgt(p2.ras.top_addr),
        .block(pair_block),
        .next_pc(p2_pair[c].next_pc),
        .next_hi_fault(pair_next_hi_fault),
        .tgt_taken(p2_pair[c].tgt_taken),
        .page_end(p2_pair[c].page_end),
        .hupd(p2_pair[c].hupd),
        .conds(p2_pair[c].conds)
    );

    always_comb begin
      pair_rest = pair_block;
      pair_rest.target = '0;
      p2_rest = p2_block;
      p2_rest.target = '0;
    end

    assign p2_pair[c].block = pair_block;
    assign p2_pair[c].differs = pair_rest != p2_rest;
    assign p2_pair[c].tgt_differs = pair_block.target != p2_block.target;
  end

  // ---------------------------------------------------------------------------
  // P3 STAGE
  // ---------------------------------------------------------------------------
  logic p3_valid;
  logic p3_quiet;  // kept through a restart for its metadata, never overrides
  p3_t p3;
  logic p3_kill;
  pair_t p3_pair[DIR_PAIRS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
      p3_quiet <= 1'b0;
    end else begin
      p3_valid <= p2_valid && !p2_kill;
      p3_quiet <= restart.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      p3.ptr <= p2.ptr;
      p3.block <= p2_block;
      p3.conds <= p2_conds;
      p3.gh_ptr <= p2.gh_ptr;
      p3.path <= p2.path;
      p3.folds <= p2.folds;
      p3.outs <= p2_outs;
      p3.ras <= p2.ras;
      p3.entry <= p2_sel_entry;
      p3.meta.tage <= '0;
      p3.meta.ittage <= '0;
      p3.meta.btb_read <= p2.btb_read;
      p3.meta.btb_hit <= btb_hit && btb_hit_known;
      p3.meta.btb_way <= btb_way;
      p3.meta.btb_alloc_way <= btb_alloc_way;
      p3.meta.btb_dup <= btb_dup;
      p3.meta.btb_dup_way <= btb_dup_way;
      p3.meta.btb_entry <= btb_entry;
      p3_pair <= p2_pair;
    end
  end

  // ---------------------------------------------------------------------------
  // DIRECTION AND INDIRECT PREDICTORS
  // ---------------------------------------------------------------------------
  logic tage_sweep_done;
  logic ittage_sweep_done;
  logic [EPOCH_W-1:0] epoch;
  logic [USE_ALT_W-1:0] use_alt;
  logic pred_wr_valid;
  wh_pred_wr_t pred_wr;
  logic [1:0] tage_p3_dir;
  wh_tage_meta_t tage_p3_meta;
  logic ittage_p3_hit;
  logic [VA_W-1:0] ittage_p3_target;
  wh_ittage_meta_t ittage_p3_meta;

  assign pred_ready = tage_sweep_done && ittage_sweep_done;

  // The enables come from the register block and take effect a cycle later.
  logic tage_en_q;
  logic ittage_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tage_en_q   <= 1'b0;
      ittage_en_q <= 1'b0;
    end else begin
      tage_en_q   <= tage_en;
      ittage_en_q <= ittage_en;
    end
  end

  wh_bpu_tage #(
      .CFG(CFG)
  ) u_tage (
      .clk(clk),
      .rst_n(rst_n),
      .read_req(pred_read),
      .read_tagged(!hist_replay),
      .read_start(p1_pc),
      .read_folds(idx_folds),
      .p2_advance(p2_valid),
      .epoch(epoch),
      .tage_en(tage_en_q),
      .use_alt(use_alt),
      .p2_read(tage_p2_read),
      .p3_dir(tage_p3_dir),
      .p3_meta(tage_p3_meta),
      .wr_valid(pred_wr_valid),
      .wr(pred_wr),
      .sweep_done(tage_sweep_done)
  );

  wh_bpu_ittage #(
      .CFG(CFG)
  ) u_ittage (
      .clk(clk),
      .rst_n(rst_n),
      .read_req(pred_read && !hist_replay),
      .read_start(p1_pc),
      .read_path(idx_path),
      .read_folds(idx_folds),
      .p2_advance(p2_valid),
      .epoch(epoch),
      .p3_hit(ittage_p3_hit),
      .p3_target(ittage_p3_target),
      .p3_meta(ittage_p3_meta),
      .wr_valid(pred_wr_valid),
      .wr(pred_wr),
      .sweep_done(ittage_sweep_done)
  );

  // ---------------------------------------------------------------------------
  // P3 SELECT
  // ---------------------------------------------------------------------------
  // The block of each pair takes the ITTAGE target in place of the entry's
  // when slot 1 is a taken indirect transfer that ITTAGE predicts.
  wh_block_t p3_block;
  wh_bpu_hupd_t p3_hupd;
  wh_bpu_conds_t p3_conds;
  logic p3_ovr;
  logic p3_take;
  logic [VA_W-1:0] p3_next_pc;
  logic p3_next_hi_fault;
  // Call prediction reads the transfer fields only.
  /* verilator lint_off UNUSEDSIGNAL */
  wh_block_t p3_final;
  /* verilator lint_on UNUSEDSIGNAL */

  wh_block_t p3_cand_block[DIR_PAIRS];
  logic [VA_W-1:0] p3_cand_next_pc[DIR_PAIRS];
  logic [DIR_PAIRS-1:0] p3_cand_next_hi_fault;
  wh_bpu_hupd_t p3_cand_hupd[DIR_PAIRS];
  wh_bpu_conds_t p3_cand_conds[DIR_PAIRS];
  logic [DIR_PAIRS-1:0] p3_cand_differs;
  logic [DIR_PAIRS-1:0] p3_cand_ovr;
  wh_ftq_ptr_t p3_cand_ovr_ptr[DIR_PAIRS];
  logic [1:0] p3_pair_sel;
  logic p3_itt;
  logic p3_itt_differs;
  logic p3_last_page;

  assign p3_itt = is_ind(p3.entry.slot[1].kind) && ittage_en_q && ittage_p3_hit;
  assign p3_itt_differs = ittage_p3_target != p3.block.target;
  assign p3_last_page = last_page_of(p3.block.start, xlate);

  for (genvar c = 0; c < DIR_PAIRS; c++) begin : g_p3_pair
    logic itt_target;

    assign itt_target = p3_itt && p3_pair[c].tgt_taken;

    always_comb begin
      p3_cand_block[c]   = p3_pair[c].block;
      p3_cand_next_pc[c] = p3_pair[c].next_pc;
      if (itt_target) begin
        p3_cand_block[c].target = ittage_p3_target;
        p3_cand_next_pc[c] = ittage_p3_target;
      end
    end

    assign p3_cand_next_hi_fault[c] = p3_pair[c].page_end && p3_last_page;
    assign p3_cand_hupd[c] = p3_pair[c].hupd;
    assign p3_cand_conds[c] = p3_pair[c].conds;
    assign p3_cand_differs[c] = p3_pair[c].differs ||
        (itt_target ? p3_itt_differs : p3_pair[c].tgt_differs);

    // Each pair's override and pointer are ready before the directions.
    assign p3_cand_ovr[c] = p3_valid && !p3_quiet && p3_cand_differs[c];
    assign p3_cand_ovr_ptr[c] = p3_cand_ovr[c] ? p3.ptr : p2.ptr;
  end

  assign p3_pair_sel = tage_p3_dir;

  assign p3_block = p3_cand_block[p3_pair_sel];
  assign p3_next_pc = p3_cand_next_pc[p3_pair_sel];
  assign p3_next_hi_fault = p3_cand_next_hi_fault[p3_pair_sel];
  assign p3_hupd = p3_cand_hupd[p3_pair_sel];
  assign p3_conds = p3_cand_conds[p3_pair_sel];

  assign p3_ovr = p3_cand_ovr[p3_pair_sel];
  assign p3_take = p3_ovr && !restart.valid;
  assign p3_final = p3_take ? p3_block : p3.block;

  // ---------------------------------------------------------------------------
  // OVERRIDE
  // ---------------------------------------------------------------------------
  // A restart outranks every override. An override at P3 names an older
  // block than one at P2 and drops it. The FTQ's override leaves without the
  // restart's valid, which arrives late in the cycle: every reader gives the
  // restart precedence, and a restart drops the overridden block. This
  // unit's own state and the return stack take the override only without a
  // restart.
  logic [GH_PTR_W-1:0] ovr_gh_ptr;
  logic [PATH_W-1:0] ovr_path;
  wh_bpu_hupd_t ovr_hupd;

  assign ovr_fire = (p3_ovr || p2_ovr) && !restart.valid;

  wh_bpu_folds_t ovr_folds;
  wh_bpu_outs_t  ovr_outs;

  assign ftq_ovr_ptr = p3_cand_ovr_ptr[p3_pair_sel];

  always_comb begin
    if (p3_ovr) begin
      ftq_ovr_block = p3_block;
      ovr_next_pc = p3_next_pc;
      ovr_next_hi_fault = p3_next_hi_fault;
      ovr_gh_ptr = p3.gh_ptr;
      ovr_path = p3.path;
      ovr_folds = p3.folds;
      ovr_outs = p3.outs;
      ovr_hupd = p3_hupd;
      ras_ovr_ckpt = p3.ras;
    end else begin
      ftq_ovr_block = p2_btb_block;
      ovr_next_pc = p2_btb_next_pc;
      ovr_next_hi_fault = (btb_cand_sel & cand_next_hi_fault) != '0;
      ovr_gh_ptr = p2.gh_ptr;
      ovr_path = p2.path;
      ovr_folds = p2.folds;
      ovr_outs = p2_outs;
      ovr_hupd = p2_btb_hupd;
      ras_ovr_ckpt = p2.ras;
    end
  end

  assign ftq_ovr_valid = p3_ovr || p2_ovr;
  assign ras_ovr_valid = ovr_fire;
  assign ras_ovr_act   = ras_act_of(ftq_ovr_block);

  logic restart_drops_block;

  assign restart_drops_block = restart.commit_time && (restart.off == '0);
  assign p2_kill = (restart.valid && !survives(
      p2.ptr, restart.ptr, restart_drops_block
  )) || (p3_ovr && !restart.valid);
  assign p3_kill = restart.valid && !survives(p3.ptr, restart.ptr, restart_drops_block);

  // ---------------------------------------------------------------------------
  // CALL PREDICTION
  // ---------------------------------------------------------------------------
  // The call is presented from a register in the cycle after P3, because a
  // restart that arrives late in the P3 cycle steers the choice of block. A
  // restart in the register's cycle reaches the prefetcher as its own flush.
  //
  // The return stack reads the caller frame of every block as it leaves P2
  // and answers in its P3 cycle, so the frame's addresses join the report
  // in the same register.
  assign ras_caller_rd_valid = p2_valid;
  assign ras_caller_rd_frame = ras_top_frame(CFG, p2.ras.state);

  logic p3_call;
  logic [VA_W-1:0] p3_kept_site;
  logic [VA_W-1:0] p3_kept_ret;
  logic [VA_W-1:0] p3_new_site;
  logic [VA_W-1:0] p3_new_ret;

  assign p3_call = p3_valid && !p3_kill && p3_final.taken &&
      ((p3_final.cfi_kind == CFI_CALL) || (p3_final.cfi_kind == CFI_ICALL));
  assign p3_kept_site = p3.block.start + VA_W'(p3.block.cfi_off);
  assign p3_kept_ret = p3.block.start + VA_W'(p3.block.len);
  assign p3_new_site = p3_block.start + VA_W'(p3_block.cfi_off);
  assign p3_new_ret = p3_block.start + VA_W'(p3_block.len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      call_pred_valid <= 1'b0;
    end else begin
      call_pred_valid <= p3_call;
    end
  end

  // The report is loaded from every P3 block, so that the restart's pointer
  // compare, which kills a call and needs hold padding, reaches the valid
  // bit alone and not the enables of the whole report.
  always_ff @(posedge clk) begin
    if (p3_valid) begin
      call_pred.ptr <= p3.ptr;
      call_pred.site <= p3_take ? p3_new_site : p3_kept_site;
      call_pred.callee <= p3_final.target;
      call_pred.ret_addr <= p3_take ? p3_new_ret : p3_kept_ret;
      call_pred.caller <= ras_top_frame(CFG, p3.ras.state);
      call_pred.caller_found <= ras_caller_rsp.found;
      call_pred.caller_ret <= ras_caller_rsp.ret_addr;
      call_pred.caller_target <= ras_caller_rsp.target;
      call_pred.caller_below <= ras_caller_rsp.below;
    end
  end

  // ---------------------------------------------------------------------------
  // METADATA WRITE
  // ---------------------------------------------------------------------------
  wh_bpu_ckpt_t p4_ckpt;
  wh_bpu_meta_t p4_meta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_meta_valid <= 1'b0;
    end else begin
      ftq_meta_valid <= p3_valid && !p3_kill;
    end
  end

  always_ff @(posedge clk) begin
    if (p3_valid) begin
      ftq_meta_ptr <= p3.ptr;
      p4_meta <= p3.meta;
      p4_meta.tage <= tage_p3_meta;
      p4_meta.ittage <= ittage_p3_meta;
      p4_ckpt.ras <= p3.ras;
      p4_ckpt.folds <= p3.folds;
      p4_ckpt.outs <= p3.outs;
      p4_ckpt.gh_ptr <= p3.gh_ptr;
      p4_ckpt.path <= p3.path;
      p4_ckpt.conds <= p3_take ? p3_conds : p3.conds;
    end
  end

  assign ftq_meta = BPU_META_W'(p4_meta);
  assign ftq_ckpt = BPU_CKPT_W'(p4_ckpt);

  // ---------------------------------------------------------------------------
  // HISTORY
  // ---------------------------------------------------------------------------
  wh_bpu_ckpt_t ckpt_rd;

  assign ckpt_rd = wh_bpu_ckpt_t'(ckpt_rd_data[$bits(wh_bpu_ckpt_t)-1:0]);
  assign ras_ckpt_rd_valid = ckpt_rd_valid;
  assign ras_ckpt_rd = ckpt_rd.ras;

  wh_bpu_hist #(
      .CFG(CFG)
  ) u_hist (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart),
      .ckpt_rd_valid(ckpt_rd_valid),
      .ckpt_rd(ckpt_rd),
      .cur_gh_ptr(hist_gh_ptr),
      .cur_path(hist_path),
      .cur_folds(hist_folds),
      .p2_gh_ptr(p2.gh_ptr),
      .p2_outs(p2_outs),
      .replay(hist_replay),
      .idx_path(idx_path),
      .idx_folds(idx_folds),
      .p1_fire(p1_fire),
      .p1_hupd(p1_hupd),
      .ovr_valid(ovr_fire),
      .ovr_gh_ptr(ovr_gh_ptr),
      .ovr_path(ovr_path),
      .ovr_folds(ovr_folds),
      .ovr_outs(ovr_outs),
      .ovr_hupd(ovr_hupd)
  );

  // ---------------------------------------------------------------------------
  // RETURNS LEARNED AT A RESTART
  // ---------------------------------------------------------------------------
  // A return that redirected is written into the uBTB from its restart, with
  // the block start from the checkpoint read, ahead of commit training. A
  // function first run after an unwind is otherwise called again before its
  // first return trains, and each of those returns is missed too. The write
  // takes the training port in a cycle without a record, and training takes
  // no record while one waits.
  logic learn_wait_q;
  logic [VA_W-1:1] learn_start_q;
  logic [PARCEL_W-1:0] learn_off_q;
  wh_cfi_e learn_kind_q;
  logic learn_rvc_q;
  logic [VA_W-1:1] learn_target_q;
  logic train_rec_q;  // a training record is in its register
  logic learn_capture;
  logic learn_take;
  logic learn_known;
  logic learn_near;
  wh_bpu_tcode_e learn_code;
  logic [TGT_UP_W-1:0] learn_upper;
  logic [TGT_UP_W-1:0] learn_start_upper;
  logic [PAGE_OFF_W-1:0] learn_room;
  logic [PARCEL_W-1:0] learn_fall_default;
  wh_bpu_entry_t learn_entry;

  assign learn_capture = restart.valid && !restart.commit_time && restart.taken &&
      is_ret(restart.cfi);
  assign learn_take = learn_q && !train_rec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_wait_q <= 1'b0;
      learn_q <= 1'b0;
      train_rec_q <= 1'b0;
    end else begin
      learn_wait_q <= learn_capture;
      if (learn_capture) begin
        learn_q <= 1'b0;
      end else if (learn_wait_q && ckpt_rd_valid) begin
        learn_q <= 1'b1;
      end else if (learn_take) begin
        learn_q <= 1'b0;
      end
      train_rec_q <= train_valid && train_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (learn_capture) begin
      learn_off_q <= PARCEL_W'(restart.off >> 1);
      learn_kind_q <= restart.cfi;
      learn_rvc_q <= restart.len == 4'd2;
      learn_target_q <= restart.pc[VA_W-1:1];
    end
    if (learn_wait_q) begin
      learn_start_q <= ckpt_rd.ras.start[VA_W-1:1];
    end
  end

  assign learn_upper = learn_target_q[VA_W-1:TGT_UP_LSB];
  assign learn_start_upper = learn_start_q[VA_W-1:TGT_UP_LSB];
  assign learn_room = PAGE_OFF_W'(PAGE_PARCELS) - PAGE_OFF_W'(learn_start_q[PAGE_OFF_W-1:1]);
  assign learn_fall_default = (learn_room < PAGE_OFF_W'(CFG.fetch_bytes / 2)) ?
      PARCEL_W'(learn_room) : PARCEL_W'(CFG.fetch_bytes / 2);

  // Far targets need a region row, which only training allocates.
  always_comb begin
    learn_near = 1'b1;
    learn_code = TC_SAME;
    if (learn_upper == learn_start_upper + TGT_UP_W'(1)) begin
      learn_code = TC_PLUS;
    end else if (learn_upper == learn_start_upper - TGT_UP_W'(1)) begin
      learn_code = TC_MINUS;
    end else if (learn_upper != learn_start_upper) begin
      learn_near = 1'b0;
    end
  end

  // An entry that already holds the return, as after a stack misprediction,
  // is left alone.
  assign learn_known = ubtb_train_hit && ubtb_train_entry.slot[1].valid &&
      (ubtb_train_entry.slot[1].off == learn_off_q) && is_ret(ubtb_train_entry.slot[1].kind);

  always_comb begin
    learn_entry = ubtb_train_hit ? ubtb_train_entry : '0;
    learn_entry.slot[1] = '0;
    learn_entry.slot[1].valid = 1'b1;
    learn_entry.slot[1].off = learn_off_q;
    learn_entry.slot[1].kind = learn_kind_q;
    learn_entry.slot[1].rvc = learn_rvc_q;
    learn_entry.slot[1].code = learn_code;
    learn_entry.slot[1].lo = learn_target_q[TGT_LO_W:1];
    if (learn_entry.slot[0].valid && (learn_entry.slot[0].off >= learn_off_q)) begin
      learn_entry.slot[0] = '0;
    end
    if ((learn_entry.fall == '0) || (learn_entry.fall > learn_fall_default) ||
        (learn_entry.fall <= learn_off_q)) begin
      learn_entry.fall = learn_fall_default;
    end
  end

  assign ubtb_search_tag = learn_take ? learn_start_q : train_tag;
  assign ubtb_wr_valid = ubtb_write || (learn_take && learn_near && !learn_known);
  assign ubtb_wr_idx = learn_take ? ubtb_train_idx : ubtb_write_idx;
  assign ubtb_wr_entry = learn_take ? learn_entry : ubtb_write_entry;

  // ---------------------------------------------------------------------------
  // TRAINING
  // ---------------------------------------------------------------------------
  logic [TGT_UP_W-1:0] region_upper;
  logic [REGION_W-1:0] region_idx;
  logic region_alloc;
  logic rec_usable;
  wh_tage_meta_t train_tage_meta;
  wh_ittage_meta_t train_ittage_meta;
  logic [1:0] train_cond_valid;
  logic [1:0] train_cond_taken;
  logic train_ind_valid;
  logic [VA_W-1:0] train_ind_target;
  logic [1:0] train_dir_valid;
  logic [1:0] train_dir;

  wh_bpu_region u_region (
      .clk(clk),
      .rst_n(rst_n),
      .p1_idx(ubtb_entry.slot[1].region),
      .p1_upper(p1_far_upper),
      .rows(region_rows),
      .search_upper(region_upper),
      .search_idx(region_idx),
      .alloc_valid(region_alloc)
  );

  wh_bpu_train #(
      .CFG(CFG),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_train (
      .clk(clk),
      .rst_n(rst_n),
      .hold(learn_q),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .ubtb_tag(train_tag),
      .ubtb_hit(ubtb_train_hit),
      .ubtb_idx(ubtb_train_idx),
      .ubtb_entry(ubtb_train_entry),
      .ubtb_write(ubtb_write),
      .ubtb_write_idx(ubtb_write_idx),
      .ubtb_write_entry(ubtb_write_entry),
      .region_upper(region_upper),
      .region_idx(region_idx),
      .region_alloc(region_alloc),
      .queue_count(btb_queue_count),
      .btb_push(btb_push),
      .btb_push_start(btb_push_start),
      .btb_push_way(btb_push_way),
      .btb_push_alloc(btb_push_alloc),
      .btb_push_clear(btb_push_clear),
      .btb_push_clear_way(btb_push_clear_way),
      .btb_push_entry(btb_push_entry),
      .rec_usable(rec_usable),
      .tage_meta(train_tage_meta),
      .ittage_meta(train_ittage_meta),
      .cond_valid(train_cond_valid),
      .cond_taken(train_cond_taken),
      .ind_valid(train_ind_valid),
      .ind_target(train_ind_target),
      .dir_valid(train_dir_valid),
      .dir(train_dir)
  );

  wh_bpu_pred_train #(
      .CFG(CFG),
      .PQ_DEPTH(PQ_DEPTH)
  ) u_pred_train (
      .clk(clk),
      .rst_n(rst_n),
      .ready(pred_ready),
      .tage_en(tage_en_q),
      .ittage_en(ittage_en_q),
      .rec_valid(rec_usable),
      .tage_meta(train_tage_meta),
      .ittage_meta(train_ittage_meta),
      .cond_valid(train_cond_valid),
      .cond_taken(train_cond_taken),
      .ind_valid(train_ind_valid),
      .ind_target(train_ind_target),
      .dir_valid(train_dir_valid),
      .dir(train_dir),
      .epoch(epoch),
      .use_alt(use_alt),
      .read_req(pred_read),
      .wr_valid(pred_wr_valid),
      .wr(pred_wr),
      .queue_full(pred_queue_full)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_learn_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) learn_take |-> !ubtb_write);

  initial begin
    assert ($bits(wh_bpu_meta_t) <= BPU_META_W);
    assert ($bits(wh_bpu_ckpt_t) <= BPU_CKPT_W);
  end

  // The check reads only the size fields of the block.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic block_ok(input wh_block_t b);
    logic [PAGE_OFF_W:0] block_end;
    block_end = {1'b0, b.start[PAGE_OFF_W-1:0]} + (PAGE_OFF_W + 1)'(b.len);
    return !b.start[0] && !b.len[0] && (b.len >= BLOCK_OFF_W'(2)) &&
        (32'(b.len) <= CFG.fetch_bytes + 2) && (block_end <= (PAGE_OFF_W + 1)'(4096)) &&
        (!b.taken || (b.cfi_off < b.len && 32'(b.cfi_off) <= CFG.fetch_bytes - 2)) &&
        (!b.taken || (32'(b.len) <= CFG.fetch_bytes) || (32'(b.cfi_off) == CFG.fetch_bytes - 2)) &&
        (b.taken || (32'(b.len) <= CFG.fetch_bytes)) &&
        (!b.br_valid || (b.br_off < b.len && (!b.taken || b.br_off < b.cfi_off)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_wr_block :
  assert property (@(posedge clk) disable iff (!rst_n) ftq_wr_valid |-> block_ok(ftq_wr_block));
  a_ovr_block :
  assert property (@(posedge clk) disable iff (!rst_n) ftq_ovr_valid |-> block_ok(ftq_ovr_block));
  a_ovr_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_ovr_valid |-> ftq_ovr_block.start == (p3_ovr ? p3.block.start : p2.start));
  a_p3_ovr_differs :
  assert property (@(posedge clk) disable iff (!rst_n)
    p3_valid && !p3_quiet |-> p3_ovr == (p3_block != p3.block));
  a_no_fire_on_override :
  assert property (@(posedge clk) disable iff (!rst_n) ftq_ovr_valid |-> !p1_fire);
  a_no_write_on_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart.valid |-> !ftq_wr_valid && !ras_ovr_valid);
  // The override that a restart meets names a block that the restart drops.
  a_restart_drops_override :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart.valid && ftq_ovr_valid |-> !survives(
      ftq_ovr_ptr, restart.ptr, restart_drops_block
  ));
  a_restart_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush.valid && (flush.src == FL_BACKEND || flush.src == FL_PREDECODE) |-> restart.valid);
  a_restart_src :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart.valid |-> restart.src == FL_BACKEND || restart.src == FL_PREDECODE);
  a_override_one_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_ovr_valid && !p3_ovr |-> p2.btb_read && $past(
      p1_fire
  ));
  a_ras_wait :
  assert property (@(posedge clk) disable iff (!rst_n) ras_full_stall |-> !p1_fire);
  a_ras_ovr_every_override :
  assert property (@(posedge clk) disable iff (!rst_n)
    ras_ovr_valid == (ftq_ovr_valid && !restart.valid));
  a_p1_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    p1_active |-> p1_shaped == p1_own_block &&
    p1_top_taken == (p1_tgt_taken && is_ret(ubtb_entry.slot[1].kind)));
  a_call_on_p3 :
  assert property (@(posedge clk) disable iff (!rst_n) p3_call |-> p3_valid && !p3_kill);
  a_wr_stable_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_wr_valid && !ftq_wr_ready && !ovr_fire |=> restart.valid || ovr_fire ||
    ftq_wr_block.start == $past(
      ftq_wr_block.start
  ));
  // A return whose stack top lost its slot predicts nothing, so no block
  // leaves P3 taken on it.
  a_lost_top_return_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    p3_valid && !p3_quiet && !restart.valid && p3.ras.top_lost |->
        !(p3_final.taken && is_ret(p3_final.cfi_kind)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
