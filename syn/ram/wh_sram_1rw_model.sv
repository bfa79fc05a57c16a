// Simulation model of a one-port platform SRAM macro with a registered read.
module wh_sram_1rw_model #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [ADDR_W-1:0] addr_in,
    input logic [WIDTH-1:0] wd_in,
    output logic [WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // The output changes only on a read, so it holds through writes and idle
  // cycles as the RAM wrapper requires.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

  // Row and bit numbers are 32 bits so that the testbench needs no casts.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void flip(input int unsigned row, input int unsigned bit_index);
    mem[row][bit_index] = ~mem[row][bit_index];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
