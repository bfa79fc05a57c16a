// One ITLB lookup port: CAM compare, permission and address checks, registered result.
module wh_itlb_port
  import wh_pkg::*;
#(
    parameter int unsigned ENTRIES = 48,
    parameter type entry_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Translation context
    input logic translate,
    input logic sv39,
    input wh_priv_e priv,
    input logic [ASID_W-1:0] asid,
    input logic [3:0] mode,

    // Entries
    input logic [ENTRIES-1:0] entry_valid,
    input entry_t entry[ENTRIES],

    // Last faulting walk
    input logic rec_valid,
    input logic [VPN_W-1:0] rec_vpn,
    input logic [ASID_W-1:0] rec_asid,
    input logic [3:0] rec_mode,
    input wh_exc_e rec_cause,

    // Request and response
    input logic req_valid,
    input logic [VA_W-1:0] req_va,
    input logic req_hi_fault,
    output wh_xlate_t rsp,

    // Lookup side effects in the request cycle
    output logic [ENTRIES-1:0] hit_vec,
    output logic miss_now
);

  localparam int unsigned SEG_W = 9;
  localparam int unsigned SV39_TOP = 38;

  // ---------------------------------------------------------------------------
  // CAM COMPARE
  // ---------------------------------------------------------------------------
  logic [VPN_W-1:0] vpn;

  assign vpn = req_va[VA_W-1:PAGE_OFF_W];

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      logic [VPN_W-1:0] care;
      care = '1;
      if (entry[i].level >= 2'd1) care[SEG_W-1:0] = '0;
      if (entry[i].level >= 2'd2) care[2*SEG_W-1:SEG_W] = '0;
      if (entry[i].level >= 2'd3) care[3*SEG_W-1:2*SEG_W] = '0;
      hit_vec[i] = entry_valid[i]
                 && (((entry[i].vpn ^ vpn) & care) == '0)
                 && (entry[i].g || (entry[i].asid == asid));
    end
  end

  // ---------------------------------------------------------------------------
  // SELECT
  // ---------------------------------------------------------------------------
  // Superpage PPNs are stored with their low bits zero, so the page offset
  // bits of the VPN can be ORed in.
  logic [PPN_W-1:0] ppn_sel;
  logic [1:0] level_sel;
  logic u_sel;
  logic x_sel;
  logic cam_hit;

  always_comb begin
    ppn_sel = '0;
    level_sel = '0;
    u_sel = 1'b0;
    x_sel = 1'b0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (hit_vec[i]) begin
        ppn_sel |= entry[i].ppn;
        level_sel |= entry[i].level;
        u_sel |= entry[i].u;
        x_sel |= entry[i].x;
      end
    end
  end

  assign cam_hit = |hit_vec;

  logic [PPN_W-1:0] off_mask;
  logic [ PA_W-1:0] pa_xlate;

  always_comb begin
    off_mask = '0;
    if (level_sel >= 2'd1) off_mask[SEG_W-1:0] = '1;
    if (level_sel >= 2'd2) off_mask[2*SEG_W-1:SEG_W] = '1;
    if (level_sel >= 2'd3) off_mask[3*SEG_W-1:2*SEG_W] = '1;
  end

  assign pa_xlate = {ppn_sel | (vpn & off_mask), req_va[PAGE_OFF_W-1:0]};

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic non_canonical;
  logic perm_fault;
  logic rec_hit;

  assign non_canonical = sv39 && !((&req_va[VA_W-1:SV39_TOP]) || (req_va[VA_W-1:SV39_TOP] == '0));
  assign perm_fault = !x_sel || ((priv == PRIV_U) != u_sel);
  assign rec_hit = rec_valid && (rec_vpn == vpn) && (rec_asid == asid) && (rec_mode == mode);

  // Result in the request cycle
  logic hit_d;
  logic miss_d;
  logic fault_d;
  wh_exc_e cause_d;
  logic [PA_W-1:0] pa_d;

  always_comb begin
    hit_d = 1'b0;
    miss_d = 1'b0;
    fault_d = 1'b0;
    cause_d = EXC_NONE;
    pa_d = req_va;
    if (req_valid) begin
      if (!translate) begin
        hit_d   = 1'b1;
        fault_d = req_hi_fault;
        cause_d = req_hi_fault ? EXC_INSTR_ACCESS : EXC_NONE;
      end else if (req_hi_fault || non_canonical) begin
        hit_d   = 1'b1;
        fault_d = 1'b1;
        cause_d = EXC_INSTR_PAGE;
      end else if (cam_hit) begin
        hit_d = 1'b1;
        fault_d = perm_fault;
        cause_d = perm_fault ? EXC_INSTR_PAGE : EXC_NONE;
        pa_d = pa_xlate;
      end else if (rec_hit) begin
        hit_d   = 1'b1;
        fault_d = 1'b1;
        cause_d = rec_cause;
      end else begin
        miss_d = 1'b1;
      end
    end
  end

  assign miss_now = miss_d;

  // ---------------------------------------------------------------------------
  // RESPONSE REGISTER
  // ---------------------------------------------------------------------------
  logic hit_q;
  logic miss_q;
  logic fault_q;
  wh_exc_e cause_q;
  logic [PA_W-1:0] pa_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q   <= 1'b0;
      miss_q  <= 1'b0;
      fault_q <= 1'b0;
      cause_q <= EXC_NONE;
    end else begin
      hit_q   <= hit_d;
      miss_q  <= miss_d;
      fault_q <= fault_d;
      cause_q <= cause_d;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      pa_q <= pa_d;
    end
  end

  always_comb begin
    rsp = '0;
    rsp.hit = hit_q;
    rsp.miss = miss_q;
    rsp.pa = pa_q;
    rsp.fault = fault_q;
    rsp.cause = cause_q;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  // An install drops every entry that overlaps the new one, so a VA matches at
  // most one entry even where software maps a page both globally and privately.
  a_single_hit :
  assert property (@(posedge clk) disable iff (!rst_n) (req_valid && translate) |-> $onehot0(
      hit_vec
  ));
  a_hit_or_miss :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp.hit && rsp.miss));
  a_miss_translated :
  assert property (@(posedge clk) disable iff (!rst_n) miss_d |-> translate);
  a_fault_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp.hit |-> (rsp.fault == (rsp.cause != EXC_NONE)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
