// Speculative global, path and folded histories with checkpoint restore and replay of the redirecting block.
module wh_bpu_hist
  import wh_pkg::*;
  import wh_bpu_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Only the fields of the redirecting instruction are replayed.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_restart_t restart,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ckpt_rd_valid,
    // The return-stack part of the checkpoint goes to the return stack.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_bpu_ckpt_t ckpt_rd,

    // History ahead of the P1 block
    output logic [GH_PTR_W-1:0] cur_gh_ptr,
    output logic [PATH_W-1:0] cur_path,
    output wh_bpu_folds_t cur_folds,

    // Leaving bits at the pointer of the P2 block, read from a flop
    input logic [GH_PTR_W-1:0] p2_gh_ptr,
    output wh_bpu_outs_t p2_outs,

    // Registered copies for the table indices, without the replay
    output logic replay,
    output logic [PATH_W-1:0] idx_path,
    output wh_bpu_folds_t idx_folds,

    input logic p1_fire,
    input wh_bpu_hupd_t p1_hupd,

    // Override: history ahead of the overridden block and its new effect
    input logic ovr_valid,
    input logic [GH_PTR_W-1:0] ovr_gh_ptr,
    input logic [PATH_W-1:0] ovr_path,
    input wh_bpu_folds_t ovr_folds,  // the small build has no folds 4 and 5
    input wh_bpu_outs_t ovr_outs,
    /* verilator lint_on UNUSEDSIGNAL */
    input wh_bpu_hupd_t ovr_hupd
);

  localparam int unsigned GH_IDX_W = GH_PTR_W;
  localparam int unsigned GH_LEN = 1 << GH_IDX_W;
  localparam int unsigned CNT_W = $clog2(MAX_HIST_BITS + 1);

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic [GH_IDX_W-1:0] gh_ptr;
  logic [PATH_W-1:0] path;
  logic boot_done;  // the first restart after reset restores nothing
  logic replay_pending;
  logic replay_restore;
  logic [BLOCK_OFF_W-1:0] replay_off;
  logic replay_branch;
  logic replay_taken;  // a taken transfer, for the path history
  logic replay_branch_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_done <= 1'b0;
      replay_pending <= 1'b0;
      replay_restore <= 1'b0;
    end else begin
      replay_pending <= restart.valid;
      if (restart.valid) begin
        boot_done <= 1'b1;
        replay_restore <= boot_done;
      end
    end
  end

  // A backend restart names a fused transfer by its first instruction, and
  // a predicted block by its second, 4 bytes on. The replay takes the second,
  // so that the path history is the same either way.
  always_ff @(posedge clk) begin
    if (restart.valid) begin
      replay_off <= restart.off + ((restart.len > 4'd4) ? BLOCK_OFF_W'(4) : BLOCK_OFF_W'(0));
      replay_branch <= restart.cfi == CFI_BRANCH;
      replay_taken <= restart.taken && (restart.cfi != CFI_NONE);
      replay_branch_taken <= restart.taken;
    end
  end

  // ---------------------------------------------------------------------------
  // REPLAY OF THE REDIRECTING BLOCK
  // ---------------------------------------------------------------------------
  logic use_ckpt;
  logic [GH_IDX_W-1:0] base_ptr;
  logic [PATH_W-1:0] base_path;
  logic [2:0] replay_hit;  // conditionals before the redirect, then the redirect itself
  logic [CNT_W-1:0] replay_n;
  logic [MAX_HIST_BITS-1:0] replay_bits;
  logic [PATH_W-1:0] replay_path;
  logic [PATH_SRC_W-1:0] replay_pc_lo;

  // A backend restart carries no instruction address, so the redirecting
  // instruction's low bits are formed from the block start in the checkpoint
  // and the restart offset, for every restart source alike.
  assign replay_pc_lo = ckpt_rd.ras.start[PATH_SRC_W:1] + replay_off[PATH_SRC_W:1];

  assign use_ckpt = replay_pending && replay_restore && ckpt_rd_valid;

  always_comb begin
    base_ptr  = use_ckpt ? GH_IDX_W'(ckpt_rd.gh_ptr) : gh_ptr;
    base_path = use_ckpt ? ckpt_rd.path : path;

    for (int c = 0; c < 2; c++) begin
      replay_hit[c] = use_ckpt && ckpt_rd.conds.valid[c] &&
          (BLOCK_OFF_W'({ckpt_rd.conds.off[c], 1'b0}) < replay_off);
    end
    replay_hit[2] = replay_branch;

    replay_n = '0;
    replay_bits = '0;
    if (replay_pending) begin
      replay_n = CNT_W'(replay_hit[0]) + CNT_W'(replay_hit[1]) + CNT_W'(replay_hit[2]);
      if (replay_hit[2] && replay_branch_taken) begin
        replay_bits[replay_n-CNT_W'(1)] = 1'b1;
      end
    end

    replay_path = base_path;
    if (replay_pending && replay_taken) begin
      replay_path = path_next(base_path, replay_pc_lo);
    end
  end

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  logic [GH_IDX_W-1:0] now_ptr;
  logic [PATH_W-1:0] now_path;
  logic [GH_IDX_W-1:0] next_ptr;
  logic [PATH_W-1:0] next_path;
  logic write_en;
  logic [GH_IDX_W-1:0] write_base;
  logic [CNT_W-1:0] write_n;
  logic [MAX_HIST_BITS-1:0] write_bits;

  assign now_ptr = base_ptr + GH_IDX_W'(replay_n);
  assign now_path = replay_path;
  assign cur_gh_ptr = GH_PTR_W'(now_ptr);
  assign cur_path = now_path;
  assign replay = replay_pending;
  assign idx_path = path;

  always_comb begin
    next_ptr = now_ptr;
    next_path = now_path;
    write_base = base_ptr;
    write_n = replay_n;
    write_bits = replay_bits;
    if (restart.valid) begin
      next_ptr  = gh_ptr;
      next_path = path;
      write_n   = '0;
    end else if (ovr_valid) begin
      next_ptr = GH_IDX_W'(ovr_gh_ptr) + GH_IDX_W'(ovr_hupd.n);
      next_path = ovr_hupd.taken ? path_next(ovr_path, ovr_hupd.cfi_lo) : ovr_path;
      write_base = GH_IDX_W'(ovr_gh_ptr);
      write_n = CNT_W'(ovr_hupd.n);
      write_bits = MAX_HIST_BITS'(ovr_hupd.bits);
    end else if (p1_fire) begin
      next_ptr = now_ptr + GH_IDX_W'(p1_hupd.n);
      next_path = p1_hupd.taken ? path_next(now_path, p1_hupd.cfi_lo) : now_path;
      write_n = replay_n + CNT_W'(p1_hupd.n);
      write_bits = replay_bits | (MAX_HIST_BITS'(p1_hupd.bits) << replay_n);
    end
    write_en = write_n != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gh_ptr <= '0;
      path   <= '0;
    end else begin
      gh_ptr <= next_ptr;
      path   <= next_path;
    end
  end

  // ---------------------------------------------------------------------------
  // HISTORY BUFFER
  // ---------------------------------------------------------------------------
  // Bits land one cycle after the prediction that made them. The pointer and
  // the checkpoints never wait for them.
  logic pend_valid;
  logic [GH_IDX_W-1:0] pend_base;
  logic [CNT_W-1:0] pend_n;
  logic [MAX_HIST_BITS-1:0] pend_bits;
  logic [GH_LEN-1:0] ghist;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
    end else begin
      pend_valid <= write_en;
    end
  end

  always_ff @(posedge clk) begin
    if (write_en) begin
      pend_base <= write_base;
      pend_n <= write_n;
      pend_bits <= write_bits;
    end
  end

  logic [GH_LEN-1:0] pend_first;

  always_comb begin
    pend_first = '0;
    pend_first[pend_base] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghist <= '0;
    end else if (pend_valid) begin
      for (int i = 0; i < GH_LEN; i++) begin
        for (int j = 0; j < MAX_HIST_BITS; j++) begin
          if (pend_first[(i-j)&(GH_LEN-1)] && (CNT_W'(j) < pend_n)) begin
            ghist[i] <= pend_bits[j];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FOLDED HISTORIES
  // ---------------------------------------------------------------------------
  // Every fold takes the same bits as the buffer write of this cycle. The
  // bits that leave a window lie at least 11 places behind the write, so
  // they have already landed in the buffer. Each block reads the bits that
  // leave at its own pointer in P2 and carries them, and an override or a
  // restart uses that copy, so that no fold update waits for a buffer read
  // at a late pointer.

  wh_bpu_folds_t folds;
  /* verilator lint_off UNUSEDSIGNAL */
  wh_bpu_folds_t base_folds;
  /* verilator lint_on UNUSEDSIGNAL */
  wh_bpu_folds_t now_folds;
  wh_bpu_folds_t base_step;
  wh_bpu_folds_t ovr_step;
  logic [CNT_W-1:0] base_n;
  logic [MAX_HIST_BITS-1:0] base_bits;

  assign base_folds = use_ckpt ? ckpt_rd.folds : folds;

  always_comb begin
    base_n = replay_n;
    base_bits = replay_bits;
    if (p1_fire) begin
      base_n = replay_n + CNT_W'(p1_hupd.n);
      base_bits = replay_bits | (MAX_HIST_BITS'(p1_hupd.bits) << replay_n);
    end
  end

  for (genvar f = 0; f < FOLDS_N; f++) begin : g_fold
    localparam bit USED = (f < CFG.tage_tables) || (f >= MAX_TAGE_TABLES);
    localparam int unsigned IDX_W = (f < MAX_TAGE_TABLES) ? $clog2(
        CFG.tage_entries
    ) : $clog2(
        CFG.ittage_entries
    );
    localparam int unsigned LEN = fold_len(CFG.tage_tables, f);

    if (USED) begin : g_used
      logic [MAX_HIST_BITS-1:0] live;
      logic [MAX_HIST_BITS-1:0] outs;

      always_comb begin
        for (int j = 0; j < MAX_HIST_BITS; j++) begin
          live[j] = ghist[GH_IDX_W'(gh_ptr+GH_IDX_W'(j)-GH_IDX_W'(LEN))];
          p2_outs[f][j] = ghist[GH_IDX_W'(GH_IDX_W'(p2_gh_ptr)+GH_IDX_W'(j)-GH_IDX_W'(LEN))];
        end
        outs = use_ckpt ? ckpt_rd.outs[f] : live;
      end

      if (IDX_W < FOLD_IDX_W) begin : g_pad
        assign now_folds[f].idx[FOLD_IDX_W-1:IDX_W] = '0;
        assign base_step[f].idx[FOLD_IDX_W-1:IDX_W] = '0;
        assign ovr_step[f].idx[FOLD_IDX_W-1:IDX_W]  = '0;
      end

      wh_bpu_fold #(
          .WIDTH (IDX_W),
          .LENGTH(LEN)
      ) u_now_idx (
          .fold_in(base_folds[f].idx[IDX_W-1:0]),
          .n(replay_n),
          .bits(replay_bits),
          .outs(outs),
          .fold_out(now_folds[f].idx[IDX_W-1:0])
      );
      wh_bpu_fold #(
          .WIDTH (PRED_TAG_W),
          .LENGTH(LEN)
      ) u_now_tag_a (
          .fold_in(base_folds[f].tag_a),
          .n(replay_n),
          .bits(replay_bits),
          .outs(outs),
          .fold_out(now_folds[f].tag_a)
      );
      wh_bpu_fold #(
          .WIDTH (PRED_TAG_W - 1),
          .LENGTH(LEN)
      ) u_now_tag_b (
          .fold_in(base_folds[f].tag_b),
          .n(replay_n),
          .bits(replay_bits),
          .outs(outs),
          .fold_out(now_folds[f].tag_b)
      );

      wh_bpu_fold #(
          .WIDTH (IDX_W),
          .LENGTH(LEN)
      ) u_base_idx (
          .fold_in(base_folds[f].idx[IDX_W-1:0]),
          .n(base_n),
          .bits(base_bits),
          .outs(outs),
          .fold_out(base_step[f].idx[IDX_W-1:0])
      );
      wh_bpu_fold #(
          .WIDTH (PRED_TAG_W),
          .LENGTH(LEN)
      ) u_base_tag_a (
          .fold_in(base_folds[f].tag_a),
          .n(base_n),
          .bits(base_bits),
          .outs(outs),
          .fold_out(base_step[f].tag_a)
      );
      wh_bpu_fold #(
          .WIDTH (PRED_TAG_W - 1),
          .LENGTH(LEN)
      ) u_base_tag_b (
          .fold_in(base_folds[f].tag_b),
          .n(base_n),
          .bits(base_bits),
          .outs(outs),
          .fold_out(base_step[f].tag_b)
      );

      wh_bpu_fold #(
          .WIDTH (IDX_W),
          .LENGTH(LEN)
      ) u_ovr_idx (
          .fold_in(ovr_folds[f].idx[IDX_W-1:0]),
          .n(CNT_W'(ovr_hupd.n)),
          .bits(MAX_HIST_BITS'(ovr_hupd.bits)),
          .outs(ovr_outs[f]),
          .fold_out(ovr_step[f].idx[IDX_W-1:0])
      );
      wh_bpu_fold #(
          .WIDTH (PRED_TAG_W),
          .LENGTH(LEN)
      ) u_ovr_tag_a (
          .fold_in(ovr_folds[f].tag_a),
          .n(CNT_W'(ovr_hupd.n)),
          .bits(MAX_HIST_BITS'(ovr_hupd.bits)),
          .outs(ovr_outs[f]),
          .fold_out(ovr_step[f].tag_a)
      );
      wh_bpu_fold #(
          .WIDTH (PRED_TAG_W - 1),
          .LENGTH(LEN)
      ) u_ovr_tag_b (
          .fold_in(ovr_folds[f].tag_b),
          .n(CNT_W'(ovr_hupd.n)),
          .bits(MAX_HIST_BITS'(ovr_hupd.bits)),
          .outs(ovr_outs[f]),
          .fold_out(ovr_step[f].tag_b)
      );
    end else begin : g_unused
      assign now_folds[f] = '0;
      assign base_step[f] = '0;
      assign ovr_step[f]  = '0;
      assign p2_outs[f]   = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      folds <= '0;
    end else if (ovr_valid) begin
      folds <= ovr_step;
    end else if (!restart.valid) begin
      folds <= base_step;
    end
  end

  assign cur_folds = now_folds;
  assign idx_folds = folds;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  // Slack covers two bits per in-flight block, so the bits behind any live
  // checkpoint survive every wrong-path write.
  initial begin
    assert (CFG.tage_max_hist + 2 * (CFG.ftq_entries + 4) <= GH_LEN);
  end

  a_no_override_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) replay_pending |-> !ovr_valid);
  a_ckpt_follows_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart.valid && boot_done |=> ckpt_rd_valid);
  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(write_n) <= MAX_HIST_BITS);
  a_no_fire_on_restart :
  assert property (@(posedge clk) disable iff (!rst_n) restart.valid |-> !p1_fire && !ovr_valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
