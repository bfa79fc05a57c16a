// Accuracy throttle of call-graph prefetch: the number of MSHRs it may hold.
module wh_cgp_throttle #(
    parameter  int unsigned CAP   = 8,
    localparam int unsigned CAP_W = 5,
    localparam int unsigned CNT_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Outcomes of call-graph lines
    input logic used,
    input logic unused,

    // Settings
    input logic [CNT_W-1:0] window,
    input logic [CNT_W-1:0] level_hi,
    input logic [CNT_W-1:0] level_lo,
    input logic [CAP_W-1:0] cap_setting,

    output logic [CAP_W-1:0] pf_cap
);

  // ---------------------------------------------------------------------------
  // WINDOW
  // ---------------------------------------------------------------------------
  // A window closes once it has seen `window` outcomes, used or unused. A
  // window of zero acts as one.
  logic [CNT_W-1:0] seen_q;
  logic [CNT_W-1:0] used_q;
  logic [CNT_W:0] seen_next;
  logic [CNT_W:0] used_next;
  logic [CNT_W:0] limit;
  logic close;

  assign seen_next = {1'b0, seen_q} + (CNT_W + 1)'(used) + (CNT_W + 1)'(unused);
  assign used_next = {1'b0, used_q} + (CNT_W + 1)'(used);
  assign limit = (window == '0) ? (CNT_W + 1)'(1) : {1'b0, window};
  assign close = seen_next >= limit;

  // ---------------------------------------------------------------------------
  // ALLOWANCE
  // ---------------------------------------------------------------------------
  // The floor is one MSHR, so some prefetches always issue and the next
  // window can measure accuracy again.
  logic [CAP_W-1:0] allow_q;
  logic raise;
  logic lower;

  assign raise = close && (used_next >= {1'b0, level_hi}) && (32'(allow_q) < CAP);
  assign lower = close && (used_next < {1'b0, level_lo}) && (allow_q > CAP_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q  <= '0;
      used_q  <= '0;
      allow_q <= CAP_W'(CAP);
    end else begin
      if (close) begin
        seen_q <= '0;
        used_q <= '0;
      end else begin
        seen_q <= seen_next[CNT_W-1:0];
        used_q <= used_next[CNT_W-1:0];
      end
      if (raise) begin
        allow_q <= allow_q + CAP_W'(1);
      end else if (lower) begin
        allow_q <= allow_q - CAP_W'(1);
      end
    end
  end

  assign pf_cap = (cap_setting < allow_q) ? cap_setting : allow_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  initial begin
    assert (CAP >= 1 && CAP < (1 << CAP_W))
    else $error("throttle cap out of range");
  end

  a_allow_floor :
  assert property (@(posedge clk) disable iff (in_reset) allow_q >= CAP_W'(1));
  a_allow_cap :
  assert property (@(posedge clk) disable iff (in_reset) 32'(allow_q) <= CAP);
  a_step_one :
  assert property (@(posedge clk) disable iff (in_reset)
    allow_q == $past(allow_q) || allow_q == $past(allow_q) + 1 || allow_q == $past(allow_q) - 1);
`endif

endmodule
