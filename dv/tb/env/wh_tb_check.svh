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
  localparam int unsigned CNT_SHADOW_MISMATCHES = 8;

  typedef struct {
    bit [47:0] address;
    int unsigned repeats;
  } shadow_record_t;

  wh_tb_options options;
  wh_ref_trace trace;
  wh_tb_fault_oracle oracle;
  wh_ref_checker reference;
  int unsigned errors;
  int unsigned max_reports = 20;

  // SHADOW-STACK RECORDS READ OVER APB
  bit shadow_check;  // compare the log and counter with the reference
  bit info_known;
  bit lo_known;
  bit hi_known;
  bit [31:0] info_value;
  bit [31:0] lo_value;
  bit [31:0] hi_value;
  shadow_record_t shadow_records[$];

  // WATCHED MICRO-OPS
  // Each PC of +watch_taken must commit at least +watch_min times predicted
  // taken and as often predicted not taken, and each of +watch_fused as
  // often fused and unfused, so a directed program shows that it reached
  // both forms.
  int unsigned watch_min = 1;
  int unsigned taken_count[bit [VA_W-1:0]];
  int unsigned not_taken_count[bit [VA_W-1:0]];
  int unsigned fused_count[bit [VA_W-1:0]];
  int unsigned unfused_count[bit [VA_W-1:0]];

  function new(wh_tb_options options, wh_tb_walker walker, wh_tb_axi axi);
    this.options = options;
    trace = new();
    oracle = new(options, walker, axi);
    reference = new(trace, oracle, options.seed);
    reference.call_stack.configure(WH_CFG_BUILD.shadow_entries, WH_CFG_BUILD.shadow_scan);
    shadow_check = $test$plusargs("shadow_check");
    forget_record();
    read_watch_plusargs();
  endfunction

  function void read_watch_plusargs();
    string text;
    string words[$];
    bit [63:0] pc;
    void'($value$plusargs("watch_min=%d", watch_min));
    if ($value$plusargs("watch_taken=%s", text)) begin
      wh_tb_split(text, words);
      foreach (words[i]) begin
        void'($sscanf(words[i], "%h", pc));
        taken_count[VA_W'(pc)] = 0;
        not_taken_count[VA_W'(pc)] = 0;
      end
    end
    if ($value$plusargs("watch_fused=%s", text)) begin
      wh_tb_split(text, words);
      foreach (words[i]) begin
        void'($sscanf(words[i], "%h", pc));
        fused_count[VA_W'(pc)] = 0;
        unfused_count[VA_W'(pc)] = 0;
      end
    end
  endfunction

  function void watch(wh_uop_t uop);
    if (uop.exc_valid) return;
    if (taken_count.exists(uop.pc)) begin
      if (uop.pred_taken) taken_count[uop.pc]++;
      else not_taken_count[uop.pc]++;
    end
    if (fused_count.exists(uop.pc)) begin
      if (uop.fused) fused_count[uop.pc]++;
      else unfused_count[uop.pc]++;
    end
  endfunction

  function void finish_watch();
    foreach (taken_count[pc]) begin
      $display("measure: watch_%h_taken %0d", pc, taken_count[pc]);
      $display("measure: watch_%h_not_taken %0d", pc, not_taken_count[pc]);
      if (taken_count[pc] < watch_min || not_taken_count[pc] < watch_min) begin
        fail($sformatf("the micro-op at %h committed %0d times predicted taken and %0d not taken, below %0d",
                       pc, taken_count[pc], not_taken_count[pc], watch_min));
      end
    end
    foreach (fused_count[pc]) begin
      $display("measure: watch_%h_fused %0d", pc, fused_count[pc]);
      $display("measure: watch_%h_unfused %0d", pc, unfused_count[pc]);
      if (fused_count[pc] < watch_min || unfused_count[pc] < watch_min) begin
        fail($sformatf("the micro-op at %h committed %0d times fused and %0d unfused, below %0d",
                       pc, fused_count[pc], unfused_count[pc], watch_min));
      end
    end
  endfunction

  function bit load();
    return trace.load(options.trace_path);
  endfunction

  function void restart();
    reference.index = 0;
    reference.call_stack.reset();
    shadow_records.delete();
    forget_record();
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
      watch(uop);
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

  // The fetch after straight code reaches the top of the address space
  // faults with the full address as tval, as a redirect there would.
  function void check_top_fault(wh_uop_t uop, bit [63:0] address);
    wh_uop_t expected = wh_ref_faults::target_fault(address, options.translated());
    string fields = wh_ref_checker::differences(expected, uop);
    if (fields != "") begin
      fail($sformatf(
           "fetch past the top of the address space at %h (fields:%s)\n  expected %s\n  seen     %s",
           address,
           fields,
           describe(
               expected
           ),
           describe(
               uop
           )
           ));
    end
  endfunction

  function int unsigned total_errors();
    return errors + reference.mismatches;
  endfunction

  // APB MONITOR
  function void forget_record();
    info_known = 0;
    lo_known = 0;
    hi_known = 0;
  endfunction

  // The oldest record is taken as read when it is popped.
  function void take_record();
    shadow_record_t record;
    if (info_known && lo_known && hi_known && info_value[3:0] == 4'(ERR_SHADOW_MISMATCH)) begin
      record.address = {hi_value[15:0], lo_value};
      record.repeats = int'(info_value[31:16]);
      shadow_records.push_back(record);
      if (options.verbose != 0) begin
        $display("check: SHADOW_MISMATCH record at %h, repeats %0d", record.address,
                 record.repeats);
      end
    end
    forget_record();
  endfunction

  // Ports in the middle of a cycle; an access ends where PREADY is high.
  function void observe_apb(bit rst_n, wh_apb_req_t req, wh_apb_rsp_t rsp);
    bit [11:0] address;
    if (!rst_n) begin
      forget_record();
      return;
    end
    if (!(req.psel && req.penable && rsp.pready) || rsp.pslverr) return;
    address = wh_tb_regs::word(req.paddr);
    if (req.pwrite) begin
      if (address == REG_ERR_CMD && wh_tb_regs::lanes('0, req.pwdata, req.pstrb)[ERR_CMD_POP]) begin
        take_record();
      end
      return;
    end
    case (address)
      REG_ERR_INFO: begin
        info_known = 1;
        info_value = rsp.prdata;
      end
      REG_ERR_ADDR_LO: begin
        lo_known = 1;
        lo_value = rsp.prdata;
      end
      REG_ERR_ADDR_HI: begin
        hi_known = 1;
        hi_value = rsp.prdata;
      end
      default: ;
    endcase
  endfunction

  // END OF TEST
  // The SHADOW_MISMATCH records and counter of the last run of the program
  // against the mismatches the reference's shadow stack predicts. A mismatch
  // in a block that no younger block followed into retirement is not logged
  // yet, so it is left out.
  function void finish(wh_tb_reg_check registers);
    wh_ref_call_stack stack = reference.call_stack;
    int unsigned expected = stack.trained;
    int unsigned recorded = 0;
    bit expected_at[bit [47:0]];
    bit seen_at[bit [47:0]];

    finish_watch();
    $display("measure: shadow_mismatches_expected %0d", expected);
    $display("measure: shadow_mismatches_untrained %0d", stack.mismatches() - expected);
    $display("measure: shadow_records %0d", shadow_records.size());
    if (!shadow_check) return;
    take_record();
    for (int i = 0; i < expected; i++) expected_at[48'(stack.mismatch_pc[i])] = 1;

    // counter
    if (registers == null || !registers.final_valid[CNT_SHADOW_MISMATCHES]) begin
      fail("SHADOW_MISMATCHES was not read at the end of the test");
    end else if (!registers.since_reset[CNT_SHADOW_MISMATCHES]) begin
      fail("SHADOW_MISMATCHES was cleared during the test, so it cannot be compared");
    end else if (registers.final_value[CNT_SHADOW_MISMATCHES] != expected) begin
      fail($sformatf(
           "SHADOW_MISMATCHES read %0d, the reference expects %0d",
           registers.final_value[CNT_SHADOW_MISMATCHES],
           expected
           ));
    end

    // records
    foreach (shadow_records[i]) begin
      recorded += shadow_records[i].repeats + 1;
      seen_at[shadow_records[i].address] = 1;
      if (!expected_at.exists(shadow_records[i].address)) begin
        fail($sformatf(
             "SHADOW_MISMATCH record at %h, where the reference expects none",
             shadow_records[i].address
             ));
      end
    end
    if (recorded > expected) begin
      fail($sformatf(
           "the log holds %0d SHADOW_MISMATCH events, the reference expects %0d", recorded, expected
           ));
    end
    if (registers != null && registers.drops_seen) begin
      $display("check: log events were dropped, so a record for every mismatch is not required");
      return;
    end
    foreach (expected_at[address]) begin
      if (!seen_at.exists(address)) begin
        fail($sformatf("no SHADOW_MISMATCH record of the return at %h was read", address));
      end
    end
  endfunction
endclass
