// Oracle of the planted fetch faults, for the reference checker.
class wh_tb_fault_oracle extends wh_ref_fault_oracle;
  wh_tb_options options;
  wh_tb_walker walker;
  wh_tb_axi axi;

  function new(wh_tb_options options, wh_tb_walker walker, wh_tb_axi axi);
    this.options = options;
    this.walker = walker;
    this.axi = axi;
  endfunction

  // Planted faults stay until the trap handler clears them, and a line with
  // a bus error is never cached, so every fetch in their range faults.
  virtual function wh_ref_fault_e parcel_fault(logic [VA_W-1:0] va, output wh_exc_e cause);
    bit [PA_W-1:0] pa;
    cause = EXC_NONE;
    if (options.translated()) begin
      wh_tb_walker::result_t result = walker.translate(XLEN'(va));
      if (result.page_fault) begin
        cause = EXC_INSTR_PAGE;
        return FAULT_MUST;
      end
      if (result.access_fault) begin
        cause = EXC_INSTR_ACCESS;
        return FAULT_MUST;
      end
      pa = result.pa;
    end else begin
      pa = PA_W'(va);
    end
    if (axi.line_has_error(pa)) begin
      cause = EXC_INSTR_ACCESS;
      return FAULT_MUST;
    end
    if (axi.line_may_error(pa)) begin
      cause = EXC_INSTR_ACCESS;
      return FAULT_MAY;
    end
    return FAULT_NEVER;
  endfunction

  virtual function bit translated();
    return options.translated();
  endfunction
endclass

// Checks every committed micro-op: trace instructions against the reference
// checker, stub instructions against the reference decoder.
class wh_tb_check;
  wh_tb_options options;
  wh_ref_trace trace;
  wh_tb_fault_oracle oracle;
  wh_ref_checker reference;
  int unsigned errors;
  int unsigned max_reports = 20;

  function new(wh_tb_options options, wh_tb_walker walker, wh_tb_axi axi);
    this.options = options;
    trace = new();
    oracle = new(options, walker, axi);
    reference = new(trace, oracle, options.seed);
  endfunction

  function bit load();
    return trace.load(options.trace_path);
  endfunction

  function void restart();
    reference.index = 0;
    reference.call_stack.reset();
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= max_reports) $error("check: %s", text);
  endfunction

  static function string describe(wh_uop_t uop);
    return wh_ref_checker::uop_string(uop);
  endfunction

  function void check_committed(wh_uop_t uop, wh_tb_entry_t entry, longint unsigned cycle);
    wh_uop_t expected;
    string   fields;
    if (entry.kind == ENTRY_TRACE) begin
      if (reference.index != entry.trace_index) begin
        fail($sformatf(
             "reference at trace index %0d, stream at %0d", reference.index, entry.trace_index));
      end
      void'(reference.check(uop, cycle));
    end else begin
      expected = reference.decoder.decode(entry.bits, entry.pc[VA_W-1:0]);
      fields   = wh_ref_checker::differences(expected, uop);
      if (fields != "") begin
        fail($sformatf(
             "stub instruction (fields:%s)\n  expected %s\n  seen     %s",
             fields,
             describe(
                 expected
             ),
             describe(
                 uop
             )
             ));
      end
    end
    if (!uop.exc_valid && uop.pred_taken && uop.cfi == CFI_NONE) begin
      fail($sformatf("predicted taken on a non-transfer: %s", describe(uop)));
    end
  endfunction

  function int unsigned total_errors();
    return errors + reference.mismatches;
  endfunction
endclass
