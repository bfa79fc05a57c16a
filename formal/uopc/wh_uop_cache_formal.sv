// Formal harness of the micro-op cache for FENCE.I and I-cache line drops, with every input free.
module wh_uop_cache_formal
  import wh_pkg::*;
  import wh_uop_cache_pkg::*;
#(
    parameter int unsigned SETS = 2,
    parameter int unsigned WAYS = 2
) (
    input logic clk,
    input logic rst_n,
    input wh_flush_t flush,
    input wh_restart_t restart,
    input logic redirect_taken,
    input logic fence_i,
    input logic uc_en,
    input logic parity_en,
    input logic [3:0] uc_enter,
    input logic fetch_valid,
    input wh_ftq_ptr_t fetch_ptr,
    input wh_block_t fetch_block,
    input logic ic_fetch_ready,
    input logic ovr_valid,
    input wh_ftq_ptr_t ovr_ptr,
    input wh_block_t ovr_block,
    input wh_xlate_t itlb_rsp,
    input logic ic_uop_valid,
    input wh_uop_t ic_uop_in,
    input logic uq_ready,
    input logic uq_wr_fire,
    input wh_ftq_ptr_t uq_wr_last_ptr,
    input logic [BLOCK_OFF_W:0] uq_wr_last_end,
    input wh_ic_inval_t [1:0] ic_inval
);

  // ---------------------------------------------------------------------------
  // REDUCED CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam wh_cfg_t CFG = '{
      fetch_bytes: 16,
      decode_w: 1,
      deliver_w: 4,
      ic_sets: 128,
      ic_ways: 4,
      mshrs: 8,
      pf_mshr_cap: 4,
      uc_sets: SETS,
      uc_ways: WAYS,
      uc_line_uops: UC_SLOTS,
      btb_sets: 512,
      btb_ways: 4,
      ubtb_entries: 64,
      bim_entries: 4096,
      tage_tables: 4,
      tage_entries: 512,
      tage_max_hist: 256,
      ittage_tables: 4,
      ittage_entries: 128,
      ras_entries: 16,
      shadow_entries: 128,
      shadow_scan: 4,
      cgp_entries: 512,
      cgp_ways: 4,
      ftq_entries: 24,
      itlb_entries: 32,
      uopq_entries: 16
  };
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned HIST = 4;  // cycles from a drop to the last install it must stop

  // ---------------------------------------------------------------------------
  // DESIGN UNDER TEST
  // ---------------------------------------------------------------------------
  wh_uop_t ic_uop[1];

  assign ic_uop[0] = ic_uop_in;

  wh_uop_cache #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .restart(restart),
      .fence_i(fence_i),
      .uc_en(uc_en),
      .parity_en(parity_en),
      .uc_enter(uc_enter),
      .fetch_valid(fetch_valid),
      .fetch_ready(),
      .fetch_ptr(fetch_ptr),
      .fetch_block(fetch_block),
      .ic_fetch_valid(),
      .ic_fetch_ready(ic_fetch_ready),
      .ovr_valid(ovr_valid),
      .ovr_ptr(ovr_ptr),
      .ovr_block(ovr_block),
      .itlb_own(),
      .itlb_req_valid(),
      .itlb_req_va(),
      .itlb_req_hi_fault(),
      .itlb_rsp(itlb_rsp),
      .ic_uop_valid(ic_uop_valid),
      .ic_uop(ic_uop),
      .ic_wr_en(),
      .ic_drop(),
      .uq_ready(uq_ready),
      .uq_wr_fire(uq_wr_fire),
      .uq_wr_last_ptr(uq_wr_last_ptr),
      .uq_wr_last_end(uq_wr_last_end),
      .wr_valid(),
      .wr_uop(),
      .ic_inval(ic_inval),
      .refetch_valid(),
      .refetch_ptr(),
      .refetch_off(),
      .redirect_valid(),
      .redirect(),
      .redirect_taken(redirect_taken),
      .busy(),
      .pd_valid(),
      .pd_ptr(),
      .pd(),
      .err()
  );

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb if (init) assume (!rst_n);

  // Recovery sends FENCE.I with a backend flush.
  always_comb assume (!fence_i || (flush.valid && flush.all && flush.src == FL_BACKEND));

  // An early redirect of this path is taken as a predecode-level flush.
  always_comb assume (!redirect_taken || (flush.valid && !flush.all && flush.src == FL_PREDECODE));

  // ---------------------------------------------------------------------------
  // HISTORY
  // ---------------------------------------------------------------------------
  logic fence_q;
  logic [HIST-1:0][1:0] drop_valid_q;
  logic [HIST-1:0][1:0][SET_W-1:0] drop_set_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_q <= 1'b0;
      drop_valid_q <= '0;
    end else begin
      fence_q <= fence_i;
      drop_valid_q[0] <= {ic_inval[1].valid, ic_inval[0].valid};
      for (int k = 1; k < HIST; k++) begin
        drop_valid_q[k] <= drop_valid_q[k-1];
      end
    end
    drop_set_q[0] <= {ic_inval[1].set[SET_W-1:0], ic_inval[0].set[SET_W-1:0]};
    for (int k = 1; k < HIST; k++) begin
      drop_set_q[k] <= drop_set_q[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic install_dropped;
  logic pending_seen;
  logic cleared_left;

  always_comb begin
    install_dropped = 1'b0;
    pending_seen = 1'b0;
    cleared_left = 1'b0;
    for (int i = 0; i < 2; i++) begin
      for (int k = 0; k < HIST; k++) begin
        if (drop_valid_q[k][i] && (u_dut.u_array.ins_set_q == drop_set_q[k][i] ||
                                   u_dut.u_array.ins_set_q == SET_W'(drop_set_q[k][i] - SET_W'(1)))) begin
          install_dropped = 1'b1;
        end
      end

      // Clear pending in the cycle after the drop
      if (drop_valid_q[0][i]) begin
        logic [SET_W-1:0] own;
        logic [SET_W-1:0] previous;
        own = drop_set_q[0][i];
        previous = own - SET_W'(1);
        if ((u_dut.u_array.tag_set == own || u_dut.u_array.tag_set == previous) &&
            u_dut.u_array.tag_set_valid != '0) begin
          pending_seen = 1'b1;
        end
        if ((u_dut.u_array.chk_set == own || u_dut.u_array.chk_set == previous) &&
            u_dut.u_array.chk_valid != '0) begin
          pending_seen = 1'b1;
        end
        if ((u_dut.u_array.wr_set == own || u_dut.u_array.wr_set == previous) &&
            (u_dut.u_array.wr_view != '0 || u_dut.u_array.wr_dup)) begin
          pending_seen = 1'b1;
        end
      end

      // Clear landed a cycle later
      if (drop_valid_q[1][i] &&
          (u_dut.u_array.valid_q[drop_set_q[1][i]] != '0 ||
           u_dut.u_array.valid_q[SET_W'(drop_set_q[1][i] - SET_W'(1))] != '0)) begin
        cleared_left = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && !init) begin
      // Nothing cached, looked up or built before a FENCE.I is left after it.
      if (fence_q) begin
        assert (u_dut.u_array.valid_q == '0);
        assert (!u_dut.u_array.ins_valid_q);
        assert (!u_dut.u1_valid && !u_dut.u2.valid && !u_dut.u3_valid);
        assert (u_dut.u_build.stage_valid_q == '0 && u_dut.u_build.prep_valid_q == '0);
        assert (!u_dut.u_build.buf_open_q && u_dut.u_build.out_used_q == '0);
      end

      // An I-cache line drop empties its micro-op cache sets for every
      // lookup, copy check and victim choice from the next cycle on, and no
      // line built or waiting at the drop installs into them afterwards.
      assert (!pending_seen);

      // No two valid ways of a set hold one tag, so no lookup matches two
      // ways. Helper: a valid way's tag is the same in the check copy.
      for (int s = 0; s < SETS; s++) begin
        assert (!u_dut.u_array.valid_q[s][0] ||
                u_dut.u_array.g_way[0].u_tag.g_store.mem[s] ==
                u_dut.u_array.g_way[0].u_tag_copy.g_store.mem[s]);
        assert (!u_dut.u_array.valid_q[s][1] ||
                u_dut.u_array.g_way[1].u_tag.g_store.mem[s] ==
                u_dut.u_array.g_way[1].u_tag_copy.g_store.mem[s]);
        assert (!(u_dut.u_array.valid_q[s] == 2'b11 &&
                  u_dut.u_array.g_way[0].u_tag.g_store.mem[s] ==
                  u_dut.u_array.g_way[1].u_tag.g_store.mem[s]));
      end
      assert (!cleared_left);
      assert (!(u_dut.u_array.ins_valid_q && install_dropped));
    end
  end

endmodule
