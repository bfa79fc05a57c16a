// Array of platform RAM macros behind both RAM wrappers, rows by address and columns by bit.
module wh_ram_tiles #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit TWO_PORT = 1'b0,  // register files with a read and a write port
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic re,
    input logic [ADDR_W-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input logic we,
    input logic [ADDR_W-1:0] waddr,
    input logic [WIDTH-1:0] wdata,
`ifndef SYNTHESIS
    // Fault injection from the wrapper: a new count flips the named bit.
    input int unsigned flip_count,
    input int unsigned flip_row,
    input int unsigned flip_bit,
`endif
    input logic clk
);

  localparam wh_ram_pkg::ram_macro_e MACRO = wh_ram_pkg::pick_macro(TWO_PORT, DEPTH, WIDTH);
  localparam int unsigned M_DEPTH = wh_ram_pkg::SHAPE[MACRO].depth;
  localparam int unsigned M_WIDTH = wh_ram_pkg::SHAPE[MACRO].width;
  localparam int unsigned M_ADDR_W = $clog2(M_DEPTH);
  localparam int unsigned ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
  localparam int unsigned COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * M_WIDTH;

  // ---------------------------------------------------------------------------
  // ADDRESS SPLIT
  // ---------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------
  // TILES
  // ---------------------------------------------------------------------------
  // A one-port macro takes the read address for reads and writes alike,
  // which the one-port wrapper drives on both ports.
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic ren;
    logic wen;
    logic [M_ADDR_W-1:0] addr;

    assign ren  = re && (rrow == ROW_W'(r));
    assign wen  = we && (wrow == ROW_W'(r));
    assign addr = macro_raddr;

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
        wh_ram_pkg::FAKEREGFILE_128X64: begin : g_cell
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
        wh_ram_pkg::FAKERAM7_64X21: begin : g_cell
          fakeram7_64x21 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        wh_ram_pkg::FAKERAM7_64X25: begin : g_cell
          fakeram7_64x25 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        wh_ram_pkg::FAKERAM7_64X28: begin : g_cell
          fakeram7_64x28 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        wh_ram_pkg::FAKERAM7_64X256: begin : g_cell
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        wh_ram_pkg::FAKERAM7_128X64: begin : g_cell
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        wh_ram_pkg::FAKERAM7_256X32: begin : g_cell
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        wh_ram_pkg::FAKERAM7_256X34: begin : g_cell
          fakeram7_256x34 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        wh_ram_pkg::FAKERAM7_256X256: begin : g_cell
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        wh_ram_pkg::FAKERAM7_2048X39: begin : g_cell
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        wh_ram_pkg::FAKERAM_32X46: begin : g_cell
          fakeram_32x46 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        wh_ram_pkg::FAKERAM_64X20: begin : g_cell
          fakeram_64x20 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        wh_ram_pkg::FAKERAM_64X22: begin : g_cell
          fakeram_64x22 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        wh_ram_pkg::FAKERAM_256X64: begin : g_cell
          fakeram_256x64 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        wh_ram_pkg::FAKERAM_256X128: begin : g_cell
          fakeram_256x128 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
        default:
        begin : g_cell
          fakeram_512x8 u_macro (
              .clk(clk),
              .ce_in(ren || wen),
              .we_in(wen),
              .addr_in(addr),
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

endmodule
