// Return-stack view of one state: the link below its top, and its top entry before and after its own action.
module wh_ras_view
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_BUILD,
    localparam int unsigned SLOTS = CFG.ras_entries,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ALLOC_W = SLOT_W + 3,
    localparam int unsigned LAP_W = ALLOC_W - SLOT_W,
    localparam int unsigned DEPTH_W = $clog2(CFG.shadow_entries) + 2,
    localparam int unsigned LINK_W = ALLOC_W + DEPTH_W,
    localparam int unsigned HELD_ENTRIES = 8 * 4  // held words of four entries
) (
    // State
    input logic [ALLOC_W-1:0] top_alloc,
    input logic [DEPTH_W-1:0] top_depth,
    input logic [ALLOC_W-1:0] commit_alloc,
    input logic pop,
    input logic push,
    input logic [VA_W-1:0] push_base,  // the pushed return address is base plus offset
    input logic [BLOCK_OFF_W:0] push_off,
    input logic keep_valid,  // top entry carried with a restored checkpoint
    input logic [VA_W-1:0] keep_addr,

    // Slots
    input logic [  VA_W-1:0] slot_addr [SLOTS],
    // Only the call number of a link is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LINK_W-1:0] slot_link [SLOTS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ LAP_W-1:0] slot_lap  [SLOTS],
    input logic [  VA_W-1:0] slot_below[SLOTS],
    input logic [ SLOTS-1:0] below_lost,
    input logic [ SLOTS-1:0] below_live,

    // Held shadow entries by speculative depth
    input logic [DEPTH_W-1:0] held_spec[HELD_ENTRIES],
    input logic [DEPTH_W-1:0] held_above[HELD_ENTRIES],
    input logic [HELD_ENTRIES-1:0] held_usable,
    input logic [VA_W-1:0] held_value[HELD_ENTRIES],

    output logic top_kept,  // the top call is live and holds its slot
    output logic top_lost,  // the top call is live and a younger push took its slot
    output logic [LINK_W-1:0] top_link,
    output logic [LINK_W-1:0] below_link,
    output logic entry_valid,  // top entry, or after a pop the entry below
    output logic [VA_W-1:0] entry_addr,
    output logic out_valid,  // top entry after the push
    output logic [VA_W-1:0] out_addr,
    output logic out_lost,  // out names a live call whose slot was taken

    // The same top entry split at its last choice
    output logic lookup_pick,  // out is the committed lookup
    output logic lookup_valid,
    output logic [VA_W-1:0] lookup_addr,
    output logic early_valid,  // out when the lookup is not picked
    output logic [VA_W-1:0] early_addr
);

  // ---------------------------------------------------------------------------
  // SLOTS
  // ---------------------------------------------------------------------------
  // Every slot is compared with the state at once, and the slot index only
  // steers the data, so that the late compares meet a single choice.
  logic [SLOT_W-1:0] slot;
  logic top_live;
  logic pop_blind;
  logic keep_use;
  logic [SLOTS-1:0] pick;
  logic [SLOTS-1:0] lap_match;
  logic [SLOTS-1:0] take;  // the entry comes from this slot when picked
  logic [SLOTS-1:0] slot_ok;  // its value is valid
  logic [VA_W-1:0] slot_value[SLOTS];
  logic from_slot;
  logic slot_valid;
  logic [VA_W-1:0] slot_addr_picked;
  logic [VA_W-1:0] group_addr;

  // Every state's top is a call in flight or one a little behind the commit
  // point, never further than the calls a live checkpoint can span, so the
  // sign of its age tells which.
  logic [ALLOC_W-1:0] top_age;

  assign slot = top_alloc[SLOT_W-1:0];
  assign top_age = top_alloc - commit_alloc;
  assign top_live = !top_age[ALLOC_W-1];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      pick[i] = slot == SLOT_W'(i);
      lap_match[i] = slot_lap[i] == top_alloc[ALLOC_W-1:SLOT_W];
      take[i] = !pop || (lap_match[i] && below_live[i]);
      slot_ok[i] = lap_match[i] && !(pop && below_lost[i]);
      slot_value[i] = pop ? slot_below[i] : slot_addr[i];
    end
  end

  assign top_kept   = top_live && |(pick & lap_match);
  assign top_lost   = top_live && !(|(pick & lap_match));
  assign from_slot  = top_live && |(pick & take);

  // A live top that its checkpoint carries is read from the checkpoint, which
  // holds the same entry as a kept slot, and the stack writes a lost one back
  // at the end of the cycle. The choice does not wait for the slot compare.
  assign keep_use   = !pop && keep_valid;
  assign slot_valid = keep_use || |(pick & slot_ok);

  // Every call in flight older than a lost call has lost its slot too, so
  // the call below a lost top has either committed or lost its slot. Its
  // number is not known, but it is at most the lost call's number less one.
  // A pop of a lost top names that number at the depth below, so the link
  // reads the shadow stack once that call has committed, and predicts
  // nothing before.
  assign pop_blind  = pop && top_lost && top_age != '0;

  // The low index bits pick within groups of four slots while the high bits
  // are decoded, so that the late index meets a shallower select than one
  // wide one-hot choice.
  localparam int unsigned GROUPS = SLOTS / 4;

  logic [VA_W-1:0] group_value[GROUPS];

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_value[g] = slot_value[4*g+int'(slot[1:0])];
    end
    group_addr = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_addr = group_addr | (((32'(slot) >> 2) == g) ? group_value[g] : '0);
    end
  end

  assign slot_addr_picked = keep_use ? keep_addr : group_addr;

  // ---------------------------------------------------------------------------
  // COMMITTED LOOKUP
  // ---------------------------------------------------------------------------
  // Held words carry distinct tags, so at most one entry matches.
  logic committed_valid;
  logic [VA_W-1:0] committed_addr;

  always_comb begin
    committed_valid = 1'b0;
    committed_addr  = '0;
    for (int i = 0; i < HELD_ENTRIES; i++) begin
      // An entry that is not usable is given a depth that no state has.
      if ({1'b1, top_depth} == {held_usable[i], pop ? held_above[i] : held_spec[i]}) begin
        committed_valid = 1'b1;
        committed_addr  = committed_addr | held_value[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  // A top that is not live names a committed call, and it is carried as the
  // call just behind the commit point, so that an old number never comes
  // back into the window of calls in flight after the numbers wrap.
  assign top_link = top_live ? {top_alloc, top_depth} : {commit_alloc - ALLOC_W'(1), top_depth};

  // The link below a kept top lies one level under it, so only its call
  // number is read from the slot. A committed call below is named as the
  // call just behind the commit point, like a committed top. A co-routine
  // return pops to the same call below at every step, and its raw number
  // would otherwise be copied into new slots until it wraps into the window
  // of calls in flight.
  always_comb begin
    below_link = {commit_alloc - ALLOC_W'(1), top_depth - DEPTH_W'(1)};
    if (top_kept && below_live[slot]) begin
      below_link[LINK_W-1:DEPTH_W] = slot_link[slot][LINK_W-1:DEPTH_W];
    end else if (top_lost) begin
      below_link[LINK_W-1:DEPTH_W] = top_alloc - ALLOC_W'(1);
    end
  end

  assign entry_valid = from_slot ? slot_valid : committed_valid && !pop_blind;
  assign entry_addr  = from_slot ? slot_addr_picked : committed_addr;

  // The pushed address is summed here, so that its many register loads
  // outside do not slow the path to the stack output.
  logic [VA_W-1:0] push_addr;

  assign push_addr = push_base + VA_W'(push_off);
  assign out_valid = push || entry_valid;
  assign out_addr = push ? push_addr : entry_addr;
  assign out_lost = !push && (from_slot ? !slot_valid : pop_blind);

  // The committed lookup ends in the deepest compare and the widest select,
  // so a caller that is short of time can take it through a single choice.
  assign lookup_pick = !push && !from_slot && !pop_blind;
  assign lookup_valid = committed_valid;
  assign lookup_addr = committed_addr;
  assign early_valid = push || slot_valid;
  assign early_addr = push ? push_addr : slot_addr_picked;

endmodule
