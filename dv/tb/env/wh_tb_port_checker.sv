// Port rules and invariants of the front end, bound to its top level.
module wh_tb_port_checker
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input wh_apb_req_t apb_req,
    input wh_apb_rsp_t apb_rsp,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input wh_axi_ar_t m_axi_ar,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input wh_axi_r_t m_axi_r,
    input logic [CFG.deliver_w-1:0] deliver_valid,
    input wh_uop_t deliver_uop[CFG.deliver_w],
    input logic deliver_ready,
    input logic redirect_valid,
    input wh_redirect_t redirect,
    input logic commit_valid,
    input logic walk_req_valid,
    input logic walk_req_ready,
    input logic walk_rsp_valid,
    input wh_walk_rsp_t walk_rsp,
    input logic err_irq
);
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned LINE_W = PA_W - LINE_OFF_W;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // RESET SYNCHRONISATION SEEN AT THE PORTS
  logic [1:0] sync_count;
  logic in_service;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_count <= '0;
    else if (sync_count != 2'd3) sync_count <= sync_count + 2'd1;
  end

  assign in_service = rst_n && sync_count == 2'd3;

  // OUTSTANDING FILLS AND WALKS
  logic [IDS-1:0] fill_busy;
  logic [LINE_W-1:0] fill_line[IDS];
  logic walk_busy;
  logic ar_fire;
  logic r_last_fire;
  logic same_line_busy;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_r.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy <= '0;
      walk_busy <= 1'b0;
    end else begin
      if (r_last_fire) fill_busy[m_axi_r.id] <= 1'b0;
      if (ar_fire) fill_busy[m_axi_ar.id] <= 1'b1;
      if (walk_rsp_valid) walk_busy <= 1'b0;
      if (walk_req_valid && walk_req_ready) walk_busy <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) fill_line[m_axi_ar.id] <= m_axi_ar.addr[PA_W-1:LINE_OFF_W];
  end

  // A burst whose last beat lands in this cycle no longer counts.
  always_comb begin
    same_line_busy = 1'b0;
    for (int unsigned id = 0; id < IDS; id++) begin
      if (fill_busy[id] && !(r_last_fire && m_axi_r.id == AXI_ID_W'(id))
          && fill_line[id] == m_axi_ar.addr[PA_W-1:LINE_OFF_W]) begin
        same_line_busy = 1'b1;
      end
    end
  end

  // ASSERTIONS
  function automatic void port_error(string text);
    wh_tb_pkg::port_failures++;
    $error("%s", text);
  endfunction

  // reset
  reset_arvalid_a :
  assert property (@(posedge clk) !in_service |-> !m_axi_arvalid)
  else port_error("port: ARVALID while the block is in reset");

  reset_rready_a :
  assert property (@(posedge clk) !in_service |-> !m_axi_rready)
  else port_error("port: RREADY while the block is in reset");

  reset_deliver_a :
  assert property (@(posedge clk) !in_service |-> deliver_valid == '0)
  else port_error("port: delivery while the block is in reset");

  reset_walk_a :
  assert property (@(posedge clk) !in_service |-> !walk_req_valid)
  else port_error("port: walk request while the block is in reset");

  reset_pready_a :
  assert property (@(posedge clk) !in_service |-> !apb_rsp.pready)
  else port_error("port: PREADY while the block is in reset");

  rready_a :
  assert property (@(posedge clk) in_service |-> m_axi_rready)
  else port_error("port: RREADY low outside reset");

  // AXI read address
  ar_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_ar
  ))
  else port_error("port: AR changed or dropped before ARREADY");

  ar_format_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> m_axi_ar.len == 8'd1 && m_axi_ar.size == 3'd5
                   && m_axi_ar.burst == BURST_INCR && m_axi_ar.cache == 4'b1111
                   && m_axi_ar.addr[LINE_OFF_W-1:0] == '0 && m_axi_ar.prot[2]
                   && !m_axi_ar.prot[1] && 32'(m_axi_ar.id) < CFG.mshrs)
  else
    port_error($sformatf(
               "port: AR %h id %0d len %0d size %0d burst %0d cache %h prot %b",
               m_axi_ar.addr,
               m_axi_ar.id,
               m_axi_ar.len,
               m_axi_ar.size,
               m_axi_ar.burst,
               m_axi_ar.cache,
               m_axi_ar.prot
               ));

  ar_id_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_fire |-> !fill_busy[m_axi_ar.id] || (r_last_fire && m_axi_r.id == m_axi_ar.id))
  else port_error($sformatf("port: ARID %0d reused while its burst is outstanding", m_axi_ar.id));

  ar_line_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !same_line_busy)
  else
    port_error($sformatf("port: second fill of line %h while one is outstanding", m_axi_ar.addr));

  // delivery
  deliver_contiguous_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (deliver_valid & (deliver_valid + 1'b1)) == '0)
  else port_error($sformatf("port: deliver_valid %b not contiguous from slot 0", deliver_valid));

  deliver_held_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   deliver_valid[0] && !deliver_ready && !redirect_valid |=>
                   redirect_valid || (deliver_valid & $past(
      deliver_valid
  )) == $past(
      deliver_valid
  ))
  else port_error("port: a valid slot of a waiting delivery group went invalid");

  // The previous cycle's micro-op is kept in a register rather than taken
  // from $stable, because Verilator mixes up $past of a struct across the
  // iterations of a generate loop.
  for (genvar slot = 0; slot < CFG.deliver_w; slot++) begin : g_held
    wh_uop_t slot_uop;
    wh_uop_t slot_uop_q;
    logic slot_waiting_q;
    assign slot_uop = deliver_uop[slot];

    always_ff @(posedge clk) begin
      slot_uop_q <= slot_uop;
      slot_waiting_q <= rst_n && deliver_valid[slot] && !deliver_ready && !redirect_valid;
    end

    deliver_held_uop_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slot_waiting_q |-> redirect_valid || slot_uop == slot_uop_q)
    else port_error($sformatf("port: waiting micro-op in slot %0d changed", slot));
  end

  // walker
  walk_single_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   walk_req_valid && walk_req_ready |-> !walk_busy || walk_rsp_valid)
  else port_error("port: second walk while one is outstanding");

  // APB and interrupt
  apb_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_rsp.pready |-> apb_req.psel && apb_req.penable)
  else port_error("port: PREADY outside an access phase");

  reset_err_irq_a :
  assert property (@(posedge clk) !in_service |-> !err_irq)
  else port_error("port: err_irq high while the block is in reset");

  // ---------------------------------------------------------------------------
  // REDIRECT LATENCY
  // ---------------------------------------------------------------------------
  // Cycles from a backend redirect to the first micro-op valid at the port,
  // which must be the instruction at the target. A hot target was delivered
  // first after an earlier redirect to it, with no FENCE.I since, so it is
  // held in the micro-op cache. An I-cache hit is a target whose line no AR
  // fetched before the micro-op came. Only bare translation is classified,
  // where the target is its own physical address.
  int unsigned uc_redirect_limit;
  int unsigned ic_redirect_limit;
  bit latency_armed;
  bit latency_hot;
  bit latency_line_fetched;
  bit latency_bare;
  longint unsigned latency_cycle;
  longint unsigned latency_start;
  logic [VA_W-1:0] latency_target;
  bit hot_targets[logic [VA_W-1:0]];
  longint unsigned hot_samples;
  longint unsigned hot_max;
  longint unsigned hot_sum;
  longint unsigned ic_samples;
  longint unsigned ic_max;
  longint unsigned ic_sum;
  longint unsigned miss_samples;
  bit hot_redirect;  // the last redirect went to a hot target
  longint unsigned fence_redirects;
  longint unsigned fence_fills_in_flight;  // FENCE.I redirects with a fill outstanding

  initial begin
    uc_redirect_limit = 0;
    ic_redirect_limit = 0;
    void'($value$plusargs("uc_redirect_limit=%d", uc_redirect_limit));
    void'($value$plusargs("ic_redirect_limit=%d", ic_redirect_limit));
    latency_cycle = 0;
    hot_samples = 0;
    hot_max = 0;
    hot_sum = 0;
    ic_samples = 0;
    ic_max = 0;
    ic_sum = 0;
    miss_samples = 0;
    hot_redirect = 0;
    fence_redirects = 0;
    fence_fills_in_flight = 0;
  end

  always @(posedge clk) begin
    latency_cycle++;
    if (!in_service) begin
      latency_armed = 0;
      hot_targets.delete();
    end else if (redirect_valid) begin
      if (redirect.cause == RD_FENCE_I) begin
        hot_targets.delete();
        fence_redirects++;
        if (fill_busy != '0) fence_fills_in_flight++;
      end
      latency_armed = 1;
      latency_start = latency_cycle;
      latency_target = redirect.target[VA_W-1:0];
      latency_bare = (redirect.priv == PRIV_M || redirect.satp.mode == SATP_BARE)
                     && redirect.target[XLEN-1:VA_W] == '0;
      latency_hot = latency_bare && hot_targets.exists(latency_target);
      hot_redirect = latency_hot;
      latency_line_fetched = 0;
    end else if (latency_armed) begin
      if (ar_fire && m_axi_ar.addr[PA_W-1:LINE_OFF_W] == latency_target[PA_W-1:LINE_OFF_W]) begin
        latency_line_fetched = 1;
      end
      if (deliver_valid[0]) begin
        latency_armed = 0;
        redirect_sample(latency_cycle - latency_start, deliver_uop[0].pc);
      end
    end
  end

  function automatic void redirect_sample(longint unsigned latency, logic [VA_W-1:0] pc);
    if (!latency_bare) return;
    if (pc != latency_target) begin
      port_error($sformatf("port: first micro-op after a redirect to %h is at %h", latency_target,
                           pc));
      return;
    end
    if (latency_hot) begin
      hot_samples++;
      hot_sum += latency;
      if (latency > hot_max) hot_max = latency;
      if (uc_redirect_limit != 0 && latency > 64'(uc_redirect_limit)) begin
        port_error($sformatf("port: redirect to hot target %h took %0d cycles, limit %0d",
                             latency_target, latency, uc_redirect_limit));
      end
    end else if (!latency_line_fetched) begin
      ic_samples++;
      ic_sum += latency;
      if (latency > ic_max) ic_max = latency;
      if (ic_redirect_limit != 0 && latency > 64'(ic_redirect_limit)) begin
        port_error($sformatf("port: redirect to %h took %0d cycles on an I-cache hit, limit %0d",
                             latency_target, latency, ic_redirect_limit));
      end
    end else begin
      miss_samples++;
    end
    hot_targets[latency_target] = 1;
  endfunction

  final begin
    $display("measure: redirect_hot_samples %0d", hot_samples);
    if (hot_samples != 0) begin
      $display("measure: redirect_hot_latency_max %0d", hot_max);
      $display("measure: redirect_hot_latency_mean %0.2f", real'(hot_sum) / real'(hot_samples));
    end
    $display("measure: redirect_ic_samples %0d", ic_samples);
    if (ic_samples != 0) begin
      $display("measure: redirect_ic_latency_max %0d", ic_max);
      $display("measure: redirect_ic_latency_mean %0.2f", real'(ic_sum) / real'(ic_samples));
    end
    $display("measure: redirect_fill_samples %0d", miss_samples);
    $display("measure: fence_i_redirects %0d", fence_redirects);
    $display("measure: fence_i_with_fills_in_flight %0d", fence_fills_in_flight);
    // A limit with nothing to apply it to is a check that did not run.
    if (uc_redirect_limit != 0 && hot_samples == 0) begin
      $display("ERROR: no redirect to a hot target was measured");
    end
    if (ic_redirect_limit != 0 && ic_samples == 0) begin
      $display("ERROR: no redirect on an I-cache hit was measured");
    end
  end

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  // The cover points of the test plan, as seen at the ports. The coverage run
  // sums them over every test.
  wh_uop_t first_uop;
  assign first_uop = deliver_uop[0];

  c_ar_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);
  c_r_error :
  cover property (@(posedge clk) disable iff (!rst_n)
                  m_axi_rvalid && m_axi_r.resp != AXI_RESP_OKAY);
  c_r_back_to_back_ids :
  cover property (@(posedge clk) disable iff (!rst_n)
                  m_axi_rvalid && !m_axi_r.last ##1 m_axi_rvalid && m_axi_r.id != $past(
      m_axi_r.id
  ));
  c_full_group :
  cover property (@(posedge clk) disable iff (!rst_n) &deliver_valid && deliver_ready);
  c_group_waits :
  cover property (@(posedge clk) disable iff (!rst_n) deliver_valid[0] && !deliver_ready);
  c_redirect_drops_group :
  cover property (@(posedge clk) disable iff (!rst_n) redirect_valid && deliver_valid[0]);
  c_redirect_mispredict :
  cover property (@(posedge clk) disable iff (!rst_n)
                  redirect_valid && redirect.cause == RD_MISPREDICT);
  c_redirect_trap :
  cover property (@(posedge clk) disable iff (!rst_n) redirect_valid && redirect.cause == RD_TRAP);
  c_redirect_xret :
  cover property (@(posedge clk) disable iff (!rst_n) redirect_valid && redirect.cause == RD_XRET);
  c_redirect_fence_i :
  cover property (@(posedge clk) disable iff (!rst_n)
                  redirect_valid && redirect.cause == RD_FENCE_I);
  c_redirect_sfence :
  cover property (@(posedge clk) disable iff (!rst_n)
                  redirect_valid && redirect.cause == RD_SFENCE_VMA);
  c_redirect_refetch :
  cover property (@(posedge clk) disable iff (!rst_n)
                  redirect_valid && redirect.cause == RD_REFETCH);
  c_commit_with_redirect :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && redirect_valid);
  c_walk_waits :
  cover property (@(posedge clk) disable iff (!rst_n) walk_req_valid && !walk_req_ready);
  c_walk_page_fault :
  cover property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid && walk_rsp.page_fault);
  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) apb_rsp.pready && apb_rsp.pslverr);
  c_err_irq :
  cover property (@(posedge clk) disable iff (!rst_n) err_irq);
  c_uop_access_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
                  deliver_valid[0] && first_uop.exc_valid && first_uop.exc_cause == EXC_INSTR_ACCESS);
  c_uop_page_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
                  deliver_valid[0] && first_uop.exc_valid && first_uop.exc_cause == EXC_INSTR_PAGE);
  c_uop_split_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
                  deliver_valid[0] && first_uop.exc_valid && first_uop.len == 4'd4);
  c_uop_fused :
  cover property (@(posedge clk) disable iff (!rst_n) deliver_valid[0] && first_uop.fused);
  c_uop_line_crossing :
  cover property (@(posedge clk) disable iff (!rst_n)
                  deliver_valid[0] && !first_uop.exc_valid && first_uop.len == 4'd4
                  && first_uop.pc[5:0] == 6'd62);
  c_uop_page_crossing :
  cover property (@(posedge clk) disable iff (!rst_n)
                  deliver_valid[0] && !first_uop.exc_valid && first_uop.len == 4'd4
                  && first_uop.pc[11:0] == 12'hffe);
  c_redirect_hot_target :
  cover property (@(posedge clk) disable iff (!rst_n) hot_redirect);
  c_fence_i_fill_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
                  redirect_valid && redirect.cause == RD_FENCE_I && fill_busy != '0);
  c_redirect_on_last_beat :
  cover property (@(posedge clk) disable iff (!rst_n) redirect_valid && r_last_fire);

endmodule
