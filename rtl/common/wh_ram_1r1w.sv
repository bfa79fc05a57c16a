// Two-port RAM wrapper, one read and one write port, registered read.
module wh_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic clk,
  input  logic re,
  input  logic [ADDR_W-1:0] raddr,
  output logic [WIDTH-1:0] rdata,
  input  logic we,
  input  logic [ADDR_W-1:0] waddr,
  input  logic [WIDTH-1:0] wdata
);

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  // A read of the row being written in the same cycle returns the old word.
  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

`ifndef SYNTHESIS
  // Fault injection for the testbench: flip one stored bit.
  function automatic void flip(input int unsigned row, input int unsigned bit_index);
    mem[row][bit_index] = ~mem[row][bit_index];
  endfunction
`endif

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_raddr_range: assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH));
  a_waddr_range: assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH));
`endif

endmodule
