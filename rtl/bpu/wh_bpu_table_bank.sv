// Predictor table of one-port RAM banks, cleared by a sweep after reset, read together and written one by one by training.
module wh_bpu_table_bank #(
    parameter int unsigned BANKS = 2,
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 8,
    parameter logic [WIDTH-1:0] INIT = '0,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Read of every bank at its own index
    input logic read_req,
    input logic [BANKS-1:0][IDX_W-1:0] read_idx,

    // Training writes, never in a read cycle
    input logic [BANKS-1:0] wr_we,
    input logic [BANKS-1:0][IDX_W-1:0] wr_idx,
    input logic [BANKS-1:0][WIDTH-1:0] wr_data,

    output logic [BANKS-1:0][WIDTH-1:0] rdata,
    output logic sweep_done
);

  // ---------------------------------------------------------------------------
  // SWEEP
  // ---------------------------------------------------------------------------
  logic [IDX_W-1:0] sweep_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_idx  <= '0;
      sweep_done <= 1'b0;
    end else if (!sweep_done) begin
      sweep_idx <= sweep_idx + IDX_W'(1);
      if (sweep_idx == IDX_W'(DEPTH - 1)) begin
        sweep_done <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BANKS
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic req;
    logic we;
    logic [IDX_W-1:0] addr;
    logic [WIDTH-1:0] wdata;

    always_comb begin
      we   = !sweep_done || wr_we[b];
      req  = we || read_req;
      addr = read_idx[b];
      if (!sweep_done) begin
        addr = sweep_idx;
      end else if (we) begin
        addr = wr_idx[b];
      end
    end

    // The data does not wait for the write decision, which arrives late
    // from the restart and is left to steer only the address.
    assign wdata = sweep_done ? wr_data[b] : INIT;

    wh_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk(clk),
        .req(req),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .rdata(rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert ((1 << IDX_W) == DEPTH);
  end

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_no_read_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) read_req |-> sweep_done);
  a_no_write_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) (|wr_we) |-> sweep_done);
  a_no_write_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) (|wr_we) |-> !read_req);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
