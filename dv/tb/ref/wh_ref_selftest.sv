// Self-test of the reference model against the disassembler and the program traces.
module wh_ref_selftest;
  import wh_pkg::*;
  import wh_ref_pkg::*;

  // Oracle with one page that always faults and one line that may
  class test_oracle extends wh_ref_fault_oracle;
    logic [VA_W-1:0] page_fault_page;
    logic [VA_W-1:0] bus_error_line;

    virtual function wh_ref_fault_e parcel_fault(logic [VA_W-1:0] va, output wh_exc_e cause);
      cause = EXC_NONE;
      if (va[VA_W-1:12] == page_fault_page[VA_W-1:12]) begin
        cause = EXC_INSTR_PAGE;
        return FAULT_MUST;
      end
      if (va[VA_W-1:6] == bus_error_line[VA_W-1:6]) begin
        cause = EXC_INSTR_ACCESS;
        return FAULT_MAY;
      end
      return FAULT_NEVER;
    endfunction
  endclass

  wh_ref_decoder decoder;
  int unsigned failures;
  int unsigned passes;
  string cases_dir;

  task automatic fail(string message);
    failures++;
    $error("%s", message);
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED ENCODINGS
  // ---------------------------------------------------------------------------
  task automatic expect_op(logic [31:0] bits, string name);
    wh_uop_t u;
    u = decoder.decode(bits, 48'h8000_0000);
    if (u.op.name() != name)
      fail($sformatf("%h decodes to %s, expected %s", bits, u.op.name(), name));
    else if ((name == "OP_ILLEGAL") != u.exc_valid)
      fail($sformatf("%h exception flag %0d", bits, u.exc_valid));
    else passes++;
  endtask

  task automatic expect_fields(logic [31:0] bits, logic [VA_W-1:0] pc, wh_uop_t want);
    wh_uop_t u;
    string   fields;
    u = decoder.decode(bits, pc);
    want.pc = pc;
    want.pred_npc = pc + VA_W'(want.len);
    fields = wh_ref_checker::differences(want, u);
    if (fields != "")
      fail($sformatf(
           "%h fields%s\n  expected %s\n  decoded  %s",
           bits,
           fields,
           wh_ref_checker::uop_string(
               want
           ),
           wh_ref_checker::uop_string(
               u
           )
           ));
    else passes++;
  endtask

  function automatic wh_reg_t x(int idx);
    return wh_ref_decoder::int_source(5'(idx));
  endfunction

  function automatic wh_reg_t f(int idx);
    return wh_ref_decoder::fp_reg(5'(idx));
  endfunction

  function automatic wh_uop_t base_uop(wh_op_e op, logic [31:0] instr);
    wh_uop_t u;
    u = '0;
    u.op = op;
    u.instr = instr;
    u.rvc = instr[1:0] != 2'b11;
    u.len = u.rvc ? 4'd2 : 4'd4;
    return u;
  endfunction

  task automatic directed();
    wh_uop_t u;

    // Privileged, system and hint encodings
    expect_op(32'h3020_0073, "OP_MRET");
    expect_op(32'h1020_0073, "OP_SRET");
    expect_op(32'h1050_0073, "OP_WFI");
    expect_op(32'h1200_0073, "OP_SFENCE_VMA");
    expect_op(32'h12b5_0073, "OP_SFENCE_VMA");
    expect_op(32'h0010_0073, "OP_EBREAK");
    expect_op(32'h0000_9002, "OP_EBREAK");
    expect_op(32'h0000_0001, "OP_ADDI");  // c.nop
    expect_op(32'h0000_0005, "OP_ADDI");  // c.addi x0 hint
    expect_op(32'h0000_4005, "OP_ADDI");  // c.li x0 hint
    expect_op(32'h0000_6005, "OP_LUI");  // c.lui x0 hint
    expect_op(32'h0000_800a, "OP_ADD");  // c.mv x0 hint
    expect_op(32'h0000_0002, "OP_SLLI");  // c.slli x0, 0 hint
    expect_op(32'h0000_0101, "OP_ADDI");  // c.addi sp, 0 hint
    expect_op(32'h8330_000f, "OP_FENCE");  // fence.tso
    expect_op(32'h0100_000f, "OP_FENCE");  // pause
    expect_op(32'h0000_0013, "OP_ADDI");
    expect_op(32'h0000_6101, "OP_ILLEGAL");  // c.addi16sp 0

    // Reserved and undefined encodings
    expect_op(32'h0000_0000, "OP_ILLEGAL");
    expect_op(32'h0000_0010, "OP_ILLEGAL");  // c.addi4spn, zero immediate
    expect_op(32'h0000_4002, "OP_ILLEGAL");  // c.lwsp x0
    expect_op(32'h0000_6002, "OP_ILLEGAL");  // c.ldsp x0
    expect_op(32'h0000_6081, "OP_ILLEGAL");  // c.lui ra, 0
    expect_op(32'h0000_6001, "OP_ILLEGAL");  // c.lui x0, 0
    expect_op(32'h0000_8002, "OP_ILLEGAL");  // c.jr x0
    expect_op(32'h0000_2005, "OP_ILLEGAL");  // c.addiw x0
    expect_op(32'h0000_8000, "OP_ILLEGAL");  // quadrant 0, funct3 100
    expect_op(32'h0000_9c41, "OP_ILLEGAL");  // reserved CA form
    expect_op(32'h0000_9c61, "OP_ILLEGAL");  // reserved CA form
    expect_op(32'h0200_109b, "OP_ILLEGAL");  // slliw, shamt[5] set
    expect_op(32'h0200_509b, "OP_ILLEGAL");  // srliw, shamt[5] set
    expect_op(32'h4200_509b, "OP_ILLEGAL");  // sraiw, shamt[5] set
    expect_op(32'h0000_5053, "OP_ILLEGAL");  // fadd.s, rm 5
    expect_op(32'h0000_6053, "OP_ILLEGAL");  // fadd.s, rm 6
    expect_op(32'h0000_7053, "OP_FADD_S");  // fadd.s, dynamic rm
    expect_op(32'h0400_0053, "OP_ILLEGAL");  // fadd.h
    expect_op(32'h0600_0053, "OP_ILLEGAL");  // fadd.q
    expect_op(32'h0000_6043, "OP_ILLEGAL");  // fmadd.s, rm 6
    expect_op(32'h4010_5053, "OP_ILLEGAL");  // fcvt.s.d, rm 5
    expect_op(32'h1010_202f, "OP_ILLEGAL");  // lr.w with rs2
    expect_op(32'h0000_00f3, "OP_ILLEGAL");  // ecall with rd
    expect_op(32'h0000_1067, "OP_ILLEGAL");  // jalr funct3 1
    expect_op(32'h0000_2063, "OP_ILLEGAL");  // branch funct3 2
    expect_op(32'h0000_7003, "OP_ILLEGAL");  // load funct3 7
    expect_op(32'h0000_4023, "OP_ILLEGAL");  // store funct3 4
    expect_op(32'h0000_001f, "OP_ILLEGAL");  // 48-bit prefix
    expect_op(32'h0000_007f, "OP_ILLEGAL");  // 64-bit prefix
    expect_op(32'h4000_1013, "OP_ILLEGAL");  // slli with funct6 010000
    expect_op(32'h0200_0033, "OP_MUL");
    expect_op(32'hffff_ffff, "OP_ILLEGAL");
    expect_op(32'he000_0053, "OP_FMV_X_W");
    expect_op(32'he000_1053, "OP_FCLASS_S");
    expect_op(32'he000_2053, "OP_ILLEGAL");  // fmv.x.w funct3 2

    // Field checks
    u = base_uop(OP_ADDI, 32'h0000_4515);  // c.li a0, 5
    u.rd = x(10);
    u.rs1 = x(0);
    u.imm = 64'd5;
    expect_fields(32'h0000_4515, 48'h8000_0000, u);

    u = base_uop(OP_LUI, 32'h0000_777d);  // c.lui a4, 0xfffff
    u.rd = x(14);
    u.imm = 64'hffff_ffff_ffff_f000;
    expect_fields(32'h0000_777d, 48'h8000_0002, u);

    u = base_uop(OP_ADDI, 32'h0000_7139);  // c.addi16sp sp, -64
    u.rd = x(2);
    u.rs1 = x(2);
    u.imm = -64'sd64;
    expect_fields(32'h0000_7139, 48'h8000_0004, u);

    u = base_uop(OP_JAL, 32'h0000_a005);  // c.j +32
    u.imm = 64'd32;
    u.cfi = CFI_JUMP;
    u.target = 48'h8000_111e + 48'd32;
    expect_fields(32'h0000_a005, 48'h8000_111e, u);

    u = base_uop(OP_BEQ, 32'h0000_d141);  // c.beqz a0, -128
    u.rs1 = x(10);
    u.rs2 = x(0);
    u.imm = -64'sd128;
    u.cfi = CFI_BRANCH;
    u.target = 48'h8000_10be;
    expect_fields(32'h0000_d141, 48'h8000_113e, u);

    u = base_uop(OP_JALR, 32'h0000_8082);  // c.jr ra
    u.rs1 = x(1);
    u.cfi = CFI_RET;
    expect_fields(32'h0000_8082, 48'h8000_0100, u);

    u = base_uop(OP_JALR, 32'h0002_80e7);  // jalr ra, 0(t0)
    u.rd = x(1);
    u.rs1 = x(5);
    u.cfi = CFI_CORET;
    expect_fields(32'h0002_80e7, 48'h8000_0100, u);

    u = base_uop(OP_JALR, 32'h0000_80e7);  // jalr ra, 0(ra)
    u.rd = x(1);
    u.rs1 = x(1);
    u.cfi = CFI_ICALL;
    expect_fields(32'h0000_80e7, 48'h8000_0100, u);

    u = base_uop(OP_JAL, 32'h7f90_00ef);  // jal ra, +0xff8
    u.rd = x(1);
    u.imm = 64'h7f8 + 64'h800;
    u.cfi = CFI_CALL;
    u.target = 48'h8000_0008 + 48'hff8;
    expect_fields(32'h7f90_00ef, 48'h8000_0008, u);

    u = base_uop(OP_SRAI, 32'h43f3_5393);  // srai t2, t1, 63
    u.rd = x(7);
    u.rs1 = x(6);
    u.imm = 64'd63;
    expect_fields(32'h43f3_5393, 48'h8000_0000, u);

    u = base_uop(OP_CSRRSI, 32'h0010_e173);  // csrrsi sp, fflags, 1
    u.rd = x(2);
    u.imm = 64'h0_1001;
    expect_fields(32'h0010_e173, 48'h8000_0000, u);

    u = base_uop(OP_CSRRW, 32'h0030_9073);  // csrrw x0, fcsr, ra
    u.rs1 = x(1);
    u.imm = 64'h003;
    expect_fields(32'h0030_9073, 48'h8000_0000, u);

    u = base_uop(OP_FMADD_D, 32'h6a20_f0c3);  // fmadd.d f1, f1, f2, f13, dyn
    u.rd = f(1);
    u.rs1 = f(1);
    u.rs2 = f(2);
    u.rs3 = f(13);
    u.rm = 3'd7;
    expect_fields(32'h6a20_f0c3, 48'h8000_0000, u);

    u = base_uop(OP_AMOADD_W, 32'h04d6_a62f);  // amoadd.w.aq a2, a3, (a3)
    u.rd = x(12);
    u.rs1 = x(13);
    u.rs2 = x(13);
    u.aq = 1'b1;
    expect_fields(32'h04d6_a62f, 48'h8000_0000, u);

    u = base_uop(OP_FSD, 32'h0000_a406);  // c.fsdsp f1, 8(sp)
    u.rs1 = x(2);
    u.rs2 = f(1);
    u.imm = 64'd8;
    expect_fields(32'h0000_a406, 48'h8000_0000, u);

    u = base_uop(OP_FENCE, 32'h0ff0_000f);  // fence iorw, iorw
    u.imm = 64'h0ff;
    expect_fields(32'h0ff0_000f, 48'h8000_0000, u);

    u = base_uop(OP_ILLEGAL, 32'h0000_8002);  // c.jr x0
    u.exc_valid = 1'b1;
    u.exc_cause = EXC_ILLEGAL;
    u.tval = 64'h8002;
    expect_fields(32'h0000_8002, 48'h8000_0000, u);
  endtask

  // ---------------------------------------------------------------------------
  // FUSION
  // ---------------------------------------------------------------------------
  task automatic check_fusion(logic [31:0] a, logic [31:0] b, wh_fuse_e kind, logic [63:0] imm);
    wh_uop_t first;
    wh_uop_t second;
    wh_uop_t pair;
    bit ok;
    first = decoder.decode(a, 48'h8000_1000);
    second = decoder.decode(b, 48'h8000_1000 + VA_W'(first.len));
    ok = wh_ref_fusion::fuse(first, second, pair);
    if (kind == FUSE_NONE) begin
      if (ok) fail($sformatf("%h %h fused as %s", a, b, pair.fuse.name()));
      else passes++;
    end else if (!ok || pair.fuse != kind || pair.imm != imm ||
                 pair.len != first.len + second.len) begin
      fail($sformatf(
           "%h %h: fused %0d %s imm %h, expected %s imm %h",
           a,
           b,
           ok,
           pair.fuse.name(),
           pair.imm,
           kind.name(),
           imm
           ));
    end else begin
      passes++;
    end
  endtask

  task automatic fusion();
    check_fusion(32'h1234_5537, 32'h6785_0513, FUSE_LUI_ADDI, 64'h1234_5678);  // lui a0; addi a0
    check_fusion(32'h0000_75fd, 32'h0000_15fd, FUSE_LUI_ADDI,
                 64'hffff_ffff_ffff_efff);  // c.lui; c.addi
    check_fusion(32'h8000_0637, 32'h8006_0613, FUSE_LUI_ADDI, 64'hffff_ffff_7fff_f800);
    check_fusion(32'h0000_1697, 32'h0106_8693, FUSE_AUIPC_ADDI, 64'h1010);
    check_fusion(32'h0000_1097, 32'hf8c0_80e7, FUSE_AUIPC_JALR, 64'h1000 - 64'd116);
    check_fusion(32'h0000_1717, 32'h0087_3703, FUSE_AUIPC_LOAD, 64'h1008);
    check_fusion(32'h0035_9813, 32'h00c8_0833, FUSE_SLLI_ADD, 64'd3);  // slli a6,a1,3; add a6,a6,a2
    check_fusion(32'h0000_088a, 32'h0000_98b2, FUSE_SLLI_ADD, 64'd2);  // c.slli a7; c.add a7,a2
    check_fusion(32'h0045_9a93, 32'h0156_8ab3, FUSE_SLLI_ADD, 64'd4);  // add s5, a3, s5
    check_fusion(32'h00c5_ab33, 32'h000b_0263, FUSE_SLT_BRANCH, 64'd0);  // slt s6; beq s6, x0
    check_fusion(32'h00c5_bb33, 32'h0160_1263, FUSE_SLT_BRANCH, 64'd0);  // sltu; bne x0, s6
    check_fusion(32'h0645_a793, 32'h0000_c391, FUSE_SLT_BRANCH, 64'd100);  // slti; c.beqz
    check_fusion(32'h0123_4537, 32'h0015_0593, FUSE_NONE, 0);  // other destination
    check_fusion(32'h0001_0037, 32'h0010_0013, FUSE_NONE, 0);  // x0 destination
    check_fusion(32'h0025_9693, 32'h0000_96b6, FUSE_NONE, 0);  // add a3, a3, a3
    check_fusion(32'h00c5_a733, 32'h0007_4263, FUSE_NONE, 0);  // slt; blt
    check_fusion(32'h00c5_a733, 32'h00b7_0263, FUSE_NONE, 0);  // slt; beq a4, a1
    check_fusion(32'h0000_0817, 32'h0088_02e7, FUSE_NONE, 0);  // auipc a6; jalr t0, 8(a6)
    check_fusion(32'h0000_0000, 32'h6785_0513, FUSE_NONE, 0);  // illegal first
  endtask

  // ---------------------------------------------------------------------------
  // PROGRAMS
  // ---------------------------------------------------------------------------
  // Compare each traced encoding with the disassembler's name for it.
  task automatic check_ops(string name);
    int fd;
    string line;
    string want;
    logic [63:0] pc;
    logic [31:0] bits;
    wh_uop_t u;
    int unsigned count;
    int unsigned bad;
    int unsigned ignored;

    fd = $fopen({cases_dir, "/", name, ".ops"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", name, ".ops"});
      return;
    end
    count = 0;
    bad = 0;
    ignored = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%h %h %s", pc, bits, want) != 3) continue;
      u = decoder.decode(bits, pc[VA_W-1:0]);
      count++;
      // The disassembler refuses FENCE and FENCE.I with nonzero reserved
      // fields, which the ISA manual has implementations ignore.
      if (want == "OP_ILLEGAL" && bits[6:0] == 7'h0f && bits[14:13] == 2'b00 &&
          u.op inside {OP_FENCE, OP_FENCE_I}) begin
        ignored++;
        continue;
      end
      if (u.op.name() != want) begin
        bad++;
        if (bad <= 10)
          fail($sformatf(
               "%s: %h at %h decodes to %s, disassembler says %s", name, bits, pc, u.op.name(), want
               ));
      end
    end
    $fclose(fd);
    if (bad == 0) passes++;
    $display(
        "%s: %0d encodings named alike by the decoder and the disassembler, %0d differ, %0d fences with reserved fields",
        name, count - bad - ignored, bad, ignored);
  endtask

  // Deliver the trace as a perfect front end would, fusing every other
  // fusable pair, and expect a clean one-for-one match.
  task automatic replay(string name, output wh_ref_trace trace);
    wh_ref_checker replay_check;
    wh_uop_t u;
    wh_uop_t v;
    wh_uop_t pair;
    int unsigned opportunities;
    int unsigned i;
    bit ok;

    trace = new();
    if (!trace.load({cases_dir, "/", name, ".trace"})) begin
      fail({"cannot read ", name, ".trace"});
      return;
    end
    replay_check = new(trace, null, 1);
    opportunities = 0;
    i = 0;
    while (i < trace.size()) begin
      u = replay_check.expected_at(i);
      if (u.exc_valid)
        fail($sformatf("%s: traced instruction %0d is illegal: %h", name, i, trace.bits[i]));
      if (i + 1 < trace.size() && trace.pc[i+1] != u.pc + VA_W'(u.len)) begin
        u.pred_taken = 1'b1;
        u.pred_npc   = trace.pc[i+1];
      end
      if (i + 2 < trace.size()) begin
        v = replay_check.expected_at(i + 1);
        if (trace.pc[i+2] != v.pc + VA_W'(v.len)) begin
          v.pred_taken = 1'b1;
          v.pred_npc   = trace.pc[i+2];
        end
        if (!u.pred_taken && wh_ref_fusion::fuse(u, v, pair)) begin
          opportunities++;
          if (opportunities[0]) begin
            ok = replay_check.check(pair, longint'(i));
            i += 2;
            continue;
          end
        end
      end
      ok = replay_check.check(u, longint'(i));
      i++;
    end
    if (replay_check.mismatches != 0 || !replay_check.finished() || !ok)
      fail({name, ": ", replay_check.summary()});
    else passes++;
    $display("%s: %s", name, replay_check.summary());
  endtask

  // Corrupted deliveries must be caught; faults from the oracle accepted.
  task automatic negative(wh_ref_trace trace);
    wh_ref_checker replay_check;
    test_oracle oracle;
    wh_uop_t u;
    wh_uop_t bad;
    int unsigned previous;

    oracle = new();
    oracle.page_fault_page = trace.pc[3];
    oracle.bus_error_line = 48'hffff_ffff_ffc0;
    replay_check = new(trace, oracle, 2);
    replay_check.quiet = 1'b1;
    replay_check.max_reports = 0;

    // A required page fault: a decoded micro-op is refused, the fault accepted
    u = replay_check.expected_at(0);
    previous = replay_check.mismatches;
    void'(replay_check.check(u, 0));
    if (replay_check.mismatches == previous) fail("decoded micro-op accepted on a faulting page");
    bad = wh_ref_faults::fetch_fault(trace.pc[0], 1'b0, EXC_INSTR_PAGE, 1'b1);
    previous = replay_check.mismatches;
    void'(replay_check.check(bad, 1));
    if (replay_check.mismatches != previous || replay_check.index != 0) fail("page fault refused");
    bad.tval = 64'h1;
    previous = replay_check.mismatches;
    void'(replay_check.check(bad, 2));
    if (replay_check.mismatches == previous) fail("wrong fault tval accepted");
    oracle.page_fault_page = 48'hffff_ffff_f000;

    // A possible bus error on the first parcel of instruction 0
    oracle.bus_error_line = trace.pc[0];
    bad = wh_ref_faults::fetch_fault(trace.pc[0], 1'b0, EXC_INSTR_ACCESS, 1'b0);
    previous = replay_check.mismatches;
    void'(replay_check.check(bad, 3));
    if (replay_check.mismatches != previous || replay_check.index != 0)
      fail("possible bus error refused");
    oracle.bus_error_line = 48'hffff_ffff_ffc0;

    // Field corruptions
    u = replay_check.expected_at(0);
    bad = u;
    bad.imm ^= 64'h4;
    previous = replay_check.mismatches;
    void'(replay_check.check(bad, 4));
    if (replay_check.mismatches == previous) fail("wrong immediate accepted");
    bad = u;
    bad.rd.idx ^= 5'h1;
    bad.rd.valid = 1'b1;
    previous = replay_check.mismatches;
    void'(replay_check.check(bad, 5));
    if (replay_check.mismatches == previous) fail("wrong destination accepted");
    bad = u;
    bad.pred_npc = u.pred_npc + 48'd2;
    previous = replay_check.mismatches;
    void'(replay_check.check(bad, 6));
    if (replay_check.mismatches == previous) fail("inconsistent pred_npc accepted");
    bad = u;
    bad.fused = 1'b1;
    previous = replay_check.mismatches;
    void'(replay_check.check(bad, 7));
    if (replay_check.mismatches == previous) fail("fused micro-op without an idiom accepted");
    u.pred_taken = replay_check.trace.pc[1] != u.pc + VA_W'(u.len);
    u.pred_npc = replay_check.trace.pc[1];
    previous = replay_check.mismatches;
    void'(replay_check.check(u, 8));
    if (replay_check.mismatches != previous || replay_check.index != 1)
      fail("correct micro-op refused");

    // Under translation tval is sign-extended from bit 47, in bare translation zero-extended
    bad = wh_ref_faults::fetch_fault(48'h8000_0000_0ffe, 1'b1, EXC_INSTR_PAGE, 1'b1);
    if (bad.tval != 64'hffff_8000_0000_1000 || bad.len != 4'd4) fail("page fault tval or len");
    bad = wh_ref_faults::fetch_fault(48'h8000_0000_0ffe, 1'b0, EXC_INSTR_ACCESS, 1'b0);
    if (bad.tval != 64'h0000_8000_0000_0ffe || bad.len != 4'd2) fail("access fault tval or len");

    // Redirect target outside the mode
    replay_check.expect_target_fault(64'h0001_0000_0000_0000, 1'b0);
    bad = wh_ref_faults::target_fault(64'h0001_0000_0000_0000, 1'b0);
    previous = replay_check.mismatches;
    void'(replay_check.check(bad, 9));
    if (replay_check.mismatches != previous || bad.exc_cause != EXC_INSTR_ACCESS)
      fail("target fault refused");
    if (failures == 0) passes++;
  endtask

  // ---------------------------------------------------------------------------
  // SHADOW STACK
  // ---------------------------------------------------------------------------
  function automatic wh_uop_t transfer(wh_cfi_e cfi, logic [VA_W-1:0] pc);
    wh_uop_t u = '0;
    u.cfi = cfi;
    u.pc = pc;
    u.len = 4'd4;
    return u;
  endfunction

  task automatic expect_shadow(wh_ref_call_stack stack, string step, int unsigned events,
                               int unsigned depth, int unsigned unknown);
    if (stack.mismatches() != events || stack.shadow.size() != depth || stack.unknown != unknown)
    begin
      fail($sformatf(
           "shadow stack after %s: %0d events, %0d entries, %0d unknown; expected %0d, %0d, %0d",
           step,
           stack.mismatches(),
           stack.shadow.size(),
           stack.unknown,
           events,
           depth,
           unknown
           ));
    end else begin
      passes++;
    end
  endtask

  task automatic shadow_rules();
    wh_ref_call_stack stack = new(8, 4);
    logic [VA_W-1:0] link[10];
    for (int i = 0; i < 10; i++) link[i] = 48'h8000_1000 + 48'(16 * i);

    // matched returns, then a return to the entry below the top
    for (int i = 0; i < 3; i++) stack.commit(transfer(CFI_CALL, link[i] - 4), 48'h8000_2000);
    stack.commit(transfer(CFI_RET, 48'h8000_3000), link[2]);
    expect_shadow(stack, "a matched return", 0, 2, 0);
    stack.commit(transfer(CFI_RET, 48'h8000_3004), link[0]);
    expect_shadow(stack, "a return that skips one frame", 1, 0, 0);
    if (stack.mismatch_pc[0] != 48'h8000_3004) fail("mismatch logged at the wrong address");

    // a target beyond the scan, then the next return finds its own
    for (int i = 0; i < 6; i++) stack.commit(transfer(CFI_CALL, link[i] - 4), 48'h8000_2000);
    stack.commit(transfer(CFI_RET, 48'h8000_3008), link[0]);
    expect_shadow(stack, "a return past the scanned entries", 2, 5, 5);
    stack.commit(transfer(CFI_RET, 48'h8000_300c), link[3]);
    expect_shadow(stack, "the return that resynchronizes", 2, 3, 0);
    stack.commit(transfer(CFI_RET, 48'h8000_3010), link[2]);
    expect_shadow(stack, "a return after the resync", 2, 2, 0);

    // a target that was popped: the search loses a level until a target is found
    stack.reset();
    for (int i = 0; i < 3; i++) stack.commit(transfer(CFI_CALL, link[i] - 4), 48'h8000_2000);
    stack.commit(transfer(CFI_RET, 48'h8000_3014), link[9]);
    stack.commit(transfer(CFI_RET, 48'h8000_3018), link[8]);
    expect_shadow(stack, "a longjmp and a lost return", 1, 1, 1);
    stack.commit(transfer(CFI_RET, 48'h8000_301c), link[0]);
    expect_shadow(stack, "a deep resync", 1, 0, 0);

    // calls and returns above the unknown depth are compared as usual
    for (int i = 0; i < 4; i++) stack.commit(transfer(CFI_CALL, link[i] - 4), 48'h8000_2000);
    stack.commit(transfer(CFI_RET, 48'h8000_3030), link[9]);
    stack.commit(transfer(CFI_CALL, link[5] - 4), 48'h8000_2000);
    stack.commit(transfer(CFI_CALL, link[6] - 4), 48'h8000_2000);
    stack.commit(transfer(CFI_RET, 48'h8000_3034), link[6]);
    expect_shadow(stack, "a matched return above the unknown depth", 2, 4, 3);
    stack.commit(transfer(CFI_RET, 48'h8000_3038), link[8]);
    expect_shadow(stack, "a mismatch above the unknown depth", 3, 3, 3);

    // a 3-entry unwind that cuts below the unknown depth
    stack.commit(transfer(CFI_CALL, link[7] - 4), 48'h8000_2000);
    stack.commit(transfer(CFI_RET, 48'h8000_303c), link[1]);
    expect_shadow(stack, "an unwind below the unknown depth", 4, 1, 1);

    // a mismatch that leaves no entry, then calls pushed on the empty stack
    stack.reset();
    stack.commit(transfer(CFI_CALL, link[0] - 4), 48'h8000_2000);
    stack.commit(transfer(CFI_RET, 48'h8000_3040), link[9]);
    stack.commit(transfer(CFI_RET, 48'h8000_3044), link[9]);
    expect_shadow(stack, "a mismatch that empties the stack", 1, 0, 0);
    stack.commit(transfer(CFI_CALL, link[1] - 4), 48'h8000_2000);
    stack.commit(transfer(CFI_CALL, link[2] - 4), 48'h8000_2000);
    stack.commit(transfer(CFI_RET, 48'h8000_3048), link[2]);
    stack.commit(transfer(CFI_RET, 48'h8000_304c), link[9]);
    expect_shadow(stack, "a mismatch of an entry pushed on the emptied stack", 2, 0, 0);

    // deeper than the stack: the oldest entries are lost and not checked
    stack.reset();
    for (int i = 0; i < 10; i++) stack.commit(transfer(CFI_CALL, link[i] - 4), 48'h8000_2000);
    for (int i = 9; i >= 0; i--) stack.commit(transfer(CFI_RET, 48'h8000_3020), link[i]);
    expect_shadow(stack, "recursion deeper than the stack", 0, 0, 0);
    if (stack.unchecked != 2 || stack.overwrites != 2) fail("overwritten entries miscounted");

    // a return that pops and pushes
    stack.commit(transfer(CFI_CALL, link[0] - 4), 48'h8000_2000);
    stack.commit(transfer(CFI_CORET, 48'h8000_3024), link[0]);
    expect_shadow(stack, "a coroutine swap", 0, 1, 0);
    if (stack.shadow[0] != 48'h8000_3028) fail("coroutine swap pushed the wrong link");
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int fd;
    string name;
    string line;
    wh_ref_trace trace;
    wh_ref_trace first_trace;
    int unsigned programs;

    decoder  = new();
    failures = 0;
    passes   = 0;
    programs = 0;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "build/cases";

    directed();
    fusion();
    shadow_rules();

    fd = $fopen({cases_dir, "/cases.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", cases_dir, "/cases.txt"});
    end else begin
      while ($fgets(
          line, fd
      ) > 0) begin
        if ($sscanf(line, "%s", name) != 1) continue;
        programs++;
        check_ops(name);
        replay(name, trace);
        if (first_trace == null) first_trace = trace;
      end
      $fclose(fd);
    end
    if (first_trace != null) negative(first_trace);
    if ($value$plusargs("encodings=%s", name)) check_ops(name);

    $display("reference model self-test, %0d programs", programs);
    $display("selftest: %0d passed, %0d failed", passes, failures);
    $finish;
  end

endmodule
