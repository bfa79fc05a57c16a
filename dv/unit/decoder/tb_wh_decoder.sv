// Unit testbench of the decoder against the reference decode and fusion.
module tb;
  import wh_pkg::*;
  import wh_decoder_ref_pkg::*;

  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int W = CFG.decode_w;
  localparam int FTQ = CFG.ftq_entries;
  localparam int RANDOM_BLOCKS = 6000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  wh_flush_t flush;
  logic [W-1:0] inst_valid;
  wh_inst_t inst[W];
  logic inst_ready;
  logic [W-1:0] uop_valid;
  wh_uop_t uop[W];
  logic uop_ready;

  wh_decoder #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .inst_valid(inst_valid),
      .inst(inst),
      .inst_ready(inst_ready),
      .uop_valid(uop_valid),
      .uop(uop),
      .uop_ready(uop_ready)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // STIMULUS STREAM
  // ---------------------------------------------------------------------------
  typedef struct {
    wh_inst_t inst;
    bit group_start;  // begins a decode group
  } item_t;

  typedef struct {
    wh_uop_t uops[$];
    longint  accepted;
  } group_t;

  item_t pending[$];
  group_t expected[$];
  int presented;
  longint cycle;

  wh_ftq_ptr_t next_ptr;
  wh_ftq_ptr_t block_ptr;
  logic [VA_W-1:0] block_start;
  int block_off;
  int block_first;  // index in pending of the block's first item

  // Test controls
  int ready_pct;
  int bubble_pct;
  int flush_pct;
  int group_pct;
  bit always_ready;

  // Results
  int passed;
  int failed;
  int fused_seen[8];
  int illegal_seen;
  int fault_seen;
  int flush_seen;
  int rvc_seen[$];

  function automatic wh_ftq_ptr_t ptr_inc(wh_ftq_ptr_t p);
    if (int'(p[FTQ_IDX_W-1:0]) == FTQ - 1) return {~p[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    return p + 1'b1;
  endfunction

  function automatic bit dropped(wh_flush_t fl, wh_ftq_ptr_t p);
    return fl.valid && (fl.all || !ftq_older(p, fl.ptr));
  endfunction

  // Idle lanes carry junk, so that nothing depends on them
  function automatic wh_inst_t rand_inst();
    logic [$bits(wh_inst_t)-1:0] junk;
    for (int i = 0; i < $bits(wh_inst_t); i += 32) junk[i+:32] = $urandom;
    return wh_inst_t'(junk);
  endfunction

  function automatic logic [31:0] rand_parcel();
    logic [15:0] p;
    p = 16'($urandom);
    if (p[1:0] == 2'b11) p[1:0] = 2'($urandom_range(2, 0));
    return {16'h0000, p};
  endfunction

  function automatic bit coin();
    return 1'($urandom);
  endfunction

  function automatic logic [VA_W-1:0] rand_va();
    logic [VA_W-1:0] va;
    va = VA_W'({$urandom, $urandom});
    va[0] = 1'b0;
    // Some blocks sit just below the top of the address space
    if ($urandom_range(9, 0) == 0) va[VA_W-1:8] = '1;
    return va;
  endfunction

  function automatic void begin_block(logic [VA_W-1:0] start = rand_va());
    block_ptr = next_ptr;
    next_ptr = ptr_inc(next_ptr);
    block_start = start;
    block_off = 0;
    block_first = pending.size();
  endfunction

  function automatic void push(logic [31:0] bits, bit group_start = 1'b0);
    item_t it;
    bit rvc;
    int len;
    rvc = bits[1:0] != 2'b11;
    len = rvc ? 2 : 4;
    it.inst = '0;
    it.inst.pc = block_start + VA_W'(block_off);
    it.inst.ptr = block_ptr;
    it.inst.off = BLOCK_OFF_W'(block_off);
    it.inst.bits = rvc ? {16'h0000, bits[15:0]} : bits;
    it.inst.rvc = rvc;
    it.inst.spill = block_off + len > MAX_FETCH_BYTES;
    it.inst.pred_npc = it.inst.pc + VA_W'(len);
    it.inst.exc_cause = EXC_NONE;
    it.group_start = group_start;
    block_off += len;
    pending.push_back(it);
  endfunction

  // A fetch fault of the first parcel (rvc set) or of the second parcel
  function automatic void push_fault(bit second_parcel, logic [31:0] bits = $urandom,
                                     bit group_start = 1'b0);
    item_t it;
    it.inst = '0;
    it.inst.pc = block_start + VA_W'(block_off);
    it.inst.ptr = block_ptr;
    it.inst.off = BLOCK_OFF_W'(block_off);
    it.inst.rvc = !second_parcel;
    it.inst.bits = second_parcel ? bits : 32'h0;
    it.inst.exc_valid = 1'b1;
    it.inst.exc_cause = coin() ? EXC_INSTR_ACCESS : EXC_INSTR_PAGE;
    it.inst.tval = second_parcel ? XLEN'(it.inst.pc + 2) : {$urandom, $urandom};
    it.inst.pred_npc = it.inst.pc + (second_parcel ? 4 : 2);
    it.group_start = group_start;
    block_off += second_parcel ? 4 : 2;
    pending.push_back(it);
  endfunction

  // Close the block; a taken prediction sits on its last instruction
  function automatic void end_block(bit taken = 1'b0);
    int last;
    last = pending.size() - 1;
    if (last < block_first) return;
    pending[last].inst.last_in_block = 1'b1;
    if (taken && !pending[last].inst.exc_valid) begin
      pending[last].inst.pred_taken = 1'b1;
      pending[last].inst.pred_npc   = rand_va();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // INSTRUCTION MAKERS
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] rand_valid32();
    int k;
    logic [31:0] w;
    k = $urandom_range(base_table.size() - 1, 0);
    w = ($urandom & ~base_table[k].mask) | base_table[k].match;
    if (base_table[k].rm && w[14:12] inside {3'd5, 3'd6}) w[14:12] = 3'd7;
    return w;
  endfunction

  function automatic logic [31:0] rand_valid16(int k = -1);
    logic [15:0] p;
    logic [31:0] word;
    int got;
    if (k < 0) k = $urandom_range(rvc_table.size() - 1, 0);
    for (int tries = 0; tries < 64; tries++) begin
      p = (16'($urandom) & ~rvc_table[k].mask) | rvc_table[k].match;
      if (expand(p, word, got) && got == k) return {16'h0000, p};
    end
    return {16'h0000, rvc_table[k].match};
  endfunction

  function automatic logic [31:0] rand_reserved16(int k);
    logic [15:0] p;
    logic [31:0] word;
    int got;
    for (int tries = 0; tries < 4096; tries++) begin
      p = (16'($urandom) & ~rvc_table[k].mask) | rvc_table[k].match;
      if (rvc_table[k].cond == CC_NONZERO_RD) p[11:7] = 5'd0;
      if (!expand(p, word, got) && got == k) return {16'h0000, p};
    end
    return 32'h0;
  endfunction

  function automatic logic [31:0] a(wh_op_e op, int rd, int rs1, int rs2, int imm);
    return assemble(op, rd, rs1, rs2, 64'(imm));
  endfunction

  function automatic int rand_imm12();
    return int'($urandom_range(4095, 0)) - 2048;
  endfunction

  // Compressed forms used by the fusion cases
  function automatic logic [31:0] c_lui(int rd, logic [5:0] imm6);
    return {16'h0, 3'b011, imm6[5], 5'(rd), imm6[4:0], 2'b01};
  endfunction

  function automatic logic [31:0] c_addi(int rd, logic [5:0] imm6);
    return {16'h0, 3'b000, imm6[5], 5'(rd), imm6[4:0], 2'b01};
  endfunction

  function automatic logic [31:0] c_li(int rd, logic [5:0] imm6);
    return {16'h0, 3'b010, imm6[5], 5'(rd), imm6[4:0], 2'b01};
  endfunction

  function automatic logic [31:0] c_slli(int rd, logic [5:0] shamt);
    return {16'h0, 3'b000, shamt[5], 5'(rd), shamt[4:0], 2'b10};
  endfunction

  function automatic logic [31:0] c_add(int rd, int rs2);
    return {16'h0, 4'b1001, 5'(rd), 5'(rs2), 2'b10};
  endfunction

  function automatic logic [31:0] c_jalr(int rs1);
    return {16'h0, 4'b1001, 5'(rs1), 5'd0, 2'b10};
  endfunction

  function automatic logic [31:0] c_branch(bit ne, int rs1_prime, logic [7:0] offset_bits);
    return {
      16'h0, 2'b11, ne, offset_bits[7], offset_bits[6:5], 3'(rs1_prime), offset_bits[4:0], 2'b01
    };
  endfunction

  function automatic logic [31:0] c_jump(logic [11:1] offset);
    return {
      16'h0,
      3'b101,
      offset[11],
      offset[4],
      offset[9:8],
      offset[10],
      offset[6],
      offset[7],
      offset[3:1],
      offset[5],
      2'b01
    };
  endfunction

  function automatic logic [31:0] c_load(bit dbl, int rd_prime, int rs1_prime,
                                         logic [4:0] offset_bits);
    return {
      16'h0, 2'b01, dbl, offset_bits[4:2], 3'(rs1_prime), offset_bits[1:0], 3'(rd_prime), 2'b00
    };
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKING
  // ---------------------------------------------------------------------------
  function automatic string show(wh_uop_t u);
    return $sformatf(
        "pc=%h ptr=%h off=%0d len=%0d rvc=%0d fused=%0d fuse=%s op=%s op2=%s rd=%h rs1=%h rs2=%h rs3=%h imm=%h rm=%0d aq=%0d rl=%0d cfi=%s target=%h pt=%0d npc=%h exc=%0d cause=%0d tval=%h instr=%h",
        u.pc,
        u.ftq_ptr,
        u.ftq_off,
        u.len,
        u.rvc,
        u.fused,
        u.fuse.name(),
        u.op.name(),
        u.op2.name(),
        u.rd,
        u.rs1,
        u.rs2,
        u.rs3,
        u.imm,
        u.rm,
        u.aq,
        u.rl,
        u.cfi.name(),
        u.target,
        u.pred_taken,
        u.pred_npc,
        u.exc_valid,
        u.exc_cause,
        u.tval,
        u.instr
    );
  endfunction

  function automatic void fail(string msg);
    failed++;
    $error("%s", msg);
  endfunction

  function automatic void check_output();
    group_t g;
    int n;
    if ((uop_valid & (uop_valid + 1'b1)) != '0)
      fail($sformatf("uop_valid not packed: %b", uop_valid));
    if (!(uop_valid[0] && uop_ready)) return;
    n = $countones(uop_valid);
    if (expected.size() == 0) begin
      fail($sformatf("unexpected group of %0d micro-ops: %s", n, show(uop[0])));
      return;
    end
    g = expected.pop_front();
    if (cycle - g.accepted < 2)
      fail($sformatf("group left %0d cycles after entry", cycle - g.accepted));
    if (always_ready && cycle - g.accepted != 2) begin
      fail($sformatf("group took %0d cycles with the queue always ready", cycle - g.accepted));
    end
    if (n != g.uops.size()) begin
      fail($sformatf(
           "group size %0d, expected %0d; first expected %s", n, g.uops.size(), show(g.uops[0])));
      return;
    end
    for (int i = 0; i < n; i++) begin
      if (uop[i] !== g.uops[i]) begin
        fail($sformatf("slot %0d\n  got      %s\n  expected %s", i, show(uop[i]), show(g.uops[i])));
      end else begin
        passed++;
        if (g.uops[i].fused) fused_seen[g.uops[i].fuse]++;
        if (g.uops[i].exc_cause == EXC_ILLEGAL) illegal_seen++;
        if (g.uops[i].exc_valid && g.uops[i].exc_cause != EXC_ILLEGAL) fault_seen++;
      end
    end
  endfunction

  function automatic void accept_group();
    wh_uop_t lanes[$];
    group_t g;
    int k;
    for (int i = 0; i < presented; i++) begin
      item_t it = pending.pop_front();
      if (!dropped(flush, it.inst.ptr)) lanes.push_back(expect_uop(it.inst));
      if (it.inst.rvc && !it.inst.exc_valid) begin
        k = find_rvc(it.inst.bits[15:0]);
        if (k >= 0) rvc_seen[k]++;
      end
    end
    block_first -= presented;
    presented = 0;
    fuse_group(lanes, g.uops);
    g.accepted = cycle;
    if (g.uops.size() > 0) expected.push_back(g);
  endfunction

  function automatic void apply_flush();
    group_t kept[$];
    item_t  left[$];
    if (!flush.valid) return;
    flush_seen++;
    for (int j = 0; j < expected.size(); j++) begin
      group_t g;
      g.accepted = expected[j].accepted;
      for (int i = 0; i < expected[j].uops.size(); i++) begin
        if (!dropped(flush, expected[j].uops[i].ftq_ptr)) g.uops.push_back(expected[j].uops[i]);
      end
      if (g.uops.size() > 0) kept.push_back(g);
    end
    expected = kept;
    foreach (pending[i]) begin
      if (!dropped(flush, pending[i].inst.ptr)) left.push_back(pending[i]);
    end
    pending = left;
    if (pending.size() > 0) pending[0].group_start = 1'b1;
    presented   = 0;
    block_first = pending.size();
    if (flush.all) begin
      next_ptr[FTQ_IDX_W] = 1'($urandom);
      next_ptr[FTQ_IDX_W-1:0] = FTQ_IDX_W'($urandom_range(FTQ - 1, 0));
    end else begin
      next_ptr = flush.ptr;
    end
  endfunction

  // A pointer near the ones in flight
  function automatic wh_ftq_ptr_t pick_flush_ptr();
    wh_ftq_ptr_t choices[$];
    for (int j = 0; j < expected.size(); j++) choices.push_back(expected[j].uops[0].ftq_ptr);
    foreach (pending[i]) if (i < 2 * W) choices.push_back(pending[i].inst.ptr);
    choices.push_back(next_ptr);
    return choices[$urandom_range(choices.size()-1, 0)];
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE
  // ---------------------------------------------------------------------------
  task automatic step();
    @(negedge clk);
    cycle++;

    flush = '0;
    if (flush_pct > 0 && $urandom_range(99, 0) < flush_pct) begin
      flush.valid = 1'b1;
      flush.all   = $urandom_range(3, 0) == 0;
      flush.src   = flush.all ? FL_BACKEND : FL_PREDECODE;
      flush.ptr   = pick_flush_ptr();
    end
    uop_ready = always_ready || $urandom_range(99, 0) < ready_pct;

    if (presented == 0 && pending.size() > 0 && $urandom_range(99, 0) >= bubble_pct) begin
      presented = 1;
      while (presented < W && presented < pending.size() && !pending[presented].group_start) begin
        presented++;
      end
    end
    inst_valid = '0;
    for (int i = 0; i < W; i++) begin
      inst[i] = i < presented ? pending[i].inst : rand_inst();
      inst_valid[i] = i < presented;
    end

    #1;
    check_output();
    if (inst_valid[0] && inst_ready) accept_group();
    apply_flush();
  endtask

  task automatic drain();
    int guard = 0;
    flush_pct  = 0;
    bubble_pct = 0;
    while ((pending.size() > 0 || expected.size() > 0) && guard < 100000) begin
      step();
      guard++;
    end
    if (expected.size() != 0) fail($sformatf("%0d groups never left the decoder", expected.size()));
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED CASES
  // ---------------------------------------------------------------------------
  // Every compressed form, with its reserved variants
  task automatic directed_rvc();
    for (int k = 0; k < rvc_table.size(); k++) begin
      begin_block();
      for (int n = 0; n < 12; n++) push(rand_valid16(k), n % 4 == 0);
      if (rvc_table[k].cond != CC_NONE) begin
        for (int n = 0; n < 4; n++) push(rand_reserved16(k));
      end
      end_block(coin());
    end
    drain();
  endtask

  // Direct targets and AUIPC sums whose carry or borrow crosses bit 21 or 32
  task automatic directed_targets();
    logic [VA_W-1:0] starts[$];
    starts.push_back('0);
    starts.push_back({{(VA_W - 6) {1'b1}}, 6'h00});
    for (int rep = 0; rep < 6; rep++) begin
      logic [VA_W-1:0] upper;
      upper = rand_va();
      starts.push_back({upper[VA_W-1:21], 21'h1f_ffc0});
      starts.push_back({upper[VA_W-1:21], 21'h00_0010});
      starts.push_back({upper[VA_W-1:32], 32'hffff_ffc0});
      starts.push_back({upper[VA_W-1:32], 32'h0000_0010});
    end

    foreach (starts[s]) begin
      for (int rep = 0; rep < 2; rep++) begin
        int r = $urandom_range(31, 1);
        begin_block(starts[s]);
        push(a(OP_JAL, coin() ? 1 : 0, 0, 0, coin() ? 1048574 : -1048576), coin());
        push(a(OP_JAL, 5, 0, 0, 2 * (int'($urandom_range(1048575, 0)) - 524288)));
        push(a(coin() ? OP_BEQ : OP_BLTU, 0, r, 0, coin() ? 4094 : -4096), coin());
        push(c_jump(coin() ? 11'h3ff : 11'h400), coin());
        push(c_jump(11'($urandom)));
        push(c_branch(coin(), $urandom_range(7, 0), {coin(), 7'($urandom)}), coin());
        push(a(OP_AUIPC, r, 0, 0, coin() ? 32'h7fff_f000 : 32'h8000_0000), coin());
        push(a(OP_AUIPC, r, 0, 0, int'($urandom)));
        push(a(OP_JALR, r, r, 0, rand_imm12()));
        end_block(coin());
      end
    end
    drain();
  endtask

  // Encodings that must be illegal, and hints and aliases that must not be
  task automatic directed_illegal();
    logic [31:0] bad [$];
    logic [31:0] good[$];
    bad = {
      32'h0000,
      32'h0004,
      32'h4002,
      32'h5006,
      32'h6002,
      32'h7046,
      32'h6101,
      32'h6281,
      32'h6001,
      32'h6181,
      32'h8002,
      32'h2001,
      32'h3005,
      32'h8000,
      32'h9c41,
      32'h9c61,
      32'h9c5d,
      32'h8400,
      32'h9ffc,
      // W shifts with shamt[5] set
      a(
          OP_SLLIW, 5, 6, 0, 0
      ) | 32'h0200_0000,
      a(OP_SRLIW, 5, 6, 0, 3) | 32'h0200_0000,
      a(OP_SRAIW, 5, 6, 0, 3) | 32'h0200_0000,
      // Static rounding modes 5 and 6
      a(
          OP_FADD_S, 1, 2, 3, 0
      ) | (32'd5 << 12),
      a(OP_FMADD_D, 1, 2, 3, 0) | (32'd6 << 12),
      a(OP_FCVT_D_S, 1, 2, 0, 0) | (32'd5 << 12),
      a(OP_FSQRT_D, 1, 2, 0, 0) | (32'd6 << 12),
      a(OP_FCVT_W_S, 1, 2, 0, 0) | (32'd5 << 12),
      a(OP_FCVT_S_LU, 1, 2, 0, 0) | (32'd6 << 12),
      a(OP_FDIV_D, 1, 2, 3, 0) | (32'd6 << 12),
      // Undefined fields
      a(
          OP_SLLI, 5, 6, 0, 0
      ) | 32'h0400_0000,
      a(OP_SRAI, 5, 6, 0, 0) | 32'h0400_0000,
      a(OP_JALR, 1, 2, 0, 0) | (32'd1 << 12),
      32'h0000_2063,
      32'h0000_7003,
      32'h0000_4023,
      a(OP_LR_W, 5, 6, 0, 0) | (32'd3 << 20),
      32'h0400_0043,
      32'h0600_0053,
      32'h4020_0053,
      32'he000_2053,
      32'h0000_00f3,
      32'h0000_200f,
      32'h0000_001f,
      32'h0000_007f,
      32'hffff_ffff,
      32'h0000_4073,
      32'h3020_0873,
      32'h1220_0f73,
      32'h0400_5033,
      32'h0000_603b,
      32'h0000_402f,
      32'h0000_4007,
      32'h0000_1027,
      32'hf000_1053
    };
    good = {
      32'h0001,
      32'h0005,
      32'h4001,
      32'h6005,
      32'h8002 | 32'h0004,
      32'h9002 | 32'h000c,
      32'h0002,
      32'h0006,
      32'h8001,
      32'h8401,
      32'h2081,
      32'h6000,
      32'he000,
      32'h6002 | 32'h0080,
      32'he002,
      32'h9002,
      32'h9082,
      32'h8082,
      32'h0000_0013,
      32'h8330_000f,
      32'h0ff0_000f,
      32'h0000_100f,
      32'hfff0_100f,
      a(OP_FADD_S, 1, 2, 3, 0) | (32'd7 << 12),
      a(OP_SFENCE_VMA, 0, 5, 6, 0),
      32'h1050_0073,
      32'h3020_0073,
      32'h1020_0073,
      a(OP_SRLI, 5, 6, 0, 63),
      a(OP_SLLIW, 5, 6, 0, 31)
    };
    foreach (bad[i]) begin
      if (mnemonic(bad[i], bad[i][1:0] != 2'b11) != "") begin
        fail($sformatf(
             "reference decodes reserved %h as %s", bad[i], mnemonic(bad[i], bad[i][1:0] != 2'b11)
             ));
      end
    end
    foreach (good[i]) begin
      if (mnemonic(good[i], good[i][1:0] != 2'b11) == "") begin
        fail($sformatf("reference refuses defined %h", good[i]));
      end
    end
    // RV32-only C.JAL, C.FLW, C.FSW, C.FLWSP and C.FSWSP are other RV64 forms
    if (mnemonic(
            32'h2081, 1
        ) != "c.addiw" || mnemonic(
            32'h6000, 1
        ) != "c.ld" || mnemonic(
            32'he000, 1
        ) != "c.sd" || mnemonic(
            32'h6082, 1
        ) != "c.ldsp" || mnemonic(
            32'he002, 1
        ) != "c.sdsp") begin
      fail("reference maps an RV32-only compressed encoding");
    end

    begin_block();
    foreach (bad[i]) push(bad[i], i % 5 == 0);
    end_block();
    begin_block();
    foreach (good[i]) push(good[i], i % 3 == 0);
    end_block();
    drain();
  endtask

  // One idiom case: the pair starts a group after lead filler instructions
  function automatic void pair(logic [31:0] first, logic [31:0] second, int lead = 0,
                               bit taken = 1'b0);
    begin_block();
    for (int i = 0; i < lead; i++) push(a(OP_XORI, 3, 4, 0, i), i == 0);
    push(first, lead == 0);
    push(second);
    end_block(taken);
  endfunction

  task automatic directed_fusion();
    wh_op_e loads[7] = '{OP_LB, OP_LH, OP_LW, OP_LD, OP_LBU, OP_LHU, OP_LWU};
    wh_op_e compares[4] = '{OP_SLT, OP_SLTU, OP_SLTI, OP_SLTIU};
    int lead_max;
    lead_max = W - 2;

    for (int rep = 0; rep < 4; rep++) begin
      int ld = rep % (lead_max + 1);
      int u = int'($urandom);
      int i12 = rand_imm12();
      // LUI and AUIPC with ADDI
      pair(a(OP_LUI, 5, 0, 0, u), a(OP_ADDI, 5, 5, 0, i12), ld);
      pair(a(OP_LUI, 10, 0, 0, u), a(OP_ADDI, 10, 10, 0, -1), ld);
      pair(a(OP_LUI, 10, 0, 0, 32'h8000_0000), a(OP_ADDI, 10, 10, 0, -2048), ld);
      pair(c_lui(5, 6'h21), c_addi(5, 6'h3f), ld);
      pair(c_lui(9, 6'h01), a(OP_ADDI, 9, 9, 0, i12), ld);
      pair(a(OP_LUI, 9, 0, 0, u), c_addi(9, 6'h11), ld);
      pair(a(OP_AUIPC, 7, 0, 0, u), a(OP_ADDI, 7, 7, 0, i12), ld);
      pair(a(OP_AUIPC, 7, 0, 0, u), c_addi(7, 6'h20), ld);
      // AUIPC with JALR, call and jump forms
      pair(a(OP_AUIPC, 1, 0, 0, u), a(OP_JALR, 1, 1, 0, i12), ld);
      pair(a(OP_AUIPC, 5, 0, 0, u), a(OP_JALR, 5, 5, 0, i12), ld, 1'b1);
      pair(a(OP_AUIPC, 6, 0, 0, u), a(OP_JALR, 6, 6, 0, i12), ld);
      pair(a(OP_AUIPC, 1, 0, 0, u), c_jalr(1), ld, 1'b1);
      // AUIPC with each integer load, and compressed loads
      foreach (loads[k]) pair(a(OP_AUIPC, 12, 0, 0, u), a(loads[k], 12, 12, 0, i12), ld);
      pair(a(OP_AUIPC, 8, 0, 0, u), c_load(1'b1, 0, 0, 5'h1f), ld);
      pair(a(OP_AUIPC, 15, 0, 0, u), c_load(1'b0, 7, 7, 5'h0a), ld);
      // SLLI with ADD in both operand orders
      pair(a(OP_SLLI, 5, 6, 0, 3), a(OP_ADD, 5, 5, 7, 0), ld);
      pair(a(OP_SLLI, 5, 6, 0, 63), a(OP_ADD, 5, 7, 5, 0), ld);
      pair(a(OP_SLLI, 5, 5, 0, 1), a(OP_ADD, 5, 5, 0, 0), ld);
      pair(c_slli(11, 2), c_add(11, 12), ld);
      pair(c_slli(11, 33), a(OP_ADD, 11, 13, 11, 0), ld);
      // Compare with BEQZ and BNEZ on its result
      foreach (compares[k]) begin
        pair(a(compares[k], 5, 6, 7, i12), a(OP_BEQ, 0, 5, 0, 2 * (i12 / 2)), ld);
        pair(a(compares[k], 5, 6, 7, i12), a(OP_BNE, 0, 5, 0, -64), ld, 1'b1);
        pair(a(compares[k], 28, 6, 7, i12), a(OP_BEQ, 0, 0, 28, 4094), ld);
        pair(a(compares[k], 8, 6, 7, i12), c_branch(1'b0, 0, 8'h5a), ld);
        pair(a(compares[k], 13, 6, 7, i12), c_branch(1'b1, 5, 8'hff), ld, 1'b1);
      end

      // Near misses: registers
      pair(a(OP_LUI, 5, 0, 0, u), a(OP_ADDI, 6, 5, 0, i12), ld);
      pair(a(OP_LUI, 5, 0, 0, u), a(OP_ADDI, 5, 6, 0, i12), ld);
      pair(a(OP_LUI, 5, 0, 0, u), c_li(5, 3), ld);
      pair(a(OP_AUIPC, 6, 0, 0, u), a(OP_JALR, 0, 6, 0, i12), ld);
      pair(a(OP_AUIPC, 6, 0, 0, u), a(OP_JALR, 1, 6, 0, i12), ld);
      pair(a(OP_AUIPC, 12, 0, 0, u), a(OP_LD, 13, 12, 0, i12), ld);
      pair(a(OP_AUIPC, 12, 0, 0, u), a(OP_FLD, 12, 12, 0, i12), ld);
      pair(a(OP_SLLI, 5, 6, 0, 3), a(OP_ADD, 5, 5, 5, 0), ld);
      pair(a(OP_SLLI, 5, 6, 0, 3), a(OP_ADD, 6, 5, 7, 0), ld);
      pair(a(OP_SLLI, 5, 6, 0, 3), a(OP_ADD, 5, 6, 7, 0), ld);
      pair(a(OP_SLT, 5, 6, 7, 0), a(OP_BEQ, 0, 5, 6, 8), ld);
      pair(a(OP_SLT, 5, 6, 7, 0), a(OP_BEQ, 0, 6, 0, 8), ld);
      // Near misses: rd x0
      pair(a(OP_LUI, 0, 0, 0, u), a(OP_ADDI, 0, 0, 0, i12), ld);
      pair(a(OP_AUIPC, 0, 0, 0, u), a(OP_JALR, 0, 0, 0, i12), ld);
      pair(a(OP_SLLI, 0, 6, 0, 3), a(OP_ADD, 0, 0, 7, 0), ld);
      pair(a(OP_SLTU, 0, 6, 7, 0), a(OP_BNE, 0, 0, 0, 8), ld);
      // Near misses: operation
      pair(a(OP_LUI, 5, 0, 0, u), a(OP_ADDIW, 5, 5, 0, i12), ld);
      pair(a(OP_AUIPC, 5, 0, 0, u), a(OP_SD, 0, 5, 5, i12), ld);
      pair(a(OP_SLLI, 5, 6, 0, 3), a(OP_ADDW, 5, 5, 7, 0), ld);
      pair(a(OP_SLT, 5, 6, 7, 0), a(OP_BLT, 0, 5, 0, 8), ld);
      pair(a(OP_SLLIW, 5, 6, 0, 3), a(OP_ADD, 5, 5, 7, 0), ld);
      pair(a(OP_XOR, 5, 6, 7, 0), a(OP_BEQ, 0, 5, 0, 8), ld);
    end

    // Across a block boundary in one group
    begin_block();
    push(a(OP_XORI, 3, 4, 0, 1), 1'b1);
    push(a(OP_LUI, 5, 0, 0, 32'h12345000));
    end_block();
    begin_block(block_start + VA_W'(block_off));
    push(a(OP_ADDI, 5, 5, 0, 12));
    end_block();

    // Split over two groups
    begin_block();
    push(a(OP_AUIPC, 5, 0, 0, 32'h1000), 1'b1);
    push(a(OP_ADDI, 5, 5, 0, 4), 1'b1);
    end_block();

    // Exception in either lane
    begin_block();
    push(a(OP_LUI, 5, 0, 0, 32'h1000), 1'b1);
    push_fault(1'b1, a(OP_ADDI, 5, 5, 0, 4));
    end_block();
    begin_block();
    push_fault(1'b1, a(OP_AUIPC, 5, 0, 0, 32'h1000), 1'b1);
    push(a(OP_ADDI, 5, 5, 0, 4));
    end_block();
    begin_block();
    push_fault(1'b0, 32'h0, 1'b1);
    end_block();
    begin_block();
    push(a(OP_SLT, 5, 6, 7, 0), 1'b1);
    push(32'h0000_2063);
    end_block();

    // Greedy pairing: a fused second instruction starts no new pair
    begin_block();
    push(a(OP_AUIPC, 5, 0, 0, 32'h2000), 1'b1);
    push(a(OP_ADDI, 5, 5, 0, 8));
    push(a(OP_LD, 5, 5, 0, 16));
    end_block();
    begin_block();
    push(a(OP_ADDI, 6, 0, 0, 1), 1'b1);
    push(a(OP_LUI, 6, 0, 0, 32'h3000));
    push(a(OP_ADDI, 6, 6, 0, 5));
    end_block();
    begin_block();
    push(a(OP_LUI, 5, 0, 0, 32'h5000), 1'b1);
    push(a(OP_ADDI, 5, 5, 0, 1));
    push(a(OP_LUI, 6, 0, 0, 32'h6000), W < 4);
    push(a(OP_ADDI, 6, 6, 0, 2));
    push(a(OP_SLLI, 7, 8, 0, 3), W < 6);
    push(a(OP_ADD, 7, 7, 9, 0));
    end_block(1'b1);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM BLOCKS
  // ---------------------------------------------------------------------------
  function automatic void random_block();
    int limit;
    limit = $urandom_range(MAX_BLOCK_BYTES - 8, 2);
    begin_block();
    while (block_off < limit) begin
      int pick = $urandom_range(99, 0);
      bit gs = $urandom_range(99, 0) < group_pct;
      if (pick < 30) push(rand_valid32(), gs);
      else if (pick < 50) push(rand_valid16(), gs);
      else if (pick < 58) push({$urandom} | 32'h3, gs);
      else if (pick < 66) push(rand_parcel(), gs);
      else if (pick < 96) begin
        int r1 = $urandom_range(31, 0);
        int r2 = coin() ? r1 : $urandom_range(31, 0);
        int r3 = $urandom_range(31, 0);
        case ($urandom_range(
            5, 0
        ))
          0: begin
            push(a(OP_LUI, r1, 0, 0, int'($urandom)), gs);
            push(a(OP_ADDI, r2, coin() ? r1 : r3, 0, rand_imm12()));
          end
          1: begin
            push(a(OP_AUIPC, r1, 0, 0, int'($urandom)), gs);
            push(a(OP_ADDI, r2, r1, 0, rand_imm12()));
          end
          2: begin
            push(a(OP_AUIPC, r1, 0, 0, int'($urandom)), gs);
            push(a(OP_JALR, r2, r1, 0, rand_imm12()));
          end
          3: begin
            push(a(OP_AUIPC, r1, 0, 0, int'($urandom)), gs);
            push(a(coin() ? OP_LW : OP_LBU, r2, r1, 0, rand_imm12()));
          end
          4: begin
            push(a(OP_SLLI, r1, r3, 0, $urandom_range(63, 0)), gs);
            push(a(OP_ADD, r2, coin() ? r1 : r3, coin() ? r1 : r3, 0));
          end
          default: begin
            push(a(coin() ? OP_SLTIU : OP_SLTU, r1, r3, r2, rand_imm12()), gs);
            push(a(coin() ? OP_BNE : OP_BEQ, 0, coin() ? r2 : 0, r1, 2 * (rand_imm12() / 2)));
          end
        endcase
      end else begin
        push_fault(coin(), $urandom, gs);
        break;
      end
    end
    end_block($urandom_range(3, 0) == 0);
  endfunction

  task automatic random_phase(int blocks, int ready, int bubble, int flushes, int groups,
                              bit full_rate = 1'b0);
    ready_pct = ready;
    bubble_pct = bubble;
    flush_pct = flushes;
    group_pct = groups;
    always_ready = full_rate;
    for (int b = 0; b < blocks; b++) begin
      random_block();
      while (pending.size() > 3 * W) begin
        step();
        if (full_rate && !inst_ready) fail("decoder stalled with the queue always ready");
      end
    end
    drain();
    always_ready = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // OBJDUMP LIST
  // ---------------------------------------------------------------------------
  // Writes random words with the reference's mnemonic, "-" when undefined
  task automatic dump_mnemonics(string path, int count);
    int fd;
    fd = $fopen(path, "w");
    for (int n = 0; n < count; n++) begin
      logic [31:0] w;
      bit rvc;
      string name;
      rvc = n % 3 == 0;
      // Random 32-bit words keep clear of the longer length encodings
      if (n % 4 == 3) w = rvc ? rand_parcel() : ($urandom | 32'h3) & ~32'h10;
      else w = rvc ? rand_valid16() : rand_valid32();
      name = mnemonic(w, rvc);
      $fdisplay(fd, "%s %h %s", rvc ? "2" : "4", rvc ? 32'(w[15:0]) : w, name == "" ? "-" : name);
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    string dump_path;
    int dump_count;
    int seed;
    build_tables();
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (table_overlaps() != 0) $fatal(1, "reference opcode map overlaps");
    rvc_seen = {};
    for (int k = 0; k < rvc_table.size(); k++) rvc_seen.push_back(0);

    if ($value$plusargs("dump=%s", dump_path)) begin
      if (!$value$plusargs("count=%d", dump_count)) dump_count = 20000;
      dump_mnemonics(dump_path, dump_count);
      $finish;
    end

    flush = '0;
    inst_valid = '0;
    for (int i = 0; i < W; i++) inst[i] = '0;
    uop_ready = 1'b0;
    next_ptr  = '0;
    presented = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    ready_pct = 100;
    bubble_pct = 0;
    directed_rvc();
    directed_illegal();
    directed_targets();
    ready_pct = 60;
    directed_fusion();
    random_phase(RANDOM_BLOCKS / 4, 100, 0, 0, 35, 1'b1);
    random_phase(RANDOM_BLOCKS / 4, 70, 20, 0, 30);
    random_phase(RANDOM_BLOCKS / 4, 50, 10, 4, 25);
    random_phase(RANDOM_BLOCKS / 4, 85, 30, 10, 40);

    for (int f = int'(FUSE_LUI_ADDI); f <= int'(FUSE_SLT_BRANCH); f++) begin
      if (fused_seen[f] == 0) fail($sformatf("idiom %s never fused", wh_fuse_e'(f)));
    end
    foreach (rvc_seen[k])
    if (rvc_seen[k] == 0) fail($sformatf("%s never decoded", rvc_table[k].name));
    $display(
        "decoder: %0d lanes, %0d illegal, %0d fetch faults, %0d flushes, fused %0d %0d %0d %0d %0d %0d",
        W, illegal_seen, fault_seen, flush_seen, fused_seen[1], fused_seen[2], fused_seen[3],
        fused_seen[4], fused_seen[5], fused_seen[6]);
    $display("decoder: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "decoder unit test failed");
    $finish;
  end

endmodule
