// Trail of the call-graph walker, compared with every call the BPU predicts.
module wh_cgp_trail
  import wh_pkg::*;
  import wh_cgp_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PH_LIMIT = 2,  // calls a placeholder absorbs before a restart
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned ABSORB_W = $clog2(PH_LIMIT + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Predicted call, registered
    input logic   call_valid,
    input func_t  call_ret,
    input depth_t call_depth,
    input logic   visiting,    // the walker stands at this very call
    input logic   walk_live,

    // Walker visits
    input logic push,
    input cgp_trail_t push_entry,

    output logic restart,
    output logic retire,  // a slot matched
    output logic absorb,
    output logic consume,  // trail empty, the walker's own slot matched
    output logic [CNT_W-1:0] count
);

  cgp_trail_t [DEPTH-1:0] trail_q;
  logic [CNT_W-1:0] cnt_q;
  logic [ABSORB_W-1:0] absorbed_q;

  // ---------------------------------------------------------------------------
  // COMPARE
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0] held;
  logic [DEPTH-1:0] match;
  logic [DEPTH-1:0] passed;  // placeholder no shallower than the call
  logic [CNT_W-1:0] match_next;  // entries up to the oldest match
  logic [CNT_W-1:0] lead;  // leading placeholders the call passes
  logic lead_open;
  logic nested;
  logic may_absorb;
  logic [CNT_W-1:0] retired;

  always_comb begin
    match_next = '0;
    lead = '0;
    lead_open = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      held[i] = CNT_W'(i) < cnt_q;
      match[i] = held[i] && !trail_q[i].placeholder && trail_q[i].ret == call_ret
          && trail_q[i].depth == call_depth;
      passed[i] = held[i] && trail_q[i].placeholder && call_depth <= trail_q[i].depth;
    end
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (match[i]) begin
        match_next = CNT_W'(i + 1);
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (lead_open && passed[i]) begin
        lead = CNT_W'(i + 1);
      end else begin
        lead_open = 1'b0;
      end
    end
  end

  // The entry after the passed placeholders absorbs the call when it is a
  // shallower placeholder.
  always_comb begin
    nested = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (CNT_W'(i) == lead && held[i] && trail_q[i].placeholder) begin
        nested = 1'b1;
      end
    end
  end

  assign may_absorb = walk_live && (32'(absorbed_q) < PH_LIMIT);
  assign retire = call_valid && (match_next != '0);
  assign consume = call_valid && (cnt_q == '0) && visiting;
  assign absorb = call_valid && !retire && nested && may_absorb;
  assign restart = call_valid && !retire && !absorb && !consume;

  always_comb begin
    retired = '0;
    if (retire) begin
      retired = match_next;
    end else if (absorb) begin
      retired = lead;
    end
  end

  // ---------------------------------------------------------------------------
  // UPDATE
  // ---------------------------------------------------------------------------
  // The walk's visit joins behind whatever is left after the retire. A walk
  // that has ended drops a placeholder at the tail, because no call behind
  // it would ever retire it.
  logic [CNT_W-1:0] left;
  logic add;
  logic drop;

  assign left = cnt_q - retired;
  assign add = push && !restart && (32'(left) < DEPTH);
  assign drop = !walk_live && !restart && !push && (left != '0)
      && trail_q[cnt_q[CNT_W-2:0]-(CNT_W-1)'(1)].placeholder;
  assign count = cnt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= '0;
      absorbed_q <= '0;
    end else if (clear || restart) begin
      cnt_q <= '0;
      absorbed_q <= '0;
    end else begin
      cnt_q <= left + CNT_W'(add) - CNT_W'(drop);
      if (retired != '0) begin
        absorbed_q <= ABSORB_W'(absorb);
      end else if (absorb) begin
        absorbed_q <= absorbed_q + ABSORB_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (retired != '0) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (i + 32'(retired) < DEPTH) begin
          trail_q[i] <= trail_q[i+32'(retired)];
        end
      end
    end
    if (add) begin
      trail_q[left[CNT_W-2:0]] <= push_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  initial begin
    assert (DEPTH == (1 << (CNT_W - 1)))
    else $error("trail depth must be a power of two");
  end

  a_trail_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(cnt_q) <= DEPTH);
  a_one_outcome :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(
      {retire, absorb, restart, consume}
  ));
  a_call_outcome :
  assert property (@(posedge clk) disable iff (in_reset)
    call_valid |-> retire || absorb || restart || consume);
  a_push_fits :
  assert property (@(posedge clk) disable iff (in_reset)
    push && !restart && !clear |-> 32'(left) < DEPTH);
  a_absorb_needs_live_walk :
  assert property (@(posedge clk) disable iff (in_reset) absorb |-> walk_live);
`endif

endmodule
