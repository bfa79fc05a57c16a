// Micro-op cache U2: data parity, cut at the block's end and check against the prediction.
module wh_uop_cache_check
  import wh_pkg::*;
  import wh_uop_cache_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    localparam int unsigned WAYS = CFG.uc_ways,
    localparam int unsigned SLOTS = CFG.uc_line_uops,
    localparam int unsigned SET_W = $clog2(CFG.uc_sets),
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned DATA_W = $bits(uc_head_t) + SLOTS * $bits(uc_slot_t),
    localparam int unsigned CNT_W = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,
    input wh_flush_t flush,
    input logic parity_en,
    input logic ovr_valid,
    input wh_ftq_ptr_t ovr_ptr,

    // U1 result
    input logic u1_valid,
    input logic u1_kill,
    input wh_ftq_ptr_t u1_ptr,
    input wh_block_t u1_block,
    input logic [BLOCK_OFF_W-1:0] u1_off,
    input logic [VA_W-1:0] u1_va,
    input logic [PA_W-1:0] u1_pa,
    input logic u1_hit,
    input logic u1_tperr,
    input logic [WAY_W-1:0] u1_way,
    input logic u1_probe,
    input logic u1_resync,
    input logic u1_uc,

    // Data array
    input  logic [DATA_W-1:0] data_rd,
    output logic [ SET_W-1:0] chk_set,
    input  logic [  WAYS-1:0] chk_valid,
    output logic              touch_valid,
    output logic [ WAY_W-1:0] touch_way,

    // Data parity clear
    output logic dperr_clr_valid,
    output logic [SET_W-1:0] dperr_clr_set,
    output logic [WAYS-1:0] dperr_clr_ways,

    // Next-position training
    output logic next_wr,
    output logic [NEXT_IDX_W-1:0] next_wr_idx,
    output logic [NEXT_TAG_W-1:0] next_wr_tag,
    output uc_off_t next_wr_adv,

    // U2 result
    output uc_u2_t u2,

    output wh_err_t err
);

  // ---------------------------------------------------------------------------
  // U2 REGISTERS
  // ---------------------------------------------------------------------------
  logic u2_valid_q;
  wh_ftq_ptr_t u2_ptr_q;
  /* verilator lint_off UNUSEDSIGNAL */  // start and fall-through slot are not needed past U1
  wh_block_t u2_block_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BLOCK_OFF_W-1:0] u2_off_q;
  logic [VA_W-1:0] u2_va_q;
  logic [PA_W-1:0] u2_pa_q;
  logic u2_hit_q;
  logic u2_tperr_q;
  logic [WAY_W-1:0] u2_way_q;
  logic u2_probe_q;
  logic u2_resync_q;
  logic u2_uc_q;

  logic u2_kill;
  logic u2_hit;
  logic [CNT_W-1:0] u2_nkeep;
  logic [SLOTS-1:0] u2_pred;
  logic [SLOTS-1:0] u2_redirect;  // first early-redirect transfer, one-hot
  uc_uop_t [SLOTS-1:0] u2_uop;
  uc_off_t [SLOTS-1:0] u2_start;
  logic [SLOTS-1:0][VA_W-1:0] u2_pc;
  logic [SLOTS-1:0][VA_W-1:0] u2_target_of;
  logic [SLOTS-1:0][VA_W-1:0] u2_npc;
  logic [SLOTS-1:0][VA_W-1:0] u2_cfi_pc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u2_valid_q <= 1'b0;
    end else begin
      u2_valid_q <= u1_valid && !u1_kill;
    end
  end

  always_ff @(posedge clk) begin
    if (u1_valid) begin
      u2_ptr_q <= u1_ptr;
      u2_block_q <= u1_block;
      u2_off_q <= u1_off;
      u2_va_q <= u1_va;
      u2_pa_q <= u1_pa;
      u2_hit_q <= u1_hit;
      u2_tperr_q <= u1_tperr;
      u2_way_q <= u1_way;
      u2_probe_q <= u1_probe;
      u2_resync_q <= u1_resync;
      u2_uc_q <= u1_uc;
    end
  end

  // ---------------------------------------------------------------------------
  // CUT, PARITY AND PREDICTION CHECK
  // ---------------------------------------------------------------------------
  uc_head_t head;
  uc_slot_t [SLOTS-1:0] slot;
  logic dperr;
  logic cnt_ok;
  logic [SLOTS-1:0] kept;
  logic [SLOTS-1:0] on_slot;
  logic straddle;
  logic bad_jump;
  logic redirect_any;
  logic pred_ok;
  logic line_ok;
  logic last_pred;  // the last kept micro-op is the predicted transfer
  uc_off_t last_end;

  logic [VA_W-1:0] exp_delta;
  logic [VA_W-1:0] cfi_addr;

  assign {head, slot} = data_rd;

  // Predicted target relative to the predicted transfer, from the U2 copy of
  // the block so that neither the override nor the data read lies before it
  assign cfi_addr = uc_add(u2_block_q.start, VA_W'(u2_block_q.cfi_off), 1'b0);
  assign exp_delta = uc_add(u2_block_q.target, ~cfi_addr, 1'b1);
  assign u2_kill = uc_killed(flush, u2_ptr_q);
  assign chk_set = u2_va_q[LINE_OFF_W+:SET_W];
  assign touch_valid = u2_valid_q && u2_hit_q;
  assign touch_way = u2_way_q;

  /* verilator lint_off UNUSEDSIGNAL */  // U2 uses the slot's position and transfer fields
  always_comb begin
    logic any_perr;
    any_perr = ^head;
    u2_nkeep = '0;
    last_end = '0;
    straddle = 1'b0;
    last_pred = 1'b0;
    bad_jump = 1'b0;
    redirect_any = 1'b0;
    cnt_ok = head.cnt != '0 && head.cnt <= SLOT_CNT_W'(SLOTS);
    for (int i = 0; i < SLOTS; i++) begin
      uc_uop_t u;
      uc_off_t cpos;
      logic hidden_jump;
      logic wrong_target;
      logic straddles;
      u = slot[i].uop;
      u2_uop[i] = u;
      any_perr = any_perr || ^slot[i];
      u2_start[i] = {1'b0, u2_off_q} + uc_off_t'(u.rel);
      u2_pc[i] = uc_add(u2_va_q, VA_W'(u.rel), 1'b0);
      u2_npc[i] = uc_add(u2_va_q, VA_W'({1'b0, u.rel} + 7'(u.len)), 1'b0);
      u2_cfi_pc[i] =
          uc_add(u2_va_q, VA_W'({1'b0, u.rel} + 7'(cfi_pos(u.fused, u.rvc, u.cfi))), 1'b0);
      u2_target_of[i] = u.tgt_rel ?
          uc_add3(u2_va_q, VA_W'({1'b0, u.rel} + 7'(cfi_pos(u.fused, u.rvc, u.cfi))), u.delta) : '0;
      cpos = u2_start[i] + uc_off_t'(cfi_pos(u.fused, u.rvc, u.cfi));
      kept[i] = SLOT_CNT_W'(i) < head.cnt && u2_start[i] < {1'b0, u2_block_q.len};
      on_slot[i] = kept[i] && u2_block_q.taken && cpos == {1'b0, u2_block_q.cfi_off};
      u2_pred[i] = on_slot[i] && kind_ok(u, u2_block_q.cfi_kind) &&
          (!is_direct(u.cfi) || (u.tgt_rel && u.delta == exp_delta));

      // Early redirect as predecode makes it: a direct jump or call ahead of
      // the predicted end, or the predicted direct transfer with another
      // target or end. A slot of the wrong kind stays a miss.
      hidden_jump = (u.cfi == CFI_JUMP || u.cfi == CFI_CALL) && !on_slot[i] &&
          (!u2_block_q.taken || cpos < {1'b0, u2_block_q.cfi_off});
      wrong_target = on_slot[i] && kind_ok(u, u2_block_q.cfi_kind) && is_direct(u.cfi) &&
          (u.delta != exp_delta || u2_start[i] + uc_off_t'(u.len) != {1'b0, u2_block_q.len});
      // A fused pair whose first instruction reaches the block end has its
      // second one in the next block, and the pair must not form.
      straddles = u.fused && u2_start[i] + (u.rvc ? uc_off_t'(2) : uc_off_t'(4)) >=
          {1'b0, u2_block_q.len};
      u2_redirect[i] = kept[i] && !redirect_any && u.tgt_rel && (hidden_jump || wrong_target) &&
          !straddles;

      if (kept[i] && !redirect_any) begin
        u2_nkeep  = CNT_W'(i + 1);
        last_pred = u2_pred[i];
        last_end  = u2_start[i] + uc_off_t'(u.len);
        if (straddles) begin
          straddle = 1'b1;
        end
        if ((u.cfi == CFI_JUMP || u.cfi == CFI_CALL) && !on_slot[i]) begin
          bad_jump = 1'b1;
        end
      end
      redirect_any = redirect_any || u2_redirect[i];
    end
    dperr = parity_en && any_perr;

    // A predicted-taken slot inside the part of the block this line covers
    // must sit on a transfer of its kind and, if direct, of its target. A
    // direct jump or call past the slot was not predicted, and the backend
    // would not catch it. The taken transfer must also be the last micro-op
    // kept, or the block's end disagrees with the transfer's length.
    pred_ok = !u2_block_q.taken || (last_pred && last_end == {1'b0, u2_block_q.len}) ||
        ({1'b0, u2_block_q.cfi_off} >= last_end && (on_slot == '0));
    // The line is cut after a redirecting transfer, and nothing ahead of it
    // can break a rule: the predicted slot and the block's end lie at or
    // past it.
    line_ok = u2_hit_q && !dperr && cnt_ok && chk_valid[u2_way_q];
    u2_hit = line_ok && u2_nkeep != '0 && (redirect_any || (!straddle && pred_ok && !bad_jump));
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    u2.valid = u2_valid_q;
    u2.kill = u2_kill;
    u2.ovr = ovr_valid && ovr_ptr == u2_ptr_q;
    u2.ptr = u2_ptr_q;
    u2.off = u2_off_q;
    u2.len = u2_block_q.len;
    u2.taken = u2_block_q.taken;
    u2.cfi_off = u2_block_q.cfi_off;
    u2.cfi_kind = u2_block_q.cfi_kind;
    u2.target = u2_block_q.target;
    u2.hit = u2_hit;
    u2.line_ok = line_ok;
    u2.cnt = head.cnt;
    u2.probe = u2_probe_q;
    u2.resync = u2_resync_q;
    u2.uc = u2_uc_q;
    u2.page_end = u2_va_q[PAGE_OFF_W-1:1] == '1;
    u2.nkeep = u2_nkeep;
    for (int i = 0; i < SLOTS; i++) begin
      u2.slot[i].uop = u2_uop[i];
      u2.slot[i].start = u2_start[i];
      u2.slot[i].pred = u2_pred[i];
      u2.slot[i].redirect = u2_redirect[i];
      u2.slot[i].pc = u2_pc[i];
      u2.slot[i].target = u2_target_of[i];
      u2.slot[i].npc = u2_npc[i];
      u2.slot[i].cfi_pc = u2_cfi_pc[i];
    end
  end

  // Next-position training from every hit, a cycle later to keep the table's
  // write enables off the data read. A hit cut at an end that an override
  // replaces in this cycle does not train.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_wr <= 1'b0;
    end else begin
      next_wr <= u2_valid_q && u2_hit && !u2.ovr;
    end
  end

  always_ff @(posedge clk) begin
    next_wr_idx <= u2_va_q[1+:NEXT_IDX_W];
    next_wr_tag <= u2_va_q[1+NEXT_IDX_W+:NEXT_TAG_W];
    next_wr_adv <= last_end - uc_off_t'(u2_off_q);
  end

  // A data parity error drops the line.
  assign dperr_clr_valid = u2_valid_q && u2_hit_q && dperr;
  assign dperr_clr_set   = u2_va_q[LINE_OFF_W+:SET_W];
  assign dperr_clr_ways  = WAYS'(1) << u2_way_q;

  // ---------------------------------------------------------------------------
  // ERRORS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      err.valid <= u2_valid_q && (u2_tperr_q || (u2_hit_q && dperr));
      err.kind  <= ERR_UC_PARITY;
      err.addr  <= u2_pa_q;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_err_kind :
  assert property (@(posedge clk) disable iff (!rst_n) err.valid |-> err.kind == ERR_UC_PARITY);
  a_hit_keeps :
  assert property (@(posedge clk) disable iff (!rst_n) u2_valid_q && u2_hit |->
    u2_nkeep != '0 && u2_nkeep <= CNT_W'(SLOTS));
  a_hit_after_tag_hit :
  assert property (@(posedge clk) disable iff (!rst_n) u2_hit |-> u2_hit_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
