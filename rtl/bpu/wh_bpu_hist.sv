// Speculative global and path history with checkpoint restore and replay of the redirecting block.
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
    input wh_bpu_ckpt_t ckpt_rd,

    // History ahead of the P1 block
    output logic [GH_PTR_W-1:0] cur_gh_ptr,
    output logic [  PATH_W-1:0] cur_path,

    input logic p1_fire,
    input wh_bpu_hupd_t p1_hupd,

    // Override: history ahead of the overridden block and its new effect
    input logic ovr_valid,
    input logic [GH_PTR_W-1:0] ovr_gh_ptr,
    input logic [PATH_W-1:0] ovr_path,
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
  logic [PATH_SRC_W-1:0] replay_pc_lo;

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

  always_ff @(posedge clk) begin
    if (restart.valid) begin
      replay_off <= restart.off;
      replay_branch <= restart.cfi == CFI_BRANCH;
      replay_taken <= restart.taken && (restart.cfi != CFI_NONE);
      replay_branch_taken <= restart.taken;
      replay_pc_lo <= restart.inst_pc[PATH_SRC_W:1];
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
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the tagged direction predictor, which is not built yet.
  logic [GH_LEN-1:0] ghist;
  /* verilator lint_on UNUSEDSIGNAL */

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
