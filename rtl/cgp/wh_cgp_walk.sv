// Call-graph walker: function parts depth first, the lookahead stack, climbs through the return stack and the footprints it queues.
module wh_cgp_walk
  import wh_pkg::*;
  import wh_cgp_pkg::*;
#(
    parameter int unsigned WAYS = 4,
    parameter int unsigned SET_W = 9,
    parameter int unsigned DEPTH = 16,  // trail, largest distance and climb limit
    parameter int unsigned STACK = 8,  // lookahead stack
    parameter int unsigned ALLOC_W = 8,  // return-stack allocation number
    parameter int unsigned FQ_CNT_W = 4,
    parameter int unsigned PH_LIMIT = 2,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned SP_W = $clog2(STACK + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // backend redirect, FENCE.I or disable
    input logic active,  // table swept and ready
    input logic [4:0] lookahead,

    // Predicted calls from the BPU at P3
    input logic call_pred_valid,
    // The block pointer and the call's own address are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_call_pred_t call_pred,
    /* verilator lint_on UNUSEDSIGNAL */

    // Backend restart and the return-stack checkpoint it restores a cycle later
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_restart_t redirect,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ckpt_valid,
    input wh_ras_frame_t ckpt_top,  // frame on top of the restored stack
    input logic [VA_W-1:0] ckpt_start,  // start of the redirecting block

    // Return-stack walker port
    output logic ras_rd_valid,
    output wh_ras_frame_t ras_rd_frame,
    input logic ras_rsp_valid,
    // Bit 0 of a return address or target is always clear.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_ras_frame_rsp_t ras_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output logic restart,
    output walk_t walk
);

  typedef enum logic [3:0] {
    W_IDLE,
    W_READ,
    W_WAIT,
    W_SLOT,
    W_POP,
    W_MISS,
    W_CLIMB,
    W_FRAME,
    W_ANSWER
  } walk_e;

  // What a table read is for
  typedef enum logic [2:0] {
    K_START,   // the restart call's slot in its caller
    K_CLIMB,   // the slot of a climbed frame in the function it returns into
    K_CALLEE,  // first part of a callee that made calls
    K_TOP,     // first part of the restart's callee when its caller is unknown
    K_CONT     // next part of the current function
  } kind_e;

  typedef struct packed {
    logic cont;
    cgp_slot_t [CGP_SLOTS-1:0] slot;
  } calls_t;

  // A function whose callee the walker has entered
  typedef struct packed {
    func_t func;
    part_t part;
    depth_t depth;  // depth of its calls
    calls_t calls;
    logic [CGP_SLOTS-1:0] left;  // slots still to visit
    logic [SLOT_W-1:0] at;  // the entered call, whose return site is queued at the pop
    logic site;  // the entered call is a slot; clear for a restart call not learned
  } level_t;

  localparam footprint_t ENTRY_PAIR = footprint_t'(2'b11);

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

  function automatic vline_t line_at(func_t f);
    return line_of({f, 1'b0});
  endfunction

  // Predicted call
  logic cp_valid_q;
  logic cp_call_q;  // a call; clear for a redirect that is not one
  func_t cp_ret_q;
  logic [VA_W-1:0] cp_callee_q;
  depth_t cp_depth_q;
  func_t cp_func_q;  // entry of the function that makes the call
  logic cp_found_q;
  logic cp_climb_q;
  wh_ras_frame_t cp_caller_q;
  func_t cp_caller_ret_q;
  wh_ras_frame_t cp_below_q;

  // ---------------------------------------------------------------------------
  // BACKEND RESTART
  // ---------------------------------------------------------------------------
  // A backend redirect restarts the walk at its target. The restored stack's
  // top frame f is read on the walker port for its return address, its call
  // target P (the function the target lies in) and the frame below, and the
  // answer enters as a predicted call would. A redirecting call is a restart
  // at that call. Any other redirect resumes at P's first call past the
  // target. A call the BPU predicts meanwhile supersedes it.
  typedef enum logic [1:0] {
    R_NONE,
    R_CKPT,   // waiting for the checkpoint
    R_READ,   // reading f
    R_ANSWER  // f's answer
  } redir_e;

  redir_e rd_st_q;
  logic rd_call_q;
  logic [BLOCK_OFF_W:0] rd_end_q;  // redirecting instruction's end in its block
  logic [VA_W-1:0] rd_target_q;
  func_t rd_ret_q;
  wh_ras_frame_t rd_frame_q;
  logic redir_go;  // the answer is in, enter it as a call
  logic redir_take;
  logic redir_read;

  assign redir_take = redirect.valid && (redirect.src == FL_BACKEND) && !redirect.commit_time
      && active;
  assign redir_read = rd_st_q == R_READ;
  assign redir_go = (rd_st_q == R_ANSWER) && !call_pred_valid && active && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_st_q <= R_NONE;
    end else if (redir_take) begin
      rd_st_q <= R_CKPT;
    end else if (call_pred_valid || clear) begin
      rd_st_q <= R_NONE;
    end else begin
      case (rd_st_q)
        R_CKPT: begin
          if (ckpt_valid) begin
            if (ckpt_top.valid) begin
              rd_st_q <= R_READ;
            end else begin
              rd_st_q <= rd_call_q ? R_ANSWER : R_NONE;
            end
          end
        end
        R_READ: rd_st_q <= R_ANSWER;
        default: rd_st_q <= R_NONE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (redir_take) begin
      rd_call_q <= redirect.taken && (redirect.cfi == CFI_CALL || redirect.cfi == CFI_ICALL);
      rd_end_q <= (BLOCK_OFF_W + 1)'(redirect.off) + (BLOCK_OFF_W + 1)'(redirect.len);
      rd_target_q <= redirect.pc;
    end
    if (rd_st_q == R_CKPT && ckpt_valid) begin
      rd_frame_q <= ckpt_top;
      rd_ret_q <= func_of(ckpt_start + VA_W'(rd_end_q));
    end
  end

  // ---------------------------------------------------------------------------
  // PREDICTED CALL
  // ---------------------------------------------------------------------------
  // The call is registered before the trail compare, because its address
  // arrives late from the BPU's last override.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid_q <= 1'b0;
    end else begin
      cp_valid_q <= (call_pred_valid || redir_go) && active && !clear;
    end
  end

  // The answer to f's read names its call target, return address and the
  // frame below. Without f (an empty stack) only a call restarts the walk.
  logic rd_found;

  assign rd_found = rd_frame_q.valid && ras_rsp_valid && ras_rsp.found;

  always_ff @(posedge clk) begin
    if (redir_go) begin
      cp_call_q <= rd_call_q;
      cp_ret_q <= rd_call_q ? rd_ret_q : func_of(rd_target_q);
      cp_callee_q <= rd_target_q;
      cp_depth_q <= rd_frame_q.valid ? rd_frame_q.depth + depth_t'(1) : depth_t'(1);
      cp_func_q <= func_of(ras_rsp.target);
      cp_found_q <= rd_found;
      cp_climb_q <= rd_found;
      cp_caller_q <= rd_frame_q;
      cp_caller_ret_q <= func_of(ras_rsp.ret_addr);
      cp_below_q <= rd_found ? ras_rsp.below : '0;
    end else if (call_pred_valid) begin
      cp_call_q <= 1'b1;
      cp_ret_q <= func_of(call_pred.ret_addr);
      cp_callee_q <= call_pred.callee;
      cp_depth_q <= call_pred.caller.valid ? call_pred.caller.depth + depth_t'(1) : depth_t'(1);
      cp_func_q <= func_of(call_pred.caller_target);
      cp_found_q <= call_pred.caller_found && call_pred.caller.valid;
      cp_climb_q <= call_pred.caller_found && call_pred.caller.valid && !squashed(
          call_pred.caller, ras_restore_valid, ras_restore_alloc
      );
      cp_caller_q <= call_pred.caller;
      cp_caller_ret_q <= func_of(call_pred.caller_ret);
      cp_below_q <= call_pred.caller_below;
    end
  end

  // Offset of the call's return address in its caller
  func_t cp_off;
  logic  cp_seek_ok;

  assign cp_off = cp_ret_q - cp_func_q;
  assign cp_seek_ok = cp_found_q && (cp_off[FUNC_W-1:RET_OFF_W] == '0);

  // ---------------------------------------------------------------------------
  // WALK STATE
  // ---------------------------------------------------------------------------
  walk_e st_q;
  kind_e kind_q;
  func_t func_q;  // function whose part is read or walked
  part_t part_q;
  depth_t depth_q;  // depth of its calls
  logic [RET_OFF_W-1:0] seek_q;  // return offset looked for at a restart or climb
  logic [VA_W-1:0] start_callee_q;
  func_t start_ret_q;
  depth_t start_depth_q;
  calls_t ent_q;
  logic hit_q;
  logic [CGP_SLOTS-1:0] left_q;
  logic no_trail_q;  // next slot is the restart call itself
  logic ret_only_q;  // next slot is a climbed call, only its return site is queued
  logic consume_q;  // next slot was matched by a prediction and stays off the trail
  logic past_q;  // restart at a redirect target, the first call past it is sought
  logic resume_q;  // restart call not learned, its caller resumes after the callee
  logic ph_pend_q;  // restart's caller missed, a placeholder goes on before the climb
  depth_t ph_depth_q;
  level_t [STACK-1:0] stack_q;
  logic [SP_W-1:0] sp_q;
  logic [CNT_W-1:0] climbs_q;
  logic climb_valid_q;
  wh_ras_frame_t climb_frame_q;  // caller frame of the function being left
  func_t climb_ret_q;
  depth_t climb_depth_q;
  wh_ras_frame_t climb_below_q;  // frame read at the next climb
  walk_t walk_q;
  logic frame_rd_q;

  logic [CNT_W-1:0] distance;
  logic [CNT_W-1:0] trail_cnt;
  logic trail_room;
  logic fq_room;
  logic fq_room2;
  logic walk_live;

  assign distance = (32'(lookahead) > DEPTH) ? CNT_W'(DEPTH) : CNT_W'(lookahead);
  assign trail_room = trail_cnt < distance;
  assign fq_room = fq_free != '0;
  assign fq_room2 = 32'(fq_free) >= 2;
  assign walk_live = st_q != W_IDLE;
  assign walk = walk_q;

  // ---------------------------------------------------------------------------
  // TABLE READ
  // ---------------------------------------------------------------------------
  cgp_key_t key;
  logic [WAYS-1:0] way_hit;
  // The selected way's valid, useful and tag bits are not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  cgp_entry_t sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_hit;
  logic [CGP_SLOTS-1:0] rd_valid;
  logic [CGP_SLOTS-1:0] seek_hit;
  logic [CGP_SLOTS-1:0] seek_from;  // the sought slot and the slots after it
  logic [CGP_SLOTS-1:0] seek_past;  // first slot past the restart call's return offset, and after
  logic seek_resume;  // the restart call is not in its caller's parts
  logic seek_found;
  logic more_parts;

  assign key = key_of(func_q, part_q, SET_W);
  // A calling slot asks for its callee's first part in its own cycle, so
  // that a descent costs one cycle less when the port is free.
  logic early_rd;
  // Its tag is compared in the next cycle, from the callee's own key.
  /* verilator lint_off UNUSEDSIGNAL */
  cgp_key_t callee_key;
  /* verilator lint_on UNUSEDSIGNAL */

  // The last step of a part asks for the next part in its own cycle too.
  logic cont_rd;
  // Its tag is compared in the next cycle, from the part's own key.
  /* verilator lint_off UNUSEDSIGNAL */
  cgp_key_t cont_key;
  /* verilator lint_on UNUSEDSIGNAL */

  // A restart asks for its caller's first part in the cycle of the compare
  // for the same reason.
  logic start_rd;
  // Its tag is compared in the next cycle, from the caller's own key.
  /* verilator lint_off UNUSEDSIGNAL */
  cgp_key_t start_key;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_key = key_of(cp_func_q, '0, SET_W);
  assign start_rd = restart && cp_seek_ok;
  assign rd_req = (st_q == W_READ) || early_rd || cont_rd || start_rd;

  always_comb begin
    if (start_rd) begin
      rd_set = start_key.set[SET_W-1:0];
    end else if (st_q == W_READ) begin
      rd_set = key.set[SET_W-1:0];
    end else if (cont_rd) begin
      rd_set = cont_key.set[SET_W-1:0];
    end else begin
      rd_set = callee_key.set[SET_W-1:0];
    end
  end

  always_comb begin
    sel = '0;
    for (int w = 0; w < WAYS; w++) begin
      way_hit[w] = rd_row[w].valid && rd_row[w].tag == key.tag;
      if (way_hit[w]) begin
        sel = rd_row[w];
      end
    end
    rd_hit = |way_hit;
    for (int k = 0; k < CGP_SLOTS; k++) begin
      rd_valid[k] = sel.slot[k].valid;
      seek_hit[k] = rd_hit && sel.slot[k].valid
          && ((past_q && kind_q == K_START) ? sel.slot[k].ret_off > seek_q
                                            : sel.slot[k].ret_off == seek_q);
    end
    seek_found = |seek_hit;
    seek_from  = '0;
    for (int k = 0; k < CGP_SLOTS; k++) begin
      seek_from[k] = (k > 0 && seek_from[k-1]) || seek_hit[k];
    end
    seek_from = seek_from & rd_valid;
    seek_past = '0;
    for (int k = 0; k < CGP_SLOTS; k++) begin
      seek_past[k] = (k > 0 && seek_past[k-1])
          || (rd_hit && sel.slot[k].valid && sel.slot[k].ret_off > seek_q);
    end
    seek_past = seek_past & rd_valid;
  end

  // A restart call missing from a part that already holds later calls, or
  // from the last part, is taken as not learned. Its callee is walked and
  // the walk resumes at the caller's first call past it.
  always_comb begin
    seek_resume = (kind_q == K_START) && !past_q && rd_hit && !seek_found
        && ((|seek_past) || !(sel.cont && more_parts));
  end

  assign more_parts = part_q != part_t'(CGP_PARTS - 1);

  // ---------------------------------------------------------------------------
  // SLOT STEP
  // ---------------------------------------------------------------------------
  logic [SLOT_W-1:0] cur_at;
  logic [CGP_SLOTS-1:0] cur_bit;
  cgp_slot_t cur;
  func_t cur_ret;
  logic [VA_W-1:0] cur_callee;
  logic differ;
  logic [VA_W-1:0] callee;
  logic cur_calls;
  logic [CGP_SLOTS-1:0] rest;
  logic have_slot;
  logic visit_slot;
  logic visiting;
  logic consume;
  logic slot_trail;
  logic slot_go;
  logic slot_miss;
  logic part_done;

  always_comb begin
    cur_at = '0;
    for (int k = CGP_SLOTS - 1; k >= 0; k--) begin
      if (left_q[k]) begin
        cur_at = SLOT_W'(k);
      end
    end
    cur_bit = '0;
    cur_bit[cur_at] = 1'b1;
    cur = ent_q.slot[cur_at];
  end

  // An indirect call at the restart may go elsewhere than the call learned
  // at its slot. The predicted callee is then walked with an unknown
  // footprint of its entry line and the next.
  assign cur_ret = func_q + func_t'(cur.ret_off);
  assign cur_callee = callee_of(func_q, cur);
  assign differ = no_trail_q && (cur_callee != start_callee_q);
  assign callee = differ ? start_callee_q : cur_callee;
  assign cur_calls = (cur.calls || differ) && !ret_only_q;
  assign rest = left_q & ~cur_bit;
  assign have_slot = hit_q && (left_q != '0);

  // The restart call predicted again with the trail empty is the call the
  // walk started from, so it does not restart the walker.
  assign visit_slot = (st_q == W_SLOT) && have_slot && !no_trail_q && !ret_only_q
      && (distance != '0)
      && (cur_ret == cp_ret_q) && (depth_q == cp_depth_q);
  assign visiting = visit_slot
      || (walk_live && (start_ret_q == cp_ret_q) && (start_depth_q == cp_depth_q));
  assign slot_trail = !no_trail_q && !ret_only_q && !(consume && visit_slot) && !consume_q;
  assign slot_go = (st_q == W_SLOT) && have_slot && fq_room2 && (!slot_trail || trail_room);
  assign callee_key = key_of(func_of(callee), '0, SET_W);
  assign early_rd = (st_q == W_SLOT) && have_slot && cur_calls && fq_room2
      && ((no_trail_q || ret_only_q || consume_q) || trail_room);
  assign slot_miss = (st_q == W_SLOT) && !hit_q && ((kind_q == K_TOP) || trail_room);
  assign part_done = (st_q == W_SLOT) && hit_q && (left_q == '0);
  assign cont_key = key_of(func_q, part_q + part_t'(1), SET_W);
  assign cont_rd = ((slot_go && !cur_calls && (rest == '0)) || part_done) && ent_q.cont && more_parts;

  // ---------------------------------------------------------------------------
  // POP AND CLIMB
  // ---------------------------------------------------------------------------
  level_t top;
  // Only the return site of the entered call is queued at a pop.
  /* verilator lint_off UNUSEDSIGNAL */
  cgp_slot_t top_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pop_go;
  logic ph_go;
  logic climb_none;
  logic climb_limit;
  logic climb_go;
  logic answer_ok;
  func_t answer_func;
  func_t answer_off;
  logic miss_go;

  assign top = stack_q[0];
  assign top_slot = top.calls.slot[top.at];
  assign pop_go = (st_q == W_POP) && (sp_q != '0) && fq_room;
  assign ph_go = (st_q == W_POP) && (sp_q == '0) && ph_pend_q && trail_room;
  assign miss_go = (st_q == W_MISS) && fq_room;

  assign climb_none = !climb_valid_q || !climb_below_q.valid;
  assign climb_limit = climbs_q >= distance;
  assign climb_go = (st_q == W_CLIMB) && !climb_none && !climb_limit && trail_room;
  assign answer_ok = ras_rsp_valid && ras_rsp.found && climb_valid_q && !squashed(
      climb_frame_q, ras_restore_valid, ras_restore_alloc
  );
  assign answer_func = func_of(ras_rsp.target);
  assign answer_off = climb_ret_q - answer_func;

  assign ras_rd_valid = frame_rd_q || redir_read;
  assign ras_rd_frame = redir_read ? rd_frame_q : climb_below_q;

  // ---------------------------------------------------------------------------
  // TRAIL
  // ---------------------------------------------------------------------------
  logic trail_push;
  cgp_trail_t trail_in;
  // Compare outcomes, kept for the bench's monitor
  /* verilator lint_off UNUSEDSIGNAL */
  logic retire;
  logic absorb;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    trail_push = 1'b0;
    trail_in.placeholder = 1'b1;
    trail_in.ret = cur_ret;
    trail_in.depth = depth_q - depth_t'(1);
    if (slot_go && slot_trail) begin
      trail_push = 1'b1;
      trail_in.placeholder = 1'b0;
      trail_in.depth = depth_q;
    end else if (slot_miss && kind_q != K_TOP) begin
      trail_push = 1'b1;
    end else if (ph_go) begin
      trail_push = 1'b1;
      trail_in.depth = ph_depth_q;
    end
  end

  wh_cgp_trail #(
      .DEPTH(DEPTH),
      .PH_LIMIT(PH_LIMIT)
  ) u_trail (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .call_valid(cp_valid_q),
      .call_ret(cp_ret_q),
      .call_depth(cp_depth_q),
      .visiting(visiting),
      .walk_live(walk_live),
      .push(trail_push),
      .push_entry(trail_in),
      .restart(restart),
      .retire(retire),
      .absorb(absorb),
      .consume(consume),
      .count(trail_cnt)
  );

  // ---------------------------------------------------------------------------
  // FOOTPRINTS
  // ---------------------------------------------------------------------------
  always_comb begin
    fq_push = '0;
    fq_data[0].walk = walk_q;
    fq_data[0].base = line_of(callee);
    fq_data[0].fp = differ ? ENTRY_PAIR : cur.callee_fp;
    fq_data[1].walk = walk_q;
    fq_data[1].base = line_at(cur_ret);
    fq_data[1].fp = cur.ret_fp;
    case (st_q)
      W_SLOT: begin
        fq_push[0] = slot_go && !ret_only_q && (fq_data[0].fp != '0);
        fq_push[1] = slot_go && !cur_calls && (fq_data[1].fp != '0);
      end
      W_POP: begin
        fq_data[0].base = line_at(top.func + func_t'(top_slot.ret_off));
        fq_data[0].fp = top_slot.ret_fp;
        fq_push[0] = pop_go && top.site && (top_slot.ret_fp != '0);
      end
      W_MISS: begin
        fq_data[0].base = line_of(start_callee_q);
        fq_data[0].fp = ENTRY_PAIR;
        fq_push[0] = miss_go;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // NEXT STEP
  // ---------------------------------------------------------------------------
  walk_e st_next;

  always_comb begin
    st_next = st_q;
    case (st_q)
      W_READ: begin
        if (rd_grant) begin
          st_next = W_WAIT;
        end
      end
      W_WAIT: begin
        if (kind_q == K_START || kind_q == K_CLIMB) begin
          if (seek_found) begin
            st_next = W_SLOT;
          end else if (rd_hit && sel.cont && more_parts && !seek_resume) begin
            st_next = W_READ;
          end else if (kind_q == K_START) begin
            st_next = past_q ? W_POP : W_MISS;
          end else begin
            st_next = W_CLIMB;
          end
        end else begin
          st_next = W_SLOT;
        end
      end
      W_SLOT: begin
        if (slot_go) begin
          if (cur_calls) begin
            st_next = rd_grant ? W_WAIT : W_READ;
          end else if (rest == '0) begin
            st_next = !(ent_q.cont && more_parts) ? W_POP : rd_grant ? W_WAIT : W_READ;
          end
        end else if (slot_miss) begin
          st_next = W_POP;
        end else if (part_done) begin
          st_next = !(ent_q.cont && more_parts) ? W_POP : rd_grant ? W_WAIT : W_READ;
        end
      end
      W_POP: begin
        if (pop_go) begin
          st_next = W_SLOT;
        end else if (sp_q == '0 && (!ph_pend_q || ph_go)) begin
          st_next = W_CLIMB;
        end
      end
      W_MISS: begin
        if (miss_go) begin
          st_next = W_READ;
        end
      end
      W_CLIMB: begin
        if (climb_none || climb_limit) begin
          st_next = W_IDLE;
        end else if (climb_go) begin
          st_next = W_FRAME;
        end
      end
      W_FRAME: st_next = W_ANSWER;
      W_ANSWER: begin
        if (!answer_ok) begin
          st_next = W_IDLE;
        end else if (answer_off[FUNC_W-1:RET_OFF_W] == '0) begin
          st_next = W_READ;
        end else begin
          st_next = W_CLIMB;
        end
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // CONTROL REGISTERS
  // ---------------------------------------------------------------------------
  logic stack_push;

  assign stack_push = (slot_go && cur_calls) || (miss_go && resume_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= W_IDLE;
      kind_q <= K_START;
      part_q <= '0;
      hit_q <= 1'b0;
      left_q <= '0;
      no_trail_q <= 1'b0;
      ret_only_q <= 1'b0;
      consume_q <= 1'b0;
      past_q <= 1'b0;
      resume_q <= 1'b0;
      ph_pend_q <= 1'b0;
      sp_q <= '0;
      climbs_q <= '0;
      climb_valid_q <= 1'b0;
      walk_q <= '0;
      frame_rd_q <= 1'b0;
    end else if (clear) begin
      st_q <= W_IDLE;
      kind_q <= K_START;
      part_q <= '0;
      hit_q <= 1'b0;
      left_q <= '0;
      no_trail_q <= 1'b0;
      ret_only_q <= 1'b0;
      consume_q <= 1'b0;
      past_q <= 1'b0;
      resume_q <= 1'b0;
      ph_pend_q <= 1'b0;
      sp_q <= '0;
      climbs_q <= '0;
      climb_valid_q <= 1'b0;
      walk_q <= walk_q + WALK_W'(1);
      frame_rd_q <= 1'b0;
    end else if (restart) begin
      if (!cp_seek_ok) begin
        st_q <= cp_call_q ? W_MISS : W_POP;
      end else begin
        st_q <= rd_grant ? W_WAIT : W_READ;
      end
      kind_q <= K_START;
      part_q <= '0;
      hit_q <= 1'b0;
      left_q <= '0;
      no_trail_q <= 1'b0;
      ret_only_q <= 1'b0;
      consume_q <= 1'b0;
      past_q <= !cp_call_q;
      resume_q <= 1'b0;
      ph_pend_q <= !cp_call_q && !cp_seek_ok && cp_found_q;
      sp_q <= '0;
      climbs_q <= '0;
      climb_valid_q <= cp_climb_q && !squashed(cp_caller_q, ras_restore_valid, ras_restore_alloc);
      walk_q <= walk_q + WALK_W'(1);
      frame_rd_q <= 1'b0;
    end else begin
      st_q <= st_next;
      frame_rd_q <= climb_go;
      if (climb_go) begin
        climbs_q <= climbs_q + CNT_W'(1);
      end
      if (squashed(climb_frame_q, ras_restore_valid, ras_restore_alloc)) begin
        climb_valid_q <= 1'b0;
      end

      if (consume && visit_slot && !slot_go) begin
        consume_q <= 1'b1;
      end else if (slot_go) begin
        consume_q <= 1'b0;
      end

      case (st_q)
        W_WAIT: begin
          if (kind_q == K_START || kind_q == K_CLIMB) begin
            hit_q <= seek_found;
            left_q <= seek_from;
            no_trail_q <= seek_found && (kind_q == K_START) && !past_q;
            ret_only_q <= seek_found && (kind_q == K_CLIMB);
            if (kind_q == K_START && past_q && !seek_found && !(rd_hit && sel.cont && more_parts)) begin
              ph_pend_q <= !rd_hit;
            end
            if (!seek_found && rd_hit && sel.cont && more_parts && !seek_resume) begin
              part_q <= part_q + part_t'(1);
            end
            resume_q <= seek_resume;
            if (seek_resume) begin
              left_q <= seek_past;
            end
          end else begin
            hit_q  <= rd_hit;
            left_q <= rd_hit ? rd_valid : '0;
          end
        end
        W_SLOT: begin
          if (slot_go) begin
            no_trail_q <= 1'b0;
            ret_only_q <= 1'b0;
            left_q <= rest;
            if (cur_calls) begin
              kind_q <= K_CALLEE;
              part_q <= '0;
            end else if (rest == '0 && ent_q.cont && more_parts) begin
              kind_q <= K_CONT;
              part_q <= part_q + part_t'(1);
            end
          end else if (part_done && ent_q.cont && more_parts) begin
            kind_q <= K_CONT;
            part_q <= part_q + part_t'(1);
          end
        end
        W_POP: begin
          if (pop_go) begin
            part_q <= top.part;
            hit_q  <= 1'b1;
            left_q <= top.left;
          end else if (ph_go) begin
            ph_pend_q <= 1'b0;
          end
        end
        W_MISS: begin
          if (miss_go) begin
            kind_q <= K_TOP;
            part_q <= '0;
            ph_pend_q <= !resume_q;
          end
        end
        W_ANSWER: begin
          if (answer_ok) begin
            kind_q <= K_CLIMB;
            part_q <= '0;
          end
        end
        default: ;
      endcase

      // A push onto a full stack drops the bottom entry.
      if (stack_push) begin
        sp_q <= (32'(sp_q) < STACK) ? sp_q + SP_W'(1) : sp_q;
      end else if (pop_go) begin
        sp_q <= sp_q - SP_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DATA REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (restart) begin
      func_q <= cp_func_q;
      depth_q <= cp_depth_q;
      seek_q <= cp_off[RET_OFF_W-1:0];
      start_callee_q <= cp_callee_q;
      start_ret_q <= cp_ret_q;
      start_depth_q <= cp_depth_q;
      ph_depth_q <= cp_depth_q - depth_t'(1);
      climb_frame_q <= cp_caller_q;
      climb_ret_q <= cp_caller_ret_q;
      climb_depth_q <= cp_caller_q.depth;
      climb_below_q <= cp_below_q;
    end else begin
      case (st_q)
        W_WAIT: begin
          ent_q.cont <= sel.cont;
          ent_q.slot <= sel.slot;
        end
        W_SLOT: begin
          if (stack_push) begin
            func_q  <= func_of(callee);
            depth_q <= depth_q + depth_t'(1);
          end
        end
        W_POP: begin
          if (pop_go) begin
            func_q  <= top.func;
            depth_q <= top.depth;
            ent_q   <= top.calls;
          end
        end
        W_MISS: begin
          if (miss_go) begin
            func_q <= func_of(start_callee_q);
            depth_q <= depth_q + depth_t'(1);
            ph_depth_q <= depth_q - depth_t'(1);
          end
        end
        W_ANSWER: begin
          if (answer_ok) begin
            func_q <= answer_func;
            depth_q <= climb_depth_q;
            seek_q <= answer_off[RET_OFF_W-1:0];
            climb_frame_q <= climb_below_q;
            climb_ret_q <= func_of(ras_rsp.ret_addr);
            climb_depth_q <= climb_below_q.depth;
            climb_below_q <= ras_rsp.below;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (stack_push && !restart && !clear) begin
      for (int i = STACK - 1; i > 0; i--) begin
        stack_q[i] <= stack_q[i-1];
      end
      stack_q[0].func <= func_q;
      stack_q[0].part <= part_q;
      stack_q[0].depth <= depth_q;
      stack_q[0].calls <= ent_q;
      stack_q[0].left <= (st_q == W_MISS) ? left_q : rest;
      stack_q[0].at <= cur_at;
      stack_q[0].site <= st_q != W_MISS;
    end else if (pop_go && !restart && !clear) begin
      for (int i = 0; i < STACK - 1; i++) begin
        stack_q[i] <= stack_q[i+1];
      end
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
    assert (DEPTH == (1 << (CNT_W - 1)) && STACK == (1 << (SP_W - 1)) && ALLOC_W <= RAS_FRAME_ALLOC_W)
    else $error("walker trail and stack depths must be powers of two");
  end

  a_stack_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(sp_q) <= STACK);
  a_climb_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(climbs_q) <= DEPTH);
  a_read_granted_when_asked :
  assert property (@(posedge clk) disable iff (in_reset) rd_grant |-> rd_req);
  a_push_has_room :
  assert property (@(posedge clk) disable iff (in_reset)
    32'(fq_push[0]) + 32'(fq_push[1]) <= 32'(fq_free));
  a_push_has_lines :
  assert property (@(posedge clk) disable iff (in_reset)
    (fq_push[0] -> fq_data[0].fp != '0) && (fq_push[1] -> fq_data[1].fp != '0));
  a_cleared_quiet :
  assert property (@(posedge clk) disable iff (in_reset) clear |=> !rd_req && !ras_rd_valid);
  a_one_frame_read :
  assert property (@(posedge clk) disable iff (in_reset) !(frame_rd_q && redir_read));
  a_frame_read_answered :
  assert property (@(posedge clk) disable iff (in_reset)
    frame_rd_q && !clear && !restart |=> st_q == W_ANSWER);
  a_trail_within_distance :
  assert property (@(posedge clk) disable iff (in_reset)
    trail_push && !restart && !clear |-> trail_room);
  a_slot_left_valid :
  assert property (@(posedge clk) disable iff (in_reset)
    st_q == W_SLOT && hit_q |-> (left_q & ~{
      ent_q.slot[2].valid, ent_q.slot[1].valid, ent_q.slot[0].valid
    }) == '0);
`endif

endmodule
