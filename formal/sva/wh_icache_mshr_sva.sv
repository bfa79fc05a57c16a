// Concurrent checks of MSHR line and way ownership and of one burst per ID, bound into wh_icache_mshr.
module wh_icache_mshr_sva #(
    parameter  int unsigned MSHRS  = 16,
    parameter  int unsigned WAYS   = 8,
    parameter  int unsigned SETS   = 128,
    parameter  int unsigned LINE_W = 42,
    localparam int unsigned ID_W   = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned SET_W  = $clog2(SETS),
    localparam int unsigned WAY_W  = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic fence_i,
    input logic alloc_valid,
    input logic [LINE_W-1:0] alloc_line,
    input logic [SET_W-1:0] alloc_set,
    input logic [WAY_W-1:0] alloc_way,
    input logic [ID_W-1:0] free_id,
    input logic ar_fire,
    input logic [ID_W-1:0] ar_fire_id,
    input logic [MSHRS-1:0] outstanding,
    input logic beat_valid,
    input logic [ID_W-1:0] beat_id,
    input logic beat_last,
    input logic fill_wr,
    input logic [SET_W-1:0] fill_set,
    input logic [WAY_W-1:0] fill_way,
    input logic fill_ins,
    input logic [LINE_W-1:0] fill_line,
    input logic [MSHRS-1:0] busy_q,
    input logic [MSHRS-1:0] stale_q
);

  // ---------------------------------------------------------------------------
  // RESERVATION RECORD
  // ---------------------------------------------------------------------------
  logic [MSHRS-1:0][ SET_W-1:0] res_set_q;
  logic [MSHRS-1:0][ WAY_W-1:0] res_way_q;
  logic [MSHRS-1:0][LINE_W-1:0] res_line_q;

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      res_set_q[free_id]  <= alloc_set;
      res_way_q[free_id]  <= alloc_way;
      res_line_q[free_id] <= alloc_line;
    end
  end

  logic unique_lines;
  logic unique_lines_fresh;
  logic unique_ways;

  always_comb begin
    unique_lines = 1'b1;
    unique_lines_fresh = 1'b1;
    unique_ways = 1'b1;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = i + 1; j < MSHRS; j++) begin
        if (busy_q[i] && busy_q[j]) begin
          if (res_line_q[i] == res_line_q[j]) begin
            unique_lines = 1'b0;
            if (!stale_q[i] && !stale_q[j]) unique_lines_fresh = 1'b0;
          end
          if (res_set_q[i] == res_set_q[j] && res_way_q[i] == res_way_q[j]) unique_ways = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  sva_mshr_unique_lines_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) unique_lines_fresh);
  sva_mshr_unique_lines :
  assert property (@(posedge clk) disable iff (!rst_n) unique_lines);
  sva_mshr_unique_ways :
  assert property (@(posedge clk) disable iff (!rst_n) unique_ways);
  sva_mshr_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !busy_q[free_id]);
  sva_mshr_fill_way :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_wr |-> busy_q[beat_id] && !stale_q[beat_id] && !fence_i &&
        fill_set == res_set_q[beat_id] && fill_way == res_way_q[beat_id]);
  sva_mshr_fill_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_ins |-> beat_last && fill_line == res_line_q[beat_id]);
  sva_mshr_one_burst_per_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_fire |-> busy_q[ar_fire_id] && !outstanding[ar_fire_id]);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wh_icache_mshr wh_icache_mshr_sva #(
    .MSHRS (MSHRS),
    .WAYS  (WAYS),
    .SETS  (SETS),
    .LINE_W(LINE_W)
) u_icache_mshr_sva (.*);
