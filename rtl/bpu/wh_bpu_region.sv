// Region table holding the upper target bits of far indirect transfers.
module wh_bpu_region
  import wh_pkg::*;
  import wh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read for P1, and every row for P2
    input logic [REGION_W-1:0] p1_idx,
    output logic [TGT_UP_W-1:0] p1_upper,
    output logic [TGT_UP_W-1:0] rows[REGION_N],

    // Training search, allocation on a miss
    input logic [TGT_UP_W-1:0] search_upper,
    output logic [REGION_W-1:0] search_idx,  // hit row, else the row to replace
    input logic alloc_valid  // write search_upper into search_idx
);

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  // Rows are reset so that a slot that names a row never yields an unknown
  // target, even after an upset.
  logic [TGT_UP_W-1:0] upper[REGION_N];
  logic [REGION_N-1:0] valid;
  logic [REGION_W-1:0] replace_ptr;

  assign p1_upper = upper[p1_idx];
  assign rows = upper;

  // ---------------------------------------------------------------------------
  // SEARCH
  // ---------------------------------------------------------------------------
  logic [REGION_N-1:0] match;
  logic [REGION_W-1:0] match_idx;
  logic search_hit;

  always_comb begin
    match_idx = '0;
    for (int i = 0; i < REGION_N; i++) begin
      match[i] = valid[i] && (upper[i] == search_upper);
      if (match[i]) begin
        match_idx = REGION_W'(i);
      end
    end
  end

  assign search_hit = |match;
  assign search_idx = search_hit ? match_idx : replace_ptr;

  // ---------------------------------------------------------------------------
  // ALLOCATION
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < REGION_N; i++) begin
        upper[i] <= '0;
      end
      valid <= '0;
      replace_ptr <= '0;
    end else if (alloc_valid && !search_hit) begin
      upper[replace_ptr] <= search_upper;
      valid[replace_ptr] <= 1'b1;
      replace_ptr <= replace_ptr + REGION_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_match_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
