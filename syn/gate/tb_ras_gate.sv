// Reset of the routed return-stack netlist from unknown register values, then a few calls and restores.
module tb_ras_gate;
  import wh_pkg::*;

  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam string GATE_NAME = "tb_ras_gate";
  localparam int CALLS = 3;
  localparam logic [VA_W-1:0] RET_BASE = VA_W'(64'h8000_1004);
  localparam logic [VA_W-1:0] OVR_RET = VA_W'(64'h8000_2010);
  localparam logic [VA_W-1:0] CALLEE_BASE = VA_W'(64'h8004_0100);
  localparam logic [VA_W-1:0] OVR_CALLEE = VA_W'(64'h8006_0042);

  `include "wh_gate_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  wh_restart_t restart;
  logic ras_en;
  logic act_valid;
  wh_ras_act_t act;
  logic ovr_valid;
  wh_ras_ckpt_t ovr_ckpt;
  wh_ras_act_t ovr_act;
  logic ckpt_rd_valid;
  wh_ras_ckpt_t ckpt_rd;
  wh_ras_ckpt_t ckpt;
  logic full;
  logic train_valid;
  logic train_ready;
  wh_train_t train;
  logic walk_rd_valid;
  wh_ras_frame_t walk_rd_frame;
  logic walk_rsp_valid;
  wh_ras_frame_rsp_t walk_rsp;
  logic walk_restore_valid;
  logic [RAS_FRAME_ALLOC_W-1:0] walk_restore_alloc;
  logic call_rd_valid;
  wh_ras_frame_t call_rd_frame;
  wh_ras_frame_rsp_t call_rsp;
  wh_err_t err;
  logic ev_mismatch;

  wh_ras dut (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart),
      .ras_en(ras_en),
      .act_valid(act_valid),
      .act(act),
      .ovr_valid(ovr_valid),
      .ovr_ckpt(ovr_ckpt),
      .ovr_act(ovr_act),
      .ckpt_rd_valid(ckpt_rd_valid),
      .ckpt_rd(ckpt_rd),
      .ckpt(ckpt),
      .full(full),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .walk_rd_valid(walk_rd_valid),
      .walk_rd_frame(walk_rd_frame),
      .walk_rsp_valid(walk_rsp_valid),
      .walk_rsp(walk_rsp),
      .walk_restore_valid(walk_restore_valid),
      .walk_restore_alloc(walk_restore_alloc),
      .call_rd_valid(call_rd_valid),
      .call_rd_frame(call_rd_frame),
      .call_rsp(call_rsp),
      .err(err),
      .ev_mismatch(ev_mismatch)
  );

  // ---------------------------------------------------------------------------
  // IDLE INPUTS
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    restart = '0;
    act_valid = 1'b0;
    act = '0;
    ovr_valid = 1'b0;
    ovr_ckpt = '0;
    ovr_act = '0;
    ckpt_rd_valid = 1'b0;
    ckpt_rd = '0;
    walk_rd_valid = 1'b0;
    walk_rd_frame = '0;
    call_rd_valid = 1'b0;
    call_rd_frame = '0;
  endtask

  initial begin
    idle_inputs();
    ras_en = 1'b1;
    train_valid = 1'b0;
    train = '0;
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // The stack state is read by the BPU in every cycle, so it must be known
  // once reset is released.
  bit   running = 1'b0;
  logic call_rsp_due = 1'b0;

  always @(posedge clk) call_rsp_due <= call_rd_valid === 1'b1;

  always @(negedge clk) begin
    if (checking) begin
      check_known("train_ready", $isunknown(train_ready));
      check_known("ckpt.top_valid", $isunknown(ckpt.top_valid));
      check_known("full", $isunknown(full));
      check_known("walk_rsp_valid", $isunknown(walk_rsp_valid));
      check_known("walk_restore_valid", $isunknown(walk_restore_valid));
      check_known("err.valid", $isunknown(err.valid));
      check_known("ev_mismatch", $isunknown(ev_mismatch));
      if (rst_n === 1'b1) check_known("ckpt.state", $isunknown(ckpt.state));
      if (ckpt.top_valid === 1'b1) check_known("ckpt.top_addr", $isunknown(ckpt.top_addr));
      if (walk_rsp_valid === 1'b1) check_known("walk_rsp", $isunknown(walk_rsp));
      if (call_rsp_due) check_known("call_rsp", $isunknown(call_rsp));
      if (walk_restore_valid === 1'b1) begin
        check_known("walk_restore_alloc", $isunknown(walk_restore_alloc));
      end
      if (err.valid === 1'b1) check_known("err", $isunknown(err));
    end
  end

  // The top entry that the stack shows ahead of the next block
  task automatic expect_top(input string what, input logic [VA_W-1:0] addr);
    check_true($sformatf("%s: top %0b %h, expected %h", what, ckpt.top_valid, ckpt.top_addr, addr),
               ckpt.top_valid === 1'b1 && ckpt.top_addr === addr);
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // Three calls, a restart at the block after them whose return pops the
  // third, a pop by the next block, a walker read of the remaining frame,
  // and an override of the third call's block with a call of its own, whose
  // frame the caller port then reads.
  wh_ras_ckpt_t ahead[CALLS+1];  // checkpoint ahead of each call and after the last
  logic [VA_W-1:0] ret_addr[CALLS];
  logic [VA_W-1:0] callee[CALLS];

  initial begin
    gate_reset();

    for (int call = 0; call < CALLS; call++) begin
      ret_addr[call] = RET_BASE + VA_W'(call * 64);
      callee[call]   = CALLEE_BASE + VA_W'(call * 256);
      @(negedge clk);
      ahead[call] = ckpt;
      if (call > 0) expect_top("after a call", ret_addr[call-1]);
      act_valid = 1'b1;
      act.op = RAS_PUSH;
      act.ret_addr = ret_addr[call];
      act.target = callee[call];
    end
    @(negedge clk);
    idle_inputs();
    ahead[CALLS] = ckpt;
    expect_top("after the last call", ret_addr[CALLS-1]);

    // A mispredicted return in the block after the calls
    restart.valid = 1'b1;
    restart.src   = FL_BACKEND;
    restart.cfi   = CFI_RET;
    restart.taken = 1'b1;
    restart.len   = 4'd4;
    @(negedge clk);
    idle_inputs();
    ckpt_rd_valid = 1'b1;
    ckpt_rd = ahead[CALLS];
    ckpt_rd.start = RET_BASE + VA_W'(1024);
    #1;
    expect_top("restored with the return", ret_addr[CALLS-2]);
    check_true("restore reported to the walker", walk_restore_valid === 1'b1);
    @(negedge clk);
    idle_inputs();
    expect_top("after the restore", ret_addr[CALLS-2]);

    act_valid = 1'b1;
    act.op = RAS_POP;
    @(negedge clk);
    idle_inputs();
    expect_top("after a return", ret_addr[0]);

    walk_rd_valid = 1'b1;
    walk_rd_frame = ras_top_frame(CFG, ckpt.state);
    check_true("top frame named", walk_rd_frame.valid === 1'b1);
    @(negedge clk);
    idle_inputs();
    check_true("walker answer", walk_rsp_valid === 1'b1 && walk_rsp.found === 1'b1);
    check_true($sformatf("walker frame %h, expected %h", walk_rsp.ret_addr, ret_addr[0]),
               walk_rsp.ret_addr === ret_addr[0]);
    check_true($sformatf("walker target %h, expected %h", walk_rsp.target, callee[0]),
               walk_rsp.target === callee[0]);

    ovr_valid = 1'b1;
    ovr_ckpt = ahead[CALLS-1];
    ovr_act.op = RAS_PUSH;
    ovr_act.ret_addr = OVR_RET;
    ovr_act.target = OVR_CALLEE;
    @(negedge clk);
    idle_inputs();
    expect_top("after the override", OVR_RET);
    check_true("override reported to the walker", walk_restore_valid === 1'b1);

    // Call targets keep their even bits only.
    @(negedge clk);
    call_rd_valid = 1'b1;
    call_rd_frame = ras_top_frame(CFG, ckpt.state);
    @(negedge clk);
    idle_inputs();
    check_true("caller frame found", call_rsp.found === 1'b1);
    check_true($sformatf(
               "caller frame %h %h, expected %h %h",
               call_rsp.ret_addr,
               call_rsp.target,
               OVR_RET,
               OVR_CALLEE & ~VA_W'(1)
               ), call_rsp.ret_addr === OVR_RET && call_rsp.target === (OVR_CALLEE & ~VA_W'(1)));

    repeat (RUN_CYCLES) @(posedge clk);
    gate_finish("calls, a restore, an override and two frame reads checked");
  end
endmodule
