// Reset of the whole front-end netlist from unknown register values.
module tb_ifu_gate;
  import wh_pkg::*;

  localparam string GATE_NAME = "tb_ifu_gate";
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int DELIVER_W = CFG.deliver_w;
  localparam int UOP_W = $bits(wh_uop_t);
  localparam int FEED_CYCLES = 400;
  localparam int FILL_BEATS_MAX = 16;
  localparam logic [XLEN-1:0] BOOT_PC = 64'h0000_0000_8000_0000;
  localparam logic [31:0] NOP = 32'h0000_0013;  // addi x0, x0, 0

`include "wh_gate_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  // The netlist carries the delivery lanes as one vector, lane 0 at the top.
  logic [XLEN-1:0] boot_pc;
  wh_apb_req_t apb_req;
  wh_apb_rsp_t apb_rsp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  wh_axi_ar_t m_axi_ar;
  logic m_axi_rvalid;
  logic m_axi_rready;
  wh_axi_r_t m_axi_r;
  logic [DELIVER_W-1:0] deliver_valid;
  logic [DELIVER_W*UOP_W-1:0] deliver_uop;
  logic deliver_ready;
  logic redirect_valid;
  wh_redirect_t redirect;
  logic commit_valid;
  wh_commit_t commit;
  logic walk_req_valid;
  logic walk_req_ready;
  wh_walk_req_t walk_req;
  logic walk_rsp_valid;
  wh_walk_rsp_t walk_rsp;
  logic err_irq;

  wh_ifu dut (
      .clk(clk),
      .rst_n(rst_n),
      .boot_pc(boot_pc),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_ar(m_axi_ar),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_r(m_axi_r),
      .deliver_valid(deliver_valid),
      .deliver_uop(deliver_uop),
      .deliver_ready(deliver_ready),
      .redirect_valid(redirect_valid),
      .redirect(redirect),
      .commit_valid(commit_valid),
      .commit(commit),
      .walk_req_valid(walk_req_valid),
      .walk_req_ready(walk_req_ready),
      .walk_req(walk_req),
      .walk_rsp_valid(walk_rsp_valid),
      .walk_rsp(walk_rsp),
      .err_irq(err_irq)
  );

  // ---------------------------------------------------------------------------
  // IDLE INPUTS
  // ---------------------------------------------------------------------------
  // Translation is off after reset, so no walk is asked for. Nothing commits,
  // so fetch runs until the FTQ is full.
  initial begin
    boot_pc = BOOT_PC;
    apb_req = '0;
    m_axi_rvalid = 1'b0;
    m_axi_r = '0;
    deliver_ready = 1'b1;
    redirect_valid = 1'b0;
    redirect = '0;
    commit_valid = 1'b0;
    commit = '0;
    walk_req_ready = 1'b1;
    walk_rsp_valid = 1'b0;
    walk_rsp = '0;
  end

  // ---------------------------------------------------------------------------
  // FILLS
  // ---------------------------------------------------------------------------
  // Every read address is accepted, and the bursts are answered in order
  // with lines of NOPs, one beat a cycle.
  logic [AXI_ID_W-1:0] fill_id[$];
  int fill_beats[$];
  int beat = 0;
  int fills = 0;

  assign m_axi_arready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_id.delete();
      fill_beats.delete();
      beat = 0;
    end else begin
      if (m_axi_rvalid && m_axi_rready) begin
        if (beat + 1 == fill_beats[0]) begin
          void'(fill_id.pop_front());
          void'(fill_beats.pop_front());
          beat = 0;
          fills++;
        end else begin
          beat++;
        end
      end
      if (m_axi_arvalid === 1'b1) begin
        fill_id.push_back(m_axi_ar.id);
        fill_beats.push_back(int'(m_axi_ar.len) + 1);
      end
    end
    #1;
    m_axi_rvalid = fill_id.size() != 0;
    m_axi_r = '0;
    if (fill_id.size() != 0) begin
      m_axi_r.id   = fill_id[0];
      m_axi_r.data = {(AXI_DATA_W / 32) {NOP}};
      m_axi_r.resp = AXI_RESP_OKAY;
      m_axi_r.last = beat + 1 == fill_beats[0];
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Every valid and ready, the APB response and the interrupt must be known
  // from the reset edge on, and a payload whenever its valid is high.
  int delivered = 0;
  int cycles = 0;

  always @(negedge clk) begin
    if (checking) begin
      cycles++;
      check_known("apb_rsp.pready", $isunknown(apb_rsp.pready));
      check_known("apb_rsp.pslverr", $isunknown(apb_rsp.pslverr));
      check_known("m_axi_arvalid", $isunknown(m_axi_arvalid));
      check_known("m_axi_rready", $isunknown(m_axi_rready));
      check_known("deliver_valid", $isunknown(deliver_valid));
      check_known("walk_req_valid", $isunknown(walk_req_valid));
      check_known("err_irq", $isunknown(err_irq));
      if (m_axi_arvalid === 1'b1) begin
        check_known("m_axi_ar", $isunknown(m_axi_ar));
        check_true("fill burst within bounds", int'(m_axi_ar.len) < FILL_BEATS_MAX);
      end
      if (walk_req_valid === 1'b1) check_known("walk_req", $isunknown(walk_req));
      for (int lane = 0; lane < DELIVER_W; lane++) begin
        if (deliver_valid[lane] === 1'b1) begin
          check_known("deliver_uop", $isunknown(deliver_uop[(DELIVER_W-1-lane)*UOP_W+:UOP_W]));
          if (deliver_ready) delivered++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    gate_reset();
    for (int cycle = 0; cycle < FEED_CYCLES && delivered == 0; cycle++) @(posedge clk);
    repeat (RUN_CYCLES) @(posedge clk);
    check_true("fill after reset", fills != 0);
    check_true("micro-op delivered after reset", delivered != 0);
    gate_finish($sformatf("%0d cycles, %0d fills, %0d micro-ops delivered", cycles, fills,
                          delivered));
  end
endmodule
