// Formal harness of the ITLB that follows one symbolic page through SFENCE.VMA and walks.
module wh_itlb_formal
  import wh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input wh_priv_e priv,
    input wh_satp_t satp,
    input wh_sfence_t sfence,
    input logic dm_req_valid,
    input logic [VA_W-1:0] dm_req_va,
    input logic dm_req_hi_fault,
    input logic pf_req_valid,
    input logic [VA_W-1:0] pf_req_va,
    input logic walk_req_ready,
    input logic walk_rsp_valid,
    input wh_walk_rsp_t walk_rsp,
    input logic [VPN_W-1:0] sym_vpn,
    input logic [ASID_W-1:0] sym_asid,
    input logic no_global  // walks return no global page
);

  // ---------------------------------------------------------------------------
  // REDUCED CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam wh_cfg_t CFG = '{
      fetch_bytes: 16,
      decode_w: 3,
      deliver_w: 4,
      ic_sets: 128,
      ic_ways: 4,
      mshrs: 8,
      pf_mshr_cap: 4,
      uc_sets: 32,
      uc_ways: 4,
      uc_line_uops: 8,
      btb_sets: 512,
      btb_ways: 4,
      ubtb_entries: 64,
      bim_entries: 4096,
      tage_tables: 4,
      tage_entries: 512,
      tage_max_hist: 256,
      ittage_tables: 4,
      ittage_entries: 128,
      ras_entries: 16,
      shadow_entries: 128,
      shadow_scan: 4,
      cgp_entries: 512,
      cgp_ways: 4,
      ftq_entries: 24,
      itlb_entries: 2,
      uopq_entries: 16
  };
  localparam int unsigned ENTRIES = CFG.itlb_entries;
  localparam int unsigned SEG_W = 9;
  localparam logic [VPN_W-1:0] NEAR_MASK = VPN_W'({1'b1, 8'h00, 1'b1, 8'h00, 1'b1, 8'h00, 1'b1});

  // ---------------------------------------------------------------------------
  // DESIGN UNDER TEST
  // ---------------------------------------------------------------------------
  wh_xlate_t dm_rsp;
  wh_xlate_t pf_rsp;
  logic walk_req_valid;
  wh_walk_req_t walk_req;
  logic walk_busy;

  wh_itlb #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .priv(priv),
      .satp(satp),
      .sfence(sfence),
      .dm_req_valid(dm_req_valid),
      .dm_req_va(dm_req_va),
      .dm_req_hi_fault(dm_req_hi_fault),
      .dm_rsp(dm_rsp),
      .pf_req_valid(pf_req_valid),
      .pf_req_va(pf_req_va),
      .pf_rsp(pf_rsp),
      .walk_req_valid(walk_req_valid),
      .walk_req_ready(walk_req_ready),
      .walk_req(walk_req),
      .walk_rsp_valid(walk_rsp_valid),
      .walk_rsp(walk_rsp),
      .walk_busy(walk_busy)
  );

  // ---------------------------------------------------------------------------
  // RESET AND WALKER
  // ---------------------------------------------------------------------------
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);

  // One request at a time, one response per request
  logic walk_out_q;
  logic [VPN_W-1:0] walk_vpn_q;
  logic [ASID_W-1:0] walk_asid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_out_q <= 1'b0;
    end else if (walk_req_valid && walk_req_ready) begin
      walk_out_q <= 1'b1;
    end else if (walk_rsp_valid) begin
      walk_out_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_req_valid && walk_req_ready) begin
      walk_vpn_q  <= walk_req.vpn;
      walk_asid_q <= walk_req.asid;
    end
  end

  // ---------------------------------------------------------------------------
  // SYMBOLIC PAGE
  // ---------------------------------------------------------------------------
  // Free inputs held constant over the whole trace
  always_ff @(posedge clk) begin
    if (!init) begin
      assume (sym_vpn == $past(sym_vpn) && sym_asid == $past(sym_asid) &&
              no_global == $past(no_global));
    end
  end

  always_comb begin
    if (rst_n) begin
      if (walk_rsp_valid) assume (walk_out_q && !(walk_req_valid && walk_req_ready));
      if (no_global) assume (!walk_rsp.g);
      assume (priv inside {PRIV_U, PRIV_S, PRIV_M});
      // Pages near the symbolic one: they differ in the lowest bit of a VPN
      // segment at most, so every page size and every fence kind still meets it
      assume (((dm_req_va[VA_W-1:PAGE_OFF_W] ^ sym_vpn) & ~NEAR_MASK) == '0);
      assume (((pf_req_va[VA_W-1:PAGE_OFF_W] ^ sym_vpn) & ~NEAR_MASK) == '0);
      assume (((sfence.va[VA_W-1:PAGE_OFF_W] ^ sym_vpn) & ~NEAR_MASK) == '0);
      assume (walk_rsp.ppn == '0);
    end
  end

  // A page of the response covers the symbolic page when they agree above
  // the page's own offset bits.
  function automatic logic covers(logic [VPN_W-1:0] vpn, logic [1:0] level, logic [VPN_W-1:0] sym);
    logic [VPN_W-1:0] care;
    care = '1;
    if (level >= 2'd1) care[SEG_W-1:0] = '0;
    if (level >= 2'd2) care[2*SEG_W-1:SEG_W] = '0;
    if (level >= 2'd3) care[3*SEG_W-1:2*SEG_W] = '0;
    return ((vpn ^ sym) & care) == '0;
  endfunction

  // clean: no translation of the symbolic page can be held, because an
  // SFENCE.VMA covering it came after every walk that could supply one.
  logic stale_q;  // the walk in progress has seen an SFENCE.VMA
  logic clean_q;
  logic fence_covers;
  logic rsp_fresh;
  logic rsp_supplies;

  assign fence_covers = sfence.valid && (!sfence.va_valid || sfence.va[VA_W-1:PAGE_OFF_W] == sym_vpn) &&
      (!sfence.asid_valid || (no_global && sfence.asid == sym_asid));
  assign rsp_fresh = walk_rsp_valid && !stale_q && !sfence.valid;
  assign rsp_supplies = rsp_fresh && covers(
      walk_vpn_q, walk_rsp.level, sym_vpn
  ) && (walk_asid_q == sym_asid || walk_rsp.g);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
      clean_q <= 1'b1;
    end else begin
      if (walk_rsp_valid) stale_q <= 1'b0;
      else if (sfence.valid && (walk_busy || walk_req_valid)) stale_q <= 1'b1;
      if (fence_covers) clean_q <= 1'b1;
      else if (rsp_supplies) clean_q <= 1'b0;
    end
  end

  // Lookups of the symbolic page under translation, checked one cycle later
  logic translate;
  logic dm_check_q;
  logic pf_check_q;

  function automatic logic sym_lookup(logic [VA_W-1:0] va, logic hi_fault, logic on, logic xlate,
                                      logic [3:0] mode);
    logic canonical;
    canonical = mode != SATP_SV39 || (&va[VA_W-1:38]) || (va[VA_W-1:38] == '0);
    return on && xlate && !hi_fault && canonical && va[VA_W-1:PAGE_OFF_W] == sym_vpn;
  endfunction

  assign translate = priv != PRIV_M && (satp.mode == SATP_SV39 || satp.mode == SATP_SV48);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_check_q <= 1'b0;
      pf_check_q <= 1'b0;
    end else begin
      dm_check_q <= clean_q && satp.asid == sym_asid && sym_lookup(
          dm_req_va, dm_req_hi_fault, dm_req_valid, translate, satp.mode
      );
      pf_check_q <= clean_q && satp.asid == sym_asid && sym_lookup(
          pf_req_va, 1'b0, pf_req_valid, translate, satp.mode
      );
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic held;
  logic global_held;
  logic pair_overlap;  // the two entries meet in an address space where both apply
  always_comb begin
    logic [VPN_W-1:0] care;
    care = '1;
    if ((u_dut.entry[0].level >= 2'd1) || (u_dut.entry[1].level >= 2'd1)) care[SEG_W-1:0] = '0;
    if ((u_dut.entry[0].level >= 2'd2) || (u_dut.entry[1].level >= 2'd2)) begin
      care[2*SEG_W-1:SEG_W] = '0;
    end
    if ((u_dut.entry[0].level >= 2'd3) || (u_dut.entry[1].level >= 2'd3)) begin
      care[3*SEG_W-1:2*SEG_W] = '0;
    end
    pair_overlap = (&u_dut.entry_valid) && (((u_dut.entry[0].vpn ^ u_dut.entry[1].vpn) & care) == '0)
        && (u_dut.entry[0].g || u_dut.entry[1].g || (u_dut.entry[0].asid == u_dut.entry[1].asid));
  end

  always_comb begin
    held = 1'b0;
    global_held = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (u_dut.entry_valid[i] && u_dut.entry[i].g) global_held = 1'b1;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      if (u_dut.entry_valid[i] && covers(
              u_dut.entry[i].vpn, u_dut.entry[i].level, sym_vpn
          ) && (u_dut.entry[i].g || u_dut.entry[i].asid == sym_asid)) begin
        held = 1'b1;
      end
    end
    if (u_dut.rec_valid && u_dut.rec_vpn == sym_vpn && u_dut.rec_asid == sym_asid) held = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // After an SFENCE.VMA, a lookup misses until a walk begun after it ends
      if (dm_check_q) ap_dm_no_stale_hit : assert (dm_rsp.miss && !dm_rsp.hit);
      if (pf_check_q) ap_pf_no_stale_hit : assert (pf_rsp.miss && !pf_rsp.hit);

      // Helper invariants for induction
      ap_clean_nothing_held : assert (!clean_q || !held);
      ap_no_global_held : assert (!no_global || !global_held);
      ap_walker_track :
      assert (walk_out_q == (u_dut.walk_state == 2'd2) &&
                                (!walk_out_q || (walk_vpn_q == walk_req.vpn &&
                                                 walk_asid_q == walk_req.asid)));
      ap_stale_discard : assert (!stale_q || (u_dut.walk_discard && walk_busy));
      ap_walk_state_legal : assert (u_dut.walk_state != 2'd3);

      // No lookup can match two entries, whatever software maps
      ap_no_overlap : assert (!pair_overlap);
      ap_one_hit_dm : assert (!(&u_dut.dm_hit_vec));
      ap_one_hit_pf : assert (!(&u_dut.pf_hit_vec));
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cp_refill_after_fence :
      cover (!clean_q && $past(
          clean_q
      ) && $past(
          rsp_supplies
      ) && $past(
          stale_q, 3
      ) == 1'b0 && no_global);
      cp_stale_response : cover (walk_rsp_valid && stale_q && clean_q);
      cp_fenced_hit_before : cover (dm_check_q && $past(fence_covers, 2) && $past(held, 2));
      cp_overlap_dropped : cover (u_dut.install && (u_dut.overlap_hit != '0) && !no_global);
    end
  end

endmodule
