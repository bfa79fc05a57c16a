// I-cache front stages: F0 take and translation, F1, the holding slot and the choice of each lookup.
module wh_icache_front
  import wh_pkg::*;
  import wh_icache_pkg::*;
#(
    parameter  int unsigned SETS  = 128,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TAG_W = PA_W - PAGE_OFF_W
) (
    input logic clk,
    input logic rst_n,
    // Only the extent of a flush matters here, not its source or offset.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_flush_t flush,
    /* verilator lint_on UNUSEDSIGNAL */

    // Fetch blocks from the FTQ
    input logic fetch_valid,
    output logic fetch_ready,
    input wh_ftq_ptr_t fetch_ptr,
    input wh_block_t fetch_block,

    // BPU override of a block in flight
    input logic ovr_valid,
    input wh_ftq_ptr_t ovr_ptr,
    input wh_block_t ovr_block,
    output geom_t ovr_geom,
    output logic ovr_f2,

    // ITLB demand port
    output logic itlb_dm_req_valid,
    output logic [VA_W-1:0] itlb_dm_req_va,
    output logic itlb_dm_req_hi_fault,
    input wh_xlate_t itlb_dm_rsp,
    input logic itlb_walk_busy,
    output logic f2_dm_retry,
    output logic dm_f2_q,

    // F2 state
    input logic f2_valid_q,
    input wh_ftq_ptr_t f2_ptr_q,
    // Only the start and its fault bit are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_block_t f2_block_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input xl_state_e f2_xl_q,
    input logic f2_look_q,
    input logic f2_ready_q,
    input logic f2_replay_q,
    input logic [NLINE-1:0] f2_fault_q,
    input logic f2_open,
    input logic f2_free,

    // Lookup of this cycle
    output logic rp_issue,
    output logic rp_replay,
    output logic rp_upper,
    output logic [SET_W-1:0] rp_set_a,
    output logic [SET_W-1:0] rp_set_b,
    output logic rp_skip_a,
    output logic rp_skip_b,

    // Block entering F2
    output logic n_load,
    output logic n_enter,
    output wh_ftq_ptr_t n_ptr,
    output wh_block_t n_block,
    output geom_t n_geom,
    output xl_state_e n_xl,
    output logic [TAG_W-1:0] n_pa_tag,
    output wh_exc_e n_xl_cause
);

  logic flush_hit_all;
  assign flush_hit_all = flush.valid && flush.all;

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  logic f1_valid_q;
  logic f1_first_q;
  wh_ftq_ptr_t f1_ptr_q;
  wh_block_t f1_block_q;
  geom_t f1_geom_q;
  wh_xlate_t f1_xl_q;
  logic f1_move;
  logic f1_kill;
  logic f0_fire;
  logic f0_take;

  // Holding slot: a block that read the RAMs while F2 stayed, so it reads
  // again before it enters F2.
  logic h_valid_q;
  wh_ftq_ptr_t h_ptr_q;
  wh_block_t h_block_q;
  geom_t h_geom_q;
  xl_state_e h_xl_q;
  logic [TAG_W-1:0] h_pa_tag_q;
  wh_exc_e h_xl_cause_q;
  logic h_load;
  logic h_load_data;
  logic h_kill;
  // ---------------------------------------------------------------------------
  // OVERRIDE MATCH
  // ---------------------------------------------------------------------------
  // An override rewrites its block wherever the block is in flight, including
  // a block F0 takes in the same cycle. The start stays the same, so only the
  // geometry is computed again.
  logic ovr_f0;
  logic ovr_f1;
  logic ovr_h;

  assign ovr_geom = block_geom(ovr_block.start[LINE_OFF_W-1:0], ovr_block.len);
  assign ovr_f0 = ovr_valid && (fetch_ptr == ovr_ptr);
  assign ovr_f1 = ovr_valid && f1_valid_q && (f1_ptr_q == ovr_ptr);
  assign ovr_h = ovr_valid && h_valid_q && (h_ptr_q == ovr_ptr);
  assign ovr_f2 = ovr_valid && f2_valid_q && (f2_ptr_q == ovr_ptr);

  // ---------------------------------------------------------------------------
  // F0: TAKE A BLOCK, ITLB LOOKUP
  // ---------------------------------------------------------------------------
  // A held block whose translation missed owns the ITLB port once the walk is
  // over; the FTQ waits for that cycle.
  assign f2_dm_retry = f2_valid_q && (f2_xl_q == XL_MISS) && !itlb_walk_busy;
  assign itlb_dm_req_valid = f2_dm_retry || fetch_valid;
  assign itlb_dm_req_va = f2_dm_retry ? f2_block_q.start : fetch_block.start;
  assign itlb_dm_req_hi_fault = f2_dm_retry ? f2_block_q.hi_fault : fetch_block.hi_fault;

  assign fetch_ready = (!f1_valid_q || f1_move) && !f2_dm_retry;
  assign f0_fire = fetch_valid && fetch_ready;
  assign f0_take = f0_fire && !flushed(flush_hit_all, flush.valid, flush.ptr, fetch_ptr);

  // ---------------------------------------------------------------------------
  // READ PORT
  // ---------------------------------------------------------------------------
  // A replay of the F2 block goes first. Otherwise the next block (the
  // holding slot, else F1) reads whenever F2 is empty or may leave in this
  // cycle, before the compare tells whether it does. Only registered state
  // decides this, so neither the tag compare nor fpkt_ready reaches the RAM
  // enables or fetch_ready. F2 copies its packet into the capture register
  // in every lookup cycle, so the next read never overwrites words it needs.
  logic f2_may_leave;
  logic rp_spec;
  logic [VA_W-1:0] rp_start;

  assign f2_may_leave = !f2_valid_q || f2_look_q || f2_ready_q || (f2_xl_q == XL_FAULT);
  assign rp_replay = f2_replay_q;
  assign rp_spec = !f2_replay_q && f2_may_leave && (h_valid_q || f1_valid_q);
  assign rp_issue = rp_replay || rp_spec;
  assign f1_move = rp_spec && !h_valid_q;

  // The halves read cover 34 bytes from any start, so the words read serve
  // the block whatever length an override gives it.
  assign rp_start = rp_replay ? f2_block_q.start : (h_valid_q ? h_block_q.start : f1_block_q.start);
  assign rp_upper = rp_start[LINE_OFF_W-1];
  assign rp_set_a = rp_start[LINE_OFF_W+:SET_W];
  assign rp_set_b = rp_set_a + SET_W'(1);
  assign rp_skip_a = rp_replay && f2_fault_q[LA];
  assign rp_skip_b = rp_replay && f2_fault_q[LB];

  // ---------------------------------------------------------------------------
  // F1: TRANSLATION CAPTURE
  // ---------------------------------------------------------------------------
  // The response to the F0 lookup is valid in the block's first F1 cycle only.
  wh_xlate_t f1_xl;
  xl_state_e f1_xl_state;
  wh_block_t f1_block_eff;
  geom_t f1_geom_eff;

  assign f1_xl = f1_first_q ? itlb_dm_rsp : f1_xl_q;
  assign f1_kill = flushed(flush_hit_all, flush.valid, flush.ptr, f1_ptr_q);
  assign f1_block_eff = ovr_f1 ? ovr_block : f1_block_q;
  assign f1_geom_eff = ovr_f1 ? ovr_geom : f1_geom_q;

  always_comb begin
    if (f1_xl.hit && !f1_xl.miss && !f1_xl.fault) begin
      f1_xl_state = XL_OK;
    end else if (f1_xl.hit && !f1_xl.miss) begin
      f1_xl_state = XL_FAULT;
    end else begin
      f1_xl_state = XL_MISS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
      f1_first_q <= 1'b0;
      dm_f2_q <= 1'b0;
    end else begin
      dm_f2_q <= f2_dm_retry;
      if (f0_take) begin
        f1_valid_q <= 1'b1;
        f1_first_q <= 1'b1;
      end else begin
        f1_first_q <= 1'b0;
        if (f1_move || f1_kill) begin
          f1_valid_q <= 1'b0;
        end
      end
    end
  end

  // Payload registers load without the flush, which reaches only the valid
  // bits. A flushed block's payload is loaded and never used.
  always_ff @(posedge clk) begin
    if (f0_fire) begin
      f1_ptr_q <= fetch_ptr;
      if (ovr_f0) begin
        f1_block_q <= ovr_block;
        f1_geom_q  <= ovr_geom;
      end else begin
        f1_block_q <= fetch_block;
        f1_geom_q  <= block_geom(fetch_block.start[LINE_OFF_W-1:0], fetch_block.len);
      end
    end else if (ovr_f1) begin
      f1_block_q <= ovr_block;
      f1_geom_q  <= ovr_geom;
    end
    if (f1_first_q) begin
      f1_xl_q <= itlb_dm_rsp;
    end
  end

  // ---------------------------------------------------------------------------
  // HOLDING SLOT
  // ---------------------------------------------------------------------------
  wh_block_t h_block_eff;
  geom_t h_geom_eff;

  assign h_kill = flushed(flush_hit_all, flush.valid, flush.ptr, h_ptr_q);
  assign h_block_eff = ovr_h ? ovr_block : h_block_q;
  assign h_geom_eff = ovr_h ? ovr_geom : h_geom_q;

  // ---------------------------------------------------------------------------
  // F2 ENTRY
  // ---------------------------------------------------------------------------
  // The block that read this cycle enters F2 when F2 empties, else a block
  // from F1 waits in the holding slot. F2 holds the oldest block, so a flush
  // that takes it also takes the block behind it, and the payload registers
  // can load on f2_open alone.
  logic n_kill;

  assign n_kill = h_valid_q ? h_kill : f1_kill;
  assign n_load = rp_spec && f2_open;
  assign n_enter = rp_spec && f2_free && !n_kill;
  assign h_load = f1_move && !f1_kill && !f2_free;
  assign h_load_data = f1_move && !f2_open;
  assign n_ptr = h_valid_q ? h_ptr_q : f1_ptr_q;
  assign n_block = h_valid_q ? h_block_eff : f1_block_eff;
  assign n_geom = h_valid_q ? h_geom_eff : f1_geom_eff;
  assign n_xl = h_valid_q ? h_xl_q : f1_xl_state;
  assign n_pa_tag = h_valid_q ? h_pa_tag_q : f1_xl.pa[PA_W-1:PAGE_OFF_W];
  assign n_xl_cause = h_valid_q ? h_xl_cause_q : f1_xl.cause;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid_q <= 1'b0;
      h_xl_q <= XL_OK;
    end else if (h_load) begin
      h_valid_q <= 1'b1;
      h_xl_q <= f1_xl_state;
    end else if (h_kill || n_enter) begin
      h_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (h_load_data) begin
      h_ptr_q <= f1_ptr_q;
      h_block_q <= f1_block_eff;
      h_geom_q <= f1_geom_eff;
      h_pa_tag_q <= f1_xl.pa[PA_W-1:PAGE_OFF_W];
      h_xl_cause_q <= f1_xl.cause;
    end else if (ovr_h) begin
      h_block_q <= ovr_block;
      h_geom_q  <= ovr_geom;
    end
  end


  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  a_xlate_exclusive :
  assert property (@(posedge clk) disable iff (in_reset)
    f1_first_q |-> !(itlb_dm_rsp.hit && itlb_dm_rsp.miss));
  a_fetch_into_f1 :
  assert property (@(posedge clk) disable iff (in_reset) f0_take |=> f1_valid_q && f1_first_q);
  a_port_owner :
  assert property (@(posedge clk) disable iff (in_reset) f2_dm_retry |-> !f0_fire);
  a_replay_held :
  assert property (@(posedge clk) disable iff (in_reset) rp_replay |-> f2_valid_q && !f1_move);
  a_ovr_one_copy :
  assert property (@(posedge clk) disable iff (in_reset) ovr_valid |-> $onehot0(
      {ovr_f0 && f0_take, ovr_f1, ovr_h, ovr_f2}
  ));
  a_ovr_same_start_f0 :
  assert property (@(posedge clk) disable iff (in_reset)
    ovr_f0 && f0_take |-> ovr_block.start == fetch_block.start
                          && ovr_block.hi_fault == fetch_block.hi_fault);
  a_ovr_same_start_f1 :
  assert property (@(posedge clk) disable iff (in_reset)
    ovr_f1 |-> ovr_block.start == f1_block_q.start && ovr_block.hi_fault == f1_block_q.hi_fault);
  a_ovr_same_start_h :
  assert property (@(posedge clk) disable iff (in_reset)
    ovr_h |-> ovr_block.start == h_block_q.start && ovr_block.hi_fault == h_block_q.hi_fault);
  a_ovr_same_start_f2 :
  assert property (@(posedge clk) disable iff (in_reset)
    ovr_f2 |-> ovr_block.start == f2_block_q.start && ovr_block.hi_fault == f2_block_q.hi_fault);
  a_hold_behind_f2 :
  assert property (@(posedge clk) disable iff (in_reset) h_valid_q |-> f2_valid_q);
  a_hold_older_than_f1 :
  assert property (@(posedge clk) disable iff (in_reset) h_valid_q && f1_valid_q |-> ftq_older(
      h_ptr_q, f1_ptr_q
  ));
  // The payload enables rely on a flush of the F2 block taking every block
  // behind it.
  logic f2_kill;
  assign f2_kill = f2_valid_q && flushed(flush_hit_all, flush.valid, flush.ptr, f2_ptr_q);

  a_flush_takes_hold :
  assert property (@(posedge clk) disable iff (in_reset) f2_kill && h_valid_q |-> h_kill);
  a_flush_takes_f1 :
  assert property (@(posedge clk) disable iff (in_reset) f2_kill && f1_valid_q |-> f1_kill);
  a_ovr_in_page :
  assert property (@(posedge clk) disable iff (in_reset)
    ovr_valid |-> (13'(ovr_block.start[PAGE_OFF_W-1:0]) + 13'(ovr_block.len)) <= 13'(4096));
  a_block_in_page :
  assert property (@(posedge clk) disable iff (in_reset)
    f0_take |-> (13'(fetch_block.start[PAGE_OFF_W-1:0]) + 13'(fetch_block.len)) <= 13'(4096));
`endif

endmodule
