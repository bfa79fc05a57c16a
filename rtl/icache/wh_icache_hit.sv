// I-cache F2 datapath: tag compare, way select, parity result and the block rotate.
module wh_icache_hit
  import wh_pkg::*;
#(
    parameter int unsigned WAYS = 8,
    localparam int unsigned TAG_W = PA_W - PAGE_OFF_W,
    localparam int unsigned HALF_W = 256,
    localparam int unsigned WIN_PARCELS = 2 * HALF_W / 16,
    localparam int unsigned PIDX_W = $clog2(WIN_PARCELS)
) (
    input logic parity_en,

    // Tags and the valid rows captured with the read
    input logic [WAYS-1:0][TAG_W-1:0] tag_a,
    input logic [WAYS-1:0] tperr_a_raw,
    input logic [WAYS-1:0][TAG_W-1:0] tag_b,
    input logic [WAYS-1:0] tperr_b_raw,
    input logic [WAYS-1:0] vsnap_a,
    input logic [WAYS-1:0] vsnap_b,
    input logic [TAG_W-1:0] pa_tag,

    // Data banks
    input logic [WAYS-1:0][HALF_W-1:0] lo,
    input logic [WAYS-1:0] lo_perr,
    input logic [WAYS-1:0][HALF_W-1:0] hi,
    input logic [WAYS-1:0] hi_perr,

    // Parcel of the block start within its line
    input logic [LINE_OFF_W-2:0] start_parcel,

    output logic [WAYS-1:0] hit_a,
    output logic [WAYS-1:0] hit_b,
    output logic [WAYS-1:0] tperr_a,
    output logic [WAYS-1:0] tperr_b,
    output logic bad_lo,  // parity error in the lower bank's hitting way
    output logic bad_hi,  // parity error in the upper bank's hitting way
    output logic [MAX_PARCELS-1:0][15:0] parcels
);

  // ---------------------------------------------------------------------------
  // TAG COMPARE
  // ---------------------------------------------------------------------------
  // A way with a tag parity error never hits. Line B lies in the same page as
  // line A, so both compare against one tag.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      tperr_a[w] = parity_en && vsnap_a[w] && tperr_a_raw[w];
      tperr_b[w] = parity_en && vsnap_b[w] && tperr_b_raw[w];
      hit_a[w]   = vsnap_a[w] && !tperr_a[w] && (tag_a[w] == pa_tag);
      hit_b[w]   = vsnap_b[w] && !tperr_b[w] && (tag_b[w] == pa_tag);
    end
  end

  // ---------------------------------------------------------------------------
  // WAY SELECT
  // ---------------------------------------------------------------------------
  // The halves read depend only on the block start: the upper half of line A,
  // and either the lower half of line A or, for a start in the upper half,
  // the lower half of line B. The length decides later which of them count.
  logic start_upper;
  logic [WAYS-1:0] sel_lo;
  logic [HALF_W-1:0] lo_data;
  logic [HALF_W-1:0] hi_data;

  assign start_upper = start_parcel[PIDX_W-1];
  assign sel_lo = start_upper ? hit_b : hit_a;

  always_comb begin
    lo_data = '0;
    hi_data = '0;
    for (int w = 0; w < WAYS; w++) begin
      lo_data = lo_data | ({HALF_W{sel_lo[w]}} & lo[w]);
      hi_data = hi_data | ({HALF_W{hit_a[w]}} & hi[w]);
    end
  end

  // ---------------------------------------------------------------------------
  // DATA PARITY
  // ---------------------------------------------------------------------------
  assign bad_lo = parity_en && (|(sel_lo & lo_perr));
  assign bad_hi = parity_en && (|(hit_a & hi_perr));

  // ---------------------------------------------------------------------------
  // ROTATE
  // ---------------------------------------------------------------------------
  // The two halves form a 64-byte window; the block starts at parcel
  // start_parcel[3:0] of it.
  logic [WIN_PARCELS-1:0][15:0] window;

  assign window = start_upper ? {lo_data, hi_data} : {hi_data, lo_data};

  always_comb begin
    for (int i = 0; i < MAX_PARCELS; i++) begin
      parcels[i] = window[PIDX_W'(start_parcel[PIDX_W-2:0])+PIDX_W'(i)];
    end
  end

endmodule
