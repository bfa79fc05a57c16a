// Reset of the routed decoder netlist from unknown register values.
module tb_decoder_gate;
  import wh_pkg::*;

  localparam string GATE_NAME = "tb_decoder_gate";
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int LANES = CFG.decode_w;
  localparam int INST_W = $bits(wh_inst_t);
  localparam int UOP_W = $bits(wh_uop_t);
  localparam int FEED_CYCLES = 16;
  localparam logic [VA_W-1:0] BOOT_PC = VA_W'(64'h8000_0000);
  localparam logic [31:0] ADDI = 32'h0010_8093;  // addi x1, x1, 1

  `include "wh_gate_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  // The netlist carries the lanes as one vector, lane 0 at the top.
  wh_flush_t flush;
  logic [LANES-1:0] inst_valid;
  wh_inst_t inst_lane[LANES];
  logic [LANES*INST_W-1:0] inst;
  logic inst_ready;
  logic [LANES-1:0] uop_valid;
  logic [LANES*UOP_W-1:0] uop;
  logic uop_ready;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) inst[(LANES-1-lane)*INST_W+:INST_W] = inst_lane[lane];
  end

  wh_decoder dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .inst_valid(inst_valid),
      .inst(inst),
      .inst_ready(inst_ready),
      .uop_valid(uop_valid),
      .uop(uop),
      .uop_ready(uop_ready)
  );

  // ---------------------------------------------------------------------------
  // IDLE INPUTS
  // ---------------------------------------------------------------------------
  initial begin
    flush = '0;
    inst_valid = '0;
    for (int lane = 0; lane < LANES; lane++) inst_lane[lane] = '0;
    uop_ready = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // The valids and the ready must be known from the reset edge on, and a
  // micro-op whenever its valid is high.
  int uops = 0;

  always @(negedge clk) begin
    if (checking) begin
      check_known("inst_ready", $isunknown(inst_ready));
      check_known("uop_valid", $isunknown(uop_valid));
      for (int lane = 0; lane < LANES; lane++) begin
        if (uop_valid[lane] === 1'b1) begin
          check_known("uop", $isunknown(uop[(LANES-1-lane)*UOP_W+:UOP_W]));
          uops++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // After the idle run, rows of known instructions follow, one block of
  // LANES instructions a row.
  initial begin
    gate_reset();

    for (int row = 0; row < FEED_CYCLES; row++) begin
      @(negedge clk) begin
        inst_valid = '1;
        for (int lane = 0; lane < LANES; lane++) begin
          inst_lane[lane] = '0;
          inst_lane[lane].pc = BOOT_PC + VA_W'(4 * (row * LANES + lane));
          inst_lane[lane].ptr = wh_ftq_ptr_t'(row);
          inst_lane[lane].off = BLOCK_OFF_W'(4 * lane);
          inst_lane[lane].bits = ADDI;
          inst_lane[lane].last_in_block = lane == LANES - 1;
          inst_lane[lane].pred_npc = inst_lane[lane].pc + VA_W'(4);
        end
      end
      while (inst_ready !== 1'b1) @(negedge clk);
    end
    @(negedge clk) inst_valid = '0;
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);
    check_true("no micro-op after reset", uops != 0);
    gate_finish($sformatf("%0d micro-ops", uops));
  end
endmodule
