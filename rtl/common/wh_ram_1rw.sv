// Single-port RAM wrapper with a registered read and whole-word writes.
module wh_ram_1rw #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic clk,
  input  logic req,
  input  logic we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0] wdata,
  output logic [WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  // Arrays over 4,096 bits become a platform macro in synthesis through the
  // RAM mapping of the synthesis script. The model below is what both the
  // simulator and the synthesis front end read.
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (req && we) begin
      mem[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (req && !we) begin
      rdata <= mem[addr];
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
  a_addr_range: assert property (@(posedge clk) req |-> (32'(addr) < DEPTH));
`endif

endmodule
