// Merges the predecode summaries that two paths send for parts of one block.
module wh_ftq_pd_merge
  import wh_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Summary from either delivery path
    input logic in_valid,
    input wh_ftq_ptr_t in_ptr,
    input wh_pd_info_t in_pd,

    // Stored summary read back after a rewind inside its block
    input logic ld_valid,
    input wh_ftq_ptr_t ld_ptr,
    input wh_pd_info_t ld_pd,

    // Entries whose block was rewritten
    input logic clr_a_valid,
    input logic [FTQ_IDX_W-1:0] clr_a_idx,
    input logic clr_b_valid,
    input logic [FTQ_IDX_W-1:0] clr_b_idx,

    // Summary to store for in_ptr
    output wh_pd_info_t out_pd
);

  localparam int unsigned SEL_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  if (DEPTH < 2) begin : gen_depth_check
    $error("wh_ftq_pd_merge: a reload and a new summary need two slots");
  end

  typedef struct packed {
    logic valid;
    logic [BLOCK_OFF_W-1:0] off;
    wh_cfi_e kind;
    logic [VA_W-1:0] target;
    logic [3:0] len;
  } cand_t;

  // ---------------------------------------------------------------------------
  // RECENT SUMMARIES
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0] valid_q;
  wh_ftq_ptr_t ptr_q[DEPTH];
  wh_pd_info_t pd_q[DEPTH];
  logic [SEL_W-1:0] victim_q;

  logic [DEPTH-1:0] match;
  logic [DEPTH-1:0] ld_match;
  logic held;
  logic [SEL_W-1:0] held_sel;
  logic ld_same;
  logic found;
  wh_pd_info_t old_pd;

  always_comb begin
    held = 1'b0;
    held_sel = '0;
    for (int i = 0; i < DEPTH; i++) begin
      match[i] = valid_q[i] && ptr_q[i] == in_ptr;
      ld_match[i] = valid_q[i] && ptr_q[i] == ld_ptr;
      if (match[i] && !held) begin
        held = 1'b1;
        held_sel = SEL_W'(i);
      end
    end
  end

  // A buffered copy is never older than the stored row, so it wins.
  assign ld_same = ld_valid && ld_ptr == in_ptr;
  assign found   = held || ld_same;
  assign old_pd  = held ? pd_q[held_sel] : ld_pd;

  // ---------------------------------------------------------------------------
  // UNION
  // ---------------------------------------------------------------------------
  // Each summary lists the first two transfers of the part it covers, in
  // order. The union keeps the first two of all four, and the newer summary
  // wins where both name one offset.
  cand_t cand[4];
  logic [1:0] rank[4];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      cand[i] = '{
          valid: found && old_pd.cfi_valid[i],
          off: old_pd.cfi_off[i],
          kind: old_pd.cfi_kind[i],
          target: old_pd.cfi_target[i],
          len: old_pd.cfi_len[i]
      };
      cand[2+i] = '{
          valid: in_pd.cfi_valid[i],
          off: in_pd.cfi_off[i],
          kind: in_pd.cfi_kind[i],
          target: in_pd.cfi_target[i],
          len: in_pd.cfi_len[i]
      };
    end
    for (int i = 0; i < 2; i++) begin
      for (int j = 2; j < 4; j++) begin
        if (cand[j].valid && cand[j].off == cand[i].off) begin
          cand[i].valid = 1'b0;
        end
      end
    end
    for (int i = 0; i < 4; i++) begin
      rank[i] = '0;
      for (int j = 0; j < 4; j++) begin
        if (j != i && cand[j].valid && cand[j].off < cand[i].off) begin
          rank[i] = rank[i] + 2'd1;
        end
      end
    end
  end

  always_comb begin
    out_pd = '0;
    out_pd.br_mask = in_pd.br_mask | (found ? old_pd.br_mask : '0);
    for (int i = 0; i < 4; i++) begin
      for (int s = 0; s < 2; s++) begin
        if (cand[i].valid && rank[i] == 2'(s)) begin
          out_pd.cfi_valid[s] = 1'b1;
          out_pd.cfi_off[s] = cand[i].off;
          out_pd.cfi_kind[s] = cand[i].kind;
          out_pd.cfi_target[s] = cand[i].target;
          out_pd.cfi_len[s] = cand[i].len;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // UPDATE
  // ---------------------------------------------------------------------------
  // A reloaded row takes the victim slot, or the slot after it when the
  // summary of this cycle writes the victim.
  logic in_new;
  logic ld_new;
  logic [SEL_W-1:0] next_sel;
  logic [SEL_W-1:0] wr_sel;
  logic [SEL_W-1:0] ld_sel;

  function automatic logic [SEL_W-1:0] sel_inc(logic [SEL_W-1:0] s);
    return (32'(s) == DEPTH - 1) ? '0 : s + SEL_W'(1);
  endfunction

  assign in_new   = in_valid && !held;
  assign ld_new   = ld_valid && ld_match == '0 && !(in_valid && ld_same);
  assign next_sel = sel_inc(victim_q);
  assign wr_sel   = held ? held_sel : victim_q;
  assign ld_sel   = (in_valid && wr_sel == victim_q) ? next_sel : victim_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if ((clr_a_valid && ptr_q[i][FTQ_IDX_W-1:0] == clr_a_idx) ||
            (clr_b_valid && ptr_q[i][FTQ_IDX_W-1:0] == clr_b_idx)) begin
          valid_q[i] <= 1'b0;
        end
      end
      if (in_valid) begin
        valid_q[wr_sel] <= 1'b1;
      end
      if (ld_new) begin
        valid_q[ld_sel] <= 1'b1;
        victim_q <= sel_inc(ld_sel);
      end else if (in_new) begin
        victim_q <= next_sel;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      ptr_q[wr_sel] <= in_ptr;
      pd_q[wr_sel]  <= out_pd;
    end
    if (ld_new) begin
      ptr_q[ld_sel] <= ld_ptr;
      pd_q[ld_sel]  <= ld_pd;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match));
  a_one_load_match :
  assert property (@(posedge clk) disable iff (!rst_n) ld_valid |-> $onehot0(ld_match));
  a_victim_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(victim_q) < DEPTH);
  a_union_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && out_pd.cfi_valid[1] |-> out_pd.cfi_valid[0] && out_pd.cfi_off[0] < out_pd.cfi_off[1]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
