// Training metadata and checkpoint store of the FTQ, in two one-port banks by index parity with a write buffer.
module wh_ftq_meta
  import wh_pkg::*;
#(
    parameter int unsigned ENTRIES = 48
) (
    input logic clk,
    input logic rst_n,

    // Write from the predictor, one per entry
    input logic wr_valid,
    input wh_ftq_ptr_t wr_ptr,
    input logic [BPU_META_W-1:0] wr_meta,
    input logic [BPU_CKPT_W-1:0] wr_ckpt,

    // Entries from drop_ptr on have been flushed. Ages count from head_ptr.
    input logic drop_valid,
    input wh_ftq_ptr_t drop_ptr,
    input wh_ftq_ptr_t head_ptr,

    // Checkpoint read on a restart, data the next cycle
    input logic ck_req,
    input wh_ftq_ptr_t ck_ptr,
    input logic ck_have,
    output logic ck_valid,
    output logic [BPU_CKPT_W-1:0] ck_data,

    // Training read, data from the cycle after the grant until the next grant
    input logic tr_req,
    input logic [FTQ_IDX_W-1:0] tr_idx,
    input logic tr_have,
    output logic tr_grant,
    output logic [BPU_META_W-1:0] tr_meta
);

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned WORD_W = BPU_META_W + BPU_CKPT_W;
  localparam int unsigned ROWS = ENTRIES / 2;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned SEL_GROUP = 8;  // checkpoint bits per copy of the bank selects
  localparam int unsigned SEL_COPIES = BPU_CKPT_W / SEL_GROUP;

  localparam int unsigned CNT_W = FTQ_IDX_W + 1;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [CNT_W-1:0] cnt_t;

  function automatic cnt_t ptr_dist(wh_ftq_ptr_t a, wh_ftq_ptr_t b);
    cnt_t d;
    if (a[FTQ_IDX_W] == b[FTQ_IDX_W]) begin
      d = cnt_t'(a[FTQ_IDX_W-1:0]) - cnt_t'(b[FTQ_IDX_W-1:0]);
    end else begin
      d = cnt_t'(a[FTQ_IDX_W-1:0]) + cnt_t'(ENTRIES) - cnt_t'(b[FTQ_IDX_W-1:0]);
    end
    return d;
  endfunction

  if (ENTRIES % 2 != 0) begin : gen_even_check
    $error("wh_ftq_meta: entry count must be even");
  end

  if (BPU_CKPT_W % SEL_GROUP != 0) begin : gen_group_check
    $error("wh_ftq_meta: checkpoint width must be a multiple of the select group");
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic buf_valid_q;
  wh_ftq_ptr_t buf_ptr_q;
  word_t buf_word_q;

  logic ck_valid_q;
  logic [BPU_CKPT_W-1:0] ck_fwd_data_q;  // zero unless forwarded
  // Every group of checkpoint bits has its own copy of the bank selects,
  // which synthesis must not join, so that no select drives the whole bus.
  (* keep *) logic [SEL_COPIES-1:0][1:0] ck_bank_sel_q;

  logic tr_have_q;
  logic tr_fresh_q;
  logic tr_bank_q;
  logic [BPU_META_W-1:0] tr_hold_q;

  // ---------------------------------------------------------------------------
  // CHECKPOINT READ
  // ---------------------------------------------------------------------------
  // A checkpoint still in the buffer or arriving this cycle is forwarded, so
  // the RAM is read only when it holds the word.
  logic ck_fwd_wr;
  logic ck_fwd_buf;
  logic ck_ram;
  logic [1:0] bank_ck;

  assign ck_fwd_wr = ck_req && wr_valid && wr_ptr == ck_ptr;
  assign ck_fwd_buf = ck_req && buf_valid_q && buf_ptr_q == ck_ptr && !ck_fwd_wr;
  assign ck_ram = ck_req && ck_have && !ck_fwd_wr && !ck_fwd_buf;
  assign bank_ck[0] = ck_ram && !ck_ptr[0];
  assign bank_ck[1] = ck_ram && ck_ptr[0];

  // ---------------------------------------------------------------------------
  // WRITE BUFFER
  // ---------------------------------------------------------------------------
  // The buffered write drains first. A new write that finds its bank taken
  // waits in the buffer. Both cannot be blocked in one cycle, because a
  // restart read blocks one bank and a restart drops every younger write.
  logic buf_live;
  logic buf_bank;
  logic buf_drain;
  logic wr_bank;
  logic wr_yield;
  logic wr_direct;
  logic wr_to_buf;

  assign buf_live = buf_valid_q && !(drop_valid && ptr_dist(
      buf_ptr_q, head_ptr
  ) >= ptr_dist(
      drop_ptr, head_ptr
  ));
  assign buf_bank = buf_ptr_q[0];
  assign buf_drain = buf_live && !bank_ck[buf_bank];
  assign wr_bank = wr_ptr[0];

  // A write to the training entry's bank goes through the buffer when the
  // buffer is free or draining. With the queue full the two pointers lie an
  // even distance apart, so they meet in one bank every cycle, and a write
  // that went first held training to half rate and retired blocks to their
  // entries.
  assign wr_yield = wr_bank == tr_idx[0] && !bank_ck[wr_bank] &&
      !(buf_drain && buf_bank == wr_bank) && (!buf_live || buf_drain);
  assign wr_direct = wr_valid && !bank_ck[wr_bank] && !(buf_drain && buf_bank == wr_bank) &&
      !wr_yield;
  assign wr_to_buf = wr_valid && !wr_direct;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid_q <= 1'b0;
    end else begin
      buf_valid_q <= (buf_live && !buf_drain) || wr_to_buf;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_to_buf) begin
      buf_ptr_q  <= wr_ptr;
      buf_word_q <= {wr_meta, wr_ckpt};
    end
  end

  // ---------------------------------------------------------------------------
  // BANKS
  // ---------------------------------------------------------------------------
  logic tr_bank;
  logic tr_bank_free;
  logic tr_read;
  logic [1:0] bank_req;
  logic [1:0] bank_we;
  logic [ROW_W-1:0] bank_addr[2];
  word_t bank_wdata[2];
  word_t bank_rdata[2];

  assign tr_bank = tr_idx[0];
  assign tr_bank_free = !bank_ck[tr_bank] && !(buf_drain && buf_bank == tr_bank) &&
      !(wr_direct && wr_bank == tr_bank);
  assign tr_grant = tr_req && (!tr_have || tr_bank_free);
  assign tr_read = tr_grant && tr_have;

  // Per bank: restart read, buffer drain, direct write, training read
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_req[b] = 1'b0;
      bank_we[b] = 1'b0;
      bank_addr[b] = '0;
      bank_wdata[b] = buf_word_q;
      if (bank_ck[b]) begin
        bank_req[b]  = 1'b1;
        bank_addr[b] = ck_ptr[ROW_W:1];
      end else if (buf_drain && buf_bank == 1'(b)) begin
        bank_req[b]  = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = buf_ptr_q[ROW_W:1];
      end else if (wr_direct && wr_bank == 1'(b)) begin
        bank_req[b] = 1'b1;
        bank_we[b] = 1'b1;
        bank_addr[b] = wr_ptr[ROW_W:1];
        bank_wdata[b] = {wr_meta, wr_ckpt};
      end else if (tr_read && tr_bank == 1'(b)) begin
        bank_req[b]  = 1'b1;
        bank_addr[b] = tr_idx[ROW_W:1];
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    wh_ram_1rw #(
        .DEPTH(ROWS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk(clk),
        .req(bank_req[b]),
        .we(bank_we[b]),
        .addr(bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_valid_q <= 1'b0;
      tr_have_q  <= 1'b0;
      tr_fresh_q <= 1'b0;
      tr_bank_q  <= 1'b0;
    end else begin
      ck_valid_q <= ck_ram || ck_fwd_wr || ck_fwd_buf;
      tr_fresh_q <= tr_read;
      if (tr_grant) begin
        tr_have_q <= tr_have;
        tr_bank_q <= tr_bank;
      end
    end
  end

  // The forwarding register loads in every cycle, zero when nothing is
  // forwarded, so that it meets the RAM words in one OR on its way to the
  // port, which comes early in the cycle. It needs no reset, because the
  // cycles of reset load it with zero.
  always_ff @(posedge clk) begin
    if (ck_fwd_wr) begin
      ck_fwd_data_q <= wr_ckpt;
    end else if (ck_fwd_buf) begin
      ck_fwd_data_q <= buf_word_q[BPU_CKPT_W-1:0];
    end else begin
      ck_fwd_data_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_bank_sel_q <= '0;
    end else begin
      ck_bank_sel_q <= {SEL_COPIES{bank_ck}};
    end
  end

  always_ff @(posedge clk) begin
    if (tr_fresh_q) begin
      tr_hold_q <= bank_rdata[tr_bank_q][WORD_W-1:BPU_CKPT_W];
    end
  end

  assign ck_valid = ck_valid_q;

  for (genvar g = 0; g < SEL_COPIES; g++) begin : gen_ck_group
    localparam int unsigned LO = g * SEL_GROUP;

    assign ck_data[LO+:SEL_GROUP] = ck_fwd_data_q[LO+:SEL_GROUP] |
        (bank_rdata[0][LO+:SEL_GROUP] & {SEL_GROUP{ck_bank_sel_q[g][0]}}) |
        (bank_rdata[1][LO+:SEL_GROUP] & {SEL_GROUP{ck_bank_sel_q[g][1]}});
  end

  // A restart read may reuse the bank while training waits, so the word is
  // kept from the first cycle on.
  always_comb begin
    tr_meta = '0;
    if (tr_have_q) begin
      tr_meta = tr_fresh_q ? bank_rdata[tr_bank_q][WORD_W-1:BPU_CKPT_W] : tr_hold_q;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_no_buffer_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(buf_live && !buf_drain && wr_to_buf));
  a_one_access_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {bank_ck[0], buf_drain && !buf_bank, wr_direct && !wr_bank, tr_read && !tr_bank}
  ) && $onehot0(
      {bank_ck[1], buf_drain && buf_bank, wr_direct && wr_bank, tr_read && tr_bank}
  ));
  a_write_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> 32'(wr_ptr[FTQ_IDX_W-1:0]) < ENTRIES);
  a_ck_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ck_req |-> 32'(ck_ptr[FTQ_IDX_W-1:0]) < ENTRIES);
  a_tr_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n) tr_req |-> 32'(tr_idx) < ENTRIES);
  a_ck_valid_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) ck_valid |-> $past(ck_req));
  a_ck_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(ck_bank_sel_q[0]) && (ck_fwd_data_q == '0 || ck_bank_sel_q[0] == '0));
  a_ck_sel_copies :
  assert property (@(posedge clk) disable iff (!rst_n) ck_bank_sel_q == {SEL_COPIES{
    ck_bank_sel_q[0]
  }});
  a_ck_zero_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !ck_valid |-> ck_data == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
