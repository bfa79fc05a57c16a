// Formal harness of the call-graph prefetcher with every input free after reset.
module wh_cgp_formal
  import wh_pkg::*;
  import wh_cgp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic fence_i,
    input wh_flush_t flush,
    input logic [4:0] lookahead,
    input logic call_pred_valid,
    input wh_call_pred_t call_pred,
    input wh_restart_t restart,
    input logic ras_ckpt_valid,
    input wh_ras_ckpt_t ras_ckpt,
    input logic ras_rsp_valid,
    input wh_ras_frame_rsp_t ras_rsp,
    input logic ras_restore_valid,
    input logic [RAS_FRAME_ALLOC_W-1:0] ras_restore_alloc,
    input logic train_valid,
    input wh_train_t train,
    input logic cgp_ready,
    input wh_cgp_events_t cgp_ev,
    input logic [15:0] throttle_window,
    input logic [15:0] throttle_hi,
    input logic [15:0] throttle_lo,
    input logic [4:0] pf_cap_setting
);

  // Four sets of four ways keep the table small enough to unroll.
  function automatic wh_cfg_t formal_cfg();
    wh_cfg_t c;
    c = WH_CFG_SMALL;
    c.cgp_entries = 16;
    c.cgp_ways = 4;
    return c;
  endfunction

  localparam wh_cfg_t CFG = formal_cfg();

  logic train_ready;
  logic ras_rd_valid;
  wh_ras_frame_t ras_rd_frame;
  logic cgp_valid;
  wh_cgp_req_t cgp_req;
  logic [4:0] pf_cap;

  wh_cgp #(
      .CFG(CFG),
      .line_req_t(wh_cgp_req_t)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .fence_i(fence_i),
      .flush(flush),
      .lookahead(lookahead),
      .call_pred_valid(call_pred_valid),
      .call_pred(call_pred),
      .restart(restart),
      .ras_ckpt_valid(ras_ckpt_valid),
      .ras_ckpt(ras_ckpt),
      .ras_rd_valid(ras_rd_valid),
      .ras_rd_frame(ras_rd_frame),
      .ras_rsp_valid(ras_rsp_valid),
      .ras_rsp(ras_rsp),
      .ras_restore_valid(ras_restore_valid),
      .ras_restore_alloc(ras_restore_alloc),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .cgp_valid(cgp_valid),
      .cgp_ready(cgp_ready),
      .cgp_req(cgp_req),
      .cgp_ev(cgp_ev),
      .throttle_window(throttle_window),
      .throttle_hi(throttle_hi),
      .throttle_lo(throttle_lo),
      .pf_cap_setting(pf_cap_setting),
      .pf_cap(pf_cap)
  );

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  logic init = 1'b1;
  logic emptied;  // a backend redirect, FENCE.I or a disable
  logic emptied_q;  // the walker was emptied in the cycle before
  logic restart_q;  // a watchdog restart or refetch in the cycle before

  assign emptied = fence_i || (flush.valid && flush.all && flush.src == FL_BACKEND) || !enable;

  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);

  always_ff @(posedge clk) begin
    emptied_q <= emptied;
    restart_q <= flush.valid && flush.all && (flush.src == FL_WATCHDOG || flush.src == FL_REFETCH);
  end

  // ---------------------------------------------------------------------------
  // FOOTPRINT ORDER
  // ---------------------------------------------------------------------------
  // Bases of the footprints pushed and not yet sent, oldest first. The
  // queue must finish its head footprints in exactly this order.
  localparam int unsigned FQ_DEPTH = 8;
  localparam int unsigned FQ_W = $clog2(FQ_DEPTH + 1);

  vline_t shadow_q[FQ_DEPTH];
  logic [FQ_W-1:0] shadow_cnt_q;
  logic [FQ_W-1:0] shadow_base;
  assign shadow_base = shadow_cnt_q - FQ_W'(u_dut.fq_done);

  always_ff @(posedge clk) begin
    if (!rst_n || emptied || u_dut.new_walk) begin
      shadow_cnt_q <= '0;
    end else begin
      shadow_cnt_q <= shadow_base + FQ_W'(u_dut.fq_push[0]) + FQ_W'(u_dut.fq_push[1]);
      if (u_dut.fq_done) begin
        for (int i = 0; i < FQ_DEPTH - 1; i++) begin
          shadow_q[i] <= shadow_q[i+1];
        end
      end
      if (u_dut.fq_push[0]) begin
        shadow_q[shadow_base[FQ_W-2:0]] <= u_dut.fq_data[0].base;
      end
      if (u_dut.fq_push[1]) begin
        shadow_q[shadow_base[FQ_W-2:0]+(FQ_W-1)'(u_dut.fq_push[0])] <= u_dut.fq_data[1].base;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && !init) begin
      ap_disabled_quiet : assert (enable || !cgp_valid);
      ap_one_access :
      assert (32'(u_dut.sweep_q) + 32'(u_dut.walk_grant) + 32'(u_dut.port_write)
              + 32'(u_dut.port_read_lr) <= 1);
      ap_fq_bound : assert (32'(u_dut.fq_cnt_q) <= FQ_DEPTH);
      ap_fq_count : assert (u_dut.fq_cnt_q == shadow_cnt_q);
      ap_fq_order : assert (!u_dut.fq_done || u_dut.fq_q[0].base == shadow_q[0]);
      ap_trail_bound : assert (32'(u_dut.u_walk.trail_cnt) <= lookahead_max(CFG));
      ap_stack_bound : assert (32'(u_dut.u_walk.sp_q) <= lookahead_stack(CFG));
      ap_climb_bound : assert (32'(u_dut.u_walk.climbs_q) <= lookahead_max(CFG));
      ap_pair_lines : assert (!cgp_valid || cgp_req.first.lines != '0);
    end
  end

  // Everything walked before the flush is gone one cycle later: the request
  // register, the footprint queue, the trail, the walker, its climb point and
  // frame read, and the call that would start it.
  always @(posedge clk) begin
    if (rst_n && !init && emptied_q) begin
      ap_emptied :
      assert (!u_dut.out_valid_q && u_dut.fq_cnt_q == '0 && !u_dut.walk_rd_req
              && u_dut.u_walk.trail_cnt == '0 && u_dut.u_walk.st_q == '0
              && !u_dut.u_walk.climb_valid_q && u_dut.u_walk.sp_q == '0 && !ras_rd_valid
              && !u_dut.u_walk.cp_valid_q);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init) begin
      cp_issue : cover (cgp_valid && cgp_ready);
      cp_pair : cover (cgp_valid && cgp_ready && cgp_req.first.lines == 2'b11);
      cp_issue_with_trail : cover (cgp_valid && u_dut.u_walk.trail_cnt != '0);
      cp_walk_after_restart : cover (cgp_valid && restart_q && !emptied_q);
      cp_climb : cover (ras_rd_valid && ras_rsp_valid && u_dut.u_walk.trail_cnt != '0);
      cp_two_pushes : cover (u_dut.fq_push == 2'b11);
    end
  end

endmodule
