// Fully associative instruction TLB with a demand and a prefetch lookup port and one walker port.
module wh_itlb
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter type walk_req_t = wh_walk_req_t,
    parameter type walk_rsp_t = wh_walk_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input wh_priv_e priv,
    input wh_satp_t satp,
    input wh_sfence_t sfence,
    input logic flush_all,  // backend redirect

    // Demand lookup
    input logic dm_req_valid,
    input logic [VA_W-1:0] dm_req_va,
    input logic dm_req_hi_fault,
    output wh_xlate_t dm_rsp,

    // Prefetch lookup
    input logic pf_req_valid,
    input logic [VA_W-1:0] pf_req_va,
    output wh_xlate_t pf_rsp,

    // Page walker
    output logic walk_req_valid,
    input logic walk_req_ready,
    output walk_req_t walk_req,
    input logic walk_rsp_valid,
    // Fetch needs neither the dirty bit nor read and write permission.
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_rsp_t walk_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic walk_busy
);

  localparam int unsigned ENTRIES = CFG.itlb_entries;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned SEG_W = 9;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic [ASID_W-1:0] asid;
    logic g;
    logic [1:0] level;
    logic [PPN_W-1:0] ppn;
    logic u;
    logic x;
  } entry_t;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_REQ,
    WALK_WAIT
  } walk_state_e;

  // ---------------------------------------------------------------------------
  // CONTEXT
  // ---------------------------------------------------------------------------
  logic translate;
  logic sv39;
  logic sv48;
  wh_priv_e priv_q;
  wh_satp_t satp_q;
  logic ctx_change;

  assign sv39 = satp.mode == SATP_SV39;
  assign sv48 = satp.mode == SATP_SV48;
  assign translate = (priv != PRIV_M) && (sv39 || sv48);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priv_q <= PRIV_M;
      satp_q <= '0;
    end else begin
      priv_q <= priv;
      satp_q <= satp;
    end
  end

  assign ctx_change = (priv != priv_q) || (satp != satp_q);

  // ---------------------------------------------------------------------------
  // ENTRIES
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_used;  // not-recently-used replacement
  entry_t entry[ENTRIES];

  // ---------------------------------------------------------------------------
  // LAST FAULTING WALK
  // ---------------------------------------------------------------------------
  logic rec_valid;
  logic [VPN_W-1:0] rec_vpn;
  logic [ASID_W-1:0] rec_asid;
  logic [3:0] rec_mode;
  wh_exc_e rec_cause;

  // ---------------------------------------------------------------------------
  // LOOKUP PORTS
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] dm_hit_vec;
  logic [ENTRIES-1:0] pf_hit_vec;
  logic dm_miss;
  logic pf_miss_unused;

  wh_itlb_port #(
      .ENTRIES(ENTRIES),
      .entry_t(entry_t)
  ) u_dm_port (
      .clk(clk),
      .rst_n(rst_n),
      .translate(translate),
      .sv39(sv39),
      .priv(priv),
      .asid(satp.asid),
      .mode(satp.mode),
      .entry_valid(entry_valid),
      .entry(entry),
      .rec_valid(rec_valid),
      .rec_vpn(rec_vpn),
      .rec_asid(rec_asid),
      .rec_mode(rec_mode),
      .rec_cause(rec_cause),
      .req_valid(dm_req_valid),
      .req_va(dm_req_va),
      .req_hi_fault(dm_req_hi_fault),
      .rsp(dm_rsp),
      .hit_vec(dm_hit_vec),
      .miss_now(dm_miss)
  );

  wh_itlb_port #(
      .ENTRIES(ENTRIES),
      .entry_t(entry_t)
  ) u_pf_port (
      .clk(clk),
      .rst_n(rst_n),
      .translate(translate),
      .sv39(sv39),
      .priv(priv),
      .asid(satp.asid),
      .mode(satp.mode),
      .entry_valid(entry_valid),
      .entry(entry),
      .rec_valid(rec_valid),
      .rec_vpn(rec_vpn),
      .rec_asid(rec_asid),
      .rec_mode(rec_mode),
      .rec_cause(rec_cause),
      .req_valid(pf_req_valid),
      .req_va(pf_req_va),
      .req_hi_fault(1'b0),
      .rsp(pf_rsp),
      .hit_vec(pf_hit_vec),
      .miss_now(pf_miss_unused)
  );

  // ---------------------------------------------------------------------------
  // WALK CONTROL
  // ---------------------------------------------------------------------------
  walk_state_e walk_state;
  logic walk_discard;
  logic walk_start;
  logic walk_done;
  logic walk_fault;
  wh_exc_e walk_cause;
  logic install;

  // No walk starts in an SFENCE.VMA cycle because its lookups are flushed.
  assign walk_start = dm_miss && (walk_state == WALK_IDLE) && !sfence.valid;
  assign walk_done  = walk_rsp_valid && (walk_state == WALK_WAIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state   <= WALK_IDLE;
      walk_discard <= 1'b0;
    end else begin
      unique case (walk_state)
        WALK_IDLE: begin
          if (walk_start) walk_state <= WALK_REQ;
        end
        WALK_REQ: begin
          if (walk_req_ready) walk_state <= WALK_WAIT;
        end
        WALK_WAIT: begin
          if (walk_rsp_valid) walk_state <= WALK_IDLE;
        end
        default: walk_state <= WALK_IDLE;
      endcase

      // A walk begun under another translation mode or across an SFENCE.VMA
      // must not install, so its response is dropped.
      if (walk_start || walk_done) begin
        walk_discard <= 1'b0;
      end else if ((walk_state != WALK_IDLE)
                   && (sfence.valid || (satp.mode != walk_req.mode))) begin
        walk_discard <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_start) begin
      walk_req.vpn <= dm_req_va[VA_W-1:PAGE_OFF_W];
      walk_req.asid <= satp.asid;
      walk_req.mode <= satp.mode;
      walk_req.root_ppn <= satp.ppn;
    end
  end

  assign walk_req_valid = walk_state == WALK_REQ;
  assign walk_busy = walk_state != WALK_IDLE;

  // ---------------------------------------------------------------------------
  // WALK RESPONSE CHECK
  // ---------------------------------------------------------------------------
  logic [PPN_W-1:0] rsp_low_ppn;
  logic rsp_misaligned;
  logic rsp_bad_level;

  always_comb begin
    rsp_low_ppn = '0;
    if (walk_rsp.level >= 2'd1) rsp_low_ppn[SEG_W-1:0] = walk_rsp.ppn[SEG_W-1:0];
    if (walk_rsp.level >= 2'd2) rsp_low_ppn[2*SEG_W-1:SEG_W] = walk_rsp.ppn[2*SEG_W-1:SEG_W];
    if (walk_rsp.level >= 2'd3) rsp_low_ppn[3*SEG_W-1:2*SEG_W] = walk_rsp.ppn[3*SEG_W-1:2*SEG_W];
  end

  assign rsp_misaligned = rsp_low_ppn != '0;

  // A leaf that the current privilege may not execute is a fault and is not
  // installed: faulting translations are never cached, so the handler's fix of
  // the page table takes effect without an SFENCE.VMA.
  logic rsp_exec_ok;
  assign rsp_exec_ok   = walk_rsp.x && ((priv == PRIV_U) ? walk_rsp.u : !walk_rsp.u);
  assign rsp_bad_level = (walk_req.mode == SATP_SV39) && (walk_rsp.level == 2'd3);

  always_comb begin
    walk_fault = 1'b1;
    walk_cause = EXC_INSTR_PAGE;
    if (walk_rsp.access_fault) begin
      walk_cause = EXC_INSTR_ACCESS;
    end else if (!walk_rsp.page_fault && !rsp_misaligned && !rsp_bad_level && walk_rsp.a
                 && rsp_exec_ok) begin
      walk_fault = 1'b0;
      walk_cause = EXC_NONE;
    end
  end

  logic walk_accept;

  assign walk_accept = walk_done && !walk_discard && !sfence.valid && (satp.mode == walk_req.mode);
  assign install = walk_accept && !walk_fault;

  // ---------------------------------------------------------------------------
  // REPLACEMENT
  // ---------------------------------------------------------------------------
  // First invalid entry, else the first one not used since the used bits
  // last wrapped.
  logic [IDX_W-1:0] victim;
  logic victim_found;

  always_comb begin
    victim = '0;
    victim_found = 1'b0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (!victim_found && !entry_valid[i]) begin
        victim = IDX_W'(i);
        victim_found = 1'b1;
      end
    end
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (!victim_found && !entry_used[i]) begin
        victim = IDX_W'(i);
        victim_found = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SFENCE MATCH
  // ---------------------------------------------------------------------------
  logic [  VPN_W-1:0] fence_vpn;
  logic [ENTRIES-1:0] fence_hit;

  assign fence_vpn = sfence.va[VA_W-1:PAGE_OFF_W];

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      logic [VPN_W-1:0] care;
      care = '1;
      if (entry[i].level >= 2'd1) care[SEG_W-1:0] = '0;
      if (entry[i].level >= 2'd2) care[2*SEG_W-1:SEG_W] = '0;
      if (entry[i].level >= 2'd3) care[3*SEG_W-1:2*SEG_W] = '0;
      fence_hit[i] = sfence.valid
                   && (!sfence.va_valid || (((entry[i].vpn ^ fence_vpn) & care) == '0))
                   && (!sfence.asid_valid || (!entry[i].g && (entry[i].asid == sfence.asid)));
    end
  end

  // ---------------------------------------------------------------------------
  // INSTALL OVERLAP
  // ---------------------------------------------------------------------------
  // Software may map one page as global in one address space and as private
  // in another, or change a page's size without a fence. An install therefore
  // drops every entry whose page overlaps the new one in an address space
  // where both apply, so no lookup can match two entries.
  logic [ENTRIES-1:0] overlap_hit;

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      logic [VPN_W-1:0] care;
      care = '1;
      if ((entry[i].level >= 2'd1) || (walk_rsp.level >= 2'd1)) care[SEG_W-1:0] = '0;
      if ((entry[i].level >= 2'd2) || (walk_rsp.level >= 2'd2)) care[2*SEG_W-1:SEG_W] = '0;
      if ((entry[i].level >= 2'd3) || (walk_rsp.level >= 2'd3)) care[3*SEG_W-1:2*SEG_W] = '0;
      overlap_hit[i] = install && entry_valid[i]
                     && (((entry[i].vpn ^ walk_req.vpn) & care) == '0)
                     && (entry[i].g || walk_rsp.g || (entry[i].asid == walk_req.asid));
    end
  end

  // ---------------------------------------------------------------------------
  // ENTRY UPDATE
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] install_vec;
  logic [ENTRIES-1:0] touch_vec;
  logic [ENTRIES-1:0] drop_vec;
  logic [ENTRIES-1:0] used_next;

  assign install_vec = install ? (ENTRIES'(1) << victim) : '0;
  assign touch_vec   = (translate ? (dm_hit_vec | pf_hit_vec) : '0) | install_vec;
  assign drop_vec    = fence_hit | overlap_hit;

  always_comb begin
    used_next = (entry_used | touch_vec) & ~(drop_vec & ~install_vec);
    if (&used_next) used_next = touch_vec;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_used  <= '0;
    end else begin
      entry_valid <= (entry_valid & ~drop_vec) | install_vec;
      entry_used  <= used_next;
    end
  end

  always_ff @(posedge clk) begin
    if (install) begin
      entry[victim].vpn <= walk_req.vpn;
      entry[victim].asid <= walk_req.asid;
      entry[victim].g <= walk_rsp.g;
      entry[victim].level <= walk_rsp.level;
      entry[victim].ppn <= walk_rsp.ppn;
      entry[victim].u <= walk_rsp.u;
      entry[victim].x <= walk_rsp.x;
    end
  end

  // ---------------------------------------------------------------------------
  // LAST FAULTING WALK RECORD
  // ---------------------------------------------------------------------------
  // The record answers the replayed lookup of the block that waited on the
  // walk. Faults are not cached beyond that: the backend's redirect after the
  // trap clears it, so the handler's return walks again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else if (flush_all) begin
      rec_valid <= 1'b0;
    end else if (walk_accept && walk_fault) begin
      rec_valid <= 1'b1;
    end else if (sfence.valid || ctx_change || walk_start) begin
      rec_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_accept && walk_fault) begin
      rec_vpn   <= walk_req.vpn;
      rec_asid  <= walk_req.asid;
      rec_mode  <= walk_req.mode;
      rec_cause <= walk_cause;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Two valid entries overlap when their pages meet in an address space where
  // both apply. The install rule keeps this false whatever software maps.
  logic entries_overlap;

  always_comb begin
    entries_overlap = 1'b0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      for (int unsigned j = i + 1; j < ENTRIES; j++) begin
        logic [VPN_W-1:0] care;
        care = '1;
        if ((entry[i].level >= 2'd1) || (entry[j].level >= 2'd1)) care[SEG_W-1:0] = '0;
        if ((entry[i].level >= 2'd2) || (entry[j].level >= 2'd2)) care[2*SEG_W-1:SEG_W] = '0;
        if ((entry[i].level >= 2'd3) || (entry[j].level >= 2'd3)) care[3*SEG_W-1:2*SEG_W] = '0;
        if (entry_valid[i] && entry_valid[j]
            && (((entry[i].vpn ^ entry[j].vpn) & care) == '0)
            && (entry[i].g || entry[j].g || (entry[i].asid == entry[j].asid))) begin
          entries_overlap = 1'b1;
        end
      end
    end
  end

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (walk_req_valid && !walk_req_ready) |=> (walk_req_valid && $stable(
      walk_req
  )));
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_rsp_valid |-> (walk_state == WALK_WAIT));
  a_one_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> !walk_busy);
  a_install_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(install_vec));
  a_install_victim :
  assert property (@(posedge clk) disable iff (!rst_n) install |-> victim_found);
  a_fence_no_install :
  assert property (@(posedge clk) disable iff (!rst_n) sfence.valid |-> !install);
  a_dm_one_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    dm_req_valid |=> (dm_rsp.hit != dm_rsp.miss));
  a_pf_one_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_req_valid |=> (pf_rsp.hit != pf_rsp.miss));
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dm_req_valid |=> !(dm_rsp.hit || dm_rsp.miss));
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !entries_overlap);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
