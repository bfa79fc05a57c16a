// I-cache valid and prefetched bits, held in flops per set and way.
module wh_icache_valid #(
    parameter  int unsigned WAYS  = 8,
    parameter  int unsigned SETS  = 128,
    parameter  int unsigned NRD   = 5,
    parameter  int unsigned NINV  = 2,
    parameter  int unsigned NPROBE = 2,
    parameter  int unsigned NBANK = 4,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned BANK_W = $clog2(NBANK),
    localparam int unsigned ROW_W = SET_W - BANK_W,
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic fence_i,

    // Row reads
    input  logic [NRD-1:0][SET_W-1:0] rd_set,
    output logic [NRD-1:0][ WAYS-1:0] rd_valid,
    output logic [NRD-1:0][ WAYS-1:0] rd_pref,

    // Probe reads, set NBANK * r + b of each bank b
    input  logic [NPROBE-1:0][NBANK-1:0][ROW_W-1:0] probe_row,
    output logic [NPROBE-1:0][NBANK-1:0][ WAYS-1:0] probe_valid,

    // Fill: the reservation clears the victim, install sets the line
    input logic clr_valid,
    input logic [SET_W-1:0] clr_set,
    input logic [WAY_W-1:0] clr_way,
    input logic ins_valid,
    input logic [SET_W-1:0] ins_set,
    input logic [WAY_W-1:0] ins_way,
    input logic ins_pref,
    input logic ins_cgp,

    // Parity invalidation and demand use, by way mask
    input logic [NINV-1:0][SET_W-1:0] inv_set,
    input logic [NINV-1:0][ WAYS-1:0] inv_mask,
    input logic [NINV-1:0][SET_W-1:0] use_set,
    input logic [NINV-1:0][ WAYS-1:0] use_mask,

    // Lines that lose their valid bit, FENCE.I aside. A reserved victim is
    // reported in the next cycle.
    output logic clr_lost,
    output logic [SET_W-1:0] clr_lost_set,
    output logic [NINV-1:0] inv_lost,

    // Call-graph lines: first demand hit, and loss before any hit
    output logic cgp_used,
    output logic cgp_unused
);

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic [SETS-1:0][WAYS-1:0] valid_q;
  logic [SETS-1:0][WAYS-1:0] pref_q;
  logic [SETS-1:0][WAYS-1:0] valid_d;
  logic [SETS-1:0][WAYS-1:0] pref_d;
  logic [SETS-1:0][WAYS-1:0] cgp_q;  // filled by a call-graph prefetch, no demand hit yet
  logic [SETS-1:0][WAYS-1:0] cgp_d;
  // Clears win over an install of the same way in the same cycle.
  always_comb begin
    valid_d = valid_q;
    pref_d  = pref_q;
    cgp_d   = cgp_q;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (ins_valid && ins_set == SET_W'(s) && ins_way == WAY_W'(w)) begin
          valid_d[s][w] = 1'b1;
          pref_d[s][w]  = ins_pref;
          cgp_d[s][w]   = ins_cgp;
        end
        if (clr_valid && clr_set == SET_W'(s) && clr_way == WAY_W'(w)) begin
          valid_d[s][w] = 1'b0;
          cgp_d[s][w]   = 1'b0;
        end
      end
      for (int p = 0; p < NINV; p++) begin
        if (inv_set[p] == SET_W'(s)) begin
          valid_d[s] = valid_d[s] & ~inv_mask[p];
          cgp_d[s]   = cgp_d[s] & ~inv_mask[p];
        end
        if (use_set[p] == SET_W'(s)) begin
          pref_d[s] = pref_d[s] & ~use_mask[p];
          cgp_d[s]  = cgp_d[s] & ~use_mask[p];
        end
      end
    end
    if (fence_i) begin
      valid_d = '0;
      cgp_d   = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      pref_q  <= '0;
      cgp_q   <= '0;
    end else begin
      valid_q <= valid_d;
      pref_q  <= pref_d;
      cgp_q   <= cgp_d;
    end
  end

  // ---------------------------------------------------------------------------
  // LOST AND USED LINES
  // ---------------------------------------------------------------------------
  // Both lines of a block can take their first hit in one cycle, and a victim
  // and a parity invalidation can meet; each such pair counts once. FENCE.I
  // clears the call-graph bits without counting them.
  logic clr_now;
  logic clr_cgp_now;
  logic clr_cgp_q;
  logic clr_lost_q;
  logic [SET_W-1:0] clr_set_q;
  logic [NINV-1:0] inv_cgp;
  logic [NINV-1:0] use_cgp;

  assign clr_now = clr_valid && valid_q[clr_set][clr_way];
  assign clr_cgp_now = clr_now && cgp_q[clr_set][clr_way];

  // The reservation is decided late in the cycle, after the F2 compare, so
  // its report and count leave through flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_lost_q <= 1'b0;
      clr_cgp_q  <= 1'b0;
    end else begin
      clr_lost_q <= clr_now;
      clr_cgp_q  <= clr_cgp_now;
    end
  end

  always_ff @(posedge clk) begin
    if (clr_now) begin
      clr_set_q <= clr_set;
    end
  end

  assign clr_lost = clr_lost_q;
  assign clr_lost_set = clr_set_q;

  always_comb begin
    for (int p = 0; p < NINV; p++) begin
      inv_lost[p] = |(inv_mask[p] & valid_q[inv_set[p]]);
      inv_cgp[p]  = |(inv_mask[p] & valid_q[inv_set[p]] & cgp_q[inv_set[p]]);
      use_cgp[p]  = |(use_mask[p] & cgp_q[use_set[p]]);
    end
  end

  assign cgp_used   = |use_cgp;
  assign cgp_unused = clr_cgp_q || (|inv_cgp);

  // ---------------------------------------------------------------------------
  // READ PORTS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NRD; p++) begin
      rd_valid[p] = valid_q[rd_set[p]];
      rd_pref[p]  = pref_q[rd_set[p]];
    end
    for (int p = 0; p < NPROBE; p++) begin
      for (int b = 0; b < NBANK; b++) begin
        probe_valid[p][b] = valid_q[{probe_row[p][b], BANK_W'(b)}];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  a_cgp_valid :
  assert property (@(posedge clk) disable iff (in_reset) (cgp_q & ~valid_q) == '0);
  a_cgp_prefetched :
  assert property (@(posedge clk) disable iff (in_reset) (cgp_q & ~pref_q) == '0);
  a_clr_ins_apart :
  assert property (@(posedge clk) disable iff (in_reset)
    clr_valid && ins_valid |-> (clr_set != ins_set) || (clr_way != ins_way));
`endif

endmodule
