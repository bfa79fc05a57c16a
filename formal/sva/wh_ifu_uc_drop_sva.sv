// Counts micro-ops that reach the micro-op cache line build after their I-cache line was dropped, bound into the top level.
module wh_ifu_uc_drop_sva
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter type uop_t = wh_uop_t,
    localparam int unsigned IC_SET_W = $clog2(CFG.ic_sets),
    localparam int unsigned PTRS = 2 ** $bits(wh_ftq_ptr_t)
) (
    input logic clk,
    input logic rst_n,
    input logic fpkt_valid,
    input logic fpkt_ready,
    input wh_ftq_ptr_t fpkt_ptr,
    input wh_ic_inval_t [1:0] ic_inval,
    input logic uc_en,
    input logic ic_wr_en,
    input logic uq_ready,
    input logic [CFG.decode_w-1:0] dec_valid,
    input uop_t dec_uop[CFG.decode_w]
);

  // Cycle in which each block left the I-cache, and of each set's last drop.
  // A block's bytes were read at F2 in that cycle or before it.
  longint unsigned cycle;
  longint unsigned read_cycle[PTRS];
  longint unsigned drop_cycle[2**IC_SET_W];
  bit drop_seen[2**IC_SET_W];
  bit drop_parity[2**IC_SET_W];  // the last drop was a parity invalidation, else a fill's victim
  int unsigned fill_count;
  int unsigned parity_count;
  int unsigned fill_min;
  int unsigned parity_min;
  longint unsigned wait_min;  // cycles from leaving the I-cache to the build
  longint unsigned wait_max;
  logic [CFG.decode_w-1:0] hit_now;
  logic [CFG.decode_w-1:0] hit_parity;

  initial begin
    fill_count = 0;
    parity_count = 0;
    wait_min = '1;
    wait_max = 0;
    if (!$value$plusargs("uc_drop_fill_min=%d", fill_min)) fill_min = 0;
    if (!$value$plusargs("uc_drop_parity_min=%d", parity_min)) parity_min = 0;
  end

  // MICRO-OPS TAKEN BY THE LINE BUILD
  always_comb begin
    for (int j = 0; j < CFG.decode_w; j++) begin
      logic [IC_SET_W-1:0] line;
      wh_ftq_ptr_t ptr;
      line = dec_uop[j].pc[LINE_OFF_W+:IC_SET_W];
      ptr = wh_ftq_ptr_t'(dec_uop[j].ftq_ptr);
      hit_now[j] = uc_en && ic_wr_en && uq_ready && dec_valid[j] && drop_seen[line] &&
          drop_cycle[line] >= read_cycle[ptr];
      hit_parity[j] = hit_now[j] && drop_parity[line];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int s = 0; s < 2 ** IC_SET_W; s++) drop_seen[s] <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (fpkt_valid && fpkt_ready) begin
        read_cycle[fpkt_ptr] <= cycle;
      end
      // Port 0 reports a fill's victim and port 1 a parity invalidation.
      for (int i = 0; i < 2; i++) begin
        if (ic_inval[i].valid) begin
          drop_seen[ic_inval[i].set[IC_SET_W-1:0]] <= 1'b1;
          drop_cycle[ic_inval[i].set[IC_SET_W-1:0]] <= cycle;
          drop_parity[ic_inval[i].set[IC_SET_W-1:0]] <= i == 1;
        end
      end
      fill_count <= fill_count + $countones(hit_now & ~hit_parity);
      parity_count <= parity_count + $countones(hit_parity);
    end
  end

  // WAIT BETWEEN THE I-CACHE AND THE BUILD
  always @(posedge clk) begin
    if (rst_n) begin
      for (int j = 0; j < CFG.decode_w; j++) begin
        if (uc_en && ic_wr_en && uq_ready && dec_valid[j]) begin
          longint unsigned wait_cycles;
          wait_cycles = cycle - read_cycle[wh_ftq_ptr_t'(dec_uop[j].ftq_ptr)];
          if (wait_cycles < wait_min) wait_min = wait_cycles;
          if (wait_cycles > wait_max) wait_max = wait_cycles;
        end
      end
    end
  end

  sva_drop_in_flight_fill_seen :
  cover property (@(posedge clk) disable iff (!rst_n) (hit_now & ~hit_parity) != '0);
  sva_drop_in_flight_parity_seen :
  cover property (@(posedge clk) disable iff (!rst_n) hit_parity != '0);

  final begin
    $display("measure: uc_read_to_build_min %0d", wait_min);
    $display("measure: uc_read_to_build_max %0d", wait_max);
    $display("measure: uc_drop_in_flight_fill %0d", fill_count);
    $display("measure: uc_drop_in_flight_parity %0d", parity_count);
    if (fill_count < fill_min) begin
      $display("ERROR: %0d micro-ops reached the line build after a fill evicted their I-cache line, fewer than %0d",
               fill_count, fill_min);
    end
    if (parity_count < parity_min) begin
      $display("ERROR: %0d micro-ops reached the line build after a parity error dropped their I-cache line, fewer than %0d",
               parity_count, parity_min);
    end
  end

endmodule

bind wh_ifu wh_ifu_uc_drop_sva #(
    .CFG  (CFG),
    .uop_t(uop_t)
) u_ifu_uc_drop_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .fpkt_valid(fpkt_valid),
    .fpkt_ready(fpkt_ready),
    .fpkt_ptr(fpkt.ptr),
    .ic_inval(ic_uc_inval),
    .uc_en(settings.uc_en),
    .ic_wr_en(uc_ic_wr_en),
    .uq_ready(uq_wr_ready),
    .dec_valid(dec_valid),
    .dec_uop(dec_uop)
);
