// Reset of the routed recovery netlist from unknown register values.
module tb_recovery_gate;
  import wh_pkg::*;

  localparam string GATE_NAME = "tb_recovery_gate";
  localparam logic [XLEN-1:0] BOOT_PC = 64'h0000_0000_8000_0000;

  `include "wh_gate_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic [XLEN-1:0] boot_pc;
  logic redirect_valid;
  wh_redirect_t redirect;
  logic pd_redirect_valid;
  wh_pd_redirect_t pd_redirect;
  logic uc_redirect_valid;
  wh_pd_redirect_t uc_redirect;
  logic uc_redirect_taken;
  logic bpu_ovr_valid;
  wh_ftq_ptr_t bpu_ovr_ptr;
  logic uc_refetch_valid;
  wh_ftq_ptr_t uc_refetch_ptr;
  logic [BLOCK_OFF_W:0] uc_refetch_off;
  logic uq_wr_fire;
  wh_ftq_ptr_t uq_wr_last_ptr;
  logic [BLOCK_OFF_W:0] uq_wr_last_end;
  logic uq_room;
  logic uq_deliver_fire;
  logic ftq_full;
  logic ftq_owed;
  logic aligner_holds_parcel;
  logic ic_demand_wait;
  logic itlb_walk_busy;
  logic uc_busy;
  logic wd_en;
  logic [15:0] wd_limit;
  wh_flush_t flush;
  wh_restart_t restart;
  wh_sfence_t sfence;
  logic fence_i;
  logic [$bits(wh_priv_e)-1:0] priv;  // a plain vector at the netlist port
  wh_satp_t satp;
  logic [XLEN-1:0] hi_tval;
  wh_err_t wd_err;

  wh_recovery dut (
      .clk(clk),
      .rst_n(rst_n),
      .boot_pc(boot_pc),
      .redirect_valid(redirect_valid),
      .redirect(redirect),
      .pd_redirect_valid(pd_redirect_valid),
      .pd_redirect(pd_redirect),
      .uc_redirect_valid(uc_redirect_valid),
      .uc_redirect(uc_redirect),
      .uc_redirect_taken(uc_redirect_taken),
      .bpu_ovr_valid(bpu_ovr_valid),
      .bpu_ovr_ptr(bpu_ovr_ptr),
      .uc_refetch_valid(uc_refetch_valid),
      .uc_refetch_ptr(uc_refetch_ptr),
      .uc_refetch_off(uc_refetch_off),
      .uq_wr_fire(uq_wr_fire),
      .uq_wr_last_ptr(uq_wr_last_ptr),
      .uq_wr_last_end(uq_wr_last_end),
      .uq_room(uq_room),
      .uq_deliver_fire(uq_deliver_fire),
      .ftq_full(ftq_full),
      .ftq_owed(ftq_owed),
      .aligner_holds_parcel(aligner_holds_parcel),
      .ic_demand_wait(ic_demand_wait),
      .itlb_walk_busy(itlb_walk_busy),
      .uc_busy(uc_busy),
      .wd_en(wd_en),
      .wd_limit(wd_limit),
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
  // IDLE INPUTS
  // ---------------------------------------------------------------------------
  initial begin
    boot_pc = BOOT_PC;
    redirect_valid = 1'b0;
    redirect = '0;
    pd_redirect_valid = 1'b0;
    pd_redirect = '0;
    uc_redirect_valid = 1'b0;
    uc_redirect = '0;
    bpu_ovr_valid = 1'b0;
    bpu_ovr_ptr = '0;
    uc_refetch_valid = 1'b0;
    uc_refetch_ptr = '0;
    uc_refetch_off = '0;
    uq_wr_fire = 1'b0;
    uq_wr_last_ptr = '0;
    uq_wr_last_end = '0;
    uq_room = 1'b1;
    uq_deliver_fire = 1'b0;
    ftq_full = 1'b0;
    ftq_owed = 1'b0;
    aligner_holds_parcel = 1'b0;
    ic_demand_wait = 1'b0;
    itlb_walk_busy = 1'b0;
    uc_busy = 1'b0;
    wd_en = 1'b1;
    wd_limit = 16'd1024;
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Every valid, the privilege state and the fence pulse must be known from
  // the reset edge on, and a payload whenever its valid is high.
  int restarts = 0;

  always @(negedge clk) begin
    if (checking) begin
      check_known("flush.valid", $isunknown(flush.valid));
      check_known("restart.valid", $isunknown(restart.valid));
      check_known("sfence.valid", $isunknown(sfence.valid));
      check_known("wd_err.valid", $isunknown(wd_err.valid));
      check_known("fence_i", $isunknown(fence_i));
      check_known("uc_redirect_taken", $isunknown(uc_redirect_taken));
      check_known("priv", $isunknown(priv));
      check_known("satp", $isunknown(satp));
      if (flush.valid === 1'b1) check_known("flush", $isunknown(flush));
      if (restart.valid === 1'b1) begin
        check_known("restart", $isunknown(restart));
        restarts++;
      end
      if (sfence.valid === 1'b1) check_known("sfence", $isunknown(sfence));
      if (wd_err.valid === 1'b1) check_known("wd_err", $isunknown(wd_err));
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    gate_reset();
    check_true("no restart after reset", restarts != 0);
    gate_finish($sformatf("%0d restart cycles", restarts));
  end
endmodule
