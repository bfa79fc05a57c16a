// Return-stack state after a restore's own action, formed apart for the checkpoint output.
module wh_ras_step
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_BUILD,
    localparam int unsigned ALLOC_W = $clog2(CFG.ras_entries) + 3,
    localparam int unsigned DEPTH_W = $clog2(CFG.shadow_entries) + 2,
    localparam int unsigned LINK_W = ALLOC_W + DEPTH_W,
    localparam int unsigned STATE_W = LINK_W + ALLOC_W
) (
    input logic pop,
    input logic push,
    input logic use_rd, // the restored checkpoint, not the registered state

    // Restored checkpoint and its view
    input logic [STATE_W-1:0] rd_base,
    input logic [ LINK_W-1:0] rd_top,
    input logic [ LINK_W-1:0] rd_below,

    // Registered state and its view
    input logic [STATE_W-1:0] reg_base,
    input logic [ LINK_W-1:0] reg_top,
    input logic [ LINK_W-1:0] reg_below,

    output logic [STATE_W-1:0] state
);

  typedef logic [ALLOC_W-1:0] alloc_t;
  typedef logic [DEPTH_W-1:0] depth_t;

  typedef struct packed {
    alloc_t alloc;
    depth_t depth;
  } link_t;

  typedef struct packed {
    link_t  top;
    alloc_t next_alloc;
  } state_t;

  function automatic state_t step_of(state_t base, link_t top, link_t below);
    state_t r;
    r = base;
    r.top = pop ? below : top;
    if (push) begin
      r.top.alloc  = base.next_alloc;
      r.top.depth  = r.top.depth + depth_t'(1);
      r.next_alloc = base.next_alloc + alloc_t'(1);
    end
    return r;
  endfunction

  state_t rd_state;
  state_t reg_state;

  assign rd_state  = step_of(state_t'(rd_base), link_t'(rd_top), link_t'(rd_below));
  assign reg_state = step_of(state_t'(reg_base), link_t'(reg_top), link_t'(reg_below));
  assign state     = use_rd ? rd_state : reg_state;

endmodule
