// Concurrent checks that no ITLB lookup hits a translation that an SFENCE.VMA removed, bound into wh_itlb.
module wh_itlb_sva
  import wh_pkg::*;
#(
    parameter type walk_req_t = wh_walk_req_t,
    parameter type walk_rsp_t = wh_walk_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input wh_priv_e priv,
    input wh_satp_t satp,
    input wh_sfence_t sfence,
    input logic dm_req_valid,
    input logic [VA_W-1:0] dm_req_va,
    input logic dm_req_hi_fault,
    input wh_xlate_t dm_rsp,
    input logic pf_req_valid,
    input logic [VA_W-1:0] pf_req_va,
    input wh_xlate_t pf_rsp,
    input logic walk_req_valid,
    input logic walk_req_ready,
    input walk_req_t walk_req,
    input logic walk_rsp_valid,
    input walk_rsp_t walk_rsp,
    input logic walk_busy
);

  localparam int unsigned SEG_W = 9;

  // A page of the response covers page sym when they agree above the page's
  // own offset bits.
  function automatic logic covers(logic [VPN_W-1:0] vpn, logic [1:0] level, logic [VPN_W-1:0] sym);
    logic [VPN_W-1:0] care;
    care = '1;
    if (level >= 2'd1) care[SEG_W-1:0] = '0;
    if (level >= 2'd2) care[2*SEG_W-1:SEG_W] = '0;
    if (level >= 2'd3) care[3*SEG_W-1:2*SEG_W] = '0;
    return ((vpn ^ sym) & care) == '0;
  endfunction

  // ---------------------------------------------------------------------------
  // FENCED STATE
  // ---------------------------------------------------------------------------
  // all_clean: a global SFENCE.VMA came after every walk that ended.
  // page_clean: the page of the last SFENCE.VMA by address (any address
  // space) has not been supplied by a walk begun after it.
  logic stale_q;
  logic all_clean_q;
  logic page_clean_q;
  logic [VPN_W-1:0] page_q;
  logic [VPN_W-1:0] walk_vpn_q;
  logic rsp_fresh;
  logic fence_global;
  logic fence_page;

  assign fence_global = sfence.valid && !sfence.va_valid && !sfence.asid_valid;
  assign fence_page = sfence.valid && sfence.va_valid && !sfence.asid_valid;
  assign rsp_fresh = walk_rsp_valid && !stale_q && !sfence.valid;

  always_ff @(posedge clk) begin
    if (walk_req_valid && walk_req_ready) walk_vpn_q <= walk_req.vpn;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
      all_clean_q <= 1'b1;
      page_clean_q <= 1'b0;
      page_q <= '0;
    end else begin
      if (walk_rsp_valid) stale_q <= 1'b0;
      else if (sfence.valid && (walk_busy || walk_req_valid)) stale_q <= 1'b1;

      if (fence_global) all_clean_q <= 1'b1;
      else if (rsp_fresh) all_clean_q <= 1'b0;

      if (fence_page) begin
        page_clean_q <= 1'b1;
        page_q <= sfence.va[VA_W-1:PAGE_OFF_W];
      end else if (fence_global) begin
        page_clean_q <= 1'b0;
      end else if (rsp_fresh && covers(walk_vpn_q, walk_rsp.level, page_q)) begin
        page_clean_q <= 1'b0;
      end
    end
  end

  // Lookups under translation that must miss, checked in the response cycle
  logic translate;
  logic dm_check_q;
  logic pf_check_q;

  function automatic logic must_miss(logic [VA_W-1:0] va, logic hi_fault, logic on, logic xlate,
                                     logic [3:0] mode, logic all_clean, logic page_clean,
                                     logic [VPN_W-1:0] page);
    logic canonical;
    canonical = mode != SATP_SV39 || (&va[VA_W-1:38]) || (va[VA_W-1:38] == '0);
    return on && xlate && !hi_fault && canonical &&
        (all_clean || (page_clean && va[VA_W-1:PAGE_OFF_W] == page));
  endfunction

  assign translate = priv != PRIV_M && (satp.mode == SATP_SV39 || satp.mode == SATP_SV48);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_check_q <= 1'b0;
      pf_check_q <= 1'b0;
    end else begin
      dm_check_q <= must_miss(
          dm_req_va,
          dm_req_hi_fault,
          dm_req_valid,
          translate,
          satp.mode,
          all_clean_q,
          page_clean_q,
          page_q
      );
      pf_check_q <= must_miss(
          pf_req_va, 1'b0, pf_req_valid, translate, satp.mode, all_clean_q, page_clean_q, page_q
      );
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  sva_itlb_dm_no_stale_hit :
  assert property (@(posedge clk) disable iff (!rst_n) dm_check_q |-> dm_rsp.miss && !dm_rsp.hit);
  sva_itlb_pf_no_stale_hit :
  assert property (@(posedge clk) disable iff (!rst_n) pf_check_q |-> pf_rsp.miss && !pf_rsp.hit);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wh_itlb wh_itlb_sva #(
    .walk_req_t(walk_req_t),
    .walk_rsp_t(walk_rsp_t)
) u_itlb_sva (.*);
