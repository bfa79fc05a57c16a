// Concurrent checks that the call-graph prefetcher is quiet while disabled and keeps nothing walked across a flush, bound into wh_cgp.
module wh_cgp_sva
  import wh_pkg::*;
#(
    parameter int unsigned FQ_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic fence_i,
    // Only whether a flush empties the walker matters here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_flush_t flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cgp_valid,
    input logic out_valid_q,
    input logic [FQ_W-1:0] fq_cnt_q,
    input logic walk_rd_req,
    input logic ras_rd_valid
);

  logic emptied;
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;

  assign in_reset = !rst_n;
  assign emptied  = fence_i || (flush.valid && flush.all && flush.src == FL_BACKEND) || !enable;

  sva_disabled_quiet :
  assert property (@(posedge clk) disable iff (in_reset) !enable |-> !cgp_valid);

  // A backend redirect, FENCE.I or a disable leaves no request, footprint,
  // walk step or frame read from before it.
  sva_emptied :
  assert property (@(posedge clk) disable iff (in_reset)
    emptied |=> !out_valid_q && fq_cnt_q == '0 && !walk_rd_req && !ras_rd_valid);

endmodule

bind wh_cgp wh_cgp_sva #(.FQ_W(FQ_W)) u_cgp_sva (.*);
