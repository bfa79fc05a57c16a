// ITTAGE indirect target predictor: tagged tables read at P1, matched at P2, selected at P3.
module wh_bpu_ittage
  import wh_pkg::*;
  import wh_bpu_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // P1 read
    input logic read_req,
    // The hashes read the low parcel address bits only.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [VA_W-1:0] read_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [PATH_W-1:0] read_path,
    // Folds 0 to 5 belong to the TAGE tables.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_bpu_folds_t read_folds,
    /* verilator lint_on UNUSEDSIGNAL */

    // P2 to P3
    input logic p2_advance,
    input logic [EPOCH_W-1:0] epoch,

    // P3 selection
    output logic p3_hit,
    output logic [VA_W-1:0] p3_target,
    output wh_ittage_meta_t p3_meta,

    // Training writes, never in a read cycle
    input logic wr_valid,
    // The TAGE part of the write belongs to the other table set.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_pred_wr_t wr,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic sweep_done
);

  localparam int unsigned TABLES = CFG.ittage_tables;
  localparam int unsigned ENTRIES = CFG.ittage_entries;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned ROW_W = $bits(wh_ittage_row_t);

  // ---------------------------------------------------------------------------
  // P1 INDEX AND TAG
  // ---------------------------------------------------------------------------
  localparam int unsigned HASH_W = IDX_W + PRED_TAG_W;

  logic [HASH_W-1:0] parcel;
  logic [IDX_W-1:0] path_idx[TABLES];
  logic [IDX_W-1:0] idx[TABLES];
  logic [PRED_TAG_W-1:0] tag[TABLES];

  assign parcel = read_start[HASH_W:1];

  // Table t rotates the k-th index-wide piece of the path by k * t before
  // folding it in, so that two paths that meet in one table's row part in
  // the others.
  always_comb begin
    for (int t = 0; t < TABLES; t++) begin
      path_idx[t] = '0;
      for (int i = 0; i < PATH_W; i++) begin
        path_idx[t][(i+t*(i/IDX_W))%IDX_W] ^= read_path[i];
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TABLES; t++) begin
      idx[t] = parcel[IDX_W-1:0] ^ parcel[2*IDX_W-1:IDX_W] ^ path_idx[t] ^
          read_folds[MAX_TAGE_TABLES+t].idx[IDX_W-1:0];
      tag[t] = parcel[IDX_W+:PRED_TAG_W] ^ read_folds[MAX_TAGE_TABLES+t].tag_a ^
          {read_folds[MAX_TAGE_TABLES+t].tag_b, 1'b0};
    end
  end

  logic rd_valid;
  logic [IDX_W-1:0] rd_idx[TABLES];
  logic [PRED_TAG_W-1:0] rd_tag[TABLES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else begin
      rd_valid <= read_req;
    end
  end

  always_ff @(posedge clk) begin
    if (read_req) begin
      for (int t = 0; t < TABLES; t++) begin
        rd_idx[t] <= idx[t];
        rd_tag[t] <= tag[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TABLES
  // ---------------------------------------------------------------------------
  wh_ittage_row_t rdata[TABLES];
  logic [TABLES-1:0][IDX_W-1:0] bank_read_idx;
  logic [TABLES-1:0] bank_we;
  logic [TABLES-1:0][IDX_W-1:0] bank_wr_idx;
  logic [TABLES-1:0][ROW_W-1:0] bank_wr_data;
  logic [TABLES-1:0][ROW_W-1:0] bank_words;

  always_comb begin
    for (int t = 0; t < TABLES; t++) begin
      bank_read_idx[t] = idx[t];
      bank_we[t] = wr_valid && wr.ittage_we[t];
      bank_wr_idx[t] = wr.ittage_idx[t][IDX_W-1:0];
      bank_wr_data[t] = wr.ittage_row[t];
      rdata[t] = wh_ittage_row_t'(bank_words[t]);
    end
  end

  wh_bpu_table_bank #(
      .BANKS(TABLES),
      .DEPTH(ENTRIES),
      .WIDTH(ROW_W)
  ) u_tables (
      .clk(clk),
      .rst_n(rst_n),
      .read_req(read_req),
      .read_idx(bank_read_idx),
      .wr_we(bank_we),
      .wr_idx(bank_wr_idx),
      .wr_data(bank_wr_data),
      .rdata(bank_words),
      .sweep_done(sweep_done)
  );

  // ---------------------------------------------------------------------------
  // P2 MATCH
  // ---------------------------------------------------------------------------
  // The provider and its target are found at P2, so that P3 reads the
  // target from a register on its way to the override compare.
  logic [TABLES-1:0] p2_hit;
  logic [TABLES-1:0] p2_useful;
  wh_ittage_meta_t p2_meta;
  logic p2_prov_hit;
  logic [VA_W-1:0] p2_target;

  always_comb begin
    for (int t = 0; t < TABLES; t++) begin
      p2_hit[t] = rd_valid && rdata[t].valid && (rdata[t].tag == rd_tag[t]);
      p2_useful[t] = rd_valid && rdata[t].u && (rdata[t].epoch == epoch);
    end
  end

  always_comb begin
    logic [PROV_W-1:0] prov;
    prov = '0;
    for (int t = 0; t < TABLES; t++) begin
      if (p2_hit[t]) begin
        prov = PROV_W'(t + 1);
      end
    end

    p2_meta = '0;
    p2_meta.read = rd_valid;
    p2_meta.prov = prov;
    p2_meta.useful = MAX_ITTAGE_TABLES'(p2_useful);
    for (int t = 0; t < TABLES; t++) begin
      p2_meta.idx[t] = rd_valid ? FOLD_IDX_W'(rd_idx[t]) : '0;
      p2_meta.tag[t] = rd_valid ? rd_tag[t] : '0;
    end
    p2_prov_hit = prov != '0;
    p2_target   = '0;
    if (p2_prov_hit) begin
      p2_meta.prov_conf = rdata[prov-1].conf;
      p2_meta.prov_u = rdata[prov-1].u;
      p2_meta.prov_epoch = rdata[prov-1].epoch;
      p2_meta.prov_target = rdata[prov-1].target;
      p2_target = {rdata[prov-1].target, 1'b0};
    end
  end

  // ---------------------------------------------------------------------------
  // P3 STAGE
  // ---------------------------------------------------------------------------
  logic q_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_hit <= 1'b0;
    end else if (p2_advance) begin
      q_hit <= p2_prov_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_advance) begin
      p3_meta   <= p2_meta;
      p3_target <= p2_target;
    end
  end

  assign p3_hit = q_hit;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (TABLES == MAX_ITTAGE_TABLES);
    assert (IDX_W <= FOLD_IDX_W);
  end

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_no_read_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) read_req |-> sweep_done);
  a_no_write_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !read_req && sweep_done);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
