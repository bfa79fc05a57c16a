// Two-port RAM wrapper, one read and one write port, registered read.
module wh_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic re,
    input logic [ADDR_W-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input logic we,
    input logic [ADDR_W-1:0] waddr,
    input logic [WIDTH-1:0] wdata
);

  // ---------------------------------------------------------------------------
  // STORAGE CHOICE
  // ---------------------------------------------------------------------------
  // The synthesis script and the macro bench define WH_ASAP7_MACROS, and
  // arrays over the flop limit are then tiled from platform macros. Every
  // other array, and every array without the define, is the flop model.
`ifdef WH_ASAP7_MACROS
  localparam bit USE_MACROS = (DEPTH * WIDTH) > wh_ram_pkg::FLOP_LIMIT;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

`ifndef SYNTHESIS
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
`endif

  generate
    if (USE_MACROS) begin : g_store
`ifdef WH_ASAP7_MACROS
      // -----------------------------------------------------------------------
      // MACRO ARRAY
      // -----------------------------------------------------------------------
`ifndef SYNTHESIS
      int unsigned flip_count = 0;
      int unsigned flip_row;
      int unsigned flip_bit;

      function automatic void flip_store(input int unsigned row_index,
                                         input int unsigned bit_index);
        flip_row = row_index;
        flip_bit = bit_index;
        flip_count++;
      endfunction
`endif

      wh_ram_tiles #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .TWO_PORT(1'b1)
      ) u_tiles (
          .re(re),
          .raddr(raddr),
          .rdata(rdata),
          .we(we),
          .waddr(waddr),
          .wdata(wdata),
`ifndef SYNTHESIS
          .flip_count(flip_count),
          .flip_row(flip_row),
          .flip_bit(flip_bit),
`endif
          .clk(clk)
      );

`endif
    end else begin : g_store
      // -----------------------------------------------------------------------
      // FLOP MODEL
      // -----------------------------------------------------------------------
      logic [WIDTH-1:0] mem[DEPTH];

      always_ff @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      // A read of the row being written in the same cycle returns the old word.
      // Read data is valid only in the cycle after a read. In simulation every
      // other cycle gives random data, as the platform macros do, so that a
      // unit that reuses a stale word fails its tests.
      always_ff @(posedge clk) begin
        if (re) begin
          rdata <= mem[raddr];
        end
`ifndef SYNTHESIS
        else begin
          rdata <= random_word();
        end
`endif
      end

`ifndef SYNTHESIS
      function automatic void flip_store(input int unsigned row_index,
                                         input int unsigned bit_index);
        mem[row_index][bit_index] = ~mem[row_index][bit_index];
      endfunction
`endif
    end
  endgenerate

`ifndef SYNTHESIS
  // Fault injection for the testbench: flip one stored bit.
  function automatic void flip(input int unsigned row, input int unsigned bit_index);
    g_store.flip_store(row, bit_index);
  endfunction
`endif

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_raddr_range :
  assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH));
  a_waddr_range :
  assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH));
`endif

endmodule
