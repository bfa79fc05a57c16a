// Micro-op cache U3: queue write of a hit line and its predecode summary.
module wh_uop_cache_deliver
  import wh_pkg::*;
  import wh_uop_cache_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter type uop_t = wh_uop_t,
    localparam int unsigned SLOTS = CFG.uc_line_uops,
    localparam int unsigned DELIVER_W = CFG.deliver_w,
    localparam int unsigned CNT_W = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,
    input wh_flush_t flush,
    input logic uc_en,
    input logic ovr_valid,
    input wh_ftq_ptr_t ovr_ptr,
    /* verilator lint_off UNUSEDSIGNAL */  // start and fall-through slot are not needed past U2
    input wh_block_t ovr_block,
    /* verilator lint_on UNUSEDSIGNAL */

    // U2 result
    input uc_u2_t u2,

    // Restart point and path switching
    input uc_mode_e mode,
    input wh_ftq_ptr_t exp_ptr,
    input uc_off_t exp_end,
    input logic exp_fresh,  // set by a flush, nothing written since
    input logic exp_len_ok,
    input logic [BLOCK_OFF_W-1:0] exp_len,
    input logic req_valid,
    input logic waits,  // an entry ahead of the restart point may wait

    // U3 state
    output logic u3_valid,
    output wh_ftq_ptr_t u3_ptr,
    output logic [BLOCK_OFF_W-1:0] u3_len,
    output logic u3_hit,
    output logic u3_probe,
    output logic u3_uc,
    output logic u3_page_end,
    output logic u3_started,
    output logic u3_cont,
    output logic u3_kill,
    output logic u3_offer,  // writes unless a flush drops the entry
    output logic u3_fire,
    output logic u3_finish,
    output logic u3_free,
    output logic u3_blocked,
    output logic u3_recheck,
    output logic u3_part,

    // Early redirect, raised with the write of the transfer
    output logic redirect_valid,
    output wh_pd_redirect_t redirect,

    // Micro-op queue
    input logic uq_ready,
    output logic [DELIVER_W-1:0] wr_valid,
    output uop_t wr_uop[DELIVER_W],

    // Predecode summary
    output logic pd_valid,
    output wh_ftq_ptr_t pd_ptr,
    output wh_pd_info_t pd
);

  // ---------------------------------------------------------------------------
  // U3 REGISTERS
  // ---------------------------------------------------------------------------
  logic u3_valid_q;
  wh_ftq_ptr_t u3_ptr_q;
  logic [BLOCK_OFF_W-1:0] u3_off_q;
  logic [BLOCK_OFF_W-1:0] u3_len_q;
  logic [VA_W-1:0] u3_target_q;
  logic u3_taken_q;
  logic [BLOCK_OFF_W-1:0] u3_cfi_off_q;
  wh_cfi_e u3_cfi_kind_q;
  logic u3_hit_q;
  logic u3_line_ok_q;
  logic [SLOT_CNT_W-1:0] u3_cnt_q;
  logic u3_recheck_q;  // cut and checked again here
  logic u3_part_q;  // written up to a micro-op that disagrees with the prediction
  logic u3_probe_q;
  logic u3_resync_q;
  logic u3_uc_q;
  logic u3_page_end_q;
  logic u3_started_q;
  logic [CNT_W-1:0] u3_nkeep_q;
  logic [CNT_W-1:0] u3_done_q;
  uc_uop_t u3_uop_q[SLOTS];
  uc_off_t u3_start_q[SLOTS];
  logic [VA_W-1:0] u3_pc_q[SLOTS];
  logic [VA_W-1:0] u3_target_of_q[SLOTS];
  logic [VA_W-1:0] u3_npc_q[SLOTS];
  logic [SLOTS-1:0] u3_pred_q;
  logic [SLOTS-1:0] u3_redirect_q;

  // Fields of the early redirect taken from its transfer
  typedef struct packed {
    logic [BLOCK_OFF_W-1:0] off;
    logic [3:0] len;
    logic [VA_W-1:0] inst_pc;
    logic [VA_W-1:0] target;
    wh_cfi_e cfi;
  } rd_fields_t;

  rd_fields_t u3_rd_q;
  rd_fields_t load_rd;
  rd_fields_t recheck_rd;

  logic u3_hold;
  logic u3_load;
  logic u2_recheck;
  logic re_hit;
  logic re_part;
  logic [CNT_W-1:0] re_nkeep;
  logic [SLOTS-1:0] re_pred;
  logic [SLOTS-1:0] re_redirect;
  logic [CNT_W-1:0] u3_left;
  logic [CNT_W-1:0] u3_count;

  logic u3_ovr;
  assign u3_ovr  = ovr_valid && ovr_ptr == u3_ptr_q;
  assign u3_kill = uc_killed(flush, u3_ptr_q) || u3_ovr;

  // The entry continues the restart point directly, follows the last written
  // block into the next one, or is the first lookup after a refetch, which
  // started at the restart point itself.
  always_comb begin
    uc_off_t next_off;
    next_off = exp_end - uc_off_t'(exp_len);
    u3_cont = (u3_ptr_q == exp_ptr && {1'b0, u3_off_q} == exp_end) ||
        (exp_len_ok && exp_end >= {1'b0, exp_len} &&
         u3_ptr_q == uc_ptr_inc(exp_ptr, CFG.ftq_entries) && {1'b0, u3_off_q} == next_off) ||
        (u3_resync_q && exp_fresh) || u3_started_q;
  end

  assign u3_left  = u3_nkeep_q - u3_done_q;
  assign u3_count = (u3_left > CNT_W'(DELIVER_W)) ? CNT_W'(DELIVER_W) : u3_left;

  // The early redirect leaves the flush out, because the flush depends on it.
  // Recovery drops the redirect whenever a flush of higher priority removes
  // the entry.
  logic u3_may_write;
  logic u3_write;

  always_comb begin
    u3_may_write = 1'b0;
    if (u3_valid_q && !u3_recheck_q && u3_hit_q && u3_cont && uc_en) begin
      if (mode == MODE_UC) begin
        u3_may_write = u3_uc_q;
      end else if (mode == MODE_PROBE) begin
        u3_may_write = u3_probe_q;
      end
    end
  end

  assign u3_write = u3_may_write && !u3_kill;
  assign u3_fire = u3_write && uq_ready;
  assign u3_offer = u3_may_write && !u3_ovr;

  // An entry of the micro-op path that waits for the I-cache path to catch up
  assign u3_hold = mode == MODE_UC && u3_uc_q && u3_hit_q && !u3_cont && waits && !u3_kill;
  assign u3_finish = u3_fire && u3_count == u3_left;
  assign u3_blocked = u3_valid_q && (!uq_ready || u3_hold || u3_recheck_q);
  assign u3_free = !u3_valid_q || u3_finish || (!u3_write && !u3_hold && !u3_recheck_q);

  // A probe that U2 loses to an override, or that misses only on the
  // prediction, would cost the redirect the I-cache path's latency. U3 takes
  // it with the block as it is now and spends one cycle on the cut and the
  // check. Other overridden entries are dropped and refetched, as the next
  // lookup offset came from the old end.
  assign u2_recheck = u2.probe && (u2.ovr || (u2.line_ok && !u2.hit));
  assign u3_load = u2.valid && !u2.kill && (!u2.ovr || u2_recheck) && u3_free;

  assign u3_valid = u3_valid_q;
  assign u3_ptr = u3_ptr_q;
  assign u3_len = u3_len_q;
  assign u3_hit = u3_hit_q;
  assign u3_probe = u3_probe_q;
  assign u3_uc = u3_uc_q;
  assign u3_page_end = u3_page_end_q;
  assign u3_started = u3_started_q;
  assign u3_recheck = u3_valid_q && u3_recheck_q;
  assign u3_part = u3_part_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u3_valid_q <= 1'b0;
      u3_started_q <= 1'b0;
      u3_done_q <= '0;
      u3_recheck_q <= 1'b0;
      u3_part_q <= 1'b0;
    end else begin
      if (u3_load) begin
        u3_part_q <= 1'b0;
        u3_valid_q <= 1'b1;
        u3_started_q <= 1'b0;
        u3_done_q <= '0;
        u3_recheck_q <= u2_recheck;
      end else if (u3_valid_q && (u3_kill || u3_finish || req_valid ||
                                  (!u3_write && !u3_hold && !u3_recheck_q))) begin
        u3_valid_q   <= 1'b0;
        u3_started_q <= 1'b0;
        u3_recheck_q <= 1'b0;
      end else if (u3_recheck_q) begin
        u3_recheck_q <= 1'b0;
        u3_part_q <= re_part;
      end else if (u3_fire) begin
        u3_started_q <= 1'b1;
        u3_done_q <= u3_done_q + u3_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u3_load) begin
      u3_ptr_q <= u2.ptr;
      u3_off_q <= u2.off;
      u3_len_q <= u2.ovr ? ovr_block.len : u2.len;
      u3_target_q <= u2.ovr ? ovr_block.target : u2.target;
      u3_taken_q <= u2.ovr ? ovr_block.taken : u2.taken;
      u3_cfi_off_q <= u2.ovr ? ovr_block.cfi_off : u2.cfi_off;
      u3_cfi_kind_q <= u2.ovr ? ovr_block.cfi_kind : u2.cfi_kind;
      u3_hit_q <= u2.hit;
      u3_line_ok_q <= u2.line_ok;
      u3_cnt_q <= u2.cnt;
      u3_probe_q <= u2.probe;
      u3_resync_q <= u2.resync;
      u3_uc_q <= u2.uc;
      u3_page_end_q <= u2.page_end;
      u3_nkeep_q <= u2.nkeep;
      for (int i = 0; i < SLOTS; i++) begin
        u3_pred_q[i] <= u2.slot[i].pred;
        u3_redirect_q[i] <= u2.slot[i].redirect && !u2.ovr;
        u3_uop_q[i] <= u2.slot[i].uop;
        u3_start_q[i] <= u2.slot[i].start;
        u3_pc_q[i] <= u2.slot[i].pc;
        u3_target_of_q[i] <= u2.slot[i].target;
        u3_npc_q[i] <= u2.slot[i].npc;
      end
      u3_rd_q <= load_rd;
    end else if (u3_recheck_q) begin
      u3_hit_q <= re_hit;
      u3_nkeep_q <= re_nkeep;
      u3_pred_q <= re_pred;
      u3_redirect_q <= re_redirect;
      u3_rd_q <= recheck_rd;
    end
  end

  // ---------------------------------------------------------------------------
  // CUT AND CHECK AGAIN
  // ---------------------------------------------------------------------------
  // The rules of U2, on the block as it is now. The slot targets are absolute
  // here, so a direct target is compared as it is. A transfer that redirects
  // early is written last. Any other micro-op that breaks a rule (a transfer
  // that does not match the prediction, a fused pair across the end) ends
  // the part that is written before it. The I-cache path takes the block
  // from there and its predecode corrects the prediction.

  /* verilator lint_off UNUSEDSIGNAL */  // the recheck uses the slot's position and transfer fields
  always_comb begin
    logic kept;
    logic on_slot;
    logic flaw;
    logic straddles;
    logic hidden_jump;
    logic wrong_target;
    logic stop;
    re_nkeep = '0;
    re_part = 1'b0;
    stop = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      uc_uop_t u;
      uc_off_t cpos;
      uc_off_t uop_end;
      u = u3_uop_q[i];
      cpos = u3_start_q[i] + uc_off_t'(cfi_pos(u.fused, u.rvc, u.cfi));
      uop_end = u3_start_q[i] + uc_off_t'(u.len);
      kept = SLOT_CNT_W'(i) < u3_cnt_q && u3_start_q[i] < {1'b0, u3_len_q};
      on_slot = kept && u3_taken_q && cpos == {1'b0, u3_cfi_off_q};
      re_pred[i] = on_slot && kind_ok(u, u3_cfi_kind_q) &&
          (!is_direct(u.cfi) || (u.tgt_rel && u3_target_of_q[i] == u3_target_q));
      hidden_jump = (u.cfi == CFI_JUMP || u.cfi == CFI_CALL) && !on_slot &&
          (!u3_taken_q || cpos < {1'b0, u3_cfi_off_q});
      wrong_target = on_slot && kind_ok(u, u3_cfi_kind_q) && is_direct(u.cfi) &&
          (u3_target_of_q[i] != u3_target_q || uop_end != {1'b0, u3_len_q});
      straddles = u.fused && u3_start_q[i] + (u.rvc ? uc_off_t'(2) : uc_off_t'(4)) >=
          {1'b0, u3_len_q};
      flaw = ((u.cfi == CFI_JUMP || u.cfi == CFI_CALL) && !on_slot) ||
          (u3_taken_q && uop_end > {1'b0, u3_cfi_off_q} &&
           !(re_pred[i] && uop_end == {1'b0, u3_len_q})) || straddles;
      re_redirect[i] = kept && !stop && u.tgt_rel && (hidden_jump || wrong_target) && !straddles;
      if (kept && !stop) begin
        if (re_redirect[i]) begin
          re_nkeep = CNT_W'(i + 1);
          stop = 1'b1;
        end else if (flaw) begin
          re_part = 1'b1;
          stop = 1'b1;
        end else begin
          re_nkeep = CNT_W'(i + 1);
        end
      end
    end
    re_hit = u3_line_ok_q && re_nkeep != '0;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // QUEUE WRITE
  // ---------------------------------------------------------------------------
  // The write leaves the flush to the queue, which drops the same micro-ops,
  // so that the flush does not reach the queue's report through here.
  always_comb begin
    for (int s = 0; s < DELIVER_W; s++) begin
      int unsigned idx;
      /* verilator lint_off UNUSEDSIGNAL */  // the line offset is already in the start and pc
      uc_uop_t u;
      /* verilator lint_on UNUSEDSIGNAL */
      idx = (DELIVER_W >= SLOTS) ? s : s + int'(u3_done_q);
      if (idx >= SLOTS) begin
        idx = SLOTS - 1;
      end
      u = u3_uop_q[idx];
      wr_valid[s] = u3_offer && uq_ready && CNT_W'(s) < u3_count;
      wr_uop[s] = '0;
      wr_uop[s].pc = u3_pc_q[idx];
      wr_uop[s].ftq_ptr = u3_ptr_q;
      wr_uop[s].ftq_off = u3_start_q[idx][BLOCK_OFF_W-1:0];
      wr_uop[s].len = u.len;
      wr_uop[s].rvc = u.rvc;
      wr_uop[s].fused = u.fused;
      wr_uop[s].fuse = u.fuse;
      wr_uop[s].op = u.op;
      wr_uop[s].op2 = u.op2;
      wr_uop[s].rd = u.rd;
      wr_uop[s].rs1 = u.rs1;
      wr_uop[s].rs2 = u.rs2;
      wr_uop[s].rs3 = u.rs3;
      wr_uop[s].imm = u.imm;
      wr_uop[s].rm = u.rm;
      wr_uop[s].aq = u.aq;
      wr_uop[s].rl = u.rl;
      wr_uop[s].cfi = u.cfi;
      wr_uop[s].target = u3_target_of_q[idx];
      wr_uop[s].pred_taken = u3_pred_q[idx] || u3_redirect_q[idx];
      if (u3_redirect_q[idx]) begin
        wr_uop[s].pred_npc = u3_target_of_q[idx];
      end else begin
        wr_uop[s].pred_npc = u3_pred_q[idx] ? u3_target_q : u3_npc_q[idx];
      end
      wr_uop[s].exc_valid = 1'b0;
      wr_uop[s].exc_cause = EXC_NONE;
      wr_uop[s].tval = '0;
      wr_uop[s].instr = u.instr;
    end
  end

  // ---------------------------------------------------------------------------
  // EARLY REDIRECT
  // ---------------------------------------------------------------------------
  // The redirecting transfer is the last kept micro-op, so the write that
  // finishes the entry carries it. The port leaves from registers, because
  // its crossing comes early in the cycle. Its fields are chosen when U3
  // loads, by the redirect bits of the U2 slots, and again after the recheck.
  // An overridden entry keeps its fields but raises no redirect.
  always_comb begin
    load_rd = '0;
    for (int i = 0; i < SLOTS; i++) begin
      /* verilator lint_off UNUSEDSIGNAL */  // the length and transfer fields alone
      uc_uop_t u;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [3:0] pos;
      rd_fields_t fields;
      u = u2.slot[i].uop;
      pos = cfi_pos(u.fused, u.rvc, u.cfi);
      fields.off = u2.slot[i].start[BLOCK_OFF_W-1:0] + BLOCK_OFF_W'(pos);
      fields.len = u.len - pos;
      fields.inst_pc = u2.slot[i].cfi_pc;
      fields.target = u2.slot[i].target;
      fields.cfi = uc_pd_kind(u.fused, u.fuse, u.cfi);
      load_rd = rd_fields_t'(load_rd | (u2.slot[i].redirect ? fields : '0));
    end
  end

  always_comb begin
    logic [3:0] pos;
    logic [VA_W-1:0] pc;
    recheck_rd = '0;
    pos = '0;
    pc = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (re_redirect[i]) begin
        pos = cfi_pos(u3_uop_q[i].fused, u3_uop_q[i].rvc, u3_uop_q[i].cfi);
        recheck_rd.off = u3_start_q[i][BLOCK_OFF_W-1:0] + BLOCK_OFF_W'(pos);
        recheck_rd.len = u3_uop_q[i].len - pos;
        recheck_rd.target = u3_target_of_q[i];
        recheck_rd.cfi = uc_pd_kind(u3_uop_q[i].fused, u3_uop_q[i].fuse, u3_uop_q[i].cfi);
        pc = u3_pc_q[i];
      end
    end
    recheck_rd.inst_pc = uc_add(pc, VA_W'(pos), 1'b0);
  end

  always_comb begin
    redirect = '0;
    redirect.ptr = u3_ptr_q;
    redirect.off = u3_rd_q.off;
    redirect.len = u3_rd_q.len;
    redirect.inst_pc = u3_rd_q.inst_pc;
    redirect.target = u3_rd_q.target;
    redirect.taken = 1'b1;
    redirect.cfi = u3_rd_q.cfi;
  end

  assign redirect_valid = u3_may_write && uq_ready && u3_count == u3_left && u3_redirect_q != '0;

  // ---------------------------------------------------------------------------
  // PREDECODE SUMMARY
  // ---------------------------------------------------------------------------
  // Training needs the transfers of a block as predecode would report them.
  // Without them a block from this path trains as if it held no transfer and
  // wears its own BTB entry out. A block that takes two lines is summed over
  // both.
  logic pd_acc_valid_q;
  wh_ftq_ptr_t pd_acc_ptr_q;
  wh_pd_info_t pd_acc_q;
  wh_pd_info_t u3_pd;

  always_comb begin
    logic [1:0] seen;
    u3_pd = (pd_acc_valid_q && pd_acc_ptr_q == u3_ptr_q && u3_off_q != '0) ? pd_acc_q : '0;
    seen  = u3_pd.cfi_valid;
    for (int i = 0; i < SLOTS; i++) begin
      logic [BLOCK_OFF_W-1:0] cpos;
      logic [3:0] clen;
      cpos = u3_start_q[i][BLOCK_OFF_W-1:0] +
          BLOCK_OFF_W'(cfi_pos(u3_uop_q[i].fused, u3_uop_q[i].rvc, u3_uop_q[i].cfi));
      clen = u3_uop_q[i].len - cfi_pos(u3_uop_q[i].fused, u3_uop_q[i].rvc, u3_uop_q[i].cfi);
      if (CNT_W'(i) < u3_nkeep_q && u3_uop_q[i].cfi != CFI_NONE) begin
        if (u3_uop_q[i].cfi == CFI_BRANCH) begin
          u3_pd.br_mask[cpos[BLOCK_OFF_W-1:1]] = 1'b1;
        end
        if (!seen[1]) begin
          u3_pd.cfi_valid[seen[0]] = 1'b1;
          u3_pd.cfi_off[seen[0]] = cpos;
          u3_pd.cfi_kind[seen[0]] =
              uc_pd_kind(u3_uop_q[i].fused, u3_uop_q[i].fuse, u3_uop_q[i].cfi);
          u3_pd.cfi_len[seen[0]] = clen;
          u3_pd.cfi_target[seen[0]] = u3_target_of_q[i];
          seen = {seen[0], 1'b1};
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_valid <= 1'b0;
      pd_acc_valid_q <= 1'b0;
    end else begin
      pd_valid <= u3_finish;
      if (flush.valid) begin
        pd_acc_valid_q <= 1'b0;
      end else if (u3_finish) begin
        pd_acc_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u3_finish) begin
      pd_ptr <= u3_ptr_q;
      pd <= u3_pd;
      pd_acc_ptr_q <= u3_ptr_q;
      pd_acc_q <= u3_pd;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_wr_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_valid & (wr_valid + 1'b1)) == '0);
  a_done_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) u3_valid_q |-> u3_done_q <= u3_nkeep_q);
  a_line_fits :
  assert property (@(posedge clk) disable iff (!rst_n) u3_valid_q && u3_hit_q |->
    u3_nkeep_q != '0 && u3_nkeep_q <= CNT_W'(SLOTS));
  a_write_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_valid != '0) |-> uq_ready);
  for (genvar s = 0; s < DELIVER_W; s++) begin : g_a_pred_on_transfer
    a_pred_on_transfer :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid[s] && wr_uop[s].pred_taken |-> wr_uop[s].cfi != CFI_NONE);
  end
  a_recheck_probe :
  assert property (@(posedge clk) disable iff (!rst_n) u3_valid_q && u3_recheck_q |-> u3_probe_q);
  a_recheck_once :
  assert property (@(posedge clk) disable iff (!rst_n) u3_valid_q && u3_recheck_q |=>
    !u3_recheck_q);
  a_no_write_in_recheck :
  assert property (@(posedge clk) disable iff (!rst_n) u3_valid_q && u3_recheck_q |-> !u3_write);
  a_redirect_one :
  assert property (@(posedge clk) disable iff (!rst_n) u3_valid_q |-> $onehot0(u3_redirect_q));
  a_redirect_last_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    u3_valid_q && !u3_recheck_q && u3_hit_q && u3_redirect_q != '0 |->
    u3_redirect_q == SLOTS'(1) << (u3_nkeep_q - CNT_W'(1)));
  a_pd_order :
  assert property (@(posedge clk) disable iff (!rst_n) pd_valid && pd.cfi_valid[1] |->
    pd.cfi_valid[0] && pd.cfi_off[1] > pd.cfi_off[0]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
