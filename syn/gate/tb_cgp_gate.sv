// Reset of the routed call-graph prefetcher netlist from unknown register values, then one learned calling function.
module tb_cgp_gate;
  import wh_pkg::*;

  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam string GATE_NAME = "tb_cgp_gate";
  localparam int SWEEP_CYCLES = CFG.cgp_entries / CFG.cgp_ways;
  localparam int WALK_CYCLES = 64;
  localparam logic [VA_W-1:0] MAIN_SITE = VA_W'(64'h8000_0100);  // call into the function
  localparam logic [VA_W-1:0] FUNC = VA_W'(64'h8000_1000);
  localparam logic [VA_W-1:0] SITE = VA_W'(64'h8000_1040);  // its call of the callee
  localparam logic [VA_W-1:0] CALLEE = VA_W'(64'h8001_0000);
  localparam logic [7:0] CALLEE_LINES = 8'b0000_0101;

  `include "wh_gate_check.svh"

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic enable;
  logic fence_i;
  wh_flush_t flush;
  logic [3:0] lookahead;
  logic call_pred_valid;
  wh_call_pred_t call_pred;
  logic ras_rd_valid;
  wh_ras_frame_t ras_rd_frame;
  logic ras_rsp_valid;
  wh_ras_frame_rsp_t ras_rsp;
  logic ras_restore_valid;
  logic [RAS_FRAME_ALLOC_W-1:0] ras_restore_alloc;
  logic train_valid;
  logic train_ready;
  wh_train_t train;
  logic cgp_valid;
  logic cgp_ready;
  wh_line_pair_req_t cgp_req;
  wh_cgp_events_t cgp_ev;
  logic [15:0] throttle_window;
  logic [15:0] throttle_hi;
  logic [15:0] throttle_lo;
  logic [4:0] pf_cap_setting;
  logic [4:0] pf_cap;

  wh_cgp dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .fence_i(fence_i),
      .flush(flush),
      .lookahead(lookahead),
      .call_pred_valid(call_pred_valid),
      .call_pred(call_pred),
      .ras_rd_valid(ras_rd_valid),
      .ras_rd_frame(ras_rd_frame),
      .ras_rsp_valid(ras_rsp_valid),
      .ras_rsp(ras_rsp),
      .ras_restore_valid(ras_restore_valid),
      .ras_restore_alloc(ras_restore_alloc),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .cgp_valid(cgp_valid),
      .cgp_ready(cgp_ready),
      .cgp_req(cgp_req),
      .cgp_ev(cgp_ev),
      .throttle_window(throttle_window),
      .throttle_hi(throttle_hi),
      .throttle_lo(throttle_lo),
      .pf_cap_setting(pf_cap_setting),
      .pf_cap(pf_cap)
  );

  // ---------------------------------------------------------------------------
  // IDLE INPUTS
  // ---------------------------------------------------------------------------
  initial begin
    enable = 1'b1;
    fence_i = 1'b0;
    flush = '0;
    lookahead = 4'd4;
    call_pred_valid = 1'b0;
    call_pred = '0;
    ras_restore_valid = 1'b0;
    ras_restore_alloc = '0;
    train_valid = 1'b0;
    train = '0;
    cgp_ready = 1'b1;
    cgp_ev = '0;
    throttle_window = 16'd16;
    throttle_hi = 16'd12;
    throttle_lo = 16'd4;
    pf_cap_setting = 5'd16;
  end

  // The return stack answers every frame read in the next cycle, with none.
  always @(posedge clk) begin
    ras_rsp_valid <= ras_rd_valid === 1'b1;
    ras_rsp <= '0;
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Lines that retired blocks touched, by line number. A prefetch may only
  // name one of them.
  bit touched[longint unsigned];
  longint unsigned sent[$];

  function automatic longint unsigned line_of_va(input logic [VA_W-1:0] va);
    return longint'(va) >> LINE_OFF_W;
  endfunction

  always @(negedge clk) begin
    if (checking) begin
      check_known("train_ready", $isunknown(train_ready));
      check_known("ras_rd_valid", $isunknown(ras_rd_valid));
      check_known("cgp_valid", $isunknown(cgp_valid));
      check_known("pf_cap", $isunknown(pf_cap));
      if (ras_rd_valid === 1'b1) check_known("ras_rd_frame", $isunknown(ras_rd_frame));
      if (cgp_valid === 1'b1) check_known("cgp_req", $isunknown(cgp_req));
    end
  end

  always @(posedge clk) begin
    longint unsigned line;
    if (checking && cgp_valid === 1'b1 && cgp_ready === 1'b1) begin
      check_true($sformatf("prefetch of pair %h names a line", cgp_req.pair), cgp_req.lines != '0);
      for (int b = 0; b < 2; b++) begin
        if (cgp_req.lines[b]) begin
          line = (longint'(cgp_req.pair) << 1) | longint'(b);
          sent.push_back(line);
          check_true($sformatf("prefetch of line %h names a retired line", line), touched.exists(
                     line));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TRAINING
  // ---------------------------------------------------------------------------
  // One retired block of len bytes from start, ending in kind when taken
  task automatic retire(input logic [VA_W-1:0] start, input int len, input wh_cfi_e kind,
                        input logic [VA_W-1:0] target);
    @(negedge clk);
    train = '0;
    train.start = start;
    train.len = BLOCK_OFF_W'(len);
    train.pred.start = start;
    train.pred.len = BLOCK_OFF_W'(len);
    train.pred.taken = kind != CFI_NONE;
    train.pred.cfi_kind = kind;
    train.pred.cfi_off = BLOCK_OFF_W'(len - 4);
    train.pred.target = target;
    train_valid = 1'b1;
    touched[line_of_va(start)] = 1'b1;
    touched[line_of_va(start+VA_W'(len-1))] = 1'b1;
    @(negedge clk);
    check_true("training never waits", train_ready === 1'b1);
    train_valid = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // A call into FUNC, its call of two lines of CALLEE, the return to the
  // return site and FUNC's own return, which writes FUNC's first part
  task automatic learn_function();
    retire(MAIN_SITE - VA_W'(12), 16, CFI_CALL, FUNC);
    retire(SITE - VA_W'(12), 16, CFI_CALL, CALLEE);
    for (int line = 0; line < 8; line++) begin
      if (CALLEE_LINES[line]) begin
        retire(CALLEE + VA_W'(line * 64), 16, (line == 2) ? CFI_RET : CFI_NONE, SITE + VA_W'(4));
      end
    end
    retire(SITE + VA_W'(4), 12, CFI_RET, MAIN_SITE + VA_W'(4));
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    gate_reset();
    repeat (SWEEP_CYCLES) @(posedge clk);

    learn_function();
    repeat (WALK_CYCLES) @(posedge clk);
    check_true("nothing sent before the call is predicted", sent.size() == 0);

    @(negedge clk);
    call_pred_valid = 1'b1;
    call_pred.site = SITE;
    call_pred.callee = CALLEE;
    call_pred.ret_addr = SITE + VA_W'(4);
    call_pred.caller.valid = 1'b1;
    call_pred.caller.alloc = RAS_FRAME_ALLOC_W'(1);
    call_pred.caller.depth = RAS_FRAME_DEPTH_W'(1);
    call_pred.caller_found = 1'b1;
    call_pred.caller_ret = MAIN_SITE + VA_W'(4);
    call_pred.caller_target = FUNC;
    @(negedge clk);
    call_pred_valid = 1'b0;
    call_pred = '0;
    repeat (WALK_CYCLES) @(posedge clk);

    check_true("the callee's first line is prefetched", line_of_va(CALLEE) inside {sent});
    gate_finish($sformatf("%0d lines prefetched after one learned function", sent.size()));
  end
endmodule
