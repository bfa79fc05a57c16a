// Tag and data arrays of the micro-op cache, with valid bits, victim choice and parity.
module wh_uop_cache_array #(
    parameter  int unsigned SETS   = 64,
    parameter  int unsigned WAYS   = 8,
    parameter  int unsigned TAG_W  = 41,
    parameter  int unsigned DATA_W = 1024,
    localparam int unsigned SET_W  = $clog2(SETS),
    localparam int unsigned WAY_W  = (WAYS > 1) ? $clog2(WAYS) : 1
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
    input logic data_re,  // the hit way's data is taken
    input logic [WAYS-1:0] data_way_re,
    input logic [WAYS-1:0][SET_W-1:0] data_set,  // read address of each way
    input logic [WAY_W-1:0] data_way,
    output logic [DATA_W-1:0] data_rd,

    // Current valid bits of a set, and a tag hit in it to mark as used
    input  logic [SET_W-1:0] chk_set,
    output logic [ WAYS-1:0] chk_valid,
    input  logic             touch_valid,
    input  logic [WAY_W-1:0] touch_way,

    // Line install, with the set of the next line read a cycle ahead
    input logic wr_next_valid,
    input logic [SET_W-1:0] wr_next_set,
    input logic wr_valid,
    input logic [SET_W-1:0] wr_set,
    input logic [TAG_W-1:0] wr_tag,
    input logic [DATA_W-1:0] wr_data,
    output logic wr_done,  // a line is written in this cycle
    output logic [SET_W-1:0] wr_done_set,
    output logic [WAY_W-1:0] wr_done_way,

    // Clears
    input logic clr_all,
    input logic [3:0] clr_set_valid,
    input logic [3:0][SET_W-1:0] clr_set,
    input logic [1:0] clr_ways_valid,
    input logic [1:0][SET_W-1:0] clr_ways_set,
    input logic [1:0][WAYS-1:0] clr_ways
);

  // ---------------------------------------------------------------------------
  // VALID BITS AND VICTIM CHOICE
  // ---------------------------------------------------------------------------
  // A line is checked for a copy and given a way in one cycle and written in
  // the next. The line written in the same cycle as a check is forwarded into
  // it, and a clear of the line's set or of every set drops it.
  logic [SETS-1:0][WAYS-1:0] valid_q;
  logic [WAY_W-1:0] rr_q;  // victim when every way of the set is marked used
  logic [SETS-1:0][WAYS-1:0] used_q;

  logic ins_valid_q;
  logic [SET_W-1:0] ins_set_q;
  logic [WAYS-1:0][SET_W-1:0] ins_addr_q;  // write address of each way's RAMs
  logic [WAY_W-1:0] ins_way_q;
  logic [TAG_W:0] ins_entry_q;
  logic [DATA_W-1:0] ins_data_q;

  logic [WAYS-1:0] wr_view;
  logic wr_same_set;
  logic wr_dup;
  logic wr_cleared;
  logic [WAY_W-1:0] wr_way;
  logic [WAYS-1:0] wr_copy_bad;  // valid ways whose copy fails parity

  // Set clears are applied to the valid bits a cycle late, from a register,
  // because the I-cache raises its drops late in its cycle. An install is
  // still cancelled by the clear of its own cycle, and both the tag
  // lookup and the data check leave out a set whose clear is pending, so no
  // lookup sees the difference.
  logic [3:0] clr_valid_q;
  logic [3:0][SET_W-1:0] clr_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_valid_q <= '0;
    end else begin
      clr_valid_q <= clr_set_valid;
    end
  end

  always_ff @(posedge clk) begin
    clr_set_q <= clr_set;
  end

  // The I-cache path builds a block again whenever it delivers it, so a line
  // whose tag a valid way of its set holds is not installed, and no lookup
  // can match two ways. The set's tags come from a copy of the tag RAMs, read
  // a cycle ahead for the line that checks next, so the compare starts from
  // registers. The line written at the end of that read cycle is not in the
  // read and is forwarded, as is the line written in the check cycle.
  // A valid way whose copy fails parity may hold the line under a tag that
  // the copy no longer shows, so the line takes that way.
  logic [WAYS-1:0][TAG_W:0] copy_word;
  logic prev_valid_q;
  logic [SET_W-1:0] prev_set_q;
  logic [WAY_W-1:0] prev_way_q;
  logic [TAG_W-1:0] prev_tag_q;

  assign wr_same_set = ins_valid_q && ins_set_q == wr_set;

  logic [WAYS-1:0] wr_set_valid;  // without a pending clear

  always_comb begin
    wr_set_valid = valid_q[wr_set];
    for (int i = 0; i < 4; i++) begin
      if (clr_valid_q[i] && clr_set_q[i] == wr_set) begin
        wr_set_valid = '0;
      end
    end
  end

  always_comb begin
    wr_view = wr_set_valid;
    if (wr_same_set) begin
      wr_view[ins_way_q] = 1'b1;
    end
    wr_dup = wr_same_set && ins_entry_q[TAG_W-1:0] == wr_tag;
    wr_copy_bad = '0;
    for (int w = 0; w < WAYS; w++) begin
      logic [TAG_W-1:0] held;
      logic held_bad;
      held = copy_word[w][TAG_W-1:0];
      held_bad = ^copy_word[w];
      if (prev_valid_q && prev_set_q == wr_set && prev_way_q == WAY_W'(w)) begin
        held = prev_tag_q;
        held_bad = 1'b0;
      end
      if (wr_set_valid[w] && !(wr_same_set && ins_way_q == WAY_W'(w))) begin
        if (held_bad) begin
          wr_copy_bad[w] = 1'b1;
        end else if (held == wr_tag) begin
          wr_dup = 1'b1;
        end
      end
    end
  end

  // First invalid way, else the first one not used since the set's marks were
  // last reset, else the rotating one. A line that hits keeps its way, so
  // lines built once on a path that is not taken again go first.
  logic [WAYS-1:0] wr_used;

  always_comb begin
    wr_used = used_q[wr_set];
    if (wr_same_set) begin
      wr_used[ins_way_q] = 1'b1;
    end
    wr_way = rr_q + WAY_W'(ins_valid_q);
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!wr_used[w]) begin
        wr_way = WAY_W'(w);
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!wr_view[w]) begin
        wr_way = WAY_W'(w);
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (wr_copy_bad[w]) begin
        wr_way = WAY_W'(w);
      end
    end
  end

  always_comb begin
    wr_cleared = clr_all;
    for (int i = 0; i < 4; i++) begin
      if (clr_set_valid[i] && clr_set[i] == wr_set) begin
        wr_cleared = 1'b1;
      end
    end
  end

  assign wr_done = ins_valid_q;
  assign wr_done_set = ins_set_q;
  assign wr_done_way = ins_way_q;

  always_comb begin
    tag_set_valid = valid_q[tag_set];
    chk_valid = valid_q[chk_set];
    for (int i = 0; i < 4; i++) begin
      if (clr_valid_q[i] && clr_set_q[i] == tag_set) begin
        tag_set_valid = '0;
      end
      if (clr_valid_q[i] && clr_set_q[i] == chk_set) begin
        chk_valid = '0;
      end
    end
  end

  // VALID AND USE BITS
  // Each set compares the request addresses itself, so every address fans
  // out to one comparator per set and no decoded word is shared. A clear in
  // the same cycle as an install wins.
  logic [SETS-1:0][WAYS-1:0] valid_n;
  logic [SETS-1:0][WAYS-1:0] used_n;
  logic [WAYS-1:0] ins_way_hot;
  logic [WAYS-1:0] touch_way_hot;

  assign ins_way_hot   = WAYS'(1) << ins_way_q;
  assign touch_way_hot = WAYS'(1) << touch_way;

  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      logic [WAYS-1:0] clear;
      logic ins_here;
      ins_here = ins_valid_q && ins_set_q == SET_W'(s);
      clear = {WAYS{clr_all}};
      for (int i = 0; i < 4; i++) begin
        if (clr_valid_q[i] && clr_set_q[i] == SET_W'(s)) begin
          clear = '1;
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (clr_ways_valid[i] && clr_ways_set[i] == SET_W'(s)) begin
          clear = clear | clr_ways[i];
        end
      end
      valid_n[s] = (valid_q[s] | (ins_here ? ins_way_hot : '0)) & ~clear;

      // A mark that would fill the set resets the others. The hit is marked
      // before the install.
      used_n[s]  = used_q[s];
      if (touch_valid && chk_set == SET_W'(s)) begin
        used_n[s] = used_n[s] | touch_way_hot;
        if (used_n[s] == '1) begin
          used_n[s] = touch_way_hot;
        end
      end
      if (ins_here) begin
        used_n[s] = used_n[s] | ins_way_hot;
        if (used_n[s] == '1) begin
          used_n[s] = ins_way_hot;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      used_q <= '0;
      rr_q <= '0;
      ins_valid_q <= 1'b0;
      prev_valid_q <= 1'b0;
    end else begin
      prev_valid_q <= ins_valid_q;
      valid_q <= valid_n;
      used_q <= used_n;
      if (ins_valid_q) begin
        rr_q <= rr_q + WAY_W'(1);
      end
      ins_valid_q <= wr_valid && !wr_dup && !wr_cleared;
    end
  end

  always_ff @(posedge clk) begin
    // Each way's RAMs take the write address from their own copy, loaded
    // only when that way is chosen, so that no net reaches every macro.
    for (int w = 0; w < WAYS; w++) begin
      if (wr_valid && wr_way == WAY_W'(w)) begin
        ins_addr_q[w] <= wr_set;
      end
    end
    if (wr_valid) begin
      ins_set_q   <= wr_set;
      ins_way_q   <= wr_way;
      ins_entry_q <= {^wr_tag, wr_tag};
      ins_data_q  <= wr_data;
    end
    prev_set_q <= ins_set_q;
    prev_way_q <= ins_way_q;
    prev_tag_q <= ins_entry_q[TAG_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // ARRAYS
  // ---------------------------------------------------------------------------
  logic [WAYS-1:0][TAG_W:0] tag_word;
  logic [WAYS-1:0][DATA_W-1:0] data_word;
  logic [WAY_W-1:0] data_way_q;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic we_way;
    assign we_way = ins_valid_q && (ins_way_q == WAY_W'(w));

    wh_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(TAG_W + 1)
    ) u_tag (
        .clk(clk),
        .re(tag_re),
        .raddr(tag_set),
        .rdata(tag_word[w]),
        .we(we_way),
        .waddr(ins_addr_q[w]),
        .wdata(ins_entry_q)
    );

    wh_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(DATA_W)
    ) u_data (
        .clk(clk),
        .re(data_way_re[w]),
        .raddr(data_set[w]),
        .rdata(data_word[w]),
        .we(we_way),
        .waddr(ins_addr_q[w]),
        .wdata(ins_data_q)
    );

    // Written alike, so synthesis keeps one set of flops with two read ports
    wh_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(TAG_W + 1)
    ) u_tag_copy (
        .clk(clk),
        .re(wr_next_valid),
        .raddr(wr_next_set),
        .rdata(copy_word[w]),
        .we(we_way),
        .waddr(ins_addr_q[w]),
        .wdata(ins_entry_q)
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
  // Tags as written, to check that no install places a line that another
  // valid way of the set holds
  logic [TAG_W-1:0] written_tag_q[SETS][WAYS];
  logic second_copy;
  logic read_valid_q;
  logic [SET_W-1:0] read_set_q;

  always_ff @(posedge clk) begin
    read_valid_q <= wr_next_valid;
    read_set_q   <= wr_next_set;
    if (ins_valid_q) begin
      written_tag_q[ins_set_q][ins_way_q] <= ins_entry_q[TAG_W-1:0];
    end
  end

  always_comb begin
    second_copy = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (ins_valid_q && WAY_W'(w) != ins_way_q && valid_q[ins_set_q][w] &&
          written_tag_q[ins_set_q][w] == ins_entry_q[TAG_W-1:0]) begin
        second_copy = 1'b1;
      end
    end
  end

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_wr_way_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> 32'(wr_way) < WAYS);
  a_no_second_copy :
  assert property (@(posedge clk) disable iff (!rst_n) !second_copy);
  a_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> read_valid_q && read_set_q == wr_set);
  a_pending_clear_not_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
    clr_valid_q[0] && clr_set_q[0] == chk_set |-> chk_valid == '0);
  a_pending_clear_not_looked_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    clr_valid_q[0] && clr_set_q[0] == tag_set |-> tag_set_valid == '0);
  a_clear_all_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clr_all |=> valid_q == '0);
  a_install_sets_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ins_valid_q && !clr_all && clr_valid_q == '0 && clr_ways_valid == '0)
    |=> valid_q[$past(
      ins_set_q
  )][$past(
      ins_way_q
  )]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
