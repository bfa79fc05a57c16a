// Single-port RAM wrapper with a registered read and whole-word writes.
module wh_ram_1rw #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic req,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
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

  logic read;

  assign read = req && !we;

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
          .TWO_PORT(1'b0)
      ) u_tiles (
          .re(read),
          .raddr(addr),
          .rdata(rdata),
          .we(req && we),
          .waddr(addr),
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
        if (req && we) begin
          mem[addr] <= wdata;
        end
      end

      // Read data is valid only in the cycle after a read. In simulation every
      // other cycle gives random data, as the platform macros do, so that a
      // unit that reuses a stale word fails its tests.
      always_ff @(posedge clk) begin
        if (read) begin
          rdata <= mem[addr];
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
  a_addr_range :
  assert property (@(posedge clk) req |-> (32'(addr) < DEPTH));
`endif

endmodule
