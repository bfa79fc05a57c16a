// Directed and random tests of the call-graph prefetcher against a transaction-level model of its function table, learning, walker and throttle.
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
  localparam int unsigned DIST_MAX = (CFG.cgp_entries >= 2048) ? 16 : 8;  // distance and trail
  localparam int unsigned STACK_MAX = (CFG.cgp_entries >= 2048) ? 8 : 4;  // lookahead stack
  localparam int unsigned FRAMES = 16;  // learning frames
  localparam int unsigned SLOTS = 3;  // calls in one part
  localparam int unsigned PARTS = 4;  // parts of one function
  localparam int unsigned OFF_LIMIT = 2048;  // return offsets in bytes
  localparam int unsigned ALLOC_W = $clog2(CFG.ras_entries) + 3;  // return-stack allocation numbers
  localparam int unsigned LEARN_BOUND = 40;  // cycles from a part's last block to its lines

  // Calls a placeholder at the head absorbs before the next one restarts
  // the walker. The value is the design's. Only the limit test depends on
  // it, and it accepts any restart up to PH_LIMIT + 1 calls.
  parameter int unsigned PH_LIMIT = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic enable;
  logic fence_i;
  wh_flush_t flush;
  logic [4:0] lookahead;
  logic call_pred_valid;
  wh_call_pred_t call_pred;
  wh_restart_t restart;
  logic ras_ckpt_valid;
  wh_ras_ckpt_t ras_ckpt;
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
  wh_line_pair_req_t cgp_req;
  wh_line_pair_req_t cgp_req_second;
  wh_cgp_req_t cgp_req_port;
  assign cgp_req = cgp_req_port.first;
  assign cgp_req_second = cgp_req_port.second;
  wh_cgp_events_t cgp_ev;
  logic [15:0] throttle_window;
  logic [15:0] throttle_hi;
  logic [15:0] throttle_lo;
  logic [4:0] pf_cap_setting;
  logic [4:0] pf_cap;

  wh_cgp #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .fence_i(fence_i),
      .flush(flush),
      .lookahead(lookahead),
      .call_pred_valid(call_pred_valid),
      .call_pred(call_pred),
      .restart(restart),
      .ras_ckpt_valid(ras_ckpt_valid),
      .ras_ckpt(ras_ckpt),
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
      .cgp_req(cgp_req_port),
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
  // A request is kept as its pair number shifted left by two, with the
  // pair's line mask in the low bits.
  typedef struct {
    longint unsigned req;
    bit optional;  // may be sent or not, in its place
  } want_t;

  int errors = 0;
  int errors_shown = 20;  // +errors_shown=N shows more
  int checks = 0;
  int p_ready = 100;
  int idle_cycles = 0;  // cycles since the last request was offered
  longint unsigned seen[$];  // requests the I-cache took
  want_t want[$];  // the model's request stream since the last compare

  task automatic fail(input string what);
    errors++;
    if (errors <= errors_shown) begin
      $display("ERROR: time %0t: %s", $time, what);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && cgp_valid && cgp_ready) begin
      seen.push_back({22'd0, cgp_req.pair, cgp_req.lines});
      if (cgp_req.lines == 2'b00) begin
        fail("call-graph request with no line");
      end
      if (cgp_req_second.lines != 2'b00) begin
        seen.push_back({22'd0, cgp_req_second.pair, cgp_req_second.lines});
        if (cgp_req_second.pair != cgp_req.pair + 1'b1
            || cgp_req_second.pair[VA_W-1:PAGE_OFF_W] != cgp_req.pair[VA_W-1:PAGE_OFF_W]) begin
          fail("second pair of a request is not the next pair of the page");
        end
      end
    end
    idle_cycles <= (rst_n && cgp_valid) ? 0 : idle_cycles + 1;
  end

  always @(negedge clk) begin
    cgp_ready <= $urandom_range(99, 0) < p_ready;
  end

  function automatic longint unsigned line(input longint unsigned va);
    return va >> LINE_OFF_W;
  endfunction

  // A footprint of base line `base` goes out as one request for each aligned
  // pair of lines it touches, lowest first.
  function automatic void queue_lines(input longint unsigned base, input bit [7:0] fp,
                                      input bit optional = 1'b0);
    want_t w;
    longint unsigned pair;
    longint unsigned l;
    bit [1:0] lines;
    int i = 0;
    while (i < 8) begin
      if (!fp[i]) begin
        i++;
        continue;
      end
      pair  = (base + longint'(i)) >> 1;
      lines = '0;
      for (int b = 0; b < 2; b++) begin
        l = pair * 2 + longint'(b);
        if (l >= base && l - base < 8 && fp[l-base]) lines[b] = 1'b1;
      end
      w.req = (pair << 2) | longint'(lines);
      w.optional = optional;
      want.push_back(w);
      i = int'(pair * 2 + 2 - base);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL: TABLE
  // ---------------------------------------------------------------------------
  typedef struct {
    bit valid;
    int ret_off;  // in parcels
    longint unsigned callee;  // as learned; a walk rebuilds it from its own entry
    int code;  // callee's 2 MB region less the function's (0, 1 or -1)
    bit [7:0] callee_fp;
    bit [7:0] ret_fp;
    bit calls;
  } slot_t;

  typedef struct {
    bit valid;
    bit useful;
    bit useful_unknown;  // an aging step may have cleared it
    bit [10:0] tag;
    bit cont;
    slot_t slot[SLOTS];
    longint unsigned entry;  // function and part, for the bench only
    int part;
  } entry_t;

  entry_t model_table[SETS][WAYS];

  // A set whose contents depend on the LFSR holds one of its candidates in
  // each way, which the bench finds out by probes (resolve_set).
  bit uncertain[SETS];
  entry_t candidates[SETS][$];
  int uncertain_reads;
  bit debug;

  // Set and tag of part p of the function entered at va
  function automatic int set_of(input longint unsigned va, input int p);
    longint unsigned e = va >> 1;
    longint unsigned s = (e ^ (e >> SET_W)) ^ (longint'(p) << (SET_W - 2));
    return int'(s & longint'(SETS - 1));
  endfunction

  function automatic bit [10:0] tag_of(input longint unsigned va, input int p);
    longint unsigned e = va >> 1;
    return 11'((e >> SET_W) ^ (e >> 36) ^ (longint'(p) << 9));
  endfunction

  function automatic int way_of(input longint unsigned va, input int p);
    int set = set_of(va, p);
    for (int w = 0; w < WAYS; w++) begin
      if (model_table[set][w].valid && model_table[set][w].tag == tag_of(va, p)) return w;
    end
    return -1;
  endfunction

  function automatic bit read_part(input longint unsigned va, input int p, output entry_t e);
    int set = set_of(va, p);
    int way;
    e = '{default: '0};
    if (uncertain[set]) uncertain_reads++;
    way = way_of(va, p);
    if (way < 0) return 1'b0;
    e = model_table[set][way];
    return 1'b1;
  endfunction

  function automatic void add_candidate(input entry_t e);
    int set = set_of(e.entry, e.part);
    for (int i = 0; i < candidates[set].size(); i++) begin
      if (candidates[set][i].tag == e.tag) begin
        candidates[set][i] = e;
        return;
      end
    end
    candidates[set].push_back(e);
  endfunction

  // One learning write. A hit overwrites its way, and a miss takes the
  // lowest invalid way, else the lowest way whose useful bit is clear, else
  // nothing, after which an aging step may clear one useful bit.
  int writes;
  int writes_refused;

  function automatic void model_write(input entry_t e);
    int set = set_of(e.entry, e.part);
    int way = way_of(e.entry, e.part);
    writes++;
    e.valid = 1'b1;
    e.useful = 1'b1;
    e.useful_unknown = 1'b0;
    e.tag = tag_of(e.entry, e.part);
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
      if (model_table[set][w].useful_unknown) begin
        if (debug) $display("set %0d uncertain at a write of %h part %0d", set, e.entry, e.part);
        uncertain[set] = 1'b1;
        for (int v = 0; v < WAYS; v++) add_candidate(model_table[set][v]);
        add_candidate(e);
        return;
      end
      if (!model_table[set][w].useful) begin
        model_table[set][w] = e;
        return;
      end
    end
    writes_refused++;
    for (int w = 0; w < WAYS; w++) model_table[set][w].useful_unknown = 1'b1;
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
    longint unsigned entry;
    longint unsigned ret_addr;
    bit [7:0] own_fp;
    bit made_calls;
    int part;
    slot_t slots[SLOTS];
    int used;  // slots of the part taken
    bit newest_slot;  // the latest call took a slot
    bit ret_open;  // the newest slot gathers its return-site footprint
    longint unsigned ret_base;
    bit closed;  // twelve calls learned, later ones are not
  } lframe_t;

  lframe_t lframes[$];  // front is the top
  int parts_queued;

  function automatic bit [7:0] lines_in(input longint unsigned base, input longint unsigned start,
                                        input int len);
    bit [7:0] fp = '0;
    longint unsigned first = line(start);
    longint unsigned last = line(start + longint'(len) - 1);
    if (len == 0) return fp;
    if (first >= base && first - base < 8) fp[first-base] = 1'b1;
    if (last >= base && last - base < 8) fp[last-base] = 1'b1;
    return fp;
  endfunction

  // The callee of a slot read at function `func`, whose entry may differ
  // from the learned one's where partial tags alias
  function automatic longint unsigned callee_of(input longint unsigned func, input slot_t s);
    longint unsigned up = (func >> 21) + longint'(s.code);
    return (up << 21) | (s.callee & 64'h1f_fffe);
  endfunction

  // Callee VA[47:21] equal to the function's, one above or one below
  function automatic bit reachable(input longint unsigned entry, input longint unsigned callee);
    longint unsigned up_e = entry >> 21;
    longint unsigned up_c = callee >> 21;
    return up_c == up_e || up_c == up_e + 1 || up_c + 1 == up_e;
  endfunction

  function automatic slot_t empty_slot();
    slot_t s;
    s.valid = 1'b0;
    s.ret_off = 0;
    s.callee = 0;
    s.code = 0;
    s.callee_fp = '0;
    s.ret_fp = '0;
    s.calls = 1'b0;
    return s;
  endfunction

  function automatic lframe_t new_lframe(input longint unsigned entry,
                                         input longint unsigned ret_addr);
    lframe_t f;
    f.entry = entry;
    f.ret_addr = ret_addr;
    f.own_fp = '0;
    f.made_calls = 1'b0;
    f.part = 0;
    foreach (f.slots[i]) f.slots[i] = empty_slot();
    f.used = 0;
    f.newest_slot = 1'b0;
    f.ret_open = 1'b0;
    f.ret_base = 0;
    f.closed = 1'b0;
    return f;
  endfunction

  function automatic void queue_part(input lframe_t f, input bit cont);
    entry_t e = '{default: '0};
    e.entry = f.entry;
    e.part  = f.part;
    e.cont  = cont;
    for (int i = 0; i < f.used; i++) e.slot[i] = f.slots[i];
    parts_queued++;
    model_write(e);
  endfunction

  function automatic void learn_block(input longint unsigned start, input int len,
                                      input block_end_e kind, input longint unsigned target);
    longint unsigned ret_addr = start + longint'(len);
    lframe_t f;
    lframe_t g;
    bit learnable;
    if (lframes.size() > 0) begin
      f = lframes[0];
      f.own_fp |= lines_in(line(f.entry), start, len);
      if (f.ret_open) f.slots[f.used-1].ret_fp |= lines_in(f.ret_base, start, len);
      lframes[0] = f;
    end
    case (kind)
      END_CALL: begin
        if (lframes.size() > 0) begin
          f = lframes[0];
          f.ret_open = 1'b0;
          if (!f.closed && f.used == SLOTS) begin
            if (f.part == PARTS - 1) begin
              f.closed = 1'b1;
            end else begin
              queue_part(f, 1'b1);
              f.part++;
              foreach (f.slots[i]) f.slots[i] = empty_slot();
              f.used = 0;
            end
          end
          learnable = !f.closed && ret_addr >= f.entry && ret_addr - f.entry < OFF_LIMIT
              && reachable(f.entry, target);
          f.newest_slot = learnable;
          if (learnable) begin
            f.slots[f.used].valid   = 1'b1;
            f.slots[f.used].ret_off = int'((ret_addr - f.entry) / 2);
            f.slots[f.used].callee  = target;
            f.slots[f.used].code    = int'(longint'(target >> 21) - longint'(f.entry >> 21));
            f.used++;
          end
          f.made_calls = 1'b1;
          lframes[0]   = f;
        end
        lframes.push_front(new_lframe(target, ret_addr));
        if (lframes.size() > FRAMES) void'(lframes.pop_back());
      end
      END_RET: begin
        if (lframes.size() > 0) begin
          g = lframes.pop_front();
          if (g.ret_addr != target) begin
            lframes.delete();
          end else begin
            if (g.made_calls) queue_part(g, 1'b0);
            if (lframes.size() > 0 && lframes[0].newest_slot) begin
              f = lframes[0];
              f.slots[f.used-1].callee_fp = g.own_fp;
              f.slots[f.used-1].calls = g.made_calls;
              f.ret_open = 1'b1;
              f.ret_base = line(target);
              lframes[0] = f;
            end
          end
        end
      end
      END_CORET: lframes.delete();
      default:   ;
    endcase
  endfunction

  // The model takes the blocks from the training port, except during the
  // sweep after reset, when the unit learns nothing.
  bit sweeping;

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
    learn_block(64'(t.start), int'(t.len), kind, target);
  endfunction

  always @(posedge clk) begin
    if (rst_n && train_valid && train_ready && !sweeping) begin
      observe(train);
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL: RETURN STACK
  // ---------------------------------------------------------------------------
  // The bench plays the return stack's walker read port. Frames are named by
  // allocation number and depth, as the return stack names them, and the
  // tests set up each path. Committed frames answer none while the stack is
  // unsynchronized, and a frame whose target is not held answers none.
  typedef struct {
    longint unsigned ret_addr;
    longint unsigned target;
    bit has_target;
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
                                    input longint unsigned target, input wh_ras_frame_t below,
                                    input bit committed = 1'b0, input bit has_target = 1'b1);
    stack_frame_t s;
    s.ret_addr = ret_addr;
    s.target = target;
    s.has_target = has_target;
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
    if ((s.committed && unsynchronized) || !s.has_target) begin
      return r;
    end
    r.found = 1'b1;
    r.ret_addr = VA_W'(s.ret_addr);
    r.target = VA_W'(s.target);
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
  wh_call_pred_t call_requested;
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
      call_pred       = call_requested;
      call_request    = 1'b0;
      call_presented  = 1'b1;
      model_predict(call_requested);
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
    W_SLOT,  // step to the current slot
    W_NEXT,  // move past the current slot
    W_READ,  // read a part
    W_DONE,  // the current function's calls are done
    W_CLIMB
  } walk_e;

  typedef enum int {
    READ_CALLEE,       // a calling callee, or a continuation part
    READ_RESTART_MISS  // the callee of a restart whose function is missing
  } read_e;

  typedef struct {
    bit placeholder;
    longint unsigned ret_addr;
    int depth;
  } trail_t;

  // A place in a function's call list, with the depth of its calls
  typedef struct {
    longint unsigned func;
    int part;
    entry_t e;
    int slot;
    int depth;
  } place_t;

  typedef struct {
    longint unsigned ret_line;
    bit [7:0] ret_fp;
    bit ret_optional;
    place_t place;
  } stack_t;

  typedef struct {
    bit valid;
    wh_ras_frame_t frame;
    longint unsigned ret_addr;
    wh_ras_frame_t below;
  } climb_t;

  trail_t trail[$];
  stack_t walk_stack[$];  // front is the top
  walk_e walk_state;
  place_t cur;
  longint unsigned read_func;
  int read_part_no;
  int read_depth;  // depth of the calls of the function read
  read_e read_kind;
  bit pending_ph;  // placeholder to put before the climb of a missing restart
  int pending_ph_depth;
  climb_t climb_point;
  int climbs;
  bit climb_hold;  // a test releases the first climb itself
  int absorbed;
  bit model_enable = 1'b1;
  int ph_limit = PH_LIMIT;

  // Counts for cover checks
  int visits;
  int placeholders;
  int placeholders_removed;
  int stack_drops;
  int matches_behind_head;
  int climbed;
  int climb_misses;
  int climb_limits;
  int most_absorbed;
  int restarts;
  int absorbed_total;
  int indirect_restarts;
  int missing_restarts;
  int parts_read;

  function automatic int distance();
    return (int'(lookahead) < int'(DIST_MAX)) ? int'(lookahead) : int'(DIST_MAX);
  endfunction

  function automatic void walker_empty();
    trail.delete();
    walk_stack.delete();
    walk_state  = W_IDLE;
    climb_point = '{default: '0};
    climbs      = 0;
    absorbed    = 0;
    pending_ph  = 1'b0;
  endfunction

  // A restart advances the walk number. The requests of the older walk that
  // were taken stay, and up to two more may still leave (the one offered
  // and the one the request register loads as the call arrives). The rest
  // of its footprints are dropped.
  function automatic void drop_older_walk();
    int kept = seen.size();
    while (want.size() > kept + 2) void'(want.pop_back());
    for (int i = kept; i < want.size(); i++) want[i].optional = 1'b1;
  endfunction

  // A walk that ends with a placeholder as its last trail entry removes it.
  function automatic void walk_end();
    walk_state = W_IDLE;
    while (trail.size() > 0 && trail[$].placeholder) begin
      void'(trail.pop_back());
      placeholders_removed++;
    end
  endfunction

  function automatic void add_placeholder(input int depth);
    trail_t t;
    t.placeholder = 1'b1;
    t.ret_addr = 0;
    t.depth = depth;
    trail.push_back(t);
    placeholders++;
  endfunction

  function automatic int first_slot(input entry_t e, input int after);
    for (int s = after + 1; s < SLOTS; s++) begin
      if (e.slot[s].valid) return s;
    end
    return -1;
  endfunction

  // Parts of a function read in order until one holds the slot at `off`
  function automatic bit find_slot(input longint unsigned func, input longint unsigned ret_addr,
                                   output place_t p);
    entry_t e;
    longint unsigned off;
    p = '{default: '0};
    if (ret_addr < func || ret_addr - func >= OFF_LIMIT) return 1'b0;
    off = (ret_addr - func) / 2;
    for (int k = 0; k < PARTS; k++) begin
      parts_read++;
      if (!read_part(func, k, e)) return 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (e.slot[s].valid && longint'(e.slot[s].ret_off) == off) begin
          p.func = func;
          p.part = k;
          p.e = e;
          p.slot = s;
          return 1'b1;
        end
      end
      if (!e.cont) return 1'b0;
    end
    return 1'b0;
  endfunction

  // A call missing from its caller's parts resumes the caller at its first
  // slot past the call's return offset. The search stops at a missing part,
  // and at the first part holding a later slot. Without a later slot the
  // caller resumes after its last part's last slot.
  function automatic bit find_resume(input longint unsigned func, input longint unsigned ret_addr,
                                     output place_t p);
    entry_t e;
    longint unsigned off;
    p = '{default: '0};
    if (ret_addr < func || ret_addr - func >= OFF_LIMIT) return 1'b0;
    off = (ret_addr - func) / 2;
    for (int k = 0; k < PARTS; k++) begin
      if (!read_part(func, k, e)) return 1'b0;
      p.func = func;
      p.part = k;
      p.e = e;
      for (int s = 0; s < SLOTS; s++) begin
        if (e.slot[s].valid && longint'(e.slot[s].ret_off) > off) begin
          p.slot = s - 1;
          return 1'b1;
        end
      end
      if (!e.cont || k == PARTS - 1) begin
        p.slot = SLOTS - 1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void push_stack(input longint unsigned ret_addr, input bit [7:0] ret_fp,
                                     input bit optional, input place_t p);
    stack_t s;
    s.ret_line = line(ret_addr);
    s.ret_fp = ret_fp;
    s.ret_optional = optional;
    s.place = p;
    walk_stack.push_front(s);
    if (walk_stack.size() > STACK_MAX) begin
      void'(walk_stack.pop_back());
      stack_drops++;
    end
  endfunction

  function automatic void start_read(input longint unsigned func, input int part, input int depth,
                                     input read_e kind);
    read_func = func;
    read_part_no = part;
    read_depth = depth;
    read_kind = kind;
    walk_state = W_READ;
  endfunction

  // One climb. The frame under the climb point names Q, and the climb
  // point's return address names Q's slot.
  function automatic void climb();
    wh_ras_frame_rsp_t r;
    place_t p;
    longint unsigned ret_addr = climb_point.ret_addr;
    int depth = int'(climb_point.frame.depth);
    climbs++;
    r = frame_answer(climb_point.below);
    if (!r.found) begin
      walk_end();
      return;
    end
    climbed++;
    climb_point.frame = climb_point.below;
    climb_point.ret_addr = 64'(r.ret_addr);
    climb_point.below = r.below;
    if (debug) begin
      $display("climb %0d: frame depth %0d, function %h, return %h", climbs,
               climb_point.frame.depth, r.target, ret_addr);
    end
    if (!find_slot(64'(r.target), ret_addr, p)) begin
      climb_misses++;
      return;
    end
    queue_lines(line(ret_addr), p.e.slot[p.slot].ret_fp);
    p.depth = depth;
    cur = p;
    walk_state = W_NEXT;
  endfunction

  // Runs the walker until it ends or waits for the BPU.
  function automatic void walker_run();
    slot_t s;
    stack_t st;
    entry_t e;
    trail_t t;
    longint unsigned ret_addr;
    int n;
    forever begin
      case (walk_state)
        W_SLOT: begin
          if (trail.size() >= distance()) return;
          s = cur.e.slot[cur.slot];
          s.callee = callee_of(cur.func, s);
          ret_addr = cur.func + 2 * longint'(s.ret_off);
          visits++;
          queue_lines(line(s.callee), s.callee_fp);
          t.placeholder = 1'b0;
          t.ret_addr = ret_addr;
          t.depth = cur.depth;
          trail.push_back(t);
          if (s.calls) begin
            push_stack(ret_addr, s.ret_fp, 1'b0, cur);
            start_read(s.callee, 0, cur.depth + 1, READ_CALLEE);
          end else begin
            queue_lines(line(ret_addr), s.ret_fp);
            walk_state = W_NEXT;
          end
        end
        W_NEXT: begin
          n = first_slot(cur.e, cur.slot);
          if (n >= 0) begin
            cur.slot   = n;
            walk_state = W_SLOT;
          end else if (cur.e.cont && cur.part < PARTS - 1) begin
            start_read(cur.func, cur.part + 1, cur.depth, READ_CALLEE);
          end else begin
            walk_state = W_DONE;
          end
        end
        W_READ: begin
          parts_read++;
          if (read_part(read_func, read_part_no, e)) begin
            cur.func = read_func;
            cur.part = read_part_no;
            cur.e = e;
            cur.depth = read_depth;
            cur.slot = first_slot(e, -1);
            walk_state = (cur.slot >= 0) ? W_SLOT : W_DONE;
          end else if (read_kind == READ_CALLEE) begin
            // The placeholder waits for room on the trail like a slot.
            if (trail.size() >= distance()) return;
            add_placeholder(read_depth - 1);
            walk_state = W_DONE;
          end else begin
            walk_state = W_DONE;
          end
        end
        W_DONE: begin
          if (walk_stack.size() > 0) begin
            st = walk_stack.pop_front();
            queue_lines(st.ret_line, st.ret_fp, st.ret_optional);
            cur = st.place;
            walk_state = W_NEXT;
          end else begin
            if (pending_ph) begin
              if (trail.size() >= distance()) return;
              add_placeholder(pending_ph_depth);
            end
            pending_ph = 1'b0;
            walk_state = W_CLIMB;
          end
        end
        W_CLIMB: begin
          if (!climb_point.valid || !climb_point.below.valid) begin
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

  // A restart at predicted call C, made by function P (the caller frame's
  // target), at depth d
  function automatic void walker_restart(input wh_call_pred_t c);
    place_t p;
    slot_t s;
    longint unsigned ret_addr = 64'(c.ret_addr);
    longint unsigned callee = 64'(c.callee);
    int d = c.caller.valid ? int'(c.caller.depth) + 1 : 1;
    bit found;
    restarts++;
    drop_older_walk();
    walker_empty();
    climb_point.valid = c.caller.valid && c.caller_found;
    climb_point.frame = c.caller;
    climb_point.ret_addr = 64'(c.caller_ret);
    climb_point.below = c.caller_below;
    found = c.caller_found && find_slot(64'(c.caller_target), ret_addr, p);
    if (!found) begin
      // Unknown callee footprint, so its entry line and the next
      missing_restarts++;
      queue_lines(line(callee), 8'h03);
      if (c.caller_found && find_resume(64'(c.caller_target), ret_addr, p)) begin
        p.depth = d;
        push_stack(ret_addr, 8'h00, 1'b0, p);
      end else begin
        pending_ph = 1'b1;
        pending_ph_depth = d - 1;
      end
      start_read(callee, 0, d + 1, READ_RESTART_MISS);
    end else begin
      p.depth = d;
      s = p.e.slot[p.slot];
      s.callee = callee_of(p.func, s);
      if (s.callee != callee) begin
        // The slot's return-site footprint may go out after the predicted
        // callee's calls or not at all, which the specification leaves open.
        indirect_restarts++;
        queue_lines(line(callee), 8'h03);
        push_stack(ret_addr, s.ret_fp, 1'b1, p);
        start_read(callee, 0, d + 1, READ_CALLEE);
      end else begin
        queue_lines(line(callee), s.callee_fp);
        if (s.calls) begin
          push_stack(ret_addr, s.ret_fp, 1'b0, p);
          start_read(callee, 0, d + 1, READ_CALLEE);
        end else begin
          queue_lines(line(ret_addr), s.ret_fp);
          cur = p;
          walk_state = W_NEXT;
        end
      end
    end
  endfunction

  // A backend redirect to `pc`, not a call, with frame f on top of the
  // restored stack: the walk resumes at the first slot of f's function past
  // the target, or leaves a placeholder of f's depth when that function is
  // missing.
  function automatic void walker_redirect(input longint unsigned pc, input wh_ras_frame_t f);
    wh_ras_frame_rsp_t r = frame_answer(f);
    place_t p;
    int d = int'(f.depth) + 1;
    restarts++;
    drop_older_walk();
    walker_empty();
    if (!r.found) return;
    climb_point.valid = 1'b1;
    climb_point.frame = f;
    climb_point.ret_addr = 64'(r.ret_addr);
    climb_point.below = r.below;
    if (find_resume(64'(r.target), pc, p)) begin
      p.depth = d;
      cur = p;
      walk_state = W_NEXT;
    end else begin
      pending_ph = 1'b1;
      pending_ph_depth = d - 1;
      walk_state = W_DONE;
    end
    walker_run();
  endfunction

  // A call predicted at P3, compared with the trail. The oldest matching
  // slot retires itself and everything ahead of it, and a placeholder at
  // the head absorbs a deeper call and retires for one no deeper.
  function automatic void model_predict(input wh_call_pred_t c);
    longint unsigned ret_addr = 64'(c.ret_addr);
    int d = c.caller.valid ? int'(c.caller.depth) + 1 : 1;
    int match;
    if (!model_enable) return;
    forever begin
      match = -1;
      foreach (trail[i]) begin
        if (match < 0 && !trail[i].placeholder && trail[i].ret_addr == ret_addr
            && trail[i].depth == d) begin
          match = i;
        end
      end
      if (match >= 0) begin
        repeat (match + 1) void'(trail.pop_front());
        matches_behind_head += int'(match > 0);
        absorbed = 0;
        break;
      end
      if (trail.size() > 0 && trail[0].placeholder) begin
        if (d > trail[0].depth) begin
          if (walk_state == W_IDLE || absorbed >= ph_limit) begin
            walker_restart(c);
          end else begin
            absorbed++;
            absorbed_total++;
            if (absorbed > most_absorbed) most_absorbed = absorbed;
          end
          break;
        end
        void'(trail.pop_front());
        absorbed = 0;
        continue;
      end
      walker_restart(c);
      break;
    end
    walker_run();
  endfunction

  // A return-stack restore drops a climb point that is not older than the
  // restored allocation pointer.
  function automatic void model_restore(input int alloc);
    bit [ALLOC_W-1:0] age = ALLOC_W'(int'(climb_point.frame.alloc) - alloc);
    if (climb_point.valid && !age[ALLOC_W-1]) begin
      climb_point = '{default: '0};
    end
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        model_table[s][w] = '{default: '0};
      end
      uncertain[s] = 1'b0;
      candidates[s].delete();
    end
    lframes.delete();
    walker_empty();
    stack_frames.delete();
    unsynchronized = 1'b0;
    watch_valid = 1'b0;
    forbidden_valid = 1'b0;
    restore_on_read = 1'b0;
    climb_hold = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  int next_ptr = 64;  // FTQ pointer of the next predicted call

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // One retired block. A mispredicted block carries its final transfer in
  // the redirect fields and was predicted to fall through. Events leave the
  // learning port a few cycles unless the test packs the blocks.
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

  // A co-routine return with no frame open empties the learning stack.
  task automatic clear_learning();
    retire(64'h0070_0000, 8, END_CORET, 4, 64'h0070_0100);
  endtask

  // The call report as the BPU gives it, with the caller frame's fields
  // taken from the return stack's frames
  function automatic wh_call_pred_t call_of(
      input longint unsigned ret_addr, input longint unsigned callee, input wh_ras_frame_t caller);
    wh_call_pred_t c = '0;
    stack_frame_t  s;
    c.ptr = wh_ftq_ptr_t'(next_ptr);
    c.site = VA_W'(ret_addr - 4);
    c.callee = VA_W'(callee);
    c.ret_addr = VA_W'(ret_addr);
    c.caller = caller;
    if (caller.valid && stack_frames.exists({caller.alloc, caller.depth})) begin
      s = stack_frames[{caller.alloc, caller.depth}];
      c.caller_found = s.has_target;
      c.caller_ret = VA_W'(s.ret_addr);
      c.caller_target = VA_W'(s.target);
      c.caller_below = s.below;
    end
    return c;
  endfunction

  task automatic predict_call(input wh_call_pred_t c);
    c.ptr = wh_ftq_ptr_t'(next_ptr);
    next_ptr = (next_ptr + 3) % (1 << $bits(wh_ftq_ptr_t));
    call_pred_valid = 1'b1;
    call_pred = c;
    model_predict(c);
    @(negedge clk);
    call_pred_valid = 1'b0;
  endtask

  task automatic predict(input longint unsigned ret_addr, input longint unsigned callee,
                         input wh_ras_frame_t caller = '0);
    predict_call(call_of(ret_addr, callee, caller));
  endtask

  task automatic predict_disabled(input longint unsigned ret_addr, input longint unsigned callee);
    model_enable = 1'b0;
    predict(ret_addr, callee);
    model_enable = 1'b1;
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

  // A backend redirect with its restart, and a cycle later the restored
  // checkpoint with frame f on top. A call redirect ends at `ret_addr`.
  task automatic redirect_to(input bit call, input longint unsigned pc,
                             input longint unsigned ret_addr, input wh_ras_frame_t f);
    int unsigned alloc_w = $clog2(CFG.ras_entries) + 3;
    int unsigned depth_w = $clog2(CFG.shadow_entries) + 2;
    flush = '0;
    flush.valid = 1'b1;
    flush.all = 1'b1;
    flush.src = FL_BACKEND;
    restart = '0;
    restart.valid = 1'b1;
    restart.src = FL_BACKEND;
    restart.pc = VA_W'(pc);
    restart.taken = 1'b1;
    restart.cfi = call ? CFI_CALL : CFI_JUMP;
    restart.len = 4'd4;
    @(negedge clk);
    flush = '0;
    restart = '0;
    ras_ckpt = '0;
    ras_ckpt_valid = 1'b1;
    ras_ckpt.start = VA_W'(ret_addr - 4);
    for (int i = 0; i < int'(depth_w); i++) ras_ckpt.state[alloc_w+i] = f.depth[i];
    for (int i = 0; i < int'(alloc_w); i++) ras_ckpt.state[alloc_w+depth_w+i] = f.alloc[i];
    @(negedge clk);
    ras_ckpt_valid = 1'b0;
    // The BPU predicts its first call no sooner than the frame's answer.
    cycles(3);
    want.delete();
    if (call) begin
      walker_restart(call_of(ret_addr, pc, f));
      walker_run();
    end else begin
      walker_redirect(pc, f);
    end
  endtask

  task automatic set_lookahead(input int value);
    lookahead = 5'(value);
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

  function automatic string req_text(input longint unsigned r);
    return $sformatf("%h:%b", r >> 2, r[1:0]);
  endfunction

  function automatic string seen_text();
    string text = "";
    foreach (seen[i]) begin
      if (i == 24) return {text, $sformatf(" ... (%0d)", seen.size())};
      text = {text, " ", req_text(seen[i])};
    end
    return (seen.size() == 0) ? " none" : text;
  endfunction

  function automatic string want_text();
    string text = "";
    foreach (want[i]) begin
      if (i == 24) return {text, $sformatf(" ... (%0d)", want.size())};
      text = {text, " ", req_text(want[i].req), want[i].optional ? "?" : ""};
    end
    return (want.size() == 0) ? " none" : text;
  endfunction

  // The requests seen since the last compare against the model's stream.
  // An optional request may be missing in its place.
  task automatic compare(input string what);
    int j = 0;
    bit ok = 1'b1;
    quiesce();
    checks++;
    foreach (seen[i]) begin
      while (j < want.size() && want[j].optional && want[j].req != seen[i]) j++;
      if (j >= want.size() || want[j].req != seen[i]) begin
        ok = 1'b0;
        break;
      end
      j++;
    end
    while (ok && j < want.size()) begin
      if (!want[j].optional) ok = 1'b0;
      j++;
    end
    if (!ok) begin
      fail($sformatf(
           "%s: requested%s, expected%s (pair:lines, ? optional)", what, seen_text(), want_text()));
    end
    if (uncertain_reads > 0) begin
      fail($sformatf("%s: the model walker read %0d parts of uncertain sets", what, uncertain_reads
           ));
      uncertain_reads = 0;
    end
    seen.delete();
    want.delete();
  endtask

  // A walk from a predicted call with an empty trail
  task automatic walk(input string what, input longint unsigned ret_addr,
                      input longint unsigned callee, input wh_ras_frame_t caller = '0);
    flush_all();
    cycles(2);
    seen.delete();
    predict(ret_addr, callee, caller);
    compare($sformatf("%s, walk from %h to %h", what, ret_addr, callee));
  endtask

  // ---------------------------------------------------------------------------
  // PROGRAMS
  // ---------------------------------------------------------------------------
  // Function f has its entry block, a few blocks on lines 2 to 7 of its
  // code, then its calls, call j in the line j + 1 past the entry with its
  // return address 48 bytes into that line, and a return in the line after
  // the last call. A function that calls itself does so up to fn_rec[f]
  // levels deep.
  localparam longint unsigned FN_BASE = 64'h0040_0000;
  localparam longint unsigned FN_STRIDE = 64'h2c40;  // spreads the parts of 48 functions over the sets
  localparam longint unsigned DRIVER = 64'h0003_0000;
  localparam int unsigned NFN = 48;

  longint unsigned fn_entry[NFN];
  int fn_calls[NFN][$];
  bit [7:0] fn_extra[NFN];
  int fn_rec[NFN];

  function automatic void clear_program();
    for (int f = 0; f < NFN; f++) begin
      fn_entry[f] = FN_BASE + 64'(f) * FN_STRIDE;
      fn_calls[f].delete();
      fn_extra[f] = 8'($urandom_range(255, 0)) & 8'hfc;
      fn_rec[f]   = 0;
    end
  endfunction

  function automatic longint unsigned call_block(input int f, input int j);
    return fn_entry[f] + 64'(j + 1) * 64 + 32;
  endfunction

  function automatic longint unsigned ret_of(input int f, input int j);
    return call_block(f, j) + 16;
  endfunction

  int coret_fn = -1;  // returns by a co-routine return
  int stray_ret_fn = -1;  // returns to a line past its return address
  bit mis_calls;  // calls retire as mispredicted indirect calls
  int mark_fn = -1;  // the cycle of its return is kept
  int record_done_at;
  int cycle_count;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // Runs function f to its return at ret_addr.
  task automatic run_fn(input int f, input longint unsigned ret_addr, input int level = 0,
                        input bit packed_blocks = 1'b0);
    int g;
    retire(fn_entry[f], 16, END_NONE, 0, 0, 1'b0, packed_blocks);
    for (int x = 2; x < 8; x++) begin
      if (fn_extra[f][x]) retire(fn_entry[f] + 64'(x) * 64 + 4, 8, END_NONE, 0, 0);
    end
    for (int j = 0; j < fn_calls[f].size(); j++) begin
      g = fn_calls[f][j];
      if (g == f && level >= fn_rec[f]) continue;
      retire(call_block(f, j), 16, END_CALL, 12, fn_entry[g], mis_calls, packed_blocks);
      run_fn(g, ret_of(f, j), (g == f) ? level + 1 : 0, packed_blocks);
      retire(ret_of(f, j), 16, END_NONE, 0, 0, 1'b0, packed_blocks);
    end
    if (f == coret_fn) begin
      retire(call_block(f, fn_calls[f].size()), 16, END_CORET, 12, ret_addr);
    end else begin
      retire(call_block(f, fn_calls[f].size()), 16, END_RET, 12,
             ret_addr + ((f == stray_ret_fn) ? 64'd64 : 64'd0), 1'b0, packed_blocks);
    end
    if (f == mark_fn) record_done_at = cycle_count;
  endtask

  // A driver outside the program calls the root with no frame open.
  task automatic learn(input int root);
    clear_learning();
    retire(DRIVER, 16, END_CALL, 12, fn_entry[root]);
    run_fn(root, DRIVER + 16);
    retire(DRIVER + 16, 16, END_NONE, 0, 0);
    cycles(20);
  endtask

  // The BPU's side. Every call of the program is predicted in order, with the
  // return stack's frames pushed as the calls are. The first `skip` calls
  // are passed without a prediction, and each prediction is followed by a
  // compare unless `quick` is set.
  int next_alloc = 20;
  int root_alloc;  // allocation number of the last run's root frame
  int commit_depth;  // frames at this depth and below are committed
  int no_target_depth = -1;  // frames at this depth hold no target
  int skew_depth = -1;  // frames at this depth hold a return address no slot has
  int calls_passed;
  int calls_to_skip;
  int calls_to_predict;
  bit quick;

  task automatic bpu_fn(input string what, input int f, input wh_ras_frame_t into,
                        input int level = 0);
    int g;
    wh_ras_frame_t frame;
    for (int j = 0; j < fn_calls[f].size(); j++) begin
      g = fn_calls[f][j];
      if (g == f && level >= fn_rec[f]) continue;
      if (calls_passed - calls_to_skip >= calls_to_predict) return;
      frame = frame_of(next_alloc, int'(into.depth) + 1);
      next_alloc++;
      set_frame(frame, ret_of(f, j) + ((int'(frame.depth) == skew_depth) ? 64'd32 : 64'd0),
                fn_entry[g], into, int'(frame.depth) <= commit_depth,
                int'(frame.depth) != no_target_depth);
      if (calls_passed >= calls_to_skip) begin
        predict(ret_of(f, j), fn_entry[g], into);
        if (!quick) begin
          compare($sformatf(
                  "%s, call %0d of function %0d to %0d at depth %0d", what, j, f, g, frame.depth));
        end
      end
      calls_passed++;
      bpu_fn(what, g, frame, (g == f) ? level + 1 : 0);
    end
  endtask

  // The root's frame lies at depth `base` on a path of `base - 1` frames of
  // callers outside the program that answer none.
  task automatic bpu_run(input string what, input int root, input int skip = 0,
                         input int limit = 1000, input int base = 1);
    wh_ras_frame_t into = frame_of(next_alloc, base);
    next_alloc++;
    set_frame(into, DRIVER + 16, fn_entry[root], frame_of(next_alloc, base - 1),
              base <= commit_depth, base != no_target_depth);
    root_alloc = next_alloc - 1;
    calls_passed = 0;
    calls_to_skip = skip;
    calls_to_predict = limit;
    flush_all();
    cycles(2);
    seen.delete();
    bpu_fn(what, root, into);
    if (quick && limit > 0) compare(what);
  endtask

  // A function at `entry` that calls one leaf, learned with no frame open
  task automatic learn_single(input longint unsigned entry, input longint unsigned leaf);
    clear_learning();
    retire(DRIVER, 16, END_CALL, 12, entry);
    retire(entry, 16, END_NONE, 0, 0);
    retire(entry + 96, 16, END_CALL, 12, leaf);
    retire(leaf, 16, END_RET, 12, entry + 112);
    retire(entry + 112, 16, END_NONE, 0, 0);
    retire(entry + 160, 16, END_RET, 12, DRIVER + 16);
    retire(DRIVER + 16, 16, END_NONE, 0, 0);
  endtask

  // Entry n of the part-0 set of `base`, with another tag. A change of
  // e[S+1+k] and e[1+k] together leaves the set as it is.
  function automatic longint unsigned set_fn(input longint unsigned base, input int n);
    return base ^ (64'(n) << (SET_W + 2)) ^ (64'(n) << 2);
  endfunction

  // Four functions of part 0's set of `entry`, learned ahead of it, so that
  // its own first write finds every way valid and useful and is refused
  task automatic fill_set(input longint unsigned entry);
    longint unsigned other;
    for (int n = 1; n <= WAYS; n++) begin
      other = set_fn(entry, n);
      checks++;
      if (set_of(other, 0) != set_of(entry, 0)) fail("bench: filler in another set");
      learn_single(other, other + 64'h1000);
    end
    cycles(20);
  endtask

  // A random recursive tree, where every function after the root is called by one
  // function before it, and one in five by a second one as well.
  function automatic void make_tree(input int n, input int first = 0);
    int caller;
    int j;
    for (int f = first + 1; f < first + n; f++) begin
      caller = $urandom_range(f - 1, first);
      if (fn_calls[caller].size() < 10) fn_calls[caller].push_back(f);
      if ($urandom_range(4, 0) == 0) begin
        caller = $urandom_range(f - 1, first);
        if (fn_calls[caller].size() < 10) begin
          j = $urandom_range(fn_calls[caller].size(), 0);
          fn_calls[caller].insert(j, f);
        end
      end
    end
  endfunction

  // The function of a program whose part-0 set no other part of the
  // program uses, from `from` on
  function automatic int lonely_fn(input int from, input int last);
    bit shared;
    for (int f = from; f <= last; f++) begin
      shared = 1'b0;
      for (int g = 0; g < NFN; g++) begin
        for (int p = 0; p < PARTS; p++) begin
          if (g != f && set_of(fn_entry[g], p) == set_of(fn_entry[f], 0)) shared = 1'b1;
        end
      end
      if (!shared) return f;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // A tree of functions learned once and run by the BPU from its root and
  // from every call of it, at every distance
  task automatic test_table();
    int total;
    clear_program();
    make_tree(16);
    learn(0);
    for (int d = 0; d <= 15; d += (d < 9) ? 1 : 6) begin
      set_lookahead(d);
      bpu_run($sformatf("tree, distance %0d", d), 0);
      total = calls_passed;
      for (int k = 1; k < total; k += (d == DIST_MAX) ? 1 : 4) begin
        bpu_run($sformatf("tree from call %0d, distance %0d", k, d), 0, k, 3);
      end
    end
    set_lookahead(8);
  endtask

  // A restart at each call of a function of three parts, with calling and
  // leaf callees, and the calls after it
  task automatic test_restart_parts();
    clear_program();
    fn_calls[0] = '{1, 2, 3, 4, 5, 6, 7, 8};
    fn_calls[3] = '{9, 10};
    fn_calls[7] = '{11};
    learn(0);
    checks++;
    if (way_of(fn_entry[0], 2) < 0) fail("bench: the model holds no part 2 of the function");
    for (int d = 1; d <= DIST_MAX; d += (DIST_MAX > 4) ? 3 : 1) begin
      set_lookahead(d);
      for (int k = 0; k < 11; k++) begin
        bpu_run($sformatf("restart at call %0d, distance %0d", k, d), 0, k);
      end
    end
    set_lookahead(8);
  endtask

  // Calls into calling functions, walked down and popped back
  task automatic test_descent();
    int first = stack_drops;
    clear_program();
    fn_calls[0] = '{1, 2, 3};
    fn_calls[1] = '{4, 5};
    fn_calls[4] = '{6};
    fn_calls[6] = '{7, 8};
    fn_calls[2] = '{9};
    learn(0);
    for (int d = 1; d <= DIST_MAX; d++) begin
      set_lookahead(d);
      bpu_run($sformatf("descent, distance %0d", d), 0);
    end
    checks++;
    if (stack_drops != first) fail("bench: the descent overflowed the lookahead stack");
    set_lookahead(8);
  endtask

  // Leaf callees have no entry. Their footprints come from the caller's
  // slots, and the walk moves on without a table read.
  task automatic test_leaf();
    clear_program();
    fn_calls[0] = '{1, 2, 3, 1, 4};
    fn_calls[3] = '{5, 1};
    learn(0);
    checks++;
    if (way_of(fn_entry[1], 0) >= 0 || way_of(fn_entry[5], 0) >= 0) begin
      fail("bench: the model holds an entry of a leaf");
    end
    for (int d = 1; d <= DIST_MAX; d++) begin
      set_lookahead(d);
      bpu_run($sformatf("leaves, distance %0d", d), 0);
      bpu_run($sformatf("leaves from the second call, distance %0d", d), 0, 1);
    end
    set_lookahead(8);
  endtask

  // A calling function whose entry is missing. The walker leaves a
  // placeholder at the depth of the call into it, the calls of its subtree
  // are absorbed, and the next call at that depth matches.
  task automatic test_missing();
    int x;
    int first_absorbed = absorbed_total;
    clear_program();
    x = lonely_fn(7, NFN - 1);
    fn_calls[0] = '{1, x, 2, 3};
    fn_calls[x] = '{4};
    fn_calls[4] = '{5};
    fn_calls[2] = '{6};
    fill_set(fn_entry[x]);
    learn(0);
    checks++;
    if (way_of(fn_entry[x], 0) >= 0 || writes_refused == 0) begin
      fail("bench: the missing function was learned");
    end
    for (int d = 1; d <= DIST_MAX; d++) begin
      set_lookahead(d);
      bpu_run($sformatf("missing function, distance %0d", d), 0);
    end
    checks++;
    if (absorbed_total == first_absorbed) fail("the model absorbed no call");
    set_lookahead(8);
  endtask

  // The function of the restart call is missing. The walk covers its
  // callee, leaves a placeholder at the caller frame's depth and climbs.
  // The restart's own call is never on the trail.
  task automatic test_missing_restart();
    int p;
    int first = missing_restarts;
    clear_program();
    p = lonely_fn(9, NFN - 1);
    fn_calls[0] = '{1, p, 2};
    fn_calls[p] = '{3, 4, 5};
    fn_calls[3] = '{6, 7};
    fn_calls[2] = '{8};
    fill_set(fn_entry[p]);
    learn(0);
    for (int d = 1; d <= DIST_MAX; d++) begin
      set_lookahead(d);
      // The first call of the missing function starts the walk.
      bpu_run($sformatf("missing restart function, distance %0d", d), 0, 2);
      bpu_run($sformatf("missing restart function, later call, distance %0d", d), 0, 5);
    end
    checks++;
    if (missing_restarts == first) fail("the model never restarted in a missing function");
    set_lookahead(8);
  endtask

  // A missing function of many calls run by the BPU while the walker waits
  // behind its placeholder. The placeholder absorbs some calls, at least
  // one, and a later one restarts the walker inside the function. Every
  // later restart comes after the same number of absorbed calls.
  task automatic test_ph_limit();
    int x;
    int absorbed_run;
    int limit_seen = -1;
    wh_ras_frame_t into;
    wh_ras_frame_t frame_x;
    wh_ras_frame_t frame;
    wh_call_pred_t c;
    clear_program();
    x = lonely_fn(17, NFN - 1);
    fn_calls[0] = '{1, x, 2, 3, 4};
    for (int j = 0; j < 12; j++) fn_calls[x].push_back(5 + j);
    fill_set(fn_entry[x]);
    learn(0);
    ph_limit = 1000;
    for (int d = 2; d <= 3; d++) begin
      set_lookahead(d);
      bpu_run($sformatf("limit, distance %0d, root's first two calls", d), 0, 0, 2);
      into = frame_of(next_alloc - 2, 1);
      frame_x = frame_of(next_alloc - 1, 2);
      absorbed_run = 0;
      for (int j = 0; j < fn_calls[x].size(); j++) begin
        frame = frame_of(next_alloc, 3);
        next_alloc++;
        set_frame(frame, ret_of(x, j), fn_entry[fn_calls[x][j]], frame_x);
        c = call_of(ret_of(x, j), fn_entry[fn_calls[x][j]], frame_x);
        predict_call(c);
        quiesce();
        if (seen.size() == 0 && want.size() == 0) begin
          absorbed_run++;
          checks++;
          if (absorbed_run > int'(PH_LIMIT)) begin
            fail($sformatf("distance %0d: a placeholder absorbed %0d calls", d, absorbed_run));
          end
          continue;
        end
        if (want.size() == 0) begin
          // The design restarted where the model absorbed.
          checks++;
          if (absorbed_run == 0) fail($sformatf("distance %0d: call %0d was not absorbed", d, j));
          if (limit_seen >= 0 && absorbed_run != limit_seen) begin
            fail($sformatf(
                 "distance %0d: restart after %0d absorbed calls, before after %0d",
                 d,
                 absorbed_run,
                 limit_seen
                 ));
          end
          limit_seen = absorbed_run;
          walker_restart(c);
          walker_run();
        end
        compare($sformatf("limit, distance %0d, call %0d of the missing function", d, j));
        absorbed_run = 0;
      end
      for (int j = 2; j < fn_calls[0].size(); j++) begin
        frame = frame_of(next_alloc, 2);
        next_alloc++;
        set_frame(frame, ret_of(0, j), fn_entry[fn_calls[0][j]], into);
        predict(ret_of(0, j), fn_entry[fn_calls[0][j]], into);
        compare($sformatf("limit, distance %0d, root's call %0d", d, j));
      end
    end
    checks++;
    if (limit_seen < 0) fail("no placeholder ever gave way to a restart");
    $display("ph_limit: a placeholder absorbed %0d calls before a restart", limit_seen);
    ph_limit = PH_LIMIT;
    set_lookahead(8);
  endtask

  // ---------------------------------------------------------------------------
  // CLIMBING
  // ---------------------------------------------------------------------------
  // A chain where function i calls i + 1 and then a leaf of its own, so that a
  // walk started at the innermost call climbs to the leaf call of every
  // function above it.
  localparam int unsigned CHAIN_LAST = DIST_MAX + 2;

  function automatic void make_chain();
    clear_program();
    for (int i = 0; i < CHAIN_LAST; i++) fn_calls[i] = '{i + 1, CHAIN_LAST + 1 + i};
    fn_calls[CHAIN_LAST] = '{2 * CHAIN_LAST + 1};
  endfunction

  // The same with four leaf calls ahead of the call down, so that each
  // climbed slot lies in its function's second part
  function automatic void make_wide_chain();
    clear_program();
    for (int i = 0; i < CHAIN_LAST; i++) fn_calls[i] = '{40, 41, 42, 43, i + 1, 44};
    fn_calls[CHAIN_LAST] = '{45};
  endfunction

  // Restarts at the innermost call and runs the rest of the program.
  task automatic chain_run(input string what);
    bpu_run(what, 0, CHAIN_LAST);
  endtask

  // Climbs across speculative and committed frames (the committed ones
  // answered as frames refilled from the shadow stack are), the climb limit
  // at every distance, committed frames answered none while unsynchronized,
  // frames whose return address has no slot, and slots in second parts
  // A backend redirect restarts the walk: at a redirecting call, and past
  // the target of any other redirect, in the function on top of the
  // restored stack.
  task automatic test_redirect();
    wh_ras_frame_t into;
    clear_program();
    fn_calls[0] = '{1, 2, 3, 5};
    fn_calls[2] = '{4, 6};
    learn(0);
    for (int j = 0; j < 4; j++) begin
      for (int call = 0; call < 2; call++) begin
        into = frame_of(next_alloc, 1);
        next_alloc++;
        set_frame(into, DRIVER + 16, fn_entry[0], frame_of(next_alloc, 0));
        calls_passed = 0;
        calls_to_skip = (j == 0) ? 0 : j + ((j > 1) ? 2 : 0);
        calls_to_predict = 1000;
        flush_all();
        cycles(2);
        seen.delete();
        if (call == 1) begin
          redirect_to(1'b1, fn_entry[fn_calls[0][j]], ret_of(0, j), into);
          calls_to_skip = calls_to_skip + 1;
        end else begin
          redirect_to(1'b0, ret_of(0, j) - 8, ret_of(0, j) - 8, into);
        end
        compare($sformatf("redirect %s call %0d", call ? "at" : "before", j));
        bpu_fn($sformatf("redirect %s call %0d", call ? "at" : "before", j), 0, into);
        compare($sformatf("after the redirect %s call %0d", call ? "at" : "before", j));
      end
    end
  endtask

  task automatic test_climb();
    int first;
    make_chain();
    learn(0);
    set_lookahead(DIST_MAX);
    commit_depth = 0;
    chain_run("climb, speculative frames");
    commit_depth = CHAIN_LAST / 2;
    chain_run("climb, speculative and committed frames");
    commit_depth = CHAIN_LAST + 2;
    chain_run("climb, committed frames");
    checks++;
    if (climbed == 0) fail("the model walker never climbed");

    first = climb_limits;
    for (int d = 0; d <= 15; d++) begin
      set_lookahead(d);
      chain_run($sformatf("climb limit at distance %0d", d));
    end
    checks++;
    if (climb_limits == first) fail("no walk reached the climb limit");
    set_lookahead(DIST_MAX);

    first = frames_none;
    unsynchronized = 1'b1;
    commit_depth = CHAIN_LAST - 2;
    chain_run("climb, committed frames unsynchronized");
    commit_depth = CHAIN_LAST + 2;
    chain_run("climb, every frame unsynchronized");
    unsynchronized = 1'b0;
    checks++;
    if (frames_none == first) fail("no frame read was answered none");

    first = climb_misses;
    commit_depth = 3;
    skew_depth = CHAIN_LAST - 1;
    chain_run("climb through a frame whose return address has no slot");
    skew_depth = -1;
    checks++;
    if (climb_misses == first) fail("no climbed frame missed its slot");
    commit_depth = 0;

    make_wide_chain();
    learn(0);
    for (int d = 2; d <= DIST_MAX; d += DIST_MAX - 2) begin
      set_lookahead(d);
      commit_depth = 2;
      bpu_run($sformatf("climb into second parts, distance %0d", d), 0, 5 * CHAIN_LAST);
    end
    commit_depth = 0;
    set_lookahead(8);
  endtask

  // A frame without a target answers none and ends the climb there. A
  // caller frame without one leaves the restart's function unknown.
  task automatic test_no_target();
    int first = frames_none;
    make_chain();
    learn(0);
    for (int d = 2; d <= DIST_MAX; d += DIST_MAX / 2 - 1) begin
      set_lookahead(d);
      for (int depth = 1; depth <= CHAIN_LAST + 1; depth++) begin
        no_target_depth = depth;
        chain_run($sformatf("no target at depth %0d, distance %0d", depth, d));
      end
    end
    no_target_depth = -1;
    checks++;
    if (frames_none == first) fail("no frame read was answered none");
    set_lookahead(8);
  endtask

  // ---------------------------------------------------------------------------
  // CALL SHAPES
  // ---------------------------------------------------------------------------
  // One predicted call with its frame, then a compare
  task automatic step_call(input string what, input int f, input int j,
                           input longint unsigned callee, input wh_ras_frame_t into,
                           output wh_ras_frame_t frame);
    frame = frame_of(next_alloc, int'(into.depth) + 1);
    next_alloc++;
    set_frame(frame, ret_of(f, j), callee, into);
    predict(ret_of(f, j), callee, into);
    compare($sformatf("%s, call %0d of function %0d to %h", what, j, f, callee));
  endtask

  // An indirect call predicted to another callee than its slot holds, which
  // is a calling callee with an entry, a leaf, or a calling callee without one
  task automatic test_indirect();
    wh_ras_frame_t root;
    wh_ras_frame_t into_p;
    wh_ras_frame_t into_g;
    wh_ras_frame_t frame;
    int callees[3] = '{2, 8, 9};
    int first = indirect_restarts;
    clear_program();
    fn_calls[0] = '{1, 2, 9};
    fn_calls[1] = '{3, 4, 5};
    fn_calls[2] = '{6, 7};
    fn_calls[9] = '{10};
    learn(0);
    // The third callee calls, but its entry is lost.
    fn_calls[9].delete();
    fill_set(fn_entry[9]);
    for (int d = 2; d <= DIST_MAX; d += DIST_MAX / 2 - 1) begin
      set_lookahead(d);
      foreach (callees[i]) begin
        flush_all();
        cycles(2);
        root = frame_of(next_alloc, 1);
        next_alloc++;
        set_frame(root, DRIVER + 16, fn_entry[0], '0);
        into_p = frame_of(next_alloc, 2);
        next_alloc++;
        set_frame(into_p, ret_of(0, 0), fn_entry[1], root);
        step_call($sformatf("indirect to %0d, distance %0d", callees[i], d), 1, 0,
                  fn_entry[callees[i]], into_p, into_g);
        foreach (fn_calls[callees[i]][j]) begin
          step_call("callee's call", callees[i], j, fn_entry[fn_calls[callees[i]][j]], into_g,
                    frame);
        end
        step_call("next call of the function", 1, 1, fn_entry[4], into_p, frame);
        step_call("last call of the function", 1, 2, fn_entry[5], into_p, frame);
        step_call("next call of the root", 0, 1, fn_entry[2], root, into_g);
      end
    end
    checks++;
    if (indirect_restarts == first) fail("the model saw no indirect call");
    set_lookahead(8);
  endtask

  // A function that calls itself, walked to the lookahead depth
  task automatic test_recursion();
    clear_program();
    fn_calls[0] = '{1, 3};
    fn_calls[1] = '{1, 2};
    fn_rec[1]   = DIST_MAX + 2;
    learn(0);
    for (int d = 0; d <= DIST_MAX; d++) begin
      set_lookahead(d);
      bpu_run($sformatf("recursion, distance %0d", d), 0);
      bpu_run($sformatf("recursion from the third call, distance %0d", d), 0, 2);
    end
    set_lookahead(8);
  endtask

  // A function of 14 calls. Four parts hold the first twelve, and the last
  // two are not learned.
  task automatic test_many_calls();
    clear_program();
    for (int j = 0; j < 14; j++) fn_calls[0].push_back(1 + j);
    fn_calls[5] = '{15};
    learn(0);
    checks++;
    if (way_of(fn_entry[0], 3) < 0) fail("bench: the model holds no part 3");
    for (int d = 1; d <= DIST_MAX; d += (DIST_MAX > 4) ? 3 : 1) begin
      set_lookahead(d);
      bpu_run($sformatf("14 calls, distance %0d", d), 0);
      for (int k = 9; k < 15; k++) begin
        bpu_run($sformatf("14 calls from call %0d, distance %0d", k, d), 0, k);
      end
    end
    set_lookahead(8);
  endtask

  // A co-routine return and a return to another address drop every open
  // frame. The functions that were open keep the parts of an earlier run,
  // which had other footprints.
  task automatic test_coret();
    clear_program();
    fn_calls[0] = '{1, 2, 3};
    fn_calls[1] = '{4};
    fn_calls[2] = '{5, 6};
    fn_calls[5] = '{7};
    fn_calls[3] = '{8};
    learn(0);
    for (int pass = 0; pass < 2; pass++) begin
      for (int f = 0; f < 9; f++) fn_extra[f] = 8'($urandom_range(255, 0)) & 8'hfc;
      if (pass == 0) coret_fn = 5;
      else stray_ret_fn = 7;
      learn(0);
      coret_fn = -1;
      stray_ret_fn = -1;
      for (int d = 1; d <= DIST_MAX; d += DIST_MAX - 1) begin
        set_lookahead(d);
        bpu_run($sformatf(
                "%s, distance %0d", (pass == 0) ? "co-routine return" : "mismatched return", d), 0);
      end
    end
    set_lookahead(8);
  endtask

  // A chain deeper than the learning stack. The bottom frames are dropped
  // and write nothing, and the returns past them find the stack empty.
  task automatic test_empty();
    clear_program();
    for (int i = 0; i < FRAMES + 2; i++) fn_calls[i] = '{i + 1, FRAMES + 4 + i};
    learn(0);
    checks++;
    if (way_of(fn_entry[0], 0) >= 0 || way_of(fn_entry[2], 0) >= 0) begin
      fail("bench: the model learned a dropped frame");
    end
    if (way_of(fn_entry[3], 0) < 0) fail("bench: the model lost a frame it kept");
    for (int d = 2; d <= DIST_MAX; d += DIST_MAX - 2) begin
      set_lookahead(d);
      bpu_run($sformatf("learning stack overflow, distance %0d", d), 0);
      bpu_run($sformatf("learning stack overflow, from the middle, distance %0d", d), 0, 12);
    end
    set_lookahead(8);
  endtask

  // Calls that take no slot: a return address 2 KB or more past the entry,
  // a callee out of reach and a return address before the entry. Later
  // calls still take slots, among them callees one 2 MB region above and
  // below the function's (the plus and minus codes). In the small build the
  // far callee's part 0 has the function's own set and partial tag, so its
  // walk reads the function's slots against the callee's entry.
  localparam longint unsigned REACH_FN = 64'h0050_0000;
  localparam int unsigned REACH_CALLS = 7;

  longint unsigned reach_block [REACH_CALLS];
  longint unsigned reach_callee[REACH_CALLS];

  function automatic void make_reach();
    reach_block = '{
        REACH_FN + 64'h40,
        REACH_FN + 64'h900,
        REACH_FN + 64'h100,
        REACH_FN - 64'h100,
        REACH_FN + 64'h140,
        REACH_FN + 64'h180,
        REACH_FN + 64'h1a0
    };
    reach_callee = '{
        REACH_FN + 64'h8000,
        REACH_FN + 64'h9000,
        64'h0900_0000,
        REACH_FN + 64'ha000,
        REACH_FN + 64'h20_0000,
        REACH_FN - 64'h20_0000,
        REACH_FN + 64'hb000
    };
  endfunction

  task automatic test_reach();
    wh_ras_frame_t into;
    wh_ras_frame_t frame;
    make_reach();
    clear_learning();
    retire(DRIVER, 16, END_CALL, 12, REACH_FN);
    retire(REACH_FN, 16, END_NONE, 0, 0);
    for (int k = 0; k < REACH_CALLS; k++) begin
      retire(reach_block[k], 16, END_CALL, 12, reach_callee[k]);
      retire(reach_callee[k], 16, END_NONE, 0, 0);
      retire(reach_callee[k] + 64'h40 * 64'(k % 3), 16, END_RET, 12, reach_block[k] + 16);
      retire(reach_block[k] + 16, 16, END_NONE, 0, 0);
    end
    retire(REACH_FN + 64'h1c0, 16, END_RET, 12, DRIVER + 16);
    retire(DRIVER + 16, 16, END_NONE, 0, 0);
    cycles(20);
    checks++;
    if (way_of(REACH_FN, 1) < 0) fail("bench: the model holds no second part");
    for (int d = 1; d <= DIST_MAX; d += DIST_MAX - 1) begin
      for (int start = 0; start < REACH_CALLS; start++) begin
        set_lookahead(d);
        flush_all();
        cycles(2);
        into = frame_of(next_alloc, 1);
        next_alloc++;
        set_frame(into, DRIVER + 16, REACH_FN, '0);
        for (int k = start; k < REACH_CALLS; k++) begin
          frame = frame_of(next_alloc, 2);
          next_alloc++;
          set_frame(frame, reach_block[k] + 16, reach_callee[k], into);
          predict(reach_block[k] + 16, reach_callee[k], into);
          compare($sformatf("reach, distance %0d, from call %0d, call %0d", d, start, k));
        end
      end
    end
    set_lookahead(8);
  endtask

  // ---------------------------------------------------------------------------
  // LEARNING AGAIN, RANDOM PROGRAMS, REQUEST PAIRS
  // ---------------------------------------------------------------------------
  // The same tree learned again with changed footprints, then with its calls
  // retired as mispredicted indirect calls, which learn like calls
  task automatic test_relearn();
    clear_program();
    make_tree(14);
    learn(0);
    for (int f = 0; f < 14; f += 3) fn_extra[f] ^= 8'h24;
    learn(0);
    bpu_run("changed footprints", 0);
    for (int f = 1; f < 14; f += 4) fn_extra[f] ^= 8'h48;
    mis_calls = 1'b1;
    learn(0);
    mis_calls = 1'b0;
    bpu_run("learned from indirect calls", 0);
  endtask

  // Random trees with random distances, mispredicted calls and back-pressure
  // from the I-cache
  task automatic test_random();
    p_ready = 40;
    for (int round = 0; round < 4; round++) begin
      clear_program();
      make_tree(20);
      mis_calls = $urandom_range(1, 0);
      learn(0);
      mis_calls = 1'b0;
      set_lookahead($urandom_range(DIST_MAX + 1, 0));
      bpu_run($sformatf("round %0d", round), 0);
      bpu_run($sformatf("round %0d, from the middle", round), 0, $urandom_range(10, 1));
    end
    p_ready = 100;
    set_lookahead(8);
  endtask

  // Entries on even and odd lines and footprints that use one or both lines
  // of a pair, with back-pressure
  int pair_both;
  int pair_low;
  int pair_high;

  always @(posedge clk) begin
    if (rst_n && cgp_valid && cgp_ready) begin
      pair_both <= pair_both + int'(cgp_req.lines == 2'b11);
      pair_low  <= pair_low + int'(cgp_req.lines == 2'b01);
      pair_high <= pair_high + int'(cgp_req.lines == 2'b10);
    end
  end

  task automatic test_pairs();
    p_ready = 60;
    for (int round = 0; round < 3; round++) begin
      clear_program();
      for (int f = 0; f < 12; f++) begin
        fn_entry[f] += 64'(f % 2) * 64 + 64'(round) * 16;
        fn_extra[f] = 8'($urandom_range(255, 0)) & 8'hfc;
      end
      fn_calls[0] = '{1, 2, 3, 4};
      fn_calls[2] = '{5, 6, 7};
      fn_calls[4] = '{8, 9, 10, 11};
      learn(0);
      set_lookahead(DIST_MAX);
      bpu_run($sformatf("pairs, round %0d", round), 0);
    end
    checks++;
    if (pair_both == 0 || pair_low == 0 || pair_high == 0) begin
      fail($sformatf(
           "pair shapes not all seen: %0d both, %0d low, %0d high", pair_both, pair_low, pair_high
           ));
    end
    p_ready = 100;
  endtask

  // ---------------------------------------------------------------------------
  // DISTANCE, TRAIL, STACK
  // ---------------------------------------------------------------------------
  // CGP_LOOKAHEAD from 0 to 15, and a larger distance set while the walker
  // waits lets it go on.
  task automatic test_lookahead();
    clear_program();
    make_tree(16);
    learn(0);
    for (int d = 0; d <= 15; d++) begin
      set_lookahead(d);
      bpu_run($sformatf("distance %0d", d), 0);
    end
    set_lookahead(2);
    quick = 1'b1;
    bpu_run("distance 2", 0, 0, 1);
    quick = 1'b0;
    set_lookahead(DIST_MAX);
    compare("distance raised while waiting");
    set_lookahead(8);
  endtask

  // A chain of calling functions deeper than the lookahead stack. The bottom
  // entry is dropped and the walk climbs early.
  task automatic test_overflow();
    int first = stack_drops;
    make_chain();
    learn(0);
    set_lookahead(DIST_MAX);
    bpu_run("chain", 0);
    checks++;
    if (stack_drops == first) fail("the chain did not overflow the model's lookahead stack");
  endtask

  // The BPU skips a call that the walker put on the trail, predicts one the
  // trail does not hold, and predicts the head after an override and a
  // predecode redirect and while requests wait.
  task automatic test_trail();
    wh_ras_frame_t root;
    wh_ras_frame_t frame;
    clear_program();
    fn_calls[0] = '{1, 2, 3, 4, 5, 6};
    fn_calls[3] = '{7, 8};
    learn(0);
    set_lookahead(DIST_MAX);
    flush_all();
    cycles(2);
    root = frame_of(next_alloc, 1);
    next_alloc++;
    set_frame(root, DRIVER + 16, fn_entry[0], '0);
    step_call("trail", 0, 0, fn_entry[1], root, frame);
    step_call("second entry predicted", 0, 2, fn_entry[3], root, frame);
    checks++;
    if (matches_behind_head == 0) fail("no predicted call matched behind the trail's head");
    step_call("call at another depth", 3, 1, fn_entry[8], root, frame);
    step_call("call with another callee", 0, 4, fn_entry[6], root, frame);
    step_call("call after that walk", 0, 3, fn_entry[4], root, frame);
    flush = '0;
    flush.valid = 1'b1;
    flush.src = FL_OVERRIDE;
    flush.ptr = wh_ftq_ptr_t'(next_ptr - 3);
    @(negedge clk);
    flush.src = FL_PREDECODE;
    @(negedge clk);
    flush = '0;
    step_call("head after an override and a predecode redirect", 0, 4, fn_entry[5], root, frame);

    flush_all();
    cycles(2);
    seen.delete();
    p_ready = 0;
    predict(ret_of(0, 0), fn_entry[1], root);
    cycles(10);
    predict(ret_of(0, 1), fn_entry[2], root);
    p_ready = 100;
    compare("head predicted while a request waits");
  endtask

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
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

  // A tree whose footprints are full, so that a walk fills the footprint
  // queue while the I-cache takes nothing
  task automatic learn_full_tree();
    clear_program();
    fn_calls[0] = '{1, 2, 3, 4, 5, 6};
    fn_calls[2] = '{7, 8, 9};
    fn_calls[5] = '{10, 11};
    for (int f = 0; f < 12; f++) fn_extra[f] = 8'hfc;
    learn(0);
  endtask

  task automatic held_walk(input drop_e kind, input int delay);
    string what;
    drop_e k = kind;
    wh_ras_frame_t root;
    what = $sformatf("%s %0d cycles into a walk", k.name(), delay);
    flush_all();
    cycles(2);
    seen.delete();
    p_ready = 0;
    cycles(2);
    root = frame_of(next_alloc, 1);
    next_alloc++;
    set_frame(root, DRIVER + 16, fn_entry[0], '0);
    predict(ret_of(0, 0), fn_entry[1], root);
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
      predict_disabled(ret_of(0, 1), fn_entry[2]);
    end
    compare(what);
    if (kind == EV_DISABLE) begin
      enable = 1'b1;
      cycles(2);
      predict(ret_of(0, 2), fn_entry[3], root);
      compare({what, ", enabled again"});
    end
  endtask

  // FENCE.I, a backend redirect and a disable empty the walker, and the
  // other events empty nothing.
  task automatic test_drop();
    int delays[3] = '{1, 6, 40};
    learn_full_tree();
    set_lookahead(DIST_MAX);
    foreach (delays[d]) begin
      for (int kind = EV_FENCE; kind <= EV_NONE; kind++) begin
        held_walk(drop_e'(kind), delays[d]);
      end
    end
  endtask

  // The I-cache takes nothing for a long time. The walker stalls on the
  // full footprint queue and drops nothing.
  task automatic test_stall();
    learn_full_tree();
    set_lookahead(DIST_MAX);
    held_walk(EV_NONE, 400);
    held_walk(EV_PREDECODE, 400);
    held_walk(EV_OVERRIDE, 400);
  endtask

  // Reset while requests wait. Nothing is requested during it, and the
  // table is empty after it.
  task automatic test_reset();
    clear_program();
    make_tree(10);
    learn(0);
    p_ready = 30;
    quick   = 1'b1;
    bpu_run("before reset", 0, 0, 0);
    quick = 1'b0;
    predict(ret_of(0, 0), fn_entry[fn_calls[0][0]], frame_of(root_alloc, 1));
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
    bpu_run("after reset, before learning", 0);
    learn(0);
    bpu_run("after reset, learned again", 0);
  endtask

  // A function retired and a call predicted during the sweep after reset
  // leave nothing, because the table learns and predicts nothing until the
  // sweep ends.
  localparam longint unsigned SWEEP_FN = FN_BASE + 64'h0003_4560;

  task automatic test_sweep();
    int start;
    int status;
    rst_n = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    start = cycle_count;
    model_reset();
    seen.delete();
    want.delete();
    sweeping = 1'b1;
    learn_single(SWEEP_FN, SWEEP_FN + 64'h1000);
    predict_disabled(SWEEP_FN + 112, SWEEP_FN + 64'h1000);
    checks++;
    if (cycle_count - start >= int'(SETS)) begin
      fail("bench: the sweep ended before the function retired");
    end
    while (cycle_count - start < int'(SETS) + 4) @(negedge clk);
    sweeping = 1'b0;
    compare("after the sweep");
    probe(SWEEP_FN, status);
    checks++;
    if (status != 1) begin
      fail($sformatf("a function retired during the sweep was learned (probe status %0d)", status));
    end
  endtask

  // ---------------------------------------------------------------------------
  // REPLACEMENT
  // ---------------------------------------------------------------------------
  // A start-call lookup of such a function at distance 0. Status 0 is its
  // hit stream, 1 the stream of a miss, 2 anything else.
  task automatic probe(input longint unsigned entry, output int status);
    longint unsigned leaf = entry + 64'h1000;
    longint unsigned ret_addr = entry + 112;
    wh_ras_frame_t into = frame_of(next_alloc, 1);
    longint unsigned hit_stream[$];
    longint unsigned miss_stream[$];
    int saved = int'(lookahead);
    next_alloc++;
    set_frame(into, DRIVER + 16, entry, '0);
    flush_all();
    lookahead = 4'd0;
    cycles(2);
    seen.delete();
    call_pred_valid = 1'b1;
    call_pred = call_of(ret_addr, leaf, into);
    @(negedge clk);
    call_pred_valid = 1'b0;
    quiesce();
    want.delete();
    queue_lines(line(leaf), lines_in(line(leaf), leaf, 16));
    queue_lines(line(ret_addr), lines_in(line(ret_addr), ret_addr, 16) | lines_in(
                line(ret_addr), entry + 160, 16));
    foreach (want[i]) hit_stream.push_back(want[i].req);
    want.delete();
    queue_lines(line(leaf), 8'h03);
    foreach (want[i]) miss_stream.push_back(want[i].req);
    want.delete();
    if (seen == hit_stream) status = 0;
    else if (seen == miss_stream) status = 1;
    else status = 2;
    if (status == 2) begin
      $display("probe of %h: requested%s", entry, seen_text());
    end
    seen.delete();
    flush_all();
    lookahead = 5'(saved);
  endtask

  // After aging may have replaced an entry, finds which candidates of a set
  // are resident. At most WAYS are.
  task automatic resolve_set(input string what, input int set);
    entry_t found[$];
    entry_t e;
    int status;
    for (int i = 0; i < candidates[set].size(); i++) begin
      e = candidates[set][i];
      probe(e.entry, status);
      checks++;
      if (status == 0) begin
        found.push_back(e);
      end else if (status == 2) begin
        fail($sformatf("%s: set %0d, function %h gave another stream", what, set, e.entry));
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
      model_table[set][w] = '{default: '0};
      if (w < found.size()) begin
        model_table[set][w] = found[w];
        model_table[set][w].useful_unknown = 1'b1;
      end
    end
    uncertain[set] = 1'b0;
    candidates[set].delete();
  endtask

  // The first four get in. A fifth finds every way useful and gets in only
  // after an aging step, replacing exactly one.
  task automatic test_victim();
    longint unsigned base = FN_BASE + 64'h0001_2340;
    int row = set_of(base, 0);
    int status;
    int tries;
    for (int n = 0; n < 4; n++) begin
      learn_single(set_fn(base, n), set_fn(base, n) + 64'h1000);
    end
    cycles(8);
    for (int n = 0; n < 4; n++) begin
      probe(set_fn(base, n), status);
      checks++;
      if (status != 0) fail($sformatf("function %0d of the full set not found (%0d)", n, status));
    end
    for (tries = 0; tries < 64; tries++) begin
      learn_single(set_fn(base, 4), set_fn(base, 4) + 64'h1000);
      cycles(8);
      probe(set_fn(base, 4), status);
      if (status == 0) break;
      checks++;
      if (status != 1) fail("the fifth function gave another stream");
    end
    checks++;
    if (tries == 64) fail("a fifth function never got into a full set in 64 writes");
    if (!uncertain[row]) begin
      for (int w = 0; w < WAYS; w++) add_candidate(model_table[row][w]);
      uncertain[row] = 1'b1;
    end
    resolve_set("after replacement", row);
    checks++;
    if (!model_table[row][WAYS-1].valid) fail("the set lost an entry when a fifth got in");
    // Functions that never made a call are not found.
    for (int n = 6; n < 9; n++) begin
      probe(set_fn(base, n), status);
      checks++;
      if (status != 1) fail("a function never learned gave its own stream");
    end
  endtask

  // Six functions recur in one set every round. The set keeps four of them,
  // and few change between rounds.
  function automatic int count_resident(input bit resident[6]);
    int n = 0;
    foreach (resident[i]) n += int'(resident[i]);
    return n;
  endfunction

  task automatic test_useful();
    longint unsigned base = FN_BASE + 64'h0002_5680;
    int row = set_of(base, 0);
    int changes = 0;
    int status;
    bit resident[6];
    bit previous[6];
    for (int round = 0; round < 16; round++) begin
      for (int n = 0; n < 6; n++) begin
        learn_single(set_fn(base, n), set_fn(base, n) + 64'h1000);
      end
      cycles(8);
      if (round < 2) continue;
      previous = resident;
      for (int n = 0; n < 6; n++) begin
        probe(set_fn(base, n), status);
        checks++;
        if (status == 2) fail($sformatf("round %0d: function %0d gave another stream", round, n));
        resident[n] = status == 0;
        if (round > 2 && resident[n] != previous[n]) changes++;
      end
      checks++;
      if (count_resident(resident) != WAYS) begin
        fail($sformatf("round %0d: %0d of six functions resident", round, count_resident(resident)
             ));
      end
    end
    checks++;
    // Least recently used would replace two every round, 26 over these rounds.
    if (changes > 13) begin
      fail($sformatf("%0d changes of residence in 13 rounds", changes));
    end
    $display("useful: %0d changes of residence in 13 rounds", changes);
  endtask

  // ---------------------------------------------------------------------------
  // RESTORES AND WALK NUMBERS
  // ---------------------------------------------------------------------------
  // A chain whose functions make two leaf calls after the call down, so that
  // at distance 2 a walk from the innermost call waits before its second
  // climb
  function automatic void make_chain2();
    clear_program();
    for (int i = 0; i < 4; i++) fn_calls[i] = '{i + 1, 10 + 2 * i, 11 + 2 * i};
    fn_calls[4] = '{20};
  endfunction

  // Frames of the chain down to the innermost function, which is entered by
  // the frame at depth 5
  task automatic chain2_frames();
    quick = 1'b1;
    bpu_run("frames", 0, 4, 0);
    quick = 1'b0;
  endtask

  function automatic wh_ras_frame_t chain2_frame(input int depth);
    return frame_of(root_alloc + depth - 1, depth);
  endfunction

  // A restore while the walker waits before a climb. A climb point that is
  // not older than the restored pointer is dropped, and the frame under it
  // is never read.
  task automatic restore_case(input string what, input int offset, input bit dropped);
    wh_ras_frame_t point;
    chain2_frames();
    set_lookahead(2);
    predict(ret_of(4, 0), fn_entry[20], chain2_frame(5));
    compare({what, ", walk"});
    point = chain2_frame(4);
    restore(int'(point.alloc) + offset);
    if (dropped) begin
      forbidden_frame = chain2_frame(3);
      forbidden_valid = 1'b1;
      set_frame(point, ret_of(0, 1), fn_entry[10], chain2_frame(3));
    end
    predict(ret_of(3, 1), fn_entry[16], chain2_frame(4));
    compare({what, ", head predicted"});
    forbidden_valid = 1'b0;
  endtask

  // The first climb's read in the cycle of the restore. Its answer is
  // ignored when the climb point is dropped.
  task automatic restore_on_read_case(input string what, input int offset);
    int limit = 0;
    wh_ras_frame_t point;
    chain2_frames();
    point = chain2_frame(5);
    set_lookahead(DIST_MAX);
    watch_frame = chain2_frame(4);
    watch_valid = 1'b1;
    watch_hit = 1'b0;
    restore_alloc = int'(point.alloc) + offset;
    restore_on_read = 1'b1;
    climb_hold = 1'b1;
    predict(ret_of(4, 0), fn_entry[20], point);
    while (!watch_hit && limit < 200) begin
      @(negedge clk);
      limit++;
    end
    checks++;
    if (!watch_hit) fail({what, ": the climb point was never read"});
    restore_on_read = 1'b0;
    climb_hold = 1'b0;
    walker_run();
    watch_valid = 1'b0;
    compare(what);
  endtask

  // The restore comes with the predicted call or a cycle after it. The new
  // climb point is checked against it. Both come before any climb read is
  // answered, because the walker reads the caller's part first.
  task automatic restore_with_call_case(input string what, input int offset, input int delay);
    wh_ras_frame_t point;
    chain2_frames();
    point = chain2_frame(5);
    set_lookahead(1);
    call_requested = call_of(ret_of(4, 0), fn_entry[20], point);
    call_requested.ptr = wh_ftq_ptr_t'(next_ptr);
    next_ptr = (next_ptr + 3) % (1 << $bits(wh_ftq_ptr_t));
    restore_alloc = int'(point.alloc) + offset;
    restore_countdown = delay;
    climb_hold = 1'b1;
    call_request = 1'b1;
    cycles(delay + 3);
    climb_hold = 1'b0;
    walker_run();
    compare({what, ", walk"});
    predict(ret_of(3, 1), fn_entry[16], chain2_frame(4));
    compare({what, ", head predicted"});
  endtask

  task automatic test_restore();
    make_chain2();
    learn(0);
    restore_case("restore to the climb point's number", 0, 1'b1);
    restore_case("restore behind the climb point", -3, 1'b1);
    restore_case("restore ahead of the climb point", 1, 1'b0);
    restore_case("restore half the numbers ahead", 1 << (ALLOC_W - 1), 1'b0);
    restore_on_read_case("restore in the cycle of the climb read", 0);
    restore_on_read_case("restore ahead, in the cycle of the climb read", 2);
    for (int delay = 0; delay <= 1; delay++) begin
      restore_with_call_case(
          $sformatf("restore %0d cycles after the call to the caller's number", delay), 0, delay);
      restore_with_call_case(
          $sformatf("restore %0d cycles after the call ahead of the caller", delay), 1, delay);
    end
    set_lookahead(DIST_MAX);
  endtask

  // Walk numbers. The older walk's reads in flight and queued footprints
  // are dropped after a restart, a backend redirect, FENCE.I and a disable.
  // The I-cache takes nothing until the event, so at most the requests in
  // the request register survive a restart.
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
    chain2_frames();
    p_ready = 0;
    watch_frame = chain2_frame(4);
    watch_valid = 1'b1;
    watch_hit = 1'b0;
    predict(ret_of(4, 0), fn_entry[20], chain2_frame(5));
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
      NUM_RESTART: predict(ret_of(0, 0), fn_entry[1], chain2_frame(1));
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
    // taken effect before the waiting request leaves.
    cycles(4);
    p_ready = 100;
    compare(what);
  endtask

  task automatic test_numbers();
    make_chain2();
    learn(0);
    set_lookahead(DIST_MAX);
    for (int kind = NUM_RESTART; kind <= NUM_DISABLE; kind++) begin
      for (int trigger = -1; trigger <= 2; trigger++) begin
        number_case(number_event_e'(kind), trigger);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // CONTENTION
  // ---------------------------------------------------------------------------
  // The BPU predicts P's call of leaf A every sixth cycle, and each call
  // restarts the walker, which reads P's part every time. Meanwhile P is
  // learned again with a new line in A's footprint, which must be requested
  // within LEARN_BOUND cycles of P's return, while the walker goes on.
  localparam int unsigned WIDE_X = 5;  // the new line, past A's entry line

  longint unsigned wide_line;
  int wide_seen_at;
  bit loop_running;
  bit stray_line;
  longint unsigned allowed_lo[3];

  always @(posedge clk) begin
    if (loop_running && rst_n && cgp_valid && cgp_ready) begin
      for (int b = 0; b < 4; b++) begin
        wh_line_pair_req_t r;
        r = (b < 2) ? cgp_req : cgp_req_second;
        if (r.lines[b%2]) begin
          if (64'({r.pair, 1'(b % 2)}) == wide_line) begin
            if (wide_seen_at < 0) wide_seen_at <= cycle_count;
          end else if (!((64'({r.pair, 1'(b % 2)}) - allowed_lo[0] < 8)
                         || (64'({r.pair, 1'(b % 2)}) - allowed_lo[1] < 8)
                         || (64'({r.pair, 1'(b % 2)}) - allowed_lo[2] < 8))) begin
            stray_line <= 1'b1;
          end
        end
      end
    end
  end

  task automatic loop_predictions(input int n, input wh_ras_frame_t into_p, input int gap);
    for (int i = 0; i < n; i++) begin
      predict(ret_of(1, 0), fn_entry[2], into_p);
      cycles(gap);
    end
  endtask

  task automatic contention_case(input string what, input bit packed_blocks, input int gap);
    wh_ras_frame_t root;
    wh_ras_frame_t into_p;
    int first_seen;
    clear_program();
    fn_calls[0] = '{1};
    fn_calls[1] = '{2};
    fn_extra[2] = 8'h00;
    learn(0);
    set_lookahead(DIST_MAX);
    flush_all();
    cycles(2);
    root   = frame_of(next_alloc, 1);
    into_p = frame_of(next_alloc + 1, 2);
    next_alloc += 2;
    set_frame(root, DRIVER + 16, fn_entry[0], '0);
    set_frame(into_p, ret_of(0, 0), fn_entry[1], root);
    wide_line = line(fn_entry[2]) + WIDE_X;
    allowed_lo = '{line(fn_entry[2]), line(ret_of(1, 0)), line(ret_of(0, 0))};
    wide_seen_at = -1;
    stray_line = 1'b0;
    loop_running = 1'b1;
    model_enable = 1'b0;
    fork
      loop_predictions(200, into_p, gap);
      begin
        cycles(60);
        fn_extra[2] = 8'h1 << WIDE_X;
        mark_fn = 1;
        clear_learning();
        retire(DRIVER, 16, END_CALL, 12, fn_entry[0], 1'b0, packed_blocks);
        run_fn(0, DRIVER + 16, 0, packed_blocks);
        mark_fn = -1;
      end
    join
    first_seen   = seen.size();
    loop_running = 1'b0;
    model_enable = 1'b1;
    checks++;
    if (wide_seen_at < 0) begin
      fail($sformatf("%s: the relearned footprint was never requested", what));
    end else if (wide_seen_at - record_done_at > int'(LEARN_BOUND)) begin
      fail($sformatf(
           "%s: the relearned footprint was requested %0d cycles after P's return",
           what,
           wide_seen_at - record_done_at
           ));
    end
    checks++;
    if (stray_line) fail({what, ": a line outside the program's footprints was requested"});
    checks++;
    if (first_seen < 50) fail($sformatf("%s: only %0d requests in 200 restarts", what, first_seen));
    quiesce();
    seen.delete();
    want.delete();
    cycles(20);
    bpu_run({what, ", walked after learning"}, 0);
  endtask

  task automatic test_contention();
    contention_case("blocks with gaps", 1'b0, 5);
    contention_case("blocks back to back", 1'b1, 5);
    // The same call every third cycle, while the walk it started still runs
    contention_case("calls every third cycle", 1'b0, 2);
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
      "restart_parts": test_restart_parts();
      "descent": test_descent();
      "leaf": test_leaf();
      "missing": test_missing();
      "missing_restart": test_missing_restart();
      "ph_limit": test_ph_limit();
      "climb": test_climb();
      "redirect": test_redirect();
      "no_target": test_no_target();
      "indirect": test_indirect();
      "recursion": test_recursion();
      "many_calls": test_many_calls();
      "coret": test_coret();
      "empty": test_empty();
      "reach": test_reach();
      "relearn": test_relearn();
      "random": test_random();
      "pairs": test_pairs();
      "lookahead": test_lookahead();
      "overflow": test_overflow();
      "trail": test_trail();
      "drop": test_drop();
      "stall": test_stall();
      "reset": test_reset();
      "sweep": test_sweep();
      "victim": test_victim();
      "useful": test_useful();
      "restore": test_restore();
      "numbers": test_numbers();
      "contention": test_contention();
      "throttle": test_throttle();
      default: fail({"unknown test ", name});
    endcase
  endtask

  initial begin
    enable = 1'b1;
    fence_i = 1'b0;
    flush = '0;
    lookahead = 5'd8;
    call_pred_valid = 1'b0;
    call_pred = '0;
    restart = '0;
    ras_ckpt_valid = 1'b0;
    ras_ckpt = '0;
    ras_restore_alloc = '0;
    train_valid = 1'b0;
    train = '0;
    cgp_ev = '0;
    throttle_window = 16'd256;
    throttle_hi = 16'd192;
    throttle_lo = 16'd64;
    pf_cap_setting = 5'(CAP);
    void'($value$plusargs("errors_shown=%d", errors_shown));
    debug = $test$plusargs("debug");
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "table";
    end
    do_reset();
    run_test(test_name);
    cycles(10);
    $display("model walker: %0d visits, %0d parts read, %0d placeholders, %0d stack drops", visits,
             parts_read, placeholders, stack_drops);
    $display("model trail: %0d restarts, %0d later matches, %0d absorbed, at most %0d in a row",
             restarts, matches_behind_head, absorbed_total, most_absorbed);
    $display("model climbs: %0d frames climbed, %0d misses, %0d at the limit, %0d reads", climbed,
             climb_misses, climb_limits, frame_reads);
    $display("model learning: %0d parts written, %0d refused", writes, writes_refused);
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
  // PORT RULES
  // ---------------------------------------------------------------------------
  // An offered pair waits whole for the I-cache, unless a backend redirect,
  // FENCE.I or a disable empties the request register. A disable withdraws
  // the request in its own cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
      cgp_valid && !cgp_ready && !(flush.valid && flush.all) && !fence_i && enable
      |=> !enable || (cgp_valid && $stable(
      cgp_req
  )))
  else fail("an offered call-graph request changed or left before the I-cache took it");

  // A climb reads only a frame that exists.
  assert property (@(posedge clk) disable iff (!rst_n) ras_rd_valid |-> ras_rd_frame.valid)
  else fail("walker read of a frame link that names no frame");

  assert property (@(posedge clk) disable iff (!rst_n) train_ready)
  else fail("training port not ready");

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
  cover property (@(posedge clk) disable iff (!rst_n) cgp_valid && cgp_req.lines == 2'b11);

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
