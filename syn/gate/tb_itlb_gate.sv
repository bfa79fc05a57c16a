// Reset of the routed ITLB netlist from unknown register values.
module tb_itlb_gate;
  import wh_pkg::*;

  localparam string GATE_NAME = "tb_itlb_gate";
  localparam int LOOKUPS = 8;
  localparam logic [VA_W-1:0] CODE_VA = VA_W'(64'h0000_0040_0000);
  localparam logic [SATP_PPN_W-1:0] ROOT_PPN = SATP_PPN_W'(20'h8_0000);
  localparam logic [PPN_W-1:0] CODE_PPN = PPN_W'(20'h8_1234);

  `include "wh_gate_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  wh_priv_e priv;
  wh_satp_t satp;
  wh_sfence_t sfence;
  logic flush_all;
  logic dm_req_valid;
  logic [VA_W-1:0] dm_req_va;
  logic dm_req_hi_fault;
  wh_xlate_t dm_rsp;
  logic pf_req_valid;
  logic [VA_W-1:0] pf_req_va;
  wh_xlate_t pf_rsp;
  logic walk_req_valid;
  logic walk_req_ready;
  wh_walk_req_t walk_req;
  logic walk_rsp_valid;
  wh_walk_rsp_t walk_rsp;
  logic walk_busy;

  wh_itlb dut (
      .clk(clk),
      .rst_n(rst_n),
      .priv(priv),
      .satp(satp),
      .sfence(sfence),
      .flush_all(flush_all),
      .dm_req_valid(dm_req_valid),
      .dm_req_va(dm_req_va),
      .dm_req_hi_fault(dm_req_hi_fault),
      .dm_rsp(dm_rsp),
      .pf_req_valid(pf_req_valid),
      .pf_req_va(pf_req_va),
      .pf_rsp(pf_rsp),
      .walk_req_valid(walk_req_valid),
      .walk_req_ready(walk_req_ready),
      .walk_req(walk_req),
      .walk_rsp_valid(walk_rsp_valid),
      .walk_rsp(walk_rsp),
      .walk_busy(walk_busy)
  );

  // ---------------------------------------------------------------------------
  // IDLE INPUTS
  // ---------------------------------------------------------------------------
  initial begin
    priv = PRIV_M;
    satp = '0;
    sfence = '0;
    flush_all = 1'b0;
    dm_req_valid = 1'b0;
    dm_req_va = CODE_VA;
    dm_req_hi_fault = 1'b0;
    pf_req_valid = 1'b0;
    pf_req_va = CODE_VA;
    walk_req_ready = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // PAGE WALKER
  // ---------------------------------------------------------------------------
  // Every walk ends one cycle after its request in an executable 4 KB leaf.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_rsp_valid <= 1'b0;
    else walk_rsp_valid <= walk_req_valid && walk_req_ready;
  end

  always_comb begin
    walk_rsp = '0;
    walk_rsp.ppn = CODE_PPN;
    walk_rsp.a = 1'b1;
    walk_rsp.x = 1'b1;
    walk_rsp.u = priv == PRIV_U;
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Hit, miss, the walk request and the busy flag must be known from the reset
  // edge on, and a response or request whenever it is valid.
  int hits = 0;

  always @(negedge clk) begin
    if (checking) begin
      check_known("dm_rsp.hit", $isunknown(dm_rsp.hit));
      check_known("dm_rsp.miss", $isunknown(dm_rsp.miss));
      check_known("pf_rsp.hit", $isunknown(pf_rsp.hit));
      check_known("pf_rsp.miss", $isunknown(pf_rsp.miss));
      check_known("walk_req_valid", $isunknown(walk_req_valid));
      check_known("walk_busy", $isunknown(walk_busy));
      if (dm_rsp.hit === 1'b1) begin
        check_known("dm_rsp", $isunknown(dm_rsp));
        hits++;
      end
      if (pf_rsp.hit === 1'b1) check_known("pf_rsp", $isunknown(pf_rsp));
      if (walk_req_valid === 1'b1) check_known("walk_req", $isunknown(walk_req));
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // Lookups with translation off, then under Sv39 in supervisor mode, where
  // the first one walks and the rest hit.
  task automatic lookup(input logic [VA_W-1:0] va);
    @(negedge clk) begin
      dm_req_valid = 1'b1;
      dm_req_va = va;
      pf_req_valid = 1'b1;
      pf_req_va = va + VA_W'(64);
    end
    @(negedge clk) begin
      dm_req_valid = 1'b0;
      pf_req_valid = 1'b0;
    end
  endtask

  initial begin
    gate_reset();

    for (int index = 0; index < LOOKUPS; index++) lookup(CODE_VA + VA_W'(8 * index));

    @(negedge clk) begin
      priv = PRIV_S;
      satp.mode = SATP_SV39;
      satp.ppn = ROOT_PPN;
    end
    for (int index = 0; index < LOOKUPS; index++) begin
      lookup(CODE_VA + VA_W'(8 * index));
      while (walk_busy !== 1'b0) @(negedge clk);
    end
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);
    check_true($sformatf("only %0d hits after reset", hits), hits >= LOOKUPS);
    gate_finish($sformatf("%0d hits", hits));
  end
endmodule
