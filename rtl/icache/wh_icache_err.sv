// I-cache error-event queue: several events may arrive in a cycle, one leaves per cycle.
module wh_icache_err
  import wh_pkg::*;
#(
    parameter  int unsigned NIN   = 3,
    parameter  int unsigned DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  wh_err_t [NIN-1:0] ev,
    output wh_err_t           err,
    output logic              overflow  // an event was lost to a full queue
);

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  wh_err_t [DEPTH-1:0] slot_q;
  logic [PTR_W-1:0] rd_q;
  logic [PTR_W-1:0] wr_q;
  logic [CNT_W-1:0] cnt_q;

  // ---------------------------------------------------------------------------
  // PUSH AND POP
  // ---------------------------------------------------------------------------
  // Events take consecutive slots in port order; those that do not fit are
  // dropped and flagged.
  logic pop;
  logic [CNT_W-1:0] room;
  logic [NIN-1:0] keep;
  logic [NIN-1:0][PTR_W-1:0] where;
  logic [CNT_W-1:0] pushed;

  assign pop  = cnt_q != '0;
  assign room = CNT_W'(DEPTH) - cnt_q + CNT_W'(pop);

  always_comb begin
    pushed   = '0;
    overflow = 1'b0;
    for (int i = 0; i < NIN; i++) begin
      keep[i]  = 1'b0;
      where[i] = wr_q + PTR_W'(pushed);
      if (ev[i].valid) begin
        if (pushed < room) begin
          keep[i] = 1'b1;
          pushed  = pushed + CNT_W'(1);
        end else begin
          overflow = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q  <= '0;
      wr_q  <= '0;
      cnt_q <= '0;
      err   <= '0;
    end else begin
      rd_q  <= rd_q + PTR_W'(pop);
      wr_q  <= wr_q + PTR_W'(pushed);
      cnt_q <= cnt_q - CNT_W'(pop) + pushed;
      err   <= pop ? slot_q[rd_q] : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NIN; i++) begin
      if (keep[i]) begin
        slot_q[where[i]] <= ev[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  initial begin
    assert ((DEPTH & (DEPTH - 1)) == 0)
    else $error("error queue depth must be a power of two");
  end
  a_count_range :
  assert property (@(posedge clk) disable iff (in_reset) cnt_q <= CNT_W'(DEPTH));
  a_pop_valid :
  assert property (@(posedge clk) disable iff (in_reset) pop |-> slot_q[rd_q].valid);
`endif

endmodule
