// Reset of the routed micro-op queue netlist from unknown register values.
module tb_uop_queue_gate;
  import wh_pkg::*;

  localparam string GATE_NAME = "tb_uop_queue_gate";
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int WR_W = CFG.decode_w;
  localparam int RD_W = CFG.deliver_w;
  localparam int UOP_W = $bits(wh_uop_t);
  localparam int FEED_CYCLES = 24;
  localparam logic [VA_W-1:0] BOOT_PC = VA_W'(64'h8000_0000);

  `include "wh_gate_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  // The netlist carries the lanes as one vector, lane 0 at the top.
  wh_flush_t flush;
  logic [WR_W-1:0] wr_valid;
  wh_uop_t wr_lane[WR_W];
  logic [WR_W*UOP_W-1:0] wr_uop;
  logic wr_ready;
  logic wr_fire;
  logic [3:0] wr_written;
  wh_ftq_ptr_t wr_last_ptr;
  logic [BLOCK_OFF_W:0] wr_last_end;
  logic [RD_W-1:0] deliver_valid;
  logic [RD_W*UOP_W-1:0] deliver_uop;
  logic deliver_ready;
  logic room;
  logic deliver_fire;

  always_comb begin
    for (int lane = 0; lane < WR_W; lane++) wr_uop[(WR_W-1-lane)*UOP_W+:UOP_W] = wr_lane[lane];
  end

  wh_uop_queue dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .wr_valid(wr_valid),
      .wr_uop(wr_uop),
      .wr_ready(wr_ready),
      .wr_fire(wr_fire),
      .wr_written(wr_written),
      .wr_last_ptr(wr_last_ptr),
      .wr_last_end(wr_last_end),
      .deliver_valid(deliver_valid),
      .deliver_uop(deliver_uop),
      .deliver_ready(deliver_ready),
      .room(room),
      .deliver_fire(deliver_fire)
  );

  // ---------------------------------------------------------------------------
  // IDLE INPUTS
  // ---------------------------------------------------------------------------
  initial begin
    flush = '0;
    wr_valid = '0;
    for (int lane = 0; lane < WR_W; lane++) wr_lane[lane] = '0;
    deliver_ready = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // The valids, readies, fire pulses and the write count must be known from
  // the reset edge on, and a micro-op whenever its valid is high.
  int delivered = 0;

  always @(negedge clk) begin
    if (checking) begin
      check_known("wr_ready", $isunknown(wr_ready));
      check_known("wr_fire", $isunknown(wr_fire));
      check_known("wr_written", $isunknown(wr_written));
      check_known("deliver_valid", $isunknown(deliver_valid));
      check_known("deliver_fire", $isunknown(deliver_fire));
      check_known("room", $isunknown(room));
      if (wr_fire === 1'b1) check_known("wr_last", $isunknown({wr_last_ptr, wr_last_end}));
      for (int lane = 0; lane < RD_W; lane++) begin
        if (deliver_valid[lane] === 1'b1) begin
          check_known("deliver_uop", $isunknown(deliver_uop[(RD_W-1-lane)*UOP_W+:UOP_W]));
          delivered++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // After the idle run, rows of known micro-ops are written while delivery
  // runs, then a full flush empties the queue.
  initial begin
    gate_reset();

    for (int row = 0; row < FEED_CYCLES; row++) begin
      @(negedge clk) begin
        wr_valid = '1;
        for (int lane = 0; lane < WR_W; lane++) begin
          wr_lane[lane] = '0;
          wr_lane[lane].pc = BOOT_PC + VA_W'(4 * (row * WR_W + lane));
          wr_lane[lane].ftq_ptr = wh_ftq_ptr_t'(row);
          wr_lane[lane].ftq_off = BLOCK_OFF_W'(4 * lane);
          wr_lane[lane].len = 4'd4;
          wr_lane[lane].pred_npc = wr_lane[lane].pc + VA_W'(4);
        end
      end
      while (wr_ready !== 1'b1) @(negedge clk);
    end
    @(negedge clk) wr_valid = '0;
    repeat (4) @(posedge clk);

    @(negedge clk) begin
      flush.valid = 1'b1;
      flush.all   = 1'b1;
    end
    @(negedge clk) flush = '0;
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);
    check_true("no micro-op delivered after reset", delivered != 0);
    gate_finish($sformatf("%0d micro-ops delivered", delivered));
  end
endmodule
