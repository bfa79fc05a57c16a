// Reset of the I-cache netlist from unknown register values, then a few fetches and fills.
module tb_icache_gate;
  import wh_pkg::*;

  localparam string GATE_NAME = "tb_icache_gate";
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int BLOCKS = 8;
  localparam int REFETCH_BLOCKS = 2;
  localparam int PF_CAP_W = 5;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam logic [VA_W-1:0] BOOT_PC = VA_W'(64'h8000_0000);
  localparam logic [VA_W-1:0] RUN_AHEAD_VA = BOOT_PC + VA_W'(64'h1000);
  localparam logic [VA_W-1:0] CALL_GRAPH_VA = BOOT_PC + VA_W'(64'h2000);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  `include "wh_gate_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  wh_flush_t flush;
  logic fence_i;
  wh_priv_e priv;
  logic parity_en;
  logic [PF_CAP_W-1:0] pf_cap;
  logic fetch_valid;
  logic fetch_ready;
  wh_ftq_ptr_t fetch_ptr;
  wh_block_t fetch_block;
  logic ovr_valid;
  wh_ftq_ptr_t ovr_ptr;
  wh_block_t ovr_block;
  logic itlb_dm_req_valid;
  logic [VA_W-1:0] itlb_dm_req_va;
  logic itlb_dm_req_hi_fault;
  wh_xlate_t itlb_dm_rsp;
  logic itlb_walk_busy;
  logic ra_valid;
  logic ra_ready;
  wh_line_req_t ra_req;
  logic cgp_valid;
  logic cgp_ready;
  wh_line_pair_req_t cgp_req;
  logic itlb_pf_req_valid;
  logic [VA_W-1:0] itlb_pf_req_va;
  wh_xlate_t itlb_pf_rsp;
  logic fpkt_valid;
  logic fpkt_ready;
  wh_fetch_pkt_t fpkt;
  logic m_axi_arvalid;
  logic m_axi_arready;
  wh_axi_ar_t m_axi_ar;
  logic m_axi_rvalid;
  logic m_axi_rready;
  wh_axi_r_t m_axi_r;
  logic demand_wait;
  wh_err_t err;
  logic [1:0] ev_demand_miss;
  logic ev_pf_issued;
  logic ev_pf_used;
  logic [2:0] ev_pf_dropped;
  wh_ic_inval_t [1:0] uc_inval;
  wh_cgp_events_t cgp_ev;

  wh_icache dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .fence_i(fence_i),
      .priv(priv),
      .parity_en(parity_en),
      .pf_cap(pf_cap),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_ptr(fetch_ptr),
      .fetch_block(fetch_block),
      .ovr_valid(ovr_valid),
      .ovr_ptr(ovr_ptr),
      .ovr_block(ovr_block),
      .itlb_dm_req_valid(itlb_dm_req_valid),
      .itlb_dm_req_va(itlb_dm_req_va),
      .itlb_dm_req_hi_fault(itlb_dm_req_hi_fault),
      .itlb_dm_rsp(itlb_dm_rsp),
      .itlb_walk_busy(itlb_walk_busy),
      .ra_valid(ra_valid),
      .ra_ready(ra_ready),
      .ra_req(ra_req),
      .cgp_valid(cgp_valid),
      .cgp_ready(cgp_ready),
      .cgp_req(cgp_req),
      .itlb_pf_req_valid(itlb_pf_req_valid),
      .itlb_pf_req_va(itlb_pf_req_va),
      .itlb_pf_rsp(itlb_pf_rsp),
      .fpkt_valid(fpkt_valid),
      .fpkt_ready(fpkt_ready),
      .fpkt(fpkt),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_ar(m_axi_ar),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_r(m_axi_r),
      .demand_wait(demand_wait),
      .err(err),
      .ev_demand_miss(ev_demand_miss),
      .ev_pf_issued(ev_pf_issued),
      .ev_pf_used(ev_pf_used),
      .ev_pf_dropped(ev_pf_dropped),
      .uc_inval(uc_inval),
      .cgp_ev(cgp_ev)
  );

  // ---------------------------------------------------------------------------
  // IDLE INPUTS
  // ---------------------------------------------------------------------------
  initial begin
    flush = '0;
    fence_i = 1'b0;
    priv = PRIV_M;
    parity_en = 1'b1;
    pf_cap = PF_CAP_W'(CFG.pf_mshr_cap);
    fetch_valid = 1'b0;
    fetch_ptr = '0;
    fetch_block = '0;
    ovr_valid = 1'b0;
    ovr_ptr = '0;
    ovr_block = '0;
    itlb_walk_busy = 1'b0;
    ra_valid = 1'b0;
    ra_req = '0;
    cgp_valid = 1'b0;
    cgp_req = '0;
    fpkt_ready = 1'b1;
    m_axi_arready = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // MEMORY AND TRANSLATION
  // ---------------------------------------------------------------------------
  // Every halfword holds bits 16:1 of its own address, so a parcel shows
  // where it was read from.
  function automatic logic [15:0] parcel_at(input logic [PA_W-1:0] address);
    return address[16:1];
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(input logic [PA_W-1:0] address);
    logic [AXI_DATA_W-1:0] data;
    for (int half = 0; half < AXI_DATA_W / 16; half++) begin
      data[16*half+:16] = parcel_at(address + PA_W'(2 * half));
    end
    return data;
  endfunction

  // Bare translation, answered one cycle after the lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itlb_dm_rsp <= '0;
      itlb_pf_rsp <= '0;
    end else begin
      itlb_dm_rsp <= '0;
      itlb_pf_rsp <= '0;
      if (itlb_dm_req_valid === 1'b1) begin
        itlb_dm_rsp.hit <= 1'b1;
        itlb_dm_rsp.pa  <= PA_W'(itlb_dm_req_va);
      end
      if (itlb_pf_req_valid === 1'b1) begin
        itlb_pf_rsp.hit <= 1'b1;
        itlb_pf_rsp.pa  <= PA_W'(itlb_pf_req_va);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI SUBORDINATE
  // ---------------------------------------------------------------------------
  // Bursts are answered in order, two OKAY beats each, one beat a cycle.
  wh_axi_ar_t bursts[$];
  logic second_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
      m_axi_r <= '0;
      second_beat <= 1'b0;
      bursts.delete();
    end else begin
      if (m_axi_arvalid === 1'b1 && m_axi_arready) bursts.push_back(m_axi_ar);
      if (!m_axi_rvalid || m_axi_rready === 1'b1) begin
        m_axi_rvalid <= 1'b0;
        m_axi_r <= '0;
        if (second_beat) begin
          m_axi_rvalid <= 1'b1;
          m_axi_r.id   <= bursts[0].id;
          m_axi_r.data <= beat_data(PA_W'(bursts[0].addr) + PA_W'(BEAT_BYTES));
          m_axi_r.resp <= AXI_RESP_OKAY;
          m_axi_r.last <= 1'b1;
          void'(bursts.pop_front());
          second_beat <= 1'b0;
        end else if (bursts.size() > 0) begin
          m_axi_rvalid <= 1'b1;
          m_axi_r.id   <= bursts[0].id;
          m_axi_r.data <= beat_data(PA_W'(bursts[0].addr));
          m_axi_r.resp <= AXI_RESP_OKAY;
          m_axi_r.last <= 1'b0;
          second_beat  <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Every valid, ready, event and the AXI handshakes must be known from the
  // reset edge on, and a payload whenever its valid is high. The bursts and
  // the parcels of each packet are checked against the memory above.
  int packets = 0;
  int bursts_taken = 0;
  int bad_bursts = 0;
  int bad_parcels = 0;
  wh_block_t expected_block[$];
  wh_block_t delivered;
  logic [PA_W-1:0] address;

  always @(negedge clk) begin
    if (checking) begin
      check_known("fetch_ready", $isunknown(fetch_ready));
      check_known("itlb_dm_req_valid", $isunknown(itlb_dm_req_valid));
      check_known("itlb_pf_req_valid", $isunknown(itlb_pf_req_valid));
      check_known("ra_ready", $isunknown(ra_ready));
      check_known("cgp_ready", $isunknown(cgp_ready));
      check_known("fpkt_valid", $isunknown(fpkt_valid));
      check_known("m_axi_arvalid", $isunknown(m_axi_arvalid));
      check_known("m_axi_rready", $isunknown(m_axi_rready));
      check_known("demand_wait", $isunknown(demand_wait));
      check_known("err.valid", $isunknown(err.valid));
      check_known("ev_demand_miss", $isunknown(ev_demand_miss));
      check_known("ev_pf_issued", $isunknown(ev_pf_issued));
      check_known("ev_pf_used", $isunknown(ev_pf_used));
      check_known("ev_pf_dropped", $isunknown(ev_pf_dropped));
      check_known("cgp_ev", $isunknown(cgp_ev));
      for (int line = 0; line < 2; line++) begin
        check_known("uc_inval.valid", $isunknown(uc_inval[line].valid));
        if (uc_inval[line].valid === 1'b1) check_known("uc_inval", $isunknown(uc_inval[line]));
      end
      if (itlb_dm_req_valid === 1'b1) begin
        check_known("itlb_dm_req", $isunknown({itlb_dm_req_va, itlb_dm_req_hi_fault}));
      end
      if (itlb_pf_req_valid === 1'b1) check_known("itlb_pf_req_va", $isunknown(itlb_pf_req_va));
      if (err.valid === 1'b1) check_known("err", $isunknown(err));

      // AR payload and burst shape
      if (m_axi_arvalid === 1'b1) begin
        check_known("m_axi_ar", $isunknown(m_axi_ar));
        if (m_axi_arready) bursts_taken++;
        if (m_axi_ar.len !== 8'd1 || m_axi_ar.size !== 3'd5 || m_axi_ar.burst !== AXI_BURST_INCR
            || m_axi_ar.addr[LINE_OFF_W-1:0] !== '0) begin
          bad_bursts++;
        end
      end

      // Packets in fetch order, parcels from the memory
      if (fpkt_valid === 1'b1) begin
        check_known("fpkt", $isunknown(fpkt));
        if (fpkt_ready === 1'b1) begin
          packets++;
          if (expected_block.size() == 0) begin
            check_true("packet with no block fetched", 1'b0);
          end else begin
            delivered = expected_block.pop_front();
            check_true($sformatf("packet for %h, expected %h", fpkt.block.start, delivered.start),
                       fpkt.block.start === delivered.start && fpkt.block.len === delivered.len);
            for (int parcel = 0; parcel < int'(delivered.len) / 2; parcel++) begin
              address = PA_W'(delivered.start) + PA_W'(2 * parcel);
              if (fpkt.parcels[parcel] !== parcel_at(address)) bad_parcels++;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // Sequential blocks with no transfer miss and fill, a run-ahead and a
  // call-graph line follow, then FENCE.I empties the cache and the first
  // blocks are fetched again.
  task automatic fetch(input int number, input logic [VA_W-1:0] start);
    wh_block_t block;
    block = '0;
    block.start = start;
    block.len = BLOCK_OFF_W'(CFG.fetch_bytes);
    @(negedge clk) begin
      fetch_valid = 1'b1;
      fetch_ptr   = wh_ftq_ptr_t'(number);
      fetch_block = block;
    end
    while (fetch_ready !== 1'b1) @(negedge clk);
    expected_block.push_back(block);
    @(posedge clk);
    #1 fetch_valid = 1'b0;
  endtask

  task automatic line_request(input logic call_graph, input logic [VA_W-1:0] va);
    @(negedge clk) begin
      if (call_graph) begin
        cgp_valid = 1'b1;
        cgp_req.pair = va[VA_W-1:LINE_OFF_W+1];
        cgp_req.lines = 2'b11;
      end else begin
        ra_valid = 1'b1;
        ra_req.va = va;
        ra_req.prefetch = 1'b0;
      end
    end
    while ((call_graph ? cgp_ready : ra_ready) !== 1'b1) @(negedge clk);
    @(posedge clk);
    #1 begin
      ra_valid  = 1'b0;
      cgp_valid = 1'b0;
    end
  endtask

  task automatic drain();
    for (int cycle = 0; cycle < 20 * RUN_CYCLES && expected_block.size() != 0; cycle++) begin
      @(posedge clk);
    end
    check_true($sformatf("%0d blocks not delivered", expected_block.size()),
               expected_block.size() == 0);
  endtask

  initial begin
    int lines;
    gate_reset();

    for (int block = 0; block < BLOCKS; block++) begin
      fetch(block, BOOT_PC + VA_W'(block * CFG.fetch_bytes));
    end
    drain();

    line_request(1'b0, RUN_AHEAD_VA);
    line_request(1'b1, CALL_GRAPH_VA);
    repeat (RUN_CYCLES) @(posedge clk);

    @(negedge clk) begin
      flush.valid = 1'b1;
      flush.all = 1'b1;
      flush.src = FL_BACKEND;
      fence_i = 1'b1;
    end
    @(negedge clk) begin
      flush   = '0;
      fence_i = 1'b0;
    end
    for (int block = 0; block < REFETCH_BLOCKS; block++) begin
      fetch(BLOCKS + block, BOOT_PC + VA_W'(block * CFG.fetch_bytes));
    end
    drain();
    repeat (RUN_CYCLES) @(posedge clk);

    @(negedge clk);
    lines = BLOCKS * CFG.fetch_bytes / LINE_BYTES + 4;
    check_true($sformatf("%0d packets", packets), packets == BLOCKS + REFETCH_BLOCKS);
    check_true($sformatf("%0d bursts, expected at least %0d", bursts_taken, lines),
               bursts_taken >= lines);
    check_true($sformatf("%0d bursts of the wrong shape", bad_bursts), bad_bursts == 0);
    check_true($sformatf("%0d parcels differ from memory", bad_parcels), bad_parcels == 0);
    gate_finish($sformatf("%0d packets, %0d bursts", packets, bursts_taken));
  end
endmodule
