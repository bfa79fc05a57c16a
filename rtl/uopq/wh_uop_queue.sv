// In-order micro-op queue between the decoder and the delivery port.
module wh_uop_queue
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter int unsigned WR_W = CFG.decode_w,
    parameter type uop_t = wh_uop_t
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the flush source and offset are not needed here
    input wh_flush_t flush,
    /* verilator lint_on UNUSEDSIGNAL */

    // Decoder side
    input logic [WR_W-1:0] wr_valid,
    input uop_t wr_uop[WR_W],
    output logic wr_ready,
    output logic wr_fire,  // offered group taken, before the flush
    output logic [3:0] wr_written,  // micro-ops taken in this cycle
    output wh_ftq_ptr_t wr_last_ptr,
    output logic [BLOCK_OFF_W:0] wr_last_end,

    // Delivery port
    output logic [CFG.deliver_w-1:0] deliver_valid,
    output uop_t deliver_uop[CFG.deliver_w],
    input logic deliver_ready,

    output logic room,
    output logic deliver_fire
);

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  // The queue is a circular buffer spread over one bank per delivery slot, so
  // that delivery is a bank rotate and every bank takes at most one write.
  localparam int unsigned DEPTH = CFG.uopq_entries;
  localparam int unsigned BANKS = CFG.deliver_w;
  localparam int unsigned ROWS = DEPTH / BANKS;
  localparam int unsigned POS_W = $clog2(DEPTH);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = POS_W - BANK_W;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned WR_CNT_W = $clog2(WR_W + 1);
  localparam int unsigned DEL_CNT_W = $clog2(BANKS + 1);

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [CNT_W-1:0] cnt_t;

  if ((DEPTH & (DEPTH - 1)) != 0 || (BANKS & (BANKS - 1)) != 0 || BANKS < 2 || ROWS < 2)
  begin : gen_size_check
    $error("wh_uop_queue: depth and delivery width must be powers of two, depth above width");
  end
  if (WR_W > BANKS) begin : gen_width_check
    $error("wh_uop_queue: write width above delivery width");
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  pos_t head_q;
  pos_t tail_q;
  cnt_t count_q;
  uop_t mem_q[BANKS][ROWS];

  logic flush_all;
  logic flush_part;
  assign flush_all  = flush.valid && flush.all;
  assign flush_part = flush.valid && !flush.all;

  // A partial flush leaves stored micro-ops alone but drops incoming ones of
  // the flushed blocks, and everything behind the first of them; a watchdog
  // flush lands while the decoder still presents micro-ops past the restart
  // point.
  logic [WR_W-1:0] wr_keep;
  always_comb begin
    for (int j = 0; j < WR_W; j++) begin
      wr_keep[j] = wr_valid[j] &&
          !(flush_part && !ftq_older(wh_ftq_ptr_t'(wr_uop[j].ftq_ptr), flush.ptr));
      if (j > 0) begin
        wr_keep[j] = wr_keep[j] && wr_keep[j-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE SIDE
  // ---------------------------------------------------------------------------
  logic [WR_CNT_W-1:0] wr_count;
  logic wr_take;

  always_comb begin
    wr_count = '0;
    for (int j = 0; j < WR_W; j++) begin
      if (wr_keep[j]) begin
        wr_count = WR_CNT_W'(j + 1);
      end
    end
  end

  assign wr_ready = cnt_t'(DEPTH) - count_q >= cnt_t'(WR_W);
  assign room = wr_ready;
  assign wr_take = wr_keep[0] && wr_ready;
  assign wr_written = (wr_take && !flush_all) ? 4'(wr_count) : 4'd0;

  // Restart point reported to recovery. It describes the group as offered,
  // because the flush would otherwise run through both writers and this
  // report back into recovery in one cycle. Recovery and the micro-op cache
  // give their own flush priority over the report.
  assign wr_fire = wr_valid[0] && wr_ready;

  // The valid slots are contiguous, so the last one is found without a count.
  always_comb begin
    wr_last_ptr = '0;
    wr_last_end = '0;
    for (int j = 0; j < WR_W; j++) begin
      logic last;
      last = wr_valid[j] && (j == WR_W - 1 || !wr_valid[(j+1)%WR_W]);
      wr_last_ptr = wr_last_ptr | (wh_ftq_ptr_t'(wr_uop[j].ftq_ptr) & {$bits(wh_ftq_ptr_t) {last}});
      wr_last_end = wr_last_end |
          (({1'b0, wr_uop[j].ftq_off} + (BLOCK_OFF_W + 1)'(wr_uop[j].len)) & {(BLOCK_OFF_W + 1) {last}});
    end
  end

  // Bank b takes write slot (b - tail) mod BANKS.
  logic [BANKS-1:0] bank_we;
  logic [ROW_W-1:0] bank_wrow[BANKS];
  uop_t bank_wdata[BANKS];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] slot;
      slot = BANK_W'(b) - tail_q[BANK_W-1:0];
      bank_we[b] = wr_take && !flush_all && (WR_CNT_W'(slot) < wr_count);
      bank_wrow[b] = tail_q[POS_W-1:BANK_W] + ROW_W'(BANK_W'(b) < tail_q[BANK_W-1:0]);
      bank_wdata[b] = wr_uop[0];
      for (int j = 1; j < WR_W; j++) begin
        if (BANK_W'(j) == slot) begin
          bank_wdata[b] = wr_uop[j];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (bank_we[b]) begin
        mem_q[b][bank_wrow[b]] <= bank_wdata[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DELIVERY SIDE
  // ---------------------------------------------------------------------------
  // Each bank reads its oldest row, then the banks rotate into slot order.
  // Both selects are kept one-hot in flops, decoded from the next head, so
  // the delivery port sees two and-or levels and no adder.
  typedef logic [BANKS-1:0][ROWS-1:0] row_sel_t;
  typedef logic [BANKS-1:0][BANKS-1:0] bank_sel_t;

  function automatic row_sel_t row_select(pos_t head);
    row_sel_t sel;
    sel = '0;
    for (int b = 0; b < BANKS; b++) begin
      logic [ROW_W-1:0] row;
      row = head[POS_W-1:BANK_W] + ROW_W'(BANK_W'(b) < head[BANK_W-1:0]);
      sel[b][row] = 1'b1;
    end
    return sel;
  endfunction

  function automatic bank_sel_t bank_select(logic [BANK_W-1:0] head_bank);
    bank_sel_t sel;
    sel = '0;
    for (int s = 0; s < BANKS; s++) begin
      logic [BANK_W-1:0] bank;
      bank = head_bank + BANK_W'(s);
      sel[s][bank] = 1'b1;
    end
    return sel;
  endfunction

  row_sel_t row_sel_q;
  bank_sel_t bank_sel_q;
  uop_t bank_rdata[BANKS];
  logic [DEL_CNT_W-1:0] del_count;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_rdata[b] = '0;
      for (int r = 0; r < ROWS; r++) begin
        bank_rdata[b] = bank_rdata[b] | (mem_q[b][r] & {$bits(uop_t) {row_sel_q[b][r]}});
      end
    end
    for (int s = 0; s < BANKS; s++) begin
      deliver_uop[s] = '0;
      for (int b = 0; b < BANKS; b++) begin
        deliver_uop[s] = deliver_uop[s] | (bank_rdata[b] & {$bits(uop_t) {bank_sel_q[s][b]}});
      end
      deliver_valid[s] = count_q > cnt_t'(s);
    end
  end

  assign deliver_fire = deliver_valid[0] && deliver_ready && !flush_all;
  assign del_count = (count_q >= cnt_t'(BANKS)) ? DEL_CNT_W'(BANKS) : DEL_CNT_W'(count_q);

  // ---------------------------------------------------------------------------
  // POINTERS
  // ---------------------------------------------------------------------------
  pos_t head_n;
  pos_t tail_n;
  cnt_t count_n;

  always_comb begin
    cnt_t added;
    cnt_t removed;
    added   = wr_take ? cnt_t'(wr_count) : '0;
    removed = deliver_fire ? cnt_t'(del_count) : '0;
    head_n  = head_q + pos_t'(removed);
    tail_n  = tail_q + pos_t'(added);
    count_n = count_q + added - removed;
    if (flush_all) begin
      head_n  = '0;
      tail_n  = '0;
      count_n = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      row_sel_q  <= row_select('0);
      bank_sel_q <= bank_select('0);
    end else begin
      head_q     <= head_n;
      tail_q     <= tail_n;
      count_q    <= count_n;
      row_sel_q  <= row_select(head_n);
      bank_sel_q <= bank_select(head_n[BANK_W-1:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_wr_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_valid & (wr_valid + 1'b1)) == '0);
  a_deliver_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deliver_valid & (deliver_valid + 1'b1)) == '0);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= cnt_t'(DEPTH));
  a_count_matches_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) pos_t'(tail_q - head_q) == pos_t'(count_q));
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_take |-> (CNT_W + 1)'(count_q) + (CNT_W + 1)'(wr_count) <= (CNT_W + 1)'(DEPTH));
  a_no_delivery_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_all |-> !deliver_fire);
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush_all |=> count_q == '0);
  a_visible_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_take && !flush_all && count_q == '0) |=> deliver_valid[0]);
  a_report_is_offer :
  assert property (@(posedge clk) disable iff (!rst_n) !flush.valid |-> wr_fire == wr_take);
  a_select_matches_head :
  assert property (@(posedge clk) disable iff (!rst_n) row_sel_q == row_select(
      head_q
  ) && bank_sel_q == bank_select(
      head_q[BANK_W-1:0]
  ));
  a_valid_from_state :
  assert property (@(posedge clk) disable iff (!rst_n) deliver_valid[0] == (count_q != '0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
