// Unit testbench of the aligner: random and directed streams against the reference model.
module tb_aligner;
  import wh_pkg::*;
  import wh_aligner_tb_pkg::*;

  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int W = CFG.decode_w;
  localparam int ENTRIES = CFG.ftq_entries;
  localparam int AHEAD = 4;  // blocks formed ahead of the packet port

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  wh_flush_t flush;
  logic [XLEN-1:0] hi_tval;
  logic xlate_on;
  logic fpkt_valid;
  logic fpkt_ready;
  wh_fetch_pkt_t fpkt;
  logic [W-1:0] inst_valid;
  wh_inst_t inst[W];
  logic inst_ready;
  logic pd_redirect_valid;
  wh_pd_redirect_t pd_redirect;
  logic pd_valid;
  wh_ftq_ptr_t pd_ptr;
  wh_pd_info_t pd;
  logic holds_parcel;

  wh_aligner #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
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
      .holds_parcel(holds_parcel)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // TEST STATE
  // ---------------------------------------------------------------------------
  tb_rng rng;
  tb_mem mem;
  tb_former former;
  tb_ref model;

  string test_name;
  int seed;
  int cycles;
  int errors;
  int checked;

  tb_block_t blocks[int];
  int gen_seq;
  int send_seq;
  bit pkt_up;
  int pkt_seq;

  // stimulus knobs
  int valid_percent;
  int ready_percent;
  int backend_percent;
  int refetch_percent;
  int override_percent;
  bit hold_input;  // present no new packet
  bit force_backend;  // backend redirect to force_pc in the next cycle
  longint force_pc;

  // restart point: after the last instruction taken by decode
  int rp_seq;
  int rp_off;

  // per-test counters
  int n_spill;
  int n_page_cross;
  int n_exc;
  int n_redirect;
  int n_redirect_taken;
  int n_redirect_fall;
  int n_second_tval;
  int n_full_groups;
  int n_steady_insts;
  int n_steady_cycles;
  int n_drop_skip;
  int n_carry;
  int n_carry_taken;
  bit stale_split;  // a refetch past a block end meets a stale slot
  int idle_cycles;
  int n_hold_checks[2];

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic string show(wh_inst_t i);
    return $sformatf(
        "pc=%h ptr=%0d off=%0d bits=%h rvc=%0d spill=%0d pcross=%0d last=%0d pt=%0d npc=%h exc=%0d/%0d tval=%h",
        i.pc,
        i.ptr,
        i.off,
        i.bits,
        i.rvc,
        i.spill,
        i.page_cross,
        i.last_in_block,
        i.pred_taken,
        i.pred_npc,
        i.exc_valid,
        i.exc_cause,
        i.tval
    );
  endfunction

  function automatic bit ptr_flushed(wh_flush_t f, wh_ftq_ptr_t p);
    return f.valid && (f.all || !ftq_older(p, f.ptr));
  endfunction

  // ---------------------------------------------------------------------------
  // FETCH TARGET QUEUE MODEL
  // ---------------------------------------------------------------------------
  function automatic void form_blocks();
    while (gen_seq - send_seq < AHEAD) begin
      blocks[gen_seq] = former.make(gen_seq);
      gen_seq++;
    end
  endfunction

  function automatic wh_fetch_pkt_t packet(tb_block_t b);
    wh_fetch_pkt_t p;
    tb_fault_t f;
    p = '0;
    p.ptr = ptr_of(b.seq, ENTRIES);
    p.block.start = VA_W'(b.start);
    p.block.len = BLOCK_OFF_W'(b.len);
    p.block.taken = b.taken;
    p.block.cfi_off = BLOCK_OFF_W'(b.cfi_off);
    p.block.cfi_kind = b.taken ? b.kind : CFI_NONE;
    p.block.target = VA_W'(b.target);
    p.block.hi_fault = b.hi_fault;
    for (int i = 0; i < MAX_PARCELS; i++) begin
      p.parcels[i] = (2 * i < b.len) ? mem.rd(b.start + 2 * i) : 16'(rng.next());
    end
    f = block_fault(mem, b);
    p.fault_valid = f.valid;
    p.fault_cause = f.valid ? f.cause : EXC_NONE;
    p.fault_off = BLOCK_OFF_W'(f.off);
    return p;
  endfunction

  // Backend redirect to a new address
  function automatic void backend_restart(longint pc, bit hi_fault);
    blocks.delete();
    send_seq = gen_seq;
    rp_seq   = gen_seq;
    rp_off   = 0;
    former.restart(pc);
    former.hi_fault_next = hi_fault;
    former.hi_cause = rng.chance(50) ? EXC_INSTR_PAGE : EXC_INSTR_ACCESS;
  endfunction

  function automatic longint random_pc();
    longint bases[4] = '{
        64'h0000_0010_0000,
        64'h0000_7fff_e000,
        64'h8000_0000_0000,
        64'hffff_ffff_c000
    };
    longint pc;
    pc = bases[rng.below(4)] + 2 * rng.below(4096);
    if (rng.chance(25)) pc = (pc | (PAGE - 1)) - 2 * rng.below(24) - 1;
    return pc & VA_MASK & ~64'd1;
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // A packet waits in the F3 input register until predecode takes it, so
  // its summary follows the handshake by one cycle or more. Summaries must
  // come in order and none may be skipped.
  localparam int PD_WAIT_MAX = 200;
  int pd_wait;

  function automatic void check_pd();
    if (pd_valid) begin
      int at;
      at = -1;
      foreach (model.exp_pd[i]) begin
        if (at < 0 && pd_ptr == ptr_of(model.exp_pd[i].seq, ENTRIES)) at = i;
      end
      if (at > 0) begin
        fail($sformatf("no summary for block %0d", model.exp_pd[0].seq));
        repeat (at) void'(model.exp_pd.pop_front());
        at = 0;
      end
      if (at == 0) begin
        if (pd !== model.exp_pd[0].pd) begin
          fail($sformatf(
               "summary of block %0d: got %p expected %p",
               model.exp_pd[0].seq,
               pd,
               model.exp_pd[0].pd
               ));
        end
        void'(model.exp_pd.pop_front());
        pd_wait = 0;
      end else begin
        bit known;
        known = 0;
        foreach (model.lenient_pd[s]) if (ptr_of(s, ENTRIES) == pd_ptr) known = 1;
        if (!known) fail($sformatf("unexpected summary for ptr %0d", pd_ptr));
      end
    end
    if (model.exp_pd.size() > 0) begin
      pd_wait++;
      if (pd_wait > PD_WAIT_MAX) begin
        fail($sformatf("no summary for block %0d", model.exp_pd[0].seq));
        model.exp_pd.delete();
        pd_wait = 0;
      end
    end else begin
      pd_wait = 0;
    end
  endfunction

  function automatic void check_redirect();
    tb_exp_rd_t e;
    if (model.exp_rd.size() == 0) begin
      fail($sformatf(
           "unexpected redirect ptr=%0d off=%0d target=%h",
           pd_redirect.ptr,
           pd_redirect.off,
           pd_redirect.target
           ));
      return;
    end
    e = model.exp_rd.pop_front();
    if (pd_redirect !== e.rd) begin
      fail($sformatf("redirect of block %0d: got %p expected %p", e.seq, pd_redirect, e.rd));
    end
    n_redirect++;
    if (e.rd.taken) n_redirect_taken++;
    else n_redirect_fall++;
  endfunction

  function automatic void check_group(wh_flush_t f);
    int taken_now;
    taken_now = 0;
    for (int j = 0; j < W; j++) begin
      tb_exp_t e;
      wh_cfi_e kind;
      longint  offset;
      if (!inst_valid[j] || ptr_flushed(f, inst[j].ptr)) continue;
      ref_decode(inst[j].bits, kind, offset);
      if (inst[j].pred_taken && (inst[j].exc_valid || kind == CFI_NONE)) begin
        fail($sformatf("pred_taken on a non-transfer %s", show(inst[j])));
      end
      taken_now++;
      if (model.exp_inst.size() == 0) begin
        fail($sformatf("unexpected instruction %s", show(inst[j])));
        continue;
      end
      e = model.exp_inst.pop_front();
      if (inst[j] !== e.inst) begin
        fail($sformatf(
             "lane %0d of block %0d\n  got      %s\n  expected %s",
             j,
             e.seq,
             show(
                 inst[j]
             ),
             show(
                 e.inst
             )
             ));
      end
      checked++;
      rp_seq = e.seq;
      rp_off = int'(e.inst.off) + (e.inst.rvc ? 2 : 4);
      if (inst[j].spill) n_spill++;
      if (inst[j].page_cross) n_page_cross++;
      if (inst[j].exc_valid) n_exc++;
      if (inst[j].exc_valid && !inst[j].rvc) n_second_tval++;
    end
    if (taken_now == W) n_full_groups++;
  endfunction

  // ---------------------------------------------------------------------------
  // ONE CYCLE
  // ---------------------------------------------------------------------------
  task automatic step();
    wh_flush_t f;
    bit out_fire;
    bit in_fire;
    bit in_drop;
    int override_seq;
    longint new_pc;
    bit new_hi;
    int r;

    @(posedge clk);
    #1;
    cycles++;
    check_pd();

    // flush for this cycle
    f = '0;
    override_seq = -1;
    new_hi = 0;
    new_pc = 0;
    r = rng.below(1000);
    if (pd_redirect_valid) begin
      check_redirect();
      f.valid = 1;
      f.src   = FL_PREDECODE;
      f.ptr   = ptr_inc_tb(pd_redirect.ptr);
    end else if (force_backend) begin
      f.valid = 1;
      f.src = FL_BACKEND;
      f.all = 1;
      new_pc = force_pc;
      force_backend = 0;
    end else if (r < backend_percent) begin
      f.valid = 1;
      f.src = FL_BACKEND;
      f.all = 1;
      new_pc = random_pc();
      new_hi = rng.chance(8);
      hi_tval = {rng.chance(50) ? 16'h8000 : 16'h0001, 48'(rng.next())};
      xlate_on = rng.chance(50);
    end else if (r < backend_percent + refetch_percent) begin
      f.valid = 1;
      f.src   = rng.chance(50) ? FL_REFETCH : FL_WATCHDOG;
      f.ptr   = ptr_of(rp_seq, ENTRIES);
      f.off   = (BLOCK_OFF_W + 1)'(rp_off);
    end else if (r < backend_percent + refetch_percent + override_percent
                 && gen_seq > send_seq && blocks.exists(
            send_seq - 1
        )) begin
      override_seq = send_seq + rng.below(gen_seq - send_seq);
      f.valid = 1;
      f.src = FL_OVERRIDE;
      f.ptr = ptr_of(override_seq, ENTRIES);
    end
    flush = f;

    // packet port: a presented packet stays until it is taken or flushed
    form_blocks();
    if (!pkt_up && !hold_input && send_seq < gen_seq && rng.chance(valid_percent)) begin
      pkt_up = 1;
      pkt_seq = send_seq;
      fpkt = packet(blocks[send_seq]);
    end
    fpkt_valid = pkt_up;
    inst_ready = rng.chance(ready_percent);
    #1;

    // handshakes of this cycle
    out_fire = inst_valid[0] && inst_ready;
    in_fire  = pkt_up && fpkt_ready && !ptr_flushed(f, fpkt.ptr);
    in_drop  = pkt_up && ptr_flushed(f, fpkt.ptr);
    if (out_fire) check_group(f);
    if (out_fire) idle_cycles = 0;
    else idle_cycles++;
    if (idle_cycles == 300)
      fail($sformatf("no instruction for 300 cycles, %0d expected", model.exp_inst.size()));
    if (out_fire && inst_valid == '1) n_steady_insts += W;
    if (in_fire) begin
      model.process(blocks[pkt_seq], block_fault(mem, blocks[pkt_seq]));
      send_seq = pkt_seq + 1;
      pkt_up   = 0;
    end
    if (in_drop) pkt_up = 0;

    // flush effects on the models
    if (f.valid) begin
      case (f.src)
        FL_PREDECODE: begin
          int k;
          k = -1;
          foreach (blocks[s]) if (ptr_of(s, ENTRIES) == pd_redirect.ptr && s < gen_seq) k = s;
          if (k < 0) begin
            fail("redirect names no block in flight");
          end else begin
            blocks[k].taken = pd_redirect.taken;
            blocks[k].cfi_off = int'(pd_redirect.off);
            blocks[k].kind = pd_redirect.cfi;
            blocks[k].target = longint'(pd_redirect.target);
            blocks[k].len = int'(pd_redirect.off) + int'(pd_redirect.len);
            // The FTQ keeps a cut block within its page and the window plus 2
            // bytes.
            if (blocks[k].len > int'(PAGE - blocks[k].start % PAGE)) begin
              blocks[k].len = int'(PAGE - blocks[k].start % PAGE);
            end
            if (blocks[k].len > CFG.fetch_bytes + 2) blocks[k].len = CFG.fetch_bytes + 2;
            for (int s = k + 1; s < gen_seq; s++) blocks.delete(s);
            gen_seq = k + 1;
            if (send_seq > k + 1) send_seq = k + 1;
            former.restart(longint'(pd_redirect.target));
            model.drop_from(k + 1);
            model.wrong_path = 0;
            model.lenient_pd.delete();
          end
        end
        FL_BACKEND: begin
          model.reset();
          backend_restart(new_pc, new_hi);
        end
        FL_REFETCH, FL_WATCHDOG: begin
          model.drop_from(rp_seq);
          model.wrong_path = 0;
          model.lenient_pd.delete();
          model.skip_valid = rp_off != 0;
          model.skip_carried = 0;
          model.skip_seq = rp_seq;
          model.skip_off = rp_off;
          send_seq = rp_seq;
          n_drop_skip++;
          if (blocks.exists(rp_seq) && rp_off > blocks[rp_seq].len) begin
            n_carry++;
            if (blocks[rp_seq].taken) n_carry_taken++;
            if (stale_split && blocks.exists(rp_seq + 1) && rng.chance(60)) stale_slot(rp_seq + 1);
          end
        end
        FL_OVERRIDE: begin
          for (int s = override_seq; s < gen_seq; s++) blocks.delete(s);
          former.restart(
              blocks[override_seq - 1].taken ? blocks[override_seq - 1].target
                         : blocks[override_seq - 1].start + blocks[override_seq - 1].len);
          gen_seq = override_seq;
        end
        default: ;
      endcase
    end
  endtask

  // The block after a split instruction keeps a stale taken slot on that
  // instruction's second parcel, as if it had been predicted for other code.
  function automatic void stale_slot(int k);
    tb_block_t b;
    b = blocks[k];
    b.taken = 1;
    b.cfi_off = 0;
    b.kind = wh_cfi_e'(1 + rng.below(7));
    b.target = former.near(b.start);
    if (b.len > 2) b.len = rng.chance(50) ? 4 : 2;
    blocks[k] = b;
    for (int s = k + 1; s < gen_seq; s++) blocks.delete(s);
    gen_seq = k + 1;
    former.restart(b.target);
  endfunction

  function automatic wh_ftq_ptr_t ptr_inc_tb(wh_ftq_ptr_t p);
    if (int'(p[FTQ_IDX_W-1:0]) == ENTRIES - 1) return {~p[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    return p + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // DIRECTED SET-UPS
  // ---------------------------------------------------------------------------
  function automatic tb_block_t fall_block(longint start, int len);
    return
    '{
        seq: 0,
        start: start,
        len: len,
        taken: 0,
        cfi_off: 0,
        kind: CFI_NONE,
        target: 0,
        hi_fault: 0,
        hi_cause: EXC_NONE
    }
    ;
  endfunction

  function automatic void lay32(longint from, longint to);
    for (longint a = from; a < to; a += 4) begin
      mem.put32(a, {12'(rng.below(4096)), 5'(rng.below(32)), 3'b000, 5'(rng.below(32)), 7'h13});
    end
  endfunction

  // 16-bit and 32-bit instructions without transfers, so that blocks end on
  // either kind of parcel
  localparam longint HOLD_BASE = 64'h0000_0080_0000;
  bit inst_start[longint];

  function automatic void lay_mixed(longint from, longint to);
    longint a;
    a = from;
    while (a < to) begin
      inst_start[a] = 1;
      if (rng.chance(30)) begin
        mem.put16(a, mem.plain16());
        a += 2;
      end else begin
        mem.put32(a, {12'(rng.below(4096)), 5'(rng.below(32)), 3'b000, 5'(rng.below(32)), 7'h13});
        a += 4;
      end
    end
  endfunction

  // Quiet stimulus: no random flushes, fall-through blocks
  function automatic void quiet(longint pc);
    backend_percent = 0;
    refetch_percent = 0;
    override_percent = 0;
    former.policy = POLICY_FALL;
    former.restart(pc);
    rp_seq = 0;
    rp_off = 0;
  endfunction

  function automatic void setup();
    longint p;
    int fb;
    fb = CFG.fetch_bytes;
    valid_percent = 80;
    ready_percent = 80;
    backend_percent = 4;
    refetch_percent = 4;
    override_percent = 10;
    former.restart(random_pc());
    case (test_name)
      "random": begin
        mem.fault_percent = 3;
        mem.error_percent = 2;
      end
      "random_clean": begin
        valid_percent = 100;
        ready_percent = 100;
      end
      "split": begin
        // every block ends on a first parcel, at a line end and at a page end too
        p = 64'h0000_0040_0e00;
        quiet(p);
        mem.mix = MIX_ALU32;
        mem.put16(p, 16'h0001);
        lay32(p + 2, p + 65536);
      end
      "split_restart": begin
        // restart points after a split instruction skip into the next block
        p = 64'h0000_0040_0e00;
        quiet(p);
        refetch_percent = 40;
        former.policy = POLICY_PAIRS;
        mem.mix = MIX_ALU32;
        mem.put16(p, 16'h0001);
        lay32(p + 2, p + 65536);
      end
      "split_slot": begin
        // restart points after a split instruction meet a stale taken slot
        // on its second parcel
        p = 64'h0000_0040_0e00;
        quiet(p);
        refetch_percent = 40;
        stale_split = 1;
        former.policy = POLICY_PAIRS;
        mem.mix = MIX_ALU32;
        mem.put16(p, 16'h0001);
        lay32(p + 2, p + 65536);
      end
      "split_jump": begin
        // A loop ends in a JAL whose second parcel is in the next page. The
        // block cut at the JAL stops at the page end, so a restart point after
        // the JAL lies 2 bytes past that taken block.
        p = 64'h0000_0040_1000 - fb;
        quiet(p);
        refetch_percent = 40;
        mem.mix = MIX_ALU32;
        mem.put16(p, 16'h0001);
        lay32(p + 2, p + fb - 2);
        lay32(p + fb + 2, p + fb + 256);
        mem.put32(p + fb - 2, enc_jal(-(fb - 2), 5'd0));
      end
      "split_fault": begin
        // the second parcel's page faults
        p = 64'hffff_ffff_ef00;
        quiet(p);
        mem.mix = MIX_ALU32;
        mem.page_fault[64'hffff_ffff_f000/PAGE] = 1;
        mem.put16(p, 16'h0001);
        lay32(p + 2, p + 65536);
      end
      "half_block": begin
        // a 2-byte block at a page end holds only the second half
        p = 64'h0000_0040_1ffe - fb;
        quiet(p);
        mem.mix = MIX_ALU32;
        mem.put16(p, 16'h0001);
        lay32(p + 2, p + 65536);
        former.fixed[p] = fall_block(p, fb);
        former.fixed[p+fb] = fall_block(p + fb, 2);
      end
      "hidden_jal": begin
        p = 64'h0000_0050_0000;
        quiet(p);
        mem.mix = MIX_ADDIW;
        for (longint a = p; a < p + 512; a += 2) void'(mem.rd(a));
        mem.put32(p + 6, enc_jal(64, 5'd1));
        mem.put16(p + 64 + 6, enc_cj(-32));
      end
      "wrong_target": begin
        tb_block_t b;
        p = 64'h0000_0050_0000;
        quiet(p);
        mem.mix = MIX_ADDIW;
        for (longint a = p; a < p + 512; a += 2) void'(mem.rd(a));
        mem.put32(p + 8, enc_jal(96, 5'd0));
        b = fall_block(p, 12);
        b.taken = 1;
        b.cfi_off = 8;
        b.kind = CFI_JUMP;
        b.target = p + 200;
        former.fixed[p] = b;
      end
      "slot_non_cfi": begin
        tb_block_t b;
        p = 64'h0000_0050_0000;
        quiet(p);
        mem.mix = MIX_ALU32;
        lay32(p, p + 1024);
        // slot on an ordinary instruction
        b = fall_block(p, 12);
        b.taken = 1;
        b.cfi_off = 8;
        b.kind = CFI_BRANCH;
        b.target = p + 300;
        former.fixed[p] = b;
        // slot on a second parcel
        b = fall_block(p + 12, 10);
        b.taken = 1;
        b.cfi_off = 6;
        b.kind = CFI_RET;
        b.target = p + 400;
        former.fixed[p+12] = b;
        // slot on the first parcel of an instruction that runs into the next block
        b = fall_block(p + 52, 10);
        b.taken = 1;
        b.cfi_off = 8;
        b.kind = CFI_JUMP;
        b.target = p + 500;
        former.fixed[p+52] = b;
      end
      "slot_none": begin
        // taken slots of kind CFI_NONE, as an upset BTB entry gives them
        tb_block_t b;
        p = 64'h0000_0050_0000;
        quiet(p);
        mem.mix = MIX_ALU32;
        lay32(p, p + 1024);
        // on the block's first instruction
        b = fall_block(p, 4);
        b.taken = 1;
        b.kind = CFI_NONE;
        b.target = 64'h8000_0000;
        former.fixed[p] = b;
        // on a later instruction
        b = fall_block(p + 4, 12);
        b.taken = 1;
        b.cfi_off = 8;
        b.kind = CFI_NONE;
        b.target = 64'h8000_0000;
        former.fixed[p+4] = b;
        // on a second parcel
        b = fall_block(p + 16, 10);
        b.taken = 1;
        b.cfi_off = 6;
        b.kind = CFI_NONE;
        b.target = 64'h8000_0000;
        former.fixed[p+16] = b;
        // on an instruction that the block cuts
        b = fall_block(p + 24, 10);
        b.taken = 1;
        b.cfi_off = 8;
        b.kind = CFI_NONE;
        b.target = 64'h8000_0000;
        former.fixed[p+24] = b;
      end
      "slot_spill": begin
        // slot at offset 0 of the block that completes a split instruction
        tb_block_t b;
        p = 64'h0000_0050_0000;
        quiet(p);
        mem.mix = MIX_ALU32;
        mem.put16(p, 16'h0001);
        lay32(p + 2, p + 65536);
        mem.put32(p + 10, enc_jalr(5'd0, 5'd6, 0));
        // an ordinary instruction falls through
        former.fixed[p] = fall_block(p, 4);
        b = fall_block(p + 4, 4);
        b.taken = 1;
        b.kind = CFI_JUMP;
        b.target = 64'h8000_0000;
        former.fixed[p+4] = b;
        // an indirect jump keeps the predicted target
        former.fixed[p+6] = fall_block(p + 6, 4);
        former.fixed[p+10] = fall_block(p + 10, 2);
        b = fall_block(p + 12, 4);
        b.taken = 1;
        b.kind = CFI_BRANCH;
        b.target = p + 602;
        former.fixed[p+12] = b;
      end
      "addiw": begin
        p = 64'h0000_0060_0000;
        quiet(p);
        mem.mix = MIX_ADDIW;
      end
      "holds_parcel": begin
        p = HOLD_BASE;
        quiet(p);
        mem.mix = MIX_ALU32;
        lay_mixed(p, p + 65536);
      end
      "throughput": begin
        p = 64'h0000_0070_0000;
        quiet(p);
        mem.mix = MIX_ALU32;
        valid_percent = 100;
        ready_percent = 100;
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase
  endfunction

  function automatic void final_checks();
    if (checked < 50) fail($sformatf("only %0d instructions checked", checked));
    case (test_name)
      "split": begin
        if (n_spill < 3) fail($sformatf("%0d split instructions, expected 3", n_spill));
        if (n_page_cross < 1) fail("no page-crossing instruction");
      end
      "split_restart": begin
        if (n_carry < 1) fail("no restart point past the end of a block");
      end
      "split_slot": begin
        if (model.skip_slot_redirects < 3) begin
          fail($sformatf("%0d stale slots after a restart past a block end redirected, 3 expected",
                         model.skip_slot_redirects));
        end
      end
      "split_jump": begin
        if (n_carry_taken < 3) begin
          fail($sformatf("%0d restart points past the end of a taken block, 3 expected",
                         n_carry_taken));
        end
      end
      "split_fault": begin
        if (n_second_tval < 1) fail("no fault on a second parcel");
      end
      "half_block": begin
        if (n_spill < 1) fail("no split into the 2-byte block");
      end
      "hidden_jal": begin
        if (n_redirect_taken < 2) fail("hidden jumps not redirected");
      end
      "wrong_target": begin
        if (n_redirect_taken < 1) fail("wrong target not redirected");
      end
      "slot_non_cfi": begin
        if (n_redirect_fall < 3) fail("taken slots on ordinary instructions not redirected");
      end
      "slot_none": begin
        if (n_redirect_fall < 4) fail("taken slots of kind CFI_NONE not redirected");
      end
      "slot_spill": begin
        if (n_redirect_fall < 1 || n_redirect_taken < 1) begin
          fail("slots inside split instructions not redirected");
        end
      end
      "addiw": begin
        if (n_redirect != 0) fail("C.ADDIW redirected");
      end
      "holds_parcel": begin
        $display("holds_parcel: %0d pauses with a waiting parcel, %0d without", n_hold_checks[1],
                 n_hold_checks[0]);
        if (n_hold_checks[1] < 5 || n_hold_checks[0] < 5) begin
          fail($sformatf(
               "%0d pauses with a waiting parcel and %0d without, 5 of each expected",
               n_hold_checks[1],
               n_hold_checks[0]
               ));
        end
      end
      "throughput": begin
        real rate;
        rate = real'(n_steady_insts) / real'(cycles - 20);
        $display("throughput: %0d instructions in %0d cycles, %0.2f per cycle", checked, cycles,
                 real'(checked) / real'(cycles));
        if (checked < (cycles - 20) * W) begin
          fail($sformatf("throughput %0d below %0d per cycle", checked, W));
        end
        if (rate < real'(W) * 0.98) fail("full groups not sustained");
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // WAITING PARCEL
  // ---------------------------------------------------------------------------
  // The input pauses until every expected instruction has gone out and the
  // last packet has settled in the buffer. From then on the aligner holds a
  // parcel exactly when the model waits for the next block's first parcel.
  localparam int SETTLE_CYCLES = 6;
  localparam int HOLD_CYCLES = 8;
  localparam int DRAIN_MAX = 200;
  localparam int PAUSES = 40;

  task automatic pause_and_check();
    int waited;
    bit expect_hold;
    bit wrong;
    hold_input = 1;
    waited = 0;
    while ((pkt_up || model.exp_inst.size() != 0 || model.exp_rd.size() != 0) &&
           waited < DRAIN_MAX) begin
      step();
      waited++;
    end
    if (waited == DRAIN_MAX) fail("stream not drained during a pause");
    repeat (SETTLE_CYCLES) step();
    expect_hold = model.tail_valid;
    wrong = 0;
    for (int c = 0; c < HOLD_CYCLES; c++) begin
      if (holds_parcel !== expect_hold && !wrong) begin
        wrong = 1;
        fail($sformatf(
             "holds_parcel %b in a pause after block %0d, expected %b",
             holds_parcel,
             send_seq - 1,
             expect_hold
             ));
      end
      step();
    end
    n_hold_checks[expect_hold]++;
  endtask

  // Pauses after a varying number of blocks, so that the waiting parcel sits
  // at varying buffer positions. A backend redirect in some pauses drops it.
  task automatic run_holds();
    for (int n = 0; n < PAUSES && errors < 10; n++) begin
      int target_seq;
      hold_input = 0;
      target_seq = send_seq + 1 + rng.below(6);
      while (send_seq < target_seq && errors < 10) step();
      pause_and_check();
      if (rng.chance(25)) begin
        longint pc;
        pc = HOLD_BASE + 2 * rng.below(20000);
        while (!inst_start.exists(pc)) pc += 2;
        force_pc = pc;
        force_backend = 1;
        step();
        pause_and_check();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int n_cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", n_cycles)) n_cycles = 20000;
    rng = new(64'(seed));
    mem = new(rng);
    former = new(mem, rng, CFG.fetch_bytes);
    model = new(mem, ENTRIES);
    errors = 0;
    checked = 0;
    cycles = 0;
    gen_seq = 0;
    send_seq = 0;
    pkt_up = 0;
    hi_tval = '0;
    xlate_on = 1'b0;
    rp_seq = 0;
    rp_off = 0;
    hold_input = 0;
    force_backend = 0;
    force_pc = 0;
    stale_split = 0;
    n_carry_taken = 0;
    n_hold_checks = '{0, 0};
    setup();
    if (test_name == "throughput") n_cycles = 400;
    else if (test_name != "random" && test_name != "random_clean" && n_cycles > 2000)
      n_cycles = 2000;

    rst_n = 1'b0;
    flush = '0;
    fpkt_valid = 1'b0;
    fpkt = '0;
    inst_ready = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    model.hi_tval  = hi_tval;
    model.xlate_on = xlate_on;

    if (test_name == "holds_parcel") begin
      run_holds();
    end else begin
      for (int c = 0; c < n_cycles && errors < 10; c++) begin
        step();
        model.hi_tval  = hi_tval;
        model.xlate_on = xlate_on;
        if (test_name == "throughput" && c == 20) begin
          checked = 0;
          n_steady_insts = 0;
          cycles = 0;
        end
      end
    end
    final_checks();
    $display("tb_aligner %s seed %0d: %0d instructions, %0d redirects, %0d split, %0d exceptions",
             test_name, seed, checked, n_redirect, n_spill, n_exc);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
