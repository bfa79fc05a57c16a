// Return-stack streams with wrong paths, overrides and restarts, checked against a stack model at every prediction and restore.
module tb_ras;
  import wh_pkg::*;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int SLOTS = int'(CFG.ras_entries);
  localparam int SHADOW = int'(CFG.shadow_entries);
  localparam int ALLOC_W = $clog2(SLOTS) + 3;
  localparam int DEPTH_W = $clog2(SHADOW) + 2;
  localparam int BLOCK_LEN = 8;
  localparam int INST_OFF = 4;
  localparam int RANDOM_CYCLES = 40000;
  localparam int WALK_LIMIT = 48;
  localparam bit LARGE = CFG.ras_entries == WH_CFG_LARGE.ras_entries;
  localparam int UNWIND_MISS_MAX = 2;  // test plan, returns after an unwind
  localparam int WALK_FRAMES = LARGE ? 16 : 8;  // committed frames found under each top

  typedef logic [VA_W-1:0] addr_t;
  typedef addr_t stack_t[$];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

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
  wh_err_t err;
  logic ev_mismatch;
  logic walk_rd_valid;
  wh_ras_frame_t walk_rd_frame;
  logic walk_rsp_valid;
  wh_ras_frame_rsp_t walk_rsp;
  logic walk_restore_valid;
  logic [RAS_FRAME_ALLOC_W-1:0] walk_restore_alloc;
  logic call_rd_valid;
  wh_ras_frame_t call_rd_frame;
  wh_ras_frame_rsp_t call_rsp;

  wh_ras #(
      .CFG(CFG)
  ) dut (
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
  // MODEL
  // ---------------------------------------------------------------------------
  // The stack model is a list of return addresses, top last. Every block
  // keeps the stack ahead of it, so a restore is compared with the stack
  // before any speculation past the block.
  class block_c;
    int seq;
    stack_t pre;
    wh_ras_ckpt_t ckpt;
    wh_ras_op_e pred_op;
    wh_ras_op_e op;
    addr_t start;
    addr_t target;
    addr_t pred_target;  // callee the BPU predicts for a call
    bit right;
    bit mispredicted;
    bit resolved;
    bit ovr_planned;
    int born;
  endclass

  block_c blocks[$];
  wh_train_t train_q[$];
  block_c train_blocks[$];  // blocks of the records in train_q
  stack_t committed;  // committed stack of a well-formed program
  int committed_floor;  // entries below this depth were overwritten
  bit check_committed;
  stack_t spec;
  bit on_wrong;
  int cycle_count;
  int seq_count;
  int errors;
  addr_t next_addr;

  // Call target of every frame, by its return address. Return addresses are
  // never reused, so the latest push of an address gives its frame's target.
  addr_t target_of[addr_t];
  int n_targets_checked;

  // Stimulus knobs
  int p_p1;
  int p_call;
  int p_ret;
  int p_coret;
  int p_mis;
  int p_ovr;
  int p_commit_restart;
  int p_target_mis;
  int p_train_gap;
  int retire_lat;
  bit hold_retire;
  bit hold_train;
  bit allow_restart;

  // Statistics
  int n_p1;
  int n_pops;
  int n_pops_predicted;
  int n_mis;
  int n_ovr;
  int n_commit_restart;
  int n_walks;
  int n_walk_entries;
  int n_walk_lost;
  int n_errs_logged;
  int n_train_stall;
  int n_full;  // pushes with every slot holding a call in flight
  int n_held;  // P1 cycles of a pushing block held for a full stack
  bit p1_target;  // the next P1 block is a redirect's target
  int n_lost_tops;  // cycles whose top is not compared, its call having lost its slot
  int n_target_mis;
  bit count_misses;
  int n_return_misses;  // right-path returns whose predicted top is not the model's

  bit trace;

  // Stop at the hundredth error, because a check that fails every cycle
  // would otherwise run the test to the time limit.
  function automatic void fail(string msg);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle_count, msg);
    if (errors >= 100) begin
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  endfunction

  function automatic addr_t fresh_addr();
    next_addr = next_addr + addr_t'(64);
    return next_addr;
  endfunction

  function automatic wh_cfi_e kind_of(wh_ras_op_e op);
    case (op)
      RAS_PUSH: return CFI_CALL;
      RAS_POP: return CFI_RET;
      RAS_POP_PUSH: return CFI_CORET;
      default: return CFI_BRANCH;
    endcase
  endfunction

  function automatic void apply_op(ref stack_t s, input wh_ras_op_e op, input addr_t push_addr);
    if ((op == RAS_POP || op == RAS_POP_PUSH) && s.size() > 0) begin
      void'(s.pop_back());
    end
    if (op == RAS_PUSH || op == RAS_POP_PUSH) begin
      s.push_back(push_addr);
    end
  endfunction

  function automatic addr_t push_addr_of(block_c b);
    return b.start + addr_t'(BLOCK_LEN);
  endfunction

  function automatic bit pushes(wh_ras_op_e op);
    return op == RAS_PUSH || op == RAS_POP_PUSH;
  endfunction

  function automatic addr_t expected_target(addr_t ret_addr);
    return target_of.exists(ret_addr) ? target_of[ret_addr] : '0;
  endfunction

  // Call number of every call in flight, by its return address, as the
  // stack takes it. Pushes are recorded ahead of the edge that writes the
  // slot, and a call leaves the list when the stack sees its commit, because
  // numbers wrap.
  typedef logic [ALLOC_W-1:0] alloc_t;
  alloc_t alloc_of[addr_t];
  addr_t addr_of[alloc_t];
  alloc_t commit_before;

  function automatic void record_pushes();
    if (dut.eff_push) begin
      alloc_of[dut.eff_addr] = dut.base.next_alloc;
      addr_of[dut.base.next_alloc] = dut.eff_addr;
    end
    if (dut.act_push) begin
      alloc_of[act.ret_addr] = dut.out.next_alloc;
      addr_of[dut.out.next_alloc] = act.ret_addr;
    end
    commit_before = dut.commit_alloc_q;
  endfunction

  function automatic void record_commit();
    if (dut.commit_alloc_q != commit_before && addr_of.exists(commit_before)) begin
      alloc_of.delete(addr_of[commit_before]);
      addr_of.delete(commit_before);
    end
  endfunction

  function automatic int calls_in_flight();
    return int'(alloc_t'(dut.out.next_alloc - dut.commit_alloc_q));
  endfunction

  // Some call in flight below next_alloc has lost its slot.
  function automatic bit any_lost(alloc_t next_alloc);
    if (alloc_t'(next_alloc - dut.commit_alloc_q) >= alloc_t'(1 << (ALLOC_W - 1))) return 0;
    for (alloc_t a = dut.commit_alloc_q; a != next_alloc; a++) begin
      if (dut.slot_alloc_q[a%SLOTS] != a) return 1;
    end
    return 0;
  endfunction

  // A call in flight whose slot a younger push took is lost. The stack then
  // predicts nothing or a wrong address for it, and for the calls below it
  // until it commits, so the model's top is not compared while the stack
  // does not name it by its own slot.
  function automatic bit top_lost();
    alloc_t a;
    if (spec.size() == 0 || !alloc_of.exists(spec[$])) return 0;
    a = alloc_of[spec[$]];
    if (alloc_t'(a - dut.commit_alloc_q) >= alloc_t'(dut.out.next_alloc - dut.commit_alloc_q)) begin
      return 0;
    end
    if (dut.slot_alloc_q[a%SLOTS] == a && dut.out.top.alloc == a) return 0;
    return any_lost(dut.out.next_alloc);
  endfunction

  // Training record of a retired block, formed as the FTQ forms it
  function automatic wh_train_t record_of(block_c b);
    wh_train_t t;
    t = '0;
    t.start = b.start;
    t.len = BLOCK_OFF_W'(BLOCK_LEN);
    t.pred.start = b.start;
    t.pred.len = BLOCK_OFF_W'(BLOCK_LEN);
    t.pred.cfi_off = BLOCK_OFF_W'(INST_OFF);
    if (b.resolved) begin
      t.mispredict = 1'b1;
      t.mis_off = BLOCK_OFF_W'(INST_OFF);
      t.mis_cfi = kind_of(b.op);
      t.mis_len = 4'(BLOCK_LEN - INST_OFF);
      t.mis_taken = b.op != RAS_NONE;
      t.mis_target = b.target;
      t.pred.taken = $urandom_range(1, 0);
      t.pred.cfi_kind = wh_cfi_e'($urandom_range(7, 0));
      t.pred.target = addr_t'({$urandom(), $urandom()});
    end else begin
      t.pred.taken = b.op != RAS_NONE || $urandom_range(1, 0) == 1;
      t.pred.cfi_kind = b.op == RAS_NONE ? CFI_JUMP : kind_of(b.op);
      t.pred.target = b.target;
    end
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // RESTORED STACK
  // ---------------------------------------------------------------------------
  // Follows the links of a checkpoint through the slots and the shadow RAM
  // and compares every entry reachable in the shadow window with the model.
  function automatic void walk_check(wh_ras_ckpt_t c, stack_t model, string what);
    logic [ALLOC_W-1:0] alloc;
    logic [DEPTH_W-1:0] depth;
    logic [ALLOC_W-1:0] next_alloc;
    logic [ALLOC_W-1:0] commit_alloc;
    logic [ALLOC_W+DEPTH_W-1:0] link;
    logic [DEPTH_W-1:0] own;
    logic [DEPTH_W-1:0] below_top;
    logic [4*VA_W-1:0] word;
    addr_t got;
    int n;
    bit below_live;
    {alloc, depth, next_alloc} = c.state[2*ALLOC_W+DEPTH_W-1:0];
    commit_alloc = dut.commit_alloc_q;
    n_walks++;
    for (int i = 0; i < model.size() && i < WALK_LIMIT; i++) begin
      if (ALLOC_W'(alloc - commit_alloc) < ALLOC_W'(next_alloc - commit_alloc)) begin
        // A restart's call past a full stack takes the oldest slot.
        if (dut.slot_alloc_q[alloc%SLOTS] != alloc) begin
          n_walk_lost++;
          break;
        end
        got = dut.slot_addr_q[alloc%SLOTS];
        link = dut.slot_link_q[alloc%SLOTS];
        {alloc, depth} = link;
      end else begin
        n = model.size() - 1 - i;
        below_live = alloc_of.exists(model[n]) &&
            ALLOC_W'(alloc_of[model[n]] - commit_alloc) < ALLOC_W'(next_alloc - commit_alloc);
        if (below_live) begin
          // The call below a lost one is taken for a committed call.
          if (!any_lost(next_alloc)) fail($sformatf("%s: call in flight read as committed", what));
          n_walk_lost++;
          break;
        end
        own = depth - dut.sh_offset;
        below_top = dut.sh_depth - own;
        if (32'(below_top) >= 32'(dut.sh_count)) break;
        if (dut.sh_unsynced && below_top >= dut.sh_depth - dut.sh_floor) break;
        word  = dut.u_shadow.u_ram.g_store.mem[(int'(own)%SHADOW)/4];
        got   = word[(int'(own)%4)*VA_W+:VA_W];
        alloc = commit_alloc - 1'b1;
        depth = depth - 1'b1;
      end
      n = model.size() - 1 - i;
      n_walk_entries++;
      if (got !== model[n]) begin
        fail($sformatf(
             "%s: restored entry %0d below the top is %h, model %h", what, i, got, model[n]));
        break;
      end
    end
  endfunction

  // The shadow stack against the committed model, while no update is queued
  function automatic void committed_check();
    logic [DEPTH_W-1:0] d;
    logic [4*VA_W-1:0] word;
    addr_t got;
    int n;
    if (32'(dut.sh_depth) != committed.size() % (1 << DEPTH_W)) begin
      fail($sformatf("committed depth %0d, model %0d", dut.sh_depth, committed.size()));
      check_committed = 0;
      return;
    end
    n = committed.size() - committed_floor;
    if (32'(dut.sh_count) != n) begin
      fail($sformatf("committed window %0d, model %0d", dut.sh_count, n));
      check_committed = 0;
      return;
    end
    for (int i = 0; i < 4 && i < n; i++) begin
      d = dut.sh_depth - DEPTH_W'(i);
      word = dut.u_shadow.u_ram.g_store.mem[(int'(d)%SHADOW)/4];
      got = word[(int'(d)%4)*VA_W+:VA_W];
      if (got !== committed[committed.size()-1-i]) begin
        fail($sformatf(
             "committed entry %0d below the top is %h, model %h",
             i,
             got,
             committed[committed.size()-1-i]
             ));
        check_committed = 0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // SHADOW READS
  // ---------------------------------------------------------------------------
  // Outside a search the shadow RAM is read only for a word that is neither
  // held nor on its way, so an idle stack leaves the RAM idle.
  int n_shadow_reads;

  always @(negedge clk) begin
    if (rst_n && dut.u_shadow.ram_re) begin
      n_shadow_reads++;
      if (!dut.u_shadow.searching) begin
        for (int h = 0; h < 8; h++) begin
          if (dut.u_shadow.held_valid_q[h] && dut.u_shadow.held_tag_q[h] == dut.u_shadow.ram_raddr)
          begin
            fail($sformatf("shadow word %0d read while held", dut.u_shadow.ram_raddr));
          end
        end
        if (dut.u_shadow.rd_valid_q && dut.u_shadow.rd_word_q == dut.u_shadow.ram_raddr) begin
          fail($sformatf("shadow word %0d read while on its way", dut.u_shadow.ram_raddr));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ONE CYCLE
  // ---------------------------------------------------------------------------
  // Requests for the cycle, set by the random driver or a directed test
  bit req_p1;
  wh_ras_op_e req_op;  // actual kind of the block
  wh_ras_op_e req_pred_op;  // kind the BPU predicts
  addr_t req_target;
  bit req_target_top;  // a return to the top of the model stack at P1
  bit req_target_wrong;  // a call predicted with another callee
  bit req_ovr_planned;
  bit req_wrong;  // block of a wrong path, random kind
  int req_mis_restart;  // block number, or -1
  bit req_early;  // the restart is an early redirect of either delivery path
  int req_commit_restart;  // block number, or -1
  bit must_predict;  // a return issued in this cycle must be predicted
  bit must_predict_all;  // even one whose call lost its slot
  bit must_have_top;  // the stack ahead of P1 must predict its top
  bit must_not_predict;
  bit must_be_lost;  // and must mark its top lost, so that the BTB's target is not taken
  bit check_top;  // off while the model runs ahead of a resynchronization
  wh_ras_op_e req_wrong_op;
  bit req_wrong_op_set;
  bit req_rd;  // a frame read on the walker port
  wh_ras_frame_t req_rd_frame;

  // Walker port answers and restores as seen in the current cycle
  bit rd_last;
  bit rsp_seen_valid;
  wh_ras_frame_rsp_t rsp_seen;
  bit restore_seen;
  logic [ALLOC_W-1:0] restore_seen_alloc;
  wh_ras_ckpt_t ovr_saved;  // checkpoint of the override of the last cycle
  int n_frame_reads;
  int n_restores_checked;

  // Random reads of the top frame. The answer describes the stack at the
  // start of the request cycle, before that cycle's own push or pop.
  int p_top_read;
  stack_t spec_start;
  addr_t spec_start_target;
  bit top_expect;
  addr_t top_expect_addr;
  addr_t top_expect_target;
  int n_top_reads;
  int n_top_found;

  bit rd_pending;
  bit ovr_pending;  // the override of the last cycle shows in this one
  bit walk_pending;
  wh_ras_ckpt_t walk_ckpt;
  stack_t walk_model;
  block_c rd_block;
  bit p1_done;

  // Caller frame of a call, read in the cycle after its P1 and answered in
  // the next. Stage 0 is the read of this cycle, stage 1 the one before.
  typedef struct {
    bit valid;
    wh_ras_frame_t frame;
    addr_t ret_addr;
    addr_t target;
    bit must_find;
    bit must_not_find;
    bit disturbed;  // a restore in the read cycle or the next
  } caller_read_t;
  caller_read_t caller_next;  // set at P1 for the next cycle
  caller_read_t caller_rd[2];
  bit caller_must_find;
  bit caller_must_not_find;
  int n_caller_checked;
  int n_caller_found;

  function automatic int find_block(int seq);
    foreach (blocks[i]) begin
      if (blocks[i].seq == seq) return i;
    end
    return -1;
  endfunction

  // Kind the BPU predicts for the right-path block requested in this cycle
  function automatic wh_ras_op_e right_pred_op();
    wh_ras_op_e op;
    op = req_op;
    if (req_target_top && (req_op == RAS_POP || req_op == RAS_POP_PUSH) && spec.size() == 0) begin
      op = RAS_NONE;
    end
    return req_pred_op == req_op ? op : req_pred_op;
  endfunction

  task automatic tick_body();
    int k;
    block_c b;
    bit restart_now;
    bit ovr_now;
    bit ovr_last;
    bit bypass;
    bit top_was_lost;
    bit p1_room;
    bit p1_held;
    wh_ras_op_e wrong_op;
    wh_ras_op_e p1_op;
    p1_done = 0;

    // Inputs of this cycle
    @(negedge clk);
    cycle_count++;
    spec_start = spec;
    spec_start_target = spec.size() > 0 ? expected_target(spec[$]) : '0;
    restart = '0;
    ovr_valid = 1'b0;
    ovr_ckpt = '0;
    ovr_act = '0;
    act_valid = 1'b0;
    act = '0;
    ckpt_rd_valid = 1'b0;
    ckpt_rd = '0;
    walk_rd_valid = req_rd;
    walk_rd_frame = req_rd ? req_rd_frame : '0;
    caller_rd[1] = caller_rd[0];
    caller_rd[0] = caller_next;
    caller_next.valid = 0;
    call_rd_valid = caller_rd[0].valid;
    call_rd_frame = caller_rd[0].valid ? caller_rd[0].frame : '0;
    restart_now = 0;
    ovr_now = 0;
    bypass = rd_pending;
    ovr_last = ovr_pending;
    ovr_pending = 0;

    if (rd_pending) begin
      ckpt_rd_valid = rd_block != null;
      if (rd_block != null) ckpt_rd = rd_block.ckpt;
      rd_pending = 0;
    end

    // Restarts
    if (!bypass && req_commit_restart >= 0) begin
      k = find_block(req_commit_restart);
      b = blocks[k];
      restart.valid = 1'b1;
      restart.src = FL_BACKEND;
      restart.ptr = wh_ftq_ptr_t'(b.seq);
      restart.commit_time = 1'b1;
      restart.off = '0;
      restart.cfi = CFI_NONE;
      restart.pc = b.start;
      restart.inst_pc = b.start;
      spec = b.pre;
      on_wrong = 0;
      rd_pending = 1;
      rd_block = b;
      // An empty slice is written out, since q[0:-1] is not read alike by
      // every simulator.
      if (k == 0) blocks.delete();
      else blocks = blocks[0:k-1];
      restart_now = 1;
      n_commit_restart++;
    end else if (!bypass && req_mis_restart >= 0) begin
      k = find_block(req_mis_restart);
      b = blocks[k];
      restart.valid = 1'b1;
      restart.src = req_early ? FL_PREDECODE : FL_BACKEND;
      restart.ptr = wh_ftq_ptr_t'(b.seq);
      restart.commit_time = 1'b0;
      restart.off = BLOCK_OFF_W'(INST_OFF);
      restart.cfi = kind_of(b.op);
      restart.taken = b.op != RAS_NONE;
      restart.len = 4'd4;
      // Recovery leaves inst_pc at zero on a backend restart.
      restart.inst_pc = req_early ? b.start + addr_t'(INST_OFF) : '0;
      restart.pc = b.target;
      spec = b.pre;
      apply_op(spec, b.op, push_addr_of(b));
      if (pushes(b.op)) target_of[push_addr_of(b)] = b.target;
      on_wrong = 0;
      b.mispredicted = 0;
      b.resolved = 1;
      b.pred_op = b.op;
      rd_pending = 1;
      rd_block = b;
      blocks = blocks[0:k];
      restart_now = 1;
      n_mis++;
    end

    // Override of the block written in the last cycle
    if (!restart_now && !bypass && blocks.size() > 0 &&
        blocks[$].ovr_planned && blocks[$].born == cycle_count - 1) begin
      b = blocks[$];
      ovr_valid = 1'b1;
      ovr_ckpt = b.ckpt;
      ovr_saved = b.ckpt;
      ovr_act.op = b.op;
      ovr_act.ret_addr = push_addr_of(b);
      ovr_act.target = b.target;
      spec = b.pre;
      apply_op(spec, b.op, push_addr_of(b));
      if (pushes(b.op)) target_of[push_addr_of(b)] = b.target;
      b.pred_op = b.op;
      b.ovr_planned = 0;
      ovr_now = 1;
      ovr_pending = 1;
      n_ovr++;
    end

    // An override that a restart preempted turns into a mispredict.
    if (!ovr_now && blocks.size() > 0 && blocks[$].ovr_planned &&
        blocks[$].born < cycle_count - 1) begin
      blocks[$].ovr_planned = 0;
      blocks[$].mispredicted = 1;
      on_wrong = 1;
    end

    // Training
    train_valid = !hold_train && train_q.size() > 0 && ($urandom_range(99, 0) >= p_train_gap);
    train = train_q.size() > 0 ? train_q[0] : '0;

    #1;
    walker_port_check(bypass, ovr_last, restart_now);
    if (restart_now || ovr_now || bypass || ovr_last) begin
      caller_rd[0].disturbed = 1;
      caller_rd[1].disturbed = 1;
    end
    caller_check(caller_rd[1]);
    top_read(bypass || ovr_last);
    rd_last = req_rd;
    if (req_rd) n_frame_reads++;

    // Stack ahead of the P1 block. The return stack takes an override in
    // the next cycle, and the BPU writes no P1 block in between.
    // A top whose call lost its slot predicts nothing, and never a wrong
    // address.
    if (check_top && ckpt.top_valid && !restart_now && !ovr_now && top_lost()) n_lost_tops++;
    if (check_top && must_have_top && !ckpt.top_valid && !restart_now && !ovr_now) begin
      fail("the stack ahead of P1 predicts nothing");
    end
    if (ckpt.top_lost && (ckpt.top_valid || !ras_en)) begin
      fail($sformatf("top marked lost with top_valid %b, RAS_EN %b", ckpt.top_valid, ras_en));
    end
    if (check_top && ckpt.top_valid && !restart_now && !ovr_now) begin
      if (spec.size() == 0) begin
        fail($sformatf("top %h predicted from an empty model stack", ckpt.top_addr));
      end else if (ckpt.top_addr !== spec[$]) begin
        fail($sformatf("top %h, model %h", ckpt.top_addr, spec[$]));
      end
    end
    // Restored stacks are walked after the edge that writes their slots.
    walk_pending = bypass || (ovr_last && !restart_now);
    walk_ckpt = ckpt;
    walk_model = spec;

    // P1, while the FTQ has room
    // The FTQ keeps retired blocks until their records are taken. A block
    // that pushes waits while every slot holds a call in flight, unless it
    // is the first block after a restart or override.
    p1_room = blocks.size() + train_q.size() < int'(CFG.ftq_entries);
    wrong_op = req_wrong_op_set ? req_wrong_op : wh_ras_op_e'($urandom_range(3, 0));
    p1_op = (!on_wrong && !req_wrong) ? right_pred_op() : wrong_op;
    p1_held = pushes(p1_op) && full && !p1_target;
    if (!restart_now && !ovr_now && req_p1 && p1_room && p1_held) n_held++;
    if (!restart_now && !ovr_now && req_p1 && p1_room && !p1_held) begin
      b = new();
      b.seq = seq_count;
      b.pre = spec;
      b.ckpt = ckpt;
      b.right = !on_wrong && !req_wrong;
      b.born = cycle_count;
      b.ovr_planned = 0;
      b.resolved = 0;
      if (b.right) begin
        b.op = req_op;
        b.pred_op = req_pred_op;
        // An override in this cycle may have changed the top.
        if (req_target_top && (req_op == RAS_POP || req_op == RAS_POP_PUSH)) begin
          if (spec.size() == 0) b.op = RAS_NONE;
          else req_target = spec[$];
        end
        if (req_pred_op == req_op) b.pred_op = b.op;
        b.target = req_target;
        b.pred_target = b.target;
        // A call predicted with another callee is repaired like a wrong kind.
        if (req_target_wrong && b.op == RAS_PUSH && b.pred_op == RAS_PUSH) begin
          b.pred_target = fresh_addr();
        end
        b.mispredicted = (b.pred_op != b.op || b.pred_target != b.target) && !req_ovr_planned;
        b.ovr_planned  = req_ovr_planned && (b.pred_op != b.op || b.pred_target != b.target);
      end else begin
        b.op = wrong_op;
        b.pred_op = b.op;
        b.target = fresh_addr();
        b.pred_target = b.target;
        b.mispredicted = 0;
      end
      b.start = fresh_addr() - addr_t'(BLOCK_LEN);
      // The BPU keeps the block start in the checkpoint it stores.
      b.ckpt.start = b.start;
      top_was_lost = top_lost();
      if (b.pred_op != p1_op) fail("P1 block kind differs from the one its hold was decided on");
      if (pushes(b.pred_op) && calls_in_flight() >= SLOTS) n_full++;
      if (pushes(b.pred_op) && !p1_target && alloc_t'(dut.slot_alloc_q[dut.out.next_alloc%SLOTS] -
          dut.commit_alloc_q) < alloc_t'(calls_in_flight())) begin
        fail("a block that is no redirect's target took the slot of a call in flight");
      end
      act_valid = 1'b1;
      act.op = b.pred_op;
      act.ret_addr = push_addr_of(b);
      act.target = b.pred_target;
      if (b.op == RAS_POP && b.right) begin
        n_pops++;
        if (count_misses && (!ckpt.top_valid || ckpt.top_addr !== b.target)) n_return_misses++;
        if (ckpt.top_valid) n_pops_predicted++;
        else if (must_predict_all || (must_predict && !top_was_lost)) begin
          fail("return not predicted");
        end
        if (ckpt.top_valid && must_not_predict) fail("return predicted");
        if (!ckpt.top_lost && must_be_lost) fail("return of a lost frame not marked lost");
      end
      apply_op(spec, b.pred_op, push_addr_of(b));
      if (check_top && b.pred_op == RAS_PUSH && top_frame().valid && b.pre.size() > 0) begin
        caller_next.valid = 1;
        caller_next.frame = top_frame();
        caller_next.ret_addr = b.pre[$];
        caller_next.target = expected_target(b.pre[$]);
        caller_next.must_find = caller_must_find;
        caller_next.must_not_find = caller_must_not_find;
        caller_next.disturbed = top_was_lost;
      end
      if (pushes(b.pred_op)) target_of[push_addr_of(b)] = b.pred_target;
      if (b.pred_target != b.target) n_target_mis++;
      if (b.mispredicted) on_wrong = 1;
      blocks.push_back(b);
      seq_count++;
      n_p1++;
      p1_done = 1;
      p1_target = 0;
    end
    if (restart_now || ovr_now) p1_target = 1;

    if (trace) begin
      $display(
          "%0d: rs %0d/%0d ovr %0d act %0d op %0d ret %h top %0d %h model %0d %h st %h flight %0d tv %0d tr %0d",
          cycle_count, restart.valid, restart.commit_time, ovr_valid, act_valid, act.op,
          act.ret_addr, ckpt.top_valid, ckpt.top_addr, spec.size(), spec.size() > 0 ? spec[$] : '0,
          ckpt.state[31:0], calls_in_flight(), train_valid, train_ready);
    end
    #1;
    record_pushes();
    @(posedge clk);
    #1;
    record_commit();
    if (walk_pending) begin
      walk_check(walk_ckpt, walk_model, bypass ? "restart" : "override");
    end
    if (check_committed && !dut.u_shadow.c1_valid_q) committed_check();
    if (train_valid && train_ready) begin
      void'(train_q.pop_front());
      b = train_blocks.pop_front();
      apply_op(committed, b.op, push_addr_of(b));
      if (committed.size() < committed_floor) committed_floor = committed.size();
      if (committed.size() - SHADOW > committed_floor) committed_floor = committed.size() - SHADOW;
      if (trace)
        $display(
            "   train seq %0d op %0d mis %0d push %h", b.seq, b.op, b.resolved, push_addr_of(b)
        );
    end else if (train_valid) begin
      n_train_stall++;
    end
    if (err.valid) begin
      n_errs_logged++;
      if (err.kind != ERR_SHADOW_MISMATCH) fail("wrong error kind");
      if (!ev_mismatch) fail("mismatch logged without its event");
    end else if (ev_mismatch) begin
      fail("mismatch event without a log record");
    end

    // Retire the oldest block when resolved and old enough
    if (!hold_retire && blocks.size() > 0 && blocks[0].right && !blocks[0].mispredicted &&
        !blocks[0].ovr_planned && cycle_count - blocks[0].born >= retire_lat) begin
      train_q.push_back(record_of(blocks[0]));
      train_blocks.push_back(blocks.pop_front());
    end
  endtask

  // Every step runs the cycle in this one process. Verilator inlines a task
  // at each of its calls, and the cycle inlined at every directed step would
  // make a C++ file too large to compile.
  bit tick_req = 0;

  always begin
    wait (tick_req);
    tick_body();
    tick_req = 0;
  end

  task automatic tick();
    tick_req = 1;
    wait (!tick_req);
  endtask

  task automatic clear_requests();
    req_p1 = 0;
    req_wrong = 0;
    req_wrong_op_set = 0;
    req_wrong_op = RAS_NONE;
    req_ovr_planned = 0;
    req_mis_restart = -1;
    req_early = 0;
    req_commit_restart = -1;
    req_op = RAS_NONE;
    req_pred_op = RAS_NONE;
    req_target = '0;
    req_target_top = 0;
    req_target_wrong = 0;
    req_rd = 0;
    req_rd_frame = '0;
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM DRIVER
  // ---------------------------------------------------------------------------
  // The program is well formed on the right path: a return goes to the top
  // of the model stack, so no mismatch may be logged.
  task automatic random_cycle();
    int r;
    int m;
    clear_requests();

    // A mispredicted block is resolved a few cycles after its P1.
    m = -1;
    foreach (blocks[i]) begin
      if (m < 0 && blocks[i].right && blocks[i].mispredicted) m = i;
    end
    if (allow_restart && m >= 0 && cycle_count - blocks[m].born > 2 && $urandom_range(
            7, 0
        ) == 0) begin
      req_mis_restart = blocks[m].seq;
      req_early = $urandom_range(1, 0) == 1;
    end else if (allow_restart && blocks.size() > 0 && $urandom_range(
            999, 0
        ) < p_commit_restart) begin
      req_commit_restart = blocks[0].seq;
    end

    req_p1 = $urandom_range(99, 0) < p_p1;
    r = $urandom_range(99, 0);
    if (spec.size() > 0 && !on_wrong && r < p_ret) begin
      req_op = RAS_POP;
      req_target = spec[$];
    end else if (spec.size() > 0 && !on_wrong && r < p_ret + p_coret) begin
      req_op = RAS_POP_PUSH;
      req_target = spec[$];
    end else if (r < p_ret + p_coret + p_call) begin
      req_op = RAS_PUSH;
      req_target = fresh_addr();
    end else begin
      req_op = RAS_NONE;
      req_target = fresh_addr();
    end
    req_pred_op = req_op;
    req_target_top = 1;
    if (req_op == RAS_PUSH && $urandom_range(99, 0) < p_target_mis) begin
      req_target_wrong = 1;
      req_ovr_planned  = $urandom_range(99, 0) < p_ovr;
    end else if ($urandom_range(99, 0) < p_mis) begin
      req_pred_op = wh_ras_op_e'($urandom_range(3, 0));
      req_ovr_planned = $urandom_range(99, 0) < p_ovr;
    end
  endtask

  // Retirement pauses now and then, so that calls pile up to a full stack.
  task automatic run_random(int cycles);
    int call_share;
    int ret_share;
    call_share = p_call;
    ret_share  = p_ret;
    for (int c = 0; c < cycles; c++) begin
      hold_retire = (c % 2000) >= 1700;
      p_call = hold_retire ? 85 : call_share;
      p_ret = hold_retire ? 5 : ret_share;
      random_cycle();
      tick();
    end
    p_call = call_share;
    p_ret  = ret_share;
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED STEPS
  // ---------------------------------------------------------------------------
  // A block that waits this long is held for good.
  task automatic retry_check(ref int tries);
    tries++;
    if (tries > 2000) begin
      fail($sformatf("a block was held for 2,000 cycles, %0d calls in flight", calls_in_flight()));
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  endtask

  // One right-path block, retried while the stack is full or the FTQ has no
  // room
  task automatic block(wh_ras_op_e op, wh_ras_op_e pred_op, addr_t target = '0,
                       bit target_wrong = 0, bit ovr_planned = 0);
    int tries;
    tries = 0;
    do begin
      retry_check(tries);
      clear_requests();
      req_p1 = 1;
      req_op = op;
      req_pred_op = pred_op;
      req_target = target;
      req_target_top = target == '0;
      req_target_wrong = target_wrong;
      req_ovr_planned = ovr_planned;
      tick();
    end while (!p1_done);
  endtask

  task automatic call();
    block(RAS_PUSH, RAS_PUSH, fresh_addr());
  endtask

  // A return to the top of the model stack, or to the given target
  task automatic ret(addr_t target = '0);
    block(RAS_POP, RAS_POP, target);
  endtask

  task automatic wrong_block(wh_ras_op_e op);
    int tries;
    tries = 0;
    do begin
      retry_check(tries);
      clear_requests();
      req_p1 = 1;
      req_wrong = 1;
      req_wrong_op_set = 1;
      req_wrong_op = op;
      tick();
    end while (!p1_done);
  endtask

  task automatic idle(int n);
    for (int i = 0; i < n; i++) begin
      clear_requests();
      tick();
    end
  endtask

  task automatic drain();
    int guard;
    int m;
    guard = 0;
    while ((blocks.size() > 0 || train_q.size() > 0) && guard < 20000) begin
      m = -1;
      foreach (blocks[i]) begin
        if (m < 0 && blocks[i].right && blocks[i].mispredicted) m = i;
      end
      if (m >= 0 && !rd_pending) mis_restart(blocks[m].seq);
      else idle(1);
      guard++;
    end
    idle(8);
    if (blocks.size() > 0 || train_q.size() > 0) fail("stream did not drain");
  endtask

  task automatic mis_restart(int seq);
    clear_requests();
    req_mis_restart = seq;
    tick();
  endtask

  task automatic early_restart(int seq);
    clear_requests();
    req_mis_restart = seq;
    req_early = 1;
    tick();
  endtask

  task automatic commit_restart(int seq);
    clear_requests();
    req_commit_restart = seq;
    tick();
  endtask

  task automatic expect_top(addr_t value, string what);
    if (!ckpt.top_valid) fail($sformatf("%s: nothing predicted, %h expected", what, value));
    else if (ckpt.top_addr !== value) begin
      fail($sformatf("%s: %h predicted, %h expected", what, ckpt.top_addr, value));
    end
  endtask

  // ---------------------------------------------------------------------------
  // WALKER PORT
  // ---------------------------------------------------------------------------
  // Every cycle: an answer exactly for a request of the cycle before, and a
  // restore exactly in the cycle a checkpoint is restored, carrying the next
  // allocation number of the restored state.
  function automatic void walker_port_check(bit bypass, bit ovr_last, bit restart_now);
    bit expect_restore;
    bit known;
    logic [ALLOC_W-1:0] expect_alloc;
    rsp_seen_valid = walk_rsp_valid;
    rsp_seen = walk_rsp;
    if (walk_rsp_valid !== rd_last) begin
      fail($sformatf(
           "walker answer valid %b, a read in the cycle before %b", walk_rsp_valid, rd_last));
    end
    known = 1;
    expect_restore = 0;
    expect_alloc = '0;
    if (bypass && rd_block != null) begin
      expect_restore = 1;
      expect_alloc   = rd_block.ckpt.state[ALLOC_W-1:0];
    end else if (ovr_last && !restart_now) begin
      expect_restore = 1;
      expect_alloc   = ovr_saved.state[ALLOC_W-1:0];
    end else if (ovr_last || bypass) begin
      known = 0;
    end
    restore_seen = walk_restore_valid;
    restore_seen_alloc = walk_restore_alloc[ALLOC_W-1:0];
    if (!known) return;
    if (walk_restore_valid !== expect_restore) begin
      fail($sformatf(
           "walk_restore_valid %b, a restore in this cycle %b", walk_restore_valid, expect_restore
           ));
    end else if (expect_restore) begin
      n_restores_checked++;
      if (walk_restore_alloc !== RAS_FRAME_ALLOC_W'(expect_alloc)) begin
        fail($sformatf(
             "walk_restore_alloc %0d, the restored state's next number %0d",
             walk_restore_alloc,
             expect_alloc
             ));
      end
    end
  endfunction

  // Caller frame answer of a call, against the stack ahead of the call
  function automatic void caller_check(caller_read_t r);
    if (!r.valid || r.disturbed) return;
    n_caller_checked++;
    if (!call_rsp.found) begin
      if (r.must_find) begin
        fail($sformatf(
             "caller frame (alloc %0d, depth %0d) of a call not found", r.frame.alloc, r.frame.depth
             ));
      end
      return;
    end
    n_caller_found++;
    if (r.must_not_find) begin
      fail($sformatf("caller frame %h found while unsynchronized", call_rsp.ret_addr));
    end else if (call_rsp.ret_addr !== r.ret_addr || call_rsp.target !== r.target) begin
      fail($sformatf(
           "caller frame answered return %h target %h, model %h %h",
           call_rsp.ret_addr,
           call_rsp.target,
           r.ret_addr,
           r.target
           ));
    end else if (call_rsp.below.valid &&
                 DEPTH_W'(call_rsp.below.depth) != DEPTH_W'(r.frame.depth - 1'b1)) begin
      fail($sformatf(
           "caller frame at depth %0d has a frame below at depth %0d",
           r.frame.depth,
           call_rsp.below.depth
           ));
    end
  endfunction

  // The answer to the top read of the cycle before, then maybe another
  // read, in a cycle whose checkpoint shows the registered stack
  task automatic top_read(bit restoring);
    if (top_expect && rsp_seen.found) begin
      n_top_found++;
      if (rsp_seen.ret_addr !== top_expect_addr) begin
        fail($sformatf(
             "top frame answered %h, model %h at the read", rsp_seen.ret_addr, top_expect_addr));
      end else if (rsp_seen.target !== top_expect_target) begin
        fail($sformatf(
             "top frame %h answered target %h, model %h at the read",
             rsp_seen.ret_addr,
             rsp_seen.target,
             top_expect_target
             ));
      end
      n_targets_checked++;
    end
    top_expect = 0;
    if (req_rd || restoring || $urandom_range(99, 0) >= p_top_read) return;
    req_rd = 1;
    req_rd_frame = top_frame();
    walk_rd_valid = 1'b1;
    walk_rd_frame = req_rd_frame;
    n_top_reads++;
    top_expect = ckpt.top_valid && spec_start.size() > 0 && !top_lost();
    if (top_expect) begin
      top_expect_addr   = spec_start[$];
      top_expect_target = spec_start_target;
    end
  endtask

  // One frame read, answered in the next cycle
  task automatic read_frame(wh_ras_frame_t frame, output wh_ras_frame_rsp_t answer);
    clear_requests();
    req_rd = 1;
    req_rd_frame = frame;
    tick();
    clear_requests();
    tick();
    answer = rsp_seen;
  endtask

  function automatic wh_ras_frame_t top_frame();
    return ras_top_frame(CFG, ckpt.state);
  endfunction

  // Climbs the whole stack from its top frame, with nothing else happening,
  // and compares each answer with the model. The top `live` entries are
  // calls in flight and must be found. Of the committed entries the first
  // and the WALK_FRAMES under it must be found while the stack is
  // synchronized and none while it is not; deeper ones may be found, and
  // then must be right. Past the model's bottom nothing is found.
  task automatic climb_check(string what, int live, bit unsynced);
    wh_ras_frame_t frame;
    wh_ras_frame_rsp_t answer;
    int committed_index;
    bit must_find;
    frame = top_frame();
    for (int i = 0; frame.valid && i <= spec.size(); i++) begin
      read_frame(frame, answer);
      committed_index = i - live;
      if (i == spec.size()) begin
        if (answer.found) begin
          fail($sformatf("%s: frame under the model's bottom found with %h", what, answer.ret_addr
               ));
        end
        break;
      end
      must_find = committed_index < 0 || (!unsynced && committed_index <= WALK_FRAMES);
      if (committed_index >= 0 && unsynced && answer.found) begin
        fail($sformatf("%s: committed entry %0d found while unsynchronized", what, committed_index
             ));
        break;
      end
      if (!answer.found) begin
        if (must_find) begin
          fail($sformatf(
               "%s: entry %0d below the top (alloc %0d, depth %0d) not found",
               what,
               i,
               frame.alloc,
               frame.depth
               ));
        end
        break;
      end
      if (answer.ret_addr !== spec[spec.size()-1-i]) begin
        fail($sformatf(
             "%s: entry %0d below the top is %h, model %h",
             what,
             i,
             answer.ret_addr,
             spec[spec.size()-1-i]
             ));
        break;
      end
      if (answer.target !== expected_target(spec[spec.size()-1-i])) begin
        fail($sformatf(
             "%s: entry %0d below the top (return %h) has target %h, model %h",
             what,
             i,
             answer.ret_addr,
             answer.target,
             expected_target(
                 spec[spec.size()-1-i]
             )
             ));
        break;
      end
      n_targets_checked++;
      if (answer.below.valid && DEPTH_W'(answer.below.depth) != DEPTH_W'(frame.depth - 1'b1)) begin
        fail($sformatf(
             "%s: frame at depth %0d has a frame below at depth %0d",
             what,
             frame.depth,
             answer.below.depth
             ));
      end
      frame = answer.below;
    end
  endtask

  // Calls committed in the shadow stack, then calls held in flight
  task automatic stack_of(int committed_calls, int live_calls);
    reset_all();
    retire_lat = 4;
    for (int i = 0; i < committed_calls; i++) call();
    drain();
    hold_retire = 1;
    for (int i = 0; i < live_calls; i++) call();
    idle(4);
  endtask

  task automatic test_walk_port();
    int br;
    int restored;
    wh_ras_frame_t squashed[3];
    wh_ras_frame_rsp_t answer;
    addr_t main_site;
    addr_t setjmp_site;
    $display("ras: walker read port");

    // Speculative and committed frames, inside and beyond the held window
    stack_of(3, 4);
    climb_check("four calls in flight over three committed", 4, 0);
    stack_of(12, 5);
    climb_check("five calls in flight over twelve committed", 5, 0);
    stack_of(30, 0);
    climb_check("thirty committed calls", 0, 0);
    stack_of(0, 6);
    climb_check("six calls in flight", 6, 0);
    hold_retire = 0;
    drain();

    // A mispredicted branch that the BPU took for a call, and two calls on
    // its wrong path: after the restart their frames are answered none, and
    // the correct path's call takes the first one's number again.
    stack_of(5, 2);
    block(RAS_NONE, RAS_PUSH);
    br = blocks[$].seq;
    squashed[0] = top_frame();
    for (int i = 1; i < 3; i++) begin
      wrong_block(RAS_PUSH);
      squashed[i] = top_frame();
    end
    idle(1);
    mis_restart(br);
    idle(1);
    restored = n_restores_checked;
    if (!restore_seen) fail("no restore reported after the restart");
    else if (restore_seen_alloc !== ALLOC_W'(squashed[0].alloc)) begin
      fail($sformatf(
           "restored pointer %0d, the first squashed call had %0d",
           restore_seen_alloc,
           squashed[0].alloc
           ));
    end
    for (int i = 0; i < 3; i++) begin
      read_frame(squashed[i], answer);
      if (answer.found) begin
        fail($sformatf(
             "squashed frame %0d (alloc %0d) found with %h", i, squashed[i].alloc, answer.ret_addr
             ));
      end
    end
    climb_check("restored stack", 2, 0);
    call();
    idle(1);
    if (top_frame().alloc !== squashed[0].alloc || top_frame().depth !== squashed[0].depth) begin
      fail($sformatf(
           "the correct path's call is alloc %0d depth %0d, the squashed one was %0d %0d",
           top_frame().alloc,
           top_frame().depth,
           squashed[0].alloc,
           squashed[0].depth
           ));
    end
    read_frame(squashed[0], answer);
    if (!answer.found || answer.ret_addr !== spec[$]) begin
      fail("a reused frame number did not answer the correct path's call");
    end
    climb_check("restored stack and a call", 3, 0);
    hold_retire = 0;
    drain();
    if (n_restores_checked == 0) fail("no restore was checked");

    // longjmp to a popped setjmp entry: committed frames answer none until
    // the next committed return resynchronizes, calls in flight still answer.
    reset_all();
    check_committed = 0;
    call();
    main_site = spec[$];
    call();
    setjmp_site = spec[$];
    ret();
    for (int i = 0; i < 12; i++) call();
    drain();
    check_top = 0;
    ret(setjmp_site);
    spec.delete();
    spec.push_back(main_site);
    drain();
    climb_check("after a longjmp", 0, 1);
    hold_retire = 1;
    call();
    call();
    idle(4);
    climb_check("calls in flight after a longjmp", 2, 1);
    hold_retire = 0;
    drain();
    ret();
    ret();
    ret(main_site);
    drain();
    check_top = 1;
    for (int i = 0; i < 4; i++) call();
    drain();
    climb_check("resynchronized", 0, 0);
    drain();
  endtask

  // Call targets on the walker port: calls in flight, committed frames inside
  // and beyond the held window, frames refilled after an unwind, frames after
  // restores, and none while the committed stack is unsynchronized
  task automatic test_targets();
    int br;
    int checked_before;
    addr_t main_site;
    addr_t setjmp_site;
    $display("ras: call targets on the walker port");
    checked_before = n_targets_checked;

    // CALLS IN FLIGHT AND COMMITTED FRAMES
    stack_of(4, 5);
    climb_check("targets of five calls in flight over four committed", 5, 0);
    caller_must_find = 1;
    call();
    idle(2);
    caller_must_find = 0;
    hold_retire = 0;
    drain();
    stack_of(24, 0);
    climb_check("targets of 24 committed calls", 0, 0);
    caller_must_find = 1;
    call();
    idle(2);
    caller_must_find = 0;
    hold_retire = 0;
    drain();
    ret();

    // REFILL AFTER AN UNWIND
    for (int i = 0; i < 16; i++) ret();
    drain();
    climb_check("targets refilled after 16 returns", 0, 0);
    caller_must_find = 1;
    call();
    idle(2);
    caller_must_find = 0;
    drain();
    ret();
    drain();
    hold_retire = 1;
    for (int i = 0; i < 3; i++) ret();
    idle(4);
    climb_check("targets under three returns in flight", 0, 0);
    hold_retire = 0;
    drain();

    // MISPREDICTED CALLEES
    reset_all();
    for (int i = 0; i < 3; i++) call();
    drain();
    hold_retire = 1;
    block(RAS_PUSH, RAS_PUSH, fresh_addr(), 1, 0);
    br = blocks[$].seq;
    wrong_block(RAS_PUSH);
    idle(1);
    climb_check("a mispredicted callee before its restart", 2, 0);
    mis_restart(br);
    idle(1);
    climb_check("a mispredicted callee after its restart", 1, 0);
    block(RAS_PUSH, RAS_PUSH, fresh_addr(), 1, 1);
    idle(2);
    climb_check("a mispredicted callee after its override", 2, 0);
    hold_retire = 0;
    drain();
    climb_check("repaired callees committed", 0, 0);

    // EARLY REDIRECT OF AN UNPREDICTED CALL, PUSHED WITH THE REDIRECT'S TARGET
    stack_of(2, 1);
    block(RAS_PUSH, RAS_NONE, fresh_addr());
    br = blocks[$].seq;
    wrong_block(RAS_NONE);
    early_restart(br);
    idle(1);
    climb_check("an unpredicted call after its early redirect", 2, 0);
    caller_must_find = 1;
    call();
    idle(2);
    caller_must_find = 0;
    climb_check("a call under an early-redirected call", 3, 0);
    hold_retire = 0;
    drain();
    climb_check("an early-redirected call committed", 0, 0);

    // RESTORED CHECKPOINTS
    stack_of(2, 2);
    block(RAS_NONE, RAS_PUSH);
    br = blocks[$].seq;
    wrong_block(RAS_PUSH);
    wrong_block(RAS_PUSH);
    idle(1);
    mis_restart(br);
    idle(1);
    climb_check("targets after a mispredict restore", 2, 0);
    call();
    idle(1);
    climb_check("target of a reused frame number", 3, 0);
    commit_restart(blocks[0].seq);
    idle(2);
    climb_check("targets after a commit-time restore", 0, 0);
    call();
    idle(1);
    climb_check("a call after a commit-time restore", 1, 0);
    hold_retire = 0;
    drain();

    // UNSYNCHRONIZED
    reset_all();
    check_committed = 0;
    call();
    main_site = spec[$];
    call();
    setjmp_site = spec[$];
    ret();
    for (int i = 0; i < 12; i++) call();
    drain();
    check_top = 0;
    ret(setjmp_site);
    spec.delete();
    spec.push_back(main_site);
    drain();
    climb_check("targets after a longjmp", 0, 1);
    hold_retire = 1;
    caller_must_not_find = 1;
    call();
    idle(4);
    caller_must_not_find = 0;
    climb_check("a call in flight after a longjmp", 1, 1);
    hold_retire = 0;
    drain();
    ret();
    ret(main_site);
    drain();
    check_top = 1;
    for (int i = 0; i < 3; i++) call();
    drain();
    climb_check("targets after resynchronizing", 0, 0);
    drain();
    $display("ras: %0d targets checked", n_targets_checked - checked_before);
    if (n_targets_checked - checked_before < 60) fail("fewer than 60 frame targets were checked");
    if (n_caller_found == 0) fail("no caller frame was found");
  endtask

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  task automatic reset_all();
    clear_requests();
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
    caller_next.valid = 0;
    caller_rd[0].valid = 0;
    caller_rd[1].valid = 0;
    caller_must_find = 0;
    caller_must_not_find = 0;
    rd_last = 0;
    top_expect = 0;
    p_top_read = 0;
    train_valid = 1'b0;
    train = '0;
    ras_en = 1'b1;
    blocks.delete();
    train_q.delete();
    train_blocks.delete();
    committed.delete();
    alloc_of.delete();
    addr_of.delete();
    committed_floor = 0;
    check_committed = 1;
    spec.delete();
    on_wrong = 0;
    rd_pending = 0;
    ovr_pending = 0;
    hold_retire = 0;
    hold_train = 0;
    allow_restart = 1;
    must_predict = 0;
    must_predict_all = 0;
    must_have_top = 0;
    must_not_predict = 0;
    must_be_lost = 0;
    check_top = 1;
    p1_target = 1;
    count_misses = 0;
    retire_lat = 6;
    p_train_gap = 0;
    p_target_mis = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    // Boot restart, with no checkpoint to restore
    @(negedge clk);
    restart.valid = 1'b1;
    restart.commit_time = 1'b1;
    @(negedge clk);
    restart = '0;
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // Wrong paths, overrides and restarts at random depth
  task automatic test_random();
    int logged;
    $display("ras: random streams");
    reset_all();
    logged = n_errs_logged;
    p_p1 = 85;
    p_call = 30;
    p_ret = 30;
    p_coret = 4;
    p_mis = 12;
    p_ovr = 40;
    p_commit_restart = 8;
    p_target_mis = 6;
    p_train_gap = 20;
    retire_lat = 8;
    p_top_read = 30;
    run_random(RANDOM_CYCLES / 2);
    // Deeper stacks, over the shadow window in the large build
    p_call = 45;
    p_ret  = 25;
    run_random(RANDOM_CYCLES / 2);
    p_mis = 0;
    p_p1 = 0;
    p_commit_restart = 0;
    run_random(200);
    hold_retire = 0;
    drain();
    if (n_errs_logged != logged) fail("mismatch logged on a well-formed program");
    if (n_top_found == 0) fail("no random read of the top frame was answered");
    if (n_caller_found == 0) fail("no caller frame of a random call was answered");
    p_top_read = 0;
    if (n_full == 0 || n_walk_lost == 0 || n_mis == 0 || n_ovr == 0 || n_commit_restart == 0 ||
        n_target_mis == 0) begin
      fail("a stimulus class was never reached");
    end
  endtask

  // Two calls commit and free their slots while an older branch's checkpoint
  // links to them; a wrong path of calls reuses every slot.
  task automatic test_freed_slot();
    int br;
    addr_t ret_g;
    addr_t ret_h;
    $display("ras: freed slots under a live checkpoint");
    reset_all();
    call();
    call();
    ret_g = spec[$-1];
    ret_h = spec[$];
    block(RAS_NONE, RAS_PUSH);  // mispredicted branch
    br = blocks[$].seq;
    // Let the two calls retire and commit, then reuse their slots
    while (blocks.size() > 1 || train_q.size() > 0) idle(1);
    idle(4);
    for (int i = 0; i < 2 * SLOTS && calls_in_flight() < SLOTS; i++) wrong_block(RAS_PUSH);
    if (calls_in_flight() < SLOTS) fail("wrong path did not fill the slots");
    mis_restart(br);
    must_predict = 1;
    ret();
    if (blocks[$].pre[$] !== ret_h) fail("model stack lost h");
    ret();
    must_predict = 0;
    if (blocks[$].pre[$] !== ret_g) fail("model stack lost g");
    drain();
  endtask

  // A return retires in the cycle of a commit-time redirect of the next
  // block, before its shadow update; a call after it commits and its return
  // is predicted from the shadow stack.
  task automatic test_commit_redirect();
    int next;
    $display("ras: return retiring with a commit-time redirect");
    reset_all();
    for (int i = 0; i < 3; i++) call();
    drain();
    hold_train = 1;
    ret();
    block(RAS_NONE, RAS_NONE);
    next = blocks[$].seq;
    while (blocks.size() > 1) idle(1);
    // The return's record waits in the training queue.
    hold_train = 0;
    commit_restart(next);
    idle(1);
    call();
    drain();
    must_predict = 1;
    ret();
    ret();
    ret();
    must_predict = 0;
    drain();
  endtask

  // An unwinding return to the frame three levels down mispredicts; a call
  // made before it commits has its return predicted after the call commits.
  task automatic test_call_after_unwind();
    int r;
    addr_t landing;
    addr_t below_landing;
    int logged;
    $display("ras: call after an unwinding return");
    reset_all();
    check_committed = 0;
    logged = n_errs_logged;
    for (int i = 0; i < 6; i++) call();
    drain();
    landing = spec[$-2];
    below_landing = spec[$-3];
    hold_retire = 1;
    block(RAS_POP, RAS_NONE, landing);
    r = blocks[$].seq;
    idle(2);
    mis_restart(r);
    idle(1);
    // The landing frame is three levels down: drop two more in the model.
    // Until the return commits, the stack still shows the old frames.
    void'(spec.pop_back());
    void'(spec.pop_back());
    check_top = 0;
    call();
    hold_retire = 0;
    drain();
    check_top = 1;
    if (n_errs_logged != logged + 1) begin
      fail($sformatf("%0d mismatches logged, 1 expected", n_errs_logged - logged));
    end
    must_predict = 1;
    ret();
    ret(below_landing);
    must_predict = 0;
    drain();
    if (n_errs_logged != logged + 1) fail("a later return logged again");
  endtask

  // longjmp across 20 frames to a setjmp whose entry was popped
  task automatic test_longjmp();
    addr_t setjmp_site;
    addr_t main_site;
    int logged;
    $display("ras: longjmp across 20 frames");
    reset_all();
    check_committed = 0;
    call();  // main calls A
    main_site = spec[$];
    call();  // A calls setjmp
    setjmp_site = spec[$];
    ret();
    for (int i = 0; i < 20; i++) call();
    call();  // longjmp
    drain();
    logged = n_errs_logged;
    // The longjmp's return lands after setjmp, whose entry is on no stack.
    check_top = 0;
    ret(setjmp_site);
    spec.delete();
    spec.push_back(main_site);
    drain();
    if (n_errs_logged != logged + 1) fail("longjmp did not log exactly once");
    // A returns to main: resynchronized by the search, without a log record
    ret(main_site);
    drain();
    check_top = 1;
    for (int i = 0; i < 4; i++) call();
    drain();
    must_predict = 1;
    for (int i = 0; i < 4; i++) ret();
    must_predict = 0;
    drain();
    if (n_errs_logged != logged + 1) fail("longjmp logged more than once");
  endtask

  // Returns after an unwind, counted against the model. Commits are held
  // back, so the landing code calls and returns before the unwinding return
  // commits, and the frames below are then returned from.
  task automatic unwind_misses(int skipped, int held_cycles, string what);
    int r;
    addr_t landing;
    $display("ras: returns after an unwind across %0d frames, %s", skipped + 1, what);
    reset_all();
    check_committed = 0;
    for (int i = 0; i < 8; i++) call();
    drain();
    landing = spec[$-skipped];
    hold_retire = 1;
    block(RAS_POP, RAS_NONE, landing);
    r = blocks[$].seq;
    idle(2);
    mis_restart(r);
    idle(1);
    for (int i = 0; i < skipped; i++) void'(spec.pop_back());
    check_top = 0;
    count_misses = 1;
    n_return_misses = 0;
    call();
    ret();
    ret();
    idle(held_cycles);
    hold_retire = 0;
    drain();
    while (spec.size() > 0) ret();
    drain();
    unwind_verdict();
  endtask

  task automatic unwind_verdict();
    count_misses = 0;
    check_top = 1;
    $display("ras: %0d returns mispredicted after the unwind", n_return_misses);
    if (n_return_misses > UNWIND_MISS_MAX) begin
      fail($sformatf(
           "%0d returns mispredicted after an unwind, at most %0d allowed",
           n_return_misses,
           UNWIND_MISS_MAX
           ));
    end
  endtask

  // longjmp to a popped setjmp entry. The return after it reaches the
  // unsynchronized region, and the calls and returns that follow run during
  // the search.
  task automatic longjmp_misses();
    addr_t setjmp_site;
    addr_t main_site;
    $display("ras: returns after a longjmp across 21 frames");
    reset_all();
    check_committed = 0;
    call();
    main_site = spec[$];
    call();
    setjmp_site = spec[$];
    ret();
    for (int i = 0; i < 21; i++) call();
    drain();
    check_top = 0;
    ret(setjmp_site);
    spec.delete();
    spec.push_back(main_site);
    count_misses = 1;
    n_return_misses = 0;
    ret(main_site);
    for (int i = 0; i < 4; i++) call();
    for (int i = 0; i < 4; i++) ret();
    drain();
    for (int i = 0; i < 4; i++) call();
    drain();
    for (int i = 0; i < 4; i++) ret();
    drain();
    unwind_verdict();
  endtask

  task automatic test_unwind_misses();
    unwind_misses(1, 0, "landing code before the commit");
    unwind_misses(3, 0, "landing code before the commit");
    unwind_misses(2, 60, "commit held 60 cycles");
    longjmp_misses();
  endtask

  // Recursion past the shadow stack: no false mismatch, returns in the window
  // predicted
  task automatic test_deep();
    int levels;
    int predicted;
    int logged;
    levels = LARGE ? 600 : 200;
    $display("ras: recursion to depth %0d", levels);
    reset_all();
    logged = n_errs_logged;
    retire_lat = 4;
    for (int i = 0; i < levels; i++) call();
    drain();
    predicted = n_pops_predicted;
    for (int i = 0; i < levels; i++) begin
      must_predict = i < SHADOW;
      ret();
    end
    must_predict = 0;
    drain();
    predicted = n_pops_predicted - predicted;
    $display("ras: %0d of %0d returns predicted", predicted, levels);
    if (predicted != SHADOW) fail("returns inside the window were not all predicted");
    if (n_errs_logged != logged) fail("false mismatch past the shadow stack");
  endtask

  // Recursion to depth 400, unwound at one return per cycle from the shadow
  // stack
  task automatic test_unwind_rate();
    int levels;
    int predicted;
    int pops;
    int start_cycle;
    int stalls;
    levels = LARGE ? 400 : 120;
    $display("ras: unwind from depth %0d", levels);
    reset_all();
    retire_lat = 4;
    for (int i = 0; i < levels; i++) call();
    drain();
    predicted = n_pops_predicted;
    pops = n_pops;
    start_cycle = cycle_count;
    stalls = n_train_stall;
    for (int i = 0; i < levels; i++) ret();
    if (cycle_count - start_cycle != levels) fail("returns did not issue one per cycle");
    drain();
    predicted = n_pops_predicted - predicted;
    pops = n_pops - pops;
    stalls = n_train_stall - stalls;
    $display("ras: %0d of %0d returns predicted, %0d training stalls", predicted, pops, stalls);
    if (predicted * 100 < pops * 99) fail("fewer than 99% of the returns predicted");
    if (stalls * 100 > levels) fail("the shadow stack held the training stream");
  endtask

  // RAS_EN clear: nothing predicted, the shadow stack still runs
  task automatic test_disabled();
    $display("ras: disabled");
    reset_all();
    ras_en = 1'b0;
    for (int i = 0; i < 8; i++) call();
    drain();
    must_not_predict = 1;
    for (int i = 0; i < 8; i++) ret();
    must_not_predict = 0;
    drain();
    if (dut.sh_depth != '0) fail("shadow stack stopped while disabled");
  endtask

  // Calls commit into shadow word 0 one at a time, each write landing in an
  // idle cycle, and the stack then sits idle: the RAM is not read at all.
  task automatic test_word0();
    int reads;
    $display("ras: commits into shadow word 0 between idle cycles");
    reset_all();
    retire_lat = 1;
    for (int i = 0; i < 3; i++) begin
      call();
      drain();
    end
    reads = n_shadow_reads;
    idle(16);
    if (n_shadow_reads != reads) begin
      fail($sformatf("%0d shadow reads while idle", n_shadow_reads - reads));
    end
    must_predict = 1;
    for (int i = 0; i < 3; i++) ret();
    must_predict = 0;
    drain();
  endtask

  // Two co-routines resume each other for several laps of the call numbers,
  // first without a pause and then with commits held back now and then, so
  // that the stack fills and its pushes wait. Every co-routine return pops to the same committed
  // call below, and a return now and then makes that call the top.
  task automatic test_coroutine();
    int logged;
    $display("ras: co-routines resuming each other");
    for (int enabled = 1; enabled >= 0; enabled--) begin
      reset_all();
      ras_en = 1'(enabled);
      logged = n_errs_logged;
      call();
      call();
      drain();
      must_predict = enabled == 1;
      must_not_predict = enabled == 0;
      for (int i = 0; i < 48 * SLOTS; i++) begin
        hold_retire = i >= 24 * SLOTS && (i % 200) >= 150;
        // Retirement resumes when the FTQ fills or every slot holds a call in
        // flight.
        while (blocks.size() + train_q.size() >= int'(CFG.ftq_entries) - 2 || full) begin
          hold_retire = 0;
          idle(1);
        end
        block(RAS_POP_PUSH, RAS_POP_PUSH);
        if (i % 150 == 149) begin
          ret();
          call();
        end
      end
      must_predict = 0;
      must_not_predict = 0;
      hold_retire = 0;
      drain();
      ret();
      ret();
      drain();
      if (n_errs_logged != logged) fail("mismatch logged by co-routine returns");
    end
  endtask

  // A pushing block is held while every slot holds a call in flight, and a
  // redirect's target block and its own call are not. A restore gives back
  // the stack before its block whatever a dropped path pushed. The calls
  // whose slots a target block took predict nothing until they commit, and
  // nothing below them predicts a wrong address.
  function automatic int lost_calls(stack_t s, int n);
    int lost;
    addr_t ret_addr;
    lost = 0;
    for (int i = 0; i < n; i++) begin
      ret_addr = s[s.size()-1-i];
      if (!alloc_of.exists(ret_addr)) continue;
      if (dut.slot_alloc_q[alloc_of[ret_addr]%SLOTS] != alloc_of[ret_addr]) lost++;
    end
    return lost;
  endfunction

  // Requests a block for a number of cycles and counts the ones written
  task automatic offer(wh_ras_op_e op, bit wrong, int cycles, output int written);
    written = 0;
    for (int i = 0; i < cycles; i++) begin
      clear_requests();
      req_p1 = 1;
      req_op = op;
      req_pred_op = op;
      req_target = fresh_addr();
      req_wrong = wrong;
      req_wrong_op_set = wrong;
      req_wrong_op = op;
      tick();
      if (p1_done) written++;
    end
  endtask

  // The stack ahead of the P1 block, checked before a return issues
  task automatic ret_expect(bit predicted, string what);
    must_predict_all = predicted;
    must_not_predict = !predicted;
    must_be_lost = !predicted;
    ret();
    must_predict_all = 0;
    must_not_predict = 0;
    must_be_lost = 0;
  endtask

  task automatic test_full_push();
    int logged;
    int live;
    int br;
    int written;
    $display("ras: calls past a full stack");
    logged = n_errs_logged;
    live = LARGE ? 12 : 6;

    // A call waits while every slot holds a call in flight and goes ahead
    // once one commits.
    reset_all();
    for (int i = 0; i < 4; i++) call();
    drain();
    hold_retire = 1;
    for (int i = 0; i < SLOTS; i++) call();
    if (!full) fail($sformatf("full clear with %0d calls in flight", calls_in_flight()));
    offer(RAS_PUSH, 0, 20, written);
    if (written != 0) fail($sformatf("%0d calls written past a full stack", written));
    offer(RAS_NONE, 0, 2, written);
    if (written != 2) fail("a block that does not push was held");
    hold_retire = 0;
    call();
    if (lost_calls(spec, SLOTS + 1) != 0) fail("a held call took a slot");
    for (int i = 0; i < SLOTS + 5; i++) ret_expect(1, "held frames");
    drain();

    // A wrong path of calls past the real top fills the stack and waits.
    // The restart of the branch gives back its top and every frame below.
    reset_all();
    for (int i = 0; i < 4; i++) call();
    drain();
    hold_retire = 1;
    for (int i = 0; i < live; i++) call();
    block(RAS_NONE, RAS_NONE);
    br = blocks[$].seq;
    blocks[$].mispredicted = 1;
    on_wrong = 1;
    offer(RAS_PUSH, 1, 2 * SLOTS, written);
    if (written != SLOTS - live) begin
      fail($sformatf("wrong path pushed %0d calls past %0d in flight, %0d slots", written, live,
                     SLOTS));
    end
    mis_restart(br);
    if (lost_calls(spec, live) != 0) fail("the wrong path took a slot of the restored stack");
    for (int i = 0; i < live + 4; i++) ret_expect(1, "restored frames");
    hold_retire = 0;
    drain();

    // Two calls in flight under a full stack of co-routine frames, pushed
    // after a return from the committed stack, which still holds that frame
    // at the depth of the first call. A redirect's own call and its target
    // block's call each take the oldest slot at once, and the next call
    // waits. Both lost frames predict nothing, the stale committed frame
    // under them included, and the committed frame below them is predicted.
    reset_all();
    for (int i = 0; i < 6; i++) call();
    drain();
    hold_retire = 1;
    ret_expect(1, "committed frame");
    call();
    call();
    call();
    for (int i = 0; i < SLOTS - 3; i++) block(RAS_POP_PUSH, RAS_POP_PUSH);
    ret();
    if (calls_in_flight() != SLOTS) fail($sformatf("%0d calls in flight", calls_in_flight()));
    block(RAS_PUSH, RAS_NONE, fresh_addr());
    br = blocks[$].seq;
    offer(RAS_PUSH, 1, 4, written);
    if (written != 0) fail("a wrong path pushed past a full stack");
    mis_restart(br);
    call();
    if (calls_in_flight() != SLOTS + 2) begin
      fail($sformatf("%0d calls in flight, %0d expected", calls_in_flight(), SLOTS + 2));
    end
    if (lost_calls(spec, 4) != 2) fail($sformatf("%0d of the frames lost", lost_calls(spec, 4)));
    offer(RAS_PUSH, 0, 6, written);
    if (written != 0) fail("a call after the target block did not wait");
    ret_expect(1, "target block's frame");
    ret_expect(1, "restart's frame");
    ret_expect(0, "lost frame");
    ret_expect(0, "lost frame over a stale committed one");
    must_have_top = 1;
    idle(1);
    must_have_top = 0;
    hold_retire = 0;
    drain();
    for (int i = 0; i < 5; i++) ret_expect(1, "committed frames");
    drain();
    if (n_errs_logged != logged) fail("mismatch logged after pushes past a full stack");
  endtask

  // A target block's push past a full stack takes the slot of the oldest call
  // in flight, which is the top of an older branch's checkpoint. Restoring
  // that checkpoint, by a restart or by an override, gives its top back. A
  // lost call under the restored top predicts nothing and is marked lost.
  task automatic test_lost_top();
    int logged;
    int br;
    int written;
    $display("ras: restored tops whose slots a target block took");
    logged = n_errs_logged;

    // Restart: main's call is the branch's top, a wrong path fills the stack
    // and its redirect's target block calls.
    reset_all();
    for (int i = 0; i < 4; i++) call();
    drain();
    hold_retire = 1;
    call();
    block(RAS_NONE, RAS_NONE);
    br = blocks[$].seq;
    blocks[$].mispredicted = 1;
    on_wrong = 1;
    offer(RAS_PUSH, 1, 2 * SLOTS, written);
    if (written != SLOTS - 1) fail($sformatf("wrong path pushed %0d calls", written));
    wrong_block(RAS_NONE);
    mis_restart(blocks[$].seq);
    call();
    if (lost_calls(blocks[find_block(br)].pre, 1) != 1) fail("the target block kept the slot");
    mis_restart(br);
    ret_expect(1, "restored top");
    for (int i = 0; i < 4; i++) ret_expect(1, "committed frames under the restored top");
    hold_retire = 0;
    drain();

    // Override: main's call is the only frame in flight, under co-routine
    // frames that have returned, and a restart's target block calls past the
    // full stack. The override of that block restores its checkpoint, whose
    // top is the call the block's own push took.
    reset_all();
    for (int i = 0; i < 4; i++) call();
    drain();
    hold_retire = 1;
    call();
    call();
    for (int i = 0; i < SLOTS - 2; i++) block(RAS_POP_PUSH, RAS_POP_PUSH);
    ret();
    if (calls_in_flight() != SLOTS) fail($sformatf("%0d calls in flight", calls_in_flight()));
    block(RAS_NONE, RAS_NONE);
    br = blocks[$].seq;
    blocks[$].mispredicted = 1;
    on_wrong = 1;
    wrong_block(RAS_NONE);
    mis_restart(br);
    block(RAS_NONE, RAS_PUSH, fresh_addr(), 0, 1);
    ret_expect(1, "top restored by an override");
    for (int i = 0; i < 4; i++) ret_expect(1, "committed frames under the override's top");
    hold_retire = 0;
    drain();

    // Two frames in flight: a wrong path's redirecting call and its target
    // block take both slots. The restore gives the top back, and the frame
    // under it predicts nothing until it commits.
    reset_all();
    for (int i = 0; i < 4; i++) call();
    drain();
    hold_retire = 1;
    call();
    call();
    block(RAS_NONE, RAS_NONE);
    br = blocks[$].seq;
    blocks[$].mispredicted = 1;
    on_wrong = 1;
    offer(RAS_PUSH, 1, 2 * SLOTS, written);
    if (written != SLOTS - 2) fail($sformatf("wrong path pushed %0d calls", written));
    wrong_block(RAS_NONE);
    blocks[$].op = RAS_PUSH;
    blocks[$].target = fresh_addr();
    mis_restart(blocks[$].seq);
    call();
    if (lost_calls(blocks[find_block(br)].pre, 2) != 2) fail("the redirect kept a slot");
    mis_restart(br);
    ret_expect(1, "restored top");
    ret_expect(0, "lost frame under the restored top");
    for (int i = 0; i < 4; i++) ret_expect(1, "committed frames under the lost one");
    hold_retire = 0;
    drain();
    if (n_errs_logged != logged) fail("mismatch logged after restored tops");
  endtask

  // ---------------------------------------------------------------------------
  // COMMITTED STREAMS
  // ---------------------------------------------------------------------------
  // Retired blocks sent straight to the shadow stack, with no prediction on
  // the speculative side. Expected records come from the rules of the
  // interface, Shadow call stack.
  addr_t shadow_calls[$];  // return addresses of the calls sent, in order

  function automatic wh_train_t taken_record(addr_t start, int off, int slot_len, wh_cfi_e kind,
                                             addr_t target);
    wh_train_t t;
    t = '0;
    t.start = start;
    t.len = BLOCK_OFF_W'(off + slot_len);
    t.pred.start = start;
    t.pred.len = t.len;
    t.pred.taken = 1'b1;
    t.pred.cfi_off = BLOCK_OFF_W'(off);
    t.pred.cfi_kind = kind;
    t.pred.target = target;
    return t;
  endfunction

  // The predecode summary's transfer n
  function automatic void add_pd(ref wh_train_t t, input int n, input int off, input int len,
                                 input wh_cfi_e kind, input addr_t target);
    t.pd_valid = 1'b1;
    t.pd.cfi_valid[n] = 1'b1;
    t.pd.cfi_off[n] = BLOCK_OFF_W'(off);
    t.pd.cfi_len[n] = 4'(len);
    t.pd.cfi_kind[n] = kind;
    t.pd.cfi_target[n] = target;
  endfunction

  task automatic send_record(wh_train_t t);
    block_c b;
    int guard;
    b = new();
    b.op = RAS_NONE;
    train_q.push_back(t);
    train_blocks.push_back(b);
    guard = 0;
    while ((train_q.size() > 0 || dut.u_shadow.c1_valid_q) && guard < 1000) begin
      idle(1);
      guard++;
    end
    if (guard == 1000) begin
      fail("a training record was not taken within 1,000 cycles");
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
    idle(2);
  endtask

  function automatic addr_t shadow_top();
    logic [DEPTH_W-1:0] d;
    logic [4*VA_W-1:0] word;
    d = dut.sh_depth;
    word = dut.u_shadow.u_ram.g_store.mem[(int'(d)%SHADOW)/4];
    return word[(int'(d)%4)*VA_W+:VA_W];
  endfunction

  // A call of length 4 at offset 4 of a fresh block
  task automatic shadow_call();
    addr_t start;
    start = fresh_addr();
    send_record(taken_record(start, INST_OFF, 4, CFI_CALL, fresh_addr()));
    shadow_calls.push_back(start + addr_t'(INST_OFF + 4));
  endtask

  task automatic shadow_ret(addr_t target);
    send_record(taken_record(fresh_addr(), INST_OFF, 4, CFI_RET, target));
  endtask

  // A return to the latest call still on the list
  task automatic shadow_match();
    shadow_ret(shadow_calls.pop_back());
  endtask

  // A return to an address that no call pushed
  task automatic shadow_stray();
    shadow_ret(fresh_addr() + addr_t'(2));
  endtask

  task automatic shadow_verdict(int logged, int expected, string what);
    if (n_errs_logged - logged != expected) begin
      fail($sformatf("%s: %0d mismatches logged, %0d expected", what, n_errs_logged - logged,
                     expected));
    end
  endtask

  task automatic shadow_reset();
    reset_all();
    check_committed = 0;
    check_top = 0;
    allow_restart = 0;
    shadow_calls.delete();
  endtask

  // A call's return address is the address after the call, from its own
  // length: a predicted compressed call whose slot says 4 bytes, and a
  // mispredicted one.
  task automatic test_call_length();
    addr_t start;
    wh_train_t t;
    int logged;
    $display("ras: return address from the call's length");
    shadow_reset();
    logged = n_errs_logged;
    start = fresh_addr();
    t = taken_record(start, 6, 4, CFI_ICALL, fresh_addr());
    add_pd(t, 0, 6, 2, CFI_ICALL, '0);
    send_record(t);
    if (shadow_top() !== start + addr_t'(8)) begin
      fail($sformatf("predicted compressed call pushed %h, %h expected", shadow_top(),
                     start + addr_t'(8)));
    end
    shadow_ret(start + addr_t'(8));
    start = fresh_addr();
    t = '0;
    t.start = start;
    t.len = BLOCK_OFF_W'(8);
    t.pred.start = start;
    t.pred.len = BLOCK_OFF_W'(16);
    t.mispredict = 1'b1;
    t.mis_off = BLOCK_OFF_W'(6);
    t.mis_cfi = CFI_ICALL;
    t.mis_taken = 1'b1;
    t.mis_len = 4'd2;
    t.mis_target = fresh_addr();
    send_record(t);
    if (shadow_top() !== start + addr_t'(8)) begin
      fail($sformatf("mispredicted compressed call pushed %h, %h expected", shadow_top(),
                     start + addr_t'(8)));
    end
    shadow_ret(start + addr_t'(8));
    shadow_verdict(logged, 0, "returns after compressed calls");
  endtask

  task automatic test_shadow_rules();
    int logged;
    addr_t start;
    wh_train_t t;
    $display("ras: shadow stack records after an empty stack and at fall-through transfers");

    // A mismatch that leaves no entry leaves the stack empty and known.
    shadow_reset();
    logged = n_errs_logged;
    shadow_call();
    shadow_calls.delete();
    shadow_stray();
    shadow_stray();
    shadow_call();
    shadow_call();
    shadow_match();
    shadow_stray();
    shadow_verdict(logged, 2, "C X X C C M X");

    // So does a search that leaves no entry.
    shadow_reset();
    logged = n_errs_logged;
    shadow_call();
    shadow_call();
    shadow_calls.delete();
    for (int i = 0; i < 3; i++) shadow_stray();
    shadow_call();
    shadow_call();
    shadow_match();
    shadow_stray();
    shadow_verdict(logged, 2, "C C X X X C C M X");
    shadow_reset();
    logged = n_errs_logged;
    shadow_call();
    shadow_call();
    shadow_calls.delete();
    for (int i = 0; i < 4; i++) shadow_stray();
    shadow_call();
    shadow_match();
    shadow_call();
    shadow_call();
    shadow_stray();
    shadow_verdict(logged, 2, "C C X X X X C M C C X");

    // An unwind that cuts below the unknown depth moves that depth down,
    // so the entries pushed after it are compared.
    shadow_reset();
    logged = n_errs_logged;
    for (int i = 0; i < 3; i++) shadow_call();
    shadow_stray();
    for (int i = 0; i < 3; i++) shadow_call();
    shadow_ret(shadow_calls[1]);
    shadow_call();
    shadow_call();
    shadow_match();
    shadow_stray();
    shadow_verdict(logged, 3, "unwind below the unknown depth");

    // A return to its own fall-through, predicted not taken, pops the call.
    shadow_reset();
    logged = n_errs_logged;
    shadow_call();
    start = fresh_addr();
    t = '0;
    t.start = start;
    t.len = BLOCK_OFF_W'(8);
    t.pred.start = start;
    t.pred.len = BLOCK_OFF_W'(8);
    add_pd(t, 0, 4, 4, CFI_RET, '0);
    send_record(t);
    shadow_verdict(logged, 1, "return to the fall-through");
    shadow_call();
    shadow_match();
    shadow_verdict(logged, 1, "return to the fall-through and a matched return");

    // Two calls to the fall-through and a return in one block, then returns
    // to both earlier frames.
    shadow_reset();
    logged = n_errs_logged;
    shadow_call();
    start = fresh_addr();
    t = taken_record(start, 8, 2, CFI_RET, start + addr_t'(8));
    add_pd(t, 0, 0, 4, CFI_CALL, start + addr_t'(4));
    add_pd(t, 1, 4, 4, CFI_ICALL, '0);
    send_record(t);
    if (dut.sh_depth != DEPTH_W'(2)) fail($sformatf("depth %0d after three updates, 2 expected",
                                                    dut.sh_depth));
    shadow_ret(start + addr_t'(4));
    shadow_match();
    shadow_verdict(logged, 0, "calls to the fall-through");
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    string name;
    errors = 0;
    cycle_count = 0;
    seq_count = 0;
    next_addr = addr_t'(48'h0000_4000_0000);
    if (!$value$plusargs("test=%s", name)) name = "all";
    trace = $test$plusargs("trace");
    if (name == "random" || name == "all") test_random();
    if (name == "freed_slot" || name == "all") test_freed_slot();
    if (name == "commit_redirect" || name == "all") test_commit_redirect();
    if (name == "call_after_unwind" || name == "all") test_call_after_unwind();
    if (name == "longjmp" || name == "all") test_longjmp();
    if (name == "deep" || name == "all") test_deep();
    if (name == "unwind_rate" || name == "all") test_unwind_rate();
    if (name == "disabled" || name == "all") test_disabled();
    if (name == "unwind_misses" || name == "all") test_unwind_misses();
    if (name == "word0" || name == "all") test_word0();
    if (name == "walk_port" || name == "all") test_walk_port();
    if (name == "targets" || name == "all") test_targets();
    if (name == "coroutine" || name == "all") test_coroutine();
    if (name == "full_push" || name == "all") test_full_push();
    if (name == "lost_top" || name == "all") test_lost_top();
    if (name == "call_length" || name == "all") test_call_length();
    if (name == "shadow_rules" || name == "all") test_shadow_rules();
    $display("ras: %0d blocks, %0d of %0d returns predicted, %0d mispredicts, %0d overrides", n_p1,
             n_pops_predicted, n_pops, n_mis, n_ovr);
    $display(
        "ras: %0d commit-time restarts, %0d restores walked (%0d entries, %0d lost slots), %0d pushes past a full stack, %0d held, %0d lost tops",
        n_commit_restart, n_walks, n_walk_entries, n_walk_lost, n_full, n_held, n_lost_tops);
    $display("ras: %0d walker port reads, %0d restores checked, %0d of %0d top reads found",
             n_frame_reads, n_restores_checked, n_top_found, n_top_reads);
    $display(
        "ras: %0d frame targets checked, %0d callees mispredicted, %0d of %0d caller frames found",
        n_targets_checked, n_target_mis, n_caller_found, n_caller_checked);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
