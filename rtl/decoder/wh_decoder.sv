// Two-stage decoder from aligned instructions to fused micro-op groups.
module wh_decoder
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter type uop_t = wh_uop_t
) (
    input logic clk,
    // The assertions also sample reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Source and restart offset of a flush are for the fetch side
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_flush_t flush,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [CFG.decode_w-1:0] inst_valid,
    input wh_inst_t inst[CFG.decode_w],
    output logic inst_ready,

    output logic [CFG.decode_w-1:0] uop_valid,
    output uop_t uop[CFG.decode_w],
    input logic uop_ready
);

  localparam int unsigned LANES = CFG.decode_w;

  // ---------------------------------------------------------------------------
  // FLUSH
  // ---------------------------------------------------------------------------
  function automatic logic flushed(logic flush_valid, logic flush_all, wh_ftq_ptr_t flush_ptr,
                                   wh_ftq_ptr_t ptr);
    return flush_valid && (flush_all || !ftq_older(ptr, flush_ptr));
  endfunction

  // ---------------------------------------------------------------------------
  // HANDSHAKE
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] f5_valid;
  logic [LANES-1:0] f6_valid;
  logic f5_advance;
  logic f6_advance;

  assign f6_advance = !f6_valid[0] || uop_ready;
  assign f5_advance = !f5_valid[0] || f6_advance;
  assign inst_ready = f5_advance;

  // ---------------------------------------------------------------------------
  // F5 LANE DECODE
  // ---------------------------------------------------------------------------
  wh_uop_t lane_uop[LANES];
  logic [VA_W-1:0] lane_sum[LANES];
  logic [LANES-1:0] in_drop;

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    wh_decoder_lane u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .valid(inst_valid[i]),
        .inst(inst[i]),
        .uop(lane_uop[i]),
        .pc_imm_sum(lane_sum[i])
    );

    assign in_drop[i] = flushed(flush.valid, flush.all, flush.ptr, inst[i].ptr);
  end

  wh_uop_t f5_uop[LANES];
  logic [VA_W-1:0] f5_sum[LANES];
  logic [LANES-1:0] f5_drop;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      f5_drop[i] = flushed(flush.valid, flush.all, flush.ptr, f5_uop[i].ftq_ptr);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f5_valid <= '0;
    end else if (f5_advance) begin
      f5_valid <= inst_valid & ~in_drop;
    end else begin
      f5_valid <= f5_valid & ~f5_drop;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      if (f5_advance && inst_valid[i]) begin
        f5_uop[i] <= lane_uop[i];
        f5_sum[i] <= lane_sum[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // F6 FUSION AND COMPACTION
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] fuse_valid;
  wh_uop_t fuse_uop[LANES];
  logic [LANES-1:0] fuse_drop;
  wh_uop_t f6_uop[LANES];
  logic [LANES-1:0] f6_drop;

  wh_decoder_fuse #(
      .LANES(LANES)
  ) u_fuse (
      .clk(clk),
      .rst_n(rst_n),
      .lane_valid(f5_valid),
      .lane_uop(f5_uop),
      .lane_sum(f5_sum),
      .out_valid(fuse_valid),
      .out_uop(fuse_uop)
  );

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      fuse_drop[i] = flushed(flush.valid, flush.all, flush.ptr, fuse_uop[i].ftq_ptr);
      f6_drop[i]   = flushed(flush.valid, flush.all, flush.ptr, f6_uop[i].ftq_ptr);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f6_valid <= '0;
    end else if (f6_advance) begin
      f6_valid <= fuse_valid & ~fuse_drop;
    end else begin
      f6_valid <= f6_valid & ~f6_drop;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      if (f6_advance && fuse_valid[i]) begin
        f6_uop[i] <= fuse_uop[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  assign uop_valid = f6_valid;

  for (genvar i = 0; i < LANES; i++) begin : g_out
    assign uop[i] = f6_uop[i];
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Groups are packed from lane 0 on every side
  assert property (@(posedge clk) disable iff (!rst_n) (inst_valid & (inst_valid + 1'b1)) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (f5_valid & (f5_valid + 1'b1)) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (uop_valid & (uop_valid + 1'b1)) == '0);

  // A held group keeps its slots and contents; a flush can only remove slots
  assert property (@(posedge clk) disable iff (!rst_n)
                   uop_valid[0] && !uop_ready |=> (uop_valid & ~$past(
      uop_valid
  )) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   uop_valid[0] && !uop_ready && !flush.valid |=> uop_valid == $past(
      uop_valid
  ));

  // Last cycle's output, kept by hand because a sampled-value function of a
  // wide struct inside a generate loop is mis-evaluated by one simulator
  wh_uop_t held_uop[LANES];

  always_ff @(posedge clk) begin
    held_uop <= f6_uop;
  end

  for (genvar i = 0; i < LANES; i++) begin : g_checks
    assert property (@(posedge clk) disable iff (!rst_n)
                     uop_valid[0] && !uop_ready && uop_valid[i] |=> !uop_valid[i]
                     || f6_uop[i] == held_uop[i]);

    // Every micro-op covers whole instructions, one or two of them
    assert property (@(posedge clk) disable iff (!rst_n)
                     uop_valid[i] |-> f6_uop[i].len inside {4'd2, 4'd4, 4'd6, 4'd8}
                     && f6_uop[i].fused == (f6_uop[i].fuse != FUSE_NONE)
                     && (f6_uop[i].fused || f6_uop[i].len inside {4'd2, 4'd4})
                     && (f6_uop[i].fused || f6_uop[i].op2 == OP_ILLEGAL)
                     && !(f6_uop[i].fused && f6_uop[i].exc_valid));

    // A flushed micro-op never survives the flush edge
    assert property (@(posedge clk) disable iff (!rst_n)
                     flush.valid && !flush.all |=> !uop_valid[i] || ftq_older(
        f6_uop[i].ftq_ptr, $past(flush.ptr)
    ));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   flush.valid && flush.all |=> f5_valid == '0 && f6_valid == '0);

  // Program order: ages never decrease across a group
  for (genvar i = 1; i < LANES; i++) begin : g_order
    assert property (@(posedge clk) disable iff (!rst_n) uop_valid[i] |-> !ftq_older(
        f6_uop[i].ftq_ptr, f6_uop[i-1].ftq_ptr
    ));
  end

  // The group does not move while the queue refuses it
  assert property (@(posedge clk) disable iff (!rst_n) !uop_ready && uop_valid[0] |-> !f6_advance);

  // Nothing enters F5 while it is held
  assert property (@(posedge clk) disable iff (!rst_n) f5_valid[0] && !f6_advance |-> !inst_ready);
`endif

endmodule
