// Call-tree walker of the call-graph prefetcher: lookahead stack, climb through the return stack, trail and footprint requests.
module wh_cgp_walk
  import wh_pkg::*;
  import wh_cgp_pkg::*;
#(
    parameter int unsigned WAYS = 4,
    parameter int unsigned SET_W = 9,
    parameter int unsigned DEPTH = 8,  // lookahead stack, trail, largest distance and climb limit
    parameter int unsigned ALLOC_W = 8,  // return-stack allocation number
    parameter int unsigned FQ_CNT_W = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned ABSORB_W = $clog2(PH_LIMIT + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // backend redirect, FENCE.I or disable
    input logic active,  // table swept and ready
    input logic [3:0] lookahead,

    // Predicted calls from the BPU at P3
    input logic call_pred_valid,
    input site_t call_ret,
    input vline_t call_callee,
    input wh_ras_frame_t call_caller,

    // Return-stack walker port
    output logic ras_rd_valid,
    output wh_ras_frame_t ras_rd_frame,
    input logic ras_rsp_valid,
    input wh_ras_frame_rsp_t ras_rsp,
    input logic ras_restore_valid,
    // The small build's numbers are a bit narrower than the port.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [RAS_FRAME_ALLOC_W-1:0] ras_restore_alloc,
    /* verilator lint_on UNUSEDSIGNAL */

    // Table read port
    output logic rd_req,
    output logic [SET_W-1:0] rd_set,
    input logic rd_grant,
    input cgp_entry_t [WAYS-1:0] rd_row,

    // Footprint queue, up to two pushes a cycle in walk order
    input logic [FQ_CNT_W-1:0] fq_free,
    output logic [1:0] fq_push,
    output cgp_fp_req_t [1:0] fq_data,
    output walk_t walk
);

  typedef enum logic [2:0] {
    W_IDLE,
    W_READ,
    W_CMP,
    W_POP,
    W_CLIMB,
    W_FRAME,
    W_ANSWER
  } walk_e;

  // What a table read looks up
  typedef enum logic [1:0] {
    K_START,  // the predicted call the walk started at
    K_SITE,   // a child or sibling
    K_CLIMB   // the return address of a climbed frame
  } kind_e;

  // A call whose return the walker has still to pass
  typedef struct packed {
    vline_t ret_line;
    footprint_t ret_fp;
    cgp_link_t sibling;
  } level_t;

  // A visited call site, or a skipped subtree
  typedef struct packed {
    logic placeholder;
    logic [LINK_SET_W-1:0] set;
    logic [CGP_TAG_W-1:0] tag;
  } trail_t;

  // A frame pushed on the squashed path has an allocation number not older
  // than the restored pointer. Depths are not compared.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic squashed(wh_ras_frame_t frame, logic restore,
                                    logic [RAS_FRAME_ALLOC_W-1:0] restore_alloc);
    logic [ALLOC_W-1:0] age;
    age = frame.alloc[ALLOC_W-1:0] - restore_alloc[ALLOC_W-1:0];
    return restore && frame.valid && !age[ALLOC_W-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // PREDICTED CALL
  // ---------------------------------------------------------------------------
  // The call is registered before the trail compare, because its address
  // arrives late from the BPU's last override.
  logic cp_valid_q;
  cgp_link_t cp_link_q;
  vline_t cp_callee_q;
  wh_ras_frame_t cp_caller_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid_q <= 1'b0;
    end else begin
      cp_valid_q <= call_pred_valid && active && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (call_pred_valid) begin
      cp_link_q   <= link_of(call_ret, SET_W);
      cp_callee_q <= call_callee;
      cp_caller_q <= call_caller;
      if (squashed(call_caller, ras_restore_valid, ras_restore_alloc)) begin
        cp_caller_q.valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TRAIL COMPARE
  // ---------------------------------------------------------------------------
  trail_t [DEPTH-1:0] trail_q;
  logic [CNT_W-1:0] trail_cnt_q;
  logic [ABSORB_W-1:0] absorb_q;
  logic [CNT_W-2:0] tail;  // last trail entry, when there is one
  logic [DEPTH-1:0] match;
  logic found;
  logic [CNT_W-1:0] retired;  // entries retired by this call
  logic absorb;
  logic restart;
  walk_e st_q;
  logic walk_live;

  assign tail = trail_cnt_q[CNT_W-2:0] - (CNT_W - 1)'(1);

  // The BPU reports no call that predecode found, so a predicted call may
  // match an entry behind the head. It retires every entry up to the match.
  always_comb begin
    found   = 1'b0;
    retired = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      match[i] = (CNT_W'(i) < trail_cnt_q) && !trail_q[i].placeholder
              && trail_q[i].set == cp_link_q.set && trail_q[i].tag == cp_link_q.tag;
      if (match[i]) begin
        found   = 1'b1;
        retired = CNT_W'(i + 1);
      end
    end
  end

  // A placeholder absorbs a call only while the walk runs and an entry lies
  // behind it. Otherwise the call restarts the walker, so a skipped subtree
  // never leaves it idle.
  assign walk_live = st_q != W_IDLE;

  always_comb begin
    absorb  = 1'b0;
    restart = 1'b0;
    if (cp_valid_q && !found) begin
      if (trail_cnt_q > CNT_W'(1) && trail_q[0].placeholder && walk_live
          && 32'(absorb_q) < PH_LIMIT) begin
        absorb = 1'b1;
      end else begin
        restart = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WALK
  // ---------------------------------------------------------------------------
  kind_e kind_q;
  cgp_link_t cur_q;
  vline_t start_callee_q;
  wh_ras_frame_t climb_q;  // frame to climb to next
  logic [CNT_W-1:0] climbs_q;
  level_t [DEPTH-1:0] stack_q;
  logic [CNT_W-1:0] sp_q;
  walk_t walk_q;
  logic frame_rd_q;
  logic [CNT_W-1:0] distance;

  logic may_step;
  logic fq_room;
  logic [WAYS-1:0] way_hit;
  // The selected entry's valid, useful and tag bits are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  cgp_entry_t entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hit;
  logic cmp;
  logic pop;
  level_t popped;
  logic push_level;
  logic climb_go;
  logic climb_end;
  logic answer_ok;
  logic walk_end;
  logic trail_push;
  trail_t trail_in;
  walk_e st_next;
  kind_e kind_next;
  cgp_link_t cur_next;
  logic [1:0] fq_want;

  assign distance = (32'(lookahead) > DEPTH) ? CNT_W'(DEPTH) : CNT_W'(lookahead);
  assign may_step = trail_cnt_q < distance;

  // A call-site step may queue two footprints, a climbed frame one. A flush
  // does not gate the read, to keep the flush inputs off the table port's
  // priority path. The walker idles after it, so the read is not compared.
  assign fq_room  = (kind_q == K_CLIMB) ? (fq_free != '0) : (32'(fq_free) >= 2);
  assign rd_req   = (st_q == W_READ) && (kind_q == K_START || may_step) && fq_room && !restart;
  assign rd_set   = cur_q.set[SET_W-1:0];

  always_comb begin
    entry = '0;
    for (int w = 0; w < WAYS; w++) begin
      way_hit[w] = rd_row[w].valid && rd_row[w].tag == cur_q.tag;
      if (way_hit[w]) begin
        entry = rd_row[w];
      end
    end
    hit = (|way_hit) && (kind_q != K_START || entry.callee == start_callee_q);
  end

  assign cmp = st_q == W_CMP;
  assign pop = (st_q == W_POP) && (sp_q != '0) && (fq_free != '0);
  assign popped = stack_q[0];
  assign push_level = cmp && hit && (kind_q != K_CLIMB) && entry.child.valid;

  // Climb limit and the frame read
  assign climb_end = (st_q == W_CLIMB) && (!climb_q.valid || climbs_q >= distance);
  assign climb_go = (st_q == W_CLIMB) && !climb_end && may_step && (fq_free != '0);
  assign answer_ok = ras_rsp_valid && ras_rsp.found && climb_q.valid && !squashed(
      climb_q, ras_restore_valid, ras_restore_alloc
  );
  assign walk_end = climb_end || (st_q == W_ANSWER && !answer_ok);

  assign ras_rd_valid = frame_rd_q;
  assign ras_rd_frame = climb_q;

  // A miss leaves one placeholder for however many subtrees it skips. A
  // climbed frame was predicted before the start call and is not recorded.
  always_comb begin
    trail_push = 1'b0;
    trail_in.placeholder = !hit;
    trail_in.set = cur_q.set;
    trail_in.tag = cur_q.tag;
    if (cmp) begin
      case (kind_q)
        K_SITE:  trail_push = hit || (trail_cnt_q == '0) || !trail_q[tail].placeholder;
        K_START: trail_push = !hit;
        default: trail_push = 1'b0;
      endcase
    end
  end

  // A restart drops the compare in flight with its footprints. A flush
  // empties the queue in its own cycle.
  assign fq_push = restart ? 2'b00 : fq_want;
  assign walk = walk_q;

  always_comb begin
    fq_want = '0;
    fq_data[0].walk = walk_q;
    fq_data[0].base = entry.callee;
    fq_data[0].fp = entry.callee_fp;
    fq_data[1].walk = walk_q;
    fq_data[1].base = entry.ret_line;
    fq_data[1].fp = entry.ret_fp;
    st_next = st_q;
    kind_next = kind_q;
    cur_next = cur_q;
    case (st_q)
      W_READ: begin
        if (rd_grant) begin
          st_next = W_CMP;
        end
      end
      W_CMP: begin
        if (kind_q == K_CLIMB) begin
          fq_data[0].base = entry.ret_line;
          fq_data[0].fp = entry.ret_fp;
          fq_want[0] = hit && entry.ret_fp != '0;
          if (hit && entry.sibling.valid) begin
            cur_next  = entry.sibling;
            kind_next = K_SITE;
            st_next   = W_READ;
          end else begin
            st_next = W_CLIMB;
          end
        end else if (hit) begin
          fq_want[0] = entry.callee_fp != '0;
          if (entry.child.valid) begin
            cur_next  = entry.child;
            kind_next = K_SITE;
            st_next   = W_READ;
          end else begin
            fq_want[1] = entry.ret_fp != '0;
            cur_next = entry.sibling;
            kind_next = K_SITE;
            st_next = entry.sibling.valid ? W_READ : W_POP;
          end
        end else begin
          st_next = W_POP;
        end
      end
      W_POP: begin
        fq_data[0].base = popped.ret_line;
        fq_data[0].fp   = popped.ret_fp;
        if (sp_q == '0) begin
          st_next = W_CLIMB;
        end else if (pop) begin
          fq_want[0] = popped.ret_fp != '0;
          cur_next = popped.sibling;
          kind_next = K_SITE;
          st_next = popped.sibling.valid ? W_READ : W_POP;
        end
      end
      W_CLIMB: begin
        if (climb_end) begin
          st_next = W_IDLE;
        end else if (climb_go) begin
          st_next = W_FRAME;
        end
      end
      W_FRAME: st_next = W_ANSWER;
      W_ANSWER: begin
        if (answer_ok) begin
          cur_next  = link_of(ras_rsp.ret_addr[VA_W-1:1], SET_W);
          kind_next = K_CLIMB;
          st_next   = W_READ;
        end else begin
          st_next = W_IDLE;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= W_IDLE;
      kind_q <= K_START;
      sp_q <= '0;
      climbs_q <= '0;
      climb_q <= '0;
      walk_q <= '0;
      frame_rd_q <= 1'b0;
    end else if (clear) begin
      st_q <= W_IDLE;
      kind_q <= K_START;
      sp_q <= '0;
      climbs_q <= '0;
      climb_q <= '0;
      walk_q <= walk_q + WALK_W'(1);
      frame_rd_q <= 1'b0;
    end else if (restart) begin
      st_q <= W_READ;
      kind_q <= K_START;
      sp_q <= '0;
      climbs_q <= '0;
      climb_q <= cp_caller_q;
      if (squashed(cp_caller_q, ras_restore_valid, ras_restore_alloc)) begin
        climb_q.valid <= 1'b0;
      end
      walk_q <= walk_q + WALK_W'(1);
      frame_rd_q <= 1'b0;
    end else begin
      st_q <= st_next;
      kind_q <= kind_next;
      frame_rd_q <= climb_go;
      if (climb_go) begin
        climbs_q <= climbs_q + CNT_W'(1);
      end
      if (st_q == W_ANSWER && answer_ok) begin
        climb_q <= ras_rsp.below;
      end else if (squashed(climb_q, ras_restore_valid, ras_restore_alloc)) begin
        climb_q.valid <= 1'b0;
      end
      if (push_level) begin
        sp_q <= (32'(sp_q) < DEPTH) ? sp_q + CNT_W'(1) : sp_q;
      end else if (pop) begin
        sp_q <= sp_q - CNT_W'(1);
      end
    end
  end

  // A push onto a full stack drops the bottom entry.
  always_ff @(posedge clk) begin
    if (restart) begin
      cur_q <= cp_link_q;
      start_callee_q <= cp_callee_q;
    end else begin
      cur_q <= cur_next;
    end
    if (push_level) begin
      for (int i = DEPTH - 1; i > 0; i--) begin
        stack_q[i] <= stack_q[i-1];
      end
      stack_q[0].ret_line <= entry.ret_line;
      stack_q[0].ret_fp   <= entry.ret_fp;
      stack_q[0].sibling  <= entry.sibling;
    end else if (pop) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        stack_q[i] <= stack_q[i+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TRAIL
  // ---------------------------------------------------------------------------
  // Retirement takes the head, the walker's visit joins the tail. A restart
  // drops both, and the walk's compare in the same cycle is not recorded. A
  // walk that ends removes a placeholder at the tail, because no entry
  // behind it would ever retire it.
  logic [CNT_W-1:0] trail_left;
  logic trail_add;
  logic trail_drop;

  assign trail_left = (cp_valid_q && found) ? trail_cnt_q - retired : trail_cnt_q;
  assign trail_add  = trail_push && !restart && (32'(trail_left) < DEPTH);
  assign trail_drop = walk_end && !restart && (trail_left != '0) && trail_q[tail].placeholder;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trail_cnt_q <= '0;
      absorb_q <= '0;
    end else if (clear || restart) begin
      trail_cnt_q <= '0;
      absorb_q <= '0;
    end else begin
      trail_cnt_q <= trail_left + CNT_W'(trail_add) - CNT_W'(trail_drop);
      if (cp_valid_q && found) begin
        absorb_q <= '0;
      end else if (absorb) begin
        absorb_q <= absorb_q + ABSORB_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cp_valid_q && found) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (i + 32'(retired) < DEPTH) begin
          trail_q[i] <= trail_q[i+32'(retired)];
        end
      end
    end
    if (trail_add) begin
      trail_q[trail_left[CNT_W-2:0]] <= trail_in;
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
    assert (DEPTH == (1 << (CNT_W - 1)) && ALLOC_W <= RAS_FRAME_ALLOC_W)
    else $error("walker depth must be a power of two");
  end

  a_trail_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(trail_cnt_q) <= DEPTH);
  a_stack_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(sp_q) <= DEPTH);
  a_climb_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(climbs_q) <= DEPTH);
  a_read_granted_when_asked :
  assert property (@(posedge clk) disable iff (in_reset) rd_grant |-> rd_req);
  a_push_has_room :
  assert property (@(posedge clk) disable iff (in_reset)
    32'(fq_push[0]) + 32'(fq_push[1]) <= 32'(fq_free));
  a_one_outcome :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(
      {cp_valid_q && found, absorb, restart}
  ));
  a_cleared_quiet :
  assert property (@(posedge clk) disable iff (in_reset) clear |=> !rd_req);
  a_frame_read_answered :
  assert property (@(posedge clk) disable iff (in_reset)
    ras_rd_valid && !clear && !restart |=> st_q == W_ANSWER);
  a_no_tail_placeholder_idle :
  assert property (@(posedge clk) disable iff (in_reset)
    st_q == W_IDLE && trail_cnt_q != '0 |-> !trail_q[tail].placeholder);
  a_absorb_needs_live_walk :
  assert property (@(posedge clk) disable iff (in_reset) absorb |-> walk_live);
`endif

endmodule
