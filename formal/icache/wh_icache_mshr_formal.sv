// Formal harness of the fill MSHRs with the allocation and AXI interfaces constrained as the I-cache drives them.
module wh_icache_mshr_formal #(
    parameter  int unsigned MSHRS  = 8,
    parameter  int unsigned WAYS   = 4,
    parameter  int unsigned SETS   = 4,
    parameter  int unsigned LINE_W = 5,
    parameter  int unsigned PF_CAP = 4,
    localparam int unsigned NMATCH = 3,
    localparam int unsigned NMERGE = 2,
    localparam int unsigned NRES   = 3,
    localparam int unsigned ID_W   = $clog2(MSHRS),
    localparam int unsigned CNT_W  = $clog2(MSHRS + 1),
    localparam int unsigned SET_W  = $clog2(SETS),
    localparam int unsigned WAY_W  = $clog2(WAYS)
) (
    input logic clk,
    input logic rst_n,
    input logic fence_i,
    input logic alloc_valid,
    input logic [LINE_W-1:0] alloc_line,
    input logic [SET_W-1:0] alloc_set,
    input logic [WAY_W-1:0] alloc_way,
    input logic alloc_demand,
    input logic alloc_pf,
    input logic alloc_priv,
    input logic [NMATCH-1:0][LINE_W-1:0] m_line,
    input logic [NMERGE-1:0] mg_valid,
    input logic [NMERGE-1:0][ID_W-1:0] mg_id,
    input logic hold,
    input logic [NMERGE-1:0] rel_valid,
    input logic [NMERGE-1:0][ID_W-1:0] rel_id,
    input logic [NRES-1:0][SET_W-1:0] rs_set,
    input logic ar_load,
    input logic [ID_W-1:0] ar_load_id,
    input logic ar_fire,
    input logic [ID_W-1:0] ar_fire_id,
    input logic beat_valid,
    input logic [ID_W-1:0] beat_id,
    input logic beat_err
);

  // ---------------------------------------------------------------------------
  // DESIGN UNDER TEST
  // ---------------------------------------------------------------------------
  logic free_any;
  logic [ID_W-1:0] free_id;
  logic [CNT_W-1:0] pf_cnt;
  logic [NMATCH-1:0] m_hit;
  logic [NMATCH-1:0][ID_W-1:0] m_id;
  logic [NMATCH-1:0] m_stale;
  logic [NRES-1:0][WAYS-1:0] rs_mask;
  logic [MSHRS-1:0] ar_pend;
  logic [MSHRS-1:0] ar_demand;
  logic [MSHRS-1:0] ar_ahead;
  logic [MSHRS-1:0] ar_pf;
  logic [MSHRS-1:0][LINE_W-1:0] ar_line;
  logic [MSHRS-1:0] ar_priv;
  logic [MSHRS-1:0] outstanding;
  logic beat_last;
  logic fill_wr;
  logic [SET_W-1:0] fill_set;
  logic [WAY_W-1:0] fill_way;
  logic fill_upper;
  logic fill_ins;
  logic [LINE_W-1:0] fill_line;
  logic fill_pref;
  logic fill_cgp;
  logic done_valid;
  logic [ID_W-1:0] done_id;
  logic done_err;
  logic done_stale;
  logic done_demand;

  wh_icache_mshr #(
      .MSHRS (MSHRS),
      .WAYS  (WAYS),
      .SETS  (SETS),
      .LINE_W(LINE_W),
      .NMATCH(NMATCH),
      .NMERGE(NMERGE),
      .NRES  (NRES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fence_i(fence_i),
      .alloc_valid(alloc_valid),
      .alloc_line(alloc_line),
      .alloc_set(alloc_set),
      .alloc_way(alloc_way),
      .alloc_demand(alloc_demand),
      .alloc_pf(alloc_pf),
      .alloc_priv(alloc_priv),
      .free_any(free_any),
      .free_id(free_id),
      .pf_cnt(pf_cnt),
      .m_line(m_line),
      .m_hit(m_hit),
      .m_id(m_id),
      .m_stale(m_stale),
      .mg_valid(mg_valid),
      .mg_id(mg_id),
      .hold(hold),
      .rel_valid(rel_valid),
      .rel_id(rel_id),
      .rs_set(rs_set),
      .rs_mask(rs_mask),
      .ar_pend(ar_pend),
      .ar_demand(ar_demand),
      .ar_ahead(ar_ahead),
      .ar_pf(ar_pf),
      .ar_line(ar_line),
      .ar_priv(ar_priv),
      .ar_load(ar_load),
      .ar_load_id(ar_load_id),
      .ar_fire(ar_fire),
      .ar_fire_id(ar_fire_id),
      .outstanding(outstanding),
      .beat_valid(beat_valid),
      .beat_id(beat_id),
      .beat_err(beat_err),
      .beat_last(beat_last),
      .fill_wr(fill_wr),
      .fill_set(fill_set),
      .fill_way(fill_way),
      .fill_upper(fill_upper),
      .fill_ins(fill_ins),
      .fill_line(fill_line),
      .fill_pref(fill_pref),
      .fill_cgp(fill_cgp),
      .done_valid(done_valid),
      .done_id(done_id),
      .done_err(done_err),
      .done_stale(done_stale),
      .done_demand(done_demand)
  );

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);

  // ---------------------------------------------------------------------------
  // AXI PEER MODEL
  // ---------------------------------------------------------------------------
  // Per ID: address held for the channel, burst outstanding, beats seen.
  logic [MSHRS-1:0] loaded_q;
  logic [MSHRS-1:0] axi_out_q;
  logic [MSHRS-1:0] axi_beat1_q;

  // The second beat is the last one of a two-beat burst.
  assign beat_last = axi_beat1_q[beat_id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
      axi_out_q <= '0;
      axi_beat1_q <= '0;
    end else begin
      if (ar_load) loaded_q[ar_load_id] <= 1'b1;
      if (ar_fire) begin
        loaded_q[ar_fire_id] <= 1'b0;
        axi_out_q[ar_fire_id] <= 1'b1;
        axi_beat1_q[ar_fire_id] <= 1'b0;
      end
      if (beat_valid) begin
        axi_beat1_q[beat_id] <= 1'b1;
        if (beat_last) axi_out_q[beat_id] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ALLOCATION ENVIRONMENT
  // ---------------------------------------------------------------------------
  // The cache allocates only after the line missed on a match port in the
  // same cycle (or matched an MSHR that ends in this cycle) and only into a
  // way that no MSHR reserves in that set.
  logic line_checked;
  logic way_checked;
  logic ending;

  always_comb begin
    line_checked = 1'b0;
    way_checked  = 1'b0;
    for (int p = 0; p < NMATCH; p++) begin
      ending = beat_valid && beat_last && beat_id == m_id[p] && !u_dut.hold_now;
      if (m_line[p] == alloc_line && (!m_hit[p] || ending)) line_checked = 1'b1;
    end
    for (int p = 0; p < NRES; p++) begin
      if (rs_set[p] == alloc_set && !rs_mask[p][alloc_way]) way_checked = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (alloc_valid) assume (free_any && line_checked && way_checked);
      // Prefetch-class requests come from the run-ahead path only, under the
      // cap, and a demand miss never allocates in that class.
      if (alloc_valid && alloc_pf) assume (!alloc_demand && 32'(pf_cnt) < PF_CAP);
      // F2 match ports skip held entries, and F2 allocates a held line only
      // in the cycle it releases it.
      for (int i = 0; i < MSHRS; i++) begin
        if (alloc_valid && u_dut.hold_q[i] && !u_dut.rel_mask[i])
          assume (u_dut.line_q[i] != alloc_line);
      end
      for (int p = 0; p < NMERGE; p++) begin
        if (mg_valid[p]) assume (u_dut.busy_q[mg_id[p]]);
      end
      if (ar_load) assume (ar_pend[ar_load_id] && !loaded_q[ar_load_id]);
      if (ar_fire) assume (loaded_q[ar_fire_id]);
      if (beat_valid) assume (axi_out_q[beat_id] && !(ar_fire && ar_fire_id == beat_id));
    end
  end

  // ---------------------------------------------------------------------------
  // RESERVATION RECORD
  // ---------------------------------------------------------------------------
  logic [MSHRS-1:0][ SET_W-1:0] res_set_q;
  logic [MSHRS-1:0][ WAY_W-1:0] res_way_q;
  logic [MSHRS-1:0][LINE_W-1:0] res_line_q;

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      res_set_q[free_id]  <= alloc_set;
      res_way_q[free_id]  <= alloc_way;
      res_line_q[free_id] <= alloc_line;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic unique_lines;
  logic unique_lines_fresh;
  logic unique_ways;
  logic record_ok;

  always_comb begin
    unique_lines = 1'b1;
    unique_lines_fresh = 1'b1;
    unique_ways = 1'b1;
    record_ok = 1'b1;
    for (int i = 0; i < MSHRS; i++) begin
      if (u_dut.busy_q[i]) begin
        record_ok = record_ok && u_dut.set_q[i] == res_set_q[i] &&
            u_dut.way_q[i] == res_way_q[i] && u_dut.line_q[i] == res_line_q[i];
      end
      for (int j = i + 1; j < MSHRS; j++) begin
        if (u_dut.busy_q[i] && u_dut.busy_q[j]) begin
          if (res_line_q[i] == res_line_q[j]) begin
            unique_lines = 1'b0;
            if (!u_dut.stale_q[i] && !u_dut.stale_q[j]) unique_lines_fresh = 1'b0;
          end
          if (res_set_q[i] == res_set_q[j] && res_way_q[i] == res_way_q[j]) unique_ways = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // One line per MSHR, stale ones included, and one MSHR per reserved way
      ap_unique_lines_fresh : assert (unique_lines_fresh);
      ap_unique_lines : assert (unique_lines);
      ap_unique_ways : assert (unique_ways);
      ap_record : assert (record_ok);

      // A fill writes its own reserved way only, and nothing once stale
      if (fill_wr) begin
        ap_fill_way :
        assert (u_dut.busy_q[beat_id] && fill_set == res_set_q[beat_id] &&
                              fill_way == res_way_q[beat_id] && !u_dut.stale_q[beat_id] && !fence_i);
      end
      if (fill_ins) ap_fill_line : assert (fill_line == res_line_q[beat_id] && beat_last);

      // One burst per ID: a new address only for an ID with none outstanding
      if (ar_fire)
        ap_one_burst_per_id : assert (!axi_out_q[ar_fire_id] && u_dut.busy_q[ar_fire_id]);
      ap_pend_not_out : assert ((ar_pend & axi_out_q) == '0 && (ar_pend & loaded_q) == '0);
      ap_outstanding : assert (outstanding == axi_out_q);
      ap_alloc_free :
      assert (!alloc_valid || (!u_dut.busy_q[free_id] && !axi_out_q[free_id] &&
                                               !loaded_q[free_id]));
      ap_axi_busy :
      assert (((axi_out_q | loaded_q) & ~u_dut.busy_q) == '0 && (loaded_q & axi_out_q) == '0);
      ap_beat_track :
      assert (((u_dut.beat1_q ^ axi_beat1_q) & axi_out_q) == '0 &&
                              (u_dut.beat1_q & u_dut.busy_q & ~u_dut.hold_q & ~axi_out_q) == '0 &&
                              (u_dut.err_q & u_dut.busy_q & ~axi_out_q) == '0 &&
                              (u_dut.sent_q & u_dut.busy_q) == axi_out_q &&
                              ((u_dut.pend_q & u_dut.busy_q) & (axi_out_q | loaded_q)) == '0 &&
                              ((~u_dut.pend_q & u_dut.busy_q & ~u_dut.hold_q) & ~(axi_out_q | loaded_q)) == '0);
      ap_hold :
      assert ((u_dut.hold_q & ~u_dut.busy_q) == '0 &&
              (u_dut.hold_q & (u_dut.sent_q | u_dut.pend_q | u_dut.stale_q | u_dut.err_q |
                               axi_out_q | loaded_q)) == '0);
      ap_stale_busy : assert ((u_dut.stale_q & ~u_dut.busy_q) == '0);

      // Prefetch class: under the cap, left by a demand merge, and never
      // installed as a call-graph line once a demand waits on it
      ap_pf_cap : assert (32'(pf_cnt) <= PF_CAP);
      ap_pf_not_demand : assert ((ar_pf & ar_demand & u_dut.busy_q) == '0);
      ap_pf_ahead : assert ((ar_pf & ~ar_ahead & u_dut.busy_q) == '0);
      if (fill_ins && fill_cgp) ap_cgp_fill : assert (!ar_demand[beat_id] && fill_pref);
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cp_all_busy : cover (!free_any && outstanding != '0 && fill_ins);
      cp_merge_into_pf : cover (mg_valid[0] && ar_pf[mg_id[0]] && outstanding[mg_id[0]]);
      cp_cgp_install : cover (fill_ins && fill_cgp);
      cp_stale_realloc :
      cover (alloc_valid && m_hit != '0 && m_stale != '0 && beat_valid && beat_last);
    end
  end

endmodule
