// I-cache run-ahead and call-graph prefetch path, two lines of a pair checked a cycle.
module wh_icache_prefetch
  import wh_pkg::*;
#(
    parameter int unsigned WAYS = 8,
    parameter int unsigned SETS = 128,
    parameter int unsigned MSHRS = 16,
    parameter int unsigned PF_CAP = 8,
    parameter int unsigned FILTER_ENTRIES = 8,
    parameter int unsigned QUEUE_DEPTH = 6,
    localparam int unsigned NBANK = 2,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned ROW_W = SET_W - 1,
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned TAG_W = PA_W - PAGE_OFF_W,
    localparam int unsigned LINE_W = PA_W - LINE_OFF_W,
    localparam int unsigned PAIR_W = VA_W - LINE_OFF_W - 1,
    localparam int unsigned CNT_W = $clog2(MSHRS + 1),
    localparam int unsigned QCNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned FPTR_W = (FILTER_ENTRIES > 1) ? $clog2(FILTER_ENTRIES) : 1,
    localparam int unsigned CAP_W = 5,
    localparam int unsigned DROP_W = 3,
    localparam int unsigned REFRESH_WINDOW = 4
) (
    input logic clk,
    input logic rst_n,
    input logic fence_i,
    input logic kill,  // backend flush: privilege and path change
    input logic [CAP_W-1:0] pf_cap,  // call-graph class MSHR cap

    // Requests
    input logic ra_valid,
    output logic ra_ready,
    input wh_line_req_t ra_req,
    input logic cgp_valid,
    output logic cgp_ready,
    input wh_cgp_req_t cgp_req,

    // ITLB prefetch port
    output logic itlb_pf_req_valid,
    output logic [VA_W-1:0] itlb_pf_req_va,
    // The cause of a dropped prefetch is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_xlate_t itlb_pf_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Probe tags, one bank per set parity
    output logic [ROW_W-1:0] pr_row,
    output logic [NBANK-1:0][WAYS-1:0] pr_re,
    input logic [NBANK-1:0][WAYS-1:0][TAG_W-1:0] pr_tag,
    input logic [NBANK-1:0][WAYS-1:0] pr_perr,

    // Valid rows of a set pair, at the probe read and at the compare
    output logic [1:0][ROW_W-1:0] vr_row,
    input logic [1:0][NBANK-1:0][WAYS-1:0] vr_valid,

    // Installs seen while a probe result is in flight or a line waits
    input logic ins_valid,
    input logic [SET_W-1:0] ins_set,

    // A demand miss waiting for an MSHR goes first.
    input logic dm_starved,

    // MSHR state
    input logic free_any,
    input logic [CNT_W-1:0] pf_cnt,
    output logic [LINE_W-1:0] m_line,
    input logic m_hit,

    // Allocation request, lower priority than a demand miss
    output logic [SET_W-1:0] vic_set,
    input logic vic_found,
    output logic alloc_req,
    output logic [LINE_W-1:0] alloc_line,
    output logic alloc_pf,
    input logic alloc_grant,

    // Probe refresh of present call-graph lines, one a bank
    input logic demand_touch,  // demand writes the replacement state in this cycle
    output logic [NBANK-1:0] rf_valid,
    output logic [NBANK-1:0][SET_W-1:0] rf_set,
    output logic [NBANK-1:0][WAY_W-1:0] rf_way,

    // Lines dropped in this cycle, every stage counted
    output logic [DROP_W-1:0] dropped
);

  // Settings above the configured cap saturate. The cap passes through a
  // flop, because it steers the probe read address.
  logic [CNT_W-1:0] cap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q <= '0;
    end else begin
      cap_q <= (32'(pf_cap) > PF_CAP) ? CNT_W'(PF_CAP) : CNT_W'(pf_cap);
    end
  end

  function automatic logic [1:0] line_bit(logic b);
    return b ? 2'b10 : 2'b01;
  endfunction

  function automatic logic [DROP_W-1:0] count2(logic [1:0] lines);
    return DROP_W'(lines[0]) + DROP_W'(lines[1]);
  endfunction

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  // Holding slots, one a port, filled after the filter lookup
  logic ra_h_valid_q;
  logic ra_h_pf_q;
  logic [PAIR_W-1:0] ra_h_pair_q;
  logic [1:0] ra_h_lines_q;
  logic cgp_h_valid_q;
  logic [PAIR_W-1:0] cgp_h_pair_q;
  logic [1:0] cgp_h_lines_q;

  // Compare stage
  logic p1_valid_q;
  logic p1_pf_q;
  logic [1:0] p1_lines_q;
  logic [ROW_W-1:0] p1_row_q;
  logic [NBANK-1:0][WAYS-1:0] p1_vsnap_q;
  logic [1:0] p1_stale_q;

  // Allocation queue, head in entry 0
  logic [QCNT_W-1:0] q_cnt_q;
  logic [QUEUE_DEPTH-1:0] q_pf_q;
  logic [QUEUE_DEPTH-1:0] q_stale_q;  // an install into the set followed the probe
  logic [QUEUE_DEPTH-1:0] q_dead_q;  // flushed, dropped when it reaches the head
  logic [QUEUE_DEPTH-1:0][LINE_W-1:0] q_line_q;
  logic [QUEUE_DEPTH-1:0][SET_W-1:0] q_set_q;

  // ---------------------------------------------------------------------------
  // CREDITS
  // ---------------------------------------------------------------------------
  // A pair is taken only when the queue has room for both its lines and for
  // every line still in the compare stage, so the compare never stalls.
  logic [QCNT_W:0] p1_cnt;
  logic [QCNT_W:0] queued;
  logic room;
  logic [CNT_W:0] p1_pf_cnt;
  logic [CNT_W:0] q_pf_cnt;
  logic pf_room;

  assign p1_cnt = p1_valid_q ? (QCNT_W + 1)'(p1_lines_q[0]) + (QCNT_W + 1)'(p1_lines_q[1]) : '0;
  assign queued = (QCNT_W + 1)'(q_cnt_q) + p1_cnt;
  assign room   = 32'(queued) + 2 <= QUEUE_DEPTH;

  always_comb begin
    q_pf_cnt = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      q_pf_cnt = q_pf_cnt + (CNT_W + 1)'(q_pf_q[i] && !q_dead_q[i] && 32'(q_cnt_q) > i);
    end
  end

  // Call-graph lines in flight count against the cap as if each one will
  // allocate. Most are dropped as present, so one free place is enough to go.
  assign p1_pf_cnt = (p1_valid_q && p1_pf_q) ? (CNT_W + 1)'(p1_cnt) : '0;
  assign pf_room   = {1'b0, pf_cnt} + p1_pf_cnt + q_pf_cnt < {1'b0, cap_q};

  // ---------------------------------------------------------------------------
  // P0: TURN, TRANSLATION AND PROBE READ
  // ---------------------------------------------------------------------------
  // Both ports wait in their holding slots, already filtered. Run-ahead and
  // the call-graph port take turns when both can go. A call-graph pair that
  // the cap holds back leaves the turn with run-ahead.
  logic ra_h_ok;
  logic cgp_h_ok;
  logic pick_cgp;
  logic pick_ra;
  logic take;
  logic go;
  logic cgp_turn_q;
  logic [PAIR_W-1:0] sel_pair;
  logic [1:0] sel_lines;
  logic sel_pf;

  assign ra_h_ok = ra_h_valid_q && room && (!ra_h_pf_q || pf_room);
  assign cgp_h_ok = cgp_h_valid_q && room && pf_room;
  assign pick_cgp = cgp_h_ok && (!ra_h_ok || cgp_turn_q);
  assign pick_ra = ra_h_ok && !pick_cgp;
  assign take = pick_cgp || pick_ra;
  assign go = take && !fence_i && !kill;

  assign sel_pair = pick_cgp ? cgp_h_pair_q : ra_h_pair_q;
  assign sel_lines = pick_cgp ? cgp_h_lines_q : ra_h_lines_q;
  assign sel_pf = pick_cgp || ra_h_pf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cgp_turn_q <= 1'b0;
    end else if (pick_ra && cgp_h_ok) begin
      cgp_turn_q <= 1'b1;
    end else if (pick_cgp && ra_h_ok) begin
      cgp_turn_q <= 1'b0;
    end
  end

  // Both lines of a pair lie in one page and in sets 2r and 2r+1.
  assign itlb_pf_req_valid = go;
  assign itlb_pf_req_va = {sel_pair, {(LINE_OFF_W + 1) {1'b0}}};
  assign pr_row = sel_pair[ROW_W-1:0];
  assign vr_row[0] = pr_row;

  always_comb begin
    for (int b = 0; b < NBANK; b++) begin
      pr_re[b] = (go && sel_lines[b]) ? vr_valid[0][b] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // RECENT-REQUEST FILTER
  // ---------------------------------------------------------------------------
  // One entry a pair taken, with the lines it asked for. Each port is looked
  // up as it enters its holding slot. A pair taken in this cycle also clears
  // its lines from the other slot and from the requests entering, so a line
  // both ports ask for is checked once.
  logic [FILTER_ENTRIES-1:0] flt_valid_q;
  logic [FILTER_ENTRIES-1:0][PAIR_W-1:0] flt_pair_q;
  logic [FILTER_ENTRIES-1:0][1:0] flt_lines_q;
  logic [FPTR_W-1:0] flt_ptr_q;

  function automatic logic [1:0] seen_lines(
      logic [PAIR_W-1:0] pair, logic [FILTER_ENTRIES-1:0] valid,
      logic [FILTER_ENTRIES-1:0][PAIR_W-1:0] pairs, logic [FILTER_ENTRIES-1:0][1:0] lines);
    logic [1:0] seen;
    seen = '0;
    for (int i = 0; i < FILTER_ENTRIES; i++) begin
      if (valid[i] && pairs[i] == pair) begin
        seen = seen | lines[i];
      end
    end
    return seen;
  endfunction

  logic [PAIR_W-1:0] ra_pair;
  logic [1:0] ra_lines;
  logic [1:0] ra_left;
  logic [1:0] cgp_left;
  logic [1:0] go_lines;

  assign go_lines = go ? sel_lines : '0;
  assign ra_pair = ra_req.va[VA_W-1:LINE_OFF_W+1];
  assign ra_lines = line_bit(ra_req.va[LINE_OFF_W]);
  assign ra_left = ra_lines & ~seen_lines(
      ra_pair, flt_valid_q, flt_pair_q, flt_lines_q
  ) & ~((ra_pair == sel_pair) ? go_lines : '0);
  assign cgp_left = cgp_req.first.lines & ~seen_lines(
      cgp_req.first.pair, flt_valid_q, flt_pair_q, flt_lines_q
  ) & ~((cgp_req.first.pair == sel_pair) ? go_lines : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_valid_q <= '0;
      flt_ptr_q   <= '0;
    end else if (fence_i) begin
      flt_valid_q <= '0;
      flt_ptr_q   <= '0;
    end else if (go) begin
      flt_valid_q[flt_ptr_q] <= 1'b1;
      flt_ptr_q <= (32'(flt_ptr_q) == FILTER_ENTRIES - 1) ? '0 : flt_ptr_q + FPTR_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      flt_pair_q[flt_ptr_q]  <= sel_pair;
      flt_lines_q[flt_ptr_q] <= sel_lines;
    end
  end

  // ---------------------------------------------------------------------------
  // HOLDING SLOTS
  // ---------------------------------------------------------------------------
  // A backend flush or FENCE.I empties both slots and refuses new requests in
  // that cycle. A request whose lines the filter all knows is taken and
  // dropped.
  logic flushing;
  logic ra_in;
  logic cgp_in;
  logic [1:0] ra_h_keep;
  logic [1:0] cgp_h_keep;

  assign flushing = fence_i || kill;
  assign ra_ready = (!ra_h_valid_q || pick_ra) && !flushing;
  assign cgp_ready = (!cgp_h_valid_q || pick_cgp) && !flushing;
  assign ra_in = ra_valid && ra_ready;
  assign cgp_in = cgp_valid && cgp_ready;

  // A slot that stays loses the lines the other port takes now.
  assign ra_h_keep = ra_h_lines_q & ~((ra_h_pair_q == sel_pair) ? go_lines : '0);
  assign cgp_h_keep = cgp_h_lines_q & ~((cgp_h_pair_q == sel_pair) ? go_lines : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_h_valid_q  <= 1'b0;
      cgp_h_valid_q <= 1'b0;
    end else begin
      if (flushing) begin
        ra_h_valid_q  <= 1'b0;
        cgp_h_valid_q <= 1'b0;
      end else begin
        if (ra_in) begin
          ra_h_valid_q <= |ra_left;
        end else if (pick_ra) begin
          ra_h_valid_q <= 1'b0;
        end else begin
          ra_h_valid_q <= ra_h_valid_q && (|ra_h_keep);
        end
        if (cgp_in) begin
          cgp_h_valid_q <= |cgp_left;
        end else if (pick_cgp) begin
          cgp_h_valid_q <= 1'b0;
        end else begin
          cgp_h_valid_q <= cgp_h_valid_q && (|cgp_h_keep);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ra_in) begin
      ra_h_pair_q  <= ra_pair;
      ra_h_lines_q <= ra_left;
      ra_h_pf_q    <= ra_req.prefetch;
    end else begin
      ra_h_lines_q <= ra_h_keep;
    end
    if (cgp_in) begin
      cgp_h_pair_q  <= cgp_req.first.pair;
      cgp_h_lines_q <= cgp_left;
    end else begin
      cgp_h_lines_q <= cgp_h_keep;
    end
  end

  // ---------------------------------------------------------------------------
  // P1: TRANSLATION AND PROBE COMPARE
  // ---------------------------------------------------------------------------
  // A way counts only if it was valid at the read and still is, so a victim
  // reserved since the read is absent. An install into the set since the
  // read may have brought the line into a way whose old word was read, so
  // the line is dropped rather than risk a second copy.
  logic xl_ok;
  logic [TAG_W-1:0] pa_tag;
  logic [NBANK-1:0][WAYS-1:0] live;
  logic [NBANK-1:0][WAYS-1:0] found;
  logic [NBANK-1:0] present;
  logic [NBANK-1:0] bad;
  logic [NBANK-1:0] pass;
  logic [NBANK-1:0] refresh;
  logic [NBANK-1:0][SET_W-1:0] p1_set;
  logic [NBANK-1:0][LINE_W-1:0] p1_line;
  logic [NBANK-1:0] p1_stale;

  assign xl_ok = itlb_pf_rsp.hit && !itlb_pf_rsp.miss && !itlb_pf_rsp.fault;
  assign pa_tag = itlb_pf_rsp.pa[PA_W-1:PAGE_OFF_W];
  assign vr_row[1] = p1_row_q;

  always_comb begin
    for (int b = 0; b < NBANK; b++) begin
      p1_set[b] = {p1_row_q, 1'(b)};
      p1_line[b] = {itlb_pf_rsp.pa[PA_W-1:LINE_OFF_W+1], 1'(b)};
      p1_stale[b] = p1_stale_q[b] || (ins_valid && ins_set == p1_set[b]);
      live[b] = p1_vsnap_q[b] & vr_valid[1][b];
      for (int w = 0; w < WAYS; w++) begin
        found[b][w] = live[b][w] && !pr_perr[b][w] && pr_tag[b][w] == pa_tag;
      end
      // A way with bad probe parity might hold the line, so it is dropped.
      present[b] = |found[b];
      bad[b] = |(live[b] & pr_perr[b]);
      pass[b] = p1_valid_q && p1_lines_q[b] && xl_ok && !present[b] && !bad[b] && !p1_stale[b]
             && !flushing;
      refresh[b] = p1_valid_q && p1_lines_q[b] && p1_pf_q && xl_ok && present[b] && !bad[b]
                && !fence_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= go;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      p1_pf_q <= sel_pf;
      p1_lines_q <= sel_lines;
      p1_row_q <= pr_row;
      p1_vsnap_q <= vr_valid[0];
      for (int b = 0; b < NBANK; b++) begin
        p1_stale_q[b] <= ins_valid && ins_set == {pr_row, 1'(b)};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ALLOCATION QUEUE
  // ---------------------------------------------------------------------------
  // Lines that pass the probe wait here in order for the one allocation a
  // cycle. The head is matched against the MSHRs and allocates when an MSHR
  // and a way are free and no demand miss waits. A match, an install into
  // its set since the probe, a cap lowered since it was taken, or a flush
  // drops it.
  logic h_valid;
  logic class_ok;
  logic h_drop;
  logic pop;
  logic [QCNT_W-1:0] q_kept;

  assign h_valid = q_cnt_q != '0;
  assign m_line = q_line_q[0];
  assign vic_set = q_set_q[0];
  assign class_ok = !q_pf_q[0] || (pf_cnt < cap_q);
  assign h_drop = h_valid && (q_dead_q[0] || q_stale_q[0] || m_hit || !class_ok || flushing);
  assign alloc_req = h_valid && !h_drop && free_any && vic_found && !dm_starved;
  assign alloc_line = q_line_q[0];
  assign alloc_pf = q_pf_q[0];
  assign pop = h_drop || alloc_grant;
  assign q_kept = q_cnt_q - QCNT_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_cnt_q <= '0;
    end else begin
      q_cnt_q <= q_kept + QCNT_W'(pass[0]) + QCNT_W'(pass[1]);
    end
  end

  // Entries move up by one on a pop and new lines go in behind the kept ones,
  // line 0 of a pair first.
  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (pop && i + 1 < QUEUE_DEPTH) begin
        q_pf_q[i] <= q_pf_q[i+1];
        q_line_q[i] <= q_line_q[i+1];
        q_set_q[i] <= q_set_q[i+1];
        q_stale_q[i] <= q_stale_q[i+1] || (ins_valid && ins_set == q_set_q[i+1]);
        q_dead_q[i] <= q_dead_q[i+1] || flushing;
      end else begin
        q_stale_q[i] <= q_stale_q[i] || (ins_valid && ins_set == q_set_q[i]);
        q_dead_q[i]  <= q_dead_q[i] || flushing;
      end
      for (int b = 0; b < NBANK; b++) begin
        if (pass[b] && i == 32'(q_kept) + ((b == 1) ? 32'(pass[0]) : 0)) begin
          q_pf_q[i] <= p1_pf_q;
          q_line_q[i] <= p1_line[b];
          q_set_q[i] <= p1_set[b];
          q_stale_q[i] <= 1'b0;
          q_dead_q[i] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROBE REFRESH
  // ---------------------------------------------------------------------------
  // A call-graph line found present is made most recently used, in a cycle
  // in which demand does not write the replacement state. Each bank keeps one
  // slot per cycle of age, since at most one line a bank arrives a cycle,
  // and the oldest waiting line goes first. A line still waiting after the
  // window is dropped.
  logic [NBANK-1:0][REFRESH_WINDOW-1:0] rf_live_q;
  logic [NBANK-1:0][REFRESH_WINDOW-1:0][SET_W-1:0] rf_set_q;
  logic [NBANK-1:0][REFRESH_WINDOW-1:0][WAY_W-1:0] rf_way_q;
  logic [NBANK-1:0][REFRESH_WINDOW-1:0] rf_take;
  logic [NBANK-1:0][WAY_W-1:0] found_way;

  always_comb begin
    for (int b = 0; b < NBANK; b++) begin
      found_way[b] = '0;
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (found[b][w]) begin
          found_way[b] = WAY_W'(w);
        end
      end
      rf_take[b]  = '0;
      rf_valid[b] = 1'b0;
      rf_set[b]   = rf_set_q[b][0];
      rf_way[b]   = rf_way_q[b][0];
      for (int a = 0; a < REFRESH_WINDOW; a++) begin
        if (rf_live_q[b][a] && !demand_touch) begin
          rf_take[b]  = REFRESH_WINDOW'(1) << a;
          rf_valid[b] = 1'b1;
          rf_set[b]   = rf_set_q[b][a];
          rf_way[b]   = rf_way_q[b][a];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_live_q <= '0;
    end else begin
      for (int b = 0; b < NBANK; b++) begin
        rf_live_q[b] <= fence_i ? '0 : {rf_live_q[b][REFRESH_WINDOW-2:0] & ~rf_take[b][REFRESH_WINDOW-2:0], refresh[b]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NBANK; b++) begin
      rf_set_q[b] <= {rf_set_q[b][REFRESH_WINDOW-2:0], p1_set[b]};
      rf_way_q[b] <= {rf_way_q[b][REFRESH_WINDOW-2:0], found_way[b]};
    end
  end

  // ---------------------------------------------------------------------------
  // DROP EVENT
  // ---------------------------------------------------------------------------
  // Filter hits as requests enter, lines a slot loses to the other port,
  // slots emptied by a flush, lines that fail translation or the probe, and
  // the queue head. A slot that waits refuses new requests, and a flush
  // refuses all, so at most six lines drop in one cycle.
  logic [DROP_W-1:0] drop_in;
  logic [DROP_W-1:0] drop_keep;
  logic [DROP_W-1:0] drop_slot;
  logic [DROP_W-1:0] drop_p1;

  assign drop_in = (ra_in ? count2(
      ra_lines & ~ra_left
  ) : '0) + (cgp_in ? count2(
      cgp_req.first.lines & ~cgp_left
  ) : '0);
  assign drop_keep = ((ra_h_valid_q && !pick_ra) ? count2(
      ra_h_lines_q & ~ra_h_keep
  ) : '0) + ((cgp_h_valid_q && !pick_cgp) ? count2(
      cgp_h_lines_q & ~cgp_h_keep
  ) : '0);
  assign drop_slot = flushing ? (ra_h_valid_q ? count2(
      ra_h_lines_q
  ) : '0) + (cgp_h_valid_q ? count2(
      cgp_h_lines_q
  ) : '0) : '0;
  assign drop_p1 = p1_valid_q ? count2(p1_lines_q & ~pass) : '0;
  assign dropped = drop_in + drop_keep + drop_slot + drop_p1 + DROP_W'(h_drop);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  a_grant_requested :
  assert property (@(posedge clk) disable iff (in_reset) alloc_grant |-> alloc_req);
  a_pf_cap :
  assert property (@(posedge clk) disable iff (in_reset) 32'(pf_cnt) <= PF_CAP);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(q_cnt_q) <= QUEUE_DEPTH);
  a_queue_room :
  assert property (@(posedge clk) disable iff (in_reset)
    32'(q_kept) + 32'(pass[0]) + 32'(pass[1]) <= QUEUE_DEPTH);
  a_ra_slot_lines :
  assert property (@(posedge clk) disable iff (in_reset) ra_h_valid_q |-> $onehot(ra_h_lines_q));
  a_cgp_slot_lines :
  assert property (@(posedge clk) disable iff (in_reset) cgp_h_valid_q |-> cgp_h_lines_q != '0);
  a_one_pick :
  assert property (@(posedge clk) disable iff (in_reset) !(pick_ra && pick_cgp));
  a_refresh_idle :
  assert property (@(posedge clk) disable iff (in_reset) |rf_valid |-> !demand_touch);
  a_no_take_in_flush :
  assert property (@(posedge clk) disable iff (in_reset) flushing |-> !ra_ready && !cgp_ready);

  // Only the first pair is taken so far
  assert property (@(posedge clk) disable iff (in_reset) cgp_valid |-> cgp_req.second.lines == '0);
  a_drop_bound :
  assert property (@(posedge clk) disable iff (in_reset)
    32'(drop_in) + 32'(drop_keep) + 32'(drop_slot) + 32'(drop_p1) + 32'(h_drop) <= 6);
`endif

endmodule
