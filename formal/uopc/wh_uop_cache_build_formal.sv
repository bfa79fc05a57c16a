// Formal harness of the micro-op cache line build for I-cache line drops between the read and the close of a line.
module wh_uop_cache_build_formal
  import wh_pkg::*;
  import wh_uop_cache_pkg::*;
#(
    parameter int unsigned SETS = 2,
    parameter int unsigned INFO_N = 4,
    parameter int unsigned DROP_HIST = 3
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
    input wh_ftq_ptr_t watch_ptr,
    input logic [6:0] watch_line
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
      uc_ways: 2,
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
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = PA_W - SET_W - 1;
  localparam int unsigned DATA_W = $bits(uc_head_t) + UC_SLOTS * $bits(uc_slot_t);
  localparam int unsigned IC_SET_W = $clog2(CFG.ic_sets);

  // ---------------------------------------------------------------------------
  // DESIGN UNDER TEST
  // ---------------------------------------------------------------------------
  wh_uop_t in_uop[1];
  logic line_valid;
  logic [SET_W-1:0] line_set;
  logic [TAG_W-1:0] line_tag;
  logic [DATA_W-1:0] line_data;

  assign in_uop[0] = in_uop_in;

  wh_uop_cache_build #(
      .CFG(CFG),
      .IN_W(1),
      .INFO_N(INFO_N),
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
      .in_offer(in_valid),
      .in_uop(in_uop),
      .uc_wr(uc_wr),
      .line_valid(line_valid),
      .line_set(line_set),
      .line_tag(line_tag),
      .line_data(line_data),
      .line_next_valid(),
      .line_next_set(),
      .ready(),
      .wr_last_len(),
      .wr_last_len_ok(),
      .first_valid(),
      .first_idx(),
      .first_in()
  );

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb if (init) assume (!rst_n);

  // Recovery sends FENCE.I with a backend flush.
  always_comb assume (!fence_i || (flush.valid && flush.all && flush.src == FL_BACKEND));

  // The lookup gives no record of a block that the flush of its cycle drops.
  always_comb assume (!info_valid || !flush.valid || (!flush.all && ftq_older(info_ptr, flush.ptr)));

  // One watched block and one watched I-cache line, chosen freely at the
  // start and held. The I-cache reads a block after its lookup (F2 follows
  // U1), and its micro-ops reach the build any time later, so every drop of
  // the line from the lookup on may hit bytes of the block. The I-cache path
  // takes a block again only after a flush that drops it, so a later lookup
  // starts a new read with nothing of the old one in flight. Micro-ops are
  // otherwise free, also those of the watched block.
  wh_ftq_ptr_t w_ptr_q;
  logic [IC_SET_W-1:0] w_line_q;

  always_ff @(posedge clk) begin
    if (init) begin
      w_ptr_q  <= watch_ptr;
      w_line_q <= watch_line[IC_SET_W-1:0];
    end
  end

  // A micro-op is one or two instructions at a parcel boundary. Code lies in
  // the lowest 8 KB, which spans every I-cache set, and the fields that only
  // go into the line's data are zero, since no check reads them.
  always_comb begin
    assume (!in_uop_in.pc[0] && !in_uop_in.len[0] && in_uop_in.len != '0 && in_uop_in.len <= 4'd8);
    assume (in_uop_in.pc[VA_W-1:LINE_OFF_W+IC_SET_W] == '0 && in_uop_in.target == '0);
    assume (in_uop_in.imm == '0 && in_uop_in.instr == '0 && info_ppn == '0);
  end

  logic w_armed_q;
  logic w_dropped_q;  // the watched line was dropped since the block's lookup
  logic w_lookup;
  logic w_kill;
  logic w_drop_now;

  assign w_lookup = info_valid && info_ptr == w_ptr_q;
  assign w_kill = flush.valid && (fence_i || !ftq_older(w_ptr_q, flush.ptr));

  always_comb begin
    w_drop_now = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (ic_inval[i].valid && ic_inval[i].set[IC_SET_W-1:0] == w_line_q) begin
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
    end else if (w_lookup) begin
      w_armed_q   <= 1'b1;
      w_dropped_q <= w_drop_now;
    end else begin
      w_dropped_q <= w_dropped_q || w_drop_now;
    end
  end

  // A line lies in the I-cache line of its first micro-op and the next one,
  // since a line holds less than 64 bytes. The check takes both, whether or
  // not the line reaches the next.
  function automatic logic touches(input logic [VA_W-1:0] base, input logic [IC_SET_W-1:0] line);
    return base[LINE_OFF_W+:IC_SET_W] == line || IC_SET_W'(base[LINE_OFF_W+:IC_SET_W] + 1'b1) == line;
  endfunction

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic live_q;  // out of reset for a cycle
  logic fence_q;
  logic open_dropped;
  logic [2:0] emit_dropped;

  always_ff @(posedge clk) begin
    live_q  <= rst_n && !init;
    fence_q <= fence_i;
  end

  always_comb begin
    open_dropped = u_build.buf_open_q && u_build.buf_data_q.ptr == w_ptr_q && w_dropped_q &&
        touches(u_build.buf_data_q.base, w_line_q);
    for (int e = 0; e < 3; e++) begin
      emit_dropped[e] = u_build.emit[e] && u_build.emit_buf[e].ptr == w_ptr_q && w_dropped_q &&
          touches(u_build.emit_buf[e].base, w_line_q);
    end
  end

  always_comb begin
    if (rst_n && !init && live_q) begin
      // No line of the watched block that touches the watched line is open
      // or closed once the line was dropped after the block's lookup. From
      // the close on, the unit proof shows that a drop stops the install.
      assert (!open_dropped);
      assert (emit_dropped == '0);

      // Nothing read before a FENCE.I is left in the build after it.
      if (fence_q) begin
        assert (u_build.stage_valid_q == '0 && u_build.prep_valid_q == '0);
        assert (!u_build.buf_open_q && u_build.out_used_q == '0);
      end
    end
  end

endmodule
