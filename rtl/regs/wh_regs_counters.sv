// Event counters of the front end, each with a shadow of its high word for consistent 32-bit reads.
module wh_regs_counters
  import wh_pkg::*;
#(
    parameter  int unsigned WIDTH    = 48,
    localparam int unsigned COUNTERS = 12,
    localparam int unsigned HIGH_W   = WIDTH - 32
) (
    input logic clk,
    input logic rst_n,

    input wh_perf_t perf,
    input logic [COUNTERS-1:0] clear,
    input logic [COUNTERS-1:0] latch,  // low word read: copy the high word to the shadow

    output logic [COUNTERS-1:0][ WIDTH-1:0] count,
    output logic [COUNTERS-1:0][HIGH_W-1:0] shadow
);

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned INC_W = 4;

  // ---------------------------------------------------------------------------
  // INCREMENT STAGE
  // ---------------------------------------------------------------------------
  // Increments are registered so that the 48-bit adds start at a clock edge.
  // A clear also drops the increment waiting in this stage.
  logic [COUNTERS-1:0][INC_W-1:0] inc;
  logic [COUNTERS-1:0][INC_W-1:0] inc_q;

  assign inc[0] = INC_W'(perf.block);
  assign inc[1] = perf.uops_ic;
  assign inc[2] = perf.uops_uc;
  assign inc[3] = INC_W'(perf.demand_miss);
  assign inc[4] = INC_W'(perf.pf_issued);
  assign inc[5] = INC_W'(perf.pf_used);
  assign inc[6] = INC_W'(perf.pf_dropped);
  assign inc[7] = INC_W'(perf.mispredict);
  assign inc[8] = INC_W'(perf.shadow_mismatch);
  assign inc[9] = INC_W'(perf.watchdog);
  assign inc[10] = INC_W'(perf.cgp_issued);
  assign inc[11] = INC_W'(perf.cgp_used);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q <= '0;
    end else begin
      inc_q <= inc;
    end
  end

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    logic [ WIDTH-1:0] value_q;
    logic [HIGH_W-1:0] shadow_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        value_q  <= '0;
        shadow_q <= '0;
      end else if (clear[i]) begin
        value_q  <= '0;
        shadow_q <= '0;
      end else begin
        value_q <= value_q + WIDTH'(inc_q[i]);
        if (latch[i]) begin
          shadow_q <= value_q[WIDTH-1:32];
        end
      end
    end

    assign count[i]  = value_q;
    assign shadow[i] = shadow_q;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_width :
  assert property (@(posedge clk) WIDTH > 32 && WIDTH <= 64);
  a_one_latch :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(latch));
  // Demand misses come two lines a cycle at most, the other flags one.
  a_flag_increments :
  assert property (@(posedge clk) disable iff (!rst_n)
    (inc_q[0] <= 1) && (inc_q[3] <= 2) && (inc_q[9] <= 1));

  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter_check
    a_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
      clear[i] |=> count[i] == '0 && shadow[i] == '0);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
