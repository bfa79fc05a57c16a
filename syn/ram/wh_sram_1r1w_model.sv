// Simulation model of a platform register-file macro, one read and one write port.
module wh_sram_1r1w_model #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic rclk,
    input logic ren_in,
    input logic [ADDR_W-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [ADDR_W-1:0] waddr_in,
    input logic [WIDTH-1:0] wdata_in,
    input logic [WIDTH-1:0] wmask_in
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

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The output is defined only after a read, and a read of the row written at
  // the same edge returns the old word. Every other cycle gives a new random
  // word, drawn from the simulator's seed.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= random_word();
    end
  end

  // Row and bit numbers are 32 bits so that the testbench needs no casts.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void flip(input int unsigned row, input int unsigned bit_index);
    mem[row][bit_index] = ~mem[row][bit_index];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
