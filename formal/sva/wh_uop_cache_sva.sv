// Concurrent checks that nothing cached before a FENCE.I or an I-cache line drop is delivered or installed, bound into the micro-op cache.
module wh_uop_cache_sva
  import wh_pkg::*;
  import wh_uop_cache_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    localparam int unsigned SET_W = $clog2(CFG.uc_sets),
    localparam int unsigned WAYS = CFG.uc_ways
) (
    input logic clk,
    input logic rst_n,
    input wh_flush_t flush,
    input logic fence_i,
    input wh_ic_inval_t [1:0] ic_inval,
    input logic [WAYS-1:0] tag_set_valid,
    input logic [WAYS-1:0] chk_valid,
    input logic u1_valid,
    input uc_u2_t u2,
    input logic u3_valid,
    input logic line_valid,
    input logic line_written,
    input logic [SET_W-1:0] line_written_set
);

  localparam int unsigned HIST = 4;  // cycles from a drop to the last install it must stop

  // FENCE.I comes with a backend flush.
  logic fence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_q <= 1'b0;
    end else begin
      fence_q <= fence_i && flush.valid && flush.all;
    end
  end

  // I-cache line drops of the last HIST cycles
  logic [HIST-1:0][1:0] drop_valid_q;
  logic [HIST-1:0][1:0][SET_W-1:0] drop_set_q;
  logic install_dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q <= '0;
    end else begin
      drop_valid_q[0] <= {ic_inval[1].valid, ic_inval[0].valid};
      for (int k = 1; k < HIST; k++) begin
        drop_valid_q[k] <= drop_valid_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    drop_set_q[0] <= {ic_inval[1].set[SET_W-1:0], ic_inval[0].set[SET_W-1:0]};
    for (int k = 1; k < HIST; k++) begin
      drop_set_q[k] <= drop_set_q[k-1];
    end
  end

  // A drop clears its own set and the one before.
  always_comb begin
    install_dropped = 1'b0;
    for (int k = 0; k < HIST; k++) begin
      for (int i = 0; i < 2; i++) begin
        if (drop_valid_q[k][i] && (line_written_set == drop_set_q[k][i] ||
                                   line_written_set == SET_W'(drop_set_q[k][i] - SET_W'(1)))) begin
          install_dropped = 1'b1;
        end
      end
    end
  end

  // The cycle after a FENCE.I no set holds a valid line and no lookup, line
  // or install from before it is left, so whatever is delivered later was
  // installed later, from micro-ops the queue took later.
  sva_fence_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_q |-> (tag_set_valid == '0 && chk_valid == '0 && !u1_valid && !u2.valid && !u3_valid &&
                 !line_valid && !line_written));

  // A line built or waiting while its I-cache line was dropped never installs.
  sva_drop_stops_install :
  assert property (@(posedge clk) disable iff (!rst_n) line_written |-> !install_dropped);

endmodule

