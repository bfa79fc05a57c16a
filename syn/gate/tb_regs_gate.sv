// Reset of the routed register block netlist from unknown register values.
module tb_regs_gate;
  import wh_pkg::*;

  localparam string GATE_NAME = "tb_regs_gate";
  localparam int SOURCES = 4;
  localparam int ERR_W = $bits(wh_err_t);
  localparam int EVENT_CYCLES = 16;
  localparam logic [APB_ADDR_W-1:0] OFF_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] OFF_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] OFF_WD_LIMIT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] OFF_ERR_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] OFF_ERR_INFO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] OFF_CNT_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] OFF_UNMAPPED = 12'h300;
  localparam logic [31:0] ID_VALUE = 32'h5748_0100;

  `include "wh_gate_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  // The netlist carries the error sources as one vector, source 0 at the top.
  wh_apb_req_t apb_req;
  wh_apb_rsp_t apb_rsp;
  wh_settings_t settings;
  wh_perf_t perf;
  wh_err_t err_source[SOURCES];
  logic [SOURCES*ERR_W-1:0] err_in;
  logic err_irq;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      err_in[(SOURCES-1-source)*ERR_W+:ERR_W] = err_source[source];
    end
  end

  wh_regs dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .settings(settings),
      .perf(perf),
      .err_in(err_in),
      .err_irq(err_irq)
  );

  // ---------------------------------------------------------------------------
  // IDLE INPUTS
  // ---------------------------------------------------------------------------
  initial begin
    apb_req = '0;
    perf = '0;
    for (int source = 0; source < SOURCES; source++) err_source[source] = '0;
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // PREADY, err_irq and the settings must be known from the reset edge on,
  // and PRDATA and PSLVERR whenever PREADY is high.
  int transfers = 0;

  always @(negedge clk) begin
    if (checking) begin
      check_known("apb_rsp.pready", $isunknown(apb_rsp.pready));
      check_known("err_irq", $isunknown(err_irq));
      check_known("settings", $isunknown(settings));
      if (apb_rsp.pready === 1'b1) check_known("apb_rsp", $isunknown(apb_rsp));
    end
  end

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] address,
                            input logic [31:0] data, output logic [31:0] read_data);
    @(negedge clk) begin
      apb_req = '0;
      apb_req.psel = 1'b1;
      apb_req.pwrite = write;
      apb_req.paddr = address;
      apb_req.pwdata = data;
      apb_req.pstrb = 4'hf;
    end
    @(negedge clk) apb_req.penable = 1'b1;
    while (apb_rsp.pready !== 1'b1) @(negedge clk);
    read_data = apb_rsp.prdata;
    transfers++;
    @(posedge clk);
    @(negedge clk) apb_req = '0;
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] address, input logic [31:0] value);
    logic [31:0] seen;
    apb_access(1'b0, address, '0, seen);
    check_true($sformatf("read of %h gave %h, expected %h", address, seen, value), seen === value);
  endtask

  task automatic read_known(input logic [APB_ADDR_W-1:0] address);
    logic [31:0] seen;
    apb_access(1'b0, address, '0, seen);
    check_known($sformatf("read of %h", address), $isunknown(seen));
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // After the idle run: register reads and writes, an unmapped read, a few
  // cycles of counter events and one error record, each read back.
  initial begin
    logic [31:0] unused;
    gate_reset();

    expect_read(OFF_ID, ID_VALUE);
    apb_access(1'b1, OFF_WD_LIMIT, 32'h0000_0200, unused);
    expect_read(OFF_WD_LIMIT, 32'h0000_0200);
    read_known(OFF_CTRL);
    read_known(OFF_UNMAPPED);

    for (int cycle = 0; cycle < EVENT_CYCLES; cycle++) begin
      @(negedge clk) begin
        perf = '0;
        perf.block = 1'b1;
        perf.uops_ic = 4'd3;
        perf.mispredict = cycle[0];
        err_source[0] = '0;
        if (cycle == 0) begin
          err_source[0].valid = 1'b1;
          err_source[0].kind  = ERR_IC_DATA_PARITY;
          err_source[0].addr  = PA_W'(64'h8000_0040);
        end
      end
    end
    @(negedge clk) begin
      perf = '0;
      err_source[0] = '0;
    end
    repeat (4) @(posedge clk);

    read_known(OFF_ERR_STATUS);
    read_known(OFF_ERR_INFO);
    read_known(OFF_CNT_BASE);
    read_known(OFF_CNT_BASE + 12'h004);
    repeat (4) @(posedge clk);
    gate_finish($sformatf("%0d transfers", transfers));
  end
endmodule
