// Wetterhorn instruction front end, top level.
module wh_ifu
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_BUILD,
    parameter type uop_t = wh_uop_t,
    parameter type redirect_t = wh_redirect_t,
    parameter type commit_t = wh_commit_t,
    parameter type walk_req_t = wh_walk_req_t,
    parameter type walk_rsp_t = wh_walk_rsp_t,
    parameter type axi_ar_t = wh_axi_ar_t,
    parameter type axi_r_t = wh_axi_r_t,
    parameter type apb_req_t = wh_apb_req_t,
    parameter type apb_rsp_t = wh_apb_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic [XLEN-1:0] boot_pc,

    // APB4 slave
    input  apb_req_t apb_req,
    output apb_rsp_t apb_rsp,

    // AXI4 read manager
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output axi_ar_t m_axi_ar,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input axi_r_t m_axi_r,

    // Micro-op delivery
    output logic [CFG.deliver_w-1:0] deliver_valid,
    output uop_t deliver_uop[CFG.deliver_w],
    input logic deliver_ready,

    // Backend
    input logic redirect_valid,
    input redirect_t redirect,
    input logic commit_valid,
    input commit_t commit,

    // Page walker
    output logic walk_req_valid,
    input logic walk_req_ready,
    output walk_req_t walk_req,
    input logic walk_rsp_valid,
    input walk_rsp_t walk_rsp,

    output logic err_irq
);

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic rst_sync_n;
  logic port_en;

  wh_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Valids and readies leave the block through this gate. It opens in the
  // cycle after the boot restart and is closed by either reset at once, even
  // before the first clock edge has reset the flops behind it.
  logic ports_open_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ports_open_q <= 1'b0;
    end else begin
      ports_open_q <= 1'b1;
    end
  end

  assign port_en = rst_n & rst_sync_n & ports_open_q;

  // Inputs that start work are taken through the same gate. The FTQ and the
  // rest leave reset in cycle 2, which the boot restart takes, so a commit,
  // walk response or read beat presented then would otherwise be taken.
  logic redirect_in_valid;
  logic commit_in_valid;
  logic walk_rsp_in_valid;
  logic axi_rvalid;

  assign redirect_in_valid = redirect_valid & port_en;
  assign commit_in_valid = commit_valid & port_en;
  assign walk_rsp_in_valid = walk_rsp_valid & port_en;
  assign axi_rvalid = m_axi_rvalid & port_en;

  // An APB access phase that already stands when the ports open reaches the
  // register block as a setup phase first, so it completes one cycle later.
  logic apb_open_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      apb_open_q <= 1'b0;
    end else begin
      apb_open_q <= ports_open_q;
    end
  end

  // ---------------------------------------------------------------------------
  // INTERNAL NETS
  // ---------------------------------------------------------------------------
  wh_flush_t flush;
  wh_restart_t restart;
  wh_sfence_t sfence;
  logic fence_i;
  wh_priv_e priv;
  wh_satp_t satp;
  logic [XLEN-1:0] hi_tval;
  logic xlate_on;

  // BPU to FTQ
  logic ftq_wr_valid;
  logic ftq_wr_ready;
  wh_block_t ftq_wr_block;
  wh_ftq_ptr_t ftq_wr_ptr;
  logic ftq_ovr_valid;
  wh_ftq_ptr_t ftq_ovr_ptr;
  wh_block_t ftq_ovr_block;
  logic ftq_meta_valid;
  wh_ftq_ptr_t ftq_meta_ptr;
  logic [BPU_META_W-1:0] ftq_meta;
  logic [BPU_CKPT_W-1:0] ftq_ckpt;
  logic ckpt_rd_valid;
  logic [BPU_CKPT_W-1:0] ckpt_rd_data;
  logic train_valid;
  logic train_ready;
  logic bpu_train_ready;
  logic ras_train_ready;
  logic cgp_train_ready;
  wh_train_t train;
  logic bpu_wrap;
  logic ras_full_stall;

  // BPU and return stack
  wh_ras_ckpt_t ras_ckpt;
  logic ras_full;
  logic ras_act_valid;
  wh_ras_act_t ras_act;
  logic ras_ovr_valid;
  wh_ras_ckpt_t ras_ovr_ckpt;
  wh_ras_act_t ras_ovr_act;
  logic ras_ckpt_rd_valid;
  wh_ras_ckpt_t ras_ckpt_rd;
  wh_err_t ras_err;
  logic ras_ev_mismatch;

  // Return-stack frame reads of the call-graph walker
  logic ras_walk_rd_valid;
  wh_ras_frame_t ras_walk_rd_frame;
  logic ras_walk_rsp_valid;
  wh_ras_frame_rsp_t ras_walk_rsp;
  logic ras_caller_rd_valid;
  wh_ras_frame_t ras_caller_rd_frame;
  wh_ras_frame_rsp_t ras_caller_rsp;
  logic ras_walk_restore_valid;
  logic [RAS_FRAME_ALLOC_W-1:0] ras_walk_restore_alloc;

  // BPU to call-graph prefetcher
  logic call_pred_valid;
  wh_call_pred_t call_pred;

  // FTQ to fetch
  logic fetch_valid;
  logic fetch_ready;
  wh_ftq_ptr_t fetch_ptr;
  wh_block_t fetch_block;
  logic ra_valid;
  logic ra_ready;
  logic ic_ra_ready;
  wh_line_req_t ra_req;
  logic ftq_full;
  logic ftq_owed;

  // Micro-op cache
  logic ic_fetch_valid;
  logic ic_fetch_ready;
  logic uc_itlb_own;
  logic uc_itlb_req_valid;
  logic [VA_W-1:0] uc_itlb_req_va;
  logic uc_itlb_req_hi_fault;
  logic ic_itlb_req_valid;
  logic [VA_W-1:0] ic_itlb_req_va;
  logic ic_itlb_req_hi_fault;
  logic uc_ic_wr_en;
  logic uc_ic_drop;
  logic [CFG.deliver_w-1:0] uc_wr_valid;
  uop_t uc_wr_uop[CFG.deliver_w];
  logic uc_refetch_valid;
  wh_ftq_ptr_t uc_refetch_ptr;
  logic [BLOCK_OFF_W:0] uc_refetch_off;
  logic uc_redirect_valid;
  wh_pd_redirect_t uc_redirect;
  logic uc_redirect_taken;
  logic uc_busy;
  wh_err_t uc_err;

  // Translation
  logic itlb_dm_req_valid;
  logic [VA_W-1:0] itlb_dm_req_va;
  logic itlb_dm_req_hi_fault;
  wh_xlate_t itlb_dm_rsp;
  logic itlb_pf_req_valid;
  logic [VA_W-1:0] itlb_pf_req_va;
  wh_xlate_t itlb_pf_rsp;
  logic itlb_walk_busy;

  // I-cache to aligner
  logic fpkt_valid;
  logic fpkt_ready;
  wh_fetch_pkt_t fpkt;
  logic ic_demand_wait;
  wh_err_t ic_err;
  logic [1:0] ic_ev_demand_miss;
  logic ic_ev_pf_issued;
  logic ic_ev_pf_used;
  logic [2:0] ic_ev_pf_dropped;
  wh_ic_inval_t [1:0] ic_uc_inval;
  wh_cgp_events_t ic_cgp_ev;

  // Call-graph prefetch requests
  logic cgp_valid;
  logic cgp_ready;
  wh_cgp_req_t cgp_req;
  logic [4:0] cgp_pf_cap;

  // Aligner to decoder
  logic [CFG.decode_w-1:0] inst_valid;
  wh_inst_t inst[CFG.decode_w];
  logic inst_ready;
  logic pd_redirect_valid;
  wh_pd_redirect_t pd_redirect;
  logic pd_valid;
  wh_ftq_ptr_t pd_ptr;
  wh_pd_info_t pd;
  logic uc_pd_valid;
  wh_ftq_ptr_t uc_pd_ptr;
  wh_pd_info_t uc_pd;
  logic ftq_pd_valid;
  wh_ftq_ptr_t ftq_pd_ptr;
  wh_pd_info_t ftq_pd;

  // The micro-op path's summary wins a collision, because in micro-op mode
  // the aligner sees only copies that are dropped.
  assign ftq_pd_valid = uc_pd_valid || pd_valid;
  assign ftq_pd_ptr = uc_pd_valid ? uc_pd_ptr : pd_ptr;
  assign ftq_pd = uc_pd_valid ? uc_pd : pd;
  logic aligner_holds_parcel;

  // Decoder to micro-op queue
  logic [CFG.decode_w-1:0] dec_valid;
  uop_t dec_uop[CFG.decode_w];
  logic dec_ready;
  logic [CFG.deliver_w-1:0] uq_wr_valid;
  uop_t uq_wr_uop[CFG.deliver_w];
  logic uq_wr_ready;
  logic uq_wr_fire;
  logic [3:0] uq_wr_written;
  wh_ftq_ptr_t uq_wr_last_ptr;
  logic [BLOCK_OFF_W:0] uq_wr_last_end;
  logic uq_room;
  logic uq_deliver_fire;
  wh_err_t wd_err;

  // Error sources of the register block: I-cache, watchdog, micro-op cache,
  // shadow stack
  localparam int unsigned REG_ERR_SOURCES = 4;
  wh_settings_t settings;
  wh_perf_t perf;

  logic axi_arvalid;
  logic axi_rready;
  logic [CFG.deliver_w-1:0] uq_deliver_valid;
  logic itlb_walk_req_valid;

  // ---------------------------------------------------------------------------
  // RECOVERY
  // ---------------------------------------------------------------------------
  wh_recovery #(
      .CFG(CFG),
      .redirect_t(redirect_t)
  ) u_recovery (
      .clk(clk),
      .rst_n(rst_sync_n),
      .boot_pc(boot_pc),
      .redirect_valid(redirect_in_valid),
      .redirect(redirect),
      .pd_redirect_valid(pd_redirect_valid),
      .pd_redirect(pd_redirect),
      .uc_redirect_valid(uc_redirect_valid),
      .uc_redirect(uc_redirect),
      .uc_redirect_taken(uc_redirect_taken),
      .bpu_ovr_valid(ftq_ovr_valid),
      .bpu_ovr_ptr(ftq_ovr_ptr),
      .bpu_wrap(bpu_wrap),
      .uc_refetch_valid(uc_refetch_valid),
      .uc_refetch_ptr(uc_refetch_ptr),
      .uc_refetch_off(uc_refetch_off),
      .uq_wr_fire(uq_wr_fire),
      .uq_wr_last_ptr(uq_wr_last_ptr),
      .uq_wr_last_end(uq_wr_last_end),
      .uq_room(uq_room),
      .uq_deliver_fire(uq_deliver_fire),
      // A P1 wait for a return-stack slot waits on commits, like a full FTQ.
      .ftq_full(ftq_full || ras_full_stall),
      .ftq_owed(ftq_owed),
      .aligner_holds_parcel(aligner_holds_parcel),
      .ic_demand_wait(ic_demand_wait),
      .itlb_walk_busy(itlb_walk_busy),
      .uc_busy(uc_busy),
      .wd_en(settings.wd_en),
      .wd_limit(settings.wd_limit),
      .flush(flush),
      .restart(restart),
      .sfence(sfence),
      .fence_i(fence_i),
      .priv(priv),
      .satp(satp),
      .hi_tval(hi_tval),
      .wd_err(wd_err)
  );

  // ---------------------------------------------------------------------------
  // PREDICTION
  // ---------------------------------------------------------------------------
  wh_bpu #(
      .CFG(CFG)
  ) u_bpu (
      .clk(clk),
      .rst_n(rst_sync_n),
      .flush(flush),
      .restart(restart),
      .ftq_wr_valid(ftq_wr_valid),
      .ftq_wr_ready(ftq_wr_ready),
      .ftq_wr_block(ftq_wr_block),
      .ftq_wr_ptr(ftq_wr_ptr),
      .ftq_ovr_valid(ftq_ovr_valid),
      .ftq_ovr_ptr(ftq_ovr_ptr),
      .ftq_ovr_block(ftq_ovr_block),
      .ftq_meta_valid(ftq_meta_valid),
      .ftq_meta_ptr(ftq_meta_ptr),
      .ftq_meta(ftq_meta),
      .ftq_ckpt(ftq_ckpt),
      .ckpt_rd_valid(ckpt_rd_valid),
      .ckpt_rd_data(ckpt_rd_data),
      .train_valid(train_valid && ras_train_ready && cgp_train_ready),
      .train_ready(bpu_train_ready),
      .train(train),
      .ras_full_stall(ras_full_stall),
      .xlate(xlate_on),
      .wrap(bpu_wrap),
      .tage_en(settings.tage_en),
      .ittage_en(settings.ittage_en),
      .ras_ckpt(ras_ckpt),
      .ras_full(ras_full),
      .ras_act_valid(ras_act_valid),
      .ras_act(ras_act),
      .ras_ovr_valid(ras_ovr_valid),
      .ras_ovr_ckpt(ras_ovr_ckpt),
      .ras_ovr_act(ras_ovr_act),
      .ras_ckpt_rd_valid(ras_ckpt_rd_valid),
      .ras_ckpt_rd(ras_ckpt_rd),
      .ras_caller_rd_valid(ras_caller_rd_valid),
      .ras_caller_rd_frame(ras_caller_rd_frame),
      .ras_caller_rsp(ras_caller_rsp),
      .call_pred_valid(call_pred_valid),
      .call_pred(call_pred)
  );

  wh_ras #(
      .CFG(CFG)
  ) u_ras (
      .clk(clk),
      .rst_n(rst_sync_n),
      .restart(restart),
      .ras_en(settings.ras_en),
      .act_valid(ras_act_valid),
      .act(ras_act),
      .ovr_valid(ras_ovr_valid),
      .ovr_ckpt(ras_ovr_ckpt),
      .ovr_act(ras_ovr_act),
      .ckpt_rd_valid(ras_ckpt_rd_valid),
      .ckpt_rd(ras_ckpt_rd),
      .ckpt(ras_ckpt),
      .full(ras_full),
      .train_valid(train_valid && bpu_train_ready && cgp_train_ready),
      .train_ready(ras_train_ready),
      .train(train),
      .walk_rd_valid(ras_walk_rd_valid),
      .walk_rd_frame(ras_walk_rd_frame),
      .walk_rsp_valid(ras_walk_rsp_valid),
      .walk_rsp(ras_walk_rsp),
      .walk_restore_valid(ras_walk_restore_valid),
      .walk_restore_alloc(ras_walk_restore_alloc),
      .call_rd_valid(ras_caller_rd_valid),
      .call_rd_frame(ras_caller_rd_frame),
      .call_rsp(ras_caller_rsp),
      .err(ras_err),
      .ev_mismatch(ras_ev_mismatch)
  );

  // A retired block leaves the FTQ when every consumer takes it. No ready
  // depends on its valid, so the cross gating has no loop.
  assign train_ready = bpu_train_ready && ras_train_ready && cgp_train_ready;

  wh_ftq #(
      .CFG(CFG),
      .commit_t(commit_t)
  ) u_ftq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .flush(flush),
      .restart(restart),
      .commit_valid(commit_in_valid),
      .commit(commit),
      .wr_valid(ftq_wr_valid),
      .wr_ready(ftq_wr_ready),
      .wr_block(ftq_wr_block),
      .wr_ptr(ftq_wr_ptr),
      .ovr_valid(ftq_ovr_valid),
      .ovr_ptr(ftq_ovr_ptr),
      .ovr_block(ftq_ovr_block),
      .meta_valid(ftq_meta_valid),
      .meta_ptr(ftq_meta_ptr),
      .meta(ftq_meta),
      .ckpt(ftq_ckpt),
      .ckpt_rd_valid(ckpt_rd_valid),
      .ckpt_rd_data(ckpt_rd_data),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_ptr(fetch_ptr),
      .fetch_block(fetch_block),
      .ra_valid(ra_valid),
      .ra_ready(ra_ready),
      .ra_req(ra_req),
      .pd_valid(ftq_pd_valid),
      .pd_ptr(ftq_pd_ptr),
      .pd(ftq_pd),
      .full(ftq_full),
      .owed(ftq_owed)
  );

  // ---------------------------------------------------------------------------
  // TRANSLATION
  // ---------------------------------------------------------------------------
  wh_itlb #(
      .CFG(CFG),
      .walk_req_t(walk_req_t),
      .walk_rsp_t(walk_rsp_t)
  ) u_itlb (
      .clk(clk),
      .rst_n(rst_sync_n),
      .priv(priv),
      .satp(satp),
      .sfence(sfence),
      .flush_all(flush.valid && flush.all),
      .dm_req_valid(itlb_dm_req_valid),
      .dm_req_va(itlb_dm_req_va),
      .dm_req_hi_fault(itlb_dm_req_hi_fault),
      .dm_rsp(itlb_dm_rsp),
      .pf_req_valid(itlb_pf_req_valid),
      .pf_req_va(itlb_pf_req_va),
      .pf_rsp(itlb_pf_rsp),
      .walk_req_valid(itlb_walk_req_valid),
      .walk_req_ready(walk_req_ready && port_en),
      .walk_req(walk_req),
      .walk_rsp_valid(walk_rsp_in_valid),
      .walk_rsp(walk_rsp),
      .walk_busy(itlb_walk_busy)
  );

  // The micro-op cache owns the demand port in micro-op mode, when the I-cache
  // takes no blocks.
  assign itlb_dm_req_valid = uc_itlb_own ? uc_itlb_req_valid : ic_itlb_req_valid;
  assign itlb_dm_req_va = uc_itlb_own ? uc_itlb_req_va : ic_itlb_req_va;
  assign itlb_dm_req_hi_fault = uc_itlb_own ? uc_itlb_req_hi_fault : ic_itlb_req_hi_fault;

  // ---------------------------------------------------------------------------
  // MICRO-OP CACHE
  // ---------------------------------------------------------------------------
  wh_uop_cache #(
      .CFG  (CFG),
      .IN_W (CFG.decode_w),
      .uop_t(uop_t)
  ) u_uop_cache (
      .clk(clk),
      .rst_n(rst_sync_n),
      .flush(flush),
      .restart(restart),
      .fence_i(fence_i),
      .uc_en(settings.uc_en),
      .parity_en(settings.parity_en),
      .uc_enter(settings.uc_enter),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_ptr(fetch_ptr),
      .fetch_block(fetch_block),
      .ic_fetch_valid(ic_fetch_valid),
      .ic_fetch_ready(ic_fetch_ready),
      .ovr_valid(ftq_ovr_valid),
      .ovr_ptr(ftq_ovr_ptr),
      .ovr_block(ftq_ovr_block),
      .itlb_own(uc_itlb_own),
      .itlb_req_valid(uc_itlb_req_valid),
      .itlb_req_va(uc_itlb_req_va),
      .itlb_req_hi_fault(uc_itlb_req_hi_fault),
      .itlb_rsp(itlb_dm_rsp),
      .ic_uop_valid(dec_valid),
      .ic_uop(dec_uop),
      .ic_wr_en(uc_ic_wr_en),
      .ic_drop(uc_ic_drop),
      .uq_ready(uq_wr_ready),
      .uq_wr_fire(uq_wr_fire),
      .uq_wr_last_ptr(uq_wr_last_ptr),
      .uq_wr_last_end(uq_wr_last_end),
      .wr_valid(uc_wr_valid),
      .wr_uop(uc_wr_uop),
      .ic_inval(ic_uc_inval),
      .refetch_valid(uc_refetch_valid),
      .refetch_ptr(uc_refetch_ptr),
      .refetch_off(uc_refetch_off),
      .redirect_valid(uc_redirect_valid),
      .redirect(uc_redirect),
      .redirect_taken(uc_redirect_taken),
      .busy(uc_busy),
      .pd_valid(uc_pd_valid),
      .pd_ptr(uc_pd_ptr),
      .pd(uc_pd),
      .err(uc_err)
  );

  // ---------------------------------------------------------------------------
  // CALL-GRAPH PREFETCH
  // ---------------------------------------------------------------------------
  wh_cgp #(
      .CFG(CFG),
      .line_req_t(wh_cgp_req_t)
  ) u_cgp (
      .clk(clk),
      .rst_n(rst_sync_n),
      .enable(settings.cgp_en),
      .fence_i(fence_i),
      .flush(flush),
      .lookahead(settings.cgp_lookahead),
      .call_pred_valid(call_pred_valid),
      .call_pred(call_pred),
      .restart(restart),
      .ras_ckpt_valid(ras_ckpt_rd_valid),
      .ras_ckpt(ras_ckpt_rd),
      .ras_rd_valid(ras_walk_rd_valid),
      .ras_rd_frame(ras_walk_rd_frame),
      .ras_rsp_valid(ras_walk_rsp_valid),
      .ras_rsp(ras_walk_rsp),
      .ras_restore_valid(ras_walk_restore_valid),
      .ras_restore_alloc(ras_walk_restore_alloc),
      .train_valid(train_valid && bpu_train_ready && ras_train_ready),
      .train_ready(cgp_train_ready),
      .train(train),
      .cgp_valid(cgp_valid),
      .cgp_ready(cgp_ready),
      .cgp_req(cgp_req),
      .cgp_ev(ic_cgp_ev),
      .throttle_window(settings.throttle_window),
      .throttle_hi(settings.throttle_hi),
      .throttle_lo(settings.throttle_lo),
      .pf_cap_setting(settings.pf_cap),
      .pf_cap(cgp_pf_cap)
  );

  // ---------------------------------------------------------------------------
  // INSTRUCTION CACHE
  // ---------------------------------------------------------------------------
  wh_icache #(
      .CFG(CFG),
      .axi_ar_t(axi_ar_t),
      .axi_r_t(axi_r_t)
  ) u_icache (
      .clk(clk),
      .rst_n(rst_sync_n),
      .flush(flush),
      .fence_i(fence_i),
      .priv(priv),
      .parity_en(settings.parity_en),
      .pf_cap(cgp_pf_cap),
      .fetch_valid(ic_fetch_valid),
      .fetch_ready(ic_fetch_ready),
      .fetch_ptr(fetch_ptr),
      .fetch_block(fetch_block),
      .ovr_valid(ftq_ovr_valid),
      .ovr_ptr(ftq_ovr_ptr),
      .ovr_block(ftq_ovr_block),
      .itlb_dm_req_valid(ic_itlb_req_valid),
      .itlb_dm_req_va(ic_itlb_req_va),
      .itlb_dm_req_hi_fault(ic_itlb_req_hi_fault),
      .itlb_dm_rsp(itlb_dm_rsp),
      .itlb_walk_busy(itlb_walk_busy),
      .ra_valid(ra_valid && settings.ftq_pf_en),
      .ra_ready(ic_ra_ready),
      .ra_req(ra_req),
      .cgp_valid(cgp_valid),
      .cgp_ready(cgp_ready),
      .cgp_req(cgp_req),
      .itlb_pf_req_valid(itlb_pf_req_valid),
      .itlb_pf_req_va(itlb_pf_req_va),
      .itlb_pf_rsp(itlb_pf_rsp),
      .fpkt_valid(fpkt_valid),
      .fpkt_ready(fpkt_ready),
      .fpkt(fpkt),
      .m_axi_arvalid(axi_arvalid),
      .m_axi_arready(m_axi_arready && port_en),
      .m_axi_ar(m_axi_ar),
      .m_axi_rvalid(axi_rvalid),
      .m_axi_rready(axi_rready),
      .m_axi_r(m_axi_r),
      .demand_wait(ic_demand_wait),
      .err(ic_err),
      .ev_demand_miss(ic_ev_demand_miss),
      .ev_pf_issued(ic_ev_pf_issued),
      .ev_pf_used(ic_ev_pf_used),
      .ev_pf_dropped(ic_ev_pf_dropped),
      .uc_inval(ic_uc_inval),
      .cgp_ev(ic_cgp_ev)
  );

  // With run-ahead disabled its requests are taken and dropped, so the FTQ's
  // prefetch pointer keeps moving.
  assign ra_ready = settings.ftq_pf_en ? ic_ra_ready : 1'b1;

  // ---------------------------------------------------------------------------
  // ALIGNER AND DECODER
  // ---------------------------------------------------------------------------
  // Fetch addresses are translated outside M-mode when satp selects a mode.
  assign xlate_on = (priv != PRIV_M) && (satp.mode != 4'(SATP_BARE));

  wh_aligner #(
      .CFG(CFG)
  ) u_aligner (
      .clk(clk),
      .rst_n(rst_sync_n),
      .flush(flush),
      .hi_tval(hi_tval),
      .xlate_on(xlate_on),
      .fpkt_valid(fpkt_valid),
      .fpkt_ready(fpkt_ready),
      .fpkt(fpkt),
      .inst_valid(inst_valid),
      .inst(inst),
      .inst_ready(inst_ready),
      .pd_redirect_valid(pd_redirect_valid),
      .pd_redirect(pd_redirect),
      .pd_valid(pd_valid),
      .pd_ptr(pd_ptr),
      .pd(pd),
      .holds_parcel(aligner_holds_parcel)
  );

  wh_decoder #(
      .CFG  (CFG),
      .uop_t(uop_t)
  ) u_decoder (
      .clk(clk),
      .rst_n(rst_sync_n),
      .flush(flush),
      .inst_valid(inst_valid),
      .inst(inst),
      .inst_ready(inst_ready),
      .uop_valid(dec_valid),
      .uop(dec_uop),
      .uop_ready(dec_ready)
  );

  // ---------------------------------------------------------------------------
  // MICRO-OP QUEUE
  // ---------------------------------------------------------------------------
  // One write port for both paths. The decoder is held while the micro-op
  // cache writes or refetches, and drained into nothing in micro-op mode.
  always_comb begin
    for (int j = 0; j < CFG.deliver_w; j++) begin
      uq_wr_valid[j] = uc_wr_valid[j];
      uq_wr_uop[j]   = uc_wr_uop[j];
      if (j < CFG.decode_w && uc_wr_valid == '0) begin
        uq_wr_valid[j] = dec_valid[j] && uc_ic_wr_en;
        uq_wr_uop[j]   = dec_uop[j];
      end
    end
  end

  assign dec_ready = uc_ic_wr_en ? uq_wr_ready : uc_ic_drop;

  wh_uop_queue #(
      .CFG  (CFG),
      .WR_W (CFG.deliver_w),
      .uop_t(uop_t)
  ) u_uop_queue (
      .clk(clk),
      .rst_n(rst_sync_n),
      .flush(flush),
      .wr_valid(uq_wr_valid),
      .wr_uop(uq_wr_uop),
      .wr_ready(uq_wr_ready),
      .wr_fire(uq_wr_fire),
      .wr_written(uq_wr_written),
      .wr_last_ptr(uq_wr_last_ptr),
      .wr_last_end(uq_wr_last_end),
      .deliver_valid(uq_deliver_valid),
      .deliver_uop(deliver_uop),
      .deliver_ready(deliver_ready && port_en),
      .room(uq_room),
      .deliver_fire(uq_deliver_fire)
  );
  assign m_axi_arvalid  = axi_arvalid & port_en;
  assign m_axi_rready   = axi_rready & port_en;
  assign deliver_valid  = uq_deliver_valid & {CFG.deliver_w{port_en}};
  assign walk_req_valid = itlb_walk_req_valid & port_en;

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  // The slave sees no access before the ports open, so an access held off by
  // the gate is not also taken by it.
  apb_req_t regs_apb_req;
  apb_rsp_t regs_apb_rsp;
  wh_err_t reg_err[REG_ERR_SOURCES];
  logic regs_err_irq;

  always_comb begin
    regs_apb_req = apb_req;
    regs_apb_req.psel = apb_req.psel & port_en;
    regs_apb_req.penable = apb_req.penable & port_en & apb_open_q;
    apb_rsp = regs_apb_rsp;
    apb_rsp.pready = regs_apb_rsp.pready & port_en;
  end

  assign err_irq = regs_err_irq & port_en;

  assign reg_err[0] = ic_err;
  assign reg_err[1] = wd_err;
  assign reg_err[2] = uc_err;
  assign reg_err[3] = ras_err;

  always_comb begin
    perf = '0;
    perf.block = ftq_wr_valid && ftq_wr_ready && !ftq_ovr_valid && !restart.valid;
    perf.uops_ic = (uc_wr_valid == '0) ? uq_wr_written : 4'd0;
    perf.uops_uc = (uc_wr_valid == '0) ? 4'd0 : uq_wr_written;
    perf.demand_miss = ic_ev_demand_miss;
    perf.pf_issued = ic_ev_pf_issued;
    perf.pf_used = ic_ev_pf_used;
    perf.pf_dropped = 3'(ic_ev_pf_dropped);
    perf.mispredict = redirect_in_valid && redirect.cause == RD_MISPREDICT;
    perf.shadow_mismatch = ras_ev_mismatch;
    perf.watchdog = wd_err.valid;
    perf.cgp_issued = ic_cgp_ev.issued;
    perf.cgp_used = ic_cgp_ev.used;
  end

  wh_regs #(
      .CFG(CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .ERR_SOURCES(REG_ERR_SOURCES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_sync_n),
      .apb_req(regs_apb_req),
      .apb_rsp(regs_apb_rsp),
      .settings(settings),
      .perf(perf),
      .err_in(reg_err),
      .err_irq(regs_err_irq)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The queue reports its write as offered, before the flush. Recovery and
  // the micro-op cache correct the report for every flush but an early
  // redirect or an override, which never drop a micro-op offered with them.
  logic uq_offer_flushed;

  always_comb begin
    uq_offer_flushed = 1'b0;
    for (int j = 0; j < CFG.deliver_w; j++) begin
      if (uq_wr_valid[j] && !ftq_older(wh_ftq_ptr_t'(uq_wr_uop[j].ftq_ptr), flush.ptr)) begin
        uq_offer_flushed = 1'b1;
      end
    end
  end

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_uq_report_exact :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    flush.valid && !flush.all && flush.src inside {FL_PREDECODE, FL_OVERRIDE} && uq_wr_fire
        |-> !uq_offer_flushed);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
