// TAGE direction predictor: bimodal base and tagged tables, read at P1, matched at P2, selected at P3.
module wh_bpu_tage
  import wh_pkg::*;
  import wh_bpu_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // P1 read
    input logic read_req,
    input logic read_tagged,  // low for the first block after a restart
    // The hashes read the low parcel address bits only.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [VA_W-1:0] read_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input wh_bpu_folds_t read_folds,

    // P2 to P3
    input logic p2_advance,
    input logic [EPOCH_W-1:0] epoch,

    // P3 selection
    input logic tage_en,
    input logic [USE_ALT_W-1:0] use_alt,
    output logic p2_read,  // the block at P2 was read, so P3 predicts its directions
    output logic [1:0] p3_dir,
    output wh_tage_meta_t p3_meta,

    // Training writes, never in a read cycle
    input logic wr_valid,
    // The ITTAGE part of the write belongs to the other table set.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_pred_wr_t wr,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic sweep_done
);

  localparam int unsigned TABLES = CFG.tage_tables;
  localparam int unsigned ENTRIES = CFG.tage_entries;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned BIM_IDX_W = $clog2(CFG.bim_entries);
  localparam int unsigned BANK_W = $clog2(BIM_BANKS);
  localparam int unsigned BIM_ROWS = CFG.bim_entries / BIM_BANKS;
  localparam int unsigned ROW_IDX_W = BIM_IDX_W - BANK_W;
  localparam int unsigned ROW_W = $bits(wh_tage_row_t);
  localparam int unsigned BIM_W = $bits(wh_bim_row_t);
  localparam wh_bim_row_t BIM_INIT = {2'b01, 2'b01};  // weakly not taken

  // ---------------------------------------------------------------------------
  // P1 INDEX AND TAG
  // ---------------------------------------------------------------------------
  localparam int unsigned HASH_W = (2 * BIM_IDX_W > IDX_W + PRED_TAG_W) ? 2 * BIM_IDX_W :
      IDX_W + PRED_TAG_W;

  logic [HASH_W-1:0] parcel;
  logic [BIM_IDX_W-1:0] bim_idx;
  logic [IDX_W-1:0] idx[TABLES];
  logic [PRED_TAG_W-1:0] tag[TABLES];

  assign parcel  = read_start[HASH_W:1];
  assign bim_idx = parcel[BIM_IDX_W-1:0] ^ parcel[2*BIM_IDX_W-1:BIM_IDX_W];

  always_comb begin
    for (int t = 0; t < TABLES; t++) begin
      idx[t] = parcel[IDX_W-1:0] ^ parcel[2*IDX_W-1:IDX_W] ^ read_folds[t].idx[IDX_W-1:0];
      tag[t] = parcel[IDX_W+:PRED_TAG_W] ^ read_folds[t].tag_a ^ {read_folds[t].tag_b, 1'b0};
    end
  end

  logic rd_bim;
  logic rd_tagged;
  logic [BIM_IDX_W-1:0] rd_bim_idx;
  logic [IDX_W-1:0] rd_idx[TABLES];
  logic [PRED_TAG_W-1:0] rd_tag[TABLES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bim <= 1'b0;
      rd_tagged <= 1'b0;
    end else begin
      rd_bim <= read_req;
      rd_tagged <= read_req && read_tagged;
    end
  end

  always_ff @(posedge clk) begin
    if (read_req) begin
      rd_bim_idx <= bim_idx;
      for (int t = 0; t < TABLES; t++) begin
        rd_idx[t] <= idx[t];
        rd_tag[t] <= tag[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BIMODAL BANKS
  // ---------------------------------------------------------------------------
  // Two banks halve the sweep and keep each bank a RAM macro. Both are read,
  // so the late read decision meets no bank select.
  wh_bim_row_t bim_rdata[BIM_BANKS];
  logic [BANK_W-1:0] wr_bank;
  logic [BIM_BANKS-1:0][ROW_IDX_W-1:0] bim_read_idx;
  logic [BIM_BANKS-1:0] bim_we;
  logic [BIM_BANKS-1:0][ROW_IDX_W-1:0] bim_wr_idx;
  logic [BIM_BANKS-1:0][BIM_W-1:0] bim_wr_data;
  logic [BIM_BANKS-1:0][BIM_W-1:0] bim_words;
  logic bim_sweep_done;

  assign wr_bank = wr.bim_idx[BANK_W-1:0];

  always_comb begin
    for (int b = 0; b < BIM_BANKS; b++) begin
      bim_read_idx[b] = bim_idx[BIM_IDX_W-1:BANK_W];
      bim_we[b] = wr_valid && wr.bim_we && (wr_bank == BANK_W'(b));
      bim_wr_idx[b] = wr.bim_idx[BIM_IDX_W-1:BANK_W];
      bim_wr_data[b] = wr.bim_row;
      bim_rdata[b] = wh_bim_row_t'(bim_words[b]);
    end
  end

  wh_bpu_table_bank #(
      .BANKS(BIM_BANKS),
      .DEPTH(BIM_ROWS),
      .WIDTH(BIM_W),
      .INIT (BIM_INIT)
  ) u_bim (
      .clk(clk),
      .rst_n(rst_n),
      .read_req(read_req),
      .read_idx(bim_read_idx),
      .wr_we(bim_we),
      .wr_idx(bim_wr_idx),
      .wr_data(bim_wr_data),
      .rdata(bim_words),
      .sweep_done(bim_sweep_done)
  );

  // ---------------------------------------------------------------------------
  // TAGGED TABLES
  // ---------------------------------------------------------------------------
  // One bank per table and slot (bank 2t+s), so that a training write of one
  // slot needs nothing of the other.
  localparam int unsigned TAGGED_BANKS = 2 * TABLES;

  wh_tage_row_t rdata[TABLES][2];
  logic [TAGGED_BANKS-1:0][IDX_W-1:0] tagged_read_idx;
  logic [TAGGED_BANKS-1:0] tagged_we;
  logic [TAGGED_BANKS-1:0][IDX_W-1:0] tagged_wr_idx;
  logic [TAGGED_BANKS-1:0][ROW_W-1:0] tagged_wr_data;
  logic [TAGGED_BANKS-1:0][ROW_W-1:0] tagged_words;
  logic tagged_sweep_done;

  always_comb begin
    for (int t = 0; t < TABLES; t++) begin
      for (int s = 0; s < 2; s++) begin
        tagged_read_idx[2*t+s] = idx[t];
        tagged_we[2*t+s] = wr_valid && wr.tage_we[t][s];
        tagged_wr_idx[2*t+s] = wr.tage_idx[t][IDX_W-1:0];
        tagged_wr_data[2*t+s] = wr.tage_row[t][s];
        rdata[t][s] = wh_tage_row_t'(tagged_words[2*t+s]);
      end
    end
  end

  wh_bpu_table_bank #(
      .BANKS(TAGGED_BANKS),
      .DEPTH(ENTRIES),
      .WIDTH(ROW_W)
  ) u_tagged (
      .clk(clk),
      .rst_n(rst_n),
      .read_req(read_req && read_tagged),
      .read_idx(tagged_read_idx),
      .wr_we(tagged_we),
      .wr_idx(tagged_wr_idx),
      .wr_data(tagged_wr_data),
      .rdata(tagged_words),
      .sweep_done(tagged_sweep_done)
  );

  assign sweep_done = bim_sweep_done && tagged_sweep_done;

  // ---------------------------------------------------------------------------
  // P2 MATCH
  // ---------------------------------------------------------------------------
  // The provider, the alternate and both of their directions are found at
  // P2, so that P3 only applies the enable and the alternate policy, which
  // may change in between, and the direction reaches the override late in
  // the P3 cycle from a choice of registers.
  logic [1:0][TABLES-1:0] p2_hit;
  logic [1:0][TABLES-1:0] p2_useful;
  wh_bim_row_t p2_bim;
  wh_tage_meta_t p2_meta;
  logic [1:0] p2_bim_dir;
  logic [1:0] p2_prov_dir;
  logic [1:0] p2_alt_dir;
  logic [1:0] p2_newish;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < TABLES; t++) begin
        p2_hit[s][t] = rd_tagged && rdata[t][s].valid && (rdata[t][s].tag == rd_tag[t]);
        p2_useful[s][t] = rd_tagged && rdata[t][s].u && (rdata[t][s].epoch == epoch);
      end
    end
    p2_bim = rd_bim ? bim_rdata[rd_bim_idx[BANK_W-1:0]] : BIM_INIT;
  end

  always_comb begin
    p2_meta = '0;
    // Fields of tables that were not read stay zero, so the metadata
    // carries no stale or unknown bits.
    p2_meta.bim_read = rd_bim;
    p2_meta.bim_idx = rd_bim ? MAX_BIM_IDX_W'(rd_bim_idx) : '0;
    p2_meta.tage_read = rd_tagged;
    for (int t = 0; t < TABLES; t++) begin
      p2_meta.idx[t] = rd_tagged ? FOLD_IDX_W'(rd_idx[t]) : '0;
      p2_meta.tag[t] = rd_tagged ? rd_tag[t] : '0;
    end

    for (int s = 0; s < 2; s++) begin
      logic [PROV_W-1:0] prov;
      logic [PROV_W-1:0] alt;
      logic weak_ctr;
      logic [TAGE_CTR_W-1:0] prov_ctr;

      prov = '0;
      alt  = '0;
      for (int t = 0; t < TABLES; t++) begin
        if (p2_hit[s][t]) begin
          alt  = prov;
          prov = PROV_W'(t + 1);
        end
      end

      p2_bim_dir[s] = p2_bim[s][BIM_CTR_W-1];
      prov_ctr = '0;
      p2_prov_dir[s] = p2_bim_dir[s];
      p2_alt_dir[s] = p2_bim_dir[s];
      p2_newish[s] = 1'b0;
      weak_ctr = 1'b0;
      if (alt != '0) begin
        p2_alt_dir[s] = rdata[alt-1][s].ctr[TAGE_CTR_W-1];
      end
      if (prov != '0) begin
        prov_ctr = rdata[prov-1][s].ctr;
        p2_prov_dir[s] = prov_ctr[TAGE_CTR_W-1];
        weak_ctr = (prov_ctr == TAGE_CTR_W'(3)) || (prov_ctr == TAGE_CTR_W'(4));
        p2_newish[s] = weak_ctr && !p2_useful[s][prov-1];
        p2_meta.slot[s].prov_u = rdata[prov-1][s].u;
        p2_meta.slot[s].prov_epoch = rdata[prov-1][s].epoch;
      end

      p2_meta.slot[s].prov = prov;
      p2_meta.slot[s].prov_ctr = prov_ctr;
      p2_meta.slot[s].alt_dir = p2_alt_dir[s];
      p2_meta.slot[s].useful = MAX_TAGE_TABLES'(p2_useful[s]);
      p2_meta.slot[s].bim_ctr = p2_bim[s];
    end
  end

  assign p2_read = rd_bim;

  // ---------------------------------------------------------------------------
  // P3 STAGE
  // ---------------------------------------------------------------------------
  logic q_bim;
  logic q_tagged;
  wh_tage_meta_t q_meta;
  logic [1:0] q_bim_dir;
  logic [1:0] q_prov_dir;
  logic [1:0] q_alt_dir;
  logic [1:0] q_newish;

  // The directions steer the override select from the first cycle, so they
  // are reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_bim <= 1'b0;
      q_tagged <= 1'b0;
      q_bim_dir <= '0;
      q_prov_dir <= '0;
      q_alt_dir <= '0;
      q_newish <= '0;
    end else if (p2_advance) begin
      q_bim <= rd_bim;
      q_tagged <= rd_tagged;
      q_bim_dir <= p2_bim_dir;
      q_prov_dir <= p2_prov_dir;
      q_alt_dir <= p2_alt_dir;
      q_newish <= p2_newish;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_advance) begin
      q_meta <= p2_meta;
    end
  end

  // ---------------------------------------------------------------------------
  // P3 SELECT
  // ---------------------------------------------------------------------------
  always_comb begin
    p3_meta = q_meta;
    for (int s = 0; s < 2; s++) begin
      if (!tage_en) begin
        p3_dir[s] = q_bim_dir[s];
      end else if (q_newish[s] && use_alt[USE_ALT_W-1]) begin
        p3_dir[s] = q_alt_dir[s];
      end else begin
        p3_dir[s] = q_prov_dir[s];
      end
      p3_meta.slot[s].dir = p3_dir[s];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (TABLES <= MAX_TAGE_TABLES && TABLES + 1 < (1 << PROV_W));
    assert (IDX_W <= FOLD_IDX_W && BIM_IDX_W <= MAX_BIM_IDX_W);
    assert ((1 << BANK_W) == BIM_BANKS);
    assert (HASH_W < VA_W);
  end

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_no_read_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) read_req |-> sweep_done);
  a_no_write_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !read_req && sweep_done);
  a_tagged_needs_read :
  assert property (@(posedge clk) disable iff (!rst_n) q_tagged |-> q_bim);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
