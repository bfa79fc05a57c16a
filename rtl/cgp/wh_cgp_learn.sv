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
  // Offsets, lines and callee codes are taken a cycle ahead of the stack
  // update, against every frame that can be on top once the block ahead is
  // applied (the top, its neighbour or the pushed frame). The pick follows the
  // adders, so that its fanout stays off their path and out of the stack loop.
  typedef enum logic [1:0] {
    NEXT_TOP,
    NEXT_BELOW,
    NEXT_PUSHED
  } next_e;

  localparam int unsigned Candidates = 3;
  localparam int unsigned SiteBase = Candidates;  // base of the open return site

  logic t_valid_q;
  event_e t_event_q;
  logic [VA_W-1:0] t_target_q;
  func_t t_ret_addr_q;  // end of the block, the return address of a call
  footprint_t t_own_fp_q;
  footprint_t t_site_fp_q;
  logic t_match_q;  // return target equals the next top's return address
  logic t_learnable_q;
  logic [RET_OFF_W-1:0] t_ret_off_q;
  cgp_code_e t_code_q;

  frame_t [STACK_DEPTH-1:0] stack_q;
  logic [SP_W-1:0] sp_q;
  logic site_open_q;
  logic [SLOT_W-1:0] site_slot_q;
  vline_t site_base_q;

  next_e next_top;
  func_t [Candidates-1:0] cand_entry;
  func_t [Candidates-1:0] cand_ret_addr;
  vline_t [Candidates:0] cand_base;
  footprint_t [Candidates:0] cand_lines;
  logic [Candidates-1:0] cand_learnable;
  logic [Candidates-1:0] cand_match;
  cgp_code_e [Candidates-1:0] cand_code;
  logic [Candidates-1:0][RET_OFF_W-1:0] cand_ret_off;
  func_t r_ret_addr;
  logic [LINE_OFF_W:0] r_last_byte;  // offset of the last byte from the first byte's line
  logic r_cross;

  // Lines 0 to 7 past the base among the block's first line and, when the
  // block crosses into it, the next one
  function automatic footprint_t lines_of(vline_t first, logic crosses, logic empty, vline_t base);
    vline_t off;
    logic [FP_OFF_W-1:0] next_off;
    logic near;
    footprint_t lines;
    off = first - base;
    next_off = off[FP_OFF_W-1:0] + FP_OFF_W'(1);
    near = off < vline_t'(FP_LINES);
    lines = '0;
    if (!empty) begin
      if (near) begin
        lines[off[FP_OFF_W-1:0]] = 1'b1;
      end
      if (crosses && ((near && (next_off != '0)) || (&off))) begin
        lines[next_off] = 1'b1;
      end
    end
    return lines;
  endfunction

  always_comb begin
    next_top = NEXT_TOP;
    if (t_valid_q && (t_event_q == EV_CALL)) begin
      next_top = NEXT_PUSHED;
    end else if (t_valid_q && (t_event_q == EV_RET)) begin
      next_top = NEXT_BELOW;
    end
  end

  // Blocks hold whole parcels, so the end is taken in parcels.
  assign r_ret_addr = func_of(r_start_q) + FUNC_W'(r_len_q[BLOCK_OFF_W-1:1]);
  assign r_last_byte = {1'b0, r_start_q[LINE_OFF_W-1:0]} + (LINE_OFF_W + 1)'(r_len_q) - (LINE_OFF_W + 1)'(1);
  assign r_cross = r_last_byte[LINE_OFF_W];

  // Candidate tops
  assign cand_entry[NEXT_TOP] = stack_q[0].entry;
  assign cand_entry[NEXT_BELOW] = stack_q[1].entry;
  assign cand_entry[NEXT_PUSHED] = func_of(t_target_q);
  assign cand_ret_addr[NEXT_TOP] = stack_q[0].ret_addr;
  assign cand_ret_addr[NEXT_BELOW] = stack_q[1].ret_addr;
  assign cand_ret_addr[NEXT_PUSHED] = t_ret_addr_q;

  // The pushed function's entry line is also the return site after a return.
  always_comb begin
    for (int i = 0; i < Candidates; i++) begin
      cand_base[i] = line_of({cand_entry[i], 1'b0});
    end
    cand_base[SiteBase] = site_base_q;
  end

  // Footprint lines
  always_comb begin
    for (int i = 0; i <= Candidates; i++) begin
      cand_lines[i] = lines_of(line_of(r_start_q), r_cross, r_len_q == '0, cand_base[i]);
    end
  end

  // Return offset, callee code and return match
  always_comb begin
    for (int i = 0; i < Candidates; i++) begin
      func_t span;
      span = r_ret_addr - cand_entry[i];
      cand_code[i] = callee_code(cand_entry[i], r_target_q);
      cand_ret_off[i] = span[RET_OFF_W-1:0];
      cand_learnable[i] = (span[FUNC_W-1:RET_OFF_W] == '0) && (cand_code[i] != CC_FAR);
      cand_match[i] = func_of(r_target_q) == cand_ret_addr[i];
    end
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

  // Picked for the next top
  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      t_target_q <= r_target_q;
      t_ret_addr_q <= r_ret_addr;
      t_own_fp_q <= cand_lines[next_top];
      t_site_fp_q <= (next_top == NEXT_BELOW) ? cand_lines[NEXT_PUSHED] : cand_lines[SiteBase];
      t_match_q <= cand_match[next_top];
      t_learnable_q <= cand_learnable[next_top];
      t_ret_off_q <= cand_ret_off[next_top];
      t_code_q <= cand_code[next_top];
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
      caller.slot[caller.count] = '0;
      caller.slot[caller.count].valid = 1'b1;
      caller.slot[caller.count].ret_off = t_ret_off_q;
      caller.slot[caller.count].code = t_code_q;
      caller.slot[caller.count].callee_lo = t_target_q[CALLEE_LO_W:1];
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

  // Depth and open return site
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

  // Frames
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

  logic [CGP_SLOTS-1:0] op_slot_valid;

  always_comb begin
    for (int i = 0; i < CGP_SLOTS; i++) begin
      op_slot_valid[i] = op.slot[i].valid;
    end
  end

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
  assert property (@(posedge clk) disable iff (in_reset) op_valid |-> (op_slot_valid & (op_slot_valid + 1'b1)) == '0);
  a_cont_full :
  assert property (@(posedge clk) disable iff (in_reset)
      op_valid && op.cont |-> (&op_slot_valid) && (op.part != LastPart));
  a_push_one :
  assert property (@(posedge clk) disable iff (in_reset) !(spill && finish));
`endif

endmodule
