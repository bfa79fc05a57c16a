// Error log: a short queue of error records with merging of repeats and a dropped-event count.
module wh_regs_errlog
  import wh_pkg::*;
#(
    parameter  int unsigned SOURCES   = 4,
    parameter  int unsigned RECORDS   = 4,
    parameter  int unsigned COUNT_W   = 16,  // repeats merged into a record
    parameter  int unsigned DROPPED_W = 32,
    localparam int unsigned HELD_W    = $clog2(RECORDS + 1)
) (
    input logic clk,
    input logic rst_n,

    input wh_err_t ev   [SOURCES],
    input logic    pop,
    input logic    clear,           // overflow flag and dropped count

    output logic [HELD_W-1:0] held,
    output logic [HELD_W-1:0] held_next,
    output logic overflow,
    output logic [DROPPED_W-1:0] dropped,
    output wh_err_kind_e head_kind,
    output logic [PA_W-1:0] head_addr,
    output logic [COUNT_W-1:0] head_count
);

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned SLOT_W = (RECORDS > 1) ? $clog2(RECORDS) : 1;
  localparam int unsigned SRC_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int unsigned EV_CNT_W = $clog2(SOURCES + 1);

  // ---------------------------------------------------------------------------
  // INPUT STAGE
  // ---------------------------------------------------------------------------
  // Events are registered before the merge logic, because they arrive late in
  // the cycle from several units.
  logic [SOURCES-1:0] ev_valid_q;
  wh_err_kind_e ev_kind_q[SOURCES];
  logic [PA_W-1:0] ev_addr_q[SOURCES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= '0;
    end else begin
      for (int i = 0; i < SOURCES; i++) begin
        ev_valid_q[i] <= ev[i].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SOURCES; i++) begin
      ev_kind_q[i] <= ev[i].kind;
      ev_addr_q[i] <= ev[i].addr;
    end
  end

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  // Record 0 is the oldest. Records at and above held_q hold stale data.
  wh_err_kind_e rec_kind_q[RECORDS];
  logic [PA_W-1:0] rec_addr_q[RECORDS];
  logic [COUNT_W-1:0] rec_count_q[RECORDS];
  logic [HELD_W-1:0] held_q;
  logic overflow_q;
  logic [DROPPED_W-1:0] dropped_q;

  // ---------------------------------------------------------------------------
  // POP AND NEWEST RECORD
  // ---------------------------------------------------------------------------
  // The pop applies before this cycle's events, so an event equal to a record
  // popped in the same cycle starts a record of its own.
  logic popped;
  logic [HELD_W-1:0] kept;
  logic tail_ok;
  logic [SLOT_W-1:0] tail_slot;
  logic [SOURCES-1:0] eq_tail;
  logic [SOURCES-1:0][SOURCES-1:0] eq_ev;  // [later][earlier]

  assign popped = pop && (held_q != '0);
  assign kept = held_q - HELD_W'(popped);
  assign tail_ok = kept != '0;
  assign tail_slot = SLOT_W'(held_q - HELD_W'(1));

  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      eq_tail[i] = (ev_kind_q[i] == rec_kind_q[tail_slot]) && (ev_addr_q[i] == rec_addr_q[tail_slot]);
      for (int j = 0; j < SOURCES; j++) begin
        eq_ev[i][j] = (j < i) && (ev_kind_q[i] == ev_kind_q[j]) && (ev_addr_q[i] == ev_addr_q[j]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MERGE, PUSH OR DROP
  // ---------------------------------------------------------------------------
  // Events are taken in source order. Each merges into the newest record when
  // kind and address match, else takes the next free record, else is dropped.
  // Only the small selects run in sequence; the compares above are parallel.
  logic [SOURCES-1:0] merge;
  logic [SOURCES-1:0] push;
  logic [SOURCES-1:0] drop;
  logic [SLOT_W-1:0] push_slot[SOURCES];
  logic [EV_CNT_W-1:0] merges_into[SOURCES];
  logic [EV_CNT_W-1:0] tail_merges;
  logic [HELD_W-1:0] filled;

  always_comb begin
    logic newest_ok;
    logic newest_is_tail;
    logic [SRC_W-1:0] newest_src;
    logic same;

    newest_ok = tail_ok;
    newest_is_tail = 1'b1;
    newest_src = '0;
    filled = kept;
    tail_merges = '0;
    for (int i = 0; i < SOURCES; i++) begin
      merge[i] = 1'b0;
      push[i] = 1'b0;
      drop[i] = 1'b0;
      push_slot[i] = '0;
      merges_into[i] = '0;
    end

    for (int i = 0; i < SOURCES; i++) begin
      same = newest_is_tail ? eq_tail[i] : eq_ev[i][newest_src];
      if (ev_valid_q[i]) begin
        if (newest_ok && same) begin
          merge[i] = 1'b1;
          if (newest_is_tail) begin
            tail_merges = tail_merges + EV_CNT_W'(1);
          end else begin
            merges_into[newest_src] = merges_into[newest_src] + EV_CNT_W'(1);
          end
        end else if (32'(filled) < RECORDS) begin
          push[i] = 1'b1;
          push_slot[i] = SLOT_W'(filled);
          filled = filled + HELD_W'(1);
          newest_ok = 1'b1;
          newest_is_tail = 1'b0;
          newest_src = SRC_W'(i);
        end else begin
          drop[i] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RECORD UPDATE
  // ---------------------------------------------------------------------------
  wh_err_kind_e rec_kind_d[RECORDS];
  logic [PA_W-1:0] rec_addr_d[RECORDS];
  logic [COUNT_W-1:0] rec_count_d[RECORDS];

  function automatic logic [COUNT_W-1:0] add_sat(logic [COUNT_W-1:0] base,
                                                 logic [EV_CNT_W-1:0] inc);
    logic [COUNT_W:0] sum;
    sum = {1'b0, base} + (COUNT_W + 1)'(inc);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  always_comb begin
    for (int k = 0; k < RECORDS; k++) begin
      // shift on pop
      if (popped && k + 1 < RECORDS) begin
        rec_kind_d[k]  = rec_kind_q[(k+1)%RECORDS];
        rec_addr_d[k]  = rec_addr_q[(k+1)%RECORDS];
        rec_count_d[k] = rec_count_q[(k+1)%RECORDS];
      end else begin
        rec_kind_d[k]  = rec_kind_q[k];
        rec_addr_d[k]  = rec_addr_q[k];
        rec_count_d[k] = rec_count_q[k];
      end

      // repeats of the newest kept record
      if (32'(kept) == k + 1) begin
        rec_count_d[k] = add_sat(rec_count_d[k], tail_merges);
      end

      // new records
      for (int i = 0; i < SOURCES; i++) begin
        if (push[i] && 32'(push_slot[i]) == k) begin
          rec_kind_d[k]  = ev_kind_q[i];
          rec_addr_d[k]  = ev_addr_q[i];
          rec_count_d[k] = COUNT_W'(merges_into[i]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < RECORDS; k++) begin
      rec_kind_q[k]  <= rec_kind_d[k];
      rec_addr_q[k]  <= rec_addr_d[k];
      rec_count_q[k] <= rec_count_d[k];
    end
  end

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  logic [EV_CNT_W-1:0] drop_count;
  logic [ DROPPED_W:0] dropped_sum;

  always_comb begin
    drop_count = '0;
    for (int i = 0; i < SOURCES; i++) begin
      drop_count = drop_count + EV_CNT_W'(drop[i]);
    end
  end

  assign dropped_sum = {1'b0, clear ? '0 : dropped_q} + (DROPPED_W + 1)'(drop_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      overflow_q <= 1'b0;
      dropped_q <= '0;
    end else begin
      held_q <= filled;
      overflow_q <= (overflow_q && !clear) || (drop != '0);
      dropped_q <= dropped_sum[DROPPED_W] ? '1 : dropped_sum[DROPPED_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  // The head reads as zero while the log is empty.
  assign held = held_q;
  assign held_next = filled;
  assign overflow = overflow_q;
  assign dropped = dropped_q;
  assign head_kind = (held_q != '0) ? rec_kind_q[0] : wh_err_kind_e'('0);
  assign head_addr = (held_q != '0) ? rec_addr_q[0] : '0;
  assign head_count = (held_q != '0) ? rec_count_q[0] : '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  logic [EV_CNT_W-1:0] valid_count;
  logic [EV_CNT_W-1:0] push_count;
  logic [EV_CNT_W-1:0] merge_count;

  always_comb begin
    valid_count = '0;
    push_count  = '0;
    merge_count = '0;
    for (int i = 0; i < SOURCES; i++) begin
      valid_count = valid_count + EV_CNT_W'(ev_valid_q[i]);
      push_count  = push_count + EV_CNT_W'(push[i]);
      merge_count = merge_count + EV_CNT_W'(merge[i]);
    end
  end

  a_held_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_q) <= RECORDS);
  a_next_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(filled) <= RECORDS);
  a_every_event_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_count == push_count + merge_count + drop_count);
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((merge & push) | (merge & drop) | (push & drop)) == '0);
  a_held_follows_pushes :
  assert property (@(posedge clk) disable iff (!rst_n) filled == kept + HELD_W'(push_count));
  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (drop != '0) |-> 32'(filled) == RECORDS);
  a_overflow_on_drop :
  assert property (@(posedge clk) disable iff (!rst_n) (drop != '0) |=> overflow_q);
  a_dropped_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> dropped_q >= $past(dropped_q));
  a_merge_needs_record :
  assert property (@(posedge clk) disable iff (!rst_n) (merge != '0) |-> (tail_ok || push != '0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
