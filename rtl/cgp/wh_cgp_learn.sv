// Call-graph footprint learning from the stream of retired blocks.
module wh_cgp_learn
  import wh_pkg::*;
  import wh_cgp_pkg::*;
#(
    parameter  int unsigned STACK_DEPTH = 8,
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

    // Footprints to write into the table
    output logic op_valid,
    input logic op_pop,
    output cgp_learn_t op
);

  typedef enum logic [1:0] {
    END_NONE,
    END_CALL,
    END_RET,
    END_OTHER  // co-routine return: the frame is lost
  } end_e;

  // One open frame of the commit-side call stack
  typedef struct packed {
    logic [VA_W-2:0] site;
    vline_t callee;
    vline_t ret_line;
  } frame_t;

  // ---------------------------------------------------------------------------
  // BLOCK CAPTURE
  // ---------------------------------------------------------------------------
  // Learning never stalls the training stream, so it takes a block every
  // cycle.
  logic t_valid_q;
  logic [VA_W-1:0] t_start_q;
  logic [BLOCK_OFF_W-1:0] t_len_q;
  logic [BLOCK_OFF_W-2:0] t_parcel_q;  // parcel of the final transfer
  end_e t_end_q;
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
      t_valid_q <= 1'b0;
      t_end_q   <= END_NONE;
    end else begin
      t_valid_q <= train_valid;
      t_end_q   <= blk_end;
    end
  end

  always_ff @(posedge clk) begin
    if (train_valid) begin
      t_start_q <= train.start;
      t_len_q <= train.len;
      t_parcel_q <= train.mispredict ? train.mis_off[BLOCK_OFF_W-1:1] : train.pred.cfi_off[BLOCK_OFF_W-1:1];
      t_target_q <= train.mispredict ? train.mis_target : train.pred.target;
    end
  end

  // ---------------------------------------------------------------------------
  // LINES TOUCHED
  // ---------------------------------------------------------------------------
  logic seg_valid_q;
  logic seg_ret_q;
  logic [VA_W-2:0] seg_site_q;
  vline_t seg_callee_q;
  vline_t seg_base_q;
  footprint_t seg_fp_q;

  logic [VA_W-1:0] blk_last;
  vline_t first_dist;
  vline_t last_dist;
  footprint_t blk_fp;

  assign blk_last = t_start_q + VA_W'(t_len_q) - VA_W'(1);
  assign first_dist = line_of(t_start_q) - seg_base_q;
  assign last_dist = line_of(blk_last) - seg_base_q;

  // A block spans at most two lines. Lines before the base or eight or more
  // past it are not recorded.
  always_comb begin
    blk_fp = '0;
    if (t_len_q != '0) begin
      if (first_dist < VLINE_W'(FP_LINES)) begin
        blk_fp[first_dist[FP_OFF_W-1:0]] = 1'b1;
      end
      if (last_dist < VLINE_W'(FP_LINES)) begin
        blk_fp[last_dist[FP_OFF_W-1:0]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FRAMES
  // ---------------------------------------------------------------------------
  // The stack keeps the newest STACK_DEPTH calls. A deeper call drops the
  // oldest frame, and a return past the bottom opens no frame.
  frame_t [STACK_DEPTH-1:0] stack_q;
  logic [SP_W-1:0] sp_q;
  frame_t top;
  frame_t pushed;
  logic seg_end;
  logic ret_ok;

  // Blocks start on a parcel and transfers sit on parcels, so bit 0 of both
  // is zero.
  assign pushed.site = t_start_q[VA_W-1:1] + (VA_W - 1)'(t_parcel_q);
  assign pushed.callee = line_of(t_target_q);
  assign pushed.ret_line = line_of(t_start_q + VA_W'(t_len_q));
  assign top = stack_q[0];
  assign seg_end = t_valid_q && (t_end_q != END_NONE);
  assign ret_ok = (sp_q != '0) && (line_of(t_target_q) == top.ret_line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_q <= '0;
      seg_valid_q <= 1'b0;
      seg_ret_q <= 1'b0;
    end else if (t_valid_q) begin
      case (t_end_q)
        END_CALL: begin
          if (32'(sp_q) < STACK_DEPTH) begin
            sp_q <= sp_q + SP_W'(1);
          end
          seg_valid_q <= 1'b1;
          seg_ret_q <= 1'b0;
        end
        END_RET: begin
          if (sp_q != '0) begin
            sp_q <= sp_q - SP_W'(1);
          end
          seg_valid_q <= ret_ok;
          seg_ret_q <= 1'b1;
        end
        END_OTHER: begin
          sp_q <= '0;
          seg_valid_q <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (t_valid_q) begin
      case (t_end_q)
        END_CALL: begin
          for (int i = STACK_DEPTH - 1; i > 0; i--) begin
            stack_q[i] <= stack_q[i-1];
          end
          stack_q[0] <= pushed;
          seg_site_q <= pushed.site;
          seg_callee_q <= pushed.callee;
          seg_base_q <= pushed.callee;
          seg_fp_q <= '0;
        end
        END_RET: begin
          for (int i = 0; i < STACK_DEPTH - 1; i++) begin
            stack_q[i] <= stack_q[i+1];
          end
          seg_site_q <= top.site;
          seg_callee_q <= top.callee;
          seg_base_q <= top.ret_line;
          seg_fp_q <= '0;
        end
        END_OTHER: seg_fp_q <= '0;
        default: seg_fp_q <= seg_fp_q | blk_fp;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT QUEUE
  // ---------------------------------------------------------------------------
  // The block that ends a frame still belongs to it.
  cgp_learn_t [QUEUE_DEPTH-1:0] q_q;
  logic [QCNT_W-1:0] q_cnt_q;
  logic push;
  logic [QCNT_W-1:0] q_cnt_pop;
  cgp_learn_t fresh;
  logic lost;

  assign fresh.ret_site = seg_ret_q;
  assign fresh.site = seg_site_q;
  assign fresh.callee = seg_callee_q;
  assign fresh.fp = seg_fp_q | blk_fp;

  assign push = seg_end && seg_valid_q;
  assign op_valid = q_cnt_q != '0;
  assign op = q_q[0];
  assign q_cnt_pop = q_cnt_q - QCNT_W'(op_pop);
  // Learning is a hint, so a frame that finds the queue full is not learned.
  assign lost = push && (32'(q_cnt_pop) == QUEUE_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_cnt_q <= '0;
    end else begin
      q_cnt_q <= q_cnt_pop + QCNT_W'(push && !lost);
    end
  end

  always_ff @(posedge clk) begin
    if (op_pop) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
        q_q[i] <= q_q[i+1];
      end
    end
    if (push && !lost) begin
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
`endif

endmodule
