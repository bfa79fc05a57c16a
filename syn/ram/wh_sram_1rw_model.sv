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

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk;
    chunk = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) begin
        chunk = $urandom();
      end
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // The output is defined only after a read. Writes and idle cycles give a
  // new random word, drawn from the simulator's seed.
  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= random_word();
    end
  end

  // Row and bit numbers are 32 bits so that the testbench needs no casts.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void flip(input int unsigned row, input int unsigned bit_index);
    mem[row][bit_index] = ~mem[row][bit_index];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
