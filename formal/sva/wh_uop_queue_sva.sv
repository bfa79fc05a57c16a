// Concurrent checks that the micro-op queue delivers every kept micro-op once and in order, bound into wh_uop_queue.
module wh_uop_queue_sva
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter int unsigned WR_W = CFG.decode_w,
    parameter type uop_t = wh_uop_t
) (
    input logic clk,
    input logic rst_n,
    input wh_flush_t flush,
    input logic [WR_W-1:0] wr_valid,
    input uop_t wr_uop[WR_W],
    input logic wr_ready,
    input logic wr_fire,
    input wh_ftq_ptr_t wr_last_ptr,
    input logic [BLOCK_OFF_W:0] wr_last_end,
    input logic [CFG.deliver_w-1:0] deliver_valid,
    input uop_t deliver_uop[CFG.deliver_w],
    input logic deliver_ready,
    input logic room,
    input logic deliver_fire
);

  localparam int unsigned DEPTH = CFG.uopq_entries;
  localparam int unsigned DELIVER_W = CFG.deliver_w;
  localparam int unsigned POS_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1) + 1;

  typedef logic [CNT_W-1:0] cnt_t;

  // ---------------------------------------------------------------------------
  // REFERENCE QUEUE
  // ---------------------------------------------------------------------------
  // Kept slots: valid and not dropped by a partial flush, nor behind one that is
  logic flush_all;
  logic [WR_W-1:0] keep;
  cnt_t keep_count;
  logic write;
  logic take;
  cnt_t group;
  cnt_t count_q;
  logic [POS_W-1:0] head_q;
  uop_t ref_q[DEPTH];

  assign flush_all = flush.valid && flush.all;

  always_comb begin
    logic run;
    run = 1'b1;
    keep_count = '0;
    for (int j = 0; j < WR_W; j++) begin
      run = run && wr_valid[j] &&
          !(flush.valid && !flush.all && !ftq_older(wh_ftq_ptr_t'(wr_uop[j].ftq_ptr), flush.ptr));
      keep[j] = run;
      if (run) keep_count = cnt_t'(j + 1);
    end
  end

  // The write report names the last micro-op offered, before the flush.
  wh_ftq_ptr_t last_ptr;
  logic [BLOCK_OFF_W:0] last_end;

  always_comb begin
    last_ptr = '0;
    last_end = '0;
    for (int j = 0; j < WR_W; j++) begin
      if (wr_valid[j]) begin
        last_ptr = wh_ftq_ptr_t'(wr_uop[j].ftq_ptr);
        last_end = {1'b0, wr_uop[j].ftq_off} + (BLOCK_OFF_W + 1)'(wr_uop[j].len);
      end
    end
  end

  assign write = keep[0] && (cnt_t'(DEPTH) - count_q >= cnt_t'(WR_W)) && !flush_all;
  assign group = (count_q > cnt_t'(DELIVER_W)) ? cnt_t'(DELIVER_W) : count_q;
  assign take  = count_q != '0 && deliver_ready && !flush_all;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      head_q  <= '0;
    end else if (flush_all) begin
      count_q <= '0;
      head_q  <= '0;
    end else begin
      count_q <= count_q + (write ? keep_count : '0) - (take ? group : '0);
      head_q  <= head_q + (take ? POS_W'(group) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      for (int j = 0; j < WR_W; j++) begin
        if (keep[j]) ref_q[POS_W'(head_q+POS_W'(count_q)+POS_W'(j))] <= wr_uop[j];
      end
    end
  end

  logic [DELIVER_W-1:0] slot_ok;
  logic [DELIVER_W-1:0] valid_expect;

  always_comb begin
    for (int s = 0; s < DELIVER_W; s++) begin
      valid_expect[s] = count_q > cnt_t'(s);
      slot_ok[s] = !valid_expect[s] || deliver_uop[s] == ref_q[POS_W'(head_q+POS_W'(s))];
    end
  end

  // Previous cycle's first slots, kept in flops because arrays of structs
  // cannot be sampled by $past in every simulator
  uop_t wr_first_q;
  uop_t deliver_first_q;
  always_ff @(posedge clk) begin
    wr_first_q <= wr_uop[0];
    deliver_first_q <= deliver_uop[0];
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */

  // Count and full
  sva_uopq_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) deliver_valid == valid_expect);
  sva_uopq_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_ready == (cnt_t'(DEPTH) - count_q >= cnt_t'(WR_W)) && room == wr_ready);
  sva_uopq_write_fire :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire == (wr_valid[0] && wr_ready));
  sva_uopq_write_report :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_fire |-> wr_last_ptr == last_ptr && wr_last_end == last_end);
  sva_uopq_deliver_fire :
  assert property (@(posedge clk) disable iff (!rst_n) deliver_fire == take);
  sva_uopq_no_transfer_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_all |-> !deliver_fire);

  // Every presented micro-op is the next one owed, so none is lost,
  // duplicated or reordered
  sva_uopq_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) deliver_valid[0] |-> &slot_ok);
  sva_uopq_visible_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    write && count_q == '0 |=> deliver_valid[0] && deliver_uop[0] == wr_first_q);
  sva_uopq_group_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    deliver_valid[0] && !deliver_ready && !flush_all |=> deliver_valid[0] &&
        deliver_uop[0] == deliver_first_q);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wh_uop_queue wh_uop_queue_sva #(
    .CFG  (CFG),
    .WR_W (WR_W),
    .uop_t(uop_t)
) u_uop_queue_sva (.*);
