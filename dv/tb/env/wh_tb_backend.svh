// Backend model: takes micro-ops, follows the expected stream, resolves
// transfers after a delay, commits in order, takes traps and fences.
class wh_tb_backend;
  typedef struct {
    wh_uop_t         uop;
    bit              on_path;
    int              position;           // stream index of the first instruction
    int              next_position;
    bit              serial;             // acts at commit
    bit              switch_space;       // fetched in the other address space
    bit              mispredict;
    bit              resolved;
    bit [63:0]       wrong_path_target;  // a wrong-path transfer's target at its mispredict
    bit              after_mispredict;   // first micro-op taken after a mispredict redirect
    longint unsigned resolve_cycle;
    longint unsigned complete_cycle;
  } inflight_t;

  wh_tb_options options;
  wh_tb_random random;
  wh_tb_memory memory;
  wh_tb_stream stream_source;
  wh_tb_walker walker;
  wh_tb_axi axi;
  wh_tb_check check;
  int unsigned ftq_entries;

  wh_tb_entry_t stream[$];
  inflight_t window[$];
  int fetch_position;
  int commit_position;
  bit path_ok;
  bit done;

  // refetch of a mispredicted transfer at its commit
  int refetched_position;

  // address space of the last redirect
  int unsigned fetch_asid;

  // block of the last micro-op delivered since the last redirect
  bit block_seen;
  bit mispredict_fresh;  // no micro-op taken since the last redirect, a mispredict
  wh_ftq_ptr_t block_ptr;
  bit [VA_W-1:0] block_start;

  // retire-through state
  bit retired_valid;
  wh_ftq_ptr_t retired;

  // next-cycle outputs
  bit deliver_ready;
  bit redirect_valid;
  wh_redirect_t redirect;
  bit commit_valid;
  wh_commit_t commit;

  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned errors;
  int unsigned reported[string];  // messages printed, per check

  // MEASUREMENTS
  longint unsigned committed_uops;
  longint unsigned committed_instructions;
  longint unsigned mispredicts;
  longint unsigned traps;
  longint unsigned interrupts;
  longint unsigned interrupt_cycle;  // cycle of the last interrupt in front of an instruction
  bit interrupt_pcs[bit [63:0]];
  longint unsigned refetches;
  longint unsigned mispredict_cycle;  // cycle of the last RD_MISPREDICT
  longint unsigned refetch_gaps[8];  // refetches after a mispredicted transfer, by cycles since it
  longint unsigned refill_redirects;  // refetches sent as a line filled before lands again
  longint unsigned fences_over_fills;  // FENCE.I with a fill of a line it patches outstanding
  longint unsigned redirects;
  longint unsigned returns;
  longint unsigned returns_right;
  longint unsigned wrong_path_uops;
  bit latency_armed;
  longint unsigned latency_start;
  bit [PA_W-1:0] latency_target_pa;
  bit [VA_W-1:0] latency_target;
  longint unsigned latency_walks;
  longint unsigned latency_samples;
  longint unsigned latency_sum;
  longint unsigned latency_max;
  longint unsigned latency_miss_samples;
  int rate_start_position;
  int rate_stop_position;
  longint unsigned rate_start_cycle;
  longint unsigned rate_stop_cycle;
  longint unsigned rate_uops;
  bit rate_running;
  bit rate_done;

  // PREDICTION ACCURACY
  // Counted at commit once the first quarter of the program's control
  // transfers has committed.
  typedef struct {
    longint unsigned transfers;
    longint unsigned branches;
    longint unsigned branch_misses;
    longint unsigned indirects;
    longint unsigned indirect_misses;
    longint unsigned returns;
    longint unsigned return_hits;
    longint unsigned window_returns;
    longint unsigned window_hits;
    longint unsigned unwinds;
    longint unsigned unwind_returns;  // returns committed after an unwind
    longint unsigned unwind_misses;
    longint unsigned unwind_worst;  // most mispredicted returns after one unwind
    longint unsigned unwind_current;
  } accuracy_t;

  bit measure_accuracy;
  longint unsigned program_transfers;
  bit transfers_counted;
  accuracy_t accuracy;
  accuracy_t baseline;
  bit baseline_pass;  // the program runs first with the predictors set by baseline_ctrl
  bit baseline_done;
  bit [31:0] baseline_ctrl;
  int unsigned branch_miss_max_pm;
  int unsigned indirect_miss_max_pm;
  int unsigned return_hit_min_pm;
  int unsigned window_hit_min_pm;
  int unsigned unwind_miss_max;
  int shadow_expect;
  int unsigned refetch_return_pm;  // per mille of committed returns followed by a refetch
  int return_top_miss_max;  // at least 0: the most returns to the call stack's top mispredicted
  int return_top_restore_miss_max;  // at least 0: the most of them mispredicted first after a restore
  longint unsigned return_top_from;  // cycle from which those returns are checked
  bit refetch_return_next;  // that refetch names the next block, not the return's

  // SPLIT PAGES UNMAPPED AGAIN
  // Second pages of page-crossing instructions that committed since their
  // page was last unmapped, the pages that the stub's SFENCE.VMA unmapped,
  // and the pages the current trap's handler has just mapped.
  bit split_committed[bit [63:0]];
  bit unmapped_pages[bit [63:0]];
  bit [63:0] cleared_pages[$];
  longint unsigned split_refaults;

  // RETURNS TO THE CALL STACK'S TOP
  // Block start and pc of every committed return, and the returns checked.
  bit return_seen[bit [2*VA_W-1:0]];
  longint unsigned return_top_checked;
  longint unsigned return_top_misses;
  longint unsigned return_top_restores;  // those taken first after a mispredict redirect
  longint unsigned return_top_restore_misses;

  // TIMING BY PC
  // Completion and resolution delays that replace the random ones for the
  // micro-op at a pc, and transfers that the backend resolves on a wrong path
  // too, to the target given for their pc.
  int unsigned complete_at[bit [VA_W-1:0]];
  int unsigned resolve_at[bit [VA_W-1:0]];
  bit [63:0] wrong_path_target[bit [VA_W-1:0]];
  longint unsigned wrong_path_redirects;

  function new(wh_tb_options options, wh_tb_random random, wh_tb_memory memory,
               wh_tb_stream stream_source, wh_tb_walker walker, wh_tb_axi axi, wh_tb_check check,
               int unsigned ftq_entries);
    this.options = options;
    this.random = random;
    this.memory = memory;
    this.stream_source = stream_source;
    this.walker = walker;
    this.axi = axi;
    this.check = check;
    this.ftq_entries = ftq_entries;
    read_accuracy_plusargs();
    read_interrupt_pcs();
    read_timing_plusargs();
  endfunction

  function void read_interrupt_pcs();
    string words[$];
    bit [63:0] pc;
    wh_tb_split(options.interrupt_pc, words);
    foreach (words[i]) begin
      void'($sscanf(words[i], "%h", pc));
      interrupt_pcs[pc] = 1'b1;
    end
  endfunction

  // With a gap, an instruction that an interrupt has just restarted runs on
  // without another one.
  function bit interrupt_allowed(bit [63:0] pc);
    if (interrupt_pcs.size() != 0 && !interrupt_pcs.exists(pc)) return 1'b0;
    return options.interrupt_gap == 0 || interrupt_cycle == 0
        || cycle - interrupt_cycle >= options.interrupt_gap;
  endfunction

  // A list of pc:value items from a plusarg, the pc in hex and the value in
  // decimal or hex.
  function void read_pc_list(string name, bit decimal, ref bit [63:0] values[bit [VA_W-1:0]]);
    string text;
    string items[$];
    values.delete();
    if (!$value$plusargs({name, "=%s"}, text)) return;
    wh_tb_split(text, items);
    foreach (items[i]) begin
      int colon = -1;
      bit [63:0] pc;
      bit [63:0] value;
      for (int c = 0; c < items[i].len(); c++) if (items[i][c] == ":") colon = c;
      if (colon <= 0 || colon == items[i].len() - 1) begin
        fail($sformatf("+%s item %s is not pc:value", name, items[i]));
        continue;
      end
      void'($sscanf(items[i].substr(0, colon - 1), "%h", pc));
      if (decimal) void'($sscanf(items[i].substr(colon + 1, items[i].len() - 1), "%d", value));
      else void'($sscanf(items[i].substr(colon + 1, items[i].len() - 1), "%h", value));
      values[VA_W'(pc)] = value;
    end
  endfunction

  function void read_timing_plusargs();
    bit [63:0] values[bit [VA_W-1:0]];
    read_pc_list("complete_at", 1, values);
    foreach (values[pc]) complete_at[pc] = int'(values[pc]);
    read_pc_list("resolve_at", 1, values);
    foreach (values[pc]) resolve_at[pc] = int'(values[pc]);
    read_pc_list("wrong_path_redirect", 0, wrong_path_target);
    wrong_path_redirects = 0;
  endfunction

  function int unsigned complete_delay(bit [VA_W-1:0] pc);
    if (complete_at.exists(pc)) return complete_at[pc];
    return random.between(options.complete_min, options.complete_max);
  endfunction

  function int unsigned resolve_delay(bit [VA_W-1:0] pc);
    if (resolve_at.exists(pc)) return resolve_at[pc];
    return random.between(options.resolve_min, options.resolve_max);
  endfunction

  function void read_accuracy_plusargs();
    branch_miss_max_pm = 0;
    indirect_miss_max_pm = 0;
    return_hit_min_pm = 0;
    window_hit_min_pm = 0;
    unwind_miss_max = 0;
    shadow_expect = -1;
    refetch_return_pm = 0;
    return_top_miss_max = -1;
    return_top_restore_miss_max = -1;
    return_top_from = 0;
    baseline_ctrl = '0;
    void'($value$plusargs("branch_miss_max_pm=%d", branch_miss_max_pm));
    void'($value$plusargs("indirect_miss_max_pm=%d", indirect_miss_max_pm));
    void'($value$plusargs("return_hit_min_pm=%d", return_hit_min_pm));
    void'($value$plusargs("window_hit_min_pm=%d", window_hit_min_pm));
    void'($value$plusargs("unwind_miss_max=%d", unwind_miss_max));
    void'($value$plusargs("shadow_expect=%d", shadow_expect));
    void'($value$plusargs("refetch_return_pm=%d", refetch_return_pm));
    void'($value$plusargs("return_top_miss_max=%d", return_top_miss_max));
    void'($value$plusargs("return_top_restore_miss_max=%d", return_top_restore_miss_max));
    void'($value$plusargs("return_top_from=%d", return_top_from));
    refetch_return_next = $test$plusargs("refetch_return_next");
    baseline_pass = $value$plusargs("baseline_ctrl=%h", baseline_ctrl);
    measure_accuracy = $test$plusargs("accuracy") || baseline_pass || branch_miss_max_pm != 0 ||
        indirect_miss_max_pm != 0 || return_hit_min_pm != 0 || window_hit_min_pm != 0 ||
        $test$plusargs("unwind_miss_max");
    baseline_done = 0;
    transfers_counted = 0;
    program_transfers = 0;
  endfunction

  // Back to the start of the program, as after a reset of the whole system.
  function void restart();
    stream = stream_source.initial_stream;
    window.delete();
    fetch_position = 0;
    commit_position = 0;
    path_ok = 1;
    done = 0;
    retired_valid = 0;
    refetched_position = -1;
    fetch_asid = options.asid;
    block_seen = 0;
    mispredict_fresh = 0;
    deliver_ready = 0;
    redirect_valid = 0;
    redirect = '0;
    commit_valid = 0;
    commit = '0;
    latency_armed = 0;
    rate_start_position = stream.size() / 10;
    rate_stop_position = stream.size() * 9 / 10;
    rate_running = 0;
    rate_done = 0;
    rate_uops = 0;
    accuracy = '{default: 0};

    // a reset empties the BTB
    return_seen.delete();
  endfunction

  function void fail(string text);
    fail_as("backend", text);
  endfunction

  // The message cap is kept per check, so that a flood of one check cannot
  // hide the first failure of another.
  function void fail_as(string check, string text);
    errors++;
    if (!reported.exists(check)) reported[check] = 0;
    reported[check]++;
    if (reported[check] <= 20) $error("%s: cycle %0d: %s", check, cycle, text);
  endfunction

  function bit [63:0] boot_pc();
    return stream_source.initial_stream[0].pc;
  endfunction

  function wh_ftq_ptr_t previous_ptr(wh_ftq_ptr_t pointer);
    wh_ftq_ptr_t result = pointer;
    if (pointer[FTQ_IDX_W-1:0] == 0) begin
      result[FTQ_IDX_W-1:0] = FTQ_IDX_W'(ftq_entries - 1);
      result[FTQ_IDX_W] = !pointer[FTQ_IDX_W];
    end else begin
      result[FTQ_IDX_W-1:0] = pointer[FTQ_IDX_W-1:0] - 1;
    end
    return result;
  endfunction

  function void retire_through(wh_ftq_ptr_t pointer, bit send);
    if (!retired_valid) begin
      retired = pointer;
      retired_valid = 1;
      check.reference.call_stack.retire(pointer);
      return;
    end
    if (!ftq_older(retired, pointer)) return;
    retired = pointer;
    check.reference.call_stack.retire(pointer);
    if (send) begin
      commit_valid   = 1;
      commit.ftq_ptr = pointer;
      if (options.verbose > 1)
        $display("backend: cycle %0d: commit through %h", cycle + 1, pointer);
    end
  endfunction

  function bit entry_translated(wh_tb_entry_t entry);
    return entry.kind == ENTRY_TRACE && options.translated();
  endfunction

  function void clear_fault(wh_tb_entry_t entry);
    bit translated = entry_translated(entry);
    cleared_pages.delete();
    for (int unsigned half = 0; half < entry.len / 2; half++) begin
      bit [63:0] va = entry.pc + 2 * half;
      cleared_pages.push_back(va >> PAGE_OFF_W);
      if (translated) begin
        wh_tb_walker::result_t result;
        walker.clear_fault(va[VA_W-1:0]);
        result = walker.translate(va);
        axi.clear_error(result.pa);
      end else begin
        axi.clear_error(PA_W'(va));
      end
    end
  endfunction

  function bit just_cleared(bit [63:0] page);
    foreach (cleared_pages[i]) begin
      if (cleared_pages[i] == page) return 1'b1;
    end
    return 1'b0;
  endfunction

  static function bit crosses_page(wh_tb_entry_t entry);
    return entry.kind == ENTRY_TRACE && entry.len == 4 && entry.pc[PAGE_OFF_W-1:0] == 12'hffe;
  endfunction

  // The stub's SFENCE.VMA unmaps the second page of every page-crossing
  // instruction that has committed since, so that an instruction fetched
  // with a good translation faults on its next fetch. A page that this
  // trap's handler has just mapped stays mapped, and so does one whose
  // instruction has not committed again, so that every fault is followed
  // by progress.
  function void unmap_split_pages();
    wh_tb_walker::fault_e kinds[$];
    bit [63:0] pages[$];
    kinds.push_back(wh_tb_walker::FAULT_INVALID);
    if (options.fault_perm) begin
      kinds.push_back(wh_tb_walker::FAULT_NO_EXECUTE);
      kinds.push_back(wh_tb_walker::FAULT_NOT_ACCESSED);
    end
    foreach (split_committed[page]) begin
      if (!just_cleared(page)) pages.push_back(page);
    end
    foreach (pages[i]) begin
      bit [63:0] va = pages[i] << PAGE_OFF_W;
      split_committed.delete(pages[i]);
      if (walker.set_fault(va[VA_W-1:0], kinds[random.below(kinds.size())])) begin
        unmapped_pages[pages[i]] = 1'b1;
      end
    end
    cleared_pages.delete();
  endfunction

  // A fill of a line that the FENCE.I at trace_index patches is still on
  // the bus. It carries the old code, which nothing after the FENCE.I may
  // deliver.
  function bit patched_line_in_flight(int trace_index);
    if (!stream_source.fence_writes.exists(trace_index)) return 1'b0;
    foreach (stream_source.fence_writes[trace_index][i]) begin
      bit [63:0] pc = stream_source.fence_writes[trace_index][i].pc;
      if (axi.line_in_flight(stream_source.program_pa(pc))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // An access fault from a line that answers with bus errors, for the
  // error-log checks.
  function void note_bus_fault(wh_uop_t uop, wh_tb_entry_t entry);
    bit [PA_W-1:0] pa;
    if (uop.exc_cause != EXC_INSTR_ACCESS) return;
    if (entry_translated(entry)) begin
      wh_tb_walker::result_t result = walker.translate(uop.tval);
      if (result.page_fault || result.access_fault) return;
      pa = result.pa;
    end else begin
      pa = PA_W'(uop.tval);
    end
    axi.note_fault_commit(pa, cycle);
  endfunction

  // REDIRECTS
  function void send_redirect(wh_redirect_cause_e cause, wh_uop_t uop, bit after, bit [63:0] target,
                              wh_priv_e priv, int unsigned asid = fetch_asid);
    redirect = '0;
    redirect.cause = cause;
    redirect.ftq_ptr = uop.ftq_ptr;
    redirect.ftq_off = after ? uop.ftq_off + BLOCK_OFF_W'(uop.len) : uop.ftq_off;
    redirect.target = target;
    redirect.cfi = CFI_NONE;
    redirect.priv = priv;
    redirect.satp = options.satp(asid);
    fetch_asid = asid;
    walker.asid = asid;
    redirect_valid = 1;
    redirects++;
    block_seen = 0;
    mispredict_fresh = cause == RD_MISPREDICT;
    if (options.verbose != 0) begin
      $display("backend: cycle %0d: redirect %s ptr %h off %0d target %h", cycle + 1, cause.name(),
               redirect.ftq_ptr, redirect.ftq_off, target);
    end
    latency_armed  = 1;
    latency_start  = cycle + 1;
    latency_target = target[VA_W-1:0];
    latency_walks  = walker.walks;
    if (priv != PRIV_M && options.translated()) begin
      latency_target_pa = walker.translate(target).pa;
    end else begin
      latency_target_pa = PA_W'(target);
    end

    // the named instruction retires through the redirect when it is not the first
    if (cause != RD_MISPREDICT) begin
      if (redirect.ftq_off != 0) retire_through(redirect.ftq_ptr, 0);
      else retire_through(previous_ptr(redirect.ftq_ptr), 0);
    end
  endfunction

  function wh_priv_e priv_at(int position);
    return position < stream.size() ? stream[position].priv : options.priv;
  endfunction

  function bit [63:0] pc_at(int position);
    return position < stream.size() ? stream[position].pc : 64'h0;
  endfunction

  function int unsigned asid_at(int position);
    return position < stream.size() ? stream[position].asid : fetch_asid;
  endfunction

  // BLOCK BOUNDS
  // Every instruction starts inside the window of the block that holds it,
  // in the page where the block starts, and so does the second instruction
  // of a fused pair. The micro-ops of one block agree on its start.
  function void check_block(wh_uop_t uop);
    bit [VA_W-1:0] start = uop.pc - VA_W'(uop.ftq_off);
    int unsigned window = WH_CFG_BUILD.fetch_bytes;
    if (int'(uop.ftq_off) >= window || start[VA_W-1:PAGE_OFF_W] != uop.pc[VA_W-1:PAGE_OFF_W]) begin
      fail_as("port", $sformatf(
              "micro-op at offset %0d of block %h, which starts at %h: %s",
              uop.ftq_off,
              uop.ftq_ptr,
              start,
              wh_tb_check::describe(
                  uop
              )
              ));
    end else if (uop.fused) begin
      int unsigned second = int'(uop.ftq_off) + (uop.rvc ? 2 : 4);
      bit [VA_W-1:0] second_pc = uop.pc + VA_W'(uop.rvc ? 2 : 4);
      if (second >= window || second_pc[VA_W-1:PAGE_OFF_W] != start[VA_W-1:PAGE_OFF_W]) begin
        fail_as("port", $sformatf(
                "fused pair whose second instruction lies at offset %0d of block %h, outside it: %s",
                second,
                uop.ftq_ptr,
                wh_tb_check::describe(
                    uop
                )
                ));
      end
    end
    if (block_seen && uop.ftq_ptr == block_ptr && start != block_start) begin
      fail_as("port", $sformatf(
              "block %h starts at %h for one micro-op and at %h for the next: %s",
              uop.ftq_ptr,
              block_start,
              start,
              wh_tb_check::describe(
                  uop
              )
              ));
    end
    block_seen  = 1;
    block_ptr   = uop.ftq_ptr;
    block_start = start;
  endfunction

  // WRONG PATH
  // Only bare translation without moved images is checked, where pc is the
  // physical address. Fused pairs and fetch faults are left out.
  function void check_wrong_path(wh_uop_t uop);
    bit [PA_W-1:0] address = PA_W'(uop.pc);
    bit [31:0] bits;
    wh_uop_t expected;
    string fields;
    if (options.translated() || options.va_offset != 0 || options.alt_pages != 0) return;
    if (uop.fused || (uop.exc_valid && uop.exc_cause != EXC_ILLEGAL)) return;
    bits = 32'(memory.read_parcel(address));
    if (bits[1:0] == 2'b11) bits[31:16] = memory.read_parcel(address + 2);
    expected = check.reference.decoder.decode(bits, uop.pc);
    fields   = wh_ref_checker::differences(expected, uop);
    if (fields != "") begin
      fail($sformatf(
           "wrong-path micro-op differs from the code in memory (fields:%s)\n  expected %s\n  seen     %s",
           fields,
           wh_tb_check::describe(
               expected
           ),
           wh_tb_check::describe(
               uop
           )
           ));
    end
  endfunction

  // DELIVERY
  function void take(wh_uop_t uop);
    inflight_t item;
    wh_tb_entry_t entry;
    int count;
    if (options.block_check) check_block(uop);
    item = '{uop: '0, default: 0};
    item.uop = uop;
    item.after_mispredict = mispredict_fresh;
    mispredict_fresh = 0;
    item.complete_cycle = cycle + complete_delay(uop.pc);
    if (!path_ok || fetch_position >= stream.size()) begin
      wrong_path_uops++;
      if (options.wrong_path_check) check_wrong_path(uop);
      if (wrong_path_target.exists(uop.pc) && !uop.exc_valid) begin
        item.wrong_path_target = wrong_path_target[uop.pc];
        if (uop.pred_npc != item.wrong_path_target[VA_W-1:0]) begin
          item.mispredict = 1;
          item.resolve_cycle = cycle + resolve_delay(uop.pc);
        end
      end
      window.push_back(item);
      return;
    end
    entry = stream[fetch_position];

    // the fault that ends a program run past the top of the address space
    if (entry.kind == ENTRY_TOP_FAULT && uop.pc == entry.pc[VA_W-1:0]) begin
      item.on_path = 1;
      item.serial = 1;
      item.position = fetch_position;
      item.next_position = fetch_position;
      path_ok = 0;
      window.push_back(item);
      return;
    end

    // The next instruction lies in the other address space, which only a
    // redirect can switch to, so an interrupt is taken in front of it.
    if (entry.kind == ENTRY_TRACE && entry.asid != fetch_asid && uop.pc == entry.pc[VA_W-1:0]) begin
      item.on_path = 1;
      item.switch_space = 1;
      item.position = fetch_position;
      path_ok = 0;
      window.push_back(item);
      return;
    end
    if (uop.pc != entry.pc[VA_W-1:0]) begin
      fail($sformatf("delivered %s where pc %h was expected", wh_tb_check::describe(uop), entry.pc
           ));
      path_ok = 0;
      window.push_back(item);
      return;
    end
    item.on_path  = 1;
    item.position = fetch_position;
    if (rate_running) rate_uops++;
    if (!rate_running && !rate_done && fetch_position >= rate_start_position) begin
      rate_running = 1;
      rate_start_cycle = cycle;
      rate_uops = 0;
    end
    if (rate_running && fetch_position >= rate_stop_position) begin
      rate_running = 0;
      rate_done = 1;
      rate_stop_cycle = cycle;
    end

    if (uop.exc_valid) begin
      item.serial = 1;
      item.next_position = fetch_position;
      path_ok = 0;
    end else begin
      count = uop.fused ? 2 : 1;
      item.next_position = fetch_position + count;
      if (item.next_position > stream.size()) begin
        fail($sformatf("fused pair past the end of the stream: %s", wh_tb_check::describe(uop)));
        item.next_position = stream.size();
      end
      if (wh_tb_serial_kind(entry.bits) != SERIAL_NONE) begin
        item.serial = 1;
        path_ok = 0;
      end else if (item.next_position < stream.size()
                   && uop.pred_npc != stream[item.next_position].pc[VA_W-1:0]) begin
        item.mispredict = 1;
        item.resolve_cycle = cycle + resolve_delay(uop.pc);
        path_ok = 0;
        if (uop.cfi == CFI_NONE) begin
          fail($sformatf(
               "wrong pred_npc %h (next %h) on a non-transfer: %s",
               uop.pred_npc,
               stream[item.next_position].pc,
               wh_tb_check::describe(
                   uop
               )
               ));
        end
      end
      fetch_position = item.next_position;
    end
    window.push_back(item);
  endfunction

  // RESOLUTION
  // The oldest transfer due is resolved first. Only the youngest on-path
  // transfer can be mispredicted, so a transfer due before it lies on its
  // wrong path, whose redirect keeps fetch on that path.
  function void resolve();
    foreach (window[i]) begin
      if (!window[i].on_path && window[i].mispredict && !window[i].resolved) begin
        inflight_t item = window[i];
        if (item.resolve_cycle > cycle) continue;
        send_redirect(RD_MISPREDICT, item.uop, 0, item.wrong_path_target, priv_at(fetch_position),
                      asid_at(fetch_position));
        redirect.taken = (item.uop.cfi != CFI_NONE && item.uop.cfi != CFI_BRANCH)
                         || item.wrong_path_target[VA_W-1:0] != item.uop.pc + VA_W'(item.uop.len);
        redirect.cfi = item.uop.cfi;
        redirect.len = item.uop.len;
        item.resolved = 1;
        window[i] = item;
        while (window.size() > i + 1) window.pop_back();
        mispredicts++;
        wrong_path_redirects++;
        return;
      end
      if (window[i].on_path && window[i].mispredict && !window[i].resolved) begin
        inflight_t item = window[i];
        bit [63:0] target;
        if (item.resolve_cycle > cycle) continue;
        target = pc_at(item.next_position);
        send_redirect(RD_MISPREDICT, item.uop, 0, target, priv_at(item.next_position), asid_at(
                      item.next_position));
        redirect.taken = (item.uop.cfi != CFI_NONE && item.uop.cfi != CFI_BRANCH)
                         || target[VA_W-1:0] != item.uop.pc + VA_W'(item.uop.len);
        redirect.cfi = item.uop.cfi;
        redirect.len = item.uop.len;
        item.resolved = 1;
        window[i] = item;
        while (window.size() > i + 1) window.pop_back();
        fetch_position = item.next_position;
        path_ok = 1;
        mispredicts++;
        mispredict_cycle = cycle + 1;
        return;
      end
    end
  endfunction

  // COMMIT
  function void commit_stage();
    for (int unsigned n = 0; n < options.commit_width && window.size() != 0; n++) begin
      inflight_t item = window[0];
      if (!item.on_path) begin
        fail($sformatf("wrong-path micro-op reached commit: %s", wh_tb_check::describe(item.uop)));
        window.pop_front();
        continue;
      end
      if (item.complete_cycle > cycle || (item.mispredict && !item.resolved)) break;
      void'(window.pop_front());

      if (item.switch_space) begin
        interrupts++;
        send_redirect(RD_TRAP, item.uop, 0, pc_at(item.position), priv_at(item.position), asid_at(
                      item.position));
        window.delete();
        fetch_position = item.position;
        commit_position = item.position;
        path_ok = 1;
        break;
      end

      // the mispredicted transfer is fetched again once before it commits
      if (options.refetch_at_transfer && item.mispredict && item.position != refetched_position)
      begin
        refetched_position = item.position;
        refetches++;
        send_redirect(RD_REFETCH, item.uop, 0, pc_at(item.position), priv_at(item.position),
                      asid_at(item.position));
        window.delete();
        fetch_position = item.position;
        path_ok = 1;
        break;
      end

      // an interrupt taken in front of the instruction, which then runs again
      if (!item.uop.exc_valid && stream[item.position].kind == ENTRY_TRACE && interrupt_allowed(
              stream[item.position].pc
          ) && random.per_mille(
              options.interrupt_pm
          )) begin
        interrupts++;
        interrupt_cycle = cycle;
        take_trap(item, item.position);
        break;
      end
      commit_item(item);
      if (redirect_valid || done) break;
    end
  endfunction

  function void commit_item(inflight_t item);
    wh_tb_entry_t  entry = stream[item.position];
    wh_tb_serial_e kind;
    last_progress = cycle;
    if (entry.kind == ENTRY_TOP_FAULT) begin
      check.check_top_fault(item.uop, entry.pc);
      done = 1;
      return;
    end
    check.check_committed(item.uop, entry, cycle);

    // exceptions: an illegal instruction is skipped, a fetch fault is fixed
    // by the handler and fetched again
    if (item.uop.exc_valid) begin
      if (item.uop.exc_cause == EXC_ILLEGAL) begin
        take_trap(item, item.position + 1);
      end else begin
        bit [63:0] fault_page = item.uop.tval >> PAGE_OFF_W;
        if (unmapped_pages.exists(fault_page)) begin
          if (crosses_page(entry)) split_refaults++;
          unmapped_pages.delete(fault_page);
        end
        note_bus_fault(item.uop, entry);
        clear_fault(entry);
        take_trap(item, item.position);
      end
      return;
    end

    // an ECALL or EBREAK traps without committing
    kind = wh_tb_serial_kind(entry.bits);
    if (kind == SERIAL_ECALL || kind == SERIAL_EBREAK) begin
      take_trap(item, item.position + 1);
      return;
    end

    committed_uops++;
    committed_instructions += item.uop.fused ? 2 : 1;
    if (options.refault_split && crosses_page(entry)) begin
      split_committed[(entry.pc+2)>>PAGE_OFF_W] = 1'b1;
    end
    if (item.uop.cfi == CFI_RET || item.uop.cfi == CFI_CORET) begin
      returns++;
      if (!item.mispredict) returns_right++;
      if (entry.kind == ENTRY_TRACE) check_return_top(item);
    end
    if (measure_accuracy) count_transfer(item);
    retire_through(previous_ptr(item.uop.ftq_ptr), 1);
    commit_position = item.next_position;
    if (commit_position >= stream.size()) begin
      done = 1;
      return;
    end

    case (kind)
      SERIAL_MRET, SERIAL_SRET: begin
        commit_at(RD_XRET, item);
      end
      SERIAL_FENCE_I: begin
        if (patched_line_in_flight(entry.trace_index)) fences_over_fills++;
        stream_source.publish_writes(entry.trace_index);
        commit_at(RD_FENCE_I, item);
      end
      SERIAL_SFENCE_VMA: begin
        if (options.refault_split && entry.kind == ENTRY_STUB) unmap_split_pages();
        commit_at(RD_SFENCE_VMA, item);
        redirect.sfence_va_valid = entry.bits[19:15] != 0;
        redirect.sfence_asid_valid = entry.bits[24:20] != 0;
        redirect.sfence_asid = ASID_W'(options.asid);
      end
      default: begin
        if (refetch_return_pm != 0 && is_return(
                item.uop
            ) && random.per_mille(
                refetch_return_pm
            )) begin
          refetch_after_return(item);
          refetches++;
        end else if (options.refetch_mispredicted_pm != 0 && item.mispredict && random.per_mille(
                options.refetch_mispredicted_pm
            )) begin
          if (cycle + 1 - mispredict_cycle < 64'($size(refetch_gaps))) begin
            refetch_gaps[cycle+1-mispredict_cycle]++;
          end
          commit_at(RD_REFETCH, item);
          refetches++;
        end else if (random.per_mille(
                options.refetch_pm
            ) || (options.refetch_on_fill && axi.last_beat_next())) begin
          if (options.refetch_on_fill && axi.refill_last_beat_next()) refill_redirects++;
          commit_at(RD_REFETCH, item);
          refetches++;
        end
      end
    endcase
  endfunction

  // A return to the top of the reference's call stack, inside the shadow
  // window, must be predicted once a return has committed from the same block
  // start and pc before, because the BTB then knows it. The first such miss
  // past return_top_miss_max fails, and so does the first miss of a return
  // taken first after a mispredict redirect past return_top_restore_miss_max.
  // Returns that commit before cycle
  // return_top_from are left out, because the BTB's reset sweep can still
  // clear what they trained.
  function void check_return_top(inflight_t item);
    wh_ref_call_stack stack = check.reference.call_stack;
    bit [2*VA_W-1:0] key = {item.uop.pc - VA_W'(item.uop.ftq_off), item.uop.pc};
    bit seen = return_seen.exists(key);
    return_seen[key] = 1'b1;
    if (return_top_miss_max < 0 && return_top_restore_miss_max < 0) return;
    if (!seen || !stack.last_on_top || cycle < return_top_from) return;
    if (stack.shadow_entries != 0 && stack.depth() >= int'(stack.shadow_entries)) return;
    return_top_checked++;
    if (item.after_mispredict) return_top_restores++;
    if (!item.mispredict) return;
    return_top_misses++;
    if (item.after_mispredict) return_top_restore_misses++;
    if (return_top_miss_max >= 0 && return_top_misses > longint'(return_top_miss_max) ||
        return_top_restore_miss_max >= 0 && item.after_mispredict &&
        return_top_restore_misses > longint'(return_top_restore_miss_max)) begin
      fail_as("prediction", $sformatf(
              "return at %h of block %h predicted %s, the call stack's top is %h: %s",
              item.uop.pc,
              item.uop.ftq_ptr,
              item.uop.pred_taken ? $sformatf(
                  "taken to %h", item.uop.pred_npc
              ) : "not taken",
              stack.last_top,
              wh_tb_check::describe(
                  item.uop
              )
              ));
    end
  endfunction

  // ACCURACY
  static function bit is_return(wh_uop_t uop);
    return uop.cfi == CFI_RET || uop.cfi == CFI_CORET;
  endfunction

  function void count_program_transfers();
    wh_uop_t decoded;
    program_transfers = 0;
    foreach (stream_source.initial_stream[i]) begin
      wh_tb_entry_t entry = stream_source.initial_stream[i];
      if (entry.kind != ENTRY_TRACE) continue;
      decoded = check.reference.decoder.decode(entry.bits, entry.pc[VA_W-1:0]);
      if (!decoded.exc_valid && decoded.cfi != CFI_NONE) program_transfers++;
    end
    transfers_counted = 1;
  endfunction

  // Called after the reference has taken the committed micro-op.
  function void count_transfer(inflight_t item);
    wh_uop_t uop = item.uop;
    wh_ref_call_stack::return_class_e kind = check.reference.call_stack.last_class;
    bit miss = item.mispredict;
    if (!transfers_counted) count_program_transfers();
    if (uop.cfi == CFI_NONE) return;
    accuracy.transfers++;

    // returns after an unwind, whole program
    if (kind == wh_ref_call_stack::RETURN_MISMATCH) begin
      accuracy.unwinds++;
      accuracy.unwind_current = 0;
    end else if (is_return(uop) && accuracy.unwinds != 0) begin
      accuracy.unwind_returns++;
      if (miss) begin
        accuracy.unwind_misses++;
        accuracy.unwind_current++;
        if (accuracy.unwind_current > accuracy.unwind_worst) begin
          accuracy.unwind_worst = accuracy.unwind_current;
        end
      end
    end

    // rates after the warm-up
    if (accuracy.transfers <= program_transfers / 4) return;
    case (uop.cfi)
      CFI_BRANCH: begin
        accuracy.branches++;
        if (miss) accuracy.branch_misses++;
      end
      CFI_IND, CFI_ICALL: begin
        accuracy.indirects++;
        if (miss) accuracy.indirect_misses++;
      end
      default: ;
    endcase
    if (is_return(uop)) begin
      accuracy.returns++;
      if (!miss) accuracy.return_hits++;
      if (kind != wh_ref_call_stack::RETURN_UNCHECKED && kind != wh_ref_call_stack::RETURN_NONE)
      begin
        accuracy.window_returns++;
        if (!miss) accuracy.window_hits++;
      end
    end
  endfunction

  // PREDICTOR COMPARISON
  // The first run of the program writes baseline_ctrl after its reset; the
  // second run, after another reset, keeps the enables of the test.
  function void prepare_passes(wh_tb_apb apb);
    wh_tb_apb::op_t op;
    if (!baseline_pass) return;
    op = apb.blank(wh_tb_apb::USE_INIT);
    op.write = 1;
    op.offset = REG_CTRL;
    op.data = baseline_ctrl;
    op.strb = 4'hf;
    apb.init_ops.push_back(op);
    $display("backend: first run with CTRL %h", baseline_ctrl);
  endfunction

  // The program is done. Returns 1 when it must run again after a reset.
  function bit next_pass(wh_tb_apb apb);
    if (!baseline_pass || baseline_done) return 0;
    baseline = accuracy;
    baseline_done = 1;
    void'(apb.init_ops.pop_back());
    report_accuracy("baseline_", baseline);
    return 1;
  endfunction

  static function real share(longint unsigned part, longint unsigned whole);
    return whole == 0 ? 0.0 : 1000.0 * real'(part) / real'(whole);
  endfunction

  function void report_accuracy(string prefix, accuracy_t figures);
    $display("measure: %stransfers %0d", prefix, figures.transfers);
    $display("measure: %sbranches %0d", prefix, figures.branches);
    $display("measure: %sbranch_miss_pm %0.1f", prefix, share(figures.branch_misses,
                                                              figures.branches));
    $display("measure: %sindirects %0d", prefix, figures.indirects);
    $display("measure: %sindirect_miss_pm %0.1f", prefix, share(figures.indirect_misses,
                                                                figures.indirects));
    $display("measure: %sreturns_after_warmup %0d", prefix, figures.returns);
    $display("measure: %sreturn_hit_pm %0.1f", prefix, share(figures.return_hits, figures.returns));
    $display("measure: %swindow_returns %0d", prefix, figures.window_returns);
    $display("measure: %swindow_hit_pm %0.1f", prefix, share(figures.window_hits,
                                                             figures.window_returns));
    $display("measure: %sunwinds %0d", prefix, figures.unwinds);
    $display("measure: %sunwind_return_misses %0d", prefix, figures.unwind_misses);
    $display("measure: %sunwind_worst_misses %0d", prefix, figures.unwind_worst);
  endfunction

  function void fail_report(string text);
    $error("prediction: %s", text);
    errors++;
  endfunction

  // A miss rate at most limit per mille, and below the baseline's.
  function void check_miss(string name, longint unsigned misses, longint unsigned total,
                           longint unsigned base_misses, longint unsigned base_total,
                           int unsigned limit);
    real rate = share(misses, total);
    if (limit == 0) return;
    if (total == 0) begin
      fail_report($sformatf("no %s were measured after the warm-up", name));
      return;
    end
    if (rate > real'(limit)) begin
      fail_report($sformatf(
                  "%0.1f per mille of %s mispredicted, above the %0d allowed", rate, name, limit));
    end
    if (baseline_done && !(rate < share(base_misses, base_total))) begin
      fail_report($sformatf(
                  "%0.1f per mille of %s mispredicted, no better than %0.1f with CTRL %h",
                  rate,
                  name,
                  share(
                      base_misses, base_total
                  ),
                  baseline_ctrl
                  ));
    end
  endfunction

  // A hit rate at least limit per mille, and above the baseline's.
  function void check_hit(string name, longint unsigned hits, longint unsigned total,
                          longint unsigned base_hits, longint unsigned base_total,
                          int unsigned limit);
    real rate = share(hits, total);
    if (limit == 0) return;
    if (total == 0) begin
      fail_report($sformatf("no %s were measured after the warm-up", name));
      return;
    end
    if (rate < real'(limit)) begin
      fail_report($sformatf(
                  "%0.1f per mille of %s predicted, below the %0d required", rate, name, limit));
    end
    if (baseline_done && !(rate > share(base_hits, base_total))) begin
      fail_report($sformatf(
                  "%0.1f per mille of %s predicted, no better than %0.1f with CTRL %h",
                  rate,
                  name,
                  share(
                      base_hits, base_total
                  ),
                  baseline_ctrl
                  ));
    end
  endfunction

  function void check_accuracy();
    wh_ref_call_stack stack = check.reference.call_stack;
    if (!measure_accuracy) return;
    report_accuracy("", accuracy);
    if (baseline_pass && !baseline_done) fail_report("the baseline run did not finish");
    check_miss("conditional branches", accuracy.branch_misses, accuracy.branches,
               baseline.branch_misses, baseline.branches, branch_miss_max_pm);
    check_miss("indirect jumps", accuracy.indirect_misses, accuracy.indirects,
               baseline.indirect_misses, baseline.indirects, indirect_miss_max_pm);
    check_hit("returns", accuracy.return_hits, accuracy.returns, baseline.return_hits,
              baseline.returns, return_hit_min_pm);
    check_hit("returns inside the shadow window", accuracy.window_hits, accuracy.window_returns,
              baseline.window_hits, baseline.window_returns, window_hit_min_pm);
    if ($test$plusargs("unwind_miss_max")) begin
      if (accuracy.unwinds == 0) fail_report("no unwind committed");
      if (accuracy.unwind_worst > unwind_miss_max) begin
        fail_report($sformatf(
                    "%0d returns mispredicted after one unwind, at most %0d allowed",
                    accuracy.unwind_worst,
                    unwind_miss_max
                    ));
      end
    end
    if (shadow_expect >= 0 && stack.mismatches() != shadow_expect) begin
      fail_report($sformatf(
                  "the reference shadow stack has %0d mismatches, the program is built for %0d",
                  stack.mismatches(),
                  shadow_expect
                  ));
    end
  endfunction

  // Refetch in the cycle the return's block commits. With refetch_return_next
  // the redirect names the next instruction by its own block, when it has
  // been taken, so the return's block retires only by implication.
  function void refetch_after_return(inflight_t item);
    inflight_t next;
    if (!refetch_return_next || window.size() == 0) begin
      commit_at(RD_REFETCH, item);
      return;
    end
    next = window[0];
    if (!next.on_path || next.position != item.next_position || next.uop.exc_valid) begin
      commit_at(RD_REFETCH, item);
      return;
    end
    send_redirect(RD_REFETCH, next.uop, 0, pc_at(next.position), priv_at(next.position), asid_at(
                  next.position));
    window.delete();
    fetch_position = next.position;
    path_ok = 1;
  endfunction

  // Commit-time redirect to the instruction after the committed one.
  function void commit_at(wh_redirect_cause_e cause, inflight_t item);
    send_redirect(cause, item.uop, 1, pc_at(item.next_position), priv_at(item.next_position),
                  asid_at(item.next_position));
    window.delete();
    fetch_position = item.next_position;
    path_ok = 1;
  endfunction

  // Trap to the stub, which returns to resume_position. The stub runs
  // SFENCE.VMA, so translations that the handler changed are fetched again.
  function void take_trap(inflight_t item, int resume_position);
    traps++;
    window.delete();
    if (resume_position >= stream.size()) begin
      done = 1;
      return;
    end
    if (options.trap_direct) begin
      send_redirect(RD_TRAP, item.uop, 0, stream[resume_position].pc, stream[resume_position].priv,
                    stream[resume_position].asid);
      fetch_position = resume_position;
    end else begin
      stream.insert(resume_position, stream_source.stub_entry(
                    options.trap_stub_pc + 4, INSTR_MRET, ENTRY_STUB));
      stream.insert(resume_position, stream_source.stub_entry(
                    options.trap_stub_pc, INSTR_SFENCE_ALL, ENTRY_STUB));
      send_redirect(RD_TRAP, item.uop, 0, options.trap_stub_pc, PRIV_M);
      fetch_position = resume_position;
    end
    commit_position = resume_position;
    path_ok = 1;
  endfunction

  // ONE CYCLE
  // valid, uops: the delivery port in the cycle that ends now.
  function void step(bit in_reset, bit [MAX_DELIVER_W-1:0] valid, wh_uop_t uops[MAX_DELIVER_W],
                     int unsigned width);
    bit took;
    cycle++;
    if (in_reset) begin
      deliver_ready  = 0;
      redirect_valid = 0;
      commit_valid   = 0;
      last_progress  = cycle;
      return;
    end

    // first valid group after a redirect
    if (latency_armed && cycle > latency_start && valid[0]) begin
      latency_armed = 0;
      if (!axi.line_requested_since(
              latency_target_pa, latency_start
          ) && walker.walks == latency_walks) begin
        longint unsigned latency = cycle - latency_start;
        latency_samples++;
        latency_sum += latency;
        if (latency > latency_max) latency_max = latency;
        if (options.redirect_limit != 0 && latency > options.redirect_limit) begin
          fail_as("redirect-latency", $sformatf(
                  "redirect to %h took %0d cycles on a cache hit", latency_target, latency));
        end
      end else begin
        latency_miss_samples++;
      end
    end

    // handshake of the cycle that ends now
    took = valid[0] && deliver_ready && !redirect_valid;
    if (took) begin
      for (int unsigned slot = 0; slot < width; slot++) begin
        if (valid[slot] && options.verbose > 1) begin
          $display("backend: cycle %0d: take %s", cycle, wh_tb_check::describe(uops[slot]));
        end
        if (valid[slot]) take(uops[slot]);
      end
    end

    // next cycle
    redirect_valid = 0;
    commit_valid   = 0;
    if (!done) commit_stage();
    if (!redirect_valid && !done) resolve();
    deliver_ready = window.size() + width <= options.window_size &&
        random.percent(options.deliver_ready_pct);

    if (!done && cycle - last_progress > options.watchdog_cycles) begin
      fail_as("progress", $sformatf(
              "no commit for %0d cycles; expecting pc %h",
              options.watchdog_cycles,
              pc_at(
                  commit_position
              )
              ));
      done = 1;
    end
  endfunction

  // Traffic on the ports in the first cycle after rst_n rises, which the
  // block must ignore.
  function void poke();
    redirect_valid = 1;
    redirect = '0;
    redirect.cause = RD_MISPREDICT;
    redirect.target = 64'h0000_0000_dead_0000;
    redirect.priv = PRIV_U;
    redirect.satp = options.satp();
    commit_valid = 1;
    commit.ftq_ptr = wh_ftq_ptr_t'(random.below(ftq_entries));
    deliver_ready = 1;
  endfunction

  function void report();
    real rate;
    $display("measure: cycles %0d", cycle);
    $display("measure: committed_instructions %0d", committed_instructions);
    $display("measure: committed_uops %0d", committed_uops);
    $display("measure: mispredicts %0d", mispredicts);
    $display("measure: traps %0d", traps);
    $display("measure: interrupts %0d", interrupts);
    $display("measure: refetches %0d", refetches);
    if (options.refetch_mispredicted_pm != 0) begin
      foreach (refetch_gaps[gap]) begin
        $display("measure: refetch_after_mispredict_gap_%0d %0d", gap, refetch_gaps[gap]);
      end
    end
    $display("measure: wrong_path_uops %0d", wrong_path_uops);
    if (wrong_path_target.size() != 0) begin
      $display("measure: wrong_path_redirects %0d", wrong_path_redirects);
      if (wrong_path_redirects == 0) begin
        $error("case: no wrong-path transfer was resolved to its +wrong_path_redirect target");
        errors++;
      end
    end
    if (options.refetch_on_fill) begin
      $display("measure: refill_redirects %0d", refill_redirects);
      if (refill_redirects < options.refill_redirect_min) begin
        $error("case: %0d refetches in the cycle a refill lands, %0d required", refill_redirects,
               options.refill_redirect_min);
        errors++;
      end
    end
    if (stream_source.fence_writes.size() != 0) begin
      $display("measure: fences_over_fills %0d", fences_over_fills);
      if (fences_over_fills < options.fence_line_in_flight_min) begin
        $error("case: %0d FENCE.I with a fill of a patched line outstanding, %0d required",
               fences_over_fills, options.fence_line_in_flight_min);
        errors++;
      end
    end
    if (options.refault_split) begin
      $display("measure: split_refaults %0d", split_refaults);
      if (split_refaults == 0) begin
        $error("case: no page-crossing instruction faulted after SFENCE.VMA unmapped its page");
        errors++;
      end
    end
    if (latency_samples != 0) begin
      $display("measure: redirect_hit_latency_max %0d", latency_max);
      $display("measure: redirect_hit_latency_mean %0.2f",
               real'(latency_sum) / real'(latency_samples));
    end
    $display("measure: redirect_hit_samples %0d", latency_samples);
    $display("measure: redirect_miss_samples %0d", latency_miss_samples);
    if (rate_done && rate_stop_cycle > rate_start_cycle) begin
      rate = real'(rate_uops) / real'(rate_stop_cycle - rate_start_cycle);
      $display("measure: uops_per_cycle %0.3f", rate);
      if (options.min_rate_milli != 0 && rate * 1000.0 < real'(options.min_rate_milli)) begin
        $error("delivery-rate: %0.3f micro-ops per cycle, below the %0.3f required", rate,
               real'(options.min_rate_milli) / 1000.0);
        errors++;
      end
    end else if (options.min_rate_milli != 0) begin
      $error("delivery-rate: the delivery rate was not measured");
      errors++;
    end
    if (returns != 0) begin
      $display("measure: return_prediction_pct %0.2f",
               100.0 * real'(returns_right) / real'(returns));
    end
    $display("measure: returns %0d", returns);
    if (return_top_miss_max >= 0 || return_top_restore_miss_max >= 0) begin
      $display("measure: return_top_checked %0d", return_top_checked);
      $display("measure: return_top_misses %0d", return_top_misses);
      $display("measure: return_top_restores %0d", return_top_restores);
      $display("measure: return_top_restore_misses %0d", return_top_restore_misses);
      if (return_top_checked == 0) begin
        $error("prediction: no return to the call stack's top was checked");
        errors++;
      end
      if (return_top_restore_miss_max >= 0 && return_top_restores == 0) begin
        $error("prediction: no return first after a restore was checked");
        errors++;
      end
    end
    check_accuracy();
  endfunction
endclass
