// Concurrent checks that nothing cached before a FENCE.I or an I-cache line drop is delivered or installed, bound into the micro-op cache.
module wh_uop_cache_sva
  import wh_pkg::*;
  import wh_uop_cache_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    localparam int unsigned SET_W = $clog2(CFG.uc_sets),
    localparam int unsigned WAYS = CFG.uc_ways
) (
    input logic clk,
    input logic rst_n,
    input wh_flush_t flush,
    input logic fence_i,
    input wh_ic_inval_t [1:0] ic_inval,
    input logic [WAYS-1:0] tag_set_valid,
    input logic [WAYS-1:0] chk_valid,
    input logic u1_valid,
    input uc_u2_t u2,
    input logic u3_valid,
    input logic line_valid,
    input logic line_written,
    input logic [SET_W-1:0] line_written_set
);

  localparam int unsigned HIST = 4;  // cycles from a drop to the last install it must stop

  // FENCE.I comes with a backend flush.
  logic fence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_q <= 1'b0;
    end else begin
      fence_q <= fence_i && flush.valid && flush.all;
    end
  end

  // I-cache line drops of the last HIST cycles
  logic [HIST-1:0][1:0] drop_valid_q;
  logic [HIST-1:0][1:0][SET_W-1:0] drop_set_q;
  logic install_dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q <= '0;
    end else begin
      drop_valid_q[0] <= {ic_inval[1].valid, ic_inval[0].valid};
      for (int k = 1; k < HIST; k++) begin
        drop_valid_q[k] <= drop_valid_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    drop_set_q[0] <= {ic_inval[1].set[SET_W-1:0], ic_inval[0].set[SET_W-1:0]};
    for (int k = 1; k < HIST; k++) begin
      drop_set_q[k] <= drop_set_q[k-1];
    end
  end

  // A drop clears its own set and the one before.
  always_comb begin
    install_dropped = 1'b0;
    for (int k = 0; k < HIST; k++) begin
      for (int i = 0; i < 2; i++) begin
        if (drop_valid_q[k][i] && (line_written_set == drop_set_q[k][i] ||
                                   line_written_set == SET_W'(drop_set_q[k][i] - SET_W'(1)))) begin
          install_dropped = 1'b1;
        end
      end
    end
  end

  // The cycle after a FENCE.I no set holds a valid line and no lookup, line
  // or install from before it is left, so whatever is delivered later was
  // installed later, from micro-ops the queue took later.
  sva_fence_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_q |-> (tag_set_valid == '0 && chk_valid == '0 && !u1_valid && !u2.valid && !u3_valid &&
                 !line_valid && !line_written));

  // A line built or waiting while its I-cache line was dropped never installs.
  sva_drop_stops_install :
  assert property (@(posedge clk) disable iff (!rst_n) line_written |-> !install_dropped);

endmodule

// Concurrent checks on the valid bits, bound into the micro-op cache arrays.
module wh_uop_cache_array_sva #(
    parameter  int unsigned SETS  = 64,
    parameter  int unsigned WAYS  = 8,
    localparam int unsigned SET_W = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,
    input logic [SETS-1:0][WAYS-1:0] valid_q,
    input logic [3:0] clr_set_valid,
    input logic [3:0][SET_W-1:0] clr_set
);

  logic [3:0] clr_valid_q;
  logic [3:0][SET_W-1:0] clr_set_q;
  logic cleared_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_valid_q <= '0;
    end else begin
      clr_valid_q <= clr_set_valid;
    end
  end

  always_ff @(posedge clk) begin
    clr_set_q <= clr_set;
  end

  always_comb begin
    cleared_left = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (clr_valid_q[i] && valid_q[clr_set_q[i]] != '0) begin
        cleared_left = 1'b1;
      end
    end
  end

  // A set cleared for an I-cache line drop holds no line in the next cycle,
  // even with an install into it in the cycle of the clear.
  sva_drop_clears_set :
  assert property (@(posedge clk) disable iff (!rst_n) !cleared_left);

endmodule

// Concurrent check that a FENCE.I empties the line build, bound into it.
module wh_uop_cache_build_sva #(
    parameter int unsigned IN_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic fence_i,
    input logic [IN_W-1:0] stage_valid_q,
    input logic [IN_W-1:0] prep_valid_q,
    input logic buf_open_q,
    input logic [1:0] out_valid_q
);

  logic fence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_q <= 1'b0;
    end else begin
      fence_q <= fence_i;
    end
  end

  sva_fence_empties_build :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_q |-> (stage_valid_q == '0 && prep_valid_q == '0 && !buf_open_q && out_valid_q == '0));

endmodule

bind wh_uop_cache wh_uop_cache_sva #(.CFG(CFG)) u_uop_cache_sva (.*);
bind wh_uop_cache_array wh_uop_cache_array_sva #(
    .SETS(SETS),
    .WAYS(WAYS)
) u_uop_cache_array_sva (
    .*
);
bind wh_uop_cache_build wh_uop_cache_build_sva #(.IN_W(IN_W)) u_uop_cache_build_sva (.*);
