// Return-stack frame read, answered from a register in the next cycle.
module wh_ras_walk
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_BUILD,
    localparam int unsigned SLOTS = CFG.ras_entries,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ALLOC_W = SLOT_W + 3,
    localparam int unsigned DEPTH_W = $clog2(CFG.shadow_entries) + 2,
    localparam int unsigned LINK_W = ALLOC_W + DEPTH_W,
    parameter int unsigned HELD_ENTRIES = 32,  // held shadow entries, the walker's own included
    localparam int unsigned TARGET_W = VA_W - 1
) (
    input logic clk,
    input logic rst_n,

    // Request
    input logic rd_valid,
    // Frames carry the large build's widths, and only the low bits are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_ras_frame_t rd_frame,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stack registers
    input logic [ALLOC_W-1:0] commit_alloc,
    input logic [ALLOC_W-1:0] next_alloc,  // of the current state
    input logic [VA_W-1:0] slot_addr[SLOTS],
    input logic [TARGET_W-1:0] slot_target[SLOTS],
    input logic [LINK_W-1:0] slot_link[SLOTS],
    input logic [ALLOC_W-1:0] slot_alloc[SLOTS],
    input logic [SLOTS-1:0] slot_whole,  // the slot's call target and link are known

    // Committed stack, held entries by speculative depth
    input logic unsynced,
    input logic [DEPTH_W-1:0] held_spec[HELD_ENTRIES],
    input logic [HELD_ENTRIES-1:0] held_in_window,
    input logic [VA_W-1:0] held_value[HELD_ENTRIES],
    input logic [TARGET_W-1:0] held_target[HELD_ENTRIES],

    // Answer
    output logic rsp_valid,
    output wh_ras_frame_rsp_t rsp
);

  typedef logic [ALLOC_W-1:0] alloc_t;
  typedef logic [DEPTH_W-1:0] depth_t;

  typedef struct packed {
    alloc_t alloc;
    depth_t depth;
  } link_t;

  function automatic wh_ras_frame_t frame_of(alloc_t alloc, depth_t frame_depth);
    wh_ras_frame_t f;
    f.valid = frame_depth != '0;
    f.alloc = RAS_FRAME_ALLOC_W'(alloc);
    f.depth = RAS_FRAME_DEPTH_W'(frame_depth);
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // FRAME AGE
  // ---------------------------------------------------------------------------
  alloc_t req_alloc;
  depth_t req_depth;
  logic   req_bottom;
  alloc_t req_age;
  logic   req_live;
  logic   req_committed;

  assign req_alloc = rd_frame.alloc[ALLOC_W-1:0];
  assign req_depth = rd_frame.depth[DEPTH_W-1:0];
  assign req_bottom = !rd_frame.valid || req_depth == '0;
  assign req_age = req_alloc - commit_alloc;
  assign req_live = req_age < alloc_t'(next_alloc - commit_alloc);
  assign req_committed = req_age[ALLOC_W-1];

  // ---------------------------------------------------------------------------
  // LIVE FRAME
  // ---------------------------------------------------------------------------
  // The slot must still hold the frame's call, by number and by depth, as
  // written by its push.
  logic [SLOT_W-1:0] slot;
  link_t slot_below;
  logic live_found;

  assign slot = req_alloc[SLOT_W-1:0];
  assign slot_below = link_t'(slot_link[slot]);
  assign live_found = slot_whole[slot] && slot_alloc[slot] == req_alloc &&
      slot_below.depth + depth_t'(1) == req_depth;

  // ---------------------------------------------------------------------------
  // COMMITTED FRAME
  // ---------------------------------------------------------------------------
  // Every held entry carries its speculative depth and its window check,
  // formed from registers, so the request depth meets only equality compares.
  // Entries inside the window have distinct depths, and a word held twice
  // holds the same values in both copies.
  logic [HELD_ENTRIES-1:0] entry_hit;
  logic held_found;
  logic [VA_W-1:0] held_addr;
  logic [TARGET_W-1:0] held_call;

  always_comb begin
    held_addr = '0;
    held_call = '0;
    for (int e = 0; e < HELD_ENTRIES; e++) begin
      entry_hit[e] = held_in_window[e] && held_spec[e] == req_depth;
      held_addr = held_addr | (entry_hit[e] ? held_value[e] : '0);
      held_call = held_call | (entry_hit[e] ? held_target[e] : '0);
    end
  end

  assign held_found = |entry_hit;

  // ---------------------------------------------------------------------------
  // ANSWER
  // ---------------------------------------------------------------------------
  wh_ras_frame_rsp_t answer;

  always_comb begin
    answer = '0;
    if (!req_bottom && req_live && live_found) begin
      answer.found = 1'b1;
      answer.ret_addr = slot_addr[slot];
      answer.target = {slot_target[slot], 1'b0};
      answer.below = frame_of(slot_below.alloc, slot_below.depth);
    end else if (!req_bottom && req_committed && !unsynced && held_found) begin
      answer.found = 1'b1;
      answer.ret_addr = held_addr;
      answer.target = {held_call, 1'b0};
      answer.below = frame_of(commit_alloc - alloc_t'(1), req_depth - depth_t'(1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rsp <= answer;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (ALLOC_W <= RAS_FRAME_ALLOC_W);
    assert (DEPTH_W <= RAS_FRAME_DEPTH_W);
  end

  // Request as seen at the answer
  logic req_live_q;
  logic req_committed_q;
  logic unsynced_q;
  alloc_t req_alloc_q;
  alloc_t slot_alloc_q;
  logic [VA_W-1:0] slot_addr_q;
  logic [TARGET_W-1:0] slot_target_q;
  link_t slot_below_q;

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      req_live_q <= !req_bottom && req_live;
      req_committed_q <= !req_bottom && req_committed;
      unsynced_q <= unsynced;
      req_alloc_q <= req_alloc;
      slot_alloc_q <= slot_alloc[slot];
      slot_addr_q <= slot_addr[slot];
      slot_target_q <= slot_target[slot];
      slot_below_q <= slot_below;
    end
  end

  a_answer_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |=> rsp_valid);

  a_answer_only_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_valid |=> !rsp_valid);

  a_live_found_is_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && rsp.found && req_live_q |->
        slot_alloc_q == req_alloc_q && rsp.ret_addr == slot_addr_q &&
        rsp.target == {slot_target_q, 1'b0} && rsp.below.alloc == RAS_FRAME_ALLOC_W'(slot_below_q.alloc) &&
        rsp.below.depth == RAS_FRAME_DEPTH_W'(slot_below_q.depth));

  a_unsynced_none :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && req_committed_q && unsynced_q |-> !rsp.found);

  a_found_has_age :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && rsp.found |-> req_live_q || req_committed_q);
`endif

endmodule
