// Fully associative micro-BTB in flops, one prediction lookup and one training port.
module wh_bpu_ubtb
  import wh_pkg::*;
  import wh_bpu_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    localparam int unsigned ENTRIES = CFG.ubtb_entries,
    localparam int unsigned IDX_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Prediction lookup
    input logic [UBTB_TAG_W-1:0] lookup_tag,  // start[47:1]
    input logic lookup_fire,  // the looked-up block was written
    output logic lookup_hit,
    output wh_bpu_entry_t lookup_entry,

    // Training search
    input logic [UBTB_TAG_W-1:0] train_tag,
    output logic train_hit,
    output logic [IDX_W-1:0] train_idx,  // hit entry, else the victim
    output wh_bpu_entry_t train_entry,

    // Training write
    input logic write_valid,
    input logic [IDX_W-1:0] write_idx,
    input logic [UBTB_TAG_W-1:0] write_tag,
    input wh_bpu_entry_t write_entry
);

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] valid;
  logic [ENTRIES-1:0] used;  // not-recently-used replacement
  logic [UBTB_TAG_W-1:0] tag[ENTRIES];
  wh_bpu_entry_t entry[ENTRIES];

  // ---------------------------------------------------------------------------
  // PREDICTION LOOKUP
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] lookup_match;

  always_comb begin
    lookup_entry = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      lookup_match[i] = valid[i] && (tag[i] == lookup_tag);
      lookup_entry = lookup_entry | (lookup_match[i] ? entry[i] : '0);
    end
  end

  assign lookup_hit = |lookup_match;

  // ---------------------------------------------------------------------------
  // TRAINING SEARCH AND VICTIM
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] train_match;
  logic [  IDX_W-1:0] hit_idx;
  logic [  IDX_W-1:0] victim_idx;

  always_comb begin
    hit_idx = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      train_match[i] = valid[i] && (tag[i] == train_tag);
      if (train_match[i]) begin
        hit_idx = IDX_W'(i);
      end
    end
  end

  // A training write sets its used bit a cycle late, to keep the write
  // decision off the path into the used bits. Until then the entry is
  // counted as used here, so that the next write does not pick it.
  logic used_wr_valid;
  logic [IDX_W-1:0] used_wr_idx;
  logic [ENTRIES-1:0] used_seen;

  always_comb begin
    used_seen = used;
    if (used_wr_valid) begin
      used_seen[used_wr_idx] = 1'b1;
    end
  end

  // First invalid entry, else the first one not used since the last sweep of
  // the used bits. The search runs in groups of eight, then across groups.
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = ENTRIES / GROUP;
  localparam int unsigned IN_W = $clog2(GROUP);

  logic [ENTRIES-1:0] cand;
  logic [GROUPS-1:0] group_any;
  logic [IN_W-1:0] group_first[GROUPS];

  always_comb begin
    cand = (&valid) ? ~used_seen : ~valid;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g]   = |cand[g*GROUP+:GROUP];
      group_first[g] = '0;
      for (int i = GROUP - 1; i >= 0; i--) begin
        if (cand[g*GROUP+i]) begin
          group_first[g] = IN_W'(i);
        end
      end
    end
    victim_idx = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        victim_idx = {(IDX_W - IN_W)'(g), group_first[g]};
      end
    end
  end

  assign train_hit   = |train_match;
  assign train_idx   = train_hit ? hit_idx : victim_idx;
  assign train_entry = train_hit ? entry[hit_idx] : '0;

  // ---------------------------------------------------------------------------
  // UPDATE
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] used_set;
  logic [ENTRIES-1:0] used_next;

  always_comb begin
    used_set = '0;
    if (lookup_fire) begin
      used_set = lookup_match;
    end
    if (used_wr_valid) begin
      used_set[used_wr_idx] = 1'b1;
    end
    used_next = used | used_set;
    if (&used_next) begin
      used_next = used_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      used <= '0;
      used_wr_valid <= 1'b0;
    end else begin
      used <= used_next;
      used_wr_valid <= write_valid;
      if (write_valid) begin
        valid[write_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      used_wr_idx <= write_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      tag[write_idx]   <= write_tag;
      entry[write_idx] <= write_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (ENTRIES % GROUP == 0 && IDX_W > IN_W);
  end

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_lookup_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_match));
  a_train_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(train_match));
  a_write_idx :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> (32'(write_idx) < ENTRIES));
  // A write names the entry that holds its start or one that holds no other
  // valid copy, so the table never holds a start twice.
  a_write_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && (write_tag == train_tag) |-> (write_idx == train_idx));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
