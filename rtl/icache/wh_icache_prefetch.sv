// I-cache run-ahead and call-graph prefetch path, up to four lines of one page checked a cycle.
module wh_icache_prefetch
  import wh_pkg::*;
#(
    parameter int unsigned WAYS = 8,
    parameter int unsigned SETS = 128,
    parameter int unsigned MSHRS = 16,
    parameter int unsigned PF_CAP = 8,
    parameter int unsigned FILTER_ENTRIES = 8,
    parameter int unsigned QUEUE_DEPTH = 8,
    localparam int unsigned NBANK = 4,
    localparam int unsigned NHALF = 2,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned ROW_W = SET_W - 2,
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned TAG_W = PA_W - PAGE_OFF_W,
    localparam int unsigned LINE_W = PA_W - LINE_OFF_W,
    localparam int unsigned PAIR_W = VA_W - LINE_OFF_W - 1,
    localparam int unsigned PAGE_W = VA_W - PAGE_OFF_W,
    localparam int unsigned HI_W = PAGE_OFF_W - LINE_OFF_W - 2,
    localparam int unsigned CNT_W = $clog2(MSHRS + 1),
    localparam int unsigned QCNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned FPTR_W = $clog2(FILTER_ENTRIES),
    localparam int unsigned CAP_W = 5,
    localparam int unsigned DROP_W = 4,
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

    // Probe tags, one bank per VA[7:6], each with its own row
    output logic [NBANK-1:0][ROW_W-1:0] pr_row,
    output logic [NBANK-1:0][WAYS-1:0] pr_re,
    input logic [NBANK-1:0][WAYS-1:0][TAG_W-1:0] pr_tag,
    input logic [NBANK-1:0][WAYS-1:0] pr_perr,

    // Valid rows of the probed sets, at the probe read and at the compare
    output logic [1:0][NBANK-1:0][ROW_W-1:0] vr_row,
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

  // Up to two pairs of one page. Pair h has VA[7] = h, and line b of the
  // group (bank b) has VA[7:6] = b.
  typedef struct packed {
    logic [PAGE_W-1:0] page;           // VA[47:12]
    logic [NHALF-1:0][HI_W-1:0] hi;    // VA[11:8] of each pair
    logic [NBANK-1:0] lines;
  } group_t;

  function automatic logic [PAIR_W-1:0] pair_of(logic [PAGE_W-1:0] page, logic [HI_W-1:0] hi,
                                              logic h);
    return {page, hi, h};
  endfunction

  function automatic logic [1:0] half_lines(logic [NBANK-1:0] lines, int unsigned h);
    return lines[2*h+:2];
  endfunction

  // The row is VA[SET_W+5:8], of which VA[12] of the large build lies in the
  // page number.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ROW_W-1:0] row_of(logic [PAGE_W-1:0] page, logic [HI_W-1:0] hi);
    logic [PAGE_W+HI_W-1:0] upper;
    upper = {page, hi};
    return upper[ROW_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [DROP_W-1:0] count(logic [NBANK-1:0] lines);
    logic [DROP_W-1:0] n;
    n = '0;
    for (int b = 0; b < NBANK; b++) begin
      n = n + DROP_W'(lines[b]);
    end
    return n;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic group_t ra_group(logic [VA_W-1:0] va);
    group_t g;
    g.page  = va[VA_W-1:PAGE_OFF_W];
    g.hi    = {NHALF{va[PAGE_OFF_W-1:LINE_OFF_W+2]}};
    g.lines = NBANK'(1) << va[LINE_OFF_W+1:LINE_OFF_W];
    return g;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The second pair is in the first one's page and in the other half.
  function automatic group_t cgp_group(wh_cgp_req_t r);
    group_t g;
    logic first_half;
    logic second_half;
    first_half = r.first.pair[LINE_OFF_W+1];
    second_half = r.second.pair[LINE_OFF_W+1];
    g.page = r.first.pair[VA_W-1:PAGE_OFF_W];
    g.hi = {NHALF{r.first.pair[PAGE_OFF_W-1:LINE_OFF_W+2]}};
    g.lines = '0;
    g.lines[2*first_half+:2] = r.first.lines;
    if (r.second.lines != '0) begin
      g.hi[second_half] = r.second.pair[PAGE_OFF_W-1:LINE_OFF_W+2];
      g.lines[2*second_half+:2] = r.second.lines;
    end
    return g;
  endfunction

  // Lines of a group that the taken group t holds in the same pairs
  function automatic logic [NBANK-1:0] taken_of(logic [PAGE_W-1:0] page,
                                                logic [NHALF-1:0][HI_W-1:0] hi,
                                                logic [PAGE_W-1:0] t_page,
                                                logic [NHALF-1:0][HI_W-1:0] t_hi,
                                                logic [NBANK-1:0] t_lines);
    logic [NBANK-1:0] m;
    m = '0;
    for (int h = 0; h < NHALF; h++) begin
      if (page == t_page && hi[h] == t_hi[h]) begin
        m[2*h+:2] = half_lines(t_lines, h);
      end
    end
    return m;
  endfunction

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

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  // Holding slots, one a port, filled after the filter lookup
  logic ra_h_valid_q;
  logic ra_h_pf_q;
  group_t ra_h_q;
  logic cgp_h_valid_q;
  group_t cgp_h_q;

  // Compare stage
  logic p1_valid_q;
  logic p1_pf_q;
  logic [NBANK-1:0] p1_lines_q;
  logic [NBANK-1:0][ROW_W-1:0] p1_row_q;
  logic [NHALF-1:0][HI_W-1:0] p1_hi_q;
  logic [NBANK-1:0][WAYS-1:0] p1_vsnap_q;
  logic [NBANK-1:0] p1_stale_q;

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
  // A request is taken only when the queue has room for its lines and for
  // every line still in the compare stage, so the compare never stalls. A
  // call-graph request also leaves one place for run-ahead. Only MSHRs that
  // the class holds count against its cap.
  logic [QCNT_W:0] p1_cnt;
  logic [QCNT_W:0] queued;
  logic [QCNT_W:0] ra_need;
  logic [QCNT_W:0] cgp_need;
  logic ra_room;
  logic cgp_room;
  logic pf_room;

  assign p1_cnt = p1_valid_q ? (QCNT_W + 1)'(count(p1_lines_q)) : '0;
  assign queued = (QCNT_W + 1)'(q_cnt_q) + p1_cnt;
  assign ra_need = queued + (QCNT_W + 1)'(count(ra_h_q.lines));
  assign cgp_need = queued + (QCNT_W + 1)'(count(cgp_h_q.lines));
  assign ra_room = 32'(ra_need) <= QUEUE_DEPTH;
  assign cgp_room = 32'(cgp_need) < QUEUE_DEPTH;
  assign pf_room = pf_cnt < cap_q;

  // ---------------------------------------------------------------------------
  // P0: TURN, TRANSLATION AND PROBE READ
  // ---------------------------------------------------------------------------
  // Both ports wait in their holding slots, already filtered. Run-ahead and
  // the call-graph port take turns when both can go. A call-graph request
  // that the cap holds back leaves the turn with run-ahead. A group taken in
  // the cycle of a flush or FENCE.I still reads the probe tags and the ITLB,
  // and only its P1 valid bit is cleared, so that neither reaches the RAM
  // enables or the ITLB port.
  logic ra_h_ok;
  logic cgp_h_ok;
  logic pick_cgp;
  logic pick_ra;
  logic take;
  logic cgp_turn_q;
  group_t sel;
  logic sel_pf;
  logic [NBANK-1:0] go_lines;

  assign ra_h_ok = ra_h_valid_q && ra_room && (!ra_h_pf_q || pf_room);
  assign cgp_h_ok = cgp_h_valid_q && cgp_room && pf_room;
  assign pick_cgp = cgp_h_ok && (!ra_h_ok || cgp_turn_q);
  assign pick_ra = ra_h_ok && !pick_cgp;
  assign take = pick_cgp || pick_ra;

  assign sel = pick_cgp ? cgp_h_q : ra_h_q;
  assign sel_pf = pick_cgp || ra_h_pf_q;
  assign go_lines = take ? sel.lines : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cgp_turn_q <= 1'b0;
    end else if (pick_ra && cgp_h_ok) begin
      cgp_turn_q <= 1'b1;
    end else if (pick_cgp && ra_h_ok) begin
      cgp_turn_q <= 1'b0;
    end
  end

  // Every line of a request lies in one page, and each in its own bank.
  assign itlb_pf_req_valid = take;
  assign itlb_pf_req_va = {sel.page, {PAGE_OFF_W{1'b0}}};

  always_comb begin
    for (int b = 0; b < NBANK; b++) begin
      pr_row[b] = row_of(sel.page, sel.hi[b/2]);
      vr_row[0][b] = pr_row[b];
      pr_re[b] = go_lines[b] ? vr_valid[0][b] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // RECENT-REQUEST FILTER
  // ---------------------------------------------------------------------------
  // One entry a pair taken, with the lines it asked for. Each port is looked
  // up as it enters its holding slot. The pairs taken in this cycle also
  // clear their lines from the other slot and from the requests entering, so
  // a line both ports ask for is checked once.
  logic [FILTER_ENTRIES-1:0] flt_valid_q;
  logic [FILTER_ENTRIES-1:0][PAIR_W-1:0] flt_pair_q;
  logic [FILTER_ENTRIES-1:0][1:0] flt_lines_q;
  logic [FPTR_W-1:0] flt_ptr_q;

  function automatic logic [NBANK-1:0] seen_lines(
      logic [PAGE_W-1:0] page, logic [NHALF-1:0][HI_W-1:0] hi, logic [FILTER_ENTRIES-1:0] valid,
      logic [FILTER_ENTRIES-1:0][PAIR_W-1:0] pairs, logic [FILTER_ENTRIES-1:0][1:0] lines);
    logic [NBANK-1:0] seen;
    seen = '0;
    for (int h = 0; h < NHALF; h++) begin
      for (int i = 0; i < FILTER_ENTRIES; i++) begin
        if (valid[i] && pairs[i] == pair_of(page, hi[h], 1'(h))) begin
          seen[2*h+:2] = seen[2*h+:2] | lines[i];
        end
      end
    end
    return seen;
  endfunction

  group_t ra_in_g;
  group_t cgp_in_g;
  logic [NBANK-1:0] ra_left;
  logic [NBANK-1:0] cgp_left;
  logic [NHALF-1:0] flt_wr;
  logic [NHALF-1:0][FPTR_W-1:0] flt_idx;

  assign ra_in_g = ra_group(ra_req.va);
  assign cgp_in_g = cgp_group(cgp_req);
  assign ra_left = ra_in_g.lines & ~seen_lines(
      ra_in_g.page, ra_in_g.hi, flt_valid_q, flt_pair_q, flt_lines_q
  ) & ~taken_of(
      ra_in_g.page, ra_in_g.hi, sel.page, sel.hi, go_lines
  );
  assign cgp_left = cgp_in_g.lines & ~seen_lines(
      cgp_in_g.page, cgp_in_g.hi, flt_valid_q, flt_pair_q, flt_lines_q
  ) & ~taken_of(
      cgp_in_g.page, cgp_in_g.hi, sel.page, sel.hi, go_lines
  );

  // The pairs of a group take consecutive entries.
  always_comb begin
    for (int h = 0; h < NHALF; h++) begin
      flt_wr[h] = half_lines(go_lines, h) != '0;
    end
    flt_idx[0] = flt_ptr_q;
    flt_idx[1] = flt_ptr_q + FPTR_W'(flt_wr[0]);
  end

  // A pair taken in a flush cycle takes its entry invalid, because its lines
  // are dropped before the probe.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_valid_q <= '0;
      flt_ptr_q   <= '0;
    end else if (fence_i) begin
      flt_valid_q <= '0;
      flt_ptr_q   <= '0;
    end else begin
      for (int h = 0; h < NHALF; h++) begin
        if (flt_wr[h]) begin
          flt_valid_q[flt_idx[h]] <= !kill;
        end
      end
      flt_ptr_q <= flt_ptr_q + FPTR_W'(flt_wr[0]) + FPTR_W'(flt_wr[1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < NHALF; h++) begin
      if (flt_wr[h]) begin
        flt_pair_q[flt_idx[h]]  <= pair_of(sel.page, sel.hi[h], 1'(h));
        flt_lines_q[flt_idx[h]] <= half_lines(sel.lines, h);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // HOLDING SLOTS
  // ---------------------------------------------------------------------------
  // A backend flush or FENCE.I empties both slots. Requests are still taken
  // in that cycle and dropped with the slots, so that the ready signals come
  // from flops alone. A request whose lines the filter all knows is taken and
  // dropped.
  logic flushing;
  logic ra_in;
  logic cgp_in;
  logic [NBANK-1:0] ra_h_keep;
  logic [NBANK-1:0] cgp_h_keep;

  assign flushing = fence_i || kill;
  assign ra_ready = !ra_h_valid_q || pick_ra;
  assign cgp_ready = !cgp_h_valid_q || pick_cgp;
  assign ra_in = ra_valid && ra_ready;
  assign cgp_in = cgp_valid && cgp_ready;

  // A slot that stays loses the lines the other port takes now.
  assign ra_h_keep = ra_h_q.lines & ~taken_of(ra_h_q.page, ra_h_q.hi, sel.page, sel.hi, go_lines);
  assign cgp_h_keep = cgp_h_q.lines & ~taken_of(cgp_h_q.page, cgp_h_q.hi, sel.page, sel.hi, go_lines);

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
      ra_h_q       <= ra_in_g;
      ra_h_q.lines <= ra_left;
      ra_h_pf_q    <= ra_req.prefetch;
    end else begin
      ra_h_q.lines <= ra_h_keep;
    end
    if (cgp_in) begin
      cgp_h_q       <= cgp_in_g;
      cgp_h_q.lines <= cgp_left;
    end else begin
      cgp_h_q.lines <= cgp_h_keep;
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

  assign xl_ok  = itlb_pf_rsp.hit && !itlb_pf_rsp.miss && !itlb_pf_rsp.fault;
  assign pa_tag = itlb_pf_rsp.pa[PA_W-1:PAGE_OFF_W];

  always_comb begin
    for (int b = 0; b < NBANK; b++) begin
      vr_row[1][b] = p1_row_q[b];
      p1_set[b] = {p1_row_q[b], 2'(b)};
      p1_line[b] = {pa_tag, p1_hi_q[b/2], 2'(b)};
      p1_stale[b] = p1_stale_q[b] || (ins_valid && ins_set == p1_set[b]);
      live[b] = p1_vsnap_q[b] & vr_valid[1][b];
      for (int w = 0; w < WAYS; w++) begin
        found[b][w] = live[b][w] && !pr_perr[b][w] && pr_tag[b][w] == pa_tag;
      end
      // A way with bad probe parity might hold the line, so it is dropped.
      present[b] = |found[b];
      bad[b] = |(live[b] & pr_perr[b]);
      pass[b] = p1_valid_q && p1_lines_q[b] && xl_ok && !present[b] && !bad[b] && !p1_stale[b];
      refresh[b] = p1_valid_q && p1_lines_q[b] && p1_pf_q && xl_ok && present[b] && !bad[b]
                && !fence_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= take && !flushing;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      p1_pf_q <= sel_pf;
      p1_lines_q <= sel.lines;
      p1_row_q <= pr_row;
      p1_hi_q <= sel.hi;
      p1_vsnap_q <= vr_valid[0];
      for (int b = 0; b < NBANK; b++) begin
        p1_stale_q[b] <= ins_valid && ins_set == {pr_row[b], 2'(b)};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ALLOCATION QUEUE
  // ---------------------------------------------------------------------------
  // Lines that pass the probe wait here in order for the one allocation a
  // cycle. The head is matched against the MSHRs and allocates when an MSHR
  // and a way are free and no demand miss waits. A match or an install into
  // its set since the probe drops it. A flush marks every line in the queue
  // or entering it dead, and the head drops dead lines from the next cycle
  // on, so that the flush reaches no enable of the queue. A call-graph line
  // whose class is at its cap waits, and goes to the back of the queue when
  // other lines wait behind it, so that run-ahead never waits for the class.
  // With a cap of zero the class is off and the line is dropped.
  logic h_valid;
  logic class_ok;
  logic h_drop;
  logic rotate;
  logic pop;
  logic [QCNT_W-1:0] q_kept;
  logic [NBANK-1:0][QCNT_W-1:0] q_at;

  assign h_valid = q_cnt_q != '0;
  assign m_line = q_line_q[0];
  assign vic_set = q_set_q[0];
  assign class_ok = !q_pf_q[0] || pf_room;
  assign h_drop = h_valid && (q_dead_q[0] || q_stale_q[0] || m_hit || (q_pf_q[0] && cap_q == '0));
  assign alloc_req = h_valid && !h_drop && class_ok && free_any && vic_found && !dm_starved;
  assign alloc_line = q_line_q[0];
  assign alloc_pf = q_pf_q[0];
  assign rotate = h_valid && !h_drop && !class_ok && q_cnt_q > QCNT_W'(1);
  assign pop = h_drop || alloc_grant;
  assign q_kept = q_cnt_q - QCNT_W'(pop);

  // New lines go in behind the kept ones, bank order.
  always_comb begin
    logic [QCNT_W-1:0] at;
    at = q_kept;
    for (int b = 0; b < NBANK; b++) begin
      q_at[b] = at;
      at = at + QCNT_W'(pass[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_cnt_q <= '0;
    end else begin
      q_cnt_q <= q_kept + QCNT_W'(count(pass));
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if ((pop || rotate) && i + 1 < QUEUE_DEPTH) begin
        q_pf_q[i] <= q_pf_q[i+1];
        q_line_q[i] <= q_line_q[i+1];
        q_set_q[i] <= q_set_q[i+1];
        q_stale_q[i] <= q_stale_q[i+1] || (ins_valid && ins_set == q_set_q[i+1]);
        q_dead_q[i] <= q_dead_q[i+1] || flushing;
      end else begin
        q_stale_q[i] <= q_stale_q[i] || (ins_valid && ins_set == q_set_q[i]);
        q_dead_q[i]  <= q_dead_q[i] || flushing;
      end
      if (rotate && i == 32'(q_cnt_q) - 1) begin
        q_pf_q[i] <= q_pf_q[0];
        q_line_q[i] <= q_line_q[0];
        q_set_q[i] <= q_set_q[0];
        q_stale_q[i] <= q_stale_q[0] || (ins_valid && ins_set == q_set_q[0]);
        q_dead_q[i] <= q_dead_q[0] || flushing;
      end
      for (int b = 0; b < NBANK; b++) begin
        if (pass[b] && i == 32'(q_at[b])) begin
          q_pf_q[i] <= p1_pf_q;
          q_line_q[i] <= p1_line[b];
          q_set_q[i] <= p1_set[b];
          q_stale_q[i] <= 1'b0;
          q_dead_q[i] <= flushing;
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
  // the queue head. Requests taken in a flush cycle are not counted, as if
  // they had been refused. The drops at the ports are counted a cycle late,
  // so that the flush only selects between two registered sums. A slot that
  // waits refuses new requests, so at most ten lines drop in one cycle.
  logic [DROP_W-1:0] drop_in;
  logic [DROP_W-1:0] drop_keep;
  logic [DROP_W-1:0] drop_slot;
  logic [DROP_W-1:0] drop_run;
  logic [DROP_W-1:0] drop_p1;
  logic drop_flush_q;
  logic [DROP_W-1:0] drop_slot_q;
  logic [DROP_W-1:0] drop_entry_q;

  assign drop_in = (ra_in ? count(
      ra_in_g.lines & ~ra_left
  ) : '0) + (cgp_in ? count(
      cgp_in_g.lines & ~cgp_left
  ) : '0);
  assign drop_keep = ((ra_h_valid_q && !pick_ra) ? count(
      ra_h_q.lines & ~ra_h_keep
  ) : '0) + ((cgp_h_valid_q && !pick_cgp) ? count(
      cgp_h_q.lines & ~cgp_h_keep
  ) : '0);
  assign drop_slot = (ra_h_valid_q ? count(
      ra_h_q.lines
  ) : '0) + (cgp_h_valid_q ? count(
      cgp_h_q.lines
  ) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_flush_q <= 1'b0;
      drop_slot_q  <= '0;
      drop_entry_q <= '0;
    end else begin
      drop_flush_q <= flushing;
      drop_slot_q  <= drop_slot;
      drop_entry_q <= drop_in + drop_keep;
    end
  end

  assign drop_run = drop_flush_q ? drop_slot_q : drop_entry_q;
  assign drop_p1  = p1_valid_q ? count(p1_lines_q & ~pass) : '0;
  assign dropped  = drop_run + drop_p1 + DROP_W'(h_drop);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  initial begin
    assert (FILTER_ENTRIES >= 2 && (FILTER_ENTRIES & (FILTER_ENTRIES - 1)) == 0)
    else $error("the filter pointer wraps by its width");
    assert (QUEUE_DEPTH > NBANK)
    else $error("a call-graph request needs room for its lines and one more");
  end

  a_grant_requested :
  assert property (@(posedge clk) disable iff (in_reset) alloc_grant |-> alloc_req);
  a_pf_cap :
  assert property (@(posedge clk) disable iff (in_reset) 32'(pf_cnt) <= PF_CAP);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(q_cnt_q) <= QUEUE_DEPTH);
  a_queue_room :
  assert property (@(posedge clk) disable iff (in_reset)
    32'(q_kept) + 32'(count(pass)) <= QUEUE_DEPTH);
  a_ra_slot_lines :
  assert property (@(posedge clk) disable iff (in_reset) ra_h_valid_q |-> $onehot(ra_h_q.lines));
  a_cgp_slot_lines :
  assert property (@(posedge clk) disable iff (in_reset) cgp_h_valid_q |-> cgp_h_q.lines != '0);
  a_one_pick :
  assert property (@(posedge clk) disable iff (in_reset) !(pick_ra && pick_cgp));
  a_refresh_idle :
  assert property (@(posedge clk) disable iff (in_reset) |rf_valid |-> !demand_touch);
  a_flush_empties_slots :
  assert property (@(posedge clk) disable iff (in_reset)
    flushing |=> !ra_h_valid_q && !cgp_h_valid_q && !p1_valid_q);
  a_flush_no_alloc_after :
  assert property (@(posedge clk) disable iff (in_reset) flushing |=> !alloc_req);
  a_cgp_one_page :
  assert property (@(posedge clk) disable iff (in_reset)
    cgp_valid && cgp_req.second.lines != '0 |->
      cgp_req.second.pair[VA_W-1:PAGE_OFF_W] == cgp_req.first.pair[VA_W-1:PAGE_OFF_W]
      && cgp_req.second.pair[LINE_OFF_W+1] != cgp_req.first.pair[LINE_OFF_W+1]);
  a_cap_waits :
  assert property (@(posedge clk) disable iff (in_reset) alloc_req && alloc_pf |-> pf_cnt < cap_q);
  a_drop_bound :
  assert property (@(posedge clk) disable iff (in_reset)
    32'(drop_run) + 32'(drop_p1) + 32'(h_drop) <= 10);
`endif

endmodule
