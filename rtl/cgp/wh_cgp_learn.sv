// Call-site learning from the stream of retired blocks, one complete record per call site.
module wh_cgp_learn
  import wh_pkg::*;
  import wh_cgp_pkg::*;
#(
    parameter  int unsigned SET_W       = 9,
    parameter  int unsigned STACK_DEPTH = 16,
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

    // Records to write into the table
    output logic op_valid,
    output logic op_full,
    input logic op_pop,
    output cgp_learn_t op
);

  typedef enum logic [1:0] {
    END_NONE,
    END_CALL,
    END_RET,
    END_OTHER  // co-routine return: every frame is lost
  } end_e;

  typedef enum logic [1:0] {
    SEG_NONE,
    SEG_CALLEE,  // callee footprint of the top frame
    SEG_RET      // return-site footprint of the pending record
  } seg_e;

  // An open call of the commit-side stack
  typedef struct packed {
    site_t ret_addr;
    vline_t callee;
    vline_t ret_line;
    footprint_t callee_fp;
    cgp_link_t child;
  } frame_t;

  // ---------------------------------------------------------------------------
  // BLOCK CAPTURE
  // ---------------------------------------------------------------------------
  // Learning never stalls the training stream, so it takes a block every
  // cycle. The block is registered as it arrives and its end addresses are
  // added in the next cycle, because the training port leaves too little of
  // the cycle for a full-width add.
  logic r_valid_q;
  logic [VA_W-1:0] r_start_q;
  logic [BLOCK_OFF_W-1:0] r_len_q;
  end_e r_kind_q;
  logic [VA_W-1:0] r_target_q;

  logic t_valid_q;
  logic [VA_W-1:0] t_start_q;
  site_t t_end_q;  // byte after the block
  logic t_empty_q;
  vline_t t_last_line_q;  // line of the block's last byte
  vline_t t_end_line_q;  // line of the byte after the block
  end_e t_kind_q;
  logic [VA_W-1:0] t_target_q;

  end_e blk_end;
  logic blk_taken;
  wh_cfi_e blk_kind;

  assign train_ready = 1'b1;

  always_comb begin
    blk_taken = train.mispredict ? train.mis_taken : train.pred.taken;
    blk_kind  = train.mispredict ? train.mis_cfi : train.pred.cfi_kind;
    blk_end   = END_NONE;
    if (blk_taken) begin
      case (blk_kind)
        CFI_CALL, CFI_ICALL: blk_end = END_CALL;
        CFI_RET: blk_end = END_RET;
        CFI_CORET: blk_end = END_OTHER;
        default: blk_end = END_NONE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_kind_q  <= END_NONE;
      t_valid_q <= 1'b0;
      t_kind_q  <= END_NONE;
    end else begin
      r_valid_q <= train_valid;
      r_kind_q  <= blk_end;
      t_valid_q <= r_valid_q;
      t_kind_q  <= r_kind_q;
    end
  end

  always_ff @(posedge clk) begin
    if (train_valid) begin
      r_start_q  <= train.start;
      r_len_q    <= train.len;
      r_target_q <= train.mispredict ? train.mis_target : train.pred.target;
    end
    if (r_valid_q) begin
      t_start_q <= r_start_q;
      t_end_q <= site_t'((r_start_q + VA_W'(r_len_q)) >> 1);
      t_empty_q <= r_len_q == '0;
      t_last_line_q <= line_of(r_start_q + VA_W'(r_len_q) - VA_W'(1));
      t_end_line_q <= line_of(r_start_q + VA_W'(r_len_q));
      t_target_q <= r_target_q;
    end
  end

  // ---------------------------------------------------------------------------
  // LINES TOUCHED
  // ---------------------------------------------------------------------------
  typedef logic [VLINE_W-FP_OFF_W-1:0] group_t;  // eight-line group of a line

  seg_e seg_q;
  vline_t seg_base_q;
  group_t seg_next_q;  // group after the base's
  footprint_t seg_fp_q;

  vline_t first_line;
  logic [FP_OFF_W-1:0] first_off;
  logic [FP_OFF_W-1:0] last_off;
  footprint_t blk_fp;
  footprint_t seg_now;

  // A line lies 0 to 7 lines past the base when it sits at or above the base
  // in the base's group of eight, or below it in the next group. Two group
  // compares replace a full-width subtract, which is too slow here.
  function automatic logic in_reach(vline_t line, vline_t base, group_t next);
    if (line[FP_OFF_W-1:0] >= base[FP_OFF_W-1:0]) begin
      return line[VLINE_W-1:FP_OFF_W] == base[VLINE_W-1:FP_OFF_W];
    end
    return line[VLINE_W-1:FP_OFF_W] == next;
  endfunction

  assign first_line = line_of(t_start_q);
  assign first_off  = first_line[FP_OFF_W-1:0] - seg_base_q[FP_OFF_W-1:0];
  assign last_off   = t_last_line_q[FP_OFF_W-1:0] - seg_base_q[FP_OFF_W-1:0];

  // A block spans at most two lines. Lines before the base or eight or more
  // past it are not recorded.
  always_comb begin
    blk_fp = '0;
    if (!t_empty_q) begin
      if (in_reach(first_line, seg_base_q, seg_next_q)) begin
        blk_fp[first_off] = 1'b1;
      end
      if (in_reach(t_last_line_q, seg_base_q, seg_next_q)) begin
        blk_fp[last_off] = 1'b1;
      end
    end
  end

  // The block that ends a segment still belongs to it.
  assign seg_now = seg_fp_q | blk_fp;

  // ---------------------------------------------------------------------------
  // FRAMES AND THE PENDING RECORD
  // ---------------------------------------------------------------------------
  // The stack keeps the newest STACK_DEPTH calls. A deeper call drops the
  // oldest frame, and a return past the bottom pops nothing.
  frame_t [STACK_DEPTH-1:0] stack_q;
  logic [SP_W-1:0] sp_q;
  logic pend_q;
  frame_t pend_frame_q;

  frame_t top;
  frame_t top_closed;
  frame_t pushed;
  cgp_link_t pushed_link;
  logic is_call;
  logic is_ret;
  logic ret_ok;
  logic emit;
  cgp_learn_t fresh;

  assign is_call = t_valid_q && (t_kind_q == END_CALL);
  assign is_ret = t_valid_q && (t_kind_q == END_RET);

  // A call ends its block, so the block end is its return address.
  assign pushed.ret_addr = t_end_q;
  assign pushed.callee = line_of(t_target_q);
  assign pushed.ret_line = t_end_line_q;
  assign pushed.callee_fp = '0;
  assign pushed.child = '0;
  assign pushed_link = link_of(pushed.ret_addr, SET_W);

  // The top frame's callee segment closes at its first call or its return.
  always_comb begin
    top = stack_q[0];
    top_closed = top;
    if (seg_q == SEG_CALLEE) begin
      top_closed.callee_fp = seg_now;
      top_closed.child = is_call ? pushed_link : '0;
    end
  end

  assign ret_ok = (sp_q != '0) && (line_of(t_target_q) == top.ret_line);

  // A call or a return completes the pending record.
  assign emit   = (is_call || is_ret) && pend_q && (seg_q == SEG_RET);

  always_comb begin
    fresh.ret_addr = pend_frame_q.ret_addr;
    fresh.callee = pend_frame_q.callee;
    fresh.ret_line = pend_frame_q.ret_line;
    fresh.callee_fp = pend_frame_q.callee_fp;
    fresh.child = pend_frame_q.child;
    fresh.ret_fp = seg_now;
    fresh.sibling = is_call ? pushed_link : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_q   <= '0;
      pend_q <= 1'b0;
      seg_q  <= SEG_NONE;
    end else if (t_valid_q) begin
      case (t_kind_q)
        END_CALL: begin
          if (32'(sp_q) < STACK_DEPTH) begin
            sp_q <= sp_q + SP_W'(1);
          end
          pend_q <= 1'b0;
          seg_q  <= SEG_CALLEE;
        end
        END_RET: begin
          if (sp_q != '0) begin
            sp_q <= sp_q - SP_W'(1);
          end
          pend_q <= ret_ok;
          seg_q  <= ret_ok ? SEG_RET : SEG_NONE;
        end
        END_OTHER: begin
          sp_q   <= '0;
          pend_q <= 1'b0;
          seg_q  <= SEG_NONE;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (t_valid_q) begin
      case (t_kind_q)
        END_CALL: begin
          for (int i = STACK_DEPTH - 1; i > 1; i--) begin
            stack_q[i] <= stack_q[i-1];
          end
          stack_q[1] <= top_closed;
          stack_q[0] <= pushed;
          seg_base_q <= pushed.callee;
          seg_next_q <= pushed.callee[VLINE_W-1:FP_OFF_W] + group_t'(1);
          seg_fp_q   <= '0;
        end
        END_RET: begin
          for (int i = 0; i < STACK_DEPTH - 1; i++) begin
            stack_q[i] <= stack_q[i+1];
          end
          pend_frame_q <= top_closed;
          seg_base_q <= top.ret_line;
          seg_next_q <= top.ret_line[VLINE_W-1:FP_OFF_W] + group_t'(1);
          seg_fp_q <= '0;
        end
        END_OTHER: seg_fp_q <= '0;
        default:   seg_fp_q <= seg_now;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // RECORD QUEUE
  // ---------------------------------------------------------------------------
  cgp_learn_t [QUEUE_DEPTH-1:0] q_q;
  logic [QCNT_W-1:0] q_cnt_q;
  logic [QCNT_W-1:0] q_cnt_pop;
  logic lost;

  assign op_valid = q_cnt_q != '0;
  assign op_full = 32'(q_cnt_q) == QUEUE_DEPTH;
  assign op = q_q[0];
  assign q_cnt_pop = q_cnt_q - QCNT_W'(op_pop);
  // Learning is a hint, so a record that finds the queue full is dropped.
  assign lost = emit && (32'(q_cnt_pop) == QUEUE_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_cnt_q <= '0;
    end else begin
      q_cnt_q <= q_cnt_pop + QCNT_W'(emit && !lost);
    end
  end

  always_ff @(posedge clk) begin
    if (op_pop) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
        q_q[i] <= q_q[i+1];
      end
    end
    if (emit && !lost) begin
      q_q[q_cnt_pop[QCNT_W-2:0]] <= fresh;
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
  a_pending_segment :
  assert property (@(posedge clk) disable iff (in_reset) pend_q |-> seg_q == SEG_RET);
  a_callee_segment_frame :
  assert property (@(posedge clk) disable iff (in_reset) seg_q == SEG_CALLEE |-> sp_q != '0);
`endif

endmodule
