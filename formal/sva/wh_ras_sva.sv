// Concurrent checks that a push takes a free slot or the oldest call's, that slots and restores give the pushed entries, and that frame reads give the pushed frame, bound into wh_ras.
module wh_ras_sva
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    localparam int unsigned SLOTS = CFG.ras_entries,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ALLOC_W = SLOT_W + 3,
    localparam int unsigned DEPTH_W = $clog2(CFG.shadow_entries) + 2,
    localparam int unsigned STATE_W = 2 * ALLOC_W + DEPTH_W,
    localparam int unsigned TARGET_W = VA_W - 1
) (
    input logic clk,
    input logic rst_n,
    input logic eff_push,
    input logic act_push,
    // Only the next allocation number of a state is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [STATE_W-1:0] base,
    input logic [STATE_W-1:0] out,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ALLOC_W-1:0] commit_alloc_q,
    input logic [ALLOC_W-1:0] slot_alloc_q[SLOTS],
    input logic [VA_W-1:0] slot_addr_q[SLOTS],

    // Restores
    input logic ras_en,
    input logic use_rd,
    input wh_ras_op_e eff_op,
    // Only the top entry of a checkpoint is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_ras_ckpt_t ckpt_rd,
    input wh_ras_ckpt_t ckpt,
    /* verilator lint_on UNUSEDSIGNAL */

    // Walker reads
    input logic [STATE_W-1:0] cur_q,
    input wh_ras_act_t act,
    input logic [VA_W-1:0] eff_addr,
    input logic [TARGET_W-1:0] eff_target,
    input logic sh_unsynced,
    input logic walk_rd_valid,
    input wh_ras_frame_t walk_rd_frame,
    input logic walk_rsp_valid,
    input wh_ras_frame_rsp_t walk_rsp,

    // Caller reads
    input logic call_rd_valid,
    input wh_ras_frame_t call_rd_frame,
    input logic call_rsp_valid,
    input wh_ras_frame_rsp_t call_rsp
);

  typedef logic [ALLOC_W-1:0] alloc_t;

  // The next allocation number sits in the low bits of a state.
  alloc_t base_next;
  alloc_t out_next;
  alloc_t base_in_flight;
  alloc_t out_in_flight;
  alloc_t base_old;  // call held by the slot a restore push takes
  alloc_t out_old;  // call held by the slot a P1 push takes

  assign base_next = base[ALLOC_W-1:0];
  assign out_next = out[ALLOC_W-1:0];
  assign base_in_flight = base_next - commit_alloc_q;
  assign out_in_flight = out_next - commit_alloc_q;
  assign base_old = slot_alloc_q[base_next[SLOT_W-1:0]];
  assign out_old = slot_alloc_q[out_next[SLOT_W-1:0]];

  // A slot is taken from a call that has committed, from a path the state
  // has dropped (numbers from its next allocation on), or from the call
  // exactly one lap older, which is the oldest in flight that holds a slot.
  sva_p1_push_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_push |-> alloc_t'(out_old - commit_alloc_q) >= out_in_flight ||
        out_old == out_next - alloc_t'(SLOTS));

  sva_restore_push_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    eff_push |-> alloc_t'(base_old - commit_alloc_q) >= base_in_flight ||
        base_old == base_next - alloc_t'(SLOTS));

  // The last return address and call target pushed under each call number.
  // A live frame that either read port finds must give exactly those.
  localparam int unsigned NUMBERS = 1 << ALLOC_W;

  logic [NUMBERS-1:0] pushed_valid;
  logic [VA_W-1:0] pushed_addr[NUMBERS];
  logic [TARGET_W-1:0] pushed_target[NUMBERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_valid <= '0;
    end else begin
      if (eff_push) begin
        pushed_valid[base_next]  <= 1'b1;
        pushed_addr[base_next]   <= eff_addr;
        pushed_target[base_next] <= eff_target;
      end
      if (act_push) begin
        pushed_valid[out_next]  <= 1'b1;
        pushed_addr[out_next]   <= act.ret_addr;
        pushed_target[out_next] <= act.target[VA_W-1:1];
      end
    end
  end

  // A slot that names a pushed call holds that call's return address, after
  // a restore's write-back too.
  for (genvar i = 0; i < SLOTS; i++) begin : g_slot_exact
    sva_slot_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
      pushed_valid[slot_alloc_q[i]] |-> slot_addr_q[i] == pushed_addr[slot_alloc_q[i]]);
  end

  // A restart without an action of its own gives back the top entry its
  // checkpoint carries when that top is a call in flight.
  alloc_t base_top;
  alloc_t base_top_age;

  assign base_top = base[STATE_W-1:STATE_W-ALLOC_W];
  assign base_top_age = base_top - commit_alloc_q;

  sva_restore_top :
  assert property (@(posedge clk) disable iff (!rst_n)
    use_rd && eff_op == RAS_NONE && ras_en && ckpt_rd.top_valid && base_top_age < base_in_flight
        |-> ckpt.top_valid && !ckpt.top_lost && ckpt.top_addr == ckpt_rd.top_addr);

  alloc_t walk_alloc;
  alloc_t walk_age;
  alloc_t cur_in_flight;
  logic walk_live_q;
  logic walk_committed_q;
  logic walk_unsynced_q;
  logic walk_known_q;
  logic [VA_W-1:0] walk_addr_q;
  logic [TARGET_W-1:0] walk_target_q;

  assign walk_alloc = walk_rd_frame.alloc[ALLOC_W-1:0];
  assign walk_age = walk_alloc - commit_alloc_q;
  assign cur_in_flight = cur_q[ALLOC_W-1:0] - commit_alloc_q;

  always_ff @(posedge clk) begin
    if (walk_rd_valid) begin
      walk_live_q <= walk_age < cur_in_flight;
      walk_committed_q <= walk_age[ALLOC_W-1];
      walk_unsynced_q <= sh_unsynced;
      walk_known_q <= pushed_valid[walk_alloc];
      walk_addr_q <= pushed_addr[walk_alloc];
      walk_target_q <= pushed_target[walk_alloc];
    end
  end

  sva_walk_answer :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rd_valid |=> walk_rsp_valid);

  sva_walk_no_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_rd_valid |=> !walk_rsp_valid);

  sva_walk_live_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_rsp_valid && walk_rsp.found && walk_live_q |->
        walk_known_q && walk_rsp.ret_addr == walk_addr_q && walk_rsp.target == {walk_target_q, 1'b0});

  sva_walk_unsynced :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_rsp_valid && walk_committed_q && walk_unsynced_q |-> !walk_rsp.found);

  // CALLER READS
  alloc_t call_alloc;
  alloc_t call_age;
  logic call_live_q;
  logic call_committed_q;
  logic call_unsynced_q;
  logic call_known_q;
  logic [VA_W-1:0] call_addr_q;
  logic [TARGET_W-1:0] call_target_q;

  assign call_alloc = call_rd_frame.alloc[ALLOC_W-1:0];
  assign call_age   = call_alloc - commit_alloc_q;

  always_ff @(posedge clk) begin
    if (call_rd_valid) begin
      call_live_q <= call_age < cur_in_flight;
      call_committed_q <= call_age[ALLOC_W-1];
      call_unsynced_q <= sh_unsynced;
      call_known_q <= pushed_valid[call_alloc];
      call_addr_q <= pushed_addr[call_alloc];
      call_target_q <= pushed_target[call_alloc];
    end
  end

  sva_call_answer :
  assert property (@(posedge clk) disable iff (!rst_n) call_rd_valid |=> call_rsp_valid);

  sva_call_live_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    call_rsp_valid && call_rsp.found && call_live_q |->
        call_known_q && call_rsp.ret_addr == call_addr_q && call_rsp.target == {call_target_q, 1'b0});

  sva_call_unsynced :
  assert property (@(posedge clk) disable iff (!rst_n)
    call_rsp_valid && call_committed_q && call_unsynced_q |-> !call_rsp.found);

  // Both ports answer the same frame alike.
  logic same_frame_q;

  always_ff @(posedge clk) begin
    same_frame_q <= walk_rd_valid && call_rd_valid && walk_rd_frame == call_rd_frame;
  end

  sva_ports_agree :
  assert property (@(posedge clk) disable iff (!rst_n) same_frame_q |-> call_rsp == walk_rsp);

  // Calls in flight sit in blocks of the FTQ or of the training path.
  sva_out_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(out_in_flight) <= CFG.ftq_entries + 3);

endmodule

bind wh_ras wh_ras_sva #(.CFG(CFG)) u_ras_sva (.*);
