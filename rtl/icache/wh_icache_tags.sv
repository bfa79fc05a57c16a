// I-cache tag arrays: lookup banks by set parity, and probe banks by VA[7:6], all written alike.
module wh_icache_tags #(
    parameter int unsigned WAYS = 8,
    parameter int unsigned SETS = 128,
    parameter int unsigned TAG_W = 36,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned ROW_W = SET_W - 1,
    localparam int unsigned ENTRY_W = TAG_W + 1,
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned NPROBE = 4,
    localparam int unsigned PROW_W = SET_W - 2
) (
    input logic clk,

    // Lookup: line A in set_a, line B in set_a + 1
    input logic [SET_W-1:0] rd_set_a,
    input logic [WAYS-1:0] rd_re_a,
    input logic [WAYS-1:0] rd_re_b,
    output logic [WAYS-1:0][TAG_W-1:0] rd_tag_a,
    output logic [WAYS-1:0] rd_perr_a,
    output logic [WAYS-1:0][TAG_W-1:0] rd_tag_b,
    output logic [WAYS-1:0] rd_perr_b,

    // Probe copy: bank b serves the sets 4r + b, each bank read at its own row
    input logic [NPROBE-1:0][PROW_W-1:0] pr_row,
    input logic [NPROBE-1:0][WAYS-1:0] pr_re,
    output logic [NPROBE-1:0][WAYS-1:0][TAG_W-1:0] pr_tag,
    output logic [NPROBE-1:0][WAYS-1:0] pr_perr,

    // Install, written to both copies
    input logic wr_valid,
    input logic [SET_W-1:0] wr_set,
    input logic [WAY_W-1:0] wr_way,
    input logic [TAG_W-1:0] wr_tag
);

  // ---------------------------------------------------------------------------
  // BANK ADDRESSES
  // ---------------------------------------------------------------------------
  logic a_odd;
  logic a_odd_q;
  logic [ROW_W-1:0] row_even;
  logic [ROW_W-1:0] row_odd;
  logic [WAYS-1:0] re_even;
  logic [WAYS-1:0] re_odd;

  // Sets s and s+1 share the odd-bank row s/2; the even-bank row is s/2
  // rounded up.
  assign a_odd = rd_set_a[0];
  assign row_odd = rd_set_a[SET_W-1:1];
  assign row_even = rd_set_a[SET_W-1:1] + ROW_W'(a_odd);
  assign re_even = a_odd ? rd_re_b : rd_re_a;
  assign re_odd = a_odd ? rd_re_a : rd_re_b;

  // Output steering follows the parity of the set read in the previous cycle.
  always_ff @(posedge clk) begin
    if (|{rd_re_a, rd_re_b}) begin
      a_odd_q <= a_odd;
    end
  end

  logic [ENTRY_W-1:0] wr_entry;
  assign wr_entry = {^wr_tag, wr_tag};

  // ---------------------------------------------------------------------------
  // ARRAYS
  // ---------------------------------------------------------------------------
  logic [WAYS-1:0][ENTRY_W-1:0] even_q;
  logic [WAYS-1:0][ENTRY_W-1:0] odd_q;
  logic [NPROBE-1:0][WAYS-1:0][ENTRY_W-1:0] probe_q;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic we_way;
    assign we_way = wr_valid && (wr_way == WAY_W'(w));

    wh_ram_1r1w #(
        .DEPTH(SETS / 2),
        .WIDTH(ENTRY_W)
    ) u_even (
        .clk(clk),
        .re(re_even[w]),
        .raddr(row_even),
        .rdata(even_q[w]),
        .we(we_way && !wr_set[0]),
        .waddr(wr_set[SET_W-1:1]),
        .wdata(wr_entry)
    );

    wh_ram_1r1w #(
        .DEPTH(SETS / 2),
        .WIDTH(ENTRY_W)
    ) u_odd (
        .clk(clk),
        .re(re_odd[w]),
        .raddr(row_odd),
        .rdata(odd_q[w]),
        .we(we_way && wr_set[0]),
        .waddr(wr_set[SET_W-1:1]),
        .wdata(wr_entry)
    );

    // Each probe bank is a whole copy of the lookup bank of its set parity,
    // written alike, so synthesis keeps one set of flops with three read
    // ports rather than separate arrays.
    for (genvar b = 0; b < NPROBE; b++) begin : g_probe
      wh_ram_1r1w #(
          .DEPTH(SETS / 2),
          .WIDTH(ENTRY_W)
      ) u_probe (
          .clk(clk),
          .re(pr_re[b][w]),
          .raddr({pr_row[b], 1'(b / 2)}),
          .rdata(probe_q[b][w]),
          .we(we_way && wr_set[0] == 1'(b % 2)),
          .waddr(wr_set[SET_W-1:1]),
          .wdata(wr_entry)
      );

      assign pr_tag[b][w]  = probe_q[b][w][TAG_W-1:0];
      assign pr_perr[b][w] = ^probe_q[b][w];
    end

    // Parity check
    assign rd_tag_a[w]   = a_odd_q ? odd_q[w][TAG_W-1:0] : even_q[w][TAG_W-1:0];
    assign rd_tag_b[w]   = a_odd_q ? even_q[w][TAG_W-1:0] : odd_q[w][TAG_W-1:0];
    assign rd_perr_a[w]  = a_odd_q ? ^odd_q[w] : ^even_q[w];
    assign rd_perr_b[w]  = a_odd_q ? ^even_q[w] : ^odd_q[w];
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SETS >= 8 && (SETS & (SETS - 1)) == 0)
    else $error("tag banks need a power-of-two set count");
  end
  a_wr_way_range :
  assert property (@(posedge clk) wr_valid |-> (32'(wr_way) < WAYS));
`endif

endmodule
