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
    input logic [UBTB_TAG_W-1:0] next_tag,  // the start of the next cycle's lookup
    input logic lookup_fire,  // the looked-up block was written
    output logic lookup_hit,
    output wh_bpu_entry_t lookup_entry,
    output wh_bpu_shape_t lookup_shape,  // zero on a miss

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
  wh_bpu_shape_t shape[ENTRIES];

  // ---------------------------------------------------------------------------
  // WRITE REGISTER
  // ---------------------------------------------------------------------------
  // A training write waits here one cycle and then writes tag, entry and
  // valid bit together, which keeps the entry compare off the 64 write
  // enables. The lookup does not see the waiting write and reads the whole
  // old entry or misses. The training search does see it.
  logic pend_valid;
  logic [IDX_W-1:0] pend_idx;
  logic [UBTB_TAG_W-1:0] pend_tag;
  wh_bpu_entry_t pend_entry;
  logic [ENTRIES-1:0] pend_onehot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
    end else begin
      pend_valid <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      pend_idx   <= write_idx;
      pend_tag   <= write_tag;
      pend_entry <= write_entry;
    end
  end

  always_comb begin
    pend_onehot = '0;
    if (pend_valid) begin
      pend_onehot[pend_idx] = 1'b1;
    end
  end

  // Shape of the waiting entry's block
  logic [VA_W-1:0] pend_start;
  wh_bpu_limits_t pend_limits;
  logic pend_tgt_taken;
  wh_bpu_shape_t pend_shape;
  // Only the fields of the shape are read from the former.
  /* verilator lint_off UNUSEDSIGNAL */
  wh_block_t pend_block;
  logic [VA_W-1:0] pend_next_pc;
  logic pend_next_hi_fault;
  logic pend_page_end;
  wh_bpu_hupd_t pend_hupd;
  wh_bpu_conds_t pend_conds;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pend_start  = {pend_tag, 1'b0};
  assign pend_limits = limits_of(pend_start, CFG.fetch_bytes / 2);

  wh_bpu_block_form u_pend_form (
      .start(pend_start),
      .limits(pend_limits),
      .hit(1'b1),
      .entry(pend_entry),
      .far_upper('0),
      .hi_fault(1'b0),
      .xlate(1'b0),
      .tgt_valid(1'b0),
      .tgt('0),
      .block(pend_block),
      .next_pc(pend_next_pc),
      .next_hi_fault(pend_next_hi_fault),
      .tgt_taken(pend_tgt_taken),
      .page_end(pend_page_end),
      .hupd(pend_hupd),
      .conds(pend_conds)
  );

  always_comb begin
    pend_shape.len = pend_block.len;
    pend_shape.taken = pend_block.taken;
    pend_shape.cfi_off = pend_block.cfi_off;
    pend_shape.cfi_kind = pend_block.cfi_kind;
    pend_shape.br_valid = pend_block.br_valid;
    pend_shape.br_off = pend_block.br_off;
    pend_shape.ret_taken = pend_tgt_taken &&
        ((pend_entry.slot[1].kind == CFI_RET) || (pend_entry.slot[1].kind == CFI_CORET));
  end

  // Until the waiting write lands, its entry counts as valid and used here,
  // so that the next allocation does not pick it.
  logic [ENTRIES-1:0] valid_seen;
  logic [ENTRIES-1:0] used_seen;

  assign valid_seen = valid | pend_onehot;
  assign used_seen  = used | pend_onehot;

  // ---------------------------------------------------------------------------
  // PREDICTION LOOKUP
  // ---------------------------------------------------------------------------
  // The tags are compared a cycle ahead, with the next start and the table
  // as this cycle's write leaves it, so that the lookup starts from the
  // registered match.
  logic [ENTRIES-1:0] lookup_match;
  logic [ENTRIES-1:0] next_match;
  logic pend_next_match;

  assign pend_next_match = pend_tag == next_tag;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      next_match[i] = valid_seen[i] && (pend_onehot[i] ? pend_next_match : (tag[i] == next_tag));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_match <= '0;
    end else begin
      lookup_match <= next_match;
    end
  end

  always_comb begin
    lookup_entry = '0;
    lookup_shape = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      lookup_entry = lookup_entry | (lookup_match[i] ? entry[i] : '0);
      lookup_shape = lookup_shape | (lookup_match[i] ? shape[i] : '0);
    end
  end

  assign lookup_hit = |lookup_match;

  // ---------------------------------------------------------------------------
  // TRAINING SEARCH AND VICTIM
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] train_match;
  logic pend_match;
  logic [IDX_W-1:0] hit_idx;
  logic [IDX_W-1:0] victim_idx;
  wh_bpu_entry_t array_entry;

  // The waiting write wins over the old entry of its index. The old tag of
  // that index is still found, and the write it causes lands after the
  // waiting one and replaces it. The decoded index stays off this search,
  // because it also drives every write enable.
  assign pend_match = pend_valid && (pend_tag == train_tag);

  always_comb begin
    hit_idx = pend_match ? pend_idx : '0;
    array_entry = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      train_match[i] = valid[i] && (tag[i] == train_tag);
      hit_idx = hit_idx | (train_match[i] ? IDX_W'(i) : '0);
      array_entry = array_entry | (train_match[i] ? entry[i] : '0);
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
    cand = (&valid_seen) ? ~used_seen : ~valid_seen;
    // Every other entry can be used while one write waits. Any entry but the
    // waiting one will do then.
    if (cand == '0) begin
      cand = ~pend_onehot;
    end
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

  assign train_hit   = pend_match || (|train_match);
  assign train_idx   = train_hit ? hit_idx : victim_idx;
  assign train_entry = pend_match ? pend_entry : array_entry;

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
    used_set  = used_set | pend_onehot;
    used_next = used | used_set;
    if (&used_next) begin
      used_next = used_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      used  <= '0;
    end else begin
      used  <= used_next;
      valid <= valid_seen;
    end
  end

  always_ff @(posedge clk) begin
    if (pend_valid) begin
      tag[pend_idx]   <= pend_tag;
      entry[pend_idx] <= pend_entry;
      shape[pend_idx] <= pend_shape;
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
  logic [ENTRIES-1:0] lookup_compare;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      lookup_compare[i] = valid[i] && (tag[i] == lookup_tag);
    end
  end
  a_lookup_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_match == lookup_compare);
  a_train_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(train_match));
  a_train_pend_same :
  assert property (@(posedge clk) disable iff (!rst_n)
    pend_match && (train_match != '0) |-> (train_match == pend_onehot));
  a_write_idx :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> (32'(write_idx) < ENTRIES));
  // A write names the entry that holds its start or one that holds no other
  // valid copy, so the table never holds a start twice.
  a_write_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && (write_tag == train_tag) |-> (write_idx == train_idx));
  // The landing write leaves no other valid copy of its tag behind.
  logic [ENTRIES-1:0] pend_dup;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      pend_dup[i] = valid[i] && !pend_onehot[i] && (tag[i] == pend_tag);
    end
  end
  a_pend_unique :
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid |-> (pend_dup == '0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
