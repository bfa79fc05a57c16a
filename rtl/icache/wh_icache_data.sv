// I-cache data arrays: a lower-half and an upper-half bank per way, each with its own index.
module wh_icache_data #(
    parameter int unsigned WAYS = 8,
    parameter int unsigned SETS = 128,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned HALF_W = 256,
    localparam int unsigned WORD_W = 32,
    localparam int unsigned WORDS = HALF_W / WORD_W,
    localparam int unsigned ENTRY_W = HALF_W + WORDS
) (
    input logic clk,

    // Lookup
    input logic [SET_W-1:0] rd_set_lo,
    input logic [WAYS-1:0] rd_re_lo,
    input logic [SET_W-1:0] rd_set_hi,
    input logic [WAYS-1:0] rd_re_hi,
    output logic [WAYS-1:0][HALF_W-1:0] rd_lo,
    output logic [WAYS-1:0] rd_perr_lo,
    output logic [WAYS-1:0][HALF_W-1:0] rd_hi,
    output logic [WAYS-1:0] rd_perr_hi,

    // Fill beat
    input logic wr_valid,
    input logic [SET_W-1:0] wr_set,
    input logic [WAY_W-1:0] wr_way,
    input logic wr_upper,
    input logic [HALF_W-1:0] wr_data
);

  // ---------------------------------------------------------------------------
  // PARITY GENERATION
  // ---------------------------------------------------------------------------
  logic [  WORDS-1:0] wr_par;
  logic [ENTRY_W-1:0] wr_entry;

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      wr_par[i] = ^wr_data[i*WORD_W+:WORD_W];
    end
  end

  assign wr_entry = {wr_par, wr_data};

  // ---------------------------------------------------------------------------
  // ARRAYS
  // ---------------------------------------------------------------------------
  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic we_way;
    logic [ENTRY_W-1:0] lo_q;
    logic [ENTRY_W-1:0] hi_q;

    assign we_way = wr_valid && (wr_way == WAY_W'(w));

    wh_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(ENTRY_W)
    ) u_lo (
        .clk(clk),
        .re(rd_re_lo[w]),
        .raddr(rd_set_lo),
        .rdata(lo_q),
        .we(we_way && !wr_upper),
        .waddr(wr_set),
        .wdata(wr_entry)
    );

    wh_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(ENTRY_W)
    ) u_hi (
        .clk(clk),
        .re(rd_re_hi[w]),
        .raddr(rd_set_hi),
        .rdata(hi_q),
        .we(we_way && wr_upper),
        .waddr(wr_set),
        .wdata(wr_entry)
    );

    // Parity check on every way, in parallel with the tag compare
    logic [WORDS-1:0] lo_bad;
    logic [WORDS-1:0] hi_bad;

    always_comb begin
      for (int i = 0; i < WORDS; i++) begin
        lo_bad[i] = ^{lo_q[HALF_W+i], lo_q[i*WORD_W+:WORD_W]};
        hi_bad[i] = ^{hi_q[HALF_W+i], hi_q[i*WORD_W+:WORD_W]};
      end
    end

    assign rd_lo[w] = lo_q[HALF_W-1:0];
    assign rd_hi[w] = hi_q[HALF_W-1:0];
    assign rd_perr_lo[w] = |lo_bad;
    assign rd_perr_hi[w] = |hi_bad;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_wr_way_range :
  assert property (@(posedge clk) wr_valid |-> (32'(wr_way) < WAYS));
`endif

endmodule
