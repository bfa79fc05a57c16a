// Instruction cache: F0 to F2 lookup pipeline, fill MSHRs, AXI fill port and run-ahead path.
module wh_icache
  import wh_pkg::*;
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
    input wh_line_req_t cgp_req,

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
    output logic ev_pf_dropped,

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
  localparam int unsigned HALF_BYTES = LINE_BYTES / 2;
  localparam int unsigned HALF_W = 256;
  localparam int unsigned END_W = LINE_OFF_W + 1;
  localparam int unsigned NLINE = 2;  // line A, and line B of a crossing block
  localparam int unsigned LA = 0;
  localparam int unsigned LB = 1;

  // Valid-row read ports
  localparam int unsigned VR_A = 0;
  localparam int unsigned VR_B = 1;
  localparam int unsigned VR_PROBE = 2;
  localparam int unsigned VR_VIC_DM = 3;
  localparam int unsigned VR_VIC_PF = 4;
  localparam int unsigned VR_F2_A = 5;
  localparam int unsigned VR_F2_B = 6;
  localparam int unsigned NVR = 7;

  // Error-queue inputs
  localparam int unsigned EV_TAG_A = 0;
  localparam int unsigned EV_TAG_B = 1;
  localparam int unsigned EV_DATA_A = 2;
  localparam int unsigned EV_DATA_B = 3;
  localparam int unsigned EV_BUS = 4;
  localparam int unsigned NEV = 5;

  typedef enum logic [1:0] {
    XL_OK,     // PA known
    XL_FAULT,  // translation fault, no lookup needed
    XL_MISS,   // no entry, look up again
    XL_WAIT    // lookup sent, response in this cycle
  } xl_state_e;

  // Block geometry: which halves of which lines a block touches.
  typedef struct packed {
    logic use_a_lo;
    logic use_a_hi;
    logic use_b;
  } geom_t;

  function automatic geom_t block_geom(logic [LINE_OFF_W-1:0] off, logic [BLOCK_OFF_W-1:0] len);
    geom_t g;
    logic [END_W-1:0] last_end;
    last_end = END_W'(off) + END_W'(len);
    g.use_a_lo = !off[LINE_OFF_W-1];
    g.use_a_hi = off[LINE_OFF_W-1] || (last_end > END_W'(HALF_BYTES));
    g.use_b = last_end > END_W'(LINE_BYTES);
    return g;
  endfunction

  // Lookup result that does not depend on the block length, so that an
  // override can be judged against it.
  typedef struct packed {
    logic a_hit;
    logic b_hit;
    logic bad_lo;  // lower half read (line A, or line B for an upper start)
    logic bad_hi;  // upper half of line A
  } look_t;

  // True when every line the block needs hit without a parity error or has
  // already failed on the bus.
  function automatic logic block_ok(geom_t g, logic [1:0] fault, look_t s);
    logic a_ok;
    logic b_ok;
    a_ok = fault[0] || (s.a_hit && !(g.use_a_lo && s.bad_lo) && !(g.use_a_hi && s.bad_hi));
    b_ok = !g.use_b || fault[1] || (s.b_hit && !s.bad_lo);
    return a_ok && b_ok;
  endfunction

  logic flush_hit_all;
  assign flush_hit_all = flush.valid && flush.all;

  function automatic logic flushed(logic all_now, logic valid_now, wh_ftq_ptr_t first,
                                   wh_ftq_ptr_t p);
    return all_now || (valid_now && !ftq_older(p, first));
  endfunction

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

  // MSHRs
  logic alloc_valid;
  logic [LINE_W-1:0] alloc_line;
  logic [SET_W-1:0] alloc_set;
  logic [WAY_W-1:0] alloc_way;
  logic alloc_demand;
  logic alloc_pf;
  logic free_any;
  logic [ID_W-1:0] free_id;
  logic [CNT_W-1:0] free_cnt;
  logic [CNT_W-1:0] pf_cnt;
  logic [2:0][LINE_W-1:0] m_line;
  logic [2:0] m_hit;
  logic [2:0][ID_W-1:0] m_id;
  logic [2:0] m_stale;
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
  logic fill_clr;
  logic fill_ins;
  logic [LINE_W-1:0] fill_line;
  logic fill_pref;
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
  logic [2:0] touch_valid;
  logic [2:0][SET_W-1:0] touch_set;
  logic [2:0][WAY_W-1:0] touch_way;

  // Run-ahead path
  logic [SET_W-1:0] pr_set;
  logic [WAYS-1:0] pr_re;
  logic [WAYS-1:0][TAG_W-1:0] pr_tag;
  logic [WAYS-1:0] pr_perr;
  logic pf_alloc_req;
  logic [LINE_W-1:0] pf_alloc_line;
  logic pf_alloc_pf;
  logic pf_alloc_grant;
  logic pf_dropped;
  logic [SET_W-1:0] pf_vic_set;

  // Lookup read port
  logic rp_issue;
  logic rp_replay;
  logic rp_spec;
  logic [VA_W-1:0] rp_start;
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
  logic bad_lo;
  logic bad_hi;


  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  logic f1_valid_q;
  logic f1_first_q;
  wh_ftq_ptr_t f1_ptr_q;
  wh_block_t f1_block_q;
  geom_t f1_geom_q;
  wh_xlate_t f1_xl_q;
  logic f1_move;
  logic f1_kill;
  logic f0_fire;
  logic f0_take;

  // Holding slot: a block that read the RAMs while F2 stayed, so it reads
  // again before it enters F2.
  logic h_valid_q;
  wh_ftq_ptr_t h_ptr_q;
  wh_block_t h_block_q;
  geom_t h_geom_q;
  xl_state_e h_xl_q;
  logic [TAG_W-1:0] h_pa_tag_q;
  wh_exc_e h_xl_cause_q;
  logic h_load;
  logic h_kill;

  logic f2_valid_q;
  wh_ftq_ptr_t f2_ptr_q;
  wh_block_t f2_block_q;
  geom_t f2_geom_q;
  xl_state_e f2_xl_q;
  wh_exc_e f2_xl_cause_q;
  logic [TAG_W-1:0] f2_pa_tag_q;
  logic f2_look_q;  // the RAM words of this block are on the read ports
  logic f2_ready_q;  // the packet waits in the capture register
  logic f2_replay_q;
  logic [WAYS-1:0] f2_vsnap_a_q;
  logic [WAYS-1:0] f2_vsnap_b_q;
  logic [NLINE-1:0] f2_sstale_q;
  logic [NLINE-1:0] f2_fault_q;
  logic [NLINE-1:0] f2_wait_q;
  logic [NLINE-1:0][ID_W-1:0] f2_wait_id_q;
  logic [NLINE-1:0] f2_retry_q;
  logic [NLINE-1:0] f2_counted_q;  // demand miss already counted for the line
  logic [NLINE-1:0] f2_hold_q;  // the MSHR that filled the line keeps its way
  logic [NLINE-1:0][ID_W-1:0] f2_hold_id_q;
  logic f2_starved_q;  // a demand miss found no MSHR or way and waits for one
  logic [MAX_PARCELS-1:0][15:0] f2_parcels_q;
  look_t f2_stat_q;
  logic f2_fire;
  logic f2_kill;
  logic f2_free;
  logic f2_dm_retry;
  logic dm_f2_q;

  // ---------------------------------------------------------------------------
  // OVERRIDE MATCH
  // ---------------------------------------------------------------------------
  // An override rewrites its block wherever the block is in flight, including
  // a block F0 takes in the same cycle. The start stays the same, so only the
  // geometry is computed again.
  geom_t ovr_geom;
  logic ovr_f0;
  logic ovr_f1;
  logic ovr_h;
  logic ovr_f2;

  assign ovr_geom = block_geom(ovr_block.start[LINE_OFF_W-1:0], ovr_block.len);
  assign ovr_f0 = ovr_valid && (fetch_ptr == ovr_ptr);
  assign ovr_f1 = ovr_valid && f1_valid_q && (f1_ptr_q == ovr_ptr);
  assign ovr_h = ovr_valid && h_valid_q && (h_ptr_q == ovr_ptr);
  assign ovr_f2 = ovr_valid && f2_valid_q && (f2_ptr_q == ovr_ptr);

  // ---------------------------------------------------------------------------
  // F0: TAKE A BLOCK, ITLB LOOKUP
  // ---------------------------------------------------------------------------
  // A held block whose translation missed owns the ITLB port once the walk is
  // over; the FTQ waits for that cycle.
  assign f2_dm_retry = f2_valid_q && (f2_xl_q == XL_MISS) && !itlb_walk_busy;
  assign itlb_dm_req_valid = f2_dm_retry || fetch_valid;
  assign itlb_dm_req_va = f2_dm_retry ? f2_block_q.start : fetch_block.start;
  assign itlb_dm_req_hi_fault = f2_dm_retry ? f2_block_q.hi_fault : fetch_block.hi_fault;

  assign fetch_ready = (!f1_valid_q || f1_move) && !f2_dm_retry;
  assign f0_fire = fetch_valid && fetch_ready;
  assign f0_take = f0_fire && !flushed(flush_hit_all, flush.valid, flush.ptr, fetch_ptr);

  // ---------------------------------------------------------------------------
  // READ PORT
  // ---------------------------------------------------------------------------
  // A replay of the F2 block goes first. Otherwise the next block (the
  // holding slot, else F1) reads whenever F2 is empty or may leave in this
  // cycle, before the compare tells whether it does. Only registered state
  // decides this, so neither the tag compare nor fpkt_ready reaches the RAM
  // enables or fetch_ready. F2 copies its packet into the capture register
  // in every lookup cycle, so the next read never overwrites words it needs.
  logic f2_may_leave;

  assign f2_may_leave = !f2_valid_q || f2_look_q || f2_ready_q || (f2_xl_q == XL_FAULT);
  assign rp_replay = f2_replay_q;
  assign rp_spec = !f2_replay_q && f2_may_leave && (h_valid_q || f1_valid_q);
  assign rp_issue = rp_replay || rp_spec;
  assign f1_move = rp_spec && !h_valid_q;

  // The halves read cover 34 bytes from any start, so the words read serve
  // the block whatever length an override gives it.
  assign rp_start = rp_replay ? f2_block_q.start : (h_valid_q ? h_block_q.start : f1_block_q.start);
  assign rp_upper = rp_start[LINE_OFF_W-1];
  assign rp_set_a = rp_start[LINE_OFF_W+:SET_W];
  assign rp_set_b = rp_set_a + SET_W'(1);
  assign rp_skip_a = rp_replay && f2_fault_q[LA];
  assign rp_skip_b = rp_replay && f2_fault_q[LB];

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
      .pr_set(pr_set),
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
  // F1: TRANSLATION CAPTURE
  // ---------------------------------------------------------------------------
  // The response to the F0 lookup is valid in the block's first F1 cycle only.
  wh_xlate_t f1_xl;
  xl_state_e f1_xl_state;
  wh_block_t f1_block_eff;
  geom_t f1_geom_eff;

  assign f1_xl = f1_first_q ? itlb_dm_rsp : f1_xl_q;
  assign f1_kill = flushed(flush_hit_all, flush.valid, flush.ptr, f1_ptr_q);
  assign f1_block_eff = ovr_f1 ? ovr_block : f1_block_q;
  assign f1_geom_eff = ovr_f1 ? ovr_geom : f1_geom_q;

  always_comb begin
    if (f1_xl.hit && !f1_xl.miss && !f1_xl.fault) begin
      f1_xl_state = XL_OK;
    end else if (f1_xl.hit && !f1_xl.miss) begin
      f1_xl_state = XL_FAULT;
    end else begin
      f1_xl_state = XL_MISS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
      f1_first_q <= 1'b0;
      dm_f2_q <= 1'b0;
    end else begin
      dm_f2_q <= f2_dm_retry;
      if (f0_take) begin
        f1_valid_q <= 1'b1;
        f1_first_q <= 1'b1;
      end else begin
        f1_first_q <= 1'b0;
        if (f1_move || f1_kill) begin
          f1_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (f0_take) begin
      f1_ptr_q <= fetch_ptr;
      if (ovr_f0) begin
        f1_block_q <= ovr_block;
        f1_geom_q  <= ovr_geom;
      end else begin
        f1_block_q <= fetch_block;
        f1_geom_q  <= block_geom(fetch_block.start[LINE_OFF_W-1:0], fetch_block.len);
      end
    end else if (ovr_f1) begin
      f1_block_q <= ovr_block;
      f1_geom_q  <= ovr_geom;
    end
    if (f1_first_q) begin
      f1_xl_q <= itlb_dm_rsp;
    end
  end

  // ---------------------------------------------------------------------------
  // HOLDING SLOT
  // ---------------------------------------------------------------------------
  wh_block_t h_block_eff;
  geom_t h_geom_eff;

  assign h_kill = flushed(flush_hit_all, flush.valid, flush.ptr, h_ptr_q);
  assign h_block_eff = ovr_h ? ovr_block : h_block_q;
  assign h_geom_eff = ovr_h ? ovr_geom : h_geom_q;

  // ---------------------------------------------------------------------------
  // F2 ENTRY
  // ---------------------------------------------------------------------------
  // The block that read this cycle enters F2 when F2 empties, else a block
  // from F1 waits in the holding slot.
  logic n_kill;
  logic n_enter;
  wh_ftq_ptr_t n_ptr;
  wh_block_t n_block;
  geom_t n_geom;
  xl_state_e n_xl;
  logic [TAG_W-1:0] n_pa_tag;
  wh_exc_e n_xl_cause;

  assign n_kill = h_valid_q ? h_kill : f1_kill;
  assign n_enter = rp_spec && f2_free && !n_kill;
  assign h_load = f1_move && !f1_kill && !f2_free;
  assign n_ptr = h_valid_q ? h_ptr_q : f1_ptr_q;
  assign n_block = h_valid_q ? h_block_eff : f1_block_eff;
  assign n_geom = h_valid_q ? h_geom_eff : f1_geom_eff;
  assign n_xl = h_valid_q ? h_xl_q : f1_xl_state;
  assign n_pa_tag = h_valid_q ? h_pa_tag_q : f1_xl.pa[PA_W-1:PAGE_OFF_W];
  assign n_xl_cause = h_valid_q ? h_xl_cause_q : f1_xl.cause;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid_q <= 1'b0;
      h_xl_q <= XL_OK;
    end else if (h_load) begin
      h_valid_q <= 1'b1;
      h_xl_q <= f1_xl_state;
    end else if (h_kill || n_enter) begin
      h_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (h_load) begin
      h_ptr_q <= f1_ptr_q;
      h_block_q <= f1_block_eff;
      h_geom_q <= f1_geom_eff;
      h_pa_tag_q <= f1_xl.pa[PA_W-1:PAGE_OFF_W];
      h_xl_cause_q <= f1_xl.cause;
    end else if (ovr_h) begin
      h_block_q <= ovr_block;
      h_geom_q  <= ovr_geom;
    end
  end

  // ---------------------------------------------------------------------------
  // F2: COMPARE, SELECT, CHECK
  // ---------------------------------------------------------------------------
  logic [NLINE-1:0][LINE_W-1:0] f2_line;
  logic [NLINE-1:0][SET_W-1:0] f2_set;
  logic [NLINE-1:0] f2_need;
  logic xl_fault;
  logic xl_ok;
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
      .hit_a(hit[LA]),
      .hit_b(hit[LB]),
      .tperr_a(tperr[LA]),
      .tperr_b(tperr[LB]),
      .bad_lo(bad_lo),
      .bad_hi(bad_hi),
      .parcels(parcels)
  );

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
  logic [NLINE-1:0] dpar;
  logic [NLINE-1:0] done_match;
  logic [NLINE-1:0] want_alloc;
  logic [NLINE-1:0] dm_event;
  logic eval_ok;
  logic alloc_line_b;
  logic f2_alloc;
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
  assign f2_alloc = (want_alloc[LA] || want_alloc[LB]) && free_any && vic_found[0];

  // Victim port 0 serves the demand line being allocated.
  assign vic_set[0] = alloc_line_b ? f2_set[LB] : f2_set[LA];
  assign rs_set[0] = vic_set[0];
  assign vr_set[VR_VIC_DM] = vic_set[0];
  assign vic_allow[0] = ~rs_mask[0];
  assign vic_valid[0] = vr_valid[VR_VIC_DM];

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
      if (hold_fill && nx_wake[l]) begin
        f2_hold_id_q[l] <= done_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // F2: PACKET
  // ---------------------------------------------------------------------------
  // Offset of line B's first byte in the block (64 minus the start offset)
  logic [BLOCK_OFF_W-1:0] b_off;

  // An override of the F2 block holds its packet for a cycle, so that it
  // leaves with the new block.
  assign b_off = BLOCK_OFF_W'(0) - BLOCK_OFF_W'(f2_block_q.start[LINE_OFF_W-1:0]);
  assign fpkt_valid = f2_valid_q && !ovr_f2
                   && (xl_fault || (xl_ok && ((f2_look_q && eval_ok) || f2_ready_q)));
  assign f2_fire = fpkt_valid && fpkt_ready;
  assign f2_kill = flushed(flush_hit_all, flush.valid, flush.ptr, f2_ptr_q);
  assign f2_free = !f2_valid_q || f2_fire || f2_kill;

  always_comb begin
    fpkt = '0;
    fpkt.ptr = f2_ptr_q;
    fpkt.block = f2_block_q;
    fpkt.parcels = f2_look_q ? parcels : f2_parcels_q;
    if (xl_fault) begin
      fpkt.fault_valid = 1'b1;
      fpkt.fault_cause = f2_xl_cause_q;
      fpkt.fault_off   = '0;
    end else if (f2_fault_q[LA]) begin
      fpkt.fault_valid = 1'b1;
      fpkt.fault_cause = EXC_INSTR_ACCESS;
      fpkt.fault_off   = '0;
    end else if (f2_fault_q[LB] && f2_geom_q.use_b) begin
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
  // length against the lookup result: the packet leaves in the next cycle
  // when every line the new block needs hit, else the block reads again and
  // goes through miss handling with its new length.
  logic ovr_judge;
  logic ovr_ok;

  assign ovr_judge = ovr_f2 && xl_ok && (f2_look_q || f2_ready_q);
  assign ovr_ok = block_ok(ovr_geom, f2_fault_q, look_cur);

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

  always_ff @(posedge clk) begin
    if (n_enter) begin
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
    if (n_enter || !f2_free) begin
      f2_wait_id_q <= n_enter ? '0 : nx_wait_id;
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
  // hit ways.
  logic [NLINE-1:0][WAY_W-1:0] hit_way;
  logic use_now;

  assign use_now = eval && eval_ok && !f2_kill;

  always_comb begin
    for (int l = 0; l < NLINE; l++) begin
      hit_way[l] = '0;
      for (int w = 0; w < WAYS; w++) begin
        if (hit[l][w]) begin
          hit_way[l] = WAY_W'(w);
        end
      end
      inv_set[l]  = f2_set[l];
      inv_mask[l] = '0;
      if (eval && act[l]) begin
        inv_mask[l] = tperr[l] | (dpar[l] ? hit[l] : '0);
      end
      use_set[l]  = f2_set[l];
      use_mask[l] = (use_now && act[l]) ? hit[l] : '0;
    end
  end

  assign vr_set[VR_F2_A] = f2_set[LA];
  assign vr_set[VR_F2_B] = f2_set[LB];
  // A prefetched line taking its first demand hit counts as a used prefetch.
  assign ev_pf_used = |(use_mask[LA] & vr_pref[VR_F2_A]) || |(use_mask[LB] & vr_pref[VR_F2_B]);

  assign touch_valid[0] = fill_ins;
  assign touch_set[0] = fill_set;
  assign touch_way[0] = fill_way;
  assign touch_valid[1] = |use_mask[LA];
  assign touch_set[1] = f2_set[LA];
  assign touch_way[1] = hit_way[LA];
  assign touch_valid[2] = |use_mask[LB];
  assign touch_set[2] = f2_set[LB];
  assign touch_way[2] = hit_way[LB];

  wh_icache_valid #(
      .WAYS(WAYS),
      .SETS(SETS),
      .NRD (NVR),
      .NINV(NLINE)
  ) u_valid (
      .clk(clk),
      .rst_n(rst_n),
      .fence_i(fence_i),
      .rd_set(vr_set),
      .rd_valid(vr_valid),
      .rd_pref(vr_pref),
      .clr_valid(fill_clr),
      .clr_set(fill_set),
      .clr_way(fill_way),
      .ins_valid(fill_ins),
      .ins_set(fill_set),
      .ins_way(fill_way),
      .ins_pref(fill_pref),
      .inv_set(inv_set),
      .inv_mask(inv_mask),
      .use_set(use_set),
      .use_mask(use_mask)
  );

  wh_icache_plru #(
      .WAYS  (WAYS),
      .SETS  (SETS),
      .NTOUCH(3),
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
  assign vr_set[VR_PROBE] = pr_set;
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
      .pr_set(pr_set),
      .pr_re(pr_re),
      .pr_valid_row(vr_valid[VR_PROBE]),
      .pr_tag(pr_tag),
      .pr_perr(pr_perr),
      .ins_valid(fill_ins),
      .ins_set(fill_set),
      .dm_starved(f2_starved_q),
      .free_any(free_any),
      .free_cnt(free_cnt),
      .pf_cnt(pf_cnt),
      .m_line(m_line[2]),
      .m_hit(m_hit[2]),
      .vic_set(pf_vic_set),
      .vic_found(vic_found[1]),
      .alloc_req(pf_alloc_req),
      .alloc_line(pf_alloc_line),
      .alloc_pf(pf_alloc_pf),
      .alloc_grant(pf_alloc_grant),
      .dropped(pf_dropped)
  );

  assign ev_pf_dropped = pf_dropped;
  assign uc_inval = '0;
  assign cgp_ev = '0;

  // ---------------------------------------------------------------------------
  // MSHRS AND FILL PORT
  // ---------------------------------------------------------------------------
  // A demand miss takes the allocation port ahead of the run-ahead path.
  assign pf_alloc_grant = pf_alloc_req && !f2_alloc;
  assign alloc_valid = f2_alloc || pf_alloc_grant;
  assign alloc_line = f2_alloc ? f2_line[alloc_line_b] : pf_alloc_line;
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
      .free_cnt(free_cnt),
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
      .fill_clr(fill_clr),
      .fill_ins(fill_ins),
      .fill_line(fill_line),
      .fill_pref(fill_pref),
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
  assign ev_pf_issued = ar_fire && ar_ahead[ar_fire_id];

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
                   || (eval && |(miss & done_match & m_hit[NLINE-1:0]));

  always_comb begin
    ev = '0;
    ev[EV_TAG_A].valid = eval && act[LA] && |tperr[LA];
    ev[EV_TAG_A].kind = ERR_IC_TAG_PARITY;
    ev[EV_TAG_A].addr = {f2_line[LA], {LINE_OFF_W{1'b0}}};
    ev[EV_TAG_B].valid = eval && act[LB] && |tperr[LB];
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

  a_fpkt_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    fpkt_valid && !fpkt_ready && !f2_kill |=> ovr_f2 || (fpkt_valid && $stable(
      fpkt
  )));
  a_one_hit_a :
  assert property (@(posedge clk) disable iff (in_reset) eval |-> $onehot0(hit[LA]));
  a_one_hit_b :
  assert property (@(posedge clk) disable iff (in_reset) eval |-> $onehot0(hit[LB]));
  a_xlate_exclusive :
  assert property (@(posedge clk) disable iff (in_reset)
    f1_first_q |-> !(itlb_dm_rsp.hit && itlb_dm_rsp.miss));
  a_fetch_into_f1 :
  assert property (@(posedge clk) disable iff (in_reset) f0_take |=> f1_valid_q && f1_first_q);
  a_port_owner :
  assert property (@(posedge clk) disable iff (in_reset) f2_dm_retry |-> !f0_fire);
  a_replay_held :
  assert property (@(posedge clk) disable iff (in_reset) rp_replay |-> f2_valid_q && !f1_move);
  a_fill_reserved_way :
  assert property (@(posedge clk) disable iff (in_reset)
    fill_wr |-> outstanding[beat_id] && fill_way == u_mshr.way_q[beat_id]
                && fill_set == u_mshr.set_q[beat_id]);
  a_ovr_no_packet :
  assert property (@(posedge clk) disable iff (in_reset) ovr_f2 |-> !fpkt_valid);
  a_ovr_one_copy :
  assert property (@(posedge clk) disable iff (in_reset) ovr_valid |-> $onehot0(
      {ovr_f0 && f0_take, ovr_f1, ovr_h, ovr_f2}
  ));
  a_ovr_same_start_f0 :
  assert property (@(posedge clk) disable iff (in_reset)
    ovr_f0 && f0_take |-> ovr_block.start == fetch_block.start
                          && ovr_block.hi_fault == fetch_block.hi_fault);
  a_ovr_same_start_f1 :
  assert property (@(posedge clk) disable iff (in_reset)
    ovr_f1 |-> ovr_block.start == f1_block_q.start && ovr_block.hi_fault == f1_block_q.hi_fault);
  a_ovr_same_start_h :
  assert property (@(posedge clk) disable iff (in_reset)
    ovr_h |-> ovr_block.start == h_block_q.start && ovr_block.hi_fault == h_block_q.hi_fault);
  a_ovr_same_start_f2 :
  assert property (@(posedge clk) disable iff (in_reset)
    ovr_f2 |-> ovr_block.start == f2_block_q.start && ovr_block.hi_fault == f2_block_q.hi_fault);
  a_hold_behind_f2 :
  assert property (@(posedge clk) disable iff (in_reset) h_valid_q |-> f2_valid_q);
  a_hold_older_than_f1 :
  assert property (@(posedge clk) disable iff (in_reset) h_valid_q && f1_valid_q |-> ftq_older(
      h_ptr_q, f1_ptr_q
  ));
  a_ovr_in_page :
  assert property (@(posedge clk) disable iff (in_reset)
    ovr_valid |-> (13'(ovr_block.start[PAGE_OFF_W-1:0]) + 13'(ovr_block.len)) <= 13'(4096));
  a_block_in_page :
  assert property (@(posedge clk) disable iff (in_reset)
    f0_take |-> (13'(fetch_block.start[PAGE_OFF_W-1:0]) + 13'(fetch_block.len)) <= 13'(4096));
  a_hold_one_line :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(nx_wake & {NLINE{done_valid}}));
  a_hold_distinct :
  assert property (@(posedge clk) disable iff (in_reset)
    &f2_hold_q |-> f2_hold_id_q[LA] != f2_hold_id_q[LB]);
  a_hold_in_f2 :
  assert property (@(posedge clk) disable iff (in_reset) f2_hold_q != '0 |-> f2_valid_q);
  a_err_overflow :
  assert property (@(posedge clk) disable iff (in_reset) !overflow);
`endif

endmodule
