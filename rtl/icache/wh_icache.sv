// Instruction cache: F0 to F2 lookup pipeline, fill MSHRs, AXI fill port and run-ahead path.
module wh_icache
  import wh_pkg::*;
  import wh_icache_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter type axi_ar_t = wh_axi_ar_t,
    parameter type axi_r_t = wh_axi_r_t,
    localparam int unsigned PF_CAP_W = 5
) (
    input logic clk,
    input logic rst_n,
    // Only the extent of a flush matters here, not its source or offset.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_flush_t flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic fence_i,
    input wh_priv_e priv,
    input logic parity_en,
    input logic [PF_CAP_W-1:0] pf_cap,

    // Fetch blocks from the FTQ
    input logic fetch_valid,
    output logic fetch_ready,
    input wh_ftq_ptr_t fetch_ptr,
    input wh_block_t fetch_block,

    // BPU override of a block in flight
    input logic ovr_valid,
    input wh_ftq_ptr_t ovr_ptr,
    input wh_block_t ovr_block,

    // ITLB demand port
    output logic itlb_dm_req_valid,
    output logic [VA_W-1:0] itlb_dm_req_va,
    output logic itlb_dm_req_hi_fault,
    input wh_xlate_t itlb_dm_rsp,
    input logic itlb_walk_busy,

    // Run-ahead and call-graph prefetch requests
    input logic ra_valid,
    output logic ra_ready,
    input wh_line_req_t ra_req,
    input logic cgp_valid,
    output logic cgp_ready,
    input wh_cgp_req_t cgp_req,

    // ITLB prefetch port
    output logic itlb_pf_req_valid,
    output logic [VA_W-1:0] itlb_pf_req_va,
    input wh_xlate_t itlb_pf_rsp,

    // Packets to the aligner
    output logic fpkt_valid,
    input logic fpkt_ready,
    output wh_fetch_pkt_t fpkt,

    // AXI4 read manager
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output axi_ar_t m_axi_ar,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input axi_r_t m_axi_r,

    output logic demand_wait,
    output wh_err_t err,

    // Event counter increments
    output logic [1:0] ev_demand_miss,
    output logic ev_pf_issued,
    output logic ev_pf_used,
    output logic [2:0] ev_pf_dropped,

    // Lines that lost their valid bit, for micro-op cache inclusion
    output wh_ic_inval_t [1:0] uc_inval,

    // Call-graph class events, for the throttle
    output wh_cgp_events_t cgp_ev
);

  localparam int unsigned WAYS = CFG.ic_ways;
  localparam int unsigned SETS = CFG.ic_sets;
  localparam int unsigned MSHRS = CFG.mshrs;
  localparam int unsigned PF_CAP = CFG.pf_mshr_cap;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned ID_W = (MSHRS > 1) ? $clog2(MSHRS) : 1;
  localparam int unsigned CNT_W = $clog2(MSHRS + 1);
  localparam int unsigned TAG_W = PA_W - PAGE_OFF_W;
  localparam int unsigned LINE_W = PA_W - LINE_OFF_W;
  localparam int unsigned HALF_W = 256;

  // Valid-row read ports
  localparam int unsigned VR_A = 0;
  localparam int unsigned VR_B = 1;
  localparam int unsigned VR_VIC_DM = 2;
  localparam int unsigned VR_VIC_PF = 3;
  localparam int unsigned VR_F2_A = 4;
  localparam int unsigned VR_F2_B = 5;
  localparam int unsigned NVR = 6;
  localparam int unsigned NBANK = 4;
  localparam int unsigned ROW_W = SET_W - 2;

  // Replacement touches
  localparam int unsigned TOUCH_FILL = 0;
  localparam int unsigned TOUCH_A = 1;
  localparam int unsigned TOUCH_B = 2;
  localparam int unsigned TOUCH_REFRESH = 3;
  localparam int unsigned NTOUCH = TOUCH_REFRESH + NBANK;

  // Error-queue inputs
  localparam int unsigned EV_TAG_A = 0;
  localparam int unsigned EV_TAG_B = 1;
  localparam int unsigned EV_DATA_A = 2;
  localparam int unsigned EV_DATA_B = 3;
  localparam int unsigned EV_BUS = 4;
  localparam int unsigned NEV = 5;

  // ---------------------------------------------------------------------------
  // SHARED NETS
  // ---------------------------------------------------------------------------
  // Valid bits
  logic [NVR-1:0][SET_W-1:0] vr_set;
  logic [NVR-1:0][WAYS-1:0] vr_valid;
  logic [NVR-1:0][WAYS-1:0] vr_pref;
  logic [NLINE-1:0][SET_W-1:0] inv_set;
  logic [NLINE-1:0][WAYS-1:0] inv_mask;
  logic [NLINE-1:0][SET_W-1:0] use_set;
  logic [NLINE-1:0][WAYS-1:0] use_mask;
  logic clr_lost;
  logic [SET_W-1:0] clr_lost_set;
  logic [NLINE-1:0] inv_lost;
  logic cgp_used;
  logic cgp_unused;
  logic cgp_merged;

  // MSHRs
  logic alloc_valid;
  logic [LINE_W-1:0] alloc_line;
  logic [SET_W-1:0] alloc_set;
  logic [WAY_W-1:0] alloc_way;
  logic alloc_demand;
  logic alloc_pf;
  logic free_any;
  logic [ID_W-1:0] free_id;
  logic [CNT_W-1:0] pf_cnt;
  logic [2:0][LINE_W-1:0] m_line;
  logic [2:0] m_hit;
  // The run-ahead path's match port needs only the hit.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0][ID_W-1:0] m_id;
  logic [2:0] m_stale;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NLINE-1:0] mg_valid;
  logic [NLINE-1:0][ID_W-1:0] mg_id;
  logic hold_fill;
  logic [NLINE-1:0] rel_valid;
  logic [NLINE-1:0][ID_W-1:0] rel_id;
  logic [1:0][SET_W-1:0] rs_set;
  logic [1:0][WAYS-1:0] rs_mask;
  logic [MSHRS-1:0] ar_pend;
  logic [MSHRS-1:0] ar_demand;
  logic [MSHRS-1:0] ar_ahead;
  logic [MSHRS-1:0] ar_pf;
  logic [MSHRS-1:0][LINE_W-1:0] ar_line;
  logic [MSHRS-1:0] ar_priv;
  logic ar_load;
  logic [ID_W-1:0] ar_load_id;
  logic ar_fire;
  logic [ID_W-1:0] ar_fire_id;
  logic [MSHRS-1:0] outstanding;
  logic beat_valid;
  logic [ID_W-1:0] beat_id;
  logic [AXI_DATA_W-1:0] beat_data;
  logic beat_err;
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

  // Victim choice
  logic [1:0][SET_W-1:0] vic_set;
  logic [1:0][WAYS-1:0] vic_allow;
  logic [1:0][WAYS-1:0] vic_valid;
  logic [1:0] vic_found;
  logic [1:0][WAY_W-1:0] vic_way;
  logic [NTOUCH-1:0] touch_valid;
  logic [NTOUCH-1:0][SET_W-1:0] touch_set;
  logic [NTOUCH-1:0][WAY_W-1:0] touch_way;

  // Run-ahead and prefetch path
  logic [NBANK-1:0][ROW_W-1:0] pr_row;
  logic [NBANK-1:0][WAYS-1:0] pr_re;
  logic [NBANK-1:0][WAYS-1:0][TAG_W-1:0] pr_tag;
  logic [NBANK-1:0][WAYS-1:0] pr_perr;
  logic [1:0][NBANK-1:0][ROW_W-1:0] pv_row;
  logic [1:0][NBANK-1:0][WAYS-1:0] pv_valid;
  logic pf_alloc_req;
  logic [LINE_W-1:0] pf_alloc_line;
  logic pf_alloc_pf;
  logic pf_alloc_grant;
  logic [3:0] pf_dropped;
  logic [SET_W-1:0] pf_vic_set;
  logic [NBANK-1:0] rf_valid;
  logic [NBANK-1:0][SET_W-1:0] rf_set;
  logic [NBANK-1:0][WAY_W-1:0] rf_way;

  // Settings and event counts pass through flops, so that no port reaches
  // another port or the F2 compare in the same cycle.
  logic parity_en_q;
  logic [2:0] pf_dropped_q;
  logic [1:0] demand_miss;
  logic [1:0] demand_miss_q;

  // Up to ten prefetch lines drop in one cycle and the counter takes seven,
  // so the rest is carried into the next cycles. Lines enter at five a
  // cycle at most, so the carry stays small.
  localparam int unsigned CARRY_W = 5;
  logic [CARRY_W:0] drop_sum;
  logic [2:0] drop_out;
  logic [CARRY_W-1:0] drop_carry_q;

  assign drop_sum = (CARRY_W + 1)'(drop_carry_q) + (CARRY_W + 1)'(pf_dropped);
  assign drop_out = (drop_sum > (CARRY_W + 1)'(7)) ? 3'd7 : drop_sum[2:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_en_q   <= 1'b1;
      pf_dropped_q  <= '0;
      drop_carry_q  <= '0;
      demand_miss_q <= '0;
    end else begin
      parity_en_q   <= parity_en;
      pf_dropped_q  <= drop_out;
      drop_carry_q  <= CARRY_W'(drop_sum - (CARRY_W + 1)'(drop_out));
      demand_miss_q <= demand_miss;
    end
  end

  // Lookup read port
  logic rp_issue;
  logic rp_replay;
  logic rp_upper;
  logic [SET_W-1:0] rp_set_a;
  logic [SET_W-1:0] rp_set_b;
  logic rp_skip_a;
  logic rp_skip_b;
  logic [WAYS-1:0] re_a;
  logic [WAYS-1:0] re_b;
  logic [WAYS-1:0] re_lo;
  logic [WAYS-1:0] re_hi;
  logic [WAYS-1:0][TAG_W-1:0] tag_a;
  logic [WAYS-1:0][TAG_W-1:0] tag_b;
  logic [WAYS-1:0] tperr_a_raw;
  logic [WAYS-1:0] tperr_b_raw;
  logic [WAYS-1:0][HALF_W-1:0] data_lo;
  logic [WAYS-1:0][HALF_W-1:0] data_hi;
  logic [WAYS-1:0] perr_lo;
  logic [WAYS-1:0] perr_hi;


  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------

  logic f2_valid_q;
  wh_ftq_ptr_t f2_ptr_q;
  wh_block_t f2_block_q;
  xl_state_e f2_xl_q;
  logic f2_look_q;  // the RAM words of this block are on the read ports
  logic f2_ready_q;  // the packet waits in the capture register
  logic f2_replay_q;
  logic [NLINE-1:0] f2_fault_q;
  logic f2_starved_q;  // a demand miss found no MSHR or way and waits for one
  logic f2_open;
  logic f2_free;
  logic f2_dm_retry;
  logic dm_f2_q;
  geom_t ovr_geom;
  logic ovr_f2;
  logic n_load;
  logic n_enter;
  wh_ftq_ptr_t n_ptr;
  wh_block_t n_block;
  geom_t n_geom;
  xl_state_e n_xl;
  logic [TAG_W-1:0] n_pa_tag;
  wh_exc_e n_xl_cause;

  // ---------------------------------------------------------------------------
  // F0, F1 AND LOOKUP CHOICE
  // ---------------------------------------------------------------------------
  wh_icache_front #(
      .SETS(SETS)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_ptr(fetch_ptr),
      .fetch_block(fetch_block),
      .ovr_valid(ovr_valid),
      .ovr_ptr(ovr_ptr),
      .ovr_block(ovr_block),
      .ovr_geom(ovr_geom),
      .ovr_f2(ovr_f2),
      .itlb_dm_req_valid(itlb_dm_req_valid),
      .itlb_dm_req_va(itlb_dm_req_va),
      .itlb_dm_req_hi_fault(itlb_dm_req_hi_fault),
      .itlb_dm_rsp(itlb_dm_rsp),
      .itlb_walk_busy(itlb_walk_busy),
      .f2_dm_retry(f2_dm_retry),
      .dm_f2_q(dm_f2_q),
      .f2_valid_q(f2_valid_q),
      .f2_ptr_q(f2_ptr_q),
      .f2_block_q(f2_block_q),
      .f2_xl_q(f2_xl_q),
      .f2_look_q(f2_look_q),
      .f2_ready_q(f2_ready_q),
      .f2_replay_q(f2_replay_q),
      .f2_fault_q(f2_fault_q),
      .f2_open(f2_open),
      .f2_free(f2_free),
      .rp_issue(rp_issue),
      .rp_replay(rp_replay),
      .rp_upper(rp_upper),
      .rp_set_a(rp_set_a),
      .rp_set_b(rp_set_b),
      .rp_skip_a(rp_skip_a),
      .rp_skip_b(rp_skip_b),
      .n_load(n_load),
      .n_enter(n_enter),
      .n_ptr(n_ptr),
      .n_block(n_block),
      .n_geom(n_geom),
      .n_xl(n_xl),
      .n_pa_tag(n_pa_tag),
      .n_xl_cause(n_xl_cause)
  );

  // ---------------------------------------------------------------------------
  // READ PORT
  // ---------------------------------------------------------------------------
  assign vr_set[VR_A] = rp_set_a;
  assign vr_set[VR_B] = rp_set_b;

  // Way enables follow the valid bits, so a row that was never written is
  // never read. The valid rows read here are kept as the snapshot that goes
  // with the RAM words.
  //
  // Fill writes and lookups share no port, so neither waits for the other. A
  // lookup of a row that a fill writes in the same cycle returns the old
  // word, and F2 then sees the set as it was before that write. A miss found
  // that way is replayed, and a block waiting on the fill is replayed by its
  // wake-up.
  always_comb begin
    logic need_a;
    logic need_b;
    need_a = rp_issue && !rp_skip_a;
    need_b = rp_issue && !rp_skip_b && rp_upper;
    re_a   = need_a ? vr_valid[VR_A] : '0;
    re_b   = need_b ? vr_valid[VR_B] : '0;
    re_hi  = re_a;
    re_lo  = rp_upper ? re_b : re_a;
  end

  wh_icache_tags #(
      .WAYS (WAYS),
      .SETS (SETS),
      .TAG_W(TAG_W)
  ) u_tags (
      .clk(clk),
      .rd_set_a(rp_set_a),
      .rd_re_a(re_a),
      .rd_re_b(re_b),
      .rd_tag_a(tag_a),
      .rd_perr_a(tperr_a_raw),
      .rd_tag_b(tag_b),
      .rd_perr_b(tperr_b_raw),
      .pr_row(pr_row),
      .pr_re(pr_re),
      .pr_tag(pr_tag),
      .pr_perr(pr_perr),
      .wr_valid(fill_ins),
      .wr_set(fill_set),
      .wr_way(fill_way),
      .wr_tag(fill_line[LINE_W-1-:TAG_W])
  );

  wh_icache_data #(
      .WAYS(WAYS),
      .SETS(SETS)
  ) u_data (
      .clk(clk),
      .rd_set_lo(rp_upper ? rp_set_b : rp_set_a),
      .rd_re_lo(re_lo),
      .rd_set_hi(rp_set_a),
      .rd_re_hi(re_hi),
      .rd_lo(data_lo),
      .rd_perr_lo(perr_lo),
      .rd_hi(data_hi),
      .rd_perr_hi(perr_hi),
      .wr_valid(fill_wr),
      .wr_set(fill_set),
      .wr_way(fill_way),
      .wr_upper(fill_upper),
      .wr_data(beat_data)
  );

  // ---------------------------------------------------------------------------
  // F2
  // ---------------------------------------------------------------------------
  logic [NLINE-1:0][LINE_W-1:0] f2_line;
  logic [NLINE-1:0][SET_W-1:0] f2_set;
  logic [NLINE-1:0][WAY_W-1:0] hit_way;
  logic [NLINE-1:0] tag_err;
  logic [NLINE-1:0] dpar;
  logic merge_done;
  logic f2_alloc;
  logic [LINE_W-1:0] f2_alloc_line;

  wh_icache_f2 #(
      .WAYS (WAYS),
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_f2 (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .fence_i(fence_i),
      .parity_en(parity_en_q),
      .rp_issue(rp_issue),
      .rp_replay(rp_replay),
      .rp_set_a(rp_set_a),
      .rp_set_b(rp_set_b),
      .re_a(re_a),
      .re_b(re_b),
      .tag_a(tag_a),
      .tperr_a_raw(tperr_a_raw),
      .tag_b(tag_b),
      .tperr_b_raw(tperr_b_raw),
      .data_lo(data_lo),
      .perr_lo(perr_lo),
      .data_hi(data_hi),
      .perr_hi(perr_hi),
      .n_load(n_load),
      .n_enter(n_enter),
      .n_ptr(n_ptr),
      .n_block(n_block),
      .n_geom(n_geom),
      .n_xl(n_xl),
      .n_pa_tag(n_pa_tag),
      .n_xl_cause(n_xl_cause),
      .ovr_f2(ovr_f2),
      .ovr_block(ovr_block),
      .ovr_geom(ovr_geom),
      .f2_dm_retry(f2_dm_retry),
      .dm_f2_q(dm_f2_q),
      .itlb_dm_rsp(itlb_dm_rsp),
      .m_line(m_line[NLINE-1:0]),
      .m_hit(m_hit[NLINE-1:0]),
      .m_id(m_id[NLINE-1:0]),
      .m_stale(m_stale[NLINE-1:0]),
      .free_any(free_any),
      .free_id(free_id),
      .vic_set(vic_set[0]),
      .vic_found(vic_found[0]),
      .f2_alloc(f2_alloc),
      .alloc_line(f2_alloc_line),
      .mg_valid(mg_valid),
      .mg_id(mg_id),
      .hold_fill(hold_fill),
      .rel_valid(rel_valid),
      .rel_id(rel_id),
      .fill_ins(fill_ins),
      .fill_set(fill_set),
      .done_valid(done_valid),
      .done_id(done_id),
      .done_err(done_err),
      .done_stale(done_stale),
      .f2_valid_q(f2_valid_q),
      .f2_ptr_q(f2_ptr_q),
      .f2_block_q(f2_block_q),
      .f2_xl_q(f2_xl_q),
      .f2_look_q(f2_look_q),
      .f2_ready_q(f2_ready_q),
      .f2_replay_q(f2_replay_q),
      .f2_fault_q(f2_fault_q),
      .f2_starved_q(f2_starved_q),
      .f2_open(f2_open),
      .f2_free(f2_free),
      .f2_set(f2_set),
      .inv_mask(inv_mask),
      .use_mask(use_mask),
      .hit_way(hit_way),
      .f2_line(f2_line),
      .tag_err(tag_err),
      .dpar(dpar),
      .merge_done(merge_done),
      .fpkt_valid(fpkt_valid),
      .fpkt_ready(fpkt_ready),
      .fpkt(fpkt),
      .demand_wait(demand_wait),
      .ev_demand_miss(demand_miss)
  );

  // Victim port 0 serves the demand line being allocated.
  assign rs_set[0] = vic_set[0];
  assign vr_set[VR_VIC_DM] = vic_set[0];
  assign vic_allow[0] = ~rs_mask[0];
  assign vic_valid[0] = vr_valid[VR_VIC_DM];

  // ---------------------------------------------------------------------------
  // PARITY INVALIDATION, USE AND REPLACEMENT
  // ---------------------------------------------------------------------------
  assign inv_set = f2_set;
  assign use_set = f2_set;


  assign vr_set[VR_F2_A] = f2_set[LA];
  assign vr_set[VR_F2_B] = f2_set[LB];
  // A prefetched line taking its first demand hit counts as a used prefetch.
  assign ev_pf_used = |(use_mask[LA] & vr_pref[VR_F2_A]) || |(use_mask[LB] & vr_pref[VR_F2_B]);

  assign touch_valid[TOUCH_FILL] = fill_ins;
  assign touch_set[TOUCH_FILL] = fill_set;
  assign touch_way[TOUCH_FILL] = fill_way;
  assign touch_valid[TOUCH_A] = |use_mask[LA];
  assign touch_set[TOUCH_A] = f2_set[LA];
  assign touch_way[TOUCH_A] = hit_way[LA];
  assign touch_valid[TOUCH_B] = |use_mask[LB];
  assign touch_set[TOUCH_B] = f2_set[LB];
  assign touch_way[TOUCH_B] = hit_way[LB];

  // Probe refresh, only in cycles without a demand touch
  for (genvar b = 0; b < NBANK; b++) begin : g_refresh
    assign touch_valid[TOUCH_REFRESH+b] = rf_valid[b];
    assign touch_set[TOUCH_REFRESH+b]   = rf_set[b];
    assign touch_way[TOUCH_REFRESH+b]   = rf_way[b];
  end

  wh_icache_valid #(
      .WAYS (WAYS),
      .SETS (SETS),
      .NRD  (NVR),
      .NINV  (NLINE),
      .NPROBE(2),
      .NBANK (NBANK)
  ) u_valid (
      .clk(clk),
      .rst_n(rst_n),
      .fence_i(fence_i),
      .rd_set(vr_set),
      .rd_valid(vr_valid),
      .rd_pref(vr_pref),
      .probe_row(pv_row),
      .probe_valid(pv_valid),
      .clr_valid(alloc_valid),
      .clr_set(alloc_set),
      .clr_way(alloc_way),
      .ins_valid(fill_ins),
      .ins_set(fill_set),
      .ins_way(fill_way),
      .ins_pref(fill_pref),
      .ins_cgp(fill_cgp),
      .inv_set(inv_set),
      .inv_mask(inv_mask),
      .use_set(use_set),
      .use_mask(use_mask),
      .clr_lost(clr_lost),
      .clr_lost_set(clr_lost_set),
      .inv_lost(inv_lost),
      .cgp_used(cgp_used),
      .cgp_unused(cgp_unused)
  );

  // ---------------------------------------------------------------------------
  // MICRO-OP CACHE INCLUSION
  // ---------------------------------------------------------------------------
  // Port 0 reports the victim an MSHR reserved in the previous cycle and
  // port 1 a parity invalidation.
  // When both lines of a block are invalidated together, line B goes out a
  // cycle later. The block replays after a parity invalidation, so no new
  // one comes in that cycle (checked below).
  logic inv_pend_q;
  logic [SET_W-1:0] inv_pend_set_q;

  always_comb begin
    uc_inval = '0;
    uc_inval[0].valid = clr_lost;
    uc_inval[0].set = MAX_IC_SET_W'(clr_lost_set);
    uc_inval[1].valid = inv_pend_q || (|inv_lost);
    if (inv_pend_q) begin
      uc_inval[1].set = MAX_IC_SET_W'(inv_pend_set_q);
    end else begin
      uc_inval[1].set = MAX_IC_SET_W'(inv_lost[LA] ? f2_set[LA] : f2_set[LB]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_pend_q <= 1'b0;
    end else begin
      inv_pend_q <= &inv_lost;
    end
  end

  always_ff @(posedge clk) begin
    if (&inv_lost) begin
      inv_pend_set_q <= f2_set[LB];
    end
  end

  wh_icache_plru #(
      .WAYS  (WAYS),
      .SETS  (SETS),
      .NTOUCH(NTOUCH),
      .NVIC  (2)
  ) u_plru (
      .clk(clk),
      .rst_n(rst_n),
      .touch_valid(touch_valid),
      .touch_set(touch_set),
      .touch_way(touch_way),
      .vic_set(vic_set),
      .vic_allow(vic_allow),
      .vic_valid(vic_valid),
      .vic_found(vic_found),
      .vic_way(vic_way)
  );

  // ---------------------------------------------------------------------------
  // RUN-AHEAD AND PREFETCH
  // ---------------------------------------------------------------------------
  assign vic_set[1] = pf_vic_set;
  assign rs_set[1] = pf_vic_set;
  assign vr_set[VR_VIC_PF] = pf_vic_set;
  assign vic_allow[1] = ~rs_mask[1];
  assign vic_valid[1] = vr_valid[VR_VIC_PF];

  wh_icache_prefetch #(
      .WAYS  (WAYS),
      .SETS  (SETS),
      .MSHRS (MSHRS),
      .PF_CAP(PF_CAP)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .fence_i(fence_i),
      .kill(flush.valid && flush.all),
      .pf_cap(pf_cap),
      .ra_valid(ra_valid),
      .ra_ready(ra_ready),
      .ra_req(ra_req),
      .cgp_valid(cgp_valid),
      .cgp_ready(cgp_ready),
      .cgp_req(cgp_req),
      .itlb_pf_req_valid(itlb_pf_req_valid),
      .itlb_pf_req_va(itlb_pf_req_va),
      .itlb_pf_rsp(itlb_pf_rsp),
      .pr_row(pr_row),
      .pr_re(pr_re),
      .pr_tag(pr_tag),
      .pr_perr(pr_perr),
      .vr_row(pv_row),
      .vr_valid(pv_valid),
      .ins_valid(fill_ins),
      .ins_set(fill_set),
      .dm_starved(f2_starved_q),
      .free_any(free_any),
      .pf_cnt(pf_cnt),
      .m_line(m_line[2]),
      .m_hit(m_hit[2]),
      .vic_set(pf_vic_set),
      .vic_found(vic_found[1]),
      .alloc_req(pf_alloc_req),
      .alloc_line(pf_alloc_line),
      .alloc_pf(pf_alloc_pf),
      .alloc_grant(pf_alloc_grant),
      .demand_touch(touch_valid[TOUCH_A] || touch_valid[TOUCH_B]),
      .rf_valid(rf_valid),
      .rf_set(rf_set),
      .rf_way(rf_way),
      .dropped(pf_dropped)
  );

  assign ev_pf_dropped  = pf_dropped_q;
  assign ev_demand_miss = demand_miss_q;

  // ---------------------------------------------------------------------------
  // MSHRS AND FILL PORT
  // ---------------------------------------------------------------------------
  // A demand miss takes the allocation port ahead of the run-ahead path.
  assign pf_alloc_grant = pf_alloc_req && !f2_alloc;
  assign alloc_valid = f2_alloc || pf_alloc_grant;
  assign alloc_line = f2_alloc ? f2_alloc_line : pf_alloc_line;
  assign alloc_set = f2_alloc ? vic_set[0] : vic_set[1];
  assign alloc_way = f2_alloc ? vic_way[0] : vic_way[1];
  assign alloc_demand = f2_alloc;
  assign alloc_pf = !f2_alloc && pf_alloc_pf;

  wh_icache_mshr #(
      .MSHRS (MSHRS),
      .WAYS  (WAYS),
      .SETS  (SETS),
      .LINE_W(LINE_W),
      .NMATCH(3),
      .NMERGE(NLINE),
      .NRES  (2)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .fence_i(fence_i),
      .alloc_valid(alloc_valid),
      .alloc_line(alloc_line),
      .alloc_set(alloc_set),
      .alloc_way(alloc_way),
      .alloc_demand(alloc_demand),
      .alloc_pf(alloc_pf),
      .alloc_priv(priv != PRIV_U),
      .free_any(free_any),
      .free_id(free_id),
      .pf_cnt(pf_cnt),
      .m_line(m_line),
      .m_hit(m_hit),
      .m_id(m_id),
      .m_stale(m_stale),
      .mg_valid(mg_valid),
      .mg_id(mg_id),
      .hold(hold_fill),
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

  wh_icache_axi #(
      .MSHRS(MSHRS),
      .LINE_W(LINE_W),
      .axi_ar_t(axi_ar_t),
      .axi_r_t(axi_r_t)
  ) u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .ar_pend(ar_pend),
      .ar_demand(ar_demand),
      .ar_line(ar_line),
      .ar_priv(ar_priv),
      .outstanding(outstanding),
      .ar_load(ar_load),
      .ar_load_id(ar_load_id),
      .ar_fire(ar_fire),
      .ar_fire_id(ar_fire_id),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_ar(m_axi_ar),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_r(m_axi_r),
      .beat_valid(beat_valid),
      .beat_id(beat_id),
      .beat_data(beat_data),
      .beat_err(beat_err),
      .beat_last(beat_last)
  );

  // A fill the run-ahead path allocated counts as a prefetch when its address
  // is sent.
  assign ev_pf_issued  = ar_fire && ar_ahead[ar_fire_id];
  assign cgp_ev.issued = ar_fire && ar_pf[ar_fire_id];
  assign cgp_ev.used   = cgp_used || cgp_merged;
  assign cgp_ev.unused = cgp_unused;

  // A demand miss that merges into a call-graph fill already sent on AR
  // counts as a use, because the prefetch came first and its line will be
  // installed as a demand fill without the call-graph bit. The sent bit is
  // cleared when the next address is loaded for the MSHR.
  logic [MSHRS-1:0] cgp_sent_q;
  logic [NLINE-1:0] merge_cgp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cgp_sent_q <= '0;
    end else begin
      if (ar_load) begin
        cgp_sent_q[ar_load_id] <= 1'b0;
      end
      if (cgp_ev.issued) begin
        cgp_sent_q[ar_fire_id] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NLINE; l++) begin
      merge_cgp[l] = mg_valid[l] && ar_pf[mg_id[l]] && cgp_sent_q[mg_id[l]] && !ar_pend[mg_id[l]];
    end
  end

  assign cgp_merged = |merge_cgp;

  // ---------------------------------------------------------------------------
  // ERROR EVENTS
  // ---------------------------------------------------------------------------
  // A demand that merges in the cycle its fill ends still makes it a demand fill.
  wh_err_t [NEV-1:0] ev;
  logic bus_demand;
  logic overflow;

  assign bus_demand = done_demand
                   || (mg_valid[LA] && mg_id[LA] == done_id)
                   || (mg_valid[LB] && mg_id[LB] == done_id)
                   || merge_done;

  always_comb begin
    ev = '0;
    ev[EV_TAG_A].valid = tag_err[LA];
    ev[EV_TAG_A].kind = ERR_IC_TAG_PARITY;
    ev[EV_TAG_A].addr = {f2_line[LA], {LINE_OFF_W{1'b0}}};
    ev[EV_TAG_B].valid = tag_err[LB];
    ev[EV_TAG_B].kind = ERR_IC_TAG_PARITY;
    ev[EV_TAG_B].addr = {f2_line[LB], {LINE_OFF_W{1'b0}}};
    ev[EV_DATA_A].valid = dpar[LA];
    ev[EV_DATA_A].kind = ERR_IC_DATA_PARITY;
    ev[EV_DATA_A].addr = {f2_line[LA], {LINE_OFF_W{1'b0}}};
    ev[EV_DATA_B].valid = dpar[LB];
    ev[EV_DATA_B].kind = ERR_IC_DATA_PARITY;
    ev[EV_DATA_B].addr = {f2_line[LB], {LINE_OFF_W{1'b0}}};
    ev[EV_BUS].valid = done_valid && done_err;
    ev[EV_BUS].kind = (bus_demand && !done_stale) ? ERR_DEMAND_BUS : ERR_PREFETCH_BUS;
    ev[EV_BUS].addr = {fill_line, {LINE_OFF_W{1'b0}}};
  end

  wh_icache_err #(
      .NIN  (NEV),
      .DEPTH(8)
  ) u_err (
      .clk(clk),
      .rst_n(rst_n),
      .ev(ev),
      .err(err),
      .overflow(overflow)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  initial begin
    assert (SET_W + LINE_OFF_W <= PAGE_OFF_W + 1)
    else $error("index may reach at most one bit above the page offset");
    assert (CFG.pf_mshr_cap <= CFG.mshrs)
    else $error("prefetch cap above the MSHR count");
  end

  a_fill_reserved_way :
  assert property (@(posedge clk) disable iff (in_reset)
    fill_wr |-> outstanding[beat_id] && fill_way == u_mshr.way_q[beat_id]
                && fill_set == u_mshr.set_q[beat_id]);
  a_inval_no_pile_up :
  assert property (@(posedge clk) disable iff (in_reset) inv_pend_q |-> inv_lost == '0);
  a_cgp_issue_is_prefetch :
  assert property (@(posedge clk) disable iff (in_reset) cgp_ev.issued |-> ev_pf_issued);
  a_drop_carry :
  assert property (@(posedge clk) disable iff (in_reset)
    32'(drop_sum) - 32'(drop_out) < 2 ** CARRY_W);
  a_err_overflow :
  assert property (@(posedge clk) disable iff (in_reset) !overflow);

  // A reserved victim is invalid from the next cycle on, so neither a lookup
  // nor a probe finds it while its way is refilled.
  logic res_valid_q;
  logic [SET_W-1:0] res_set_q;
  logic [WAY_W-1:0] res_way_q;

  always_ff @(posedge clk) begin
    res_valid_q <= alloc_valid;
    res_set_q   <= alloc_set;
    res_way_q   <= alloc_way;
  end

  a_victim_cleared :
  assert property (@(posedge clk) disable iff (in_reset)
    res_valid_q |-> !u_valid.valid_q[res_set_q][res_way_q]);

  // A line found in two ways is gone from every one of them a cycle later, so
  // the set holds at most the one copy its refill brings.
  for (genvar l = 0; l < NLINE; l++) begin : g_multi_gone
    logic [SET_W-1:0] set_q;
    logic [ WAYS-1:0] ways_q;

    always_ff @(posedge clk) begin
      set_q  <= f2_set[l];
      ways_q <= u_f2.match[l];
    end

    a_multi_cleared :
    assert property (@(posedge clk) disable iff (in_reset)
      u_f2.eval && u_f2.act[l] && u_f2.multi[l] |=> (u_valid.valid_q[set_q] & ways_q) == '0);
  end
`endif

endmodule
