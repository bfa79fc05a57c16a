// I-cache F2 stage: tag compare, miss handling, hold for replay and the packet to the aligner.
module wh_icache_f2
  import wh_pkg::*;
  import wh_icache_pkg::*;
#(
    parameter  int unsigned WAYS   = 8,
    parameter  int unsigned SETS   = 128,
    parameter  int unsigned MSHRS  = 16,
    localparam int unsigned SET_W  = $clog2(SETS),
    localparam int unsigned WAY_W  = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned ID_W   = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned TAG_W  = PA_W - PAGE_OFF_W,
    localparam int unsigned LINE_W = PA_W - LINE_OFF_W,
    localparam int unsigned HALF_W = 256
) (
    input logic clk,
    input logic rst_n,
    // Only the extent of a flush matters here, not its source or offset.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_flush_t flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic fence_i,
    input logic parity_en,

    // Read port of this cycle
    input logic rp_issue,
    input logic rp_replay,
    input logic [SET_W-1:0] rp_set_a,
    input logic [SET_W-1:0] rp_set_b,
    input logic [WAYS-1:0] re_a,
    input logic [WAYS-1:0] re_b,

    // RAM words of the last read
    input logic [WAYS-1:0][TAG_W-1:0] tag_a,
    input logic [WAYS-1:0] tperr_a_raw,
    input logic [WAYS-1:0][TAG_W-1:0] tag_b,
    input logic [WAYS-1:0] tperr_b_raw,
    input logic [WAYS-1:0][HALF_W-1:0] data_lo,
    input logic [WAYS-1:0] perr_lo,
    input logic [WAYS-1:0][HALF_W-1:0] data_hi,
    input logic [WAYS-1:0] perr_hi,

    // Block entering F2
    input logic n_load,
    input logic n_enter,
    input wh_ftq_ptr_t n_ptr,
    input wh_block_t n_block,
    input geom_t n_geom,
    input xl_state_e n_xl,
    input logic [TAG_W-1:0] n_pa_tag,
    input wh_exc_e n_xl_cause,

    // Override of the F2 block
    input logic ovr_f2,
    input wh_block_t ovr_block,
    input geom_t ovr_geom,

    // Translation retry
    input logic f2_dm_retry,
    input logic dm_f2_q,
    input wh_xlate_t itlb_dm_rsp,

    // MSHR match, allocation and fill end
    output logic [NLINE-1:0][LINE_W-1:0] m_line,
    input logic [NLINE-1:0] m_hit,
    input logic [NLINE-1:0][ID_W-1:0] m_id,
    input logic [NLINE-1:0] m_stale,
    input logic free_any,
    input logic [ID_W-1:0] free_id,
    output logic [SET_W-1:0] vic_set,
    input logic vic_found,
    output logic f2_alloc,
    output logic [LINE_W-1:0] alloc_line,
    output logic [NLINE-1:0] mg_valid,
    output logic [NLINE-1:0][ID_W-1:0] mg_id,
    output logic hold_fill,
    output logic [NLINE-1:0] rel_valid,
    output logic [NLINE-1:0][ID_W-1:0] rel_id,
    input logic fill_ins,
    input logic [SET_W-1:0] fill_set,
    input logic done_valid,
    input logic [ID_W-1:0] done_id,
    input logic done_err,
    input logic done_stale,

    // Stage state seen by the read port and the run-ahead path
    output logic f2_valid_q,
    output wh_ftq_ptr_t f2_ptr_q,
    output wh_block_t f2_block_q,
    output xl_state_e f2_xl_q,
    output logic f2_look_q,
    output logic f2_ready_q,
    output logic f2_replay_q,
    output logic [NLINE-1:0] f2_fault_q,
    output logic f2_starved_q,
    output logic f2_open,
    output logic f2_free,

    // Parity invalidation, use and replacement touch
    output logic [NLINE-1:0][SET_W-1:0] f2_set,
    output logic [NLINE-1:0][WAYS-1:0] inv_mask,
    output logic [NLINE-1:0][WAYS-1:0] use_mask,
    output logic [NLINE-1:0][WAY_W-1:0] hit_way,

    // Error events
    output logic [NLINE-1:0][LINE_W-1:0] f2_line,
    output logic [NLINE-1:0] tag_err,
    output logic [NLINE-1:0] dpar,
    output logic merge_done,  // a demand miss matches the fill ending now

    // Packets to the aligner
    output logic fpkt_valid,
    input logic fpkt_ready,
    output wh_fetch_pkt_t fpkt,
    output logic demand_wait,
    output logic [1:0] ev_demand_miss
);

  logic flush_hit_all;
  assign flush_hit_all = flush.valid && flush.all;

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  geom_t f2_geom_q;
  wh_exc_e f2_xl_cause_q;
  logic [TAG_W-1:0] f2_pa_tag_q;
  logic [WAYS-1:0] f2_vsnap_a_q;
  logic [WAYS-1:0] f2_vsnap_b_q;
  logic [NLINE-1:0] f2_sstale_q;
  logic [NLINE-1:0] f2_wait_q;
  logic [NLINE-1:0][ID_W-1:0] f2_wait_id_q;
  logic [NLINE-1:0] f2_retry_q;
  logic [NLINE-1:0] f2_counted_q;  // demand miss already counted for the line
  logic [NLINE-1:0] f2_hold_q;  // the MSHR that filled the line keeps its way
  logic [NLINE-1:0][ID_W-1:0] f2_hold_id_q;
  logic [NLINE-1:0] hold_id_load;
  logic [MAX_PARCELS-1:0][15:0] f2_parcels_q;
  look_t f2_stat_q;
  logic f2_fire;
  logic f2_kill;

  logic bad_lo;
  logic bad_hi;

  // ---------------------------------------------------------------------------
  // F2: COMPARE, SELECT, CHECK
  // ---------------------------------------------------------------------------
  logic [NLINE-1:0] f2_need;
  logic xl_fault;
  logic xl_ok;
  logic [NLINE-1:0][WAYS-1:0] match;  // tag equal, valid and parity good
  logic [NLINE-1:0] multi;  // two or more ways match
  logic [NLINE-1:0][WAYS-1:0] hit;
  logic [NLINE-1:0][WAYS-1:0] tperr;
  logic [NLINE-1:0] derr;
  logic [MAX_PARCELS-1:0][15:0] parcels;
  look_t look_now;
  look_t look_cur;

  // Line B is the next line of the same page, so it shares line A's tag.
  assign f2_set[LA] = f2_block_q.start[LINE_OFF_W+:SET_W];
  assign f2_set[LB] = f2_set[LA] + SET_W'(1);
  assign f2_line[LA] = {f2_pa_tag_q, f2_block_q.start[PAGE_OFF_W-1:LINE_OFF_W]};
  assign f2_line[LB] = {f2_pa_tag_q, f2_block_q.start[PAGE_OFF_W-1:LINE_OFF_W] + 6'd1};
  assign f2_need[LA] = 1'b1;
  assign f2_need[LB] = f2_geom_q.use_b;
  assign xl_fault = f2_xl_q == XL_FAULT;
  assign xl_ok = f2_xl_q == XL_OK;

  wh_icache_hit #(
      .WAYS(WAYS)
  ) u_hit (
      .parity_en(parity_en),
      .tag_a(tag_a),
      .tperr_a_raw(tperr_a_raw),
      .tag_b(tag_b),
      .tperr_b_raw(tperr_b_raw),
      .vsnap_a(f2_vsnap_a_q),
      .vsnap_b(f2_vsnap_b_q),
      .pa_tag(f2_pa_tag_q),
      .lo(data_lo),
      .lo_perr(perr_lo),
      .hi(data_hi),
      .hi_perr(perr_hi),
      .start_parcel(f2_block_q.start[LINE_OFF_W-1:1]),
      .hit_a(match[LA]),
      .hit_b(match[LB]),
      .tperr_a(tperr[LA]),
      .tperr_b(tperr[LB]),
      .bad_lo(bad_lo),
      .bad_hi(bad_hi),
      .parcels(parcels)
  );

  // A line found in two ways can only come from an upset that kept parity,
  // so neither copy is trusted. The lookup is a miss on that line, both ways
  // are invalidated and the error is logged as a tag parity error.
  always_comb begin
    for (int l = 0; l < NLINE; l++) begin
      multi[l] = (match[l] & (match[l] - WAYS'(1))) != '0;
      hit[l]   = multi[l] ? '0 : match[l];
    end
  end

  // Only the halves the block uses count for a data parity error.
  assign derr[LA] = (f2_geom_q.use_a_lo && bad_lo) || (f2_geom_q.use_a_hi && bad_hi);
  assign derr[LB] = f2_geom_q.use_b && bad_lo;

  assign look_now.a_hit = |hit[LA];
  assign look_now.b_hit = |hit[LB];
  assign look_now.bad_lo = bad_lo;
  assign look_now.bad_hi = bad_hi;
  assign look_cur = f2_look_q ? look_now : f2_stat_q;

  // ---------------------------------------------------------------------------
  // F2: MISS HANDLING
  // ---------------------------------------------------------------------------
  // The RAM words of a lookup are those before any write of the same cycle,
  // so a line installed in the read cycle shows as a miss. Such a miss is
  // replayed instead of allocating a second copy of the line. An MSHR that
  // finishes in the cycle it is matched wakes the block at once.
  logic eval;
  logic [NLINE-1:0] act;
  logic [NLINE-1:0] lhit;
  logic [NLINE-1:0] lok;
  logic [NLINE-1:0] miss;
  logic [NLINE-1:0] done_match;
  logic [NLINE-1:0] want_alloc;
  logic [NLINE-1:0] dm_event;
  logic eval_ok;
  logic alloc_line_b;
  logic [NLINE-1:0] nx_wait;
  logic [NLINE-1:0][ID_W-1:0] nx_wait_id;
  logic [NLINE-1:0] nx_retry;
  logic [NLINE-1:0] nx_fault;
  logic [NLINE-1:0] nx_wake;
  logic nx_replay;

  assign eval = f2_valid_q && f2_look_q && xl_ok;
  assign m_line[LA] = f2_line[LA];
  assign m_line[LB] = f2_line[LB];

  always_comb begin
    for (int l = 0; l < NLINE; l++) begin
      act[l] = f2_need[l] && !f2_fault_q[l];
      lhit[l] = |hit[l];
      lok[l] = !act[l] || (lhit[l] && !derr[l]);
      miss[l] = eval && act[l] && !lhit[l];
      dpar[l] = eval && act[l] && lhit[l] && derr[l];
      done_match[l] = done_valid && (done_id == m_id[l]);
      want_alloc[l] = miss[l] && !f2_sstale_q[l] && !m_hit[l];
    end
  end

  assign eval_ok = &lok;
  assign alloc_line_b = !want_alloc[LA];
  assign f2_alloc = (want_alloc[LA] || want_alloc[LB]) && free_any && vic_found;

  // Victim port 0 serves the demand line being allocated.
  assign vic_set = alloc_line_b ? f2_set[LB] : f2_set[LA];
  assign alloc_line = f2_line[alloc_line_b];

  always_comb begin
    nx_wait = f2_wait_q;
    nx_wait_id = f2_wait_id_q;
    nx_retry = f2_retry_q;
    nx_fault = f2_fault_q;
    nx_wake = '0;
    nx_replay = 1'b0;
    mg_valid = '0;
    mg_id = m_id[NLINE-1:0];

    if (eval) begin
      nx_wait  = '0;
      nx_retry = '0;
      for (int l = 0; l < NLINE; l++) begin
        if (dpar[l]) begin
          nx_replay = 1'b1;
        end
        if (miss[l]) begin
          if (f2_sstale_q[l]) begin
            nx_replay = 1'b1;
          end else if (m_hit[l]) begin
            if (done_match[l]) begin
              nx_replay   = 1'b1;
              nx_wake[l]  = 1'b1;
              nx_fault[l] = done_err && !done_stale;
            end else begin
              nx_wait[l] = 1'b1;
              nx_wait_id[l] = m_id[l];
              mg_valid[l] = !m_stale[l];
            end
          end
        end
      end
      // One allocation per cycle; line B of a block that misses on both
      // lines is looked up again once line A is under way.
      if (want_alloc[LA] && want_alloc[LB]) begin
        nx_replay = 1'b1;
      end
      // A fill ending now frees its MSHR and way at this edge without a
      // later wake-up, and may be the last one in flight, so a miss that
      // found none reads again instead of waiting.
      if (want_alloc[LA] || want_alloc[LB]) begin
        if (f2_alloc) begin
          nx_wait[alloc_line_b] = 1'b1;
          nx_wait_id[alloc_line_b] = free_id;
        end else if (done_valid || (|rel_valid)) begin
          nx_replay = 1'b1;
        end else begin
          nx_retry[alloc_line_b] = 1'b1;
        end
      end
    end else begin
      // Wake-up from a finished fill
      for (int l = 0; l < NLINE; l++) begin
        if (f2_wait_q[l] && done_valid && done_id == f2_wait_id_q[l]) begin
          nx_wait[l] = 1'b0;
          nx_wake[l] = 1'b1;
          nx_replay  = 1'b1;
          if (done_err && !done_stale) begin
            nx_fault[l] = 1'b1;
          end
        end
        if (f2_retry_q[l] && done_valid) begin
          nx_retry[l] = 1'b0;
          nx_replay   = 1'b1;
        end
      end
    end
  end

  // A line counts as a demand miss once per block, when it allocates an MSHR
  // or joins a live one. Both lines of a crossing block may count in one
  // cycle.
  always_comb begin
    for (int l = 0; l < NLINE; l++) begin
      dm_event[l] = !f2_counted_q[l]
                 && ((f2_alloc && (alloc_line_b == 1'(l)))
                     || (miss[l] && !f2_sstale_q[l] && m_hit[l] && !m_stale[l]));
    end
  end

  assign ev_demand_miss = 2'(dm_event[LA]) + 2'(dm_event[LB]);

  // ---------------------------------------------------------------------------
  // F2: HOLD FOR REPLAY
  // ---------------------------------------------------------------------------
  // The MSHR whose fill wakes the block stays busy with its way reserved, so
  // that no other fill can evict the line before the block has it. A
  // crossing block may wait on its other line meanwhile. The hold ends when
  // the block leaves F2 or a lookup no longer finds the line intact.
  assign hold_fill = fill_ins && (|nx_wake) && !f2_kill;
  assign hold_id_load = fill_ins ? nx_wake : '0;

  always_comb begin
    for (int l = 0; l < NLINE; l++) begin
      rel_id[l] = f2_hold_id_q[l];
      rel_valid[l] = f2_hold_q[l]
                  && (f2_free || fence_i || (eval && !(act[l] && lhit[l] && !derr[l])));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_hold_q <= '0;
    end else begin
      for (int l = 0; l < NLINE; l++) begin
        if (rel_valid[l]) begin
          f2_hold_q[l] <= 1'b0;
        end
        if (hold_fill && nx_wake[l]) begin
          f2_hold_q[l] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NLINE; l++) begin
      if (hold_id_load[l]) begin
        f2_hold_id_q[l] <= done_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // F2: PACKET
  // ---------------------------------------------------------------------------
  // An override of the F2 block sends the packet in the same cycle with the
  // new block when the lookup passed both lengths, since the start is kept
  // and F1 read the bytes of any length. Both geometries share one lookup
  // check.
  logic  ovr_judge;
  logic  ovr_ok;
  geom_t pkt_geom;
  logic  look_ok;
  logic  ready_ok;

  assign ovr_judge = ovr_f2 && xl_ok && (f2_look_q || f2_ready_q);
  assign ovr_ok = block_ok(ovr_geom, f2_fault_q, look_cur);
  assign pkt_geom = ovr_f2 ? (f2_geom_q | ovr_geom) : f2_geom_q;
  assign look_ok = block_ok(pkt_geom, f2_fault_q, look_now);
  assign ready_ok = !ovr_f2 || block_ok(ovr_geom, f2_fault_q, f2_stat_q);

  // Offset of line B's first byte in the block (64 minus the start offset)
  logic [BLOCK_OFF_W-1:0] b_off;

  assign b_off = BLOCK_OFF_W'(0) - BLOCK_OFF_W'(f2_block_q.start[LINE_OFF_W-1:0]);
  assign fpkt_valid = f2_valid_q
                   && (xl_fault || (xl_ok && ((f2_look_q && look_ok) || (f2_ready_q && ready_ok))));
  assign f2_fire = fpkt_valid && fpkt_ready;
  assign f2_kill = flushed(flush_hit_all, flush.valid, flush.ptr, f2_ptr_q);
  assign f2_open = !f2_valid_q || f2_fire;
  assign f2_free = f2_open || f2_kill;

  always_comb begin
    fpkt = '0;
    fpkt.ptr = f2_ptr_q;
    fpkt.block = ovr_f2 ? ovr_block : f2_block_q;
    fpkt.parcels = f2_look_q ? parcels : f2_parcels_q;
    if (xl_fault) begin
      fpkt.fault_valid = 1'b1;
      fpkt.fault_cause = f2_xl_cause_q;
      fpkt.fault_off   = '0;
    end else if (f2_fault_q[LA]) begin
      fpkt.fault_valid = 1'b1;
      fpkt.fault_cause = EXC_INSTR_ACCESS;
      fpkt.fault_off   = '0;
    end else if (f2_fault_q[LB] && (ovr_f2 ? ovr_geom.use_b : f2_geom_q.use_b)) begin
      fpkt.fault_valid = 1'b1;
      fpkt.fault_cause = EXC_INSTR_ACCESS;
      fpkt.fault_off   = b_off;
    end
  end

  assign demand_wait = f2_valid_q
                    && ((|f2_wait_q) || (|f2_retry_q) || f2_xl_q == XL_MISS || f2_xl_q == XL_WAIT);

  // ---------------------------------------------------------------------------
  // F2: STATE
  // ---------------------------------------------------------------------------
  // An override that finds the packet complete or nearly so judges the new
  // length against the lookup result. When every line the new block needs
  // hit, the packet leaves with it (or stays ready under backpressure), else
  // the block reads again and goes through miss handling with its new length.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
      f2_xl_q <= XL_OK;
      f2_look_q <= 1'b0;
      f2_ready_q <= 1'b0;
      f2_replay_q <= 1'b0;
      f2_fault_q <= '0;
      f2_wait_q <= '0;
      f2_retry_q <= '0;
      f2_counted_q <= '0;
      f2_starved_q <= 1'b0;
    end else if (n_enter) begin
      f2_valid_q <= 1'b1;
      f2_xl_q <= n_xl;
      f2_look_q <= 1'b1;
      f2_ready_q <= 1'b0;
      f2_replay_q <= 1'b0;
      f2_fault_q <= '0;
      f2_wait_q <= '0;
      f2_retry_q <= '0;
      f2_counted_q <= '0;
      f2_starved_q <= 1'b0;
    end else if (f2_free) begin
      f2_valid_q <= 1'b0;
      f2_look_q <= 1'b0;
      f2_ready_q <= 1'b0;
      f2_replay_q <= 1'b0;
      f2_fault_q <= '0;
      f2_wait_q <= '0;
      f2_retry_q <= '0;
      f2_counted_q <= '0;
      f2_starved_q <= 1'b0;
    end else begin
      f2_look_q <= rp_replay;
      if (eval) begin
        f2_starved_q <= (want_alloc[LA] || want_alloc[LB]) && !f2_alloc;
      end
      f2_ready_q   <= fpkt_valid;
      f2_fault_q   <= nx_fault;
      f2_wait_q    <= nx_wait;
      f2_retry_q   <= nx_retry;
      f2_replay_q  <= nx_replay && !rp_replay;
      f2_counted_q <= f2_counted_q | dm_event;
      // Translation retry
      if (f2_dm_retry) begin
        f2_xl_q <= XL_WAIT;
      end else if (f2_xl_q == XL_WAIT && dm_f2_q) begin
        if (itlb_dm_rsp.hit && !itlb_dm_rsp.miss && !itlb_dm_rsp.fault) begin
          f2_xl_q <= XL_OK;
          f2_replay_q <= 1'b1;
        end else if (itlb_dm_rsp.hit && !itlb_dm_rsp.miss) begin
          f2_xl_q <= XL_FAULT;
        end else begin
          f2_xl_q <= XL_MISS;
        end
      end
      // Override
      if (ovr_judge) begin
        f2_look_q <= 1'b0;
        f2_ready_q <= ovr_ok;
        f2_replay_q <= !ovr_ok;
        f2_wait_q <= '0;
        f2_retry_q <= '0;
        f2_starved_q <= 1'b0;
      end
    end
  end

  // The flush reaches the valid and state bits above but none of the payload
  // below. A payload loaded for a flushed block is never used.
  always_ff @(posedge clk) begin
    if (n_load) begin
      f2_ptr_q <= n_ptr;
      f2_block_q <= n_block;
      f2_geom_q <= n_geom;
      f2_pa_tag_q <= n_pa_tag;
      f2_xl_cause_q <= n_xl_cause;
    end else begin
      if (ovr_f2) begin
        f2_block_q <= ovr_block;
        f2_geom_q  <= ovr_geom;
      end
      if (f2_valid_q && f2_xl_q == XL_WAIT && dm_f2_q) begin
        f2_pa_tag_q   <= itlb_dm_rsp.pa[PA_W-1:PAGE_OFF_W];
        f2_xl_cause_q <= itlb_dm_rsp.cause;
      end
    end
    if (n_load) begin
      f2_wait_id_q <= '0;
    end else if (!f2_open) begin
      f2_wait_id_q <= nx_wait_id;
    end
    if (rp_issue) begin
      f2_vsnap_a_q <= re_a;
      f2_vsnap_b_q <= re_b;
      f2_sstale_q[LA] <= fill_ins && (fill_set == rp_set_a);
      f2_sstale_q[LB] <= fill_ins && (fill_set == rp_set_b);
    end
    // Capture register, written in every lookup cycle
    if (f2_valid_q && f2_look_q) begin
      f2_parcels_q <= parcels;
      f2_stat_q <= look_now;
    end
  end

  // ---------------------------------------------------------------------------
  // PARITY INVALIDATION, USE AND REPLACEMENT
  // ---------------------------------------------------------------------------
  // A line counts as used when a lookup finds the whole block there, whether
  // or not the packet leaves at once, because later cycles no longer see the
  // hit ways. A flush of the block in the same cycle does not undo the use,
  // so that the flush reaches neither the replacement state nor the event
  // counts.
  always_comb begin
    for (int l = 0; l < NLINE; l++) begin
      hit_way[l] = '0;
      for (int w = 0; w < WAYS; w++) begin
        if (hit[l][w]) begin
          hit_way[l] = WAY_W'(w);
        end
      end
      inv_mask[l] = '0;
      if (eval && act[l]) begin
        inv_mask[l] = tperr[l] | (multi[l] ? match[l] : '0) | (dpar[l] ? hit[l] : '0);
      end
      use_mask[l] = (eval && eval_ok && act[l]) ? hit[l] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // ERROR EVENTS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int l = 0; l < NLINE; l++) begin
      tag_err[l] = eval && act[l] && (|tperr[l] || multi[l]);
    end
  end

  assign merge_done = eval && |(miss & done_match & m_hit);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  a_fpkt_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    fpkt_valid && !fpkt_ready && !f2_kill |=> ovr_f2 || (fpkt_valid && $stable(
      fpkt
  )));

  // Benches that flip RAM bits can give two matching ways, so the one-match
  // check runs only without them. The checks after it hold in every run.
  bit upsets;
  initial upsets = $test$plusargs("flip_pm") || $test$plusargs("plant_dup");

  a_one_match_a :
  assert property (@(posedge clk) disable iff (in_reset) eval && !upsets |-> $onehot0(match[LA]));
  a_one_match_b :
  assert property (@(posedge clk) disable iff (in_reset) eval && !upsets |-> $onehot0(match[LB]));
  a_one_hit :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(hit[LA]) && $onehot0(hit[LB]));

  // A line found in two ways neither leaves in a packet nor counts as a hit,
  // and every matching way is invalidated and logged.
  for (genvar l = 0; l < NLINE; l++) begin : g_multi_check
    a_multi_no_hit :
    assert property (@(posedge clk) disable iff (in_reset)
      eval && act[l] && multi[l] |-> !eval_ok && !fpkt_valid && use_mask[l] == '0);
    a_multi_invalidated :
    assert property (@(posedge clk) disable iff (in_reset)
      eval && act[l] && multi[l] |-> tag_err[l] && (inv_mask[l] & match[l]) == match[l]);
  end

  // A packet that leaves in its override cycle carries the new block, and
  // every line that block needs passed.
  a_ovr_packet_new_block :
  assert property (@(posedge clk) disable iff (in_reset)
    ovr_f2 && fpkt_valid |-> fpkt.block == ovr_block && (xl_fault || ovr_ok));
  a_hold_one_line :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(nx_wake & {NLINE{done_valid}}));
  a_hold_distinct :
  assert property (@(posedge clk) disable iff (in_reset)
    &f2_hold_q |-> f2_hold_id_q[LA] != f2_hold_id_q[LB]);
  a_hold_in_f2 :
  assert property (@(posedge clk) disable iff (in_reset) f2_hold_q != '0 |-> f2_valid_q);
`endif

endmodule