// Concurrent checks on the valid bits, bound into the micro-op cache arrays.
module wh_uop_cache_array_sva #(
    parameter  int unsigned SETS  = 64,
    parameter  int unsigned WAYS  = 8,
    localparam int unsigned SET_W = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,
    input logic [SETS-1:0][WAYS-1:0] valid_q,
    input logic [SET_W-1:0] tag_set,
    input logic [WAYS-1:0] tag_set_valid,
    input logic [SET_W-1:0] chk_set,
    input logic [WAYS-1:0] chk_valid,
    input logic [SET_W-1:0] wr_set,
    input logic [WAYS-1:0] wr_view,
    input logic wr_dup,
    input logic [3:0] clr_set_valid,
    input logic [3:0][SET_W-1:0] clr_set
);

  // The array applies a clear a cycle after its request.
  logic [1:0][3:0] clr_valid_q;
  logic [1:0][3:0][SET_W-1:0] clr_set_q;
  logic pending_seen;
  logic cleared_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_valid_q <= '0;
    end else begin
      clr_valid_q <= {clr_valid_q[0], clr_set_valid};
    end
  end

  always_ff @(posedge clk) begin
    clr_set_q <= {clr_set_q[0], clr_set};
  end

  always_comb begin
    pending_seen = 1'b0;
    cleared_left = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (clr_valid_q[0][i] && ((tag_set == clr_set_q[0][i] && tag_set_valid != '0) ||
                                (chk_set == clr_set_q[0][i] && chk_valid != '0) ||
                                (wr_set == clr_set_q[0][i] && (wr_view != '0 || wr_dup)))) begin
        pending_seen = 1'b1;
      end
      if (clr_valid_q[1][i] && valid_q[clr_set_q[1][i]] != '0) begin
        cleared_left = 1'b1;
      end
    end
  end

  // A set cleared for an I-cache line drop is empty to the tag lookup, the
  // data check and the copy and victim choice in the next cycle, and holds no
  // line in the cycle after, even with an install into it meanwhile.
  sva_drop_pending_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_seen);
  sva_drop_clears_set :
  assert property (@(posedge clk) disable iff (!rst_n) !cleared_left);

endmodule

// Concurrent check that a FENCE.I empties the line build, bound into it.
module wh_uop_cache_build_sva #(
    parameter int unsigned IN_W  = 6,
    parameter int unsigned OUT_N = 6
) (
    input logic clk,
    input logic rst_n,
    input logic fence_i,
    input logic [IN_W-1:0] stage_valid_q,
    input logic [IN_W-1:0] prep_valid_q,
    input logic buf_open_q,
    input logic [OUT_N-1:0] out_used_q
);

  logic fence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_q <= 1'b0;
    end else begin
      fence_q <= fence_i;
    end
  end

  sva_fence_empties_build :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_q |-> (stage_valid_q == '0 && prep_valid_q == '0 && !buf_open_q && out_used_q == '0));

endmodule

// Concurrent check that no line is assembled or closed from micro-ops whose I-cache line was dropped after their block's lookup, bound into the line build.
module wh_uop_cache_build_incl_sva
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    localparam int unsigned IC_SET_W = $clog2(CFG.ic_sets),
    localparam int unsigned PTRS = 2 ** $bits(wh_ftq_ptr_t)
) (
    input logic clk,
    input logic rst_n,
    input wh_flush_t flush,
    input wh_ic_inval_t [1:0] ic_inval,
    input logic info_valid,
    input wh_ftq_ptr_t info_ptr,
    input logic buf_open,
    input wh_ftq_ptr_t buf_ptr,
    input logic [VA_W-1:0] buf_base,
    input logic [VA_W-1:0] buf_next,
    input logic [2:0] emit,
    input wh_ftq_ptr_t [2:0] emit_ptr,
    input logic [2:0][VA_W-1:0] emit_base,
    input logic [2:0][VA_W-1:0] emit_next
);

  // Cycle of each block's last lookup and of each I-cache set's last drop.
  // The I-cache reads a block after its lookup, so a drop at or after the
  // lookup may hit bytes the block read.
  longint unsigned cycle;
  longint unsigned lookup_cycle[PTRS];
  longint unsigned drop_cycle[2**IC_SET_W];
  bit lookup_seen[PTRS];
  bit drop_seen[2**IC_SET_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int p = 0; p < PTRS; p++) lookup_seen[p] <= 1'b0;
      for (int s = 0; s < 2 ** IC_SET_W; s++) drop_seen[s] <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (info_valid && !(flush.valid && flush.all)) begin
        lookup_seen[info_ptr] <= 1'b1;
        lookup_cycle[info_ptr] <= cycle;
      end
      for (int i = 0; i < 2; i++) begin
        if (ic_inval[i].valid) begin
          drop_seen[ic_inval[i].set[IC_SET_W-1:0]] <= 1'b1;
          drop_cycle[ic_inval[i].set[IC_SET_W-1:0]] <= cycle;
        end
      end
    end
  end

  function automatic bit dropped(input wh_ftq_ptr_t ptr, input logic [VA_W-1:0] base,
                                 input logic [VA_W-1:0] next);
    logic [VA_W-1:0] last;
    logic [IC_SET_W-1:0] first_set;
    logic [IC_SET_W-1:0] last_set;
    last = next - VA_W'(1);
    first_set = base[LINE_OFF_W+:IC_SET_W];
    last_set = last[LINE_OFF_W+:IC_SET_W];
    if (!lookup_seen[ptr]) return 1'b0;
    return (drop_seen[first_set] && drop_cycle[first_set] >= lookup_cycle[ptr]) ||
        (drop_seen[last_set] && drop_cycle[last_set] >= lookup_cycle[ptr]);
  endfunction

  // Taken from the tables before this cycle's update, so that a drop in the
  // cycle of the check, which the design applies at the same edge, is left out
  logic open_dropped;
  logic [2:0] emit_dropped;

  always_comb begin
    open_dropped = dropped(buf_ptr, buf_base, buf_next);
    for (int e = 0; e < 3; e++) begin
      emit_dropped[e] = dropped(emit_ptr[e], emit_base[e], emit_next[e]);
    end
  end

  // The lines in the install queue are covered by the drop window of
  // wh_uop_cache_sva and the clear of wh_uop_cache_array_sva.
  sva_open_line_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) buf_open |-> !open_dropped)
  else $error("open line of block %0h at %0h to %0h, a line dropped since the lookup in cycle %0d",
              buf_ptr, buf_base, buf_next, lookup_cycle[buf_ptr]);
  sva_closed_line_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) emit[0] |-> !emit_dropped[0]);
  sva_second_line_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) emit[1] |-> !emit_dropped[1]);
  sva_third_line_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) emit[2] |-> !emit_dropped[2]);

endmodule

bind wh_uop_cache wh_uop_cache_sva #(.CFG(CFG)) u_uop_cache_sva (.*);
bind wh_uop_cache_array wh_uop_cache_array_sva #(
    .SETS(SETS),
    .WAYS(WAYS)
) u_uop_cache_array_sva (
    .*
);
bind wh_uop_cache_build wh_uop_cache_build_sva #(
    .IN_W (IN_W),
    .OUT_N(OUT_N)
) u_uop_cache_build_sva (
    .*
);
bind wh_uop_cache_build wh_uop_cache_build_incl_sva #(.CFG(CFG)) u_uop_cache_build_incl_sva (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .ic_inval(ic_inval),
    .info_valid(info_valid),
    .info_ptr(info_ptr),
    .buf_open(buf_open_q),
    .buf_ptr(buf_data_q.ptr),
    .buf_base(buf_data_q.base),
    .buf_next(buf_data_q.next_pc),
    .emit(emit),
    .emit_ptr({emit_buf[2].ptr, emit_buf[1].ptr, emit_buf[0].ptr}),
    .emit_base({emit_buf[2].base, emit_buf[1].base, emit_buf[0].base}),
    .emit_next({emit_buf[2].next_pc, emit_buf[1].next_pc, emit_buf[0].next_pc})
);
