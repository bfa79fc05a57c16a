// Formal harness of the micro-op cache line build and arrays for I-cache line drops between the read and the install.
module wh_uop_cache_build_formal
  import wh_pkg::*;
  import wh_uop_cache_pkg::*;
#(
    parameter int unsigned SETS = 2,
    parameter int unsigned WAYS = 2,
    parameter int unsigned DROP_HIST = 3,
    localparam int unsigned SET_W = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,
    input wh_flush_t flush,
    input logic fence_i,
    input logic uc_en,
    input wh_ic_inval_t [1:0] ic_inval,
    input logic info_valid,
    input wh_ftq_ptr_t info_ptr,
    input logic [PPN_W-1:0] info_ppn,
    input logic info_ok,
    input logic info_hit,
    input logic [BLOCK_OFF_W-1:0] info_len,
    input logic in_valid,
    input wh_uop_t in_uop_in,
    input logic uc_wr,
    input logic touch_valid,
    input logic [SET_W-1:0] chk_set,
    input logic [1:0] clr_ways_valid,
    input logic [1:0][SET_W-1:0] clr_ways_set,
    input logic [1:0][WAYS-1:0] clr_ways,
    input wh_ftq_ptr_t watch_ptr,
    input logic [VA_W-1:0] watch_pc,
    input logic [31:0] watch_instr
);

  // ---------------------------------------------------------------------------
  // REDUCED CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam wh_cfg_t CFG = '{
      fetch_bytes: 16,
      decode_w: 1,
      deliver_w: 4,
      ic_sets: 128,
      ic_ways: 4,
      mshrs: 8,
      pf_mshr_cap: 4,
      uc_sets: SETS,
      uc_ways: WAYS,
      uc_line_uops: UC_SLOTS,
      btb_sets: 512,
      btb_ways: 4,
      ubtb_entries: 64,
      bim_entries: 4096,
      tage_tables: 4,
      tage_entries: 512,
      tage_max_hist: 256,
      ittage_tables: 4,
      ittage_entries: 128,
      ras_entries: 16,
      shadow_entries: 128,
      shadow_scan: 4,
      cgp_entries: 512,
      cgp_ways: 4,
      ftq_entries: 24,
      itlb_entries: 32,
      uopq_entries: 16
  };
  localparam int unsigned TAG_W = PA_W - SET_W - 1;
  localparam int unsigned SLOT_W = $bits(uc_slot_t);
  localparam int unsigned DATA_W = $bits(uc_head_t) + UC_SLOTS * SLOT_W;
  localparam int unsigned IC_SET_W = $clog2(CFG.ic_sets);

  // ---------------------------------------------------------------------------
  // DESIGN UNDER TEST
  // ---------------------------------------------------------------------------
  wh_uop_t in_uop[1];
  logic line_valid;
  logic [SET_W-1:0] line_set;
  logic [TAG_W-1:0] line_tag;
  logic [DATA_W-1:0] line_data;
  logic [3:0] clr_set_valid;
  logic [3:0][SET_W-1:0] clr_set;

  assign in_uop[0] = in_uop_in;

  wh_uop_cache_build #(
      .CFG(CFG),
      .IN_W(1),
      .DROP_HIST(DROP_HIST)
  ) u_build (
      .clk(clk),
      .rst_n(rst_n),
      .en(uc_en),
      .flush(flush),
      .fence_i(fence_i),
      .ic_inval(ic_inval),
      .info_valid(info_valid),
      .info_ptr(info_ptr),
      .info_ppn(info_ppn),
      .info_ok(info_ok),
      .info_hit(info_hit),
      .info_len(info_len),
      .in_valid(in_valid),
      .in_uop(in_uop),
      .uc_wr(uc_wr),
      .line_valid(line_valid),
      .line_set(line_set),
      .line_tag(line_tag),
      .line_data(line_data),
      .wr_last_len(),
      .wr_last_len_ok(),
      .first_valid(),
      .first_idx(),
      .first_in()
  );

  // The unit clears an I-cache line's own set and the one before.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      clr_set_valid[2*i] = ic_inval[i].valid;
      clr_set_valid[2*i+1] = ic_inval[i].valid;
      clr_set[2*i] = ic_inval[i].set[SET_W-1:0];
      clr_set[2*i+1] = ic_inval[i].set[SET_W-1:0] - SET_W'(1);
    end
  end

  wh_uop_cache_array #(
      .SETS  (SETS),
      .WAYS  (WAYS),
      .TAG_W (TAG_W),
      .DATA_W(DATA_W)
  ) u_array (
      .clk(clk),
      .rst_n(rst_n),
      .tag_re(1'b0),
      .tag_set('0),
      .tag_set_valid(),
      .tag_rd(),
      .tag_perr(),
      .data_re(1'b0),
      .data_way_re('0),
      .data_set('0),
      .data_way('0),
      .data_rd(),
      .chk_set(chk_set),
      .chk_valid(),
      .touch_valid(touch_valid),
      .touch_way('0),
      .wr_valid(line_valid),
      .wr_set(line_set),
      .wr_tag(line_tag),
      .wr_data(line_data),
      .wr_done(),
      .wr_done_set(),
      .clr_all(fence_i),
      .clr_set_valid(clr_set_valid),
      .clr_set(clr_set),
      .clr_ways_valid(clr_ways_valid),
      .clr_ways_set(clr_ways_set),
      .clr_ways(clr_ways)
  );

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb if (init) assume (!rst_n);

  // Recovery sends FENCE.I with a backend flush.
  always_comb assume (!fence_i || (flush.valid && flush.all && flush.src == FL_BACKEND));

  // One watched micro-op: block, address and instruction are chosen freely
  // at the start and held. Every micro-op with the watched instruction is
  // the watched one, so a line that holds the instruction was built from it.
  wh_ftq_ptr_t w_ptr_q;
  logic [VA_W-1:0] w_pc_q;
  logic [31:0] w_instr_q;

  always_ff @(posedge clk) begin
    if (init) begin
      w_ptr_q <= watch_ptr;
      w_pc_q <= watch_pc;
      w_instr_q <= watch_instr;
    end
  end

  // The watched block is read by the I-cache after its lookup (F2 follows
  // U1), and its micro-ops reach the build any time later, until a flush
  // drops the block. The aligner and decoder hold them meanwhile.
  logic w_armed_q;
  logic w_dropped_q;  // a line the micro-op touches was dropped since the lookup
  logic w_lookup;
  logic w_kill;
  logic w_drop_now;
  logic [IC_SET_W-1:0] w_line;

  assign w_line = w_pc_q[LINE_OFF_W+:IC_SET_W];
  assign w_lookup = info_valid && !flush.valid && info_ptr == w_ptr_q;
  assign w_kill = flush.valid && (fence_i || !ftq_older(w_ptr_q, flush.ptr));

  always_comb begin
    w_drop_now = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (ic_inval[i].valid && (ic_inval[i].set[IC_SET_W-1:0] == w_line ||
                                ic_inval[i].set[IC_SET_W-1:0] == IC_SET_W'(w_line + 1'b1))) begin
        w_drop_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init || !rst_n) begin
      w_armed_q   <= 1'b0;
      w_dropped_q <= 1'b0;
    end else if (w_kill) begin
      w_armed_q   <= 1'b0;
      w_dropped_q <= w_dropped_q || w_drop_now;
    end else if (w_lookup && !w_armed_q) begin
      w_armed_q   <= 1'b1;
      w_dropped_q <= w_drop_now;
    end else begin
      w_dropped_q <= w_dropped_q || w_drop_now;
    end
  end

  always_comb begin
    if (!init && in_valid && in_uop_in.instr == w_instr_q) begin
      assume (w_armed_q && wh_ftq_ptr_t'(in_uop_in.ftq_ptr) == w_ptr_q && in_uop_in.pc == w_pc_q);
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic install_watched;
  logic live_q;  // out of reset for a cycle
  logic fence_q;
  logic cleared_left;
  logic [3:0] clr_valid_q;
  logic [3:0][SET_W-1:0] clr_set_q;

  always_comb begin
    uc_head_t head;
    uc_slot_t slot;
    head = u_array.ins_data_q[DATA_W-1-:$bits(uc_head_t)];
    install_watched = 1'b0;
    for (int i = 0; i < UC_SLOTS; i++) begin
      slot = u_array.ins_data_q[i*SLOT_W+:SLOT_W];
      if (SLOT_CNT_W'(i) < head.cnt && slot.uop.instr == w_instr_q) begin
        install_watched = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    live_q <= rst_n && !init;
    fence_q <= fence_i;
    clr_valid_q <= clr_set_valid;
    clr_set_q <= clr_set;
  end

  always_comb begin
    cleared_left = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (clr_valid_q[i] && u_array.valid_q[clr_set_q[i]] != '0) begin
        cleared_left = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && !init) begin
      // A line built from the watched micro-op never installs once a line it
      // touches was dropped after its block's lookup. A drop in the cycle of
      // the install clears the set (below).
      assert (!(u_array.ins_valid_q && install_watched && w_dropped_q));

      // A dropped line's sets hold no line in the next cycle.
      if (live_q) begin
        assert (!cleared_left);
      end

      // Nothing built before a FENCE.I is left after it.
      if (fence_q && live_q) begin
        assert (u_array.valid_q == '0);
        assert (!u_array.ins_valid_q);
        assert (u_build.stage_valid_q == '0 && u_build.prep_valid_q == '0);
        assert (!u_build.buf_open_q && u_build.out_valid_q == '0);
      end
    end
  end

endmodule
