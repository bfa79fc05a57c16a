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
      // MACRO TILING
      // -----------------------------------------------------------------------
      localparam logic TWO_PORT = 1'b0;
      localparam wh_ram_pkg::ram_macro_e MACRO = wh_ram_pkg::pick_macro(TWO_PORT, DEPTH, WIDTH);
      localparam int unsigned M_DEPTH = wh_ram_pkg::SHAPE[MACRO].depth;
      localparam int unsigned M_WIDTH = wh_ram_pkg::SHAPE[MACRO].width;
      localparam int unsigned M_ADDR_W = $clog2(M_DEPTH);
      localparam int unsigned ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
      localparam int unsigned COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
      localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam int unsigned PAD_W = COLS * M_WIDTH;

      logic [M_ADDR_W-1:0] macro_addr;
      logic [ROW_W-1:0] row;
      logic [ROW_W-1:0] read_row;  // row of the last read
      logic [PAD_W-1:0] wdata_pad;
      logic [PAD_W-1:0] row_rdata[ROWS];

      // A wrapper shallower than the macro leaves the upper address bits zero.
      if (ADDR_W > M_ADDR_W) begin : g_split
        assign macro_addr = addr[M_ADDR_W-1:0];
        assign row = ROW_W'(addr[ADDR_W-1:M_ADDR_W]);
      end else begin : g_whole
        assign macro_addr = M_ADDR_W'(addr);
        assign row = '0;
      end

      assign wdata_pad = PAD_W'(wdata);

      always_ff @(posedge clk) begin
        if (read) begin
          read_row <= row;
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
        logic ce;

        assign ce = req && (row == ROW_W'(r));

        for (genvar c = 0; c < COLS; c++) begin : g_col
          logic [M_WIDTH-1:0] wd;
          logic [M_WIDTH-1:0] rd;

          assign wd = wdata_pad[c*M_WIDTH+:M_WIDTH];
          assign row_rdata[r][c*M_WIDTH+:M_WIDTH] = rd;

          case (MACRO)
            wh_ram_pkg::FAKERAM7_64X21: begin : g_cell
              fakeram7_64x21 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            wh_ram_pkg::FAKERAM7_64X25: begin : g_cell
              fakeram7_64x25 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            wh_ram_pkg::FAKERAM7_64X28: begin : g_cell
              fakeram7_64x28 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            wh_ram_pkg::FAKERAM7_64X256: begin : g_cell
              fakeram7_64x256 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            wh_ram_pkg::FAKERAM7_128X64: begin : g_cell
              fakeram7_128x64 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            wh_ram_pkg::FAKERAM7_256X32: begin : g_cell
              fakeram7_256x32 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            wh_ram_pkg::FAKERAM7_256X34: begin : g_cell
              fakeram7_256x34 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            wh_ram_pkg::FAKERAM7_256X256: begin : g_cell
              fakeram7_256x256 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            wh_ram_pkg::FAKERAM7_2048X39: begin : g_cell
              fakeram7_2048x39 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            wh_ram_pkg::FAKERAM_32X46: begin : g_cell
              fakeram_32x46 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            wh_ram_pkg::FAKERAM_64X20: begin : g_cell
              fakeram_64x20 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            wh_ram_pkg::FAKERAM_64X22: begin : g_cell
              fakeram_64x22 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            wh_ram_pkg::FAKERAM_256X64: begin : g_cell
              fakeram_256x64 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            wh_ram_pkg::FAKERAM_256X128: begin : g_cell
              fakeram_256x128 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            default: begin : g_cell
              fakeram_512x8 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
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
