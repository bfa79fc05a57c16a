// Reset of the routed aligner netlist from unknown register values.
module tb_aligner_gate;
  import wh_pkg::*;

  localparam string GATE_NAME = "tb_aligner_gate";
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int LANES = CFG.decode_w;
  localparam int INST_W = $bits(wh_inst_t);

  `include "wh_gate_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  // The netlist carries the instruction lanes as one vector, lane 0 at the top.
  wh_flush_t flush;
  logic [XLEN-1:0] hi_tval;
  logic xlate_on;
  logic fpkt_valid;
  logic fpkt_ready;
  wh_fetch_pkt_t fpkt;
  logic [LANES-1:0] inst_valid;
  logic [LANES*INST_W-1:0] inst;
  logic inst_ready;
  logic pd_redirect_valid;
  wh_pd_redirect_t pd_redirect;
  logic pd_valid;
  wh_ftq_ptr_t pd_ptr;
  wh_pd_info_t pd;
  logic holds_parcel;

  wh_aligner dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .hi_tval(hi_tval),
      .xlate_on(xlate_on),
      .fpkt_valid(fpkt_valid),
      .fpkt_ready(fpkt_ready),
      .fpkt(fpkt),
      .inst_valid(inst_valid),
      .inst(inst),
      .inst_ready(inst_ready),
      .pd_redirect_valid(pd_redirect_valid),
      .pd_redirect(pd_redirect),
      .pd_valid(pd_valid),
      .pd_ptr(pd_ptr),
      .pd(pd),
      .holds_parcel(holds_parcel)
  );

  // ---------------------------------------------------------------------------
  // IDLE INPUTS
  // ---------------------------------------------------------------------------
  initial begin
    flush = '0;
    hi_tval = '0;
    xlate_on = 1'b0;
    fpkt_valid = 1'b0;
    fpkt = '0;
    inst_ready = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Every valid, the ready and the parcel flag must be known from the reset
  // edge on, and a payload whenever its valid is high.
  always @(negedge clk) begin
    if (checking) begin
      check_known("fpkt_ready", $isunknown(fpkt_ready));
      check_known("inst_valid", $isunknown(inst_valid));
      check_known("pd_redirect_valid", $isunknown(pd_redirect_valid));
      check_known("pd_valid", $isunknown(pd_valid));
      check_known("holds_parcel", $isunknown(holds_parcel));
      for (int lane = 0; lane < LANES; lane++) begin
        if (inst_valid[lane] === 1'b1)
          check_known("inst", $isunknown(inst[(LANES-1-lane)*INST_W+:INST_W]));
      end
      if (pd_redirect_valid === 1'b1) check_known("pd_redirect", $isunknown(pd_redirect));
      if (pd_valid === 1'b1) check_known("pd", $isunknown({pd_ptr, pd}));
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    gate_reset();

    // A full flush from the idle state
    @(negedge clk) begin
      flush.valid = 1'b1;
      flush.all   = 1'b1;
    end
    @(negedge clk) flush = '0;
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);
    check_true("fpkt_ready low when idle after reset", fpkt_ready === 1'b1);
    gate_finish("idle after a full flush");
  end
endmodule
