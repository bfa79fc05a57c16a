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
      // MACRO TILING
      // -----------------------------------------------------------------------
      localparam logic TWO_PORT = 1'b1;
      localparam wh_ram_pkg::ram_macro_e MACRO = wh_ram_pkg::pick_macro(TWO_PORT, DEPTH, WIDTH);
      localparam int unsigned M_DEPTH = wh_ram_pkg::SHAPE[MACRO].depth;
      localparam int unsigned M_WIDTH = wh_ram_pkg::SHAPE[MACRO].width;
      localparam int unsigned M_ADDR_W = $clog2(M_DEPTH);
      localparam int unsigned ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
      localparam int unsigned COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
      localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam int unsigned PAD_W = COLS * M_WIDTH;

      logic [M_ADDR_W-1:0] macro_raddr;
      logic [M_ADDR_W-1:0] macro_waddr;
      logic [ROW_W-1:0] rrow;
      logic [ROW_W-1:0] wrow;
      logic [ROW_W-1:0] read_row;  // row of the last read
      logic [PAD_W-1:0] wdata_pad;
      logic [PAD_W-1:0] row_rdata[ROWS];

      // A wrapper shallower than the macro leaves the upper address bits zero.
      if (ADDR_W > M_ADDR_W) begin : g_split
        assign macro_raddr = raddr[M_ADDR_W-1:0];
        assign macro_waddr = waddr[M_ADDR_W-1:0];
        assign rrow = ROW_W'(raddr[ADDR_W-1:M_ADDR_W]);
        assign wrow = ROW_W'(waddr[ADDR_W-1:M_ADDR_W]);
      end else begin : g_whole
        assign macro_raddr = M_ADDR_W'(raddr);
        assign macro_waddr = M_ADDR_W'(waddr);
        assign rrow = '0;
        assign wrow = '0;
      end

      assign wdata_pad = PAD_W'(wdata);

      always_ff @(posedge clk) begin
        if (re) begin
          read_row <= rrow;
        end
      end

      assign rdata = row_rdata[read_row][WIDTH-1:0];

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

      // Tiles
      for (genvar r = 0; r < ROWS; r++) begin : g_row
        logic ren;
        logic wen;

        assign ren = re && (rrow == ROW_W'(r));
        assign wen = we && (wrow == ROW_W'(r));

        for (genvar c = 0; c < COLS; c++) begin : g_col
          logic [M_WIDTH-1:0] wd;
          logic [M_WIDTH-1:0] rd;

          assign wd = wdata_pad[c*M_WIDTH+:M_WIDTH];
          assign row_rdata[r][c*M_WIDTH+:M_WIDTH] = rd;

          case (MACRO)
            wh_ram_pkg::FAKEREGFILE_32X46: begin : g_cell
              fakeregfile_32x46 u_macro (
                  .rclk(clk),
                  .ren_in(ren),
                  .raddr_in(macro_raddr),
                  .rdata_out(rd),
                  .wclk(clk),
                  .wen_in(wen),
                  .waddr_in(macro_waddr),
                  .wdata_in(wd),
                  .wmask_in('1)
              );
            end
            wh_ram_pkg::FAKEREGFILE_64X64: begin : g_cell
              fakeregfile_64x64 u_macro (
                  .rclk(clk),
                  .ren_in(ren),
                  .raddr_in(macro_raddr),
                  .rdata_out(rd),
                  .wclk(clk),
                  .wen_in(wen),
                  .waddr_in(macro_waddr),
                  .wdata_in(wd),
                  .wmask_in('1)
              );
            end
            default: begin : g_cell
              fakeregfile_128x64 u_macro (
                  .rclk(clk),
                  .ren_in(ren),
                  .raddr_in(macro_raddr),
                  .rdata_out(rd),
                  .wclk(clk),
                  .wen_in(wen),
                  .waddr_in(macro_waddr),
                  .wdata_in(wd),
                  .wmask_in('1)
              );
            end
          endcase

`ifndef SYNTHESIS
          // Fault injection reaches the macro that holds the bit.
          always @(flip_count) begin
            if ((flip_row / M_DEPTH == r) && (flip_bit / M_WIDTH == c)) begin
              g_cell.u_macro.flip(flip_row % M_DEPTH, flip_bit % M_WIDTH);
            end
          end
`endif
        end
      end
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
