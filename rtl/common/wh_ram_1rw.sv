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

`ifndef WH_ASAP7_MACROS
  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  // Arrays over 4,096 bits become platform macros in synthesis through the
  // tiling further down, which the synthesis script selects with
  // WH_ASAP7_MACROS. Without it, the model below is what both the simulator
  // and the synthesis front end read.
  logic [WIDTH-1:0] mem[DEPTH];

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

`else
  // ---------------------------------------------------------------------------
  // MACRO SELECTION
  // ---------------------------------------------------------------------------
  // One-port macros of the ASAP7 platform.
  // The tiling with the smallest total macro area wins, and of equal areas
  // the one with fewer macros. Areas are the LEF outlines grown by the 2 um
  // placement halo on every side, in units of 0.01 square micrometres.
  localparam int unsigned SHAPES = 15;
  localparam int unsigned FLOP_LIMIT = 4096;

  typedef int unsigned shape_table_t[SHAPES];

  localparam shape_table_t SHAPE_DEPTH = '{
      64,
      64,
      64,
      64,
      128,
      256,
      256,
      256,
      2048,
      32,
      64,
      64,
      256,
      256,
      512
  };
  localparam shape_table_t SHAPE_WIDTH = '{
      21,
      25,
      28,
      256,
      64,
      32,
      34,
      256,
      39,
      46,
      20,
      22,
      64,
      128,
      8
  };

  localparam shape_table_t SHAPE_AREA = '{
      14455,
      17110,
      18630,
      189230,
      53043,
      56856,
      59478,
      327800,
      415070,
      15322,
      14166,
      15033,
      95312,
      182336,
      37628
  };

  function automatic int unsigned pick_shape();
    longint unsigned best_area;
    int unsigned best_count;
    int unsigned best;
    best_area = '1;
    best_count = '1;
    best = 0;
    for (int unsigned i = 0; i < SHAPES; i++) begin
      int unsigned rows;
      int unsigned cols;
      longint unsigned area;
      rows = (DEPTH + SHAPE_DEPTH[i] - 1) / SHAPE_DEPTH[i];
      cols = (WIDTH + SHAPE_WIDTH[i] - 1) / SHAPE_WIDTH[i];
      area = longint'(rows) * cols * SHAPE_AREA[i];
      if ((area < best_area) || ((area == best_area) && (rows * cols < best_count))) begin
        best_area = area;
        best_count = rows * cols;
        best = i;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_LIMIT;

  generate
    if (USE_MACROS) begin : g_store
      localparam int unsigned SHAPE = pick_shape();
      localparam int unsigned M_DEPTH = SHAPE_DEPTH[SHAPE];
      localparam int unsigned M_WIDTH = SHAPE_WIDTH[SHAPE];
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
        if (req && !we) begin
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

          case (SHAPE)
            0: begin : g_cell
              fakeram7_64x21 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            1: begin : g_cell
              fakeram7_64x25 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            2: begin : g_cell
              fakeram7_64x28 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            3: begin : g_cell
              fakeram7_64x256 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            4: begin : g_cell
              fakeram7_128x64 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            5: begin : g_cell
              fakeram7_256x32 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            6: begin : g_cell
              fakeram7_256x34 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            7: begin : g_cell
              fakeram7_256x256 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            8: begin : g_cell
              fakeram7_2048x39 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            9: begin : g_cell
              fakeram_32x46 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            10: begin : g_cell
              fakeram_64x20 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            11: begin : g_cell
              fakeram_64x22 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            12: begin : g_cell
              fakeram_256x64 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            13: begin : g_cell
              fakeram_256x128 u_macro (
                  .clk(clk),
                  .ce_in(ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            default:
            begin : g_cell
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
    end else begin : g_store
      logic [WIDTH-1:0] mem[DEPTH];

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

`endif

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) req |-> (32'(addr) < DEPTH));
`endif

endmodule
