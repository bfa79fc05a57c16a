// Directed and random tests of the call-graph prefetcher against a transaction-level model of its table, learning, walker and throttle.
module tb_cgp;
  import wh_pkg::*;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int unsigned CAP = CFG.pf_mshr_cap;
  localparam int unsigned SETS = CFG.cgp_entries / CFG.cgp_ways;
  localparam int unsigned WAYS = CFG.cgp_ways;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned DIST_MAX = (CFG.cgp_entries >= 2048) ? 8 : 4;  // trail and lookahead stack
  localparam int unsigned FRAMES = 16;  // learning frames
  localparam int unsigned ABSORB_MAX = 2;  // calls a placeholder absorbs
  localparam longint unsigned SET_STRIDE = 64'd1 << (2 * SET_W + 1);  // same set, other tag
  localparam int unsigned ALLOC_W = $clog2(CFG.ras_entries) + 3;  // return-stack allocation numbers
  localparam int unsigned LEARN_BOUND = 32;  // cycles from a record's last block to its lines

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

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
  logic [7:0] ras_restore_alloc;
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
  // CHECKING
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  int p_ready = 100;
  int idle_cycles = 0;  // cycles since the last request was offered
  longint unsigned seen[$];  // line addresses sent to the I-cache
  longint unsigned want[$];  // the model's request stream since the last compare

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
    idle_cycles <= (rst_n && cgp_valid) ? 0 : idle_cycles + 1;
  end

  always @(negedge clk) begin
    cgp_ready <= $urandom_range(99, 0) < p_ready;
  end

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL: TABLE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    bit valid;
    bit [8:0] set;
    bit [13:0] tag;
  } link_t;

  typedef struct {
    bit valid;
    bit useful;
    longint unsigned key;     // return address of the call
    longint unsigned callee;  // line numbers
    longint unsigned ret_line;
    bit [7:0] callee_fp;
    bit [7:0] ret_fp;
    link_t child;
    link_t sibling;
  } entry_t;

  entry_t model_table[SETS][WAYS];

  // A set that an aging step may have touched holds what the LFSR chose,
  // which the bench finds out by lookups (resolve_set). Until then the
  // records written to it are kept as candidates.
  bit uncertain[SETS];
  entry_t candidates[SETS][$];

  function automatic longint unsigned line(input longint unsigned va);
    return va >> LINE_OFF_W;
  endfunction

  // Every call of the benches is four bytes long.
  function automatic longint unsigned key_of(input longint unsigned site);
    return site + 4;
  endfunction

  // The upper index bits are folded in, so that the call sites of one
  // function spread over the table.
  function automatic int set_of(input longint unsigned key);
    return int'(((key >> 1) ^ (key >> (SET_W + 1))) & longint'(SETS - 1));
  endfunction

  function automatic bit [13:0] tag_of(input longint unsigned key);
    return 14'((key >> (SET_W + 1)) ^ (key >> 34));
  endfunction

  function automatic link_t link_of(input longint unsigned key);
    link_t l;
    l.valid = 1'b1;
    l.set   = 9'(set_of(key));
    l.tag   = tag_of(key);
    return l;
  endfunction

  function automatic int way_of_link(input link_t l);
    if (!l.valid) return -1;
    for (int w = 0; w < WAYS; w++) begin
      if (model_table[l.set][w].valid && link_of(model_table[l.set][w].key) == l) begin
        return w;
      end
    end
    return -1;
  endfunction

  function automatic void add_candidate(input entry_t e);
    int set = set_of(e.key);
    for (int i = 0; i < candidates[set].size(); i++) begin
      if (candidates[set][i].key == e.key) begin
        candidates[set][i] = e;
        return;
      end
    end
    candidates[set].push_back(e);
  endfunction

  // One learning write: a hit overwrites its way, a miss takes an invalid
  // way, else the lowest way whose useful bit is clear, else nothing.
  function automatic void model_write(input entry_t e);
    int set = set_of(e.key);
    int way = way_of_link(link_of(e.key));
    e.valid  = 1'b1;
    e.useful = 1'b1;
    if (uncertain[set]) begin
      add_candidate(e);
      if (way >= 0) model_table[set][way] = e;
      return;
    end
    if (way >= 0) begin
      model_table[set][way] = e;
      return;
    end
    for (int w = 0; w < WAYS; w++) begin
      if (!model_table[set][w].valid) begin
        model_table[set][w] = e;
        return;
      end
    end
    for (int w = 0; w < WAYS; w++) begin
      if (!model_table[set][w].useful) begin
        model_table[set][w] = e;
        return;
      end
    end
    uncertain[set] = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      add_candidate(model_table[set][w]);
    end
    add_candidate(e);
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

  typedef enum int {
    SEG_NONE,
    SEG_CALLEE,  // callee footprint of the top frame
    SEG_RETURN   // return-site footprint of the pending record
  } segment_e;

  entry_t frames[$];  // front is the top
  bit pending_valid;
  entry_t pending;
  segment_e seg_kind;
  longint unsigned seg_base;
  bit [7:0] seg_fp;

  function automatic bit [7:0] lines_of(input longint unsigned start, input int len);
    bit [7:0] fp = '0;
    longint unsigned first;
    longint unsigned last;
    if (len == 0 || seg_kind == SEG_NONE) begin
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
      uncertain[s] = 1'b0;
      candidates[s].delete();
    end
    frames.delete();
    pending_valid = 1'b0;
    seg_kind = SEG_NONE;
    seg_fp = '0;
    walker_empty();
    stack_frames.delete();
    unsynchronized = 1'b0;
    watch_valid = 1'b0;
    forbidden_valid = 1'b0;
    restore_on_read = 1'b0;
    climb_hold = 1'b0;
  endfunction

  function automatic void model_block(input longint unsigned start, input int len,
                                      input block_end_e kind, input longint unsigned target);
    bit [7:0] fp = seg_fp | lines_of(start, len);
    entry_t f;
    if (kind == END_NONE) begin
      seg_fp = fp;
      return;
    end
    if (kind == END_CORET) begin
      pending_valid = 1'b0;
      frames.delete();
      seg_kind = SEG_NONE;
      seg_fp   = '0;
      return;
    end

    // Close the segment
    if (pending_valid) begin
      pending.ret_fp  = fp;
      pending.sibling = '0;
      if (kind == END_CALL) pending.sibling = link_of(start + longint'(len));
      model_write(pending);
      pending_valid = 1'b0;
    end
    if (seg_kind == SEG_CALLEE && frames.size() > 0) begin
      frames[0].callee_fp = fp;
      frames[0].child = '0;
      if (kind == END_CALL) frames[0].child = link_of(start + longint'(len));
    end
    seg_kind = SEG_NONE;
    seg_fp   = '0;

    if (kind == END_CALL) begin
      f = '{default: '0};
      f.key = start + longint'(len);
      f.callee = line(target);
      f.ret_line = line(start + longint'(len));
      frames.push_front(f);
      if (frames.size() > FRAMES) void'(frames.pop_back());
      seg_kind = SEG_CALLEE;
      seg_base = f.callee;
    end else if (frames.size() > 0) begin
      f = frames.pop_front();
      if (f.ret_line == line(target)) begin
        pending = f;
        pending_valid = 1'b1;
        seg_kind = SEG_RETURN;
        seg_base = f.ret_line;
      end
    end
  endfunction

  // The model takes the blocks from the training port.
  function automatic void observe(input wh_train_t t);
    wh_cfi_e cfi = CFI_NONE;
    longint unsigned target = 0;
    block_end_e kind;
    if (t.mispredict) begin
      if (t.mis_taken) begin
        cfi = t.mis_cfi;
        target = 64'(t.mis_target);
      end
    end else if (t.pred.taken) begin
      cfi = t.pred.cfi_kind;
      target = 64'(t.pred.target);
    end
    case (cfi)
      CFI_CALL, CFI_ICALL: kind = END_CALL;
      CFI_RET: kind = END_RET;
      CFI_CORET: kind = END_CORET;
      default: kind = END_NONE;
    endcase
    model_block(64'(t.start), int'(t.len), kind, target);
  endfunction

  always @(posedge clk) begin
    if (rst_n && train_valid && train_ready) begin
      observe(train);
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL: RETURN STACK
  // ---------------------------------------------------------------------------
  // The bench plays the return stack's walker read port. Frames are named by
  // allocation number and depth, as the return stack names them, and the
  // tests set up each chain. Committed frames answer none while the stack is
  // unsynchronized.
  typedef struct {
    longint unsigned ret_addr;
    wh_ras_frame_t below;
    bit committed;
  } stack_frame_t;

  stack_frame_t stack_frames[bit [RAS_FRAME_ALLOC_W+RAS_FRAME_DEPTH_W-1:0]];
  bit unsynchronized;

  // Allocation numbers wrap in the return stack's width, and the high bits
  // of a wider field are zero.
  function automatic bit [ALLOC_W-1:0] alloc_bits(input int alloc);
    return ALLOC_W'(alloc);
  endfunction

  function automatic wh_ras_frame_t frame_of(input int alloc, input int depth);
    wh_ras_frame_t f = '0;
    if (depth == 0) return f;
    f.valid = 1'b1;
    f.alloc = RAS_FRAME_ALLOC_W'(alloc_bits(alloc));
    f.depth = RAS_FRAME_DEPTH_W'(depth);
    return f;
  endfunction

  function automatic void set_frame(input wh_ras_frame_t f, input longint unsigned ret_addr,
                                    input wh_ras_frame_t below, input bit committed = 1'b0);
    stack_frame_t s;
    s.ret_addr = ret_addr;
    s.below = below;
    s.committed = committed;
    stack_frames[{f.alloc, f.depth}] = s;
  endfunction

  function automatic wh_ras_frame_rsp_t frame_answer(input wh_ras_frame_t f);
    wh_ras_frame_rsp_t r = '0;
    stack_frame_t s;
    if (!f.valid || f.depth == 0 || !stack_frames.exists({f.alloc, f.depth})) begin
      return r;
    end
    s = stack_frames[{f.alloc, f.depth}];
    if (s.committed && unsynchronized) begin
      return r;
    end
    r.found = 1'b1;
    r.ret_addr = VA_W'(s.ret_addr);
    r.below = s.below;
    return r;
  endfunction

  // Frame reads and the answers a cycle later
  int frame_reads;
  int frames_none;
  wh_ras_frame_t watch_frame;  // a test waits for a read of it
  bit watch_valid;
  bit watch_hit;
  wh_ras_frame_t forbidden_frame;  // dropped by a restore, never to be read
  bit forbidden_valid;
  bit restore_on_read;  // restore in the cycle the watched frame is read
  bit restore_request;
  int restore_alloc;
  wh_ras_frame_rsp_t answer;

  always @(posedge clk) begin
    ras_rsp_valid <= 1'b0;
    ras_rsp <= '0;
    if (rst_n && ras_rd_valid) begin
      frame_reads++;
      if (forbidden_valid && ras_rd_frame == forbidden_frame) begin
        fail($sformatf(
             "frame alloc %0d depth %0d read after a restore dropped it",
             ras_rd_frame.alloc,
             ras_rd_frame.depth
             ));
      end
      if (watch_valid && ras_rd_frame == watch_frame) begin
        watch_hit <= 1'b1;
      end
      answer = frame_answer(ras_rd_frame);
      ras_rsp_valid <= 1'b1;
      ras_rsp <= answer;
      frames_none += int'(!answer.found);
    end
  end

  // A predicted call with a restore in its cycle or a few cycles later
  bit call_request;
  bit call_presented;
  int restore_countdown = -1;

  // Restores, from a test or in the cycle of a watched read
  always @(negedge clk) begin
    ras_restore_valid = 1'b0;
    if (call_presented) begin
      call_pred_valid = 1'b0;
      call_presented  = 1'b0;
    end
    if (call_request) begin
      call_pred_valid = 1'b1;
      call_request    = 1'b0;
      call_presented  = 1'b1;
      model_predict(64'(call_pred.ret_addr), 64'(call_pred.callee), call_pred.caller);
    end
    if (restore_countdown == 0) restore_request = 1'b1;
    if (restore_countdown >= 0) restore_countdown--;
    if (restore_request) begin
      ras_restore_valid = 1'b1;
      ras_restore_alloc = 8'(alloc_bits(restore_alloc));
      restore_request   = 1'b0;
      model_restore(restore_alloc);
    end else if (rst_n && restore_on_read && ras_rd_valid && ras_rd_frame == watch_frame) begin
      ras_restore_valid = 1'b1;
      ras_restore_alloc = 8'(alloc_bits(restore_alloc));
      restore_on_read   = 1'b0;
      model_restore(restore_alloc);
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL: WALKER AND TRAIL
  // ---------------------------------------------------------------------------
  typedef enum int {
    W_IDLE,
    W_STEP,
    W_POP,
    W_CLIMB
  } walk_e;

  typedef struct {
    bit placeholder;
    link_t link;
  } trail_t;

  typedef struct {
    longint unsigned ret_line;
    bit [7:0] ret_fp;
    link_t sibling;
  } frame_t;

  trail_t trail[$];
  frame_t walk_stack[$];  // front is the top
  walk_e walk_state;
  link_t walk_next;
  wh_ras_frame_t climb_point;
  int climbs;
  bit climb_hold;  // a test releases the first climb itself
  int absorbed;
  bit model_enable = 1'b1;
  int visits;  // call sites the model walker has visited, for cover counts
  int placeholders;
  int placeholders_removed;
  int stack_drops;
  int matches_behind_head;
  int climbed;
  int climb_misses;
  int climb_limits;
  int most_absorbed;
  int restarts;

  function automatic int distance();
    return (int'(lookahead) < int'(DIST_MAX)) ? int'(lookahead) : int'(DIST_MAX);
  endfunction

  function automatic void walker_empty();
    trail.delete();
    walk_stack.delete();
    walk_state  = W_IDLE;
    climb_point = '0;
    climbs      = 0;
    absorbed    = 0;
  endfunction

  function automatic void queue_lines(input longint unsigned base, input bit [7:0] fp);
    for (int i = 0; i < 8; i++) begin
      if (fp[i]) want.push_back((base + longint'(i)) << LINE_OFF_W);
    end
  endfunction

  // A restart advances the walk number. The lines of the older walk that
  // were taken, and the one waiting in the request register, stay; the rest
  // of its footprints are dropped.
  function automatic void drop_older_walk();
    int kept = seen.size() + int'(cgp_valid);
    while (want.size() > kept) void'(want.pop_back());
  endfunction

  // A walk that ends with a placeholder as its last trail entry removes it,
  // so that the BPU's next call restarts the walker.
  function automatic void walk_end();
    walk_state = W_IDLE;
    if (trail.size() > 0 && trail[$].placeholder) begin
      void'(trail.pop_back());
      placeholders_removed++;
    end
  endfunction

  function automatic void add_placeholder();
    trail_t t;
    if (trail.size() > 0 && trail[$].placeholder) return;
    t.placeholder = 1'b1;
    t.link = '0;
    trail.push_back(t);
    placeholders++;
  endfunction

  function automatic void visit(input entry_t e);
    frame_t f;
    visits++;
    queue_lines(e.callee, e.callee_fp);
    if (e.child.valid) begin
      f.ret_line = e.ret_line;
      f.ret_fp   = e.ret_fp;
      f.sibling  = e.sibling;
      walk_stack.push_front(f);
      if (walk_stack.size() > DIST_MAX) begin
        void'(walk_stack.pop_back());
        stack_drops++;
      end
      walk_state = W_STEP;
      walk_next  = e.child;
    end else begin
      queue_lines(e.ret_line, e.ret_fp);
      walk_state = e.sibling.valid ? W_STEP : W_POP;
      walk_next  = e.sibling;
    end
  endfunction

  // A climb reads the climb point's frame and then the table at its return
  // address.
  function automatic void climb();
    wh_ras_frame_rsp_t r;
    int way;
    entry_t e;
    if (!climb_point.valid) begin
      walk_end();
      return;
    end
    climbs++;
    r = frame_answer(climb_point);
    if (!r.found) begin
      walk_end();
      return;
    end
    climbed++;
    climb_point = r.below;
    way = way_of_link(link_of(64'(r.ret_addr)));
    if (way < 0) begin
      climb_misses++;
      return;
    end
    e = model_table[set_of(64'(r.ret_addr))][way];
    queue_lines(e.ret_line, e.ret_fp);
    if (e.sibling.valid) begin
      walk_state = W_STEP;
      walk_next  = e.sibling;
    end
  endfunction

  // Runs the walker until it ends or waits for the BPU.
  function automatic void walker_run();
    trail_t t;
    frame_t f;
    int way;
    forever begin
      case (walk_state)
        W_STEP: begin
          if (trail.size() >= distance()) return;
          way = way_of_link(walk_next);
          if (way >= 0) begin
            t.placeholder = 1'b0;
            t.link = walk_next;
            trail.push_back(t);
            visit(model_table[walk_next.set][way]);
          end else begin
            add_placeholder();
            walk_state = W_POP;
          end
        end
        W_POP: begin
          if (walk_stack.size() == 0) begin
            walk_state = W_CLIMB;
          end else begin
            f = walk_stack.pop_front();
            queue_lines(f.ret_line, f.ret_fp);
            walk_state = f.sibling.valid ? W_STEP : W_POP;
            walk_next  = f.sibling;
          end
        end
        W_CLIMB: begin
          if (!climb_point.valid) begin
            walk_end();
          end else if (climbs >= distance()) begin
            climb_limits++;
            walk_end();
          end else if (trail.size() >= distance() || climb_hold) begin
            return;
          end else begin
            climb();
          end
        end
        default: return;
      endcase
    end
  endfunction

  function automatic void walker_restart(input longint unsigned key, input longint unsigned callee,
                                         input wh_ras_frame_t caller);
    int way = way_of_link(link_of(key));
    restarts++;
    drop_older_walk();
    walker_empty();
    climb_point = caller;
    if (way >= 0 && model_table[set_of(key)][way].callee == line(callee)) begin
      visit(model_table[set_of(key)][way]);
    end else begin
      if (distance() > 0) add_placeholder();
      walk_state = W_CLIMB;
    end
  endfunction

  // A call predicted at P3, compared with every call site on the trail: the
  // oldest match retires itself and everything ahead of it. A placeholder at
  // the head absorbs a call only while the walk runs and something lies
  // behind it.
  function automatic void model_predict(input longint unsigned key, input longint unsigned callee,
                                        input wh_ras_frame_t caller);
    link_t l = link_of(key);
    int match = -1;
    if (!model_enable) return;
    foreach (trail[i]) begin
      if (match < 0 && !trail[i].placeholder && trail[i].link == l) match = i;
    end
    if (match >= 0) begin
      repeat (match + 1) void'(trail.pop_front());
      absorbed = 0;
      matches_behind_head += int'(match > 0);
    end else if (trail.size() > 1 && trail[0].placeholder && walk_state != W_IDLE
                 && absorbed < ABSORB_MAX) begin
      absorbed++;
      if (absorbed > most_absorbed) most_absorbed = absorbed;
    end else begin
      walker_restart(key, callee, caller);
    end
    walker_run();
  endfunction

  // A return-stack restore drops a climb point that is not older than the
  // restored allocation pointer.
  function automatic void model_restore(input int alloc);
    bit [ALLOC_W-1:0] age = ALLOC_W'(int'(climb_point.alloc) - alloc);
    if (climb_point.valid && !age[ALLOC_W-1]) begin
      climb_point = '0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  int next_ptr = 64;  // FTQ pointer of the next predicted call

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // One retired block. A mispredicted block carries its final transfer in
  // the redirect fields and was predicted to fall through. Frame ends leave
  // the learning port a few cycles unless the test packs them.
  task automatic retire(input longint unsigned start, input int len, input block_end_e kind,
                        input int cfi_off, input longint unsigned target, input bit mis = 1'b0,
                        input bit packed_blocks = 1'b0);
    wh_cfi_e cfi;
    case (kind)
      END_CALL:  cfi = mis ? CFI_ICALL : CFI_CALL;
      END_RET:   cfi = CFI_RET;
      END_CORET: cfi = CFI_CORET;
      default:   cfi = CFI_NONE;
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
    if (kind != END_NONE && !packed_blocks) begin
      cycles(4);
    end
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

  task automatic play(input bit packed_blocks = 1'b0);
    foreach (script[i]) begin
      retire(script[i].start, script[i].len, script[i].kind, script[i].cfi_off, script[i].target,
             1'b0, packed_blocks);
    end
    script.delete();
    cycles(20);
  endtask

  task automatic predict(input longint unsigned site, input longint unsigned callee,
                         input wh_ras_frame_t caller = '0);
    call_pred_valid = 1'b1;
    call_pred.ptr = wh_ftq_ptr_t'(next_ptr);
    call_pred.site = VA_W'(site);
    call_pred.callee = VA_W'(callee);
    call_pred.ret_addr = VA_W'(key_of(site));
    call_pred.caller = caller;
    next_ptr = (next_ptr + 3) % (1 << $bits(wh_ftq_ptr_t));
    model_predict(key_of(site), callee, caller);
    @(negedge clk);
    call_pred_valid = 1'b0;
  endtask

  task automatic restore(input int alloc);
    restore_alloc   = alloc;
    restore_request = 1'b1;
    cycles(2);
  endtask

  task automatic flush_all();
    flush = '0;
    flush.valid = 1'b1;
    flush.all = 1'b1;
    flush.src = FL_BACKEND;
    @(negedge clk);
    flush = '0;
    walker_empty();
    want.delete();
  endtask

  task automatic set_lookahead(input int value);
    lookahead = 4'(value);
    walker_run();
  endtask

  // Waits until no request has been offered for a while. The walker
  // reads for some cycles before its first request.
  task automatic quiesce();
    int limit = 0;
    cycles(40);
    while (idle_cycles < 40 && limit < 20000) begin
      @(negedge clk);
      limit++;
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    model_reset();
    seen.delete();
    want.delete();
    // The table sweep clears one row per cycle.
    cycles(SETS + 4);
  endtask

  function automatic string lines_text(input longint unsigned lines[$]);
    string text = "";
    foreach (lines[i]) begin
      if (i == 24) return {text, $sformatf(" ... (%0d lines)", lines.size())};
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

  // The requests seen since the last compare against the model's stream
  task automatic compare(input string what);
    quiesce();
    checks++;
    if (!same_lines(seen, want)) begin
      fail($sformatf("%s: requested%s, expected%s", what, lines_text(seen), lines_text(want)));
    end
    seen.delete();
    want.delete();
  endtask

  // A walk from a call site with an empty trail
  task automatic walk(input string what, input longint unsigned site, input longint unsigned callee,
                      input wh_ras_frame_t caller = '0);
    flush_all();
    cycles(2);
    seen.delete();
    predict(site, callee, caller);
    compare($sformatf("%s, walk from %h to %h", what, site, callee));
  endtask

  // A start-call lookup at distance 0. Status 0 is the candidate's stream, 1
  // no request at all, 2 anything else.
  task automatic probe(input entry_t e, output int status);
    longint unsigned expect_lines[$];
    int saved = int'(lookahead);
    flush_all();
    lookahead = 4'd0;
    cycles(2);
    seen.delete();
    call_pred_valid = 1'b1;
    call_pred = '0;
    call_pred.ptr = wh_ftq_ptr_t'(next_ptr);
    call_pred.site = VA_W'(e.key - 4);
    call_pred.callee = VA_W'(e.callee << LINE_OFF_W);
    call_pred.ret_addr = VA_W'(e.key);
    @(negedge clk);
    call_pred_valid = 1'b0;
    quiesce();
    for (int i = 0; i < 8; i++) begin
      if (e.callee_fp[i]) expect_lines.push_back((e.callee + longint'(i)) << LINE_OFF_W);
    end
    if (!e.child.valid) begin
      for (int i = 0; i < 8; i++) begin
        if (e.ret_fp[i]) expect_lines.push_back((e.ret_line + longint'(i)) << LINE_OFF_W);
      end
    end
    if (same_lines(seen, expect_lines)) status = 0;
    else if (seen.size() == 0) status = 1;
    else status = 2;
    seen.delete();
    flush_all();
    lookahead = 4'(saved);
  endtask

  // After aging may have replaced an entry, finds which candidates of a set
  // are resident. At most WAYS are, and the set is certain again only when
  // it holds fewer than WAYS.
  task automatic resolve_set(input string what, input int set);
    entry_t found[$];
    entry_t e;
    int status;
    for (int i = 0; i < candidates[set].size(); i++) begin
      e = candidates[set][i];
      probe(e, status);
      checks++;
      if (status == 0) begin
        found.push_back(e);
      end else if (status == 2) begin
        fail($sformatf(
             "%s: set %0d, return address %h gave a stream of another entry", what, set, e.key));
      end
    end
    checks++;
    if (found.size() > WAYS || found.size() == 0) begin
      fail($sformatf(
           "%s: set %0d holds %0d of its %0d candidates",
           what,
           set,
           found.size(),
           candidates[set].size()
           ));
    end
    for (int w = 0; w < WAYS; w++) begin
      model_table[set][w].valid = 1'b0;
      if (w < found.size()) model_table[set][w] = found[w];
    end
  endtask

  // Every certain entry of the model walked from its own callee, and some
  // with another callee, which must end the walk at once
  task automatic check_table(input string what);
    entry_t e;
    for (int s = 0; s < SETS; s++) begin
      if (uncertain[s]) continue;
      for (int w = 0; w < WAYS; w++) begin
        e = model_table[s][w];
        if (e.valid) begin
          walk(what, e.key - 4, e.callee << LINE_OFF_W);
          if ($urandom_range(2, 0) == 0) begin
            walk({what, ", other callee"}, e.key - 4, (e.callee + 3) << LINE_OFF_W);
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // PROGRAMS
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

  function automatic longint unsigned leaf_site(input int k);
    return ((site_of[k] + 4) >> LINE_OFF_W) * 64 + 64'd7 * 64 + 36;
  endfunction

  // Call site k: the call, the callee's lines, the return, the return site's
  // lines, and a call to a leaf, which becomes k's sibling.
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
    retire(leaf_site(k) - 4, 8, END_CALL, 4, leaf);
    retire(leaf, 8, END_RET, 4, leaf_site(k) + 4);
  endtask

  // A chain of functions: function i calls i + 1 once, from the line after
  // its entry. A driver call site outside calls the first.
  function automatic longint unsigned chain_entry(input int i);
    return 64'h0060_0000 + 64'(i) * 64'h2000 + 64'(i) * 64'h84;
  endfunction

  function automatic longint unsigned chain_site(input int i);
    return chain_entry(i) + 64 + 12;
  endfunction

  function automatic void add_chain_func(input int i, input int last, input longint unsigned ret);
    add(chain_entry(i), 16, END_NONE, 0, 0);
    if (i < last) begin
      add(chain_site(i) - 12, 16, END_CALL, 12, chain_entry(i + 1));
      add_chain_func(i + 1, last, chain_site(i) + 4);
      add(chain_site(i) + 4, 16, END_NONE, 0, 0);
      add(chain_entry(i) + 128, 16, END_RET, 12, ret);
    end else begin
      add(chain_entry(i) + 64, 16, END_RET, 12, ret);
    end
  endfunction

  task automatic learn_chain(input int first, input int last);
    longint unsigned driver = 64'h0003_0000 + 64'(first) * 64'h1040 + 12;
    add(driver - 12, 16, END_CALL, 12, chain_entry(first));
    add_chain_func(first, last, driver + 4);
    add(driver + 4, 16, END_NONE, 0, 0);
    add(64'h0070_0000, 8, END_CALL, 4, 64'h0071_0000);
    add(64'h0071_0000, 8, END_RET, 4, 64'h0070_0008);
    play();
  endtask

  // Function bodies of a small tree, by function number: entry, then the
  // calls in order
  int tree_calls[8][$];

  function automatic longint unsigned tree_entry(input int f);
    return 64'h0050_0000 + 64'(f) * 64'h3000 + 64'(f) * 64'h4c;
  endfunction

  function automatic longint unsigned tree_site(input int f, input int j);
    return tree_entry(f) + 64'(j + 1) * 64 + 12;
  endfunction

  function automatic void add_tree_func(input int f, input longint unsigned ret);
    longint unsigned pc = tree_entry(f);
    for (int j = 0; j < tree_calls[f].size(); j++) begin
      add(pc, 16, END_NONE, 0, 0);
      add(tree_site(f, j) - 12, 16, END_CALL, 12, tree_entry(tree_calls[f][j]));
      add_tree_func(tree_calls[f][j], tree_site(f, j) + 4);
      pc = tree_site(f, j) + 4;
    end
    add(pc, 16, END_RET, 12, ret);
  endfunction

  // Function 0 is called from a driver site, and a call outside the tree
  // closes the driver's record.
  localparam longint unsigned TREE_DRIVER = 64'h0003_8000 + 12;

  task automatic learn_tree();
    add(TREE_DRIVER - 12, 16, END_CALL, 12, tree_entry(0));
    add_tree_func(0, TREE_DRIVER + 4);
    add(TREE_DRIVER + 4, 16, END_NONE, 0, 0);
    add(64'h0070_0000, 8, END_CALL, 4, 64'h0071_0000);
    add(64'h0071_0000, 8, END_RET, 4, 64'h0070_0008);
    play();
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
          st.mis  = $urandom_range(4, 0) == 0;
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
  // Learning of independent call sites, walked at every distance
  task automatic test_table();
    make_program();
    for (int k = 0; k < NSITES; k++) begin
      run_call(k);
    end
    cycles(20);
    for (int d = 0; d <= 15; d += (d < 9) ? 1 : 6) begin
      set_lookahead(d);
      for (int k = 0; k < NSITES; k += (d == DIST_MAX) ? 1 : 3) begin
        walk($sformatf("site %0d, distance %0d", k, d), site_of[k], callee_of[k]);
      end
    end
    set_lookahead(8);
  endtask

  // Learning the same call sites again with changed footprints; a different
  // callee ends the walk at once; an indirect call learns like a call.
  task automatic test_relearn();
    make_program();
    for (int k = 0; k < NSITES; k++) begin
      run_call(k);
    end
    cfp_of[3] = cfp_of[3] ^ 8'h80;
    rfp_of[5] = rfp_of[5] ^ 8'h40;
    for (int k = 0; k < NSITES; k++) begin
      run_call(k);
    end
    cycles(20);
    walk("changed callee footprint", site_of[3], callee_of[3]);
    walk("changed return footprint", site_of[5], callee_of[5]);
    walk("other callee", site_of[6], callee_of[6] + 64'h4000);
    retire(64'h0003_0000, 20, END_CALL, 16, 64'h0050_0000, 1'b1);
    retire(64'h0050_0000, 16, END_NONE, 0, 0);
    retire(64'h0050_0080, 16, END_RET, 12, 64'h0003_0014);
    retire(64'h0003_0014, 12, END_CALL, 8, 64'h0090_0000);
    cycles(20);
    walk("indirect call", 64'h0003_0010, 64'h0050_0000);
    check_table("relearned");
  endtask

  // Random footprints with back-pressure from the I-cache
  task automatic test_random();
    make_program();
    p_ready = 40;
    for (int round = 0; round < 3; round++) begin
      set_lookahead($urandom_range(DIST_MAX + 1, 0));
      for (int k = 0; k < NSITES; k++) begin
        if ($urandom_range(3, 0) != 0) begin
          cfp_of[k] = 8'($urandom_range(255, 1)) | 8'h01;
        end
        run_call(k);
      end
      cycles(20);
      for (int k = 0; k < NSITES; k++) begin
        walk($sformatf("round %0d site %0d", round, k), site_of[k], callee_of[k]);
      end
    end
    p_ready = 100;
    set_lookahead(8);
  endtask

  // A walk held back by the I-cache, then one of the events
  typedef enum int {
    EV_FENCE,
    EV_BACKEND,
    EV_WATCHDOG,
    EV_REFETCH,
    EV_PREDECODE,
    EV_OVERRIDE,
    EV_DISABLE,
    EV_NONE
  } drop_e;

  task automatic held_walk(input drop_e kind, input int delay);
    string what;
    drop_e k = kind;
    what = $sformatf("%s %0d cycles into a walk", k.name(), delay);
    flush_all();
    cycles(2);
    seen.delete();
    p_ready = 0;
    cycles(2);
    predict(site_of[0], callee_of[0]);
    cycles(delay);
    flush = '0;
    case (kind)
      EV_FENCE: fence_i = 1'b1;
      EV_BACKEND, EV_WATCHDOG, EV_REFETCH: begin
        flush.valid = 1'b1;
        flush.all = 1'b1;
        flush.src   = (kind == EV_BACKEND) ? FL_BACKEND : (kind == EV_WATCHDOG) ? FL_WATCHDOG : FL_REFETCH;
      end
      EV_PREDECODE, EV_OVERRIDE: begin
        flush.valid = 1'b1;
        flush.src   = (kind == EV_PREDECODE) ? FL_PREDECODE : FL_OVERRIDE;
        flush.ptr   = wh_ftq_ptr_t'(next_ptr - 3);
      end
      EV_DISABLE: enable = 1'b0;
      default: ;
    endcase
    @(negedge clk);
    flush   = '0;
    fence_i = 1'b0;
    // A watchdog restart and a refetch are left to the trail compare.
    if (kind inside {EV_FENCE, EV_BACKEND, EV_DISABLE}) begin
      walker_empty();
      want.delete();
    end
    p_ready = 100;
    if (kind == EV_DISABLE) begin
      // A call predicted while disabled starts nothing.
      cycles(5);
      predict_disabled(site_of[1], callee_of[1]);
    end
    compare(what);
    if (kind == EV_DISABLE) begin
      enable = 1'b1;
      cycles(2);
      // The trail was emptied, so the head of the old walk restarts.
      predict(leaf_site(0), 64'h0080_0000);
      compare({what, ", enabled again"});
    end
  endtask

  task automatic predict_disabled(input longint unsigned site, input longint unsigned callee);
    model_enable = 1'b0;
    predict(site, callee);
    model_enable = 1'b1;
  endtask

  // FENCE.I, a flush of everything and a disable empty the walker; a
  // predecode redirect and a BPU override empty nothing. The walk of 12
  // sites fills the footprint queue while the I-cache takes nothing.
  task automatic test_drop();
    int delays[3] = '{1, 6, 40};
    make_program();
    for (int k = 0; k < NSITES; k++) begin
      cfp_of[k] = 8'hff;
      run_call(k);
    end
    cycles(20);
    foreach (delays[d]) begin
      for (int kind = EV_FENCE; kind <= EV_NONE; kind++) begin
        held_walk(drop_e'(kind), delays[d]);
      end
    end
  endtask

  // Reset while requests wait: nothing after it, and the table is empty.
  task automatic test_reset();
    make_program();
    for (int k = 0; k < 3; k++) begin
      cfp_of[k] = 8'hff;
      run_call(k);
    end
    cycles(20);
    p_ready = 30;
    predict(site_of[0], callee_of[0]);
    cycles(4);
    rst_n = 1'b0;
    cycles(2);
    checks++;
    if (cgp_valid) begin
      fail("request during reset");
    end
    rst_n = 1'b1;
    model_reset();
    seen.delete();
    want.delete();
    p_ready = 100;
    cycles(SETS + 4);
    compare("after reset");
    walk("after reset, before learning", site_of[1], callee_of[1]);
    run_call(1);
    cycles(20);
    walk("after reset, learned again", site_of[1], callee_of[1]);
  endtask

  // Sites of one set: the first four get in, a fifth finds every way useful
  // and gets in only after an aging step, replacing exactly one. The sites
  // are placed so that their return addresses fall into the set.
  function automatic longint unsigned set_site(input int set, input int n);
    return 64'h0200_0000 + 64'(n) * SET_STRIDE + 64'(set) * 2 - 4;
  endfunction

  task automatic learn_site(input longint unsigned site, input longint unsigned callee,
                            input bit [7:0] fp);
    int last = 0;
    retire(site - 12, 16, END_CALL, 12, callee);
    for (int i = 0; i < 8; i++) begin
      if (fp[i]) last = i;
    end
    for (int i = 0; i < 8; i++) begin
      if (fp[i]) begin
        retire(callee + 64'(i) * 64, 16, (i == last) ? END_RET : END_NONE, 14, site + 4);
      end
    end
    retire(site + 4, 12, END_NONE, 0, 0);
    retire(64'h0070_0000, 8, END_CALL, 4, 64'h0071_0000);
    retire(64'h0071_0000, 8, END_RET, 4, 64'h0070_0008);
  endtask

  task automatic test_victim();
    int set = 37 % SETS;
    int row = set_of(key_of(set_site(set, 0)));
    longint unsigned site;
    int status;
    int tries;
    entry_t e;
    set_lookahead(0);
    for (int n = 0; n < 4; n++) begin
      learn_site(set_site(set, n), 64'h0050_0000 + 64'(n) * 64'h2000, 8'($urandom_range(255, 1
                 )) | 8'h01);
    end
    cycles(8);
    check_table("set filled");
    // The fifth site is learned until an aging step lets it in.
    site = set_site(set, 4);
    for (tries = 0; tries < 48; tries++) begin
      learn_site(site, 64'h005a_0000, 8'h0f);
      cycles(8);
      e = candidates[row][candidates[row].size()-1];
      probe(e, status);
      if (status == 0) break;
    end
    checks++;
    if (tries == 48) fail("a fifth site never got into a full set in 48 writes");
    resolve_set("after replacement", row);
    checks++;
    if (model_table[row][WAYS-1].valid == 1'b0) begin
      fail("the set lost an entry when a fifth site got in");
    end
    // Sites that never called are not found.
    for (int n = 6; n < 9; n++) begin
      walk("unknown site", set_site(set, n), 64'h0050_0000);
    end
    set_lookahead(8);
  endtask

  // Six sites recur in one set every round: the set keeps four of them, and
  // few change between rounds.
  task automatic test_useful();
    int set = 91 % SETS;
    int row = set_of(key_of(set_site(set, 0)));
    int changes = 0;
    int status;
    bit resident[6];
    bit previous[6];
    entry_t e;
    set_lookahead(0);
    for (int round = 0; round < 16; round++) begin
      for (int n = 0; n < 6; n++) begin
        learn_site(set_site(set, n), 64'h0050_0000 + 64'(n) * 64'h2000, 8'h03 << n);
      end
      cycles(8);
      if (round < 2) continue;
      previous = resident;
      resolve_set($sformatf("round %0d", round), row);
      for (int n = 0; n < 6; n++) begin
        resident[n] = way_of_link(link_of(key_of(set_site(set, n)))) >= 0;
        if (round > 2 && resident[n] != previous[n]) changes++;
      end
    end
    checks++;
    // Least recently used would replace two every round, 26 over these rounds.
    if (changes > 13) begin
      fail($sformatf("%0d changes of residence in 13 rounds", changes));
    end
    $display("useful: %0d changes of residence in 13 rounds", changes);
    set_lookahead(8);
  endtask

  // CGP_LOOKAHEAD from 0 to 15 over a tree of calls, then the BPU predicts
  // the walked calls one by one and the walker moves on.
  task automatic test_lookahead();
    make_program();
    for (int k = 0; k < NSITES; k++) begin
      run_call(k);
    end
    cycles(20);
    for (int d = 0; d <= 15; d++) begin
      set_lookahead(d);
      walk($sformatf("distance %0d", d), site_of[0], callee_of[0]);
      for (int k = 0; k < 4; k++) begin
        predict(leaf_site(k), 64'h0080_0000 + 64'(k) * 64'h100);
        compare($sformatf("distance %0d, leaf %0d predicted", d, k));
        predict(site_of[k+1], callee_of[k+1]);
        compare($sformatf("distance %0d, site %0d predicted", d, k + 1));
      end
    end
    // A larger distance set while the walker waits lets it go on.
    set_lookahead(2);
    walk("distance 2", site_of[0], callee_of[0]);
    set_lookahead(DIST_MAX);
    compare("distance raised while waiting");
    set_lookahead(8);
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
    make_graph();
    for (int pass = 0; pass < 4; pass++) begin
      run_graph();
      // The open footprint is closed by a call outside the program.
      retire(64'h0070_0000, 8, END_CALL, 4, 64'h0071_0000);
      retire(64'h0071_0000, 8, END_RET, 4, 64'h0070_0008);
      cycles(20);
      if (pass % 2 == 1) begin
        check_table($sformatf("call graph, pass %0d", pass));
      end
    end
    for (int n = 0; n < 8; n++) begin
      longint unsigned site = 64'h0040_0000 + 64'($urandom_range(NFUNC * 'h4000, 0)) * 2;
      walk("any address", site, entry_of($urandom_range(NFUNC - 1, 0)));
    end
  endtask

  // A tree walked through child and sibling links; then the entry of one
  // call site is replaced, and the walk skips its subtree behind a
  // placeholder that absorbs the BPU's calls inside it.
  function automatic longint unsigned row_site(input int row, input int n);
    return 64'h0100_0000 + 64'(n) * SET_STRIDE + 64'(row) * 2 - 4;
  endfunction

  task automatic test_links();
    int distances[2] = '{2, DIST_MAX};
    string what;
    longint unsigned gone = tree_site(0, 1);
    int row = set_of(key_of(gone));
    int status;
    entry_t e;
    int tries;
    for (int f = 0; f < 8; f++) tree_calls[f].delete();
    tree_calls[0] = '{1, 2, 3};
    tree_calls[2] = '{4};
    tree_calls[3] = '{5, 6};
    tree_calls[4] = '{7};
    learn_tree();
    learn_tree();
    e = model_table[row][way_of_link(link_of(key_of(gone)))];
    set_lookahead(DIST_MAX);
    walk("tree", TREE_DRIVER, tree_entry(0));
    walk("subtree", tree_site(0, 2), tree_entry(3));
    check_table("tree");

    // Other call sites of the row until the entry is gone
    for (tries = 0; tries < 32; tries++) begin
      for (int n = 0; n < WAYS; n++) begin
        learn_site(row_site(row, n), 64'h0058_0000 + 64'(n) * 64'h1000, 8'h01);
      end
      cycles(8);
      probe(e, status);
      if (status == 1) break;
    end
    checks++;
    if (tries == 32) begin
      fail("the tree's call site stayed in a row that other sites were learned into 32 times");
    end
    resolve_set("row of the replaced site", row);

    // The BPU takes the path through the skipped subtree. At distance 2 the
    // walker still waits behind the placeholder, which absorbs the calls;
    // at the maximum the walk has ended and they restart it.
    foreach (distances[i]) begin
      set_lookahead(distances[i]);
      what = $sformatf("distance %0d", distances[i]);
      walk({what, ", tree with a replaced entry"}, TREE_DRIVER, tree_entry(0));
      predict(tree_site(0, 0), tree_entry(1));
      compare({what, ", first call, before the skipped subtree"});
      predict(tree_site(0, 1), tree_entry(2));
      compare({what, ", call of the skipped subtree"});
      predict(tree_site(2, 0), tree_entry(4));
      compare({what, ", call inside the skipped subtree"});
      predict(tree_site(4, 0), tree_entry(7));
      compare({what, ", second call inside the skipped subtree"});
      predict(tree_site(0, 2), tree_entry(3));
      compare({what, ", call after the skipped subtree"});

      // The placeholder absorbs its limit of calls, and the next restarts the walk.
      walk({what, ", tree with a replaced entry, again"}, TREE_DRIVER, tree_entry(0));
      predict(tree_site(0, 0), tree_entry(1));
      compare({what, ", first call again"});
      for (int n = 0; n < ABSORB_MAX + 1; n++) begin
        predict(tree_site(2, 0), tree_entry(4));
        compare($sformatf("%s, call %0d that the placeholder may absorb", what, n + 1));
      end
    end
    checks++;
    if (placeholders == 0) fail("the model walker left no placeholder");
    checks++;
    if (most_absorbed < ABSORB_MAX) begin
      fail($sformatf("the model's placeholder absorbed at most %0d calls", most_absorbed));
    end
    set_lookahead(DIST_MAX);
  endtask

  // A chain of calls deeper than the lookahead stack: the bottom entry is
  // dropped, so the walk ends without the outermost return site.
  task automatic test_overflow();
    int last = DIST_MAX + 2;
    learn_chain(0, 4);
    learn_chain(3, last);
    set_lookahead(DIST_MAX);
    walk("chain", chain_site(0), chain_entry(1));
    for (int i = 1; i < last; i++) begin
      predict(chain_site(i), chain_entry(i + 1));
      compare($sformatf("chain, call %0d predicted", i));
    end
    checks++;
    if (stack_drops == 0) fail("the chain did not overflow the model's lookahead stack");
  endtask

  // A predicted call that is not the trail's head restarts the walk at it.
  task automatic test_trail();
    make_program();
    for (int k = 0; k < NSITES; k++) begin
      run_call(k);
    end
    cycles(20);
    set_lookahead(DIST_MAX);
    walk("trail", site_of[0], callee_of[0]);
    predict(leaf_site(0), 64'h0080_0000);
    compare("head predicted");
    // The BPU may skip a call that predecode found, so a match behind the
    // head retires everything ahead of it.
    predict(leaf_site(1), 64'h0080_0100);
    compare("second entry predicted");
    checks++;
    if (matches_behind_head == 0) fail("no predicted call matched behind the trail's head");
    predict(site_of[9], callee_of[9]);
    compare("another call predicted");
    predict(site_of[6], callee_of[6] + 64'h40);
    compare("another call with another callee");
    predict(site_of[2], callee_of[2]);
    compare("call after a walk that ended at once");
    // An override and a predecode redirect leave the trail to the compare.
    flush = '0;
    flush.valid = 1'b1;
    flush.src = FL_OVERRIDE;
    flush.ptr = wh_ftq_ptr_t'(next_ptr - 3);
    @(negedge clk);
    flush.src = FL_PREDECODE;
    @(negedge clk);
    flush = '0;
    predict(leaf_site(2), 64'h0080_0200);
    compare("head predicted after an override and a predecode redirect");

    // The head predicted while the walk's requests wait at the port
    flush_all();
    cycles(2);
    seen.delete();
    p_ready = 0;
    predict(site_of[0], callee_of[0]);
    cycles(10);
    predict(leaf_site(0), 64'h0080_0000);
    p_ready = 100;
    compare("head predicted while a request waits");
  endtask

  // A call site whose callee calls itself from the same site: the walk
  // visits it until the trail is full.
  localparam longint unsigned REC_ENTRY = 64'h0068_0000;
  localparam longint unsigned REC_SITE = REC_ENTRY + 64 + 12;
  localparam longint unsigned REC_DRIVER = 64'h0003_c000 + 12;

  function automatic void add_recursion(input int depth, input longint unsigned ret);
    add(REC_ENTRY, 16, END_NONE, 0, 0);
    if (depth > 0) begin
      add(REC_SITE - 12, 16, END_CALL, 12, REC_ENTRY);
      add_recursion(depth - 1, REC_SITE + 4);
      add(REC_SITE + 4, 16, END_NONE, 0, 0);
      add(REC_ENTRY + 128, 16, END_RET, 12, ret);
    end else begin
      add(REC_ENTRY + 64, 8, END_RET, 4, ret);
    end
  endfunction

  task automatic test_recursion();
    for (int pass = 0; pass < 2; pass++) begin
      add(REC_DRIVER - 12, 16, END_CALL, 12, REC_ENTRY);
      add_recursion(3, REC_DRIVER + 4);
      add(REC_DRIVER + 4, 16, END_NONE, 0, 0);
      add(64'h0070_0000, 8, END_CALL, 4, 64'h0071_0000);
      add(64'h0071_0000, 8, END_RET, 4, 64'h0070_0008);
      play();
    end
    for (int d = 0; d <= DIST_MAX; d += 2) begin
      set_lookahead(d);
      walk($sformatf("recursion, distance %0d", d), REC_DRIVER, REC_ENTRY);
      for (int n = 0; n < 3; n++) begin
        predict(REC_SITE, REC_ENTRY);
        compare($sformatf("recursion, distance %0d, call %0d predicted", d, n));
      end
    end
    set_lookahead(8);
  endtask

  // A callee whose first instruction is a call, with both call sites and the
  // caller's sibling in one row, retired back to back: the writes to the row
  // follow each other, and each site holds one way.
  task automatic test_learn_first();
    int row = 200 % SETS;
    longint unsigned site = row_site(row, 0);
    longint unsigned callee = row_site(row, 1);  // its first instruction is a call
    longint unsigned next = row_site(row, 2);
    longint unsigned leaf = 64'h005c_0000;
    for (int pass = 0; pass < 3; pass++) begin
      add(site - 12, 16, END_CALL, 12, callee);
      add(callee, 4, END_CALL, 0, leaf);
      add(leaf, 8, END_RET, 4, callee + 4);
      add(callee + 4, 16, END_RET, 12, site + 4);
      add(site + 4, 16, END_NONE, 0, 0);
      add(next - 12, 16, END_CALL, 12, leaf + 64'h100);
      add(leaf + 64'h100, 8, END_RET, 4, next + 4);
      add(next + 4, 12, END_CALL, 8, 64'h0071_0000);
      add(64'h0071_0000, 8, END_RET, 4, next + 16);
      play(1'b1);
    end
    learn_site(row_site(row, 3), 64'h005d_0000, 8'h03);
    cycles(20);
    set_lookahead(DIST_MAX);
    check_table("callee that begins with a call");
    for (int n = 0; n < 4; n++) begin
      checks++;
      if (!model_table[row][n].valid) fail($sformatf("model row %0d not full", row));
    end
  endtask

  // The I-cache takes nothing for a long time: the walker stalls on the
  // full footprint queue and drops nothing.
  task automatic test_stall();
    make_program();
    for (int k = 0; k < NSITES; k++) begin
      cfp_of[k] = 8'hff;
      rfp_of[k] = 8'hff;
      run_call(k);
    end
    cycles(20);
    set_lookahead(DIST_MAX);
    held_walk(EV_NONE, 400);
    held_walk(EV_PREDECODE, 400);
    held_walk(EV_OVERRIDE, 400);
  endtask

  // ---------------------------------------------------------------------------
  // CLIMBING
  // ---------------------------------------------------------------------------
  // Frames of a path of calls, outermost first, at depths 1 and up. The
  // lowest `committed` depths are committed, named as the return stack names
  // them with the number just behind the oldest call in flight.
  localparam int unsigned OLDEST = 20;
  localparam int unsigned CHAIN_LAST = DIST_MAX + 2;
  longint unsigned path_keys[$];

  function automatic wh_ras_frame_t path_frame(input int depth, input int committed);
    if (depth <= committed) return frame_of(OLDEST - 1, depth);
    return frame_of(OLDEST + depth - committed - 1, depth);
  endfunction

  function automatic void set_path(input int committed);
    stack_frames.delete();
    foreach (path_keys[i]) begin
      set_frame(path_frame(i + 1, committed), path_keys[i], path_frame(i, committed),
                i + 1 <= committed);
    end
  endfunction

  // The chain of test_overflow, called from its first driver, with the frames
  // of the whole path. The call at chain_site(i) has depth i + 2.
  task automatic learn_chain_path();
    learn_chain(0, 4);
    learn_chain(3, CHAIN_LAST);
    path_keys.delete();
    path_keys.push_back(64'h0003_0000 + 12 + 4);
    for (int i = 0; i < CHAIN_LAST; i++) path_keys.push_back(key_of(chain_site(i)));
  endtask

  // A walk from the innermost call of the chain, which climbs its frames
  task automatic climb_walk(input string what, input int committed,
                            input longint unsigned callee_offset = 0);
    wh_ras_frame_t caller = path_frame(CHAIN_LAST, committed);
    set_path(committed);
    walk(what, chain_site(CHAIN_LAST - 1), chain_entry(CHAIN_LAST) + callee_offset, caller);
  endtask

  // Climbs across speculative and committed frames, the climb limit at every
  // distance, a frame answered none while unsynchronized, and a frame whose
  // return address misses the table
  task automatic test_climb();
    int first_count;
    learn_chain_path();
    set_lookahead(DIST_MAX);
    climb_walk("climb, speculative frames", 0);
    climb_walk("climb, speculative and committed frames", 4);
    climb_walk("climb, committed frames", CHAIN_LAST + 1);
    // A start call whose callee changed counts as a miss and climbs.
    climb_walk("climb from a call to another callee", 4, 64'h4000);
    checks++;
    if (climbed == 0) fail("the model walker never climbed");

    first_count = climb_limits;
    for (int d = 0; d <= 15; d++) begin
      set_lookahead(d);
      climb_walk($sformatf("climb limit at distance %0d", d), 4);
    end
    checks++;
    if (climb_limits == first_count) fail("no walk reached the climb limit");
    set_lookahead(DIST_MAX);

    first_count = frames_none;
    unsynchronized = 1'b1;
    climb_walk("climb, committed frames unsynchronized", CHAIN_LAST - 2);
    climb_walk("climb, every frame unsynchronized", CHAIN_LAST + 1);
    unsynchronized = 1'b0;
    checks++;
    if (frames_none == first_count) fail("no frame read was answered none");

    first_count = climb_misses;
    path_keys[CHAIN_LAST-1] = 64'h0090_0004;
    path_keys[CHAIN_LAST-3] = 64'h0090_0104;
    climb_walk("climb through frames that miss the table", 3);
    checks++;
    if (climb_misses == first_count) fail("no climbed frame missed the table");
  endtask

  // The tree of test_links with the frames of its calls: a climb that finds
  // a sibling goes on down the caller's later calls.
  function automatic void tree_program();
    for (int f = 0; f < 8; f++) tree_calls[f].delete();
    tree_calls[0] = '{1, 2, 3};
    tree_calls[2] = '{4};
    tree_calls[3] = '{5, 6};
    tree_calls[4] = '{7};
  endfunction

  task automatic test_climb_tree();
    tree_program();
    learn_tree();
    learn_tree();
    path_keys = '{key_of(TREE_DRIVER), key_of(tree_site(0, 1)), key_of(tree_site(2, 0))};
    set_path(1);
    for (int d = 1; d <= DIST_MAX; d++) begin
      set_lookahead(d);
      walk($sformatf("climb to a sibling, distance %0d", d), tree_site(4, 0), tree_entry(7),
           path_frame(3, 1));
      predict(tree_site(0, 2), tree_entry(3));
      compare($sformatf("sibling of a climbed frame predicted, distance %0d", d));
    end
    set_lookahead(DIST_MAX);
  endtask

  // A restore of the return stack while the walker waits before a climb: a
  // climb point that is not older than the restored pointer is dropped, and
  // the correct path's call that takes its number again is never read.
  task automatic restore_case(input string what, input int offset, input bit reuse);
    wh_ras_frame_t point;
    path_keys = '{key_of(TREE_DRIVER), key_of(tree_site(0, 2))};
    set_path(1);
    point = path_frame(2, 1);
    set_lookahead(1);
    walk({what, ", walk"}, tree_site(3, 0), tree_entry(5), point);
    restore(int'(point.alloc) + offset);
    if (reuse) begin
      set_frame(point, key_of(tree_site(0, 0)), path_frame(1, 1));
    end
    if (offset <= 0) begin
      forbidden_frame = point;
      forbidden_valid = 1'b1;
    end
    predict(tree_site(3, 1), tree_entry(6));
    compare({what, ", head predicted"});
    forbidden_valid = 1'b0;
  endtask

  // The climb point read in the cycle of the restore: its answer is ignored.
  task automatic restore_on_read_case(input string what, input int offset);
    int limit = 0;
    wh_ras_frame_t point;
    path_keys = '{key_of(TREE_DRIVER), key_of(tree_site(0, 2))};
    set_path(1);
    point = path_frame(2, 1);
    set_lookahead(DIST_MAX);
    flush_all();
    cycles(2);
    seen.delete();
    watch_frame = point;
    watch_valid = 1'b1;
    watch_hit = 1'b0;
    restore_alloc = int'(point.alloc) + offset;
    restore_on_read = 1'b1;
    climb_hold = 1'b1;
    predict(tree_site(3, 0), tree_entry(5), point);
    while (!watch_hit && limit < 200) begin
      @(negedge clk);
      limit++;
    end
    checks++;
    if (!watch_hit) fail({what, ": the climb point was never read"});
    restore_on_read = 1'b0;
    if (offset <= 0) begin
      forbidden_frame = point;
      forbidden_valid = 1'b1;
    end
    climb_hold = 1'b0;
    walker_run();
    watch_valid = 1'b0;
    compare(what);
    forbidden_valid = 1'b0;
  endtask

  // The restore comes with the predicted call or a cycle after it, while the
  // start call is read: the new climb point is checked as well.
  task automatic restore_with_call_case(input string what, input int offset, input int delay);
    wh_ras_frame_t point;
    path_keys = '{key_of(TREE_DRIVER), key_of(tree_site(0, 2))};
    set_path(1);
    point = path_frame(2, 1);
    set_lookahead(1);
    flush_all();
    cycles(2);
    seen.delete();
    call_pred = '0;
    call_pred.ptr = wh_ftq_ptr_t'(next_ptr);
    call_pred.site = VA_W'(tree_site(3, 0));
    call_pred.callee = VA_W'(tree_entry(5));
    call_pred.ret_addr = VA_W'(key_of(tree_site(3, 0)));
    call_pred.caller = point;
    next_ptr = (next_ptr + 3) % (1 << $bits(wh_ftq_ptr_t));
    restore_alloc = int'(point.alloc) + offset;
    restore_countdown = delay;
    call_request = 1'b1;
    cycles(delay + 3);
    if (offset <= 0) begin
      set_frame(point, key_of(tree_site(0, 0)), path_frame(1, 1));
      forbidden_frame = point;
      forbidden_valid = 1'b1;
    end
    compare({what, ", walk"});
    predict(tree_site(3, 1), tree_entry(6));
    compare({what, ", head predicted"});
    forbidden_valid = 1'b0;
  endtask

  task automatic test_restore();
    tree_program();
    learn_tree();
    learn_tree();
    restore_case("restore to the climb point's number", 0, 1'b1);
    restore_case("restore behind the climb point", -3, 1'b1);
    restore_case("restore ahead of the climb point", 1, 1'b0);
    restore_case("restore half the numbers ahead", 1 << (ALLOC_W - 1), 1'b0);
    restore_on_read_case("restore in the cycle of the climb read", 0);
    restore_on_read_case("restore ahead, in the cycle of the climb read", 2);
    for (int delay = 0; delay <= 2; delay++) begin
      restore_with_call_case(
          $sformatf("restore %0d cycles after the call to the caller's number", delay), 0, delay);
      restore_with_call_case(
          $sformatf("restore %0d cycles after the call ahead of the caller", delay), 1, delay);
    end
    set_lookahead(DIST_MAX);
  endtask

  // main calls A, B and C, B calls X, and B's frame is dropped by learning
  // because B returns past its return line, so B is never in the table. The
  // walk from A leaves a placeholder for B and ends; the calls of B's subtree
  // and C must restart the walker.
  localparam longint unsigned MAIN_CODE = 64'h0004_0000;
  localparam longint unsigned FUNC_A = 64'h0064_0000;
  localparam longint unsigned FUNC_B = 64'h0064_4000;
  localparam longint unsigned FUNC_C = 64'h0064_8000;
  localparam longint unsigned FUNC_X = 64'h0064_c000;

  task automatic learn_main();
    add(MAIN_CODE, 16, END_CALL, 12, FUNC_A);
    add(FUNC_A, 16, END_RET, 12, MAIN_CODE + 16);
    add(MAIN_CODE + 16, 16, END_CALL, 12, FUNC_B);
    add(FUNC_B, 16, END_CALL, 12, FUNC_X);
    add(FUNC_X, 16, END_NONE, 0, 0);
    add(FUNC_X + 64, 16, END_RET, 12, FUNC_B + 16);
    add(FUNC_B + 16, 16, END_RET, 12, MAIN_CODE + 160);
    add(MAIN_CODE + 160, 16, END_CALL, 12, FUNC_C);
    add(FUNC_C, 16, END_RET, 12, MAIN_CODE + 176);
    add(MAIN_CODE + 176, 16, END_NONE, 0, 0);
    add(64'h0070_0000, 8, END_CALL, 4, 64'h0071_0000);
    add(64'h0071_0000, 8, END_RET, 4, 64'h0070_0008);
    play();
  endtask

  task automatic main_calls(input string what, input wh_ras_frame_t main_frame);
    wh_ras_frame_t b_frame = frame_of(OLDEST + 1, 2);
    set_frame(b_frame, MAIN_CODE + 32, main_frame);
    walk({what, ", A predicted"}, MAIN_CODE + 12, FUNC_A, main_frame);
    predict(MAIN_CODE + 28, FUNC_B, main_frame);
    compare({what, ", B predicted"});
    predict(FUNC_B + 12, FUNC_X, b_frame);
    compare({what, ", X predicted inside B"});
    predict(MAIN_CODE + 172, FUNC_C, main_frame);
    compare({what, ", C predicted"});
  endtask

  task automatic test_placeholder();
    int first_count = placeholders_removed;
    learn_main();
    learn_main();
    stack_frames.delete();
    checks++;
    if (way_of_link(link_of(MAIN_CODE + 32)) >= 0) fail("the model learned B's call site");
    for (int d = 1; d <= DIST_MAX; d++) begin
      set_lookahead(d);
      main_calls($sformatf("main with no frame above, distance %0d", d), '0);
      // A frame above main whose return address the table does not hold
      set_frame(frame_of(OLDEST, 1), 64'h0090_0204, '0);
      main_calls($sformatf("main with a frame above, distance %0d", d), frame_of(OLDEST, 1));
    end
    checks++;
    if (placeholders_removed == first_count) fail("no walk ended with a placeholder");
    set_lookahead(DIST_MAX);
  endtask

  // A loop calls A from site S, so S is its own sibling and the walker reads
  // S's set at every step while the BPU keeps predicting S. A
  // record that changes S's return-site footprint must show in the requests
  // within LEARN_BOUND cycles of its last block.
  localparam longint unsigned LOOP_DRIVER = 64'h0003_e000 + 12;
  localparam longint unsigned LOOP_BODY = 64'h0069_0000;
  localparam longint unsigned LOOP_SITE = LOOP_BODY + 64 + 12;
  localparam longint unsigned LOOP_LEAF = 64'h006a_0000;
  localparam longint unsigned LOOP_RETURN_LINE = LOOP_BODY + 64;  // line of S's return address

  longint unsigned wide_line;
  int wide_seen_at;  // cycle of the first request for the wide line
  int record_done_at;  // cycle after the block that completes S's record
  int cycle_count;
  bit loop_running;
  bit stray_line;

  // One pass of the loop body after the call's return, touching line 3 past
  // the return line when `wide` is set, then the call again
  task automatic loop_iteration(input bit wide, input bit packed_blocks);
    retire(LOOP_LEAF, 16, END_RET, 12, key_of(LOOP_SITE), 1'b0, packed_blocks);
    retire(key_of(LOOP_SITE), 16, END_NONE, 0, 0, 1'b0, packed_blocks);
    if (wide) retire((line(key_of(LOOP_SITE)) + 3) * 64, 16, END_NONE, 0, 0, 1'b0, packed_blocks);
    retire(LOOP_SITE - 12, 16, END_CALL, 12, LOOP_LEAF, 1'b0, 1'b1);
    record_done_at = cycle_count;
    if (!packed_blocks) cycles(4);
  endtask

  // The loop is left by a co-routine return, which drops S's last record, so
  // S keeps itself as its sibling.
  task automatic learn_loop(input bit wide, input bit packed_blocks, input bit burst = 1'b0);
    retire(LOOP_DRIVER - 12, 16, END_CALL, 12, LOOP_BODY, 1'b0, packed_blocks);
    retire(LOOP_BODY, 16, END_NONE, 0, 0, 1'b0, packed_blocks);
    if (burst) learn_burst();
    retire(LOOP_SITE - 12, 16, END_CALL, 12, LOOP_LEAF, 1'b0, packed_blocks);
    loop_iteration(wide, packed_blocks);
    retire(LOOP_LEAF, 16, END_CORET, 12, 64'h0072_0000, 1'b0, packed_blocks);
  endtask

  // Four nested calls unwound one return a cycle, ahead of the loop: their
  // records fill the learning queue, and the first call of the loop closes
  // the last of them.
  localparam longint unsigned BURST_CODE = 64'h006b_0000;

  task automatic learn_burst();
    retire(LOOP_BODY + 128, 16, END_CALL, 12, BURST_CODE, 1'b0, 1'b1);
    for (int k = 0; k < 3; k++) begin
      retire(BURST_CODE + 64'(k) * 64'h1000, 16, END_CALL, 12, BURST_CODE + 64'(k + 1) * 64'h1000,
             1'b0, 1'b1);
    end
    retire(BURST_CODE + 64'h3000, 16, END_RET, 12, BURST_CODE + 64'h2010, 1'b0, 1'b1);
    for (int k = 2; k > 0; k--) begin
      retire(BURST_CODE + 64'(k) * 64'h1000 + 16, 16, END_RET, 12,
             BURST_CODE + 64'(k - 1) * 64'h1000 + 16, 1'b0, 1'b1);
    end
    retire(BURST_CODE + 16, 16, END_RET, 12, LOOP_BODY + 144, 1'b0, 1'b1);
    retire(LOOP_BODY + 144, 16, END_NONE, 0, 0, 1'b0, 1'b1);
  endtask

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (loop_running && rst_n && cgp_valid && cgp_ready) begin
      if (64'(cgp_req.va) == wide_line << LINE_OFF_W) begin
        if (wide_seen_at < 0) wide_seen_at <= cycle_count;
      end else if (!(64'(cgp_req.va) inside {LOOP_LEAF, LOOP_RETURN_LINE})) begin
        stray_line <= 1'b1;
      end
    end
  end

  // The first call starts the walk, which fills the trail with S. The BPU
  // then predicts S every third cycle, a little slower than the walker can
  // step, so that each call retires the trail's head and the walker steps
  // again. Calls every other cycle would meet an empty trail after any lost
  // step and restart the walker at every call.
  task automatic loop_predictions(input int n);
    predict(LOOP_SITE, LOOP_LEAF);
    cycles(60);
    for (int i = 0; i < n; i++) begin
      predict(LOOP_SITE, LOOP_LEAF);
      cycles(2);
    end
  endtask

  task automatic contention_case(input string what, input bit packed_blocks,
                                 input bit burst = 1'b0);
    int learned_at;
    learn_loop(1'b0, 1'b0);
    cycles(20);
    set_lookahead(DIST_MAX);
    flush_all();
    cycles(2);
    wide_line = line(key_of(LOOP_SITE)) + 3;
    wide_seen_at = -1;
    stray_line = 1'b0;
    loop_running = 1'b1;
    fork
      loop_predictions(100);
      begin
        cycles(120);
        learn_loop(1'b1, packed_blocks, burst);
      end
    join_none
    wait fork;
    loop_running = 1'b0;
    learned_at   = record_done_at;
    checks++;
    if (wide_seen_at < 0) begin
      fail($sformatf("%s: the relearned footprint of S was never requested", what));
    end else if (wide_seen_at - learned_at > int'(LEARN_BOUND)) begin
      fail($sformatf(
           "%s: the relearned footprint of S was requested %0d cycles after its record",
           what,
           wide_seen_at - learned_at
           ));
    end
    checks++;
    if (stray_line) fail({what, ": a line that is not S's was requested"});
    flush_all();
    quiesce();
    seen.delete();
    want.delete();
    walk({what, ", S walked after learning"}, LOOP_SITE, LOOP_LEAF);
  endtask

  task automatic test_contention();
    contention_case("one record", 1'b0);
    contention_case("blocks back to back", 1'b1);
    contention_case("after four records back to back", 1'b0, 1'b1);
  endtask

  // Walk numbers: the older walk's read in flight and queued footprints are
  // dropped after a restart, a backend redirect, FENCE.I and a disable. The
  // I-cache takes nothing until the event, so only the line waiting in the
  // request register survives a restart.
  typedef enum int {
    NUM_RESTART,
    NUM_BACKEND,
    NUM_FENCE,
    NUM_DISABLE
  } number_event_e;

  task automatic number_case(input number_event_e kind, input int trigger);
    string what;
    int limit = 0;
    number_event_e k = kind;
    if (trigger < 0) what = $sformatf("%s with footprints queued", k.name());
    else what = $sformatf("%s %0d cycles after the climb read's answer", k.name(), trigger);
    set_path(4);
    flush_all();
    cycles(2);
    seen.delete();
    p_ready = 0;
    watch_frame = path_frame(CHAIN_LAST, 4);
    watch_valid = 1'b1;
    watch_hit = 1'b0;
    predict(chain_site(CHAIN_LAST - 1), chain_entry(CHAIN_LAST), watch_frame);
    if (trigger < 0) begin
      while (!cgp_valid && limit < 200) begin
        @(negedge clk);
        limit++;
      end
      cycles(4);
    end else begin
      while (!watch_hit && limit < 200) begin
        @(negedge clk);
        limit++;
      end
      checks++;
      if (!watch_hit) fail({what, ": the climb point was never read"});
      cycles(trigger);
    end
    watch_valid = 1'b0;
    case (kind)
      NUM_RESTART: predict(chain_site(0), chain_entry(1));
      NUM_BACKEND: flush_all();
      NUM_FENCE: begin
        fence_i = 1'b1;
        @(negedge clk);
        fence_i = 1'b0;
        walker_empty();
        want.delete();
      end
      default: begin
        enable = 1'b0;
        @(negedge clk);
        walker_empty();
        want.delete();
        cycles(4);
        enable = 1'b1;
      end
    endcase
    // The I-cache takes nothing for a few more cycles, so that the event has
    // taken effect before the waiting line leaves.
    cycles(4);
    p_ready = 100;
    compare(what);
  endtask

  task automatic test_numbers();
    learn_chain_path();
    set_lookahead(DIST_MAX);
    for (int kind = NUM_RESTART; kind <= NUM_DISABLE; kind++) begin
      for (int trigger = -1; trigger <= 2; trigger++) begin
        number_case(number_event_e'(kind), trigger);
      end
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
      used   = $urandom_range(99, 0) < pct_used;
      cgp_ev = '0;
      if ((i % gap) == 0) begin
        cgp_ev.used   = used;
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
    pf_cap_setting  = 5'd31;
    throttle_window = 0;
    throttle_phase("window of zero", 200, 30, 1);
    throttle_window = 16;
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  string test_name;

  task automatic run_test(input string name);
    case (name)
      "table": test_table();
      "relearn": test_relearn();
      "random": test_random();
      "drop": test_drop();
      "reset": test_reset();
      "throttle": test_throttle();
      "victim": test_victim();
      "useful": test_useful();
      "lookahead": test_lookahead();
      "frames": test_frames();
      "empty": test_empty();
      "graph": test_graph();
      "links": test_links();
      "overflow": test_overflow();
      "trail": test_trail();
      "recursion": test_recursion();
      "learn_first": test_learn_first();
      "stall": test_stall();
      "climb": test_climb();
      "climb_tree": test_climb_tree();
      "restore": test_restore();
      "placeholder": test_placeholder();
      "contention": test_contention();
      "numbers": test_numbers();
      default: fail({"unknown test ", name});
    endcase
  endtask

  // The emptying events go last, so that a simulator that stops at the
  // first failed assertion has run everything else.
  initial begin
    string all_tests[$] = '{
        "table",
        "relearn",
        "random",
        "reset",
        "victim",
        "lookahead",
        "frames",
        "empty",
        "graph",
        "links",
        "overflow",
        "trail",
        "recursion",
        "learn_first",
        "stall",
        "climb",
        "climb_tree",
        "restore",
        "placeholder",
        "contention",
        "throttle",
        "numbers",
        "drop"
    };
    enable = 1'b1;
    fence_i = 1'b0;
    flush = '0;
    lookahead = 4'd8;
    call_pred_valid = 1'b0;
    call_pred = '0;
    ras_restore_alloc = '0;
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
    if (test_name == "all") begin
      foreach (all_tests[i]) begin
        if (i > 0) do_reset();
        run_test(all_tests[i]);
      end
    end else begin
      run_test(test_name);
    end
    cycles(10);
    $display("model walker: %0d visits, %0d placeholders, %0d stack drops, %0d later matches",
             visits, placeholders, stack_drops, matches_behind_head);
    $display("model climbs: %0d frames climbed, %0d table misses, %0d at the limit, %0d reads",
             climbed, climb_misses, climb_limits, frame_reads);
    $display("model trail: %0d restarts, %0d placeholders removed, at most %0d calls absorbed",
             restarts, placeholders_removed, most_absorbed);
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #200ms;
    $display("TEST FAILED: time-out");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  cover property (@(posedge clk) disable iff (!rst_n) cgp_valid && !cgp_ready);
  cover property (@(posedge clk) disable iff (!rst_n) cgp_valid && fence_i);
  cover property (@(posedge clk) disable iff (!rst_n) cgp_valid && flush.valid && flush.all);
  cover property (@(posedge clk) disable iff (!rst_n) cgp_valid && flush.valid && !flush.all);
  // A disable withdraws the request in its own cycle, so the cover looks at
  // the cycle after an offered request.
  logic offered_q;
  always_ff @(posedge clk) offered_q <= rst_n && cgp_valid && !cgp_ready;
  cover property (@(posedge clk) disable iff (!rst_n) offered_q && !enable);
  cover property (@(posedge clk) disable iff (!rst_n) cgp_valid && call_pred_valid);

  // Climbing and walk numbers
  cover property (@(posedge clk) disable iff (!rst_n) ras_rsp_valid && ras_rsp.found);
  cover property (@(posedge clk) disable iff (!rst_n) ras_rsp_valid && !ras_rsp.found);
  cover property (@(posedge clk) disable iff (!rst_n) ras_rd_valid && ras_restore_valid);
  cover property (@(posedge clk) disable iff (!rst_n) ras_rsp_valid && call_pred_valid);
  cover property (@(posedge clk) disable iff (!rst_n) ras_rsp_valid && flush.valid && flush.all);
  cover property (@(posedge clk) disable iff (!rst_n) ras_rsp_valid && fence_i);
  cover property (@(posedge clk) disable iff (!rst_n) ras_rsp_valid && !enable);
  cover property (@(posedge clk) disable iff (!rst_n) train_valid && call_pred_valid && cgp_valid);

endmodule
