// One AXI read burst per ID at the I-cache fill port, bound into wh_icache.
module wh_icache_axi_id_sva
  import wh_pkg::*;
#(
    parameter type axi_ar_t = wh_axi_ar_t,
    parameter type axi_r_t  = wh_axi_r_t
) (
    input logic clk,
    input logic rst_n,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input axi_ar_t m_axi_ar,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input axi_r_t m_axi_r
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  logic [IDS-1:0] out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_r.last) out_q[m_axi_r.id] <= 1'b0;
      if (m_axi_arvalid && m_axi_arready) out_q[m_axi_ar.id] <= 1'b1;
    end
  end

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  sva_axi_one_burst_per_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && m_axi_arready |-> !out_q[m_axi_ar.id]);
  sva_axi_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && m_axi_ar == $past(
      m_axi_ar
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wh_icache wh_icache_axi_id_sva #(
    .axi_ar_t(axi_ar_t),
    .axi_r_t (axi_r_t)
) u_icache_axi_id_sva (.*);
