// One-for-one check of the surviving micro-ops against the reference decode of the trace.
class wh_ref_checker;

  wh_ref_decoder decoder;
  wh_ref_trace trace;
  wh_ref_call_stack call_stack;
  wh_ref_fault_oracle oracle;
  int unsigned seed;
  int unsigned index;  // next trace instruction to match
  bit quiet;  // count mismatches without raising errors
  int unsigned max_reports;

  int unsigned checked;
  int unsigned fused;
  int unsigned fusable_split;  // pairs that could have fused and were delivered apart
  int unsigned faults;
  int unsigned mismatches;

  bit target_fault_pending;
  logic [XLEN-1:0] target_fault_address;
  bit target_fault_translated;

  function new(wh_ref_trace program_trace, wh_ref_fault_oracle fault_oracle = null,
               int unsigned run_seed = 0);
    trace = program_trace;
    if (fault_oracle == null) oracle = new();
    else oracle = fault_oracle;
    seed = run_seed;
    decoder = new();
    call_stack = new();
    max_reports = 20;
    quiet = 1'b0;
    index = 0;
    checked = 0;
    fused = 0;
    fusable_split = 0;
    faults = 0;
    mismatches = 0;
    target_fault_pending = 1'b0;
  endfunction

  // The next surviving micro-op must be the fault for a redirect to target.
  function void expect_target_fault(logic [XLEN-1:0] target, bit translated);
    target_fault_pending = 1'b1;
    target_fault_address = target;
    target_fault_translated = translated;
  endfunction

  function bit finished();
    return index >= trace.size();
  endfunction

  // Expected decode of trace instruction i.
  function wh_uop_t expected_at(int unsigned i);
    return decoder.decode(trace.bits[i], trace.pc[i]);
  endfunction

  // ---------------------------------------------------------------------------
  // FORMATTING
  // ---------------------------------------------------------------------------
  static function string reg_string(wh_reg_t r);
    if (!r.valid) return "-";
    return $sformatf("%s%0d", r.fp ? "f" : "x", r.idx);
  endfunction

  static function string uop_string(wh_uop_t u);
    string s;
    s = $sformatf("pc=%h len=%0d rvc=%0d instr=%h op=%s", u.pc, u.len, u.rvc, u.instr, u.op.name());
    if (u.fused) s = {s, $sformatf(" fuse=%s op2=%s", u.fuse.name(), u.op2.name())};
    s = {
      s,
      $sformatf(
          " rd=%s rs1=%s rs2=%s rs3=%s imm=%h",
          reg_string(
              u.rd
          ),
          reg_string(
              u.rs1
          ),
          reg_string(
              u.rs2
          ),
          reg_string(
              u.rs3
          ),
          u.imm
      )
    };
    if (u.rm != 0 || u.aq || u.rl) s = {s, $sformatf(" rm=%0d aq=%0d rl=%0d", u.rm, u.aq, u.rl)};
    if (u.cfi != CFI_NONE) s = {s, $sformatf(" cfi=%s target=%h", u.cfi.name(), u.target)};
    s = {s, $sformatf(" pred=%0d/%h", u.pred_taken, u.pred_npc)};
    if (u.exc_valid) s = {s, $sformatf(" exc=%s tval=%h", u.exc_cause.name(), u.tval)};
    s = {s, $sformatf(" ftq=%h+%0d", u.ftq_ptr, u.ftq_off)};
    return s;
  endfunction

  // Names of the fields that differ. Prediction fields count only for
  // exception micro-ops, whose values are fixed.
  static function string differences(wh_uop_t expected, wh_uop_t seen);
    string s;
    s = "";
    if (expected.pc != seen.pc) s = {s, " pc"};
    if (expected.len != seen.len) s = {s, " len"};
    if (expected.rvc != seen.rvc) s = {s, " rvc"};
    if (expected.fused != seen.fused) s = {s, " fused"};
    if (expected.fuse != seen.fuse) s = {s, " fuse"};
    if (expected.op != seen.op) s = {s, " op"};
    if (expected.op2 != seen.op2) s = {s, " op2"};
    if (expected.rd != seen.rd) s = {s, " rd"};
    if (expected.rs1 != seen.rs1) s = {s, " rs1"};
    if (expected.rs2 != seen.rs2) s = {s, " rs2"};
    if (expected.rs3 != seen.rs3) s = {s, " rs3"};
    if (expected.imm != seen.imm) s = {s, " imm"};
    if (expected.rm != seen.rm) s = {s, " rm"};
    if (expected.aq != seen.aq) s = {s, " aq"};
    if (expected.rl != seen.rl) s = {s, " rl"};
    if (expected.cfi != seen.cfi) s = {s, " cfi"};
    if (expected.target != seen.target) s = {s, " target"};
    if (expected.exc_valid != seen.exc_valid) s = {s, " exc_valid"};
    if (expected.exc_cause != seen.exc_cause) s = {s, " exc_cause"};
    if (expected.tval != seen.tval) s = {s, " tval"};
    if (expected.instr != seen.instr) s = {s, " instr"};
    if (expected.exc_valid) begin
      if (expected.pred_taken != seen.pred_taken) s = {s, " pred_taken"};
      if (expected.pred_npc != seen.pred_npc) s = {s, " pred_npc"};
    end else if (!seen.pred_taken && seen.pred_npc != seen.pc + VA_W'(seen.len)) begin
      s = {s, " pred_npc"};
    end
    return s;
  endfunction

  function void mismatch(longint unsigned cycle, string what, wh_uop_t expected, wh_uop_t seen,
                         string fields);
    string message;
    mismatches++;
    if (mismatches > max_reports) return;
    message = $sformatf(
        "micro-op mismatch: seed %0d cycle %0d trace index %0d: %s%s\n  expected %s\n  seen     %s",
        seed,
        cycle,
        index,
        what,
        (fields == "") ? "" : {" (fields:", fields, ")"},
        uop_string(
            expected
        ),
        uop_string(
            seen
        )
    );
    if (quiet) $display("%s", message);
    else $error("%s", message);
  endfunction

  // ---------------------------------------------------------------------------
  // CHECK
  // ---------------------------------------------------------------------------
  // Check one micro-op that survived flushes, in delivery order. Returns 1
  // when it matched. A fault micro-op leaves the trace position unchanged,
  // because the backend traps and fetch resumes at the same instruction.
  function bit check(wh_uop_t seen, longint unsigned cycle);
    wh_uop_t expected;
    wh_uop_t second;
    wh_uop_t pair;
    wh_uop_t committed;
    wh_uop_t options[$];
    logic [VA_W-1:0] next_pc;
    string fields;
    bit must;
    int unsigned step;

    checked++;

    // Redirect target outside the mode
    if (target_fault_pending) begin
      target_fault_pending = 1'b0;
      expected = wh_ref_faults::target_fault(target_fault_address, target_fault_translated);
      fields = differences(expected, seen);
      if (fields != "") begin
        mismatch(cycle, "redirect target fault", expected, seen, fields);
        return 0;
      end
      faults++;
      return 1;
    end

    if (index >= trace.size()) begin
      mismatch(cycle, "micro-op beyond the end of the trace", '0, seen, "");
      return 0;
    end
    expected = expected_at(index);

    // Fetch faults
    wh_ref_faults::candidates(oracle, trace.pc[index], expected.len, options, must);
    if (seen.exc_valid && seen.exc_cause != EXC_ILLEGAL) begin
      foreach (options[i]) begin
        if (differences(options[i], seen) == "") begin
          faults++;
          return 1;
        end
      end
      if (options.size() == 0) mismatch(cycle, "fault where none can occur", expected, seen, "");
      else mismatch(cycle, "wrong fault", options[0], seen, differences(options[0], seen));
      return 0;
    end
    if (must) begin
      mismatch(cycle, "fault required", options[0], seen, differences(options[0], seen));
      return 0;
    end

    // Decoded instruction or fused pair
    step = 1;
    if (seen.fused) begin
      if (index + 1 >= trace.size()) begin
        mismatch(cycle, "fused micro-op at the end of the trace", expected, seen, "");
        return 0;
      end
      second = expected_at(index + 1);
      second.pred_taken = seen.pred_taken;
      second.pred_npc = seen.pred_npc;
      if (trace.pc[index+1] != trace.pc[index] + VA_W'(expected.len) || !wh_ref_fusion::fuse(
              expected, second, pair
          )) begin
        mismatch(cycle, "fused pair that has no idiom", expected, seen, "");
        return 0;
      end
      expected = pair;
      step = 2;
      fused++;
    end else if (index + 1 < trace.size()) begin
      second = expected_at(index + 1);
      if (trace.pc[index+1] == trace.pc[index] + VA_W'(expected.len) && wh_ref_fusion::idiom(
              expected, second
          ) != FUSE_NONE)
        fusable_split++;
    end

    fields = differences(expected, seen);
    if (fields != "") begin
      mismatch(cycle, "decode", expected, seen, fields);
      return 0;
    end

    committed = expected;
    committed.pred_taken = seen.pred_taken;
    committed.pred_npc = seen.pred_npc;
    committed.ftq_ptr = seen.ftq_ptr;
    index += step;
    next_pc = (index < trace.size()) ? trace.pc[index] : '0;
    call_stack.commit(committed, next_pc);
    return 1;
  endfunction

  function string summary();
    return $sformatf(
        "trace %0d of %0d matched, %0d micro-ops checked, %0d fused, %0d fusable pairs split, %0d faults, %0d mismatches; %s",
        index,
        trace.size(),
        checked,
        fused,
        fusable_split,
        faults,
        mismatches,
        call_stack.summary()
    );
  endfunction

endclass
