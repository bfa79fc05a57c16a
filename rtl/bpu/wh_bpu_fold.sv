// Folded global history of one predictor table, advanced by up to five history bits.
module wh_bpu_fold
  import wh_bpu_pkg::*;
#(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned LENGTH = 16,
    localparam int unsigned CNT_W  = $clog2(MAX_HIST_BITS + 1)
) (
    input logic [WIDTH-1:0] fold_in,
    input logic [CNT_W-1:0] n,
    input logic [MAX_HIST_BITS-1:0] bits,  // oldest first
    input logic [MAX_HIST_BITS-1:0] outs,  // bits leaving the window, oldest first
    output logic [WIDTH-1:0] fold_out
);

  localparam int unsigned OUT_POS = LENGTH % WIDTH;

  // Each new bit rotates the fold by one. The bit that reaches age LENGTH
  // then sits at LENGTH mod WIDTH and is cancelled there.
  always_comb begin
    fold_out = fold_in;
    for (int j = 0; j < MAX_HIST_BITS; j++) begin
      if (CNT_W'(j) < n) begin
        fold_out = {fold_out[WIDTH-2:0], fold_out[WIDTH-1]};
        fold_out[0] = fold_out[0] ^ bits[j];
        fold_out[OUT_POS] = fold_out[OUT_POS] ^ outs[j];
      end
    end
  end

endmodule
