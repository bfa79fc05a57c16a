// Reset of the routed FTQ netlist from unknown register values.
module tb_ftq_gate;
  import wh_pkg::*;

  localparam string GATE_NAME = "tb_ftq_gate";
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int BLOCKS = 8;
  localparam logic [VA_W-1:0] BOOT_PC = VA_W'(64'h8000_0000);

  `include "wh_gate_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  wh_flush_t flush;
  wh_restart_t restart;
  logic commit_valid;
  wh_commit_t commit;
  logic wr_valid;
  logic wr_ready;
  wh_block_t wr_block;
  wh_ftq_ptr_t wr_ptr;
  logic ovr_valid;
  wh_ftq_ptr_t ovr_ptr;
  wh_block_t ovr_block;
  logic meta_valid;
  wh_ftq_ptr_t meta_ptr;
  logic [BPU_META_W-1:0] meta;
  logic [BPU_CKPT_W-1:0] ckpt;
  logic ckpt_rd_valid;
  logic [BPU_CKPT_W-1:0] ckpt_rd_data;
  logic train_valid;
  logic train_ready;
  wh_train_t train;
  logic fetch_valid;
  logic fetch_ready;
  wh_ftq_ptr_t fetch_ptr;
  wh_block_t fetch_block;
  logic ra_valid;
  logic ra_ready;
  wh_line_req_t ra_req;
  logic pd_valid;
  wh_ftq_ptr_t pd_ptr;
  wh_pd_info_t pd;
  logic full;
  logic owed;

  wh_ftq dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .restart(restart),
      .commit_valid(commit_valid),
      .commit(commit),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_block(wr_block),
      .wr_ptr(wr_ptr),
      .ovr_valid(ovr_valid),
      .ovr_ptr(ovr_ptr),
      .ovr_block(ovr_block),
      .meta_valid(meta_valid),
      .meta_ptr(meta_ptr),
      .meta(meta),
      .ckpt(ckpt),
      .ckpt_rd_valid(ckpt_rd_valid),
      .ckpt_rd_data(ckpt_rd_data),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_ptr(fetch_ptr),
      .fetch_block(fetch_block),
      .ra_valid(ra_valid),
      .ra_ready(ra_ready),
      .ra_req(ra_req),
      .pd_valid(pd_valid),
      .pd_ptr(pd_ptr),
      .pd(pd),
      .full(full),
      .owed(owed)
  );

  // ---------------------------------------------------------------------------
  // IDLE INPUTS
  // ---------------------------------------------------------------------------
  initial begin
    flush = '0;
    restart = '0;
    commit_valid = 1'b0;
    commit = '0;
    wr_valid = 1'b0;
    wr_block = '0;
    ovr_valid = 1'b0;
    ovr_ptr = '0;
    ovr_block = '0;
    meta_valid = 1'b0;
    meta_ptr = '0;
    meta = '0;
    ckpt = '0;
    train_ready = 1'b1;
    fetch_ready = 1'b1;
    ra_ready = 1'b1;
    pd_valid = 1'b0;
    pd_ptr = '0;
    pd = '0;
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Every valid, ready and status output and the write pointer must be known
  // from the reset edge on, and a payload whenever its valid is high.
  int fetched = 0;

  always @(negedge clk) begin
    if (checking) begin
      check_known("wr_ready", $isunknown(wr_ready));
      check_known("wr_ptr", $isunknown(wr_ptr));
      check_known("ckpt_rd_valid", $isunknown(ckpt_rd_valid));
      check_known("train_valid", $isunknown(train_valid));
      check_known("fetch_valid", $isunknown(fetch_valid));
      check_known("ra_valid", $isunknown(ra_valid));
      check_known("full", $isunknown(full));
      check_known("owed", $isunknown(owed));
      if (ckpt_rd_valid === 1'b1) check_known("ckpt_rd_data", $isunknown(ckpt_rd_data));
      if (train_valid === 1'b1) check_known("train", $isunknown(train));
      if (ra_valid === 1'b1) check_known("ra_req", $isunknown(ra_req));
      if (fetch_valid === 1'b1) begin
        check_known("fetch_ptr", $isunknown(fetch_ptr));
        check_known("fetch_block", $isunknown(fetch_block));
        if (fetch_ready === 1'b1) fetched++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // After the idle run, BLOCKS sequential blocks with no transfer are written,
  // each with its metadata in the next cycle, then committed.
  initial begin
    wh_ftq_ptr_t last_ptr;
    gate_reset();

    last_ptr = '0;
    for (int block = 0; block < BLOCKS; block++) begin
      @(negedge clk) begin
        meta_valid = 1'b0;
        wr_valid = 1'b1;
        wr_block = '0;
        wr_block.start = BOOT_PC + VA_W'(block * CFG.fetch_bytes);
        wr_block.len = BLOCK_OFF_W'(CFG.fetch_bytes);
      end
      while (wr_ready !== 1'b1) @(negedge clk);
      last_ptr = wr_ptr;
      @(negedge clk) begin
        wr_valid   = 1'b0;
        meta_valid = 1'b1;
        meta_ptr   = last_ptr;
      end
    end
    @(negedge clk) meta_valid = 1'b0;
    repeat (RUN_CYCLES) @(posedge clk);

    @(negedge clk) begin
      commit_valid   = 1'b1;
      commit.ftq_ptr = last_ptr;
    end
    @(negedge clk) commit_valid = 1'b0;
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);
    check_true("no block fetched after reset", fetched != 0);
    gate_finish($sformatf("%0d blocks fetched", fetched));
  end
endmodule
