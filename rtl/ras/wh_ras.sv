// Return stack: speculative linked stack in flops over the shadow call stack, with checkpoints for the BPU.
module wh_ras
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_BUILD,
    parameter type train_t = wh_train_t,
    parameter type restart_t = wh_restart_t,
    parameter type act_t = wh_ras_act_t,
    parameter type ckpt_t = wh_ras_ckpt_t
) (
    input logic clk,
    input logic rst_n,

    // Only the redirecting instruction's fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input restart_t restart,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ras_en,

    // BPU
    input  logic  act_valid,
    input  act_t  act,
    input  logic  ovr_valid,
    // A restore recomputes the top entry from the state bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ckpt_t ovr_ckpt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  act_t  ovr_act,
    input  logic  ckpt_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ckpt_t ckpt_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    output ckpt_t ckpt,
    output logic  full,

    // Retired blocks
    input  logic   train_valid,
    output logic   train_ready,
    input  train_t train,

    output wh_err_t err,
    output logic ev_mismatch
);

  localparam int unsigned SLOTS = CFG.ras_entries;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned ALLOC_W = SLOT_W + 3;
  localparam int unsigned SHADOW_IDX_W = $clog2(CFG.shadow_entries);
  localparam int unsigned DEPTH_W = SHADOW_IDX_W + 2;
  localparam int unsigned WORD_ENTRIES = 4;
  localparam int unsigned WORD_IDX_W = SHADOW_IDX_W - 2;
  localparam int unsigned HELD = 8;

  typedef logic [ALLOC_W-1:0] alloc_t;
  typedef logic [DEPTH_W-1:0] depth_t;

  // A call on the stack: its allocation number and absolute depth
  typedef struct packed {
    alloc_t alloc;
    depth_t depth;
  } link_t;

  typedef struct packed {
    link_t  top;
    alloc_t next_alloc;
  } state_t;

  typedef struct packed {
    logic valid;
    logic [VA_W-1:0] addr;
  } entry_t;

  localparam int unsigned STATE_USED = $bits(state_t);

  // ---------------------------------------------------------------------------
  // SHADOW STACK
  // ---------------------------------------------------------------------------
  logic [HELD-1:0] held_valid;
  logic [WORD_IDX_W-1:0] held_tag[HELD];
  logic [WORD_ENTRIES-1:0][VA_W-1:0] held_data[HELD];
  depth_t sh_depth;
  logic [SHADOW_IDX_W:0] sh_count;
  logic sh_unsynced;
  depth_t sh_floor;
  depth_t sh_offset;
  depth_t sh_clamp_depth;
  logic call_commit;
  depth_t spec_cursor;

  wh_ras_shadow #(
      .CFG(CFG),
      .train_t(train_t)
  ) u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .spec_cursor(spec_cursor),
      .held_valid(held_valid),
      .held_tag(held_tag),
      .held_data(held_data),
      .depth(sh_depth),
      .count(sh_count),
      .unsynced(sh_unsynced),
      .sync_floor(sh_floor),
      .offset(sh_offset),
      .clamp_depth(sh_clamp_depth),
      .call_commit(call_commit),
      .err(err),
      .ev_mismatch(ev_mismatch)
  );

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  state_t cur_q;
  alloc_t commit_alloc_q;  // oldest call not yet committed
  logic [VA_W-1:0] slot_addr_q[SLOTS];
  link_t slot_link_q[SLOTS];
  alloc_t slot_alloc_q[SLOTS];  // call the slot holds

  logic rs_valid_q;
  logic rs_commit_q;
  wh_cfi_e rs_cfi_q;
  logic [BLOCK_OFF_W:0] rs_end_off_q;  // end of the redirecting instruction in its block

  // Allocation numbers run three bits past the slot index so that age
  // compares stay exact over every reference a live checkpoint can hold.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_W-1:0] slot_of(alloc_t a);
    return a[SLOT_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Calls allocated and not committed below next_alloc
  function automatic alloc_t in_flight(alloc_t next_alloc);
    return next_alloc - commit_alloc_q;
  endfunction

  function automatic logic is_live(alloc_t a, alloc_t next_alloc);
    return (a - commit_alloc_q) < in_flight(next_alloc);
  endfunction

  // A live call whose slot a younger push took over
  function automatic logic is_lost(alloc_t a);
    return slot_alloc_q[slot_of(a)] != a;
  endfunction

  // ---------------------------------------------------------------------------
  // COMMITTED LOOKUP
  // ---------------------------------------------------------------------------
  // A depth of the committed region, in speculative numbering, read from the
  // words the shadow stack holds. Outside its window, in the unsynchronized
  // region or in a word not held, nothing is predicted.
  function automatic entry_t committed_entry(depth_t spec_depth);
    entry_t e;
    depth_t d;
    depth_t below_top;
    d = spec_depth - sh_offset;
    below_top = sh_depth - d;
    e = '0;
    if ({1'b0, below_top} < {1'b0, depth_t'(sh_count)} &&
        !(sh_unsynced && below_top >= sh_depth - sh_floor)) begin
      for (int h = 0; h < HELD; h++) begin
        if (held_valid[h] && held_tag[h] == d[SHADOW_IDX_W-1:2]) begin
          e.valid = 1'b1;
          e.addr  = held_data[h][d[1:0]];
        end
      end
    end
    return e;
  endfunction

  function automatic entry_t entry_of(link_t t, alloc_t next_alloc);
    entry_t e;
    if (is_live(t.alloc, next_alloc)) begin
      e.valid = !is_lost(t.alloc);
      e.addr  = slot_addr_q[slot_of(t.alloc)];
    end else begin
      e = committed_entry(t.depth);
    end
    return e;
  endfunction

  // The call below t. Below a committed call lies the committed stack, and
  // below a lost one the committed stack is the best guess.
  function automatic link_t below(link_t t, alloc_t next_alloc);
    link_t b;
    if (is_live(t.alloc, next_alloc) && !is_lost(t.alloc)) begin
      b = slot_link_q[slot_of(t.alloc)];
    end else begin
      b.alloc = commit_alloc_q - alloc_t'(1);
      b.depth = t.depth - depth_t'(1);
    end
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // RESTORE
  // ---------------------------------------------------------------------------
  // In the cycle after a restart the restored checkpoint is bypassed, with
  // the redirecting instruction's own effect. A commit-time redirect names
  // the first instruction that did not commit, so it has none. A backend
  // restart carries no instruction address, so a call's return address is
  // formed from the block start kept in the checkpoint.
  state_t clamp_state;
  state_t base;
  wh_ras_op_e eff_op;
  logic [VA_W-1:0] eff_addr;

  assign clamp_state = '{
          top: '{alloc: commit_alloc_q - alloc_t'(1), depth: sh_clamp_depth},
          next_alloc: commit_alloc_q
      };

  always_comb begin
    base = cur_q;
    eff_op = RAS_NONE;
    eff_addr = ckpt_rd.start + VA_W'(rs_end_off_q);
    if (rs_valid_q) begin
      base   = ckpt_rd_valid ? state_t'(ckpt_rd.state[STATE_USED-1:0]) : clamp_state;
      eff_op = rs_commit_q ? RAS_NONE : ras_op_of(rs_cfi_q);
    end else if (ovr_valid) begin
      base = state_t'(ovr_ckpt.state[STATE_USED-1:0]);
      eff_op = ovr_act.op;
      eff_addr = ovr_act.ret_addr;
    end

    // A checkpoint of a flushed path may lie behind the commit point.
    if (in_flight(base.next_alloc) >= alloc_t'(1 << (ALLOC_W - 1))) begin
      base.next_alloc = commit_alloc_q;
    end
  end

  // ---------------------------------------------------------------------------
  // STACK AHEAD OF THE P1 BLOCK
  // ---------------------------------------------------------------------------
  logic   eff_pop;
  logic   eff_push;
  link_t  eff_mid;
  state_t out;
  entry_t out_entry;

  assign eff_pop  = eff_op == RAS_POP || eff_op == RAS_POP_PUSH;
  assign eff_push = eff_op == RAS_PUSH || eff_op == RAS_POP_PUSH;
  assign eff_mid  = eff_pop ? below(base.top, base.next_alloc) : base.top;

  always_comb begin
    out = base;
    out.top = eff_mid;
    out_entry = entry_of(eff_mid, base.next_alloc);
    if (eff_push) begin
      out.top.alloc   = base.next_alloc;
      out.top.depth   = eff_mid.depth + depth_t'(1);
      out.next_alloc  = base.next_alloc + alloc_t'(1);
      out_entry.valid = 1'b1;
      out_entry.addr  = eff_addr;
    end
  end

  always_comb begin
    ckpt = '0;
    ckpt.top_valid = ras_en && out_entry.valid;
    ckpt.top_addr = out_entry.addr;
    ckpt.state = RAS_STATE_W'(out);
  end

  // The BPU holds a predicted call while every slot is taken. A restart's or
  // override's own call is pushed regardless and takes the slot of the
  // oldest call in flight, which is the next to commit.
  assign full = 32'(in_flight(out.next_alloc)) >= SLOTS;

  // ---------------------------------------------------------------------------
  // P1 BLOCK
  // ---------------------------------------------------------------------------
  logic   act_take;
  logic   act_pop;
  logic   act_push;
  link_t  act_mid;
  state_t next_state;

  assign act_take = act_valid && !restart.valid;
  assign act_pop  = act_take && (act.op == RAS_POP || act.op == RAS_POP_PUSH);
  assign act_push = act_take && (act.op == RAS_PUSH || act.op == RAS_POP_PUSH);

  // The top may be the slot the restart or override pushes in this cycle.
  always_comb begin
    act_mid = out.top;
    if (act_pop) begin
      if (eff_push) begin
        act_mid = eff_mid;
      end else begin
        act_mid = below(out.top, out.next_alloc);
      end
    end
    next_state = out;
    next_state.top = act_mid;
    if (act_push) begin
      next_state.top.alloc  = out.next_alloc;
      next_state.top.depth  = act_mid.depth + depth_t'(1);
      next_state.next_alloc = out.next_alloc + alloc_t'(1);
    end
  end

  assign spec_cursor = cur_q.top.depth - depth_t'(1);

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q <= '{top: '{alloc: '1, depth: '0}, next_alloc: '0};
      commit_alloc_q <= '0;
      rs_valid_q <= 1'b0;
      rs_commit_q <= 1'b0;
      rs_cfi_q <= CFI_NONE;
    end else begin
      if (!restart.valid) begin
        cur_q <= next_state;
      end
      if (call_commit && commit_alloc_q != (restart.valid ? cur_q.next_alloc : next_state.next_alloc))
      begin
        commit_alloc_q <= commit_alloc_q + alloc_t'(1);
      end
      rs_valid_q <= restart.valid;
      if (restart.valid) begin
        rs_commit_q <= restart.commit_time;
        rs_cfi_q <= restart.cfi;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (restart.valid) begin
      rs_end_off_q <= (BLOCK_OFF_W + 1)'(restart.off) + (BLOCK_OFF_W + 1)'(restart.len);
    end
  end

  // Slots, written by the restart or override push and by the P1 push
  always_ff @(posedge clk) begin
    if (eff_push) begin
      slot_addr_q[slot_of(base.next_alloc)] <= eff_addr;
      slot_link_q[slot_of(base.next_alloc)] <= eff_mid;
    end
    if (act_push) begin
      slot_addr_q[slot_of(out.next_alloc)] <= act.ret_addr;
      slot_link_q[slot_of(out.next_alloc)] <= act_mid;
    end
  end

  // A slot's call number starts one lap behind, so it names no call in
  // flight before the slot is first written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOTS; i++) begin
        slot_alloc_q[i] <= alloc_t'(i) - alloc_t'(SLOTS);
      end
    end else begin
      if (eff_push) begin
        slot_alloc_q[slot_of(base.next_alloc)] <= base.next_alloc;
      end
      if (act_push) begin
        slot_alloc_q[slot_of(out.next_alloc)] <= out.next_alloc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Assertions sample nets, not functions of module variables, which would
  // read the values after the edge.
  alloc_t cur_in_flight;

  assign cur_in_flight = cur_q.next_alloc - commit_alloc_q;

  initial begin
    assert (STATE_USED <= RAS_STATE_W);
    assert (SLOTS == (1 << SLOT_W));
  end

  a_act_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) act_push |-> !full);

  // Calls in flight stay well inside half the number space, so that ages
  // compare exactly.
  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cur_in_flight) <= SLOTS + CFG.ftq_entries);
`endif

endmodule
