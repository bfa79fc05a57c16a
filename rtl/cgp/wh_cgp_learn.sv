// Per-function call-list learning from the stream of retired blocks.
module wh_cgp_learn
  import wh_pkg::*;
  import wh_cgp_pkg::*;
#(
    parameter  int unsigned STACK_DEPTH = LEARN_FRAMES,
    parameter  int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned SP_W        = $clog2(STACK_DEPTH + 1),
    localparam int unsigned QCNT_W      = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Retired blocks from the FTQ
    input logic train_valid,
    output logic train_ready,
    // Only the block extent and its final transfer are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_train_t train,
    /* verilator lint_on UNUSEDSIGNAL */

    // Parts to write into the table
    output logic op_valid,
    output logic op_full,
    input logic op_pop,
    output cgp_learn_t op
);

  typedef enum logic [1:0] {
    EV_NONE,
    EV_CALL,
    EV_RET,
    EV_CORET
  } event_e;

  // An open function of the commit-side stack
  typedef struct packed {
    func_t entry;
    func_t ret_addr;  // return address of the call that entered it
    footprint_t own_fp;
    logic made_calls;
    logic linked;  // the entering call holds the caller's newest slot
    part_t part;
    logic [SLOT_W-1:0] count;  // slots used in the current part
    cgp_slot_t [CGP_SLOTS-1:0] slot;
  } frame_t;

  localparam logic [SLOT_W-1:0] SlotsFull = SLOT_W'(CGP_SLOTS);
  localparam part_t LastPart = part_t'(CGP_PARTS - 1);

  // ---------------------------------------------------------------------------
  // BLOCK CAPTURE
  // ---------------------------------------------------------------------------
  // The block is registered as it arrives, because the training port leaves
  // too little of the cycle for any of the wide adds below.
  logic r_valid_q;
  event_e r_event_q;
  logic [VA_W-1:0] r_start_q;
  logic [BLOCK_OFF_W-1:0] r_len_q;
  logic [VA_W-1:0] r_target_q;

  logic blk_taken;
  wh_cfi_e blk_kind;
  event_e blk_event;

  assign train_ready = 1'b1;

  always_comb begin
    blk_taken = train.mispredict ? train.mis_taken : train.pred.taken;
    blk_kind  = train.mispredict ? train.mis_cfi : train.pred.cfi_kind;
    blk_event = EV_NONE;
    if (blk_taken) begin
      case (blk_kind)
        CFI_CALL, CFI_ICALL: blk_event = EV_CALL;
        CFI_RET: blk_event = EV_RET;
        CFI_CORET: blk_event = EV_CORET;
        default: blk_event = EV_NONE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_event_q <= EV_NONE;
    end else begin
      r_valid_q <= train_valid;
      r_event_q <= blk_event;
    end
  end

  always_ff @(posedge clk) begin
    if (train_valid) begin
      r_start_q  <= train.start;
      r_len_q    <= train.len;
      r_target_q <= train.mispredict ? train.mis_target : train.pred.target;
    end
  end

  // ---------------------------------------------------------------------------
  // BLOCK AGAINST THE NEXT TOP FRAME
  // ---------------------------------------------------------------------------
  // Offsets, footprint lines and the callee code are taken a cycle ahead of
  // the stack update, against the frame that will be on top once the block
  // ahead has been applied. That frame is the top, its neighbour or the
  // frame being pushed, so no wide add sits in the stack's own loop.
  logic t_valid_q;
  event_e t_event_q;
  logic [VA_W-1:0] t_target_q;
  func_t t_ret_addr_q;  // end of the block, the return address of a call
  footprint_t t_own_fp_q;
  footprint_t t_site_fp_q;
  logic t_match_q;  // return target equals the next top's return address
  logic t_learnable_q;
  cgp_slot_t t_slot_q;

  frame_t [STACK_DEPTH-1:0] stack_q;
  logic [SP_W-1:0] sp_q;
  logic site_open_q;
  logic [SLOT_W-1:0] site_slot_q;
  vline_t site_base_q;

  func_t next_entry;
  func_t next_ret_addr;
  vline_t next_site_base;
  logic [VA_W-1:0] r_end;
  func_t r_ret_span;  // return address minus entry, in parcels
  cgp_code_e r_code;
  cgp_slot_t r_slot;

  // Lines 0 to 7 past the base that the block's first and last bytes fall in
  function automatic footprint_t lines_of(logic [VA_W-1:0] start, logic [BLOCK_OFF_W-1:0] len,
                                          vline_t base);
    logic [VA_W-1:0] base_va;
    vline_t first_off;
    vline_t last_off;
    footprint_t lines;
    base_va = {base, LINE_OFF_W'(0)};
    first_off = line_of(start) - base;
    last_off = line_of(start - base_va + VA_W'(len) - VA_W'(1));
    lines = '0;
    if (len != '0) begin
      if (first_off < vline_t'(FP_LINES)) begin
        lines[first_off[FP_OFF_W-1:0]] = 1'b1;
      end
      if (last_off < vline_t'(FP_LINES)) begin
        lines[last_off[FP_OFF_W-1:0]] = 1'b1;
      end
    end
    return lines;
  endfunction

  always_comb begin
    next_entry = stack_q[0].entry;
    next_ret_addr = stack_q[0].ret_addr;
    next_site_base = site_base_q;
    if (t_valid_q) begin
      case (t_event_q)
        EV_CALL: begin
          next_entry = func_of(t_target_q);
          next_ret_addr = t_ret_addr_q;
        end
        EV_RET: begin
          next_entry = stack_q[1].entry;
          next_ret_addr = stack_q[1].ret_addr;
          next_site_base = line_of(t_target_q);
        end
        default: ;
      endcase
    end
  end

  assign r_end = r_start_q + VA_W'(r_len_q);
  assign r_ret_span = func_of(r_end) - next_entry;
  assign r_code = callee_code(next_entry, r_target_q);

  always_comb begin
    r_slot = '0;
    r_slot.valid = 1'b1;
    r_slot.ret_off = r_ret_span[RET_OFF_W-1:0];
    r_slot.code = r_code;
    r_slot.callee_lo = r_target_q[CALLEE_LO_W:1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid_q <= 1'b0;
      t_event_q <= EV_NONE;
    end else begin
      t_valid_q <= r_valid_q;
      t_event_q <= r_event_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      t_target_q <= r_target_q;
      t_ret_addr_q <= func_of(r_end);
      t_own_fp_q <= lines_of(r_start_q, r_len_q, line_of({next_entry, 1'b0}));
      t_site_fp_q <= lines_of(r_start_q, r_len_q, next_site_base);
      t_match_q <= func_of(r_target_q) == next_ret_addr;
      t_learnable_q <= (r_ret_span[FUNC_W-1:RET_OFF_W] == '0) && (r_code != CC_FAR);
      t_slot_q <= r_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // OPEN FUNCTIONS
  // ---------------------------------------------------------------------------
  // The stack shifts, so the top frame is always stack_q[0] and a push onto a
  // full stack lets the bottom frame fall off. Only the top frame can have an
  // open return-site footprint, because a call or a return closes it.
  logic have_top;
  logic have_below;
  logic is_call;
  logic is_ret;
  logic back;  // return to the top frame's caller
  logic drop;
  logic spill;  // caller's part is full and queued at this call
  logic finish;  // returning function's part is queued
  logic take_slot;
  logic reopen;
  frame_t top;
  frame_t caller;
  frame_t pushed;
  frame_t returned;
  logic [SLOT_W-1:0] newest;

  assign have_top = sp_q != '0;
  assign have_below = sp_q > SP_W'(1);
  assign is_call = t_valid_q && (t_event_q == EV_CALL);
  assign is_ret = t_valid_q && (t_event_q == EV_RET) && have_top;
  assign back = is_ret && t_match_q;
  assign drop = t_valid_q && ((t_event_q == EV_CORET) || (is_ret && !t_match_q));

  // Every block's lines go to the top frame before its transfer is applied.
  always_comb begin
    top = stack_q[0];
    top.own_fp = top.own_fp | t_own_fp_q;
    if (site_open_q) begin
      top.slot[site_slot_q].ret_fp = top.slot[site_slot_q].ret_fp | t_site_fp_q;
    end
  end

  // A full part moves on before the call takes its slot. Past the last part
  // calls are still counted as made but are not learned.
  assign spill = is_call && have_top && (top.count == SlotsFull) && (top.part != LastPart);
  assign take_slot = have_top && t_learnable_q && !((top.count == SlotsFull) && !spill);

  always_comb begin
    caller = top;
    caller.made_calls = 1'b1;
    if (spill) begin
      caller.part  = top.part + part_t'(1);
      caller.count = '0;
      caller.slot  = '0;
    end
    if (take_slot) begin
      caller.slot[caller.count] = t_slot_q;
      caller.count = caller.count + SLOT_W'(1);
    end
  end

  always_comb begin
    pushed = '0;
    pushed.entry = func_of(t_target_q);
    pushed.ret_addr = t_ret_addr_q;
    pushed.linked = take_slot;
  end

  // The caller's newest slot belongs to the call that entered the returning
  // function, since the caller cannot move while it is not on top.
  assign finish = back && top.made_calls;
  assign reopen = back && top.linked && have_below;
  assign newest = stack_q[1].count - SLOT_W'(1);

  always_comb begin
    returned = stack_q[1];
    if (top.linked) begin
      returned.slot[newest].callee_fp = top.own_fp;
      returned.slot[newest].calls = top.made_calls;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_q <= '0;
      site_open_q <= 1'b0;
    end else if (drop) begin
      sp_q <= '0;
      site_open_q <= 1'b0;
    end else if (is_call) begin
      if (32'(sp_q) < STACK_DEPTH) begin
        sp_q <= sp_q + SP_W'(1);
      end
      site_open_q <= 1'b0;
    end else if (back) begin
      sp_q <= sp_q - SP_W'(1);
      site_open_q <= reopen;
    end
  end

  always_ff @(posedge clk) begin
    if (is_call) begin
      for (int i = STACK_DEPTH - 1; i > 1; i--) begin
        stack_q[i] <= stack_q[i-1];
      end
      stack_q[1] <= caller;
      stack_q[0] <= pushed;
    end else if (back) begin
      for (int i = 0; i < STACK_DEPTH - 1; i++) begin
        stack_q[i] <= stack_q[i+1];
      end
      stack_q[0] <= returned;
    end else if (t_valid_q && have_top && !drop) begin
      stack_q[0] <= top;
    end
    if (back) begin
      site_slot_q <= newest;
      site_base_q <= line_of(t_target_q);
    end
  end

  // ---------------------------------------------------------------------------
  // PART QUEUE
  // ---------------------------------------------------------------------------
  cgp_learn_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QCNT_W-1:0] q_cnt_q;
  logic [QCNT_W-1:0] q_cnt_pop;
  logic q_push;
  logic q_lost;
  cgp_learn_t fresh;

  // A spilled part and a finished part both come from the top frame.
  always_comb begin
    fresh.entry = top.entry;
    fresh.part  = top.part;
    fresh.cont  = spill;
    fresh.slot  = top.slot;
  end

  assign q_push = spill || finish;
  assign op_valid = q_cnt_q != '0;
  assign op_full = 32'(q_cnt_q) == QUEUE_DEPTH;
  assign op = queue_q[0];
  assign q_cnt_pop = q_cnt_q - QCNT_W'(op_pop);
  // Learning is a hint, so a part that finds the queue full is dropped.
  assign q_lost = q_push && (32'(q_cnt_pop) == QUEUE_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_cnt_q <= '0;
    end else begin
      q_cnt_q <= q_cnt_pop + QCNT_W'(q_push && !q_lost);
    end
  end

  always_ff @(posedge clk) begin
    if (op_pop) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
        queue_q[i] <= queue_q[i+1];
      end
    end
    if (q_push && !q_lost) begin
      queue_q[q_cnt_pop[QCNT_W-2:0]] <= fresh;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  a_pop_valid :
  assert property (@(posedge clk) disable iff (in_reset) op_pop |-> op_valid);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(q_cnt_q) <= QUEUE_DEPTH);
  a_stack_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(sp_q) <= STACK_DEPTH);
  a_site_top :
  assert property (@(posedge clk) disable iff (in_reset) site_open_q |-> have_top);
  a_site_slot :
  assert property (@(posedge clk) disable iff (in_reset)
      site_open_q |-> site_slot_q < stack_q[0].count);
  a_linked_slot :
  assert property (@(posedge clk) disable iff (in_reset)
      have_below && stack_q[0].linked |-> stack_q[1].count != '0);
  a_linked_calls :
  assert property (@(posedge clk) disable iff (in_reset) have_below |-> stack_q[1].made_calls);
  a_part_order :
  assert property (@(posedge clk) disable iff (in_reset)
      op_valid |-> !(op.slot[1].valid && !op.slot[0].valid) && !(op.slot[2].valid && !op.slot[1].valid));
  a_cont_full :
  assert property (@(posedge clk) disable iff (in_reset)
      op_valid && op.cont |-> op.slot[2].valid && (op.part != LastPart));
  a_push_one :
  assert property (@(posedge clk) disable iff (in_reset) !(spill && finish));
`endif

endmodule
