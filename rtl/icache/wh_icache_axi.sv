// I-cache AXI4 read manager: fill address register with arbitration, and the registered read beat.
module wh_icache_axi
  import wh_pkg::*;
#(
    parameter int unsigned MSHRS = 16,
    parameter int unsigned LINE_W = 42,
    parameter type axi_ar_t = wh_axi_ar_t,
    parameter type axi_r_t = wh_axi_r_t,
    localparam int unsigned ID_W = (MSHRS > 1) ? $clog2(MSHRS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Requests from the MSHRs
    input logic [MSHRS-1:0] ar_pend,
    input logic [MSHRS-1:0] ar_demand,
    input logic [MSHRS-1:0][LINE_W-1:0] ar_line,
    input logic [MSHRS-1:0] ar_priv,
    input logic [MSHRS-1:0] outstanding,
    output logic ar_load,
    output logic [ID_W-1:0] ar_load_id,
    output logic ar_fire,
    output logic [ID_W-1:0] ar_fire_id,

    // AXI4 read manager
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output axi_ar_t m_axi_ar,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input axi_r_t m_axi_r,

    // Registered beat
    output logic beat_valid,
    output logic [ID_W-1:0] beat_id,
    output logic [AXI_DATA_W-1:0] beat_data,
    output logic beat_err,
    output logic beat_last
);

  localparam logic [7:0] FILL_LEN = 8'd1;
  localparam logic [2:0] FILL_SIZE = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] FILL_CACHE = 4'b1111;

  // ---------------------------------------------------------------------------
  // ARBITRATION
  // ---------------------------------------------------------------------------
  // Fills a fetch block waits on go first, then round-robin from the entry
  // after the last one sent.
  logic [ID_W-1:0] rr_q;
  logic [MSHRS-1:0] want;
  logic pick_valid;
  logic [ID_W-1:0] pick_id;

  always_comb begin
    want = ((ar_pend & ar_demand) != '0) ? (ar_pend & ar_demand) : ar_pend;
    pick_valid = |want;
    pick_id = '0;
    for (int k = MSHRS - 1; k >= 0; k--) begin
      logic [ID_W-1:0] idx;
      idx = rr_q + ID_W'(k + 1);
      if (want[idx]) begin
        pick_id = idx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ADDRESS REGISTER
  // ---------------------------------------------------------------------------
  logic ar_valid_q;
  logic [ID_W-1:0] ar_id_q;
  logic [LINE_W-1:0] ar_line_q;
  logic ar_priv_q;

  assign ar_fire = ar_valid_q && m_axi_arready;
  assign ar_fire_id = ar_id_q;
  assign ar_load = pick_valid && (!ar_valid_q || m_axi_arready);
  assign ar_load_id = pick_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      rr_q <= '0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        rr_q <= pick_id;
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_id_q   <= pick_id;
      ar_line_q <= ar_line[pick_id];
      ar_priv_q <= ar_priv[pick_id];
    end
  end

  always_comb begin
    m_axi_ar = '0;
    m_axi_ar.id = AXI_ID_W'(ar_id_q);
    m_axi_ar.addr = {ar_line_q, {LINE_OFF_W{1'b0}}};
    m_axi_ar.len = FILL_LEN;
    m_axi_ar.size = FILL_SIZE;
    m_axi_ar.burst = BURST_INCR;
    m_axi_ar.cache = FILL_CACHE;
    m_axi_ar.prot = {1'b1, 1'b0, ar_priv_q};
  end

  assign m_axi_arvalid = ar_valid_q;

  // ---------------------------------------------------------------------------
  // READ BEAT REGISTER
  // ---------------------------------------------------------------------------
  logic rready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q   <= 1'b0;
      beat_valid <= 1'b0;
    end else begin
      rready_q   <= 1'b1;
      beat_valid <= m_axi_rvalid && rready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && rready_q) begin
      beat_id   <= ID_W'(m_axi_r.id);
      beat_data <= m_axi_r.data;
      beat_err  <= m_axi_r.resp[1];
      beat_last <= m_axi_r.last;
    end
  end

  assign m_axi_rready = rready_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  initial begin
    assert (MSHRS >= 2 && (MSHRS & (MSHRS - 1)) == 0)
    else $error("round-robin pick needs a power-of-two MSHR count");
  end
  a_ar_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_ar
  ));
  a_ar_one_per_id :
  assert property (@(posedge clk) disable iff (in_reset) m_axi_arvalid |-> !outstanding[ar_id_q]);
  a_r_known_id :
  assert property (@(posedge clk) disable iff (in_reset)
    m_axi_rvalid && m_axi_rready |-> (32'(m_axi_r.id) < MSHRS) && outstanding[ID_W'(m_axi_r.id)]);
`endif

endmodule
