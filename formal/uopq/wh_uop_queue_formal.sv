// Formal harness of the micro-op queue that follows two marked micro-ops from write to delivery.
module wh_uop_queue_formal
  import wh_pkg::*;
#(
    parameter int unsigned DECODE_W = 3,
    parameter int unsigned DELIVER_W = 4,
    parameter int unsigned DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush_valid,
    input logic flush_all,
    input wh_ftq_ptr_t flush_ptr,
    input logic [DECODE_W-1:0] wr_valid,
    input logic [DECODE_W-1:0][FTQ_IDX_W:0] wr_ftq_ptr,
    input logic [DECODE_W-1:0][BLOCK_OFF_W-1:0] wr_ftq_off,
    input logic [DECODE_W-1:0] wr_mark_a,
    input logic [DECODE_W-1:0] wr_mark_b,
    input logic deliver_ready
);

  // ---------------------------------------------------------------------------
  // REDUCED CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam wh_cfg_t CFG = '{
      fetch_bytes: 16,
      decode_w: DECODE_W,
      deliver_w: DELIVER_W,
      ic_sets: 128,
      ic_ways: 4,
      mshrs: 8,
      pf_mshr_cap: 4,
      uc_sets: 32,
      uc_ways: 4,
      uc_line_uops: 8,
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
      uopq_entries: DEPTH
  };
  localparam int unsigned CNT_W = $clog2(DEPTH + 1) + 1;

  typedef logic [CNT_W-1:0] cnt_t;

  // Only the fields the queue reads, and the two marks
  typedef struct packed {
    logic [FTQ_IDX_W:0] ftq_ptr;
    logic [BLOCK_OFF_W-1:0] ftq_off;
    logic [3:0] len;
    logic mark_a;
    logic mark_b;
  } uop_t;

  // ---------------------------------------------------------------------------
  // DESIGN UNDER TEST
  // ---------------------------------------------------------------------------
  wh_flush_t flush;
  uop_t wr_uop[DECODE_W];
  logic wr_ready;
  logic wr_fire;
  wh_ftq_ptr_t wr_last_ptr;
  logic [BLOCK_OFF_W:0] wr_last_end;
  logic [DELIVER_W-1:0] deliver_valid;
  uop_t deliver_uop[DELIVER_W];
  logic room;
  logic deliver_fire;

  always_comb begin
    flush = '0;
    flush.valid = flush_valid;
    flush.all = flush_all;
    flush.src = flush_all ? FL_BACKEND : FL_PREDECODE;
    flush.ptr = flush_ptr;
    for (int j = 0; j < DECODE_W; j++) begin
      wr_uop[j] = '0;
      wr_uop[j].ftq_ptr = wr_ftq_ptr[j];
      wr_uop[j].ftq_off = wr_ftq_off[j];
      wr_uop[j].len = 4'd4;
      wr_uop[j].mark_a = wr_mark_a[j];
      wr_uop[j].mark_b = wr_mark_b[j];
    end
  end

  wh_uop_queue #(
      .CFG  (CFG),
      .WR_W (DECODE_W),
      .uop_t(uop_t)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .wr_valid(wr_valid),
      .wr_uop(wr_uop),
      .wr_ready(wr_ready),
      .wr_fire(wr_fire),
      .wr_written(),
      .wr_last_ptr(wr_last_ptr),
      .wr_last_end(wr_last_end),
      .deliver_valid(deliver_valid),
      .deliver_uop(deliver_uop),
      .deliver_ready(deliver_ready),
      .room(room),
      .deliver_fire(deliver_fire)
  );

  // ---------------------------------------------------------------------------
  // RESET AND ENVIRONMENT
  // ---------------------------------------------------------------------------
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);

  // Contiguous write slots, in program order within the group
  always_comb begin
    if (rst_n) begin
      assume ((wr_valid & (wr_valid + 1'b1)) == '0);
      assume ((wr_mark_a & ~wr_valid) == '0);
      assume ((wr_mark_b & ~wr_valid) == '0);
      assume ((wr_mark_a & (wr_mark_a - 1'b1)) == '0);
      assume ((wr_mark_b & (wr_mark_b - 1'b1)) == '0);
      assume ((wr_mark_a & wr_mark_b) == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE COUNT AND MARK TRACKING
  // ---------------------------------------------------------------------------
  // A slot is kept unless a partial flush drops it or an older slot.
  logic [DECODE_W-1:0] keep;
  cnt_t keep_count;
  logic write;
  cnt_t count_q;
  cnt_t group;
  logic take;
  logic [DECODE_W-1:0] offer_last;

  always_comb begin
    logic run;
    run = 1'b1;
    keep_count = '0;
    for (int j = 0; j < DECODE_W; j++) begin
      run = run && wr_valid[j] &&
          !(flush_valid && !flush_all && !ftq_older(wh_ftq_ptr_t'(wr_ftq_ptr[j]), flush_ptr));
      keep[j] = run;
      if (run) keep_count = cnt_t'(j + 1);
      offer_last[j] = wr_valid[j] && (j == DECODE_W - 1 || !wr_valid[(j+1)%DECODE_W]);
    end
  end

  // The write report names the last micro-op offered, whether or not a flush
  // drops it.
  wh_ftq_ptr_t last_ptr;
  logic [BLOCK_OFF_W:0] last_end;

  always_comb begin
    last_ptr = '0;
    last_end = '0;
    for (int j = 0; j < DECODE_W; j++) begin
      if (offer_last[j]) begin
        last_ptr = wh_ftq_ptr_t'(wr_ftq_ptr[j]);
        last_end = {1'b0, wr_ftq_off[j]} + (BLOCK_OFF_W + 1)'(4);
      end
    end
  end

  assign write = keep[0] && (cnt_t'(DEPTH) - count_q >= cnt_t'(DECODE_W)) && !(flush_valid && flush_all);
  assign group = (count_q > cnt_t'(DELIVER_W)) ? cnt_t'(DELIVER_W) : count_q;
  assign take = count_q != '0 && deliver_ready && !(flush_valid && flush_all);

  // Marked micro-ops: written once each, B after A
  typedef enum logic [1:0] {
    MK_NONE,    // not written yet
    MK_QUEUED,
    MK_GONE     // delivered or flushed
  } mark_e;

  mark_e a_q;
  mark_e b_q;
  cnt_t a_pos_q;  // micro-ops ahead of it in the queue
  cnt_t b_pos_q;
  logic [DECODE_W-1:0] a_slot_written;
  logic [DECODE_W-1:0] b_slot_written;

  assign a_slot_written = write ? (wr_mark_a & keep) : '0;
  assign b_slot_written = write ? (wr_mark_b & keep) : '0;

  function automatic cnt_t slot_of(logic [DECODE_W-1:0] onehot);
    cnt_t s;
    s = '0;
    for (int j = 0; j < DECODE_W; j++) if (onehot[j]) s = cnt_t'(j);
    return s;
  endfunction

  always_comb begin
    if (rst_n) begin
      // Each mark is written at most once, and B never before A
      if (a_q != MK_NONE) assume (a_slot_written == '0);
      if (b_q != MK_NONE) assume (b_slot_written == '0);
      if (b_slot_written != '0) begin
        assume (a_q != MK_NONE ||
                (a_slot_written != '0 && slot_of(a_slot_written) < slot_of(b_slot_written)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      a_q <= MK_NONE;
      b_q <= MK_NONE;
      a_pos_q <= '0;
      b_pos_q <= '0;
    end else if (flush_valid && flush_all) begin
      count_q <= '0;
      if (a_q == MK_QUEUED) a_q <= MK_GONE;
      if (b_q == MK_QUEUED) b_q <= MK_GONE;
    end else begin
      count_q <= count_q + (write ? keep_count : '0) - (take ? group : '0);
      if (a_q == MK_QUEUED && take) begin
        if (a_pos_q < group) a_q <= MK_GONE;
        else a_pos_q <= a_pos_q - group;
      end
      if (b_q == MK_QUEUED && take) begin
        if (b_pos_q < group) b_q <= MK_GONE;
        else b_pos_q <= b_pos_q - group;
      end
      if (a_slot_written != '0) begin
        a_q <= MK_QUEUED;
        a_pos_q <= count_q - (take ? group : '0) + slot_of(a_slot_written);
      end
      if (b_slot_written != '0) begin
        b_q <= MK_QUEUED;
        b_pos_q <= count_q - (take ? group : '0) + slot_of(b_slot_written);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic [DELIVER_W-1:0] a_seen;
  logic [DELIVER_W-1:0] b_seen;
  logic [DELIVER_W-1:0] valid_expect;

  always_comb begin
    for (int s = 0; s < DELIVER_W; s++) begin
      a_seen[s] = deliver_valid[s] && deliver_uop[s].mark_a;
      b_seen[s] = deliver_valid[s] && deliver_uop[s].mark_b;
      valid_expect[s] = count_q > cnt_t'(s);
    end
  end

  // Helper invariant on the stored marks, needed by induction
  localparam int unsigned POS_W = $clog2(DEPTH);
  localparam int unsigned BANK_W = $clog2(DELIVER_W);
  logic [DEPTH-1:0] store_ok;

  always_comb begin
    for (int q = 0; q < DEPTH; q++) begin
      logic [POS_W-1:0] pos;
      uop_t stored;
      pos = u_dut.head_q + POS_W'(q);
      stored = u_dut.mem_q[pos[BANK_W-1:0]][pos[POS_W-1:BANK_W]];
      store_ok[q] = cnt_t'(q) >= count_q ||
          ((stored.mark_a == (a_q == MK_QUEUED && a_pos_q == cnt_t'(q))) &&
           (stored.mark_b == (b_q == MK_QUEUED && b_pos_q == cnt_t'(q))));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      ap_store_marks : assert (&store_ok);
      ap_count_match :
      assert (u_dut.count_q == count_q[CNT_W-2:0] &&
                               u_dut.tail_q == u_dut.head_q + POS_W'(count_q));

      // Count and full
      ap_valid_count : assert (deliver_valid == valid_expect);
      ap_ready_room :
      assert (wr_ready == (cnt_t'(DEPTH) - count_q >= cnt_t'(DECODE_W)) &&
                              room == wr_ready && count_q <= cnt_t'(DEPTH));
      ap_write_fire : assert (wr_fire == (wr_valid[0] && wr_ready));
      ap_write_report : assert (!wr_fire || (wr_last_ptr == last_ptr && wr_last_end == last_end));
      ap_deliver_fire : assert (deliver_fire == take);
      ap_no_transfer_in_flush : assert (!(flush_valid && flush_all && deliver_fire));

      // A marked micro-op is presented at exactly its own slot while queued,
      // so it leaves once and after everything written before it
      ap_a_slot :
      assert (a_seen == ((a_q == MK_QUEUED && a_pos_q < cnt_t'(DELIVER_W)) ?
                                     (DELIVER_W)'(1) << a_pos_q : '0));
      ap_b_slot :
      assert (b_seen == ((b_q == MK_QUEUED && b_pos_q < cnt_t'(DELIVER_W)) ?
                                     (DELIVER_W)'(1) << b_pos_q : '0));
      ap_a_queued_pos : assert (a_q != MK_QUEUED || a_pos_q < count_q);
      ap_b_queued_pos : assert (b_q != MK_QUEUED || b_pos_q < count_q);
      ap_order : assert (!(a_q == MK_QUEUED && b_q == MK_QUEUED) || a_pos_q < b_pos_q);
      ap_b_after_a : assert (b_q == MK_NONE || a_q != MK_NONE);
      ap_order_gone : assert (!(b_q == MK_GONE && a_q == MK_QUEUED));
      ap_state_legal : assert (a_q != 2'd3 && b_q != 2'd3);
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cp_both_in_group : cover ((|a_seen) && (|b_seen) && deliver_fire);
      cp_a_after_wrap :
      cover ((|a_seen) && deliver_fire && u_dut.head_q != '0 && count_q == cnt_t'(DEPTH));
      cp_partial_drop :
      cover (flush_valid && !flush_all && wr_valid[0] && !keep[0] && a_q == MK_QUEUED);
      cp_partial_keep : cover (flush_valid && !flush_all && keep[0] && !keep[1] && wr_valid[1] && wr_fire);
    end
  end

endmodule
