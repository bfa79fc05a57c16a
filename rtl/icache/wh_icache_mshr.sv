// I-cache fill MSHRs: allocation, line match, way reservation and fill-beat bookkeeping.
module wh_icache_mshr #(
    parameter  int unsigned MSHRS  = 16,
    parameter  int unsigned WAYS   = 8,
    parameter  int unsigned SETS   = 128,
    parameter  int unsigned LINE_W = 42,
    parameter  int unsigned NMATCH = 3,
    parameter  int unsigned NMERGE = 2,
    parameter  int unsigned NRES   = 3,
    localparam int unsigned ID_W   = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned CNT_W  = $clog2(MSHRS + 1),
    localparam int unsigned SET_W  = $clog2(SETS),
    localparam int unsigned WAY_W  = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic fence_i,

    // Allocation
    input  logic              alloc_valid,
    input  logic [LINE_W-1:0] alloc_line,
    input  logic [ SET_W-1:0] alloc_set,
    input  logic [ WAY_W-1:0] alloc_way,
    input  logic              alloc_demand,  // a fetch block waits on this fill
    input  logic              alloc_pf,      // call-graph prefetch class
    input  logic              alloc_priv,    // ARPROT privileged bit
    output logic              free_any,
    output logic [  ID_W-1:0] free_id,
    output logic [ CNT_W-1:0] pf_cnt,

    // Line match against every busy MSHR, stale included. The first NMERGE
    // ports serve F2 and skip held entries, which the others still match.
    input logic [NMATCH-1:0][LINE_W-1:0] m_line,
    output logic [NMATCH-1:0] m_hit,
    output logic [NMATCH-1:0][ID_W-1:0] m_id,
    output logic [NMATCH-1:0] m_stale,

    // Demand merge into a held line
    input logic [NMERGE-1:0] mg_valid,
    input logic [NMERGE-1:0][ID_W-1:0] mg_id,

    // Entries held for the replay of the block their fill woke
    input logic hold,  // the fill ending in this cycle keeps its entry and way
    input logic [NMERGE-1:0] rel_valid,
    input logic [NMERGE-1:0][ID_W-1:0] rel_id,

    // Ways reserved in a set
    input  logic [NRES-1:0][SET_W-1:0] rs_set,
    output logic [NRES-1:0][ WAYS-1:0] rs_mask,

    // Address channel
    output logic [MSHRS-1:0] ar_pend,
    output logic [MSHRS-1:0] ar_demand,
    output logic [MSHRS-1:0] ar_ahead,
    output logic [MSHRS-1:0] ar_pf,  // call-graph class, not merged by a demand
    output logic [MSHRS-1:0][LINE_W-1:0] ar_line,
    output logic [MSHRS-1:0] ar_priv,
    input logic ar_load,
    input logic [ID_W-1:0] ar_load_id,
    input logic ar_fire,
    input logic [ID_W-1:0] ar_fire_id,
    output logic [MSHRS-1:0] outstanding,

    // Registered read beat
    input logic beat_valid,
    input logic [ID_W-1:0] beat_id,
    input logic beat_err,
    input logic beat_last,

    // Fill actions for this beat
    output logic fill_wr,
    output logic [SET_W-1:0] fill_set,
    output logic [WAY_W-1:0] fill_way,
    output logic fill_upper,
    output logic fill_ins,
    output logic [LINE_W-1:0] fill_line,
    output logic fill_pref,
    output logic fill_cgp,
    output logic done_valid,
    output logic [ID_W-1:0] done_id,
    output logic done_err,
    output logic done_stale,
    output logic done_demand
);

  // ---------------------------------------------------------------------------
  // ENTRY STATE
  // ---------------------------------------------------------------------------
  logic [MSHRS-1:0]             busy_q;
  logic [MSHRS-1:0]             stale_q;
  logic [MSHRS-1:0]             pend_q;  // waiting for the address channel
  logic [MSHRS-1:0]             sent_q;  // address accepted, beats owed
  logic [MSHRS-1:0]             beat1_q;  // first beat seen
  logic [MSHRS-1:0]             err_q;
  logic [MSHRS-1:0]             demand_q;
  logic [MSHRS-1:0]             pf_q;
  logic [MSHRS-1:0]             ahead_q;  // allocated by the run-ahead path
  logic [MSHRS-1:0]             hold_q;  // line installed, way kept for the replay
  logic [MSHRS-1:0]             priv_q;
  logic [MSHRS-1:0][LINE_W-1:0] line_q;
  logic [MSHRS-1:0][ SET_W-1:0] set_q;
  logic [MSHRS-1:0][ WAY_W-1:0] way_q;

  // ---------------------------------------------------------------------------
  // FREE ENTRY AND COUNTS
  // ---------------------------------------------------------------------------
  always_comb begin
    free_any = ~&busy_q;
    free_id  = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        free_id = ID_W'(i);
      end
    end
    pf_cnt = '0;
    for (int i = 0; i < MSHRS; i++) begin
      pf_cnt = pf_cnt + CNT_W'(busy_q[i] && pf_q[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // MATCH AND RESERVATION
  // ---------------------------------------------------------------------------
  // A held entry has installed its line, so F2 looks for the line in the
  // cache and never waits on the entry. A run-ahead request that matches it
  // is dropped.
  always_comb begin
    for (int p = 0; p < NMATCH; p++) begin
      m_hit[p] = 1'b0;
      m_id[p] = '0;
      m_stale[p] = 1'b0;
      for (int i = 0; i < MSHRS; i++) begin
        if (busy_q[i] && !(p < NMERGE && hold_q[i]) && line_q[i] == m_line[p]) begin
          m_hit[p] = 1'b1;
          m_id[p] = ID_W'(i);
          m_stale[p] = stale_q[i];
        end
      end
    end
    for (int p = 0; p < NRES; p++) begin
      rs_mask[p] = '0;
      for (int i = 0; i < MSHRS; i++) begin
        if (busy_q[i] && set_q[i] == rs_set[p]) begin
          rs_mask[p][way_q[i]] = 1'b1;
        end
      end
    end
  end

  assign ar_pend = busy_q & pend_q;
  assign ar_demand = demand_q;
  assign ar_ahead = ahead_q;
  assign ar_pf = pf_q;
  assign ar_line = line_q;
  assign ar_priv = priv_q;
  assign outstanding = busy_q & sent_q;

  // ---------------------------------------------------------------------------
  // BEAT HANDLING
  // ---------------------------------------------------------------------------
  // A stale entry, or one going stale in this cycle, writes nothing and
  // installs nothing; its way stays reserved until the last beat.
  logic beat_stale;
  logic beat_any_err;

  assign beat_stale = stale_q[beat_id] || fence_i;
  assign beat_any_err = err_q[beat_id] || beat_err;

  assign fill_set = set_q[beat_id];
  assign fill_way = way_q[beat_id];
  assign fill_upper = beat1_q[beat_id];
  assign fill_line = line_q[beat_id];
  assign fill_pref = ahead_q[beat_id] && !demand_q[beat_id];
  assign fill_cgp = pf_q[beat_id];
  assign fill_wr = beat_valid && !beat_stale;
  assign fill_ins = beat_valid && beat_last && !beat_stale && !beat_any_err;

  assign done_valid = beat_valid && beat_last;
  assign done_id = beat_id;
  assign done_err = beat_any_err;
  assign done_stale = beat_stale;
  assign done_demand = demand_q[beat_id];

  // ---------------------------------------------------------------------------
  // HOLD FOR REPLAY
  // ---------------------------------------------------------------------------
  // Only a good install that wakes a block is held, and only a held entry is
  // released.
  logic hold_now;
  logic [MSHRS-1:0] rel_mask;

  assign hold_now = hold && beat_valid && beat_last && !beat_stale && !beat_any_err;

  always_comb begin
    rel_mask = '0;
    for (int p = 0; p < NMERGE; p++) begin
      if (rel_valid[p]) begin
        rel_mask[rel_id[p]] = 1'b1;
      end
    end
    rel_mask = rel_mask & hold_q;
  end

  // ---------------------------------------------------------------------------
  // STATE UPDATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      stale_q <= '0;
      pend_q <= '0;
      sent_q <= '0;
      beat1_q <= '0;
      err_q <= '0;
      demand_q <= '0;
      pf_q <= '0;
      ahead_q <= '0;
      priv_q <= '0;
      hold_q <= '0;
    end else begin
      for (int p = 0; p < NMERGE; p++) begin
        if (mg_valid[p]) begin
          demand_q[mg_id[p]] <= 1'b1;
          pf_q[mg_id[p]] <= 1'b0;
        end
      end
      // FENCE.I frees held entries, whose lines it invalidates.
      if (fence_i) begin
        stale_q <= busy_q & ~hold_q;
        busy_q  <= busy_q & ~hold_q;
        hold_q  <= '0;
      end
      for (int i = 0; i < MSHRS; i++) begin
        if (rel_mask[i]) begin
          busy_q[i] <= 1'b0;
          hold_q[i] <= 1'b0;
        end
      end
      if (ar_load) begin
        pend_q[ar_load_id] <= 1'b0;
      end
      if (ar_fire) begin
        sent_q[ar_fire_id] <= 1'b1;
      end
      if (beat_valid) begin
        beat1_q[beat_id] <= 1'b1;
        if (beat_err) begin
          err_q[beat_id] <= 1'b1;
        end
        if (beat_last) begin
          busy_q[beat_id]  <= hold_now;
          hold_q[beat_id]  <= hold_now;
          sent_q[beat_id]  <= 1'b0;
          stale_q[beat_id] <= 1'b0;
        end
      end
      if (alloc_valid) begin
        busy_q[free_id] <= 1'b1;
        stale_q[free_id] <= 1'b0;
        pend_q[free_id] <= 1'b1;
        sent_q[free_id] <= 1'b0;
        beat1_q[free_id] <= 1'b0;
        err_q[free_id] <= 1'b0;
        demand_q[free_id] <= alloc_demand;
        pf_q[free_id] <= alloc_pf;
        ahead_q[free_id] <= !alloc_demand;
        priv_q[free_id] <= alloc_priv;
        hold_q[free_id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      line_q[free_id] <= alloc_line;
      set_q[free_id]  <= alloc_set;
      way_q[free_id]  <= alloc_way;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  a_alloc_free :
  assert property (@(posedge clk) disable iff (in_reset) alloc_valid |-> free_any);
  a_beat_outstanding :
  assert property (@(posedge clk) disable iff (in_reset) beat_valid |-> outstanding[beat_id]);
  a_last_is_second :
  assert property (@(posedge clk) disable iff (in_reset)
    beat_valid |-> (beat_last == beat1_q[beat_id]));
  a_load_pending :
  assert property (@(posedge clk) disable iff (in_reset) ar_load |-> ar_pend[ar_load_id]);
  a_hold_install :
  assert property (@(posedge clk) disable iff (in_reset) hold |-> fill_ins);
  for (genvar p = 0; p < NMERGE; p++) begin : g_release_check
    a_release_held :
    assert property (@(posedge clk) disable iff (in_reset) rel_valid[p] |-> hold_q[rel_id[p]]);
  end
  a_held_owes_nothing :
  assert property (@(posedge clk) disable iff (in_reset) (hold_q & (sent_q | pend_q)) == '0);
  a_held_busy :
  assert property (@(posedge clk) disable iff (in_reset) (hold_q & ~busy_q) == '0);
  a_pf_not_demand :
  assert property (@(posedge clk) disable iff (in_reset) (pf_q & demand_q & busy_q) == '0);
  a_fire_once :
  assert property (@(posedge clk) disable iff (in_reset)
    ar_fire |-> busy_q[ar_fire_id] && !sent_q[ar_fire_id] && !pend_q[ar_fire_id]);

  // At most one busy entry per line, and no shared (set, way) reservation.
  logic unique_ok;
  always_comb begin
    unique_ok = 1'b1;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = i + 1; j < MSHRS; j++) begin
        if (busy_q[i] && busy_q[j]) begin
          if (line_q[i] == line_q[j]) begin
            unique_ok = 1'b0;
          end
          if (set_q[i] == set_q[j] && way_q[i] == way_q[j]) begin
            unique_ok = 1'b0;
          end
        end
      end
    end
  end
  a_unique_lines_and_ways :
  assert property (@(posedge clk) disable iff (in_reset) unique_ok);

  // A new entry must not take a line or a way another one already holds. A
  // held entry released in this cycle may see its line allocated again.
  logic [MSHRS-1:0] alloc_clash;
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      alloc_clash[i] = busy_q[i] && !(beat_valid && beat_last && beat_id == ID_W'(i) && !hold_now)
                    && ((line_q[i] == alloc_line && !rel_mask[i])
                        || (set_q[i] == alloc_set && way_q[i] == alloc_way));
    end
  end
  a_alloc_no_clash :
  assert property (@(posedge clk) disable iff (in_reset) alloc_valid |-> alloc_clash == '0);
`endif

endmodule
