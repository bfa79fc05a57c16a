// F4 parcel buffer, instruction compaction and early-redirect compare.
module wh_aligner_compact
  import wh_pkg::*;
  import wh_aligner_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    // The source and restart offset of a flush are handled in F3.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_flush_t flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [XLEN-1:0] hi_tval,
    input logic xlate_on,

    // From F3
    input logic wr_valid,  // packet taken in F3 and not flushed
    input logic wr_live,  // it holds an instruction or a waiting parcel
    input wh_al_entry_t wr_entry,
    input wh_al_tail_t wr_tail,  // completion of the youngest entry's parcel
    output logic space,
    output logic tail_pending,
    output logic [PARCEL_W-1:0] tail_first,
    output logic tail_blocked,
    output logic squash_wr,  // a redirect is raised at this edge
    output logic holds_parcel,

    // To decode
    output logic [CFG.decode_w-1:0] inst_valid,
    output wh_inst_t inst[CFG.decode_w],
    input logic inst_ready,

    output logic pd_redirect_valid,
    output wh_pd_redirect_t pd_redirect
);

  localparam int unsigned NP = CFG.fetch_bytes / 2 + 1;
  localparam int unsigned W = CFG.decode_w;
  localparam int unsigned NC = 2 * NP;  // positions of the two oldest entries
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SUM_W = 3;  // lane counts saturate at 7
  localparam logic [SUM_W-1:0] SUM_MAX = '1;

  // ---------------------------------------------------------------------------
  // PARCEL BUFFER
  // ---------------------------------------------------------------------------
  wh_al_entry_t buffer[DEPTH];
  logic [IDX_W-1:0] head;
  logic [CNT_W-1:0] count;

  logic [IDX_W-1:0] second_idx;
  logic [IDX_W-1:0] youngest_idx;
  logic [IDX_W-1:0] append_idx;
  wh_al_entry_t older;
  wh_al_entry_t newer;
  logic older_valid;
  logic newer_valid;

  assign second_idx = head + 1'b1;
  assign youngest_idx = head + IDX_W'(count) - 1'b1;
  assign append_idx = head + IDX_W'(count);
  assign older = buffer[head];
  assign newer = buffer[second_idx];
  assign older_valid = count != '0;
  assign newer_valid = count > CNT_W'(1);

  assign space = count < CNT_W'(DEPTH);

  // The youngest entry may wait for the first parcel of the next block. It
  // is blocked while a redirect of its own will change what comes next.
  always_comb begin
    tail_pending = (count != '0) && buffer[youngest_idx].tail_pending
                 && !buffer[youngest_idx].rd_valid;
    tail_blocked = (count != '0) && buffer[youngest_idx].tail_pending
                 && buffer[youngest_idx].rd_valid;
    tail_first = buffer[youngest_idx].parcels[buffer[youngest_idx].last_pos];
  end

  always_comb begin
    holds_parcel = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      logic [IDX_W-1:0] age;
      age = IDX_W'(i) - head;
      if ((CNT_W'(age) < count) && buffer[i].tail_pending) holds_parcel = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CANDIDATES
  // ---------------------------------------------------------------------------
  // Position q < NP is parcel q of the oldest entry, the rest belong to the
  // next one. A waiting parcel or a skipped parcel with a redirect on it is a
  // stop: it takes a lane number but is not emitted, and its entry stays
  // after the redirect. A skipped parcel is always parcel 0, and its entry
  // then retires empty.
  logic [NC-1:0] cand;
  logic [NC-1:0] stop;
  logic older_barrier;

  always_comb begin
    older_barrier = older_valid && older.tail_pending;
    cand = '0;
    stop = '0;
    for (int p = 0; p < NP; p++) begin
      cand[p] = older_valid && older.starts[p];
      cand[NP+p] = newer_valid && !older_barrier && newer.starts[p];
      stop[p] = older_valid && older.tail_pending && older.rd_valid && older.rd_split
              && (older.last_pos == POS_W'(p));
      stop[NP+p] = newer_valid && !older_barrier && newer.tail_pending && newer.rd_valid
                 && newer.rd_split && (newer.last_pos == POS_W'(p));
    end
    stop[0] = stop[0] || (older_valid && older.rd_skip);
    stop[NP] = stop[NP] || (newer_valid && !older_barrier && newer.rd_skip);
  end

  // Saturating prefix count over the positions, log depth
  logic [NC-1:0] taken_pos;
  logic [SUM_W-1:0] ahead[NC];

  always_comb begin
    logic [SUM_W-1:0] level[NC];
    logic [SUM_W-1:0] next_level[NC];
    logic [SUM_W:0] sum;
    taken_pos = cand | stop;
    for (int q = 0; q < NC; q++) level[q] = SUM_W'(taken_pos[q]);
    for (int step = 1; step < NC; step = step * 2) begin
      for (int q = 0; q < NC; q++) begin
        if (q >= step) begin
          sum = {1'b0, level[q]} + {1'b0, level[(q>=step)?q-step : 0]};
          next_level[q] = sum[SUM_W] ? SUM_MAX : sum[SUM_W-1:0];
        end else begin
          next_level[q] = level[q];
        end
      end
      level = next_level;
    end
    ahead[0] = '0;
    for (int q = 1; q < NC; q++) ahead[q] = level[q-1];
  end

  // ---------------------------------------------------------------------------
  // LANES
  // ---------------------------------------------------------------------------
  logic [W-1:0] lane_any;
  logic [W-1:0][NC-1:0] lane_sel;
  logic [W-1:0][POS_W-1:0] lane_pos;
  logic [W-1:0] lane_newer;
  logic [W-1:0] lane_stop;

  always_comb begin
    for (int j = 0; j < W; j++) begin
      lane_any[j]   = 1'b0;
      lane_sel[j]   = '0;
      lane_pos[j]   = '0;
      lane_newer[j] = 1'b0;
      lane_stop[j]  = 1'b0;
      for (int q = 0; q < NC; q++) begin
        if (taken_pos[q] && (ahead[q] == SUM_W'(j))) begin
          lane_any[j] = 1'b1;
          lane_sel[j][q] = 1'b1;
          lane_pos[j] = lane_pos[j] | POS_W'((q >= NP) ? q - NP : q);
          lane_newer[j] = lane_newer[j] | (q >= NP);
          lane_stop[j] = lane_stop[j] | stop[q];
        end
      end
    end
  end

  // Target compare of each entry's slot
  logic older_mismatch;
  logic newer_mismatch;

  assign older_mismatch = older.rd_target != older.target;
  assign newer_mismatch = newer.rd_target != newer.target;

  wh_inst_t lane_inst[W];
  logic [W-1:0] lane_fire;

  always_comb begin
    for (int j = 0; j < W; j++) begin
      // Lane view of an entry, of which each lane reads part
      /* verilator lint_off UNUSEDSIGNAL */
      wh_al_entry_t e;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [POS_W-1:0] pos;
      logic [LINE_OFF_W:0] low_sum;
      logic [LINE_OFF_W:0] npc_sum;
      logic [VA_W-1:0] pc;
      logic [VA_W-1:0] pc_next;
      logic [3:0] len;
      logic is_tail;
      logic is_exc;
      logic second;
      logic [PARCEL_W-1:0] first_parcel;
      logic [PARCEL_W-1:0] second_parcel;
      logic mismatch;
      logic hi_fault;
      hi_fault = 1'b0;

      e = lane_newer[j] ? newer : older;
      mismatch = lane_newer[j] ? newer_mismatch : older_mismatch;
      pos = lane_pos[j];
      first_parcel = e.parcels[pos];
      second_parcel = e.parcels[POS_W'(pos+1'b1)];
      is_tail = e.tail_done && (pos == e.last_pos);
      is_exc = (e.exc_valid && (pos == e.exc_pos)) || (is_tail && e.tail_exc);
      second = is_tail || e.exc_second;

      if (is_exc) begin
        len = second ? 4'd4 : 4'd2;
      end else begin
        len = (first_parcel[1:0] == 2'b11) ? 4'd4 : 4'd2;
      end

      // Address from the registered upper half and its increment
      low_sum = {1'b0, e.start[LINE_OFF_W-1:0]} + {1'b0, pos, 1'b0};
      npc_sum = low_sum + (LINE_OFF_W + 1)'(len);
      pc = {
        low_sum[LINE_OFF_W] ? e.start_hi_inc : e.start[VA_W-1:LINE_OFF_W], low_sum[LINE_OFF_W-1:0]
      };
      pc_next = {
        npc_sum[LINE_OFF_W] ? e.start_hi_inc : e.start[VA_W-1:LINE_OFF_W], npc_sum[LINE_OFF_W-1:0]
      };

      lane_fire[j] = e.rd_valid && (pos == e.rd_pos) && !is_exc
                   && (e.rd_split || !e.rd_check || mismatch);

      lane_inst[j] = '0;
      lane_inst[j].pc = pc;
      lane_inst[j].ptr = e.ptr;
      lane_inst[j].off = {pos, 1'b0};
      lane_inst[j].spill = is_tail;
      lane_inst[j].page_cross = is_tail && e.tail_page_cross;
      lane_inst[j].last_in_block = (pos == e.last_pos) || lane_fire[j];
      if (is_exc) begin
        lane_inst[j].rvc = !second;
        lane_inst[j].exc_valid = 1'b1;
        lane_inst[j].exc_cause = is_tail ? e.tail_cause : e.exc_cause;
        hi_fault = is_tail ? e.tail_hi_fault : e.hi_fault;
        lane_inst[j].tval = hi_fault ? hi_tval : fetch_tval(xlate_on, second ? pc + VA_W'(2) : pc);
      end else if (is_tail) begin
        lane_inst[j].bits = {e.tail_parcel, first_parcel};
      end else if (len == 4'd4) begin
        lane_inst[j].bits = {second_parcel, first_parcel};
      end else begin
        lane_inst[j].bits = {16'h0, first_parcel};
        lane_inst[j].rvc  = 1'b1;
      end
      if (lane_fire[j]) begin
        lane_inst[j].pred_taken = e.rd_taken;
        lane_inst[j].pred_npc   = e.rd_taken ? e.rd_target : pc_next;
      end else if (e.slot_taken && (pos == e.slot_pos) && !is_exc) begin
        lane_inst[j].pred_taken = 1'b1;
        lane_inst[j].pred_npc   = e.target;
      end else begin
        lane_inst[j].pred_npc = pc_next;
      end
    end
  end

  // Oldest redirect in the group cuts it
  logic fire;
  logic [W-1:0] lane_keep;  // lanes up to and including the redirect
  logic [W-1:0] lane_emit;
  logic fire_newer;
  logic fire_split;
  wh_pd_redirect_t fire_info;

  always_comb begin
    logic seen;
    seen = 1'b0;
    fire = 1'b0;
    fire_newer = 1'b0;
    fire_split = 1'b0;
    fire_info = '0;
    for (int j = 0; j < W; j++) begin
      lane_keep[j] = lane_any[j] && !seen;
      lane_emit[j] = lane_keep[j] && !lane_stop[j];
      if (lane_any[j] && lane_fire[j] && !seen) begin
        seen = 1'b1;
        fire = 1'b1;
        fire_newer = lane_newer[j];
        fire_split = lane_stop[j];
        fire_info.ptr = lane_inst[j].ptr;
        fire_info.off = lane_inst[j].off;
        fire_info.len = lane_newer[j] ? newer.rd_len : older.rd_len;
        fire_info.inst_pc = lane_inst[j].pc;
        fire_info.target = lane_newer[j] ? newer.rd_target : older.rd_target;
        fire_info.taken = lane_newer[j] ? newer.rd_taken : older.rd_taken;
        fire_info.cfi = lane_newer[j] ? newer.rd_cfi : older.rd_cfi;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FLUSH MATCH
  // ---------------------------------------------------------------------------
  function automatic logic flushed(wh_ftq_ptr_t ptr);
    return flush.valid && (flush.all || !ftq_older(ptr, flush.ptr));
  endfunction

  // Survivors are counted on the registered buffer, in parallel with
  // compaction. Entries are in age order, so the flushed ones are the
  // youngest and the survivors the oldest flush_keep entries.
  logic older_flushed;
  logic newer_flushed;
  logic [DEPTH-1:0] slot_live;
  logic [CNT_W-1:0] flush_keep;

  assign older_flushed = flushed(older.ptr);
  assign newer_flushed = flushed(newer.ptr);

  always_comb begin
    flush_keep = '0;
    for (int i = 0; i < DEPTH; i++) begin
      logic [IDX_W-1:0] age;
      age = IDX_W'(i) - head;
      slot_live[i] = (CNT_W'(age) < count) && !flushed(buffer[i].ptr);
      flush_keep = flush_keep + CNT_W'(slot_live[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // ADVANCE
  // ---------------------------------------------------------------------------
  logic advance;
  logic compact_go;
  logic fire_go;

  assign advance = !inst_valid[0] || inst_ready;
  assign compact_go = advance && !pd_redirect_valid;
  assign fire_go = compact_go && fire;
  assign squash_wr = fire_go;

  // ---------------------------------------------------------------------------
  // BUFFER UPDATE
  // ---------------------------------------------------------------------------
  // Entries left after the flush, for each number of entries compaction
  // retires from the front
  logic [CNT_W-1:0] keep_drop0;
  logic [CNT_W-1:0] keep_drop1;
  logic [CNT_W-1:0] keep_drop2;
  logic [CNT_W-1:0] keep_split;

  always_comb begin
    keep_drop0 = flush_keep;
    keep_drop1 = (flush_keep > CNT_W'(1)) ? flush_keep - CNT_W'(1) : '0;
    keep_drop2 = (flush_keep > CNT_W'(2)) ? flush_keep - CNT_W'(2) : '0;
    keep_split = CNT_W'(fire_newer ? (flush_keep > CNT_W'(1)) : (flush_keep != '0));
  end

  wh_al_entry_t buffer_next[DEPTH];
  logic [IDX_W-1:0] head_next;
  logic [CNT_W-1:0] count_next;

  always_comb begin
    logic [MAX_PARCELS-1:0] used_older;
    logic [MAX_PARCELS-1:0] used_newer;
    logic [MAX_PARCELS-1:0] left_older;
    logic [MAX_PARCELS-1:0] left_newer;
    logic retire_older;
    logic retire_newer;
    logic [CNT_W-1:0] kept;

    for (int i = 0; i < DEPTH; i++) buffer_next[i] = buffer[i];
    head_next = head;
    kept = keep_drop0;

    used_older = '0;
    used_newer = '0;
    for (int p = 0; p < NP; p++) begin
      for (int j = 0; j < W; j++) begin
        used_older[p] = used_older[p] | (lane_emit[j] && lane_sel[j][p]);
        used_newer[p] = used_newer[p] | (lane_emit[j] && lane_sel[j][NP+p]);
      end
    end
    left_older   = older.starts & ~used_older;
    left_newer   = newer.starts & ~used_newer;
    retire_older = (left_older == '0) && !older.tail_pending;
    retire_newer = retire_older && (left_newer == '0) && !newer.tail_pending;

    // Compaction
    if (compact_go && older_valid) begin
      if (fire && !fire_split) begin
        kept = '0;
      end else if (fire && fire_split) begin
        // The waiting parcel stays for the sequential block the redirect
        // fetches, and is checked again as part of a fall-through block.
        head_next = fire_newer ? second_idx : head;
        kept = keep_split;
        buffer_next[head_next].rd_valid = 1'b0;
        buffer_next[head_next].rd_skip = 1'b0;
        buffer_next[head_next].slot_taken = 1'b0;
        buffer_next[head_next].starts = fire_newer ? left_newer : left_older;
      end else begin
        buffer_next[head].starts = left_older;
        if (newer_valid) buffer_next[second_idx].starts = left_newer;
        if (retire_older && newer_valid && retire_newer) begin
          head_next = head + IDX_W'(2);
          kept = keep_drop2;
        end else if (retire_older) begin
          head_next = head + 1'b1;
          kept = keep_drop1;
        end
      end
    end

    // F3 write: complete the waiting parcel, then append. A packet that
    // reaches this point is not flushed, so no older entry is either.
    count_next = kept;
    if (wr_valid && !fire_go) begin
      if (tail_pending) begin
        buffer_next[youngest_idx].tail_pending = 1'b0;
        buffer_next[youngest_idx].tail_done = 1'b1;
        buffer_next[youngest_idx].starts[buffer[youngest_idx].last_pos] = 1'b1;
        buffer_next[youngest_idx].tail_parcel = wr_tail.parcel;
        buffer_next[youngest_idx].tail_exc = wr_tail.exc;
        buffer_next[youngest_idx].tail_cause = wr_tail.cause;
        buffer_next[youngest_idx].tail_hi_fault = wr_tail.hi_fault;
        buffer_next[youngest_idx].tail_page_cross = wr_tail.page_cross;
        buffer_next[youngest_idx].rd_valid = wr_tail.rd_valid;
        buffer_next[youngest_idx].rd_split = 1'b0;
        buffer_next[youngest_idx].rd_check = 1'b0;
        buffer_next[youngest_idx].rd_pos = buffer[youngest_idx].last_pos;
        buffer_next[youngest_idx].rd_target = wr_tail.rd_target;
        buffer_next[youngest_idx].rd_taken = wr_tail.rd_taken;
        buffer_next[youngest_idx].rd_cfi = wr_tail.rd_cfi;
        buffer_next[youngest_idx].rd_len = 4'd4;
      end
      if (wr_live) begin
        buffer_next[append_idx] = wr_entry;
        count_next = kept + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= '0;
      count <= '0;
    end else begin
      head  <= head_next;
      count <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) buffer[i] <= buffer_next[i];
  end

  // ---------------------------------------------------------------------------
  // OUTPUT REGISTERS
  // ---------------------------------------------------------------------------
  logic [W-1:0] inst_valid_next;
  logic pd_redirect_valid_next;

  always_comb begin
    if (compact_go) begin
      inst_valid_next = lane_emit;
    end else if (advance) begin
      inst_valid_next = '0;
    end else begin
      inst_valid_next = inst_valid;
    end
    for (int j = 0; j < W; j++) begin
      if (compact_go ? (lane_newer[j] ? newer_flushed : older_flushed) : flushed(inst[j].ptr)) begin
        inst_valid_next[j] = 1'b0;
      end
    end
    pd_redirect_valid_next = fire_go && !flushed(fire_info.ptr);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inst_valid <= '0;
      pd_redirect_valid <= 1'b0;
    end else begin
      inst_valid <= inst_valid_next;
      pd_redirect_valid <= pd_redirect_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (compact_go) begin
      for (int j = 0; j < W; j++) inst[j] <= lane_inst[j];
    end
    if (fire_go) pd_redirect <= fire_info;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  logic [W-1:0] valid_mask[W+1];
  logic group_contiguous;
  logic group_in_order;

  always_comb begin
    group_contiguous = 1'b0;
    for (int n = 0; n <= W; n++) begin
      valid_mask[n] = W'((1 << n) - 1);
      if (inst_valid == valid_mask[n]) group_contiguous = 1'b1;
    end
    group_in_order = 1'b1;
    for (int j = 1; j < W; j++) begin
      if (inst_valid[j] && (inst[j].ptr == inst[j-1].ptr) && (inst[j].off <= inst[j-1].off)) begin
        group_in_order = 1'b0;
      end
      if (inst_valid[j] && (inst[j].ptr != inst[j-1].ptr) && !ftq_older(
              inst[j-1].ptr, inst[j].ptr
          )) begin
        group_in_order = 1'b0;
      end
    end
  end

  // Last instruction handed over, to catch a repeat or a step back
  logic last_valid;
  wh_ftq_ptr_t last_ptr;
  logic [BLOCK_OFF_W-1:0] last_off;
  logic [$clog2(W)-1:0] last_lane;

  always_comb begin
    last_lane = '0;
    for (int j = 0; j < W; j++) begin
      if (inst_valid[j]) last_lane = ($clog2(W))'(j);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_ptr   <= '0;
      last_off   <= '0;
    end else if (flush.valid) begin
      last_valid <= 1'b0;
    end else if (inst_valid[0] && inst_ready) begin
      last_valid <= 1'b1;
      last_ptr   <= inst[last_lane].ptr;
      last_off   <= inst[last_lane].off;
    end
  end

  a_group_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) group_contiguous);

  a_group_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) group_in_order);

  a_no_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
    last_valid && inst_valid[0] && inst_ready
      |-> ftq_older(
      last_ptr, inst[0].ptr
  ) || ((last_ptr == inst[0].ptr) && (last_off < inst[0].off)));

  logic [W-1:0][$bits(wh_inst_t)-1:0] inst_flat;

  always_comb begin
    for (int j = 0; j < W; j++) inst_flat[j] = inst[j];
  end

  a_group_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    inst_valid[0] && !inst_ready && !flush.valid |=> $stable(
      inst_valid
  ) && $stable(
      inst_flat
  ));

  a_redirect_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pd_redirect_valid |=> !pd_redirect_valid);

  a_redirect_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) pd_redirect_valid |-> flush.valid);

  // The survivor count assumes the flushed entries are the youngest.
  logic flush_suffix;

  always_comb begin
    flush_suffix = 1'b1;
    for (int i = 1; i < DEPTH; i++) begin
      if ((CNT_W'(i) < count) && !flushed(
              buffer[IDX_W'(head+IDX_W'(i))].ptr
          ) && flushed(
              buffer[IDX_W'(head+IDX_W'(i-1))].ptr
          )) begin
        flush_suffix = 1'b0;
      end
    end
  end

  a_flush_suffix :
  assert property (@(posedge clk) disable iff (!rst_n) flush_suffix);

  a_write_not_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && wr_live && !fire_go |-> flush_keep == count);

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH));

  a_write_has_space :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && wr_live |-> space);

  a_write_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !tail_blocked);

  a_tail_sequential :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && tail_pending |-> wr_entry.ptr == ptr_inc(
      buffer[youngest_idx].ptr, CFG.ftq_entries
  ));

  a_tail_youngest :
  assert property (@(posedge clk) disable iff (!rst_n)
    older_valid && older.tail_pending |-> count == CNT_W'(1));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
