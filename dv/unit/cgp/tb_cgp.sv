// Directed and random tests of the call-graph prefetcher against a behavioural model of its table, learning and throttle.
module tb_cgp;
  import wh_pkg::*;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int unsigned CAP = CFG.pf_mshr_cap;
  localparam int unsigned SETS = CFG.cgp_entries / CFG.cgp_ways;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic enable;
  logic fence_i;
  wh_flush_t flush;
  logic call_pred_valid;
  wh_call_pred_t call_pred;
  logic fetch_fire;
  wh_ftq_ptr_t fetch_ptr;
  logic train_valid;
  logic train_ready;
  wh_train_t train;
  logic cgp_valid;
  logic cgp_ready;
  wh_line_req_t cgp_req;
  wh_cgp_events_t cgp_ev;
  logic [15:0] throttle_window;
  logic [15:0] throttle_hi;
  logic [15:0] throttle_lo;
  logic [4:0] pf_cap_setting;
  logic [4:0] pf_cap;

  wh_cgp #(
      .CFG(CFG),
      .line_req_t(wh_line_req_t)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .fence_i(fence_i),
      .flush(flush),
      .call_pred_valid(call_pred_valid),
      .call_pred(call_pred),
      .fetch_fire(fetch_fire),
      .fetch_ptr(fetch_ptr),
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
  // CHECKING
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  int p_ready = 100;
  longint unsigned seen[$];  // line addresses sent to the I-cache
  int table_writes = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: time %0t: %s", $time, what);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && cgp_valid && cgp_ready) begin
      seen.push_back(64'(cgp_req.va));
      if (!cgp_req.prefetch) begin
        fail("call-graph request not in the prefetch class");
      end
    end
    if (rst_n && dut.port_write) begin
      table_writes++;
    end
  end

  always @(negedge clk) begin
    cgp_ready <= $urandom_range(99, 0) < p_ready;
  end

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL: TABLE AND LEARNING
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned callee;  // line number
    bit [7:0] callee_fp;
    bit [7:0] ret_fp;
  } entry_t;

  typedef struct {
    longint unsigned site;
    longint unsigned callee;
    longint unsigned ret_line;
  } frame_t;

  entry_t model_table[longint unsigned];
  frame_t frames[$];
  bit seg_valid;
  bit seg_ret;
  longint unsigned seg_site;
  longint unsigned seg_callee;
  longint unsigned seg_base;
  bit [7:0] seg_fp;

  function automatic longint unsigned line(input longint unsigned va);
    return va >> LINE_OFF_W;
  endfunction

  function automatic bit [7:0] lines_of(input longint unsigned start, input int len);
    bit [7:0] fp = '0;
    longint unsigned first;
    longint unsigned last;
    if (len == 0 || !seg_valid) begin
      return '0;
    end
    first = line(start);
    last  = line(start + longint'(len) - 1);
    if (first >= seg_base && first - seg_base < 8) fp[first-seg_base] = 1'b1;
    if (last >= seg_base && last - seg_base < 8) fp[last-seg_base] = 1'b1;
    return fp;
  endfunction

  function automatic void model_write(input bit ret, input longint unsigned site,
                                      input longint unsigned callee, input bit [7:0] fp);
    entry_t e;
    if (model_table.exists(site)) begin
      e = model_table[site];
      if (ret) begin
        e.ret_fp = fp;
      end else begin
        e.callee = callee;
        e.callee_fp = fp;
      end
      model_table[site] = e;
    end else if (!ret || fp != '0) begin
      e.callee = callee;
      e.callee_fp = ret ? 8'h00 : fp;
      e.ret_fp = ret ? fp : 8'h00;
      model_table[site] = e;
    end
  endfunction

  function automatic void model_reset();
    model_table.delete();
    frames.delete();
    seg_valid = 1'b0;
  endfunction

  // kind: 0 none, 1 call, 2 return
  function automatic void model_block(input longint unsigned start, input int len, input int kind,
                                      input int cfi_off, input longint unsigned target);
    bit [7:0] fp;
    frame_t f;
    fp = lines_of(start, len);
    if (kind == 0) begin
      seg_fp |= fp;
      return;
    end
    if (seg_valid) begin
      model_write(seg_ret, seg_site, seg_callee, seg_fp | fp);
    end
    if (kind == 1) begin
      f.site = start + longint'(cfi_off);
      f.callee = line(target);
      f.ret_line = line(start + longint'(len));
      frames.push_front(f);
      if (frames.size() > 8) begin
        void'(frames.pop_back());
      end
      seg_valid = 1'b1;
      seg_ret = 1'b0;
      seg_site = f.site;
      seg_callee = f.callee;
      seg_base = f.callee;
    end else begin
      if (frames.size() > 0 && frames[0].ret_line == line(target)) begin
        f = frames.pop_front();
        seg_valid = 1'b1;
        seg_ret = 1'b1;
        seg_site = f.site;
        seg_callee = f.callee;
        seg_base = f.ret_line;
      end else begin
        if (frames.size() > 0) begin
          void'(frames.pop_front());
        end
        seg_valid = 1'b0;
      end
    end
    seg_fp = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // One retired block. Frame ends leave the learning port a few cycles.
  task automatic retire(input longint unsigned start, input int len, input int kind,
                        input int cfi_off, input longint unsigned target);
    train = '0;
    train.start = VA_W'(start);
    train.len = BLOCK_OFF_W'(len);
    train.pred.start = VA_W'(start);
    train.pred.len = BLOCK_OFF_W'(len);
    train.pred.taken = kind != 0;
    train.pred.cfi_kind = (kind == 1) ? CFI_CALL : ((kind == 2) ? CFI_RET : CFI_NONE);
    train.pred.cfi_off = BLOCK_OFF_W'(cfi_off);
    train.pred.target = VA_W'(target);
    train_valid = 1'b1;
    @(negedge clk);
    if (!train_ready) begin
      fail("training stream stalled");
    end
    train_valid = 1'b0;
    model_block(start, len, kind, cfi_off, target);
    if (kind != 0) begin
      cycles(4);
    end
  endtask

  // Same, with the final transfer carried as a mispredict.
  task automatic retire_mispredicted_call(input longint unsigned start, input int len,
                                          input int cfi_off, input longint unsigned target);
    train = '0;
    train.start = VA_W'(start);
    train.len = BLOCK_OFF_W'(len);
    train.pred.start = VA_W'(start);
    train.pred.len = 6'd32;
    train.mispredict = 1'b1;
    train.mis_off = BLOCK_OFF_W'(cfi_off);
    train.mis_taken = 1'b1;
    train.mis_cfi = CFI_ICALL;
    train.mis_target = VA_W'(target);
    train_valid = 1'b1;
    @(negedge clk);
    train_valid = 1'b0;
    model_block(start, len, 1, cfi_off, target);
    cycles(4);
  endtask

  task automatic predict(input int ptr, input longint unsigned site, input longint unsigned callee,
                         input longint unsigned ret_addr);
    call_pred_valid = 1'b1;
    call_pred.ptr = wh_ftq_ptr_t'(ptr);
    call_pred.site = VA_W'(site);
    call_pred.callee = VA_W'(callee);
    call_pred.ret_addr = VA_W'(ret_addr);
    @(negedge clk);
    call_pred_valid = 1'b0;
  endtask

  task automatic fetch(input int ptr);
    fetch_fire = 1'b1;
    fetch_ptr = wh_ftq_ptr_t'(ptr);
    @(negedge clk);
    fetch_fire = 1'b0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    model_reset();
    // The table sweep clears one row per cycle.
    cycles(SETS + 4);
  endtask

  function automatic void expect_lines(input string what, input longint unsigned base,
                                       input bit [7:0] fp, inout longint unsigned want[$]);
    for (int i = 0; i < 8; i++) begin
      if (fp[i]) begin
        want.push_back((base + longint'(i)) << LINE_OFF_W);
      end
    end
  endfunction

  task automatic compare(input string what, input longint unsigned want[$]);
    checks++;
    if (seen.size() != want.size()) begin
      fail($sformatf("%s: %0d lines requested, %0d expected", what, seen.size(), want.size()));
    end else begin
      foreach (want[i]) begin
        if (seen[i] != want[i]) begin
          fail($sformatf("%s: line %0d is %h, expected %h", what, i, seen[i], want[i]));
        end
      end
    end
    seen.delete();
  endtask

  // ---------------------------------------------------------------------------
  // PROGRAM
  // ---------------------------------------------------------------------------
  // Call sites in distinct rows where possible; caller code, callees and
  // return sites are in separate regions.
  localparam int unsigned NSITES = 12;
  longint unsigned site_of[NSITES];
  longint unsigned callee_of[NSITES];
  bit [7:0] cfp_of[NSITES];
  bit [7:0] rfp_of[NSITES];

  function automatic void make_program();
    for (int k = 0; k < NSITES; k++) begin
      site_of[k] = 64'h0002_0000 + 64'(k) * 64'h1040 + 64'd12;
      callee_of[k] = 64'h0040_0000 + 64'(k) * 64'h2000;
      cfp_of[k] = 8'($urandom_range(255, 1)) | 8'h01;
      rfp_of[k] = 8'($urandom_range(255, 1)) | 8'h01;
    end
  endfunction

  // Call site k: the call, the callee's lines, the return, the return site's
  // lines, and a call to a leaf that closes the return site's frame.
  task automatic run_call(input int k);
    longint unsigned caller = site_of[k] - 12;
    longint unsigned ret_addr = site_of[k] + 4;
    longint unsigned leaf = 64'h0080_0000 + 64'(k) * 64'h100;
    int last;
    retire(caller, 16, 1, 12, callee_of[k]);
    last = 0;
    for (int i = 0; i < 8; i++) begin
      if (cfp_of[k][i]) last = i;
    end
    for (int i = 0; i < 8; i++) begin
      if (cfp_of[k][i]) begin
        retire(callee_of[k] + 64'(i) * 64, 16, (i == last) ? 2 : 0, 14, ret_addr);
      end
    end
    // The return site's first block starts mid-line, after the call.
    retire(ret_addr, 12, 0, 0, 0);
    for (int i = 1; i < 8; i++) begin
      if (rfp_of[k][i]) begin
        retire(line(ret_addr) * 64 + 64'(i) * 64, 16, 0, 0, 0);
      end
    end
    retire(line(ret_addr) * 64 + 64'd7 * 64 + 32, 8, 1, 4, leaf);
    retire(leaf, 8, 2, 4, line(ret_addr) * 64 + 64'd7 * 64 + 40);
  endtask

  // Expected requests of a predicted call at site k with the given target
  task automatic check_call(input string what, input int k, input int ptr, input bit fire_fetch);
    longint unsigned want[$];
    longint unsigned callee = callee_of[k];
    longint unsigned ret_addr = site_of[k] + 4;
    if (model_table.exists(site_of[k]) && model_table[site_of[k]].callee == line(callee)) begin
      expect_lines(what, line(callee), model_table[site_of[k]].callee_fp, want);
    end
    predict(ptr, site_of[k], callee, ret_addr);
    cycles(40);
    compare({what, " callee"}, want);
    want.delete();
    if (model_table.exists(site_of[k])) begin
      expect_lines(what, line(ret_addr), model_table[site_of[k]].ret_fp, want);
    end
    if (fire_fetch) begin
      fetch(ptr + 1);
      cycles(40);
      compare({what, " return site"}, want);
    end
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // Learning, lookahead and the return-directed queue
  task automatic test_table();
    make_program();
    for (int k = 0; k < NSITES; k++) begin
      run_call(k);
    end
    cycles(20);
    for (int k = 0; k < NSITES; k++) begin
      check_call($sformatf("site %0d", k), k, 2 * k, 1'b1);
    end
    // A return-site footprint does not go out before fetch reaches the callee.
    predict(40, site_of[0], callee_of[0], site_of[0] + 4);
    cycles(60);
    begin
      longint unsigned want[$];
      expect_lines("early", line(callee_of[0]), model_table[site_of[0]].callee_fp, want);
      compare("before the callee is fetched", want);
      fetch(40);
      cycles(20);
      want.delete();
      compare("fetch of the call's own block", want);
      fetch(41);
      cycles(40);
      expect_lines("late", line(site_of[0] + 4), model_table[site_of[0]].ret_fp, want);
      compare("fetch of the callee", want);
    end
  endtask

  // Learning again the same footprints writes nothing; a changed one is
  // written and used.
  task automatic test_relearn();
    int writes_then;
    make_program();
    for (int k = 0; k < NSITES; k++) begin
      run_call(k);
    end
    cycles(20);
    writes_then = table_writes;
    for (int k = 0; k < NSITES; k++) begin
      run_call(k);
    end
    cycles(20);
    checks++;
    if (table_writes != writes_then) begin
      fail($sformatf("%0d table writes for unchanged footprints", table_writes - writes_then));
    end
    cfp_of[3] = cfp_of[3] ^ 8'h80;
    rfp_of[5] = rfp_of[5] ^ 8'h40;
    run_call(3);
    run_call(5);
    cycles(20);
    checks++;
    if (table_writes == writes_then) begin
      fail("changed footprints not written");
    end
    check_call("changed callee", 3, 4, 1'b1);
    check_call("changed return site", 5, 8, 1'b1);
    // A different target of the same site: no callee footprint, and the
    // return site's footprint still goes out.
    begin
      longint unsigned want[$];
      predict(12, site_of[6], callee_of[6] + 64'h4000, site_of[6] + 4);
      cycles(40);
      compare("other callee", want);
      expect_lines("other callee", line(site_of[6] + 4), model_table[site_of[6]].ret_fp, want);
      fetch(13);
      cycles(40);
      compare("other callee, return site", want);
    end
    // An indirect call that retires as a mispredict learns like a call.
    retire_mispredicted_call(64'h0003_0000, 20, 16, 64'h0050_0000);
    retire(64'h0050_0000, 16, 0, 0, 0);
    retire(64'h0050_0080, 16, 2, 12, 64'h0003_0014);
    retire(64'h0003_0014, 12, 1, 8, 64'h0090_0000);
    cycles(20);
    begin
      longint unsigned want[$];
      expect_lines("indirect", line(64'h0050_0000), model_table[64'h0003_0010].callee_fp, want);
      predict(20, 64'h0003_0010, 64'h0050_0000, 64'h0003_0014);
      cycles(40);
      compare("indirect call", want);
    end
  endtask

  // Random program with back-pressure from the I-cache
  task automatic test_random();
    make_program();
    p_ready = 40;
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < NSITES; k++) begin
        if ($urandom_range(3, 0) != 0) begin
          cfp_of[k] = 8'($urandom_range(255, 1)) | 8'h01;
        end
        run_call(k);
      end
      cycles(20);
      for (int k = 0; k < NSITES; k++) begin
        check_call($sformatf("round %0d site %0d", round, k), k, 2 * k, 1'b1);
      end
    end
    p_ready = 100;
  endtask

  // FENCE.I and a backend redirect drop everything not yet sent; a partial
  // flush drops the return-site footprints of flushed calls.
  task automatic test_drop();
    longint unsigned want[$];
    make_program();
    for (int k = 0; k < 4; k++) begin
      cfp_of[k] = 8'hff;
      rfp_of[k] = 8'hff;
      run_call(k);
    end
    cycles(20);

    p_ready = 0;
    predict(3, site_of[0], callee_of[0], site_of[0] + 4);
    cycles(5);
    fence_i = 1'b1;
    @(negedge clk);
    fence_i = 1'b0;
    p_ready = 100;
    fetch(4);
    cycles(40);
    compare("after FENCE.I", want);

    p_ready = 0;
    predict(5, site_of[1], callee_of[1], site_of[1] + 4);
    cycles(5);
    flush = '0;
    flush.valid = 1'b1;
    flush.all = 1'b1;
    flush.src = FL_BACKEND;
    @(negedge clk);
    flush = '0;
    p_ready = 100;
    fetch(6);
    cycles(40);
    compare("after a backend redirect", want);

    // Partial flush from block 7 on: call at 8 loses its return site, the
    // call at 6 keeps it.
    p_ready = 0;
    predict(6, site_of[2], callee_of[2], site_of[2] + 4);
    cycles(3);
    predict(8, site_of[3], callee_of[3], site_of[3] + 4);
    cycles(5);
    flush = '0;
    flush.valid = 1'b1;
    flush.src = FL_PREDECODE;
    flush.ptr = wh_ftq_ptr_t'(7);
    @(negedge clk);
    flush = '0;
    p_ready = 100;
    cycles(40);
    expect_lines("partial", line(callee_of[2]), 8'hff, want);
    expect_lines("partial", line(callee_of[3]), 8'hff, want);
    compare("callee footprints across a partial flush", want);
    want.delete();
    fetch(7);
    fetch(9);
    cycles(40);
    expect_lines("partial", line(site_of[2] + 4), 8'hff, want);
    compare("return sites across a partial flush", want);

    // A flush that removes the head of the return queue in the cycle fetch
    // would release it
    predict(12, site_of[2], callee_of[2], site_of[2] + 4);
    cycles(40);
    seen.delete();
    flush = '0;
    flush.valid = 1'b1;
    flush.src = FL_PREDECODE;
    flush.ptr = wh_ftq_ptr_t'(12);
    fetch(13);
    flush = '0;
    cycles(40);
    want.delete();
    compare("return site flushed as fetch reaches the callee", want);

    // Disabled: nothing goes out.
    enable = 1'b0;
    predict(10, site_of[1], callee_of[1], site_of[1] + 4);
    fetch(11);
    cycles(40);
    want.delete();
    compare("disabled", want);
    enable = 1'b1;
  endtask

  // Reset while requests wait: nothing after it, and the table is empty.
  task automatic test_reset();
    longint unsigned want[$];
    make_program();
    for (int k = 0; k < 2; k++) begin
      cfp_of[k] = 8'hff;
      run_call(k);
    end
    cycles(20);
    p_ready = 30;
    predict(1, site_of[0], callee_of[0], site_of[0] + 4);
    cycles(4);
    rst_n = 1'b0;
    seen.delete();
    cycles(2);
    checks++;
    if (cgp_valid) begin
      fail("request during reset");
    end
    rst_n = 1'b1;
    model_reset();
    p_ready = 100;
    cycles(SETS + 4);
    compare("after reset", want);
    check_call("after reset, before learning", 1, 3, 1'b1);
    run_call(1);
    cycles(20);
    check_call("after reset, learned again", 1, 5, 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // THROTTLE
  // ---------------------------------------------------------------------------
  int m_seen;
  int m_used;
  int m_allow;

  function automatic void throttle_model(input bit used, input bit unused);
    int limit = (throttle_window == 0) ? 1 : int'(throttle_window);
    m_seen += int'(used) + int'(unused);
    m_used += int'(used);
    if (m_seen >= limit) begin
      if (m_used >= int'(throttle_hi) && m_allow < int'(CAP)) begin
        m_allow++;
      end else if (m_used < int'(throttle_lo) && m_allow > 1) begin
        m_allow--;
      end
      m_seen = 0;
      m_used = 0;
    end
  endfunction

  // pct_used of the outcomes are used, one outcome in every `gap` cycles
  task automatic throttle_phase(input string what, input int n, input int pct_used, input int gap);
    int want;
    for (int i = 0; i < n; i++) begin
      bit used;
      used = $urandom_range(99, 0) < pct_used;
      cgp_ev = '0;
      if ((i % gap) == 0) begin
        cgp_ev.used = used;
        cgp_ev.unused = !used;
      end
      @(posedge clk);
      throttle_model(cgp_ev.used, cgp_ev.unused);
      @(negedge clk);
      want = (int'(pf_cap_setting) < m_allow) ? int'(pf_cap_setting) : m_allow;
      checks++;
      if (int'(pf_cap) != want) begin
        fail($sformatf("%s: allowance %0d, expected %0d", what, pf_cap, want));
      end
    end
    cgp_ev = '0;
  endtask

  task automatic test_throttle();
    throttle_window = 16;
    throttle_hi = 12;
    throttle_lo = 4;
    pf_cap_setting = 5'd31;
    m_seen = 0;
    m_used = 0;
    m_allow = CAP;
    // Low accuracy takes the allowance to its floor of one and keeps it there.
    throttle_phase("low accuracy", 16 * (CAP + 6), 0, 1);
    checks++;
    if (pf_cap != 5'd1) begin
      fail($sformatf("floor: allowance %0d", pf_cap));
    end
    // A phase of high accuracy brings it back to the cap, and no further.
    throttle_phase("high accuracy", 16 * (CAP + 6), 100, 1);
    checks++;
    if (32'(pf_cap) != CAP) begin
      fail($sformatf("cap: allowance %0d", pf_cap));
    end
    // Sparse outcomes and mixed accuracy, with a register cap below the
    // allowance for part of the time.
    throttle_phase("mixed", 3000, 50, 3);
    pf_cap_setting = 5'd2;
    throttle_phase("register cap", 500, 90, 2);
    pf_cap_setting = 5'd31;
    throttle_window = 0;
    throttle_phase("window of zero", 200, 30, 1);
    throttle_window = 16;
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  string test_name;

  initial begin
    enable = 1'b1;
    fence_i = 1'b0;
    flush = '0;
    call_pred_valid = 1'b0;
    call_pred = '0;
    fetch_fire = 1'b0;
    fetch_ptr = '0;
    train_valid = 1'b0;
    train = '0;
    cgp_ev = '0;
    throttle_window = 16'd256;
    throttle_hi = 16'd192;
    throttle_lo = 16'd64;
    pf_cap_setting = 5'(CAP);
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "all";
    end
    do_reset();
    case (test_name)
      "table": test_table();
      "relearn": test_relearn();
      "random": test_random();
      "drop": test_drop();
      "reset": test_reset();
      "throttle": test_throttle();
      "all": begin
        test_table();
        do_reset();
        test_relearn();
        do_reset();
        test_drop();
        do_reset();
        test_random();
        test_reset();
        test_throttle();
      end
      default: fail({"unknown test ", test_name});
    endcase
    cycles(10);
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
