// I-cache run-ahead and prefetch path: recent-request filter, ITLB prefetch port, probe tags, MSHR match.
module wh_icache_prefetch
  import wh_pkg::*;
#(
    parameter int unsigned WAYS = 8,
    parameter int unsigned SETS = 128,
    parameter int unsigned MSHRS = 16,
    parameter int unsigned PF_CAP = 8,
    parameter int unsigned FILTER_ENTRIES = 8,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TAG_W = PA_W - PAGE_OFF_W,
    localparam int unsigned LINE_W = PA_W - LINE_OFF_W,
    localparam int unsigned VLINE_W = VA_W - LINE_OFF_W,
    localparam int unsigned CNT_W = $clog2(MSHRS + 1),
    localparam int unsigned FPTR_W = (FILTER_ENTRIES > 1) ? $clog2(FILTER_ENTRIES) : 1,
    localparam int unsigned CAP_W = 5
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
    input wh_line_req_t cgp_req,

    // ITLB prefetch port
    output logic itlb_pf_req_valid,
    output logic [VA_W-1:0] itlb_pf_req_va,
    // The cause of a dropped prefetch is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_xlate_t itlb_pf_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Probe tags and valid row
    output logic [SET_W-1:0] pr_set,
    output logic [WAYS-1:0] pr_re,
    input logic [WAYS-1:0] pr_valid_row,
    input logic [WAYS-1:0][TAG_W-1:0] pr_tag,
    input logic [WAYS-1:0] pr_perr,

    // Installs seen while a probe result is in flight
    input logic ins_valid,
    input logic [SET_W-1:0] ins_set,

    // A demand miss waiting for an MSHR goes first.
    input logic dm_starved,

    // MSHR state
    input logic free_any,
    input logic [CNT_W-1:0] free_cnt,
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

    // Requests dropped before allocation in this cycle, one per stage
    output logic [1:0] dropped
);

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  logic r1_valid_q;
  logic r1_pf_q;
  logic r1_stale_q;
  logic [SET_W-1:0] r1_set_q;
  logic [WAYS-1:0] r1_vsnap_q;

  logic r2_valid_q;
  logic r2_pf_q;
  logic r2_stale_q;
  logic [SET_W-1:0] r2_set_q;
  logic [LINE_W-1:0] r2_line_q;

  // ---------------------------------------------------------------------------
  // R0: ACCEPT AND FILTER
  // ---------------------------------------------------------------------------
  // A request is taken only when a free MSHR is left for every request
  // already in flight, so the stages never stall.
  logic [CNT_W-1:0] inflight;
  logic [CNT_W-1:0] inflight_pf;
  logic dm_credit;
  logic pf_credit;
  logic take;
  wh_line_req_t req;

  // Settings above the configured cap saturate.
  logic [CNT_W-1:0] cap;

  assign cap = (32'(pf_cap) > PF_CAP) ? CNT_W'(PF_CAP) : CNT_W'(pf_cap);
  assign inflight = CNT_W'(r1_valid_q) + CNT_W'(r2_valid_q);
  assign inflight_pf = CNT_W'(r1_valid_q && r1_pf_q) + CNT_W'(r2_valid_q && r2_pf_q);
  assign dm_credit = (free_cnt > inflight) && !dm_starved;
  assign pf_credit = dm_credit && ({1'b0, pf_cnt} + {1'b0, inflight_pf} < {1'b0, cap});

  // Run-ahead and the call-graph port take turns when both can go. A
  // call-graph request that the cap holds back leaves the turn with run-ahead.
  logic ra_credit;
  logic cgp_credit;
  logic pick_cgp;
  logic cgp_turn_q;

  assign ra_credit = ra_req.prefetch ? pf_credit : dm_credit;
  assign cgp_credit = cgp_req.prefetch ? pf_credit : dm_credit;
  assign pick_cgp = cgp_valid && cgp_credit && (!ra_valid || !ra_credit || cgp_turn_q);
  assign ra_ready = ra_credit && !pick_cgp;
  assign cgp_ready = cgp_credit && (!ra_valid || !ra_credit || cgp_turn_q);
  assign take = (ra_valid && ra_ready) || (cgp_valid && cgp_ready);
  assign req = pick_cgp ? cgp_req : ra_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cgp_turn_q <= 1'b0;
    end else if (ra_valid && ra_ready && cgp_valid && cgp_credit) begin
      cgp_turn_q <= 1'b1;
    end else if (pick_cgp && ra_valid && ra_credit) begin
      cgp_turn_q <= 1'b0;
    end
  end

  // Recent-request filter
  logic [FILTER_ENTRIES-1:0] flt_valid_q;
  logic [FILTER_ENTRIES-1:0][VLINE_W-1:0] flt_line_q;
  logic [FPTR_W-1:0] flt_ptr_q;
  logic flt_hit;
  logic flt_hit_ra;
  logic flt_hit_cgp;
  logic [VLINE_W-1:0] req_line;

  assign req_line = req.va[VA_W-1:LINE_OFF_W];

  // Both requests are compared and the pick chooses the result, which keeps
  // the request mux off the input-to-output path into the ITLB port.
  always_comb begin
    flt_hit_ra  = 1'b0;
    flt_hit_cgp = 1'b0;
    for (int i = 0; i < FILTER_ENTRIES; i++) begin
      if (flt_valid_q[i] && flt_line_q[i] == ra_req.va[VA_W-1:LINE_OFF_W]) begin
        flt_hit_ra = 1'b1;
      end
      if (flt_valid_q[i] && flt_line_q[i] == cgp_req.va[VA_W-1:LINE_OFF_W]) begin
        flt_hit_cgp = 1'b1;
      end
    end
  end

  assign flt_hit = pick_cgp ? flt_hit_cgp : flt_hit_ra;

  logic go;
  // Requests in flight at a backend flush are dropped, because their fill
  // would carry the privilege of the new path.
  assign go = take && !flt_hit && !fence_i && !kill;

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
      flt_line_q[flt_ptr_q] <= req_line;
    end
  end

  // Translation and probe read
  assign itlb_pf_req_valid = go;
  assign itlb_pf_req_va = {req_line, {LINE_OFF_W{1'b0}}};
  assign pr_set = req.va[LINE_OFF_W+:SET_W];
  assign pr_re = go ? pr_valid_row : '0;

  // ---------------------------------------------------------------------------
  // R1: TRANSLATION AND PROBE COMPARE
  // ---------------------------------------------------------------------------
  logic xl_ok;
  logic [WAYS-1:0] probe_eq;
  logic probe_hit;
  logic probe_bad;
  logic r1_pass;

  assign xl_ok = itlb_pf_rsp.hit && !itlb_pf_rsp.miss && !itlb_pf_rsp.fault;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      probe_eq[w] = pr_tag[w] == itlb_pf_rsp.pa[PA_W-1:PAGE_OFF_W];
    end
  end

  // A way with bad probe parity might hold the line, so the request is dropped.
  assign probe_hit = |(r1_vsnap_q & ~pr_perr & probe_eq);
  assign probe_bad = |(r1_vsnap_q & pr_perr);
  assign r1_pass   = r1_valid_q && xl_ok && !probe_hit && !probe_bad && !fence_i && !kill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= go;
      r2_valid_q <= r1_pass;
    end
  end

  // An install into the probed set after the probe read makes the probe
  // result stale, so the request is dropped rather than risk a second copy.
  always_ff @(posedge clk) begin
    if (go) begin
      r1_pf_q <= req.prefetch;
      r1_set_q <= pr_set;
      r1_vsnap_q <= pr_valid_row;
      r1_stale_q <= ins_valid && ins_set == pr_set;
    end
    if (r1_pass) begin
      r2_pf_q <= r1_pf_q;
      r2_set_q <= r1_set_q;
      r2_line_q <= itlb_pf_rsp.pa[PA_W-1:LINE_OFF_W];
      r2_stale_q <= r1_stale_q || (ins_valid && ins_set == r1_set_q);
    end
  end

  // ---------------------------------------------------------------------------
  // R2: MSHR MATCH AND ALLOCATION
  // ---------------------------------------------------------------------------
  logic class_ok;

  assign m_line = r2_line_q;
  assign vic_set = r2_set_q;
  assign class_ok = !r2_pf_q || (pf_cnt < cap);
  assign alloc_req = r2_valid_q && !r2_stale_q && !m_hit && class_ok && free_any && vic_found
                  && !fence_i && !kill && !dm_starved;
  assign alloc_line = r2_line_q;
  assign alloc_pf = r2_pf_q;

  // ---------------------------------------------------------------------------
  // DROP EVENT
  // ---------------------------------------------------------------------------
  // Filter or FENCE.I in R0, translation, probe or FENCE.I in R1, MSHR match,
  // stale probe or no MSHR in R2. Each stage holds one request, so the count
  // is at most three.
  assign dropped = 2'(take && !go) + 2'(r1_valid_q && !r1_pass) + 2'(r2_valid_q && !alloc_grant);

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
`endif

endmodule
