// Tag and data arrays of the micro-op cache, with valid bits, victim choice and parity.
module wh_uop_cache_array #(
    parameter  int unsigned SETS   = 64,
    parameter  int unsigned WAYS   = 8,
    parameter  int unsigned TAG_W  = 41,
    parameter  int unsigned DATA_W = 1024,
    localparam int unsigned SET_W  = $clog2(SETS),
    localparam int unsigned WAY_W  = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned HASH_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Tag read, data one cycle later
    input logic tag_re,
    input logic [SET_W-1:0] tag_set,
    output logic [WAYS-1:0] tag_set_valid,  // valid bits of tag_set in this cycle
    output logic [WAYS-1:0][TAG_W-1:0] tag_rd,
    output logic [WAYS-1:0] tag_perr,

    // Data read of one way, word one cycle later
    input logic data_re,
    input logic [SET_W-1:0] data_set,
    input logic [WAY_W-1:0] data_way,
    output logic [DATA_W-1:0] data_rd,

    // Current valid bits of a set
    input  logic [SET_W-1:0] chk_set,
    output logic [ WAYS-1:0] chk_valid,

    // Line install
    input logic wr_valid,
    input logic [SET_W-1:0] wr_set,
    input logic [TAG_W-1:0] wr_tag,
    input logic [DATA_W-1:0] wr_data,
    output logic wr_done,  // the line was new and is written

    // Clears
    input logic clr_all,
    input logic [3:0] clr_set_valid,
    input logic [3:0][SET_W-1:0] clr_set,
    input logic [1:0] clr_ways_valid,
    input logic [1:0][SET_W-1:0] clr_ways_set,
    input logic [1:0][WAYS-1:0] clr_ways
);

  // ---------------------------------------------------------------------------
  // VALID BITS
  // ---------------------------------------------------------------------------
  logic [SETS-1:0][WAYS-1:0] valid_q;
  logic [WAY_W-1:0] rr_q;  // round-robin victim when the set is full
  logic [WAY_W-1:0] wr_way;
  logic [SETS-1:0][WAYS-1:0][HASH_W-1:0] hash_q;
  logic [HASH_W-1:0] wr_hash;
  logic wr_dup;
  logic install;

  function automatic logic [HASH_W-1:0] fold(input logic [TAG_W-1:0] tag);
    logic [HASH_W-1:0] h;
    h = '0;
    for (int i = 0; i < TAG_W; i++) begin
      h[i%HASH_W] ^= tag[i];
    end
    return h;
  endfunction

  // The I-cache path builds a block again whenever it delivers it. A folded
  // copy of each tag in flops finds the copy already installed, so the ways of
  // a set are not filled with duplicates. A false match only skips a build.
  assign wr_hash = fold(wr_tag);

  always_comb begin
    wr_dup = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (valid_q[wr_set][w] && hash_q[wr_set][w] == wr_hash) begin
        wr_dup = 1'b1;
      end
    end
  end

  assign install = wr_valid && !wr_dup;
  assign wr_done = install;

  assign tag_set_valid = valid_q[tag_set];
  assign chk_valid = valid_q[chk_set];

  // First invalid way, else the rotating one
  always_comb begin
    wr_way = rr_q;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!valid_q[wr_set][w]) begin
        wr_way = WAY_W'(w);
      end
    end
  end

  // A clear in the same cycle as an install wins.
  logic [SETS-1:0][WAYS-1:0] valid_n;

  always_comb begin
    valid_n = valid_q;
    if (install) begin
      valid_n[wr_set][wr_way] = 1'b1;
    end
    for (int i = 0; i < 2; i++) begin
      if (clr_ways_valid[i]) begin
        valid_n[clr_ways_set[i]] = valid_n[clr_ways_set[i]] & ~clr_ways[i];
      end
    end
    for (int i = 0; i < 4; i++) begin
      if (clr_set_valid[i]) begin
        valid_n[clr_set[i]] = '0;
      end
    end
    if (clr_all) begin
      valid_n = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      rr_q <= '0;
    end else begin
      valid_q <= valid_n;
      if (install) begin
        rr_q <= rr_q + WAY_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (install) begin
      hash_q[wr_set][wr_way] <= wr_hash;
    end
  end

  // ---------------------------------------------------------------------------
  // ARRAYS
  // ---------------------------------------------------------------------------
  logic [TAG_W:0] wr_entry;
  logic [WAYS-1:0][TAG_W:0] tag_word;
  logic [WAYS-1:0][DATA_W-1:0] data_word;
  logic [WAY_W-1:0] data_way_q;

  assign wr_entry = {^wr_tag, wr_tag};

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic we_way;
    assign we_way = install && (wr_way == WAY_W'(w));

    wh_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(TAG_W + 1)
    ) u_tag (
        .clk(clk),
        .re(tag_re),
        .raddr(tag_set),
        .rdata(tag_word[w]),
        .we(we_way),
        .waddr(wr_set),
        .wdata(wr_entry)
    );

    wh_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(DATA_W)
    ) u_data (
        .clk(clk),
        .re(data_re && (data_way == WAY_W'(w))),
        .raddr(data_set),
        .rdata(data_word[w]),
        .we(we_way),
        .waddr(wr_set),
        .wdata(wr_data)
    );

    assign tag_rd[w]   = tag_word[w][TAG_W-1:0];
    assign tag_perr[w] = ^tag_word[w];
  end

  always_ff @(posedge clk) begin
    if (data_re) begin
      data_way_q <= data_way;
    end
  end

  assign data_rd = data_word[data_way_q];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_wr_way_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> 32'(wr_way) < WAYS);
  a_clear_all_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clr_all |=> valid_q == '0);
  a_install_sets_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (install && !clr_all && clr_set_valid == '0 && clr_ways_valid == '0)
    |=> valid_q[$past(
      wr_set
  )][$past(
      wr_way
  )]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
