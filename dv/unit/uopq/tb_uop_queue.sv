// Random write, delivery and flush test of the micro-op queue against a queue model.
module tb_uop_queue;
  import wh_pkg::*;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int unsigned WR_W = CFG.deliver_w;  // the top shares one port between both paths
  localparam int unsigned DW = CFG.deliver_w;
  localparam int unsigned DEPTH = CFG.uopq_entries;
  localparam int unsigned CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  wh_flush_t flush;
  logic [WR_W-1:0] wr_valid;
  wh_uop_t wr_uop[WR_W];
  logic wr_ready;
  logic wr_fire;
  logic [3:0] wr_written;
  wh_ftq_ptr_t wr_last_ptr;
  logic [BLOCK_OFF_W:0] wr_last_end;
  logic [DW-1:0] deliver_valid;
  wh_uop_t deliver_uop[DW];
  logic deliver_ready;
  logic room;
  logic deliver_fire;

  wh_uop_queue #(
      .CFG  (CFG),
      .WR_W (WR_W),
      .uop_t(wh_uop_t)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .wr_valid(wr_valid),
      .wr_uop(wr_uop),
      .wr_ready(wr_ready),
      .wr_fire(wr_fire),
      .wr_written(wr_written),
      .wr_last_ptr(wr_last_ptr),
      .wr_last_end(wr_last_end),
      .deliver_valid(deliver_valid),
      .deliver_uop(deliver_uop),
      .deliver_ready(deliver_ready),
      .room(room),
      .deliver_fire(deliver_fire)
  );

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  wh_uop_t model[$];
  int errors = 0;
  int serial = 0;
  int n_written = 0;
  int n_delivered = 0;
  int n_flush_all = 0;
  int n_flush_part = 0;
  int n_full = 0;
  int n_full_deliver = 0;

  // Phase knobs, in percent
  int p_write = 70;
  int p_ready = 70;
  int p_flush = 1;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: cycle %0t: %s", $time, what);
    end
  endtask

  function automatic wh_uop_t random_uop();
    wh_uop_t u;
    u = '0;
    u.pc = {$urandom(), $urandom()};
    u.ftq_ptr = 7'($urandom());
    u.ftq_off = 6'($urandom() % 34);
    u.len = ($urandom() % 2 == 0) ? 4'd2 : 4'd4;
    u.imm = {$urandom(), $urandom()};
    u.tval = {$urandom(), $urandom()};
    u.target = {$urandom(), $urandom()};
    u.pred_npc = {$urandom(), $urandom()};
    u.instr = 32'(serial);
    serial++;
    return u;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    int n;
    flush = '0;
    if (rst_n && ($urandom() % 1000) < 10 * p_flush) begin
      flush.valid = 1'b1;
      flush.all   = $urandom() % 2;
      flush.src   = flush.all ? FL_BACKEND : wh_flush_src_e'(1 + $urandom() % 4);
      flush.ptr   = 7'($urandom());
    end
    n = (($urandom() % 100) < p_write) ? 1 + $urandom() % WR_W : 0;
    for (int j = 0; j < WR_W; j++) begin
      wr_valid[j] = j < n;
      wr_uop[j]   = random_uop();
    end
    deliver_ready = ($urandom() % 100) < p_ready;
  end

  // Phases: balanced, filling, draining, flush-heavy
  initial begin
    forever begin
      repeat (500) @(posedge clk);
      case ($urandom() % 4)
        0: begin
          p_write = 70;
          p_ready = 70;
          p_flush = 1;
        end
        1: begin
          p_write = 95;
          p_ready = 15;
          p_flush = 0;
        end
        2: begin
          p_write = 20;
          p_ready = 95;
          p_flush = 0;
        end
        default: begin
          p_write = 80;
          p_ready = 50;
          p_flush = 5;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      int   size;
      int   n_wr;
      int   n_offer;
      logic take;
      int   n_del;
      logic flush_all;
      size = model.size();
      flush_all = flush.valid && flush.all;

      if (wr_ready !== (DEPTH - size >= WR_W))
        fail($sformatf("wr_ready %0b with %0d queued", wr_ready, size));
      if (room !== wr_ready) fail("room differs from wr_ready");
      // A partial flush drops incoming micro-ops from the first one whose
      // block is not older than the flush pointer.
      // The write is reported to recovery as offered, before the flush.
      n_wr = 0;
      n_offer = 0;
      for (int j = 0; j < WR_W; j++) begin
        if (wr_valid[j] && n_wr == j && !(flush.valid && !flush.all && !ftq_older(
                wr_uop[j].ftq_ptr, flush.ptr
            )))
          n_wr = j + 1;
        if (wr_valid[j] && n_offer == j) n_offer = j + 1;
      end
      take = n_wr > 0 && wr_ready;
      if (wr_fire !== (n_offer > 0 && wr_ready)) fail("wr_fire");
      if (wr_written !== ((take && !flush_all) ? 4'(n_wr) : 4'd0)) fail("wr_written");
      if (deliver_fire !== (deliver_valid[0] && deliver_ready && !flush_all)) fail("deliver_fire");
      for (int s = 0; s < DW; s++) begin
        if (deliver_valid[s] !== (s < size))
          fail($sformatf("deliver_valid[%0d] with %0d queued", s, size));
        if (s < size && deliver_uop[s] !== model[s]) begin
          fail($sformatf(
               "slot %0d holds serial %0d, expected %0d", s, deliver_uop[s].instr, model[s].instr));
        end
      end

      if (n_offer > 0) begin
        wh_uop_t last;
        last = wr_uop[n_offer-1];
        if (wr_last_ptr !== last.ftq_ptr) fail("wr_last_ptr");
        if (wr_last_end !== 7'(last.ftq_off) + 7'(last.len)) fail("wr_last_end");
      end

      if (size == DEPTH) n_full++;
      if (size >= DW && deliver_fire) n_full_deliver++;
      if (flush_all) n_flush_all++;
      if (flush.valid && !flush.all) n_flush_part++;

      // Update
      if (flush_all) begin
        model.delete();
      end else begin
        n_del = 0;
        if (deliver_fire) n_del = (size < DW) ? size : DW;
        for (int i = 0; i < n_del; i++) void'(model.pop_front());
        n_delivered += n_del;
        if (take) begin
          for (int j = 0; j < n_wr; j++) model.push_back(wr_uop[j]);
          n_written += n_wr;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  initial begin
    flush = '0;
    wr_valid = '0;
    deliver_ready = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("uop queue: %0d written, %0d delivered, %0d whole flushes, %0d partial flushes",
             n_written, n_delivered, n_flush_all, n_flush_part);
    $display("uop queue: %0d cycles full, %0d full-width deliveries", n_full, n_full_deliver);
    if (n_full == 0 || n_full_deliver == 0 || n_flush_all == 0 || n_flush_part == 0) begin
      fail("a stimulus class was never reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("uop queue test failed");
    end
    $finish;
  end

endmodule
