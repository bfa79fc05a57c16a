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
      .lookahead(4'd8),
      .call_pred_valid(call_pred_valid),
      .call_pred(call_pred),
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
  // REFERENCE MODEL: TABLE
  // ---------------------------------------------------------------------------
  localparam int unsigned WAYS = CFG.cgp_ways;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam longint unsigned SET_STRIDE = 2 * SETS;  // bytes between call sites of one set
  localparam int unsigned PTR_SPAN = 1 << $bits(wh_ftq_ptr_t);

  // Ways are kept unordered, since the design's way numbers are not visible.
  typedef struct {
    bit valid;
    bit [13:0] tag;
    longint unsigned site;  // last call site learned into the entry
    longint unsigned callee;  // line number
    bit [7:0] callee_fp;
    bit [7:0] ret_fp;
  } entry_t;

  entry_t model_table[SETS][WAYS];
  bit victim_pending;  // a learned entry found its set full
  entry_t victim_entry;

  function automatic longint unsigned line(input longint unsigned va);
    return va >> LINE_OFF_W;
  endfunction

  function automatic int set_of(input longint unsigned site);
    return int'((site >> 1) & longint'(SETS - 1));
  endfunction

  function automatic bit [13:0] tag_of(input longint unsigned site);
    return 14'((site >> (SET_W + 1)) ^ (site >> 34));
  endfunction

  function automatic int way_of(input longint unsigned site);
    int set = set_of(site);
    for (int w = 0; w < WAYS; w++) begin
      if (model_table[set][w].valid && model_table[set][w].tag == tag_of(site)) begin
        return w;
      end
    end
    return -1;
  endfunction

  function automatic void model_write(input bit ret, input longint unsigned site,
                                      input longint unsigned callee, input bit [7:0] fp);
    int set = set_of(site);
    int way = way_of(site);
    entry_t e;
    if (way >= 0) begin
      e = model_table[set][way];
      if (ret) begin
        e.ret_fp = fp;
      end else begin
        e.callee = callee;
        e.callee_fp = fp;
      end
      e.site = site;
      model_table[set][way] = e;
      return;
    end
    if (ret && fp == '0) begin
      return;
    end
    e.valid = 1'b1;
    e.tag = tag_of(site);
    e.site = site;
    e.callee = callee;
    e.callee_fp = ret ? 8'h00 : fp;
    e.ret_fp = ret ? fp : 8'h00;
    for (int w = 0; w < WAYS; w++) begin
      if (!model_table[set][w].valid) begin
        model_table[set][w] = e;
        return;
      end
    end
    // The LFSR's choice is found by looking up the old entries.
    victim_pending = 1'b1;
    victim_entry = e;
  endfunction

  // Lines a predicted call must request: the callee's, and the return site's
  // once fetch passes the call
  function automatic void push_lines(input longint unsigned base, input bit [7:0] fp,
                                     inout longint unsigned want[$]);
    for (int i = 0; i < 8; i++) begin
      if (fp[i]) begin
        want.push_back((base + longint'(i)) << LINE_OFF_W);
      end
    end
  endfunction

  function automatic void expected_lines(input longint unsigned site, input longint unsigned callee,
                                         input longint unsigned ret_addr,
                                         inout longint unsigned callee_lines[$],
                                         inout longint unsigned ret_lines[$]);
    int way = way_of(site);
    entry_t e;
    if (way < 0) begin
      return;
    end
    e = model_table[set_of(site)][way];
    if (e.callee == line(callee)) begin
      push_lines(line(callee), e.callee_fp, callee_lines);
    end
    push_lines(line(ret_addr), e.ret_fp, ret_lines);
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL: LEARNING
  // ---------------------------------------------------------------------------
  typedef enum int {
    END_NONE,
    END_CALL,
    END_RET,
    END_CORET
  } block_end_e;

  typedef struct {
    longint unsigned site;
    longint unsigned callee;
    longint unsigned ret_line;
  } frame_t;

  frame_t frames[$];
  bit seg_valid;
  bit seg_ret;
  longint unsigned seg_site;
  longint unsigned seg_callee;
  longint unsigned seg_base;
  bit [7:0] seg_fp;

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

  function automatic void model_reset();
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        model_table[s][w].valid = 1'b0;
      end
    end
    victim_pending = 1'b0;
    frames.delete();
    seg_valid = 1'b0;
  endfunction

  function automatic void model_block(input longint unsigned start, input int len,
                                      input block_end_e kind, input int cfi_off,
                                      input longint unsigned target);
    bit [7:0] fp;
    frame_t f;
    fp = lines_of(start, len);
    if (kind == END_NONE) begin
      seg_fp |= fp;
      return;
    end
    if (seg_valid) begin
      model_write(seg_ret, seg_site, seg_callee, seg_fp | fp);
    end
    seg_fp = '0;
    seg_valid = 1'b0;
    case (kind)
      END_CALL: begin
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
      end
      END_RET: begin
        if (frames.size() > 0) begin
          f = frames.pop_front();
          if (f.ret_line == line(target)) begin
            seg_valid = 1'b1;
            seg_ret = 1'b1;
            seg_site = f.site;
            seg_callee = f.callee;
            seg_base = f.ret_line;
          end
        end
      end
      default: frames.delete();
    endcase
  endfunction

  // The model takes the blocks from the training port.
  function automatic void observe(input wh_train_t t);
    wh_cfi_e cfi = CFI_NONE;
    int cfi_off = 0;
    longint unsigned target = 0;
    block_end_e kind;
    if (t.mispredict) begin
      if (t.mis_taken) begin
        cfi = t.mis_cfi;
        cfi_off = int'(t.mis_off);
        target = 64'(t.mis_target);
      end
    end else if (t.pred.taken) begin
      cfi = t.pred.cfi_kind;
      cfi_off = int'(t.pred.cfi_off);
      target = 64'(t.pred.target);
    end
    case (cfi)
      CFI_CALL, CFI_ICALL: kind = END_CALL;
      CFI_RET: kind = END_RET;
      CFI_CORET: kind = END_CORET;
      default: kind = END_NONE;
    endcase
    model_block(64'(t.start), int'(t.len), kind, cfi_off, target);
  endfunction

  always @(posedge clk) begin
    if (rst_n && train_valid && train_ready) begin
      observe(train);
    end
  end

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  int next_ptr = 64;  // FTQ pointer of the next looked-up call

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // One retired block. A mispredicted block carries its final transfer in
  // the redirect fields and was predicted to fall through.
  task automatic retire(input longint unsigned start, input int len, input block_end_e kind,
                        input int cfi_off, input longint unsigned target, input bit mis = 1'b0);
    wh_cfi_e cfi;
    case (kind)
      END_CALL: cfi = mis ? CFI_ICALL : CFI_CALL;
      END_RET: cfi = CFI_RET;
      END_CORET: cfi = CFI_CORET;
      default: cfi = CFI_NONE;
    endcase
    train = '0;
    train.start = VA_W'(start);
    train.len = BLOCK_OFF_W'(len);
    train.pred.start = VA_W'(start);
    if (mis) begin
      train.pred.len = 6'd32;
      train.mispredict = 1'b1;
      train.mis_off = BLOCK_OFF_W'(cfi_off);
      train.mis_taken = 1'b1;
      train.mis_cfi = cfi;
      train.mis_target = VA_W'(target);
    end else begin
      train.pred.len = BLOCK_OFF_W'(len);
      train.pred.taken = kind != END_NONE;
      train.pred.cfi_kind = cfi;
      train.pred.cfi_off = BLOCK_OFF_W'(cfi_off);
      train.pred.target = VA_W'(target);
    end
    train_valid = 1'b1;
    @(negedge clk);
    if (!train_ready) begin
      fail("training stream stalled");
    end
    train_valid = 1'b0;

    // Frame ends leave the learning port a few cycles.
    if (kind != END_NONE) begin
      cycles(4);
    end
    wait (!victim_pending);
  endtask

  // Retired blocks collected first and retired by one caller
  typedef struct {
    longint unsigned start;
    int len;
    block_end_e kind;
    int cfi_off;
    longint unsigned target;
  } block_t;

  block_t script[$];

  function automatic void add(input longint unsigned start, input int len, input block_end_e kind,
                              input int cfi_off, input longint unsigned target);
    block_t b;
    b.start = start;
    b.len = len;
    b.kind = kind;
    b.cfi_off = cfi_off;
    b.target = target;
    script.push_back(b);
  endfunction

  task automatic play();
    foreach (script[i]) begin
      retire(script[i].start, script[i].len, script[i].kind, script[i].cfi_off, script[i].target);
    end
    script.delete();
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

  function automatic string lines_text(input longint unsigned lines[$]);
    string text = "";
    foreach (lines[i]) begin
      text = {text, $sformatf(" %h", lines[i])};
    end
    return (lines.size() == 0) ? " none" : text;
  endfunction

  function automatic bit same_lines(input longint unsigned a[$], input longint unsigned b[$]);
    if (a.size() != b.size()) begin
      return 1'b0;
    end
    foreach (a[i]) begin
      if (a[i] != b[i]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic compare(input string what, input longint unsigned want[$]);
    checks++;
    if (!same_lines(seen, want)) begin
      fail($sformatf("%s: requested%s, expected%s", what, lines_text(seen), lines_text(want)));
    end
    seen.delete();
  endtask

  // A predicted call followed by fetch of the callee. Status 0 is the model's
  // request stream, 1 no request at all (a missing entry), 2 anything else.
  task automatic lookahead(input string what, input longint unsigned site,
                           input longint unsigned callee, input longint unsigned ret_addr,
                           input bit absent_ok, output int status);
    longint unsigned want_callee[$];
    longint unsigned want_ret[$];
    longint unsigned got_callee[$];
    int ptr = next_ptr;
    next_ptr = (next_ptr + 4) % PTR_SPAN;
    expected_lines(site, callee, ret_addr, want_callee, want_ret);
    checks++;
    if (seen.size() != 0) begin
      fail($sformatf("%s: stray requests%s", what, lines_text(seen)));
      seen.delete();
    end

    predict(ptr, site, callee, ret_addr);
    cycles(40);
    got_callee = seen;
    seen.delete();
    fetch(ptr + 1);
    cycles(40);

    if (same_lines(got_callee, want_callee) && same_lines(seen, want_ret)) begin
      status = 0;
    end else if (got_callee.size() == 0 && seen.size() == 0) begin
      status = 1;
    end else begin
      status = 2;
    end
    if (status == 2 || (status == 1 && !absent_ok)) begin
      fail($sformatf("%s: site %h callee%s, return site%s; expected%s and%s", what, site,
                     lines_text(got_callee), lines_text(seen), lines_text(want_callee),
                     lines_text(want_ret)));
    end
    seen.delete();
  endtask

  // The learning write that found its set full has replaced exactly one of
  // the four entries, which the lookups find missing.
  task automatic resolve_victim();
    int set = set_of(victim_entry.site);
    int missing[$];
    int status;
    entry_t e;
    cycles(8);
    for (int w = 0; w < WAYS; w++) begin
      e = model_table[set][w];
      lookahead($sformatf("victim search, set %0d", set), e.site, e.callee << LINE_OFF_W,
                e.site + 4, 1'b1, status);
      if (status == 1) begin
        missing.push_back(w);
      end
    end
    checks++;
    if (missing.size() != 1) begin
      fail($sformatf("learning site %h into full set %0d removed %0d entries", victim_entry.site,
                     set, missing.size()));
    end
    foreach (missing[i]) begin
      model_table[set][missing[i]].valid = 1'b0;
    end
    if (missing.size() > 0) begin
      model_table[set][missing[0]] = victim_entry;
    end
    victim_pending = 1'b0;
  endtask

  initial begin
    forever begin
      wait (victim_pending);
      resolve_victim();
    end
  end

  // Every entry of the model looked up with its own callee, and some with
  // another callee
  task automatic check_table(input string what);
    int status;
    entry_t e;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        e = model_table[s][w];
        if (e.valid) begin
          lookahead(what, e.site, e.callee << LINE_OFF_W, e.site + 4, 1'b0, status);
          if ($urandom_range(2, 0) == 0) begin
            lookahead({what, ", other callee"}, e.site, (e.callee + 3) << LINE_OFF_W,
                      e.site + 4, 1'b0, status);
          end
        end
      end
    end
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
    retire(caller, 16, END_CALL, 12, callee_of[k]);
    last = 0;
    for (int i = 0; i < 8; i++) begin
      if (cfp_of[k][i]) last = i;
    end
    for (int i = 0; i < 8; i++) begin
      if (cfp_of[k][i]) begin
        retire(callee_of[k] + 64'(i) * 64, 16, (i == last) ? END_RET : END_NONE, 14, ret_addr);
      end
    end
    // The return site's first block starts mid-line, after the call.
    retire(ret_addr, 12, END_NONE, 0, 0);
    for (int i = 1; i < 8; i++) begin
      if (rfp_of[k][i]) begin
        retire(line(ret_addr) * 64 + 64'(i) * 64, 16, END_NONE, 0, 0);
      end
    end
    retire(line(ret_addr) * 64 + 64'd7 * 64 + 32, 8, END_CALL, 4, leaf);
    retire(leaf, 8, END_RET, 4, line(ret_addr) * 64 + 64'd7 * 64 + 40);
  endtask

  // Expected requests of a predicted call at site k with the given target
  task automatic check_call(input string what, input int k, input int ptr, input bit fire_fetch);
    longint unsigned want_callee[$];
    longint unsigned want_ret[$];
    expected_lines(site_of[k], callee_of[k], site_of[k] + 4, want_callee, want_ret);
    predict(ptr, site_of[k], callee_of[k], site_of[k] + 4);
    cycles(40);
    compare({what, " callee"}, want_callee);
    if (fire_fetch) begin
      fetch(ptr + 1);
      cycles(40);
      compare({what, " return site"}, want_ret);
    end
  endtask

  // A call graph of functions in levels, each calling only deeper levels, so
  // that the frame stack never passes six. The code of a function is fixed;
  // an indirect call site picks one of two callees at run time.
  localparam int unsigned NFUNC = 12;
  localparam int unsigned NSTEP = 7;
  localparam int unsigned CORET_FUNC = NFUNC - 1;

  typedef struct {
    longint unsigned start;
    int len;
    block_end_e kind;  // END_NONE, END_CALL, or END_RET for the last step
    int callee[2];
    bit far_return;  // the callee returns two lines past the return address
    bit mis;
  } step_t;

  step_t code[NFUNC+1][NSTEP];  // the last function is the root loop
  int steps_of[NFUNC+1];

  function automatic longint unsigned entry_of(input int f);
    return 64'h0040_0000 + 64'(f) * 64'h4000 + 64'(f) * 64'h48;
  endfunction

  function automatic int level_of(input int f);
    return (f == NFUNC) ? -1 : f / 2;
  endfunction

  function automatic longint unsigned return_of(input step_t st);
    return st.start + longint'(st.len) + (st.far_return ? 64'd128 : 64'd0);
  endfunction

  function automatic void make_call(inout step_t st, input int f);
    int first = 2 * (level_of(f) + 1);
    st.kind = END_CALL;
    st.callee[0] = $urandom_range((first + 3 < NFUNC) ? first + 3 : NFUNC - 1, first);
    st.callee[1] = ($urandom_range(2, 0) == 0) ? $urandom_range(NFUNC - 1, first) : st.callee[0];
    st.far_return = $urandom_range(9, 0) == 0;
    st.mis = $urandom_range(4, 0) == 0;
  endfunction

  function automatic void make_graph();
    longint unsigned pc;
    longint unsigned base;
    step_t st;
    for (int f = 0; f <= NFUNC; f++) begin
      base = (f == NFUNC) ? 64'h0002_0000 : entry_of(f);
      pc = base;
      steps_of[f] = (f == NFUNC) ? NSTEP : $urandom_range(NSTEP, 2);
      for (int i = 0; i < steps_of[f]; i++) begin
        st.start = pc;
        st.len = 2 * $urandom_range(16, 2);
        st.kind = END_NONE;
        st.callee = '{0, 0};
        st.far_return = 1'b0;
        st.mis = 1'b0;
        if (f == NFUNC) begin
          // The root calls on every other step and never returns.
          if (i % 2 == 0) make_call(st, f);
        end else if (i == steps_of[f] - 1) begin
          st.kind = END_RET;
          st.mis = $urandom_range(4, 0) == 0;
        end else if (level_of(f) < level_of(NFUNC - 1) && $urandom_range(99, 0) < 60) begin
          make_call(st, f);
        end
        code[f][i] = st;
        if (st.kind == END_CALL) begin
          pc = return_of(st);
        end else begin
          pc = (line(base) + 64'($urandom_range(10, 0))) * 64 - 64 + 2 * 64'($urandom_range(31, 0));
        end
      end
    end
  endfunction

  // Runs the root loop once, with the function stack kept here rather than
  // by recursion.
  task automatic run_graph();
    int func[8];
    int step[8];
    longint unsigned ret_addr[8];
    int depth = 0;
    step_t st;
    int callee;
    longint unsigned start;
    func[0] = NFUNC;
    step[0] = 0;
    while (step[0] < steps_of[NFUNC]) begin
      st = code[func[depth]][step[depth]];
      step[depth]++;
      case (st.kind)
        END_CALL: begin
          callee = st.callee[$urandom_range(1, 0)];
          retire(st.start, st.len, END_CALL, st.len - 4, entry_of(callee), st.mis);
          depth++;
          func[depth] = callee;
          step[depth] = 0;
          ret_addr[depth] = return_of(st);
        end
        END_RET: begin
          // A co-routine return now and then empties the learning stack.
          if (func[depth] == CORET_FUNC && $urandom_range(3, 0) == 0) begin
            retire(st.start, st.len, END_CORET, st.len - 4, ret_addr[depth], st.mis);
          end else begin
            retire(st.start, st.len, END_RET, st.len - 4, ret_addr[depth], st.mis);
          end
          depth--;
        end
        default: begin
          // Blocks that do not follow a call or the entry move between runs.
          start = st.start;
          if (step[depth] > 1 && code[func[depth]][step[depth]-2].kind != END_CALL) begin
            start += 64 * 64'($urandom_range(2, 0));
          end
          retire(start, st.len, END_NONE, 0, 0);
        end
      endcase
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
      longint unsigned want_callee[$];
      longint unsigned want_ret[$];
      longint unsigned none[$];
      expected_lines(site_of[0], callee_of[0], site_of[0] + 4, want_callee, want_ret);
      compare("before the callee is fetched", want_callee);
      fetch(40);
      cycles(20);
      compare("fetch of the call's own block", none);
      fetch(41);
      cycles(40);
      compare("fetch of the callee", want_ret);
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
      longint unsigned want_callee[$];
      longint unsigned want_ret[$];
      expected_lines(site_of[6], callee_of[6] + 64'h4000, site_of[6] + 4, want_callee, want_ret);
      predict(12, site_of[6], callee_of[6] + 64'h4000, site_of[6] + 4);
      cycles(40);
      compare("other callee", want_callee);
      fetch(13);
      cycles(40);
      compare("other callee, return site", want_ret);
    end
    // An indirect call that retires as a mispredict learns like a call.
    retire(64'h0003_0000, 20, END_CALL, 16, 64'h0050_0000, 1'b1);
    retire(64'h0050_0000, 16, END_NONE, 0, 0);
    retire(64'h0050_0080, 16, END_RET, 12, 64'h0003_0014);
    retire(64'h0003_0014, 12, END_CALL, 8, 64'h0090_0000);
    cycles(20);
    begin
      longint unsigned want_callee[$];
      longint unsigned want_ret[$];
      expected_lines(64'h0003_0010, 64'h0050_0000, 64'h0003_0014, want_callee, want_ret);
      predict(20, 64'h0003_0010, 64'h0050_0000, 64'h0003_0014);
      cycles(40);
      compare("indirect call", want_callee);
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
    push_lines(line(callee_of[2]), 8'hff, want);
    push_lines(line(callee_of[3]), 8'hff, want);
    compare("callee footprints across a partial flush", want);
    want.delete();
    fetch(7);
    fetch(9);
    cycles(40);
    push_lines(line(site_of[2] + 4), 8'hff, want);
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

  // Six call sites of one set learned in turn: the first four must all stay,
  // and each later one replaces exactly one entry.
  task automatic test_victim();
    longint unsigned site;
    longint unsigned callee;
    bit [7:0] fp;
    int last;
    int status;
    for (int n = 0; n < 6; n++) begin
      site = 64'h0010_000c + 64'(n) * SET_STRIDE;
      callee = 64'h0050_0000 + 64'(n) * 64'h2000;
      fp = 8'($urandom_range(255, 1)) | 8'h01;
      retire(site - 12, 16, END_CALL, 12, callee);
      last = 0;
      for (int i = 0; i < 8; i++) begin
        if (fp[i]) last = i;
      end
      for (int i = 0; i < 8; i++) begin
        if (fp[i]) begin
          retire(callee + 64'(i) * 64, 16, (i == last) ? END_RET : END_NONE, 14, site + 4);
        end
      end
      retire(site + 4, 12, END_NONE, 0, 0);
      retire(site + 68, 16, END_NONE, 0, 0);
      if (n == 3) begin
        cycles(8);
        check_table("set filled");
      end
    end
    retire(64'h0070_0000, 8, END_CALL, 4, 64'h0071_0000);
    retire(64'h0071_0000, 8, END_RET, 4, 64'h0070_0008);
    cycles(8);
    check_table("after replacement");
    // Sites that never called are not found.
    for (int n = 6; n < 9; n++) begin
      site = 64'h0010_000c + 64'(n) * SET_STRIDE;
      lookahead("unknown site", site, 64'h0050_0000, site + 4, 1'b0, status);
    end
  endtask

  typedef enum int {
    FENCE,
    ALL,
    FROM_CALL,
    FROM_OLDER,
    FROM_YOUNGER
  } drop_e;

  // A flush or FENCE.I while the call is registered, read or compared drops
  // it whole; after the compare a partial flush leaves the callee footprint
  // in the issue queue and FENCE.I or a backend redirect empties the queue.
  // Requests are held back so that nothing leaves before the flush.
  task automatic test_lookahead_flush();
    longint unsigned want_callee[$];
    longint unsigned want_ret[$];
    longint unsigned none[$];
    int delays[5] = '{1, 2, 3, 4, 6};
    int ptr;
    int k;
    drop_e kind;
    string what;
    make_program();
    for (k = 0; k < 4; k++) begin
      run_call(k);
    end
    cycles(20);
    foreach (delays[d]) begin
      for (int drop = FENCE; drop <= FROM_YOUNGER; drop++) begin
        kind = drop_e'(drop);
        what = $sformatf("%s %0d cycles after the call", kind.name(), delays[d]);
        k = (d + drop) % 4;
        ptr = next_ptr;
        next_ptr = (next_ptr + 4) % PTR_SPAN;
        want_callee.delete();
        want_ret.delete();
        expected_lines(site_of[k], callee_of[k], site_of[k] + 4, want_callee, want_ret);
        p_ready = 0;
        cycles(2);

        predict(ptr, site_of[k], callee_of[k], site_of[k] + 4);
        cycles(delays[d] - 1);
        flush = '0;
        flush.src = FL_PREDECODE;
        case (kind)
          FENCE: fence_i = 1'b1;
          ALL: begin
            flush.valid = 1'b1;
            flush.all = 1'b1;
            flush.src = FL_BACKEND;
          end
          FROM_CALL: begin
            flush.valid = 1'b1;
            flush.ptr = wh_ftq_ptr_t'(ptr);
          end
          FROM_OLDER: begin
            flush.valid = 1'b1;
            flush.ptr = wh_ftq_ptr_t'(ptr - 1);
          end
          default: begin
            flush.valid = 1'b1;
            flush.ptr = wh_ftq_ptr_t'(ptr + 1);
          end
        endcase
        @(negedge clk);
        flush = '0;
        fence_i = 1'b0;
        p_ready = 100;
        cycles(40);

        if (kind == FROM_YOUNGER || (delays[d] > 2 && kind != FENCE && kind != ALL)) begin
          compare({"callee, ", what}, want_callee);
        end else begin
          compare({"callee, ", what}, none);
        end
        fetch(ptr + 1);
        cycles(40);
        if (kind == FROM_YOUNGER) begin
          compare({"return site, ", what}, want_ret);
        end else begin
          compare({"return site, ", what}, none);
        end
      end
    end
  endtask

  // Returns that find no frame open nothing: the lines after them belong to
  // no call site, even where a frame of the same return line was popped or
  // dropped by a co-routine return before.
  task automatic test_frames();
    for (int pass = 0; pass < 2; pass++) begin
      add(64'h0012_0000, 16, END_CALL, 12, 64'h0051_0000);
      add(64'h0051_0000, 16, END_RET, 12, 64'h0012_0010);
      add(64'h0012_0010, 16, END_NONE, 0, 0);
      add(64'h0012_0040, 16, END_NONE, 0, 0);
      add(64'h0012_00c0, 8, END_CALL, 4, 64'h0052_0000);
      add(64'h0052_0000, 8, END_RET, 4, 64'h0012_00c8);
      add(64'h0053_0000, 8, END_RET, 4, 64'h0012_0010);
      add(64'h0012_0010, 16, END_NONE, 0, 0);
      add(64'h0012_0100 + 64'(pass) * 64, 16, END_NONE, 0, 0);
      add(64'h0012_0180, 8, END_CALL, 4, 64'h0054_0000);
      add(64'h0054_0000, 8, END_RET, 4, 64'h0012_0188);

      add(64'h0014_0000, 16, END_CALL, 12, 64'h0055_0000);
      add(64'h0055_0000, 16, END_NONE, 0, 0);
      add(64'h0055_0040, 16, END_CALL, 12, 64'h0056_0000);
      add(64'h0056_0000, 8, (pass == 1) ? END_CORET : END_RET, 4, 64'h0055_0050);
      add(64'h0055_0050, 16, END_NONE, 0, 0);
      add(64'h0055_0080 + 64'(pass) * 128, 16, END_NONE, 0, 0);
      add(64'h0055_0100 + 64'(pass) * 64, 8, END_RET, 4, 64'h0014_0010);
      add(64'h0014_0010, 16, END_NONE, 0, 0);
      add(64'h0014_0080 + 64'(pass) * 192, 16, END_NONE, 0, 0);
      add(64'h0014_01c0, 8, END_CALL, 4, 64'h0057_0000);
      add(64'h0057_0000, 8, END_RET, 4, 64'h0014_01c8);
      add(64'h0070_0000, 8, END_CALL, 4, 64'h0071_0000);
      add(64'h0071_0000, 8, END_RET, 4, 64'h0070_0008);
      play();
      cycles(8);
      check_table($sformatf("frames, pass %0d", pass));
    end
  endtask

  // Returns after a co-routine return, and returns past the outermost frame
  // whose targets lie in the return lines of frames popped before. None of
  // them opens a footprint, and the lines after them change on every pass, so
  // a footprint opened from a stale frame shows in the table.
  task automatic test_empty();
    longint unsigned x[8];
    longint unsigned shift;
    for (int i = 0; i < 8; i++) begin
      x[i] = 64'h001a_0000 + 64'(i) * 64'h1040;
    end
    for (int pass = 0; pass < 3; pass++) begin
      shift = 64'(pass) * 64;

      // Three deep, then a co-routine return to the innermost return address
      // or elsewhere, and the unwinding as if it had been a return
      for (int variant = 0; variant < 2; variant++) begin
        add(64'h0018_0000, 16, END_CALL, 12, 64'h005a_0000);
        add(64'h005a_0000, 16, END_CALL, 12, 64'h005b_0000);
        add(64'h005b_0000, 16, END_CALL, 12, 64'h005c_0000);
        add(64'h005c_0000, 16, END_NONE, 0, 0);
        if (pass == 0) begin
          add(64'h005c_0040, 16, END_RET, 12, 64'h005b_0010);
        end else if (variant == 0) begin
          add(64'h005c_0040, 16, END_CORET, 12, 64'h005b_0010);
        end else begin
          add(64'h005c_0040, 16, END_CORET, 12, 64'h005d_0000);
          add(64'h005d_0000, 16, END_RET, 12, 64'h005b_0010);
        end
        add(64'h005b_0010, 16, END_NONE, 0, 0);
        add(64'h005b_0080 + shift, 16, END_RET, 12, 64'h005a_0010);
        add(64'h005a_0010, 16, END_NONE, 0, 0);
        add(64'h005a_00c0 + shift, 16, END_RET, 12, 64'h0018_0010);
        add(64'h0018_0010, 16, END_NONE, 0, 0);
        add(64'h0018_0100 + shift, 16, END_NONE, 0, 0);
        add(64'h0070_0000, 8, END_CALL, 4, 64'h0071_0000);
        add(64'h0071_0000, 8, END_RET, 4, 64'h0070_0008);
      end

      // Eight deep, unwound, then two returns with no frame
      for (int i = 0; i < 8; i++) begin
        add(x[i], 16, END_CALL, 12, (i < 7) ? x[i+1] : 64'h001b_8000);
      end
      add(64'h001b_8000, 16, END_RET, 12, x[7] + 16);
      for (int i = 7; i > 0; i--) begin
        add(x[i] + 16, 16, END_NONE, 0, 0);
        add(x[i] + 64'h80, 16, END_RET, 12, x[i-1] + 16);
      end
      add(x[0] + 16, 16, END_NONE, 0, 0);
      add(x[0] + 64'h80, 16, END_RET, 12, x[7] + 16);
      add(x[7] + 64'h40 + shift, 16, END_NONE, 0, 0);
      add(x[7] + 64'h100, 16, END_RET, 12, x[6] + 16);
      add(x[6] + 64'h80 + shift, 16, END_NONE, 0, 0);
      add(64'h0070_0000, 8, END_CALL, 4, 64'h0071_0000);
      add(64'h0071_0000, 8, END_RET, 4, 64'h0070_0008);
      play();
      cycles(8);
      check_table($sformatf("unmatched returns, pass %0d", pass));
    end
  endtask

  // Nested calls, indirect sites, mispredicted and co-routine returns, and
  // returns that miss their frame, learned over several passes
  task automatic test_graph();
    int status;
    make_graph();
    for (int pass = 0; pass < 4; pass++) begin
      run_graph();
      // The open footprint is closed by a call outside the program.
      retire(64'h0070_0000, 8, END_CALL, 4, 64'h0071_0000);
      retire(64'h0071_0000, 8, END_RET, 4, 64'h0070_0008);
      cycles(8);
      if (pass % 2 == 1) begin
        check_table($sformatf("call graph, pass %0d", pass));
      end
    end
    for (int n = 0; n < 8; n++) begin
      longint unsigned site = 64'h0040_0000 + 64'($urandom_range(NFUNC * 'h4000, 0)) * 2;
      lookahead("any address", site, entry_of($urandom_range(NFUNC - 1, 0)), site + 4, 1'b0,
                status);
    end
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
      "victim": test_victim();
      "lookahead": test_lookahead_flush();
      "frames": test_frames();
      "empty": test_empty();
      "graph": test_graph();
      "all": begin
        test_table();
        do_reset();
        test_relearn();
        do_reset();
        test_drop();
        do_reset();
        test_random();
        test_reset();
        do_reset();
        test_victim();
        do_reset();
        test_lookahead_flush();
        do_reset();
        test_frames();
        do_reset();
        test_empty();
        do_reset();
        test_graph();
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
