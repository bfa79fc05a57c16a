// Events seen at the ports in one cycle, as the register checks need them.
typedef struct {
  bit err_irq;
  bit mispredict;  // RD_MISPREDICT redirect
  bit fence_i;  // RD_FENCE_I redirect
  int unsigned uops;  // micro-ops the backend took
  int position;  // stream position the backend has committed up to
  int positions;  // length of the expected stream
} wh_tb_port_events_t;

// A log record as the closing reads and the drains saw it.
typedef struct {
  bit [3:0] kind;
  bit [PA_W-1:0] address;
  bit [15:0] repeats;
  longint unsigned cycle;
} wh_tb_err_record_t;

// Values the error log, the event counters and err_irq may show, from the
// faults the test planted, the settings it wrote and the port events.
class wh_tb_reg_check;
  localparam int unsigned HISTORY = 16;
  localparam int unsigned KINDS = 16;
  typedef bit [PA_W-LINE_OFF_W-1:0] line_index_t;

  wh_tb_options options;
  wh_tb_axi axi;
  wh_tb_regs regs;
  int unsigned errors;

  // PORT HISTORY
  // Rings indexed by cycle, deep enough to look back from the end of an
  // access phase to two cycles before its setup phase.
  longint unsigned cycle;
  bit irq_history[HISTORY];
  longint unsigned mispredict_history[HISTORY];
  longint unsigned uop_history[HISTORY];
  longint unsigned mispredict_total;
  longint unsigned uop_total;
  longint unsigned fence_cycles[$];
  bit irq_last;
  bit pop_seen;
  longint unsigned pop_cycle;  // access phase of the last POP

  // ERROR LOG
  int unsigned held_min;
  bit oldest_valid;  // a record is known to stand at the head since the last POP
  bit kind_known;
  bit lo_known;
  bit hi_known;
  bit oldest_checked;
  bit [3:0] oldest_kind;
  bit [15:0] oldest_repeats;
  bit [31:0] oldest_lo;
  bit [15:0] oldest_hi;
  bit overflow_known;
  bit [31:0] dropped_min;
  bit drops_seen;  // since the last reset
  bit [KINDS-1:0] bus_lines_seen[line_index_t];  // kinds of the records seen per line
  bit parity_flipped[4];
  longint unsigned parity_flip_cycle[4];

  // COUNTERS
  longint unsigned base_cycle[CNT_COUNT];  // events from this cycle on count
  bit since_reset[CNT_COUNT];  // not cleared since the last reset
  longint unsigned reset_mispredicts;
  longint unsigned reset_uops;
  bit last_valid[CNT_COUNT];
  bit [31:0] last_value[CNT_COUNT];
  longint unsigned last_uops_needed[CNT_COUNT];  // micro-ops taken two cycles before that read
  bit final_valid[CNT_COUNT];
  bit [31:0] final_value[CNT_COUNT];

  // MEASUREMENTS
  int unsigned kinds_seen[KINDS];
  int unsigned records;
  int unsigned irq_falls;
  int unsigned pops;
  bit mispredicts_checked;
  wh_tb_err_record_t record_list[$];  // since the last reset
  bit final_hi_valid[CNT_COUNT];
  bit [15:0] final_hi[CNT_COUNT];

  // MEASUREMENT WINDOW
  // The counters are cleared once the backend has committed this share of
  // the stream, so that a measurement leaves out the warm-up.
  int unsigned window_start_pm;
  bit window_open;
  bit window_clear_due;  // the requester owes the CNT_CLEAR write
  longint unsigned window_cycle;
  int unsigned min_cgp_used_pct;  // CGP_USED against CGP_ISSUED
  int unsigned min_uc_pct;  // UOPS_UC against both micro-op counters
  bit cgp_used_bound;  // CGP_USED at most CGP_ISSUED, with neither cleared
  bit targets_checked;  // the closing reads ran and the targets were compared

  function new(wh_tb_options options, wh_tb_axi axi, wh_tb_regs regs);
    this.options = options;
    this.axi = axi;
    this.regs = regs;
    for (int unsigned n = 0; n < HISTORY; n++) begin
      irq_history[n] = 0;
      mispredict_history[n] = 0;
      uop_history[n] = 0;
    end
    mispredict_total = 0;
    uop_total = 0;
    void'($value$plusargs("window_start_pm=%d", window_start_pm));
    void'($value$plusargs("min_cgp_used_pct=%d", min_cgp_used_pct));
    void'($value$plusargs("min_uc_pct=%d", min_uc_pct));
    cgp_used_bound = $test$plusargs("cgp_used_bound");
    enter_reset(0);
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 20) $error("registers: cycle %0d: %s", cycle, text);
  endfunction

  // Targets read from the counters are printed past the cap of the register
  // checks, so that they are never hidden behind those.
  function void fail_target(string check, string text);
    errors++;
    $error("%s: cycle %0d: %s", check, cycle, text);
  endfunction

  // RESET
  function void enter_reset(longint unsigned now);
    regs.reset();
    fence_cycles.delete();
    irq_last = 0;
    pop_seen = 0;
    held_min = 0;
    forget_oldest();
    overflow_known = 0;
    dropped_min = 0;
    drops_seen = 0;
    bus_lines_seen.delete();
    record_list.delete();
    window_open = 0;
    window_clear_due = 0;
    reset_mispredicts = mispredict_total;
    reset_uops = uop_total;
    for (int unsigned n = 0; n < CNT_COUNT; n++) begin
      base_cycle[n] = now;
      since_reset[n] = 1;
      last_valid[n] = 0;
      final_valid[n] = 0;
      final_hi_valid[n] = 0;
    end
  endfunction

  function void forget_oldest();
    oldest_valid = 0;
    kind_known = 0;
    lo_known = 0;
    hi_known = 0;
    oldest_checked = 0;
  endfunction

  // The block is held in reset: err_irq comes from a flop reset with it.
  function void in_reset(longint unsigned now, bit err_irq);
    cycle = now;
    if (err_irq) fail("err_irq high during reset");
    irq_last = 0;
  endfunction

  // PORT EVENTS
  function void observe(longint unsigned now, longint unsigned port_cycle,
                        wh_tb_port_events_t events);
    int unsigned slot = int'(now % HISTORY);
    bit irq_enabled = regs.irq_enabled();
    cycle = now;

    // the block ignores the ports before cycle 3
    if (port_cycle >= 3) begin
      if (events.mispredict) mispredict_total++;
      uop_total += events.uops;
      if (events.fence_i) fence_cycles.push_back(now);
    end
    irq_history[slot] = events.err_irq;
    mispredict_history[slot] = mispredict_total;
    uop_history[slot] = uop_total;

    // The log is empty until events from cycle 2 are logged, and a record
    // leaves it only through a POP.
    if (events.err_irq && port_cycle <= 3) begin
      fail($sformatf("err_irq high in cycle %0d after reset", port_cycle));
    end
    if (events.err_irq && !irq_enabled) fail("err_irq high while IRQ_EN is clear");
    if (irq_last && !events.err_irq && irq_enabled && port_cycle > 3) begin
      if (pop_seen && pop_cycle + 1 == now) irq_falls++;
      else fail("err_irq fell with no POP in the cycle before");
    end
    irq_last = events.err_irq;

    if (window_start_pm != 0 && !window_open && events.positions > 0
        && 64'(events.position) * 1000 >= 64'(window_start_pm) * 64'(events.positions)) begin
      window_open = 1;
      window_clear_due = 1;
      window_cycle = now;
      axi.open_window();
      $display("registers: cycle %0d: measurement window opens at stream position %0d of %0d", now,
               events.position, events.positions);
    end
  endfunction

  function bit irq_at(longint unsigned when);
    return irq_history[int'(when%HISTORY)];
  endfunction

  function longint unsigned mispredicts_at(longint unsigned when);
    return mispredict_history[int'(when%HISTORY)];
  endfunction

  function longint unsigned uops_at(longint unsigned when);
    return uop_history[int'(when%HISTORY)];
  endfunction

  function void note_flip(bit [3:0] kinds, longint unsigned now);
    for (int unsigned kind = 1; kind < 4; kind++) begin
      if (kinds[kind] && !parity_flipped[kind]) begin
        parity_flipped[kind] = 1;
        parity_flip_cycle[kind] = now;
      end
    end
  endfunction

  // READS
  // setup: cycle in which the register was read. Returns ERR_STATUS.HELD
  // for a read of ERR_STATUS.
  function int unsigned read(bit [11:0] offset, bit [31:0] value, longint unsigned setup,
                             bit final_read);
    bit [11:0] address = wh_tb_regs::word(offset);
    bit [31:0] expected;
    if (wh_tb_regs::is_counter(address)) begin
      counter_read(wh_tb_regs::counter_index(address), address[2], value, setup, final_read);
      return 0;
    end
    case (address)
      REG_ID: expected = REG_ID_VALUE;
      REG_BUILD: expected = regs.build_value;
      REG_CTRL, REG_WD_LIMIT, REG_UC_ENTER, REG_PF_CAP, REG_THR_WINDOW, REG_THR_LEVEL,
          REG_CGP_LOOKAHEAD: begin
        expected = regs.setting(address);
      end
      REG_ERR_CMD, REG_CNT_CLEAR: expected = '0;
      REG_ERR_STATUS: return status_read(value, setup);
      REG_ERR_DROPPED: begin
        dropped_read(value);
        return 0;
      end
      REG_ERR_INFO: begin
        info_read(value, setup);
        return 0;
      end
      REG_ERR_ADDR_LO, REG_ERR_ADDR_HI: begin
        address_read(address == REG_ERR_ADDR_HI, value, setup);
        return 0;
      end
      default: expected = '0;
    endcase
    if (value != expected) begin
      fail($sformatf("%s read %h, expected %h", wh_tb_regs::name(address), value, expected));
    end
    return 0;
  endfunction

  // ERROR LOG READS
  function int unsigned status_read(bit [31:0] value, longint unsigned setup);
    int unsigned held = int'(value[2:0]);
    bit overflow = value[8];
    bit irq_expected;
    if ((value & ~32'h0000_0107) != 0)
      fail($sformatf("ERR_STATUS %h has reserved bits set", value));
    if (held > ERR_RECORDS) fail($sformatf("ERR_STATUS.HELD %0d above %0d", held, ERR_RECORDS));
    if (held < held_min) begin
      fail($sformatf("ERR_STATUS.HELD %0d, but %0d records stand since the last POP", held, held_min
           ));
    end
    if (overflow_known && !overflow)
      fail("ERR_STATUS.OVERFLOW clear with no CLEAR since it was seen");
    held_min = held;
    if (held != 0) oldest_valid = 1;
    if (overflow) begin
      overflow_known = 1;
      drops_seen = 1;
      if (dropped_min == 0) dropped_min = 1;
    end
    irq_expected = held != 0 && regs.irq_enabled();
    if (irq_at(setup) != irq_expected) begin
      fail($sformatf(
           "err_irq %0d in the cycle ERR_STATUS read %h (IRQ_EN %0d)",
           irq_at(
               setup
           ),
           value,
           regs.irq_enabled()
           ));
    end
    return held;
  endfunction

  function void dropped_read(bit [31:0] value);
    if (value < dropped_min) begin
      fail($sformatf("ERR_DROPPED %0d, below the %0d seen with no CLEAR since", value, dropped_min
           ));
    end
    dropped_min = value;
    if (value != 0) begin
      overflow_known = 1;
      drops_seen = 1;
    end
  endfunction

  function void info_read(bit [31:0] value, longint unsigned setup);
    bit [ 3:0] kind = value[3:0];
    bit [15:0] repeats = value[31:16];
    if (value[15:4] != 0) fail($sformatf("ERR_INFO %h has reserved bits set", value));
    if (kind == 0) begin
      if (value != 0) fail($sformatf("ERR_INFO %h: an empty log reads zero", value));
      if (oldest_valid || held_min != 0) fail("ERR_INFO reads an empty log, but a record stands");
      if (irq_at(setup)) fail("err_irq high in the cycle ERR_INFO read an empty log");
      return;
    end
    if (kind > 4'd7) fail($sformatf("ERR_INFO.KIND %0d is not a record kind", kind));
    if (irq_at(setup) != regs.irq_enabled()) begin
      fail($sformatf(
           "err_irq %0d in the cycle ERR_INFO read a record (IRQ_EN %0d)",
           irq_at(
               setup
           ),
           regs.irq_enabled()
           ));
    end
    if (held_min == 0) held_min = 1;
    if (oldest_valid && kind_known) begin
      if (kind != oldest_kind) begin
        fail($sformatf("oldest record changed from kind %0d to %0d with no POP", oldest_kind, kind
             ));
      end
      if (repeats < oldest_repeats) begin
        fail($sformatf("REPEATS of the oldest record fell from %0d to %0d", oldest_repeats, repeats
             ));
      end
    end
    oldest_valid = 1;
    kind_known = 1;
    oldest_kind = kind;
    oldest_repeats = repeats;
    check_record(setup);
  endfunction

  function void address_read(bit high, bit [31:0] value, longint unsigned setup);
    string name = high ? "ERR_ADDR_HI" : "ERR_ADDR_LO";
    if (high && value[31:16] != 0) fail($sformatf("ERR_ADDR_HI %h has reserved bits set", value));
    if (value != 0) begin
      oldest_valid = 1;
      if (held_min == 0) held_min = 1;
    end
    if (!oldest_valid) return;
    if (high ? hi_known : lo_known) begin
      if (value != (high ? 32'(oldest_hi) : oldest_lo)) begin
        fail($sformatf("%s of the oldest record changed to %h with no POP", name, value));
      end
    end
    if (high) begin
      hi_known  = 1;
      oldest_hi = value[15:0];
    end else begin
      lo_known  = 1;
      oldest_lo = value;
    end
    check_record(setup);
  endfunction

  // A record may stand only for a fault the test planted. The address of a
  // bus error is checked in bare translation, where the line address is the
  // same virtual and physical.
  function void check_record(longint unsigned setup);
    bit [PA_W-1:0] address;
    line_index_t line;
    if (oldest_checked || !kind_known || !lo_known || !hi_known) return;
    oldest_checked = 1;
    address = {oldest_hi, oldest_lo};
    line = address[PA_W-1:LINE_OFF_W];
    records++;
    kinds_seen[oldest_kind]++;
    record_list.push_back('{kind: oldest_kind, address: address, repeats: oldest_repeats,
                          cycle: setup});
    if (options.verbose != 0) begin
      $display("registers: cycle %0d: record kind %0d address %h repeats %0d", cycle, oldest_kind,
               address, oldest_repeats);
    end
    case (oldest_kind)
      ERR_IC_TAG_PARITY, ERR_IC_DATA_PARITY, ERR_UC_PARITY: begin
        if (!parity_flipped[oldest_kind] || parity_flip_cycle[oldest_kind] + 2 > setup) begin
          fail($sformatf(
               "record kind %0d at %h, but no such parity fault was planted", oldest_kind, address
               ));
        end
      end
      ERR_DEMAND_BUS, ERR_PREFETCH_BUS: begin
        if (!options.translated() && !axi.error_fill_before(address, setup - 2)) begin
          fail($sformatf(
               "bus-error record kind %0d at %h, but no fill of that line had an error",
               oldest_kind,
               address
               ));
        end
        if (!bus_lines_seen.exists(line)) bus_lines_seen[line] = '0;
        bus_lines_seen[line][oldest_kind] = 1;
      end
      default: ;
    endcase
  endfunction

  // COUNTER READS
  // A counter takes at most the width of its perf field per cycle. Events
  // from two cycles before the read on are not yet visible.
  function void counter_read(int unsigned n, bit high, bit [31:0] value, longint unsigned setup,
                             bit final_read);
    longint unsigned span = setup > base_cycle[n] + 1 ? setup - 1 - base_cycle[n] : 0;
    longint unsigned bound = span * ((n == CNT_UOPS_IC || n == CNT_UOPS_UC) ? 15 :
                                     n == CNT_PF_DROPPED ? 7 : n == CNT_DEMAND_MISSES ? 2 : 1);
    longint unsigned mispredicts = mispredicts_at(setup - 2) - reset_mispredicts;
    longint unsigned uops_needed = uops_at(setup - 2) - reset_uops;
    string name = $sformatf("CNT_%0d_%s", n, high ? "HI" : "LO");
    int unsigned other;
    if (high) begin
      if (bound < 64'h1_0000_0000 && value != 0) begin
        fail($sformatf("%s read %h, but bits 47:32 of the counter were never set", name, value));
      end
      if (final_read) begin
        final_hi_valid[n] = 1;
        final_hi[n] = value[15:0];
      end
      return;
    end
    if (64'(value) > bound) begin
      fail($sformatf("%s read %0d, more events than %0d cycles allow", name, value, span));
    end
    if (last_valid[n] && value < last_value[n] && bound < 64'h1_0000_0000) begin
      fail($sformatf("%s fell from %0d to %0d with no clear", name, last_value[n], value));
    end

    // the mispredict counter counts RD_MISPREDICT redirects
    if (n == CNT_MISPREDICTS && since_reset[n]) begin
      if (64'(value) > mispredicts) begin
        fail($sformatf("%s read %0d, but the backend sent %0d mispredicts", name, value, mispredicts
             ));
      end
      if (final_read) begin
        mispredicts_checked = 1;
        if (64'(value) != mispredicts) begin
          fail($sformatf(
               "%s read %0d at the end of the test, but the backend sent %0d mispredicts",
               name,
               value,
               mispredicts
               ));
        end
      end
    end

    // every micro-op taken was written into the queue by one of the paths
    other = n == CNT_UOPS_IC ? CNT_UOPS_UC : CNT_UOPS_IC;
    if ((n == CNT_UOPS_IC || n == CNT_UOPS_UC) && since_reset[n] && since_reset[other]
        && last_valid[other]) begin
      if (64'(value) + 64'(last_value[other]) < last_uops_needed[other]) begin
        fail($sformatf(
             "UOPS_IC and UOPS_UC read %0d and %0d, but %0d micro-ops were taken",
             n == 1 ? value : last_value[other],
             n == 1 ? last_value[other] : value,
             last_uops_needed[other]
             ));
      end
    end
    last_valid[n] = 1;
    last_value[n] = value;
    last_uops_needed[n] = uops_needed;
    if (final_read) begin
      final_valid[n] = 1;
      final_value[n] = value;
    end
  endfunction

  // WRITES
  // access: cycle of the access phase, at whose end the write acts.
  function void write(bit [11:0] offset, bit [31:0] data, bit [3:0] strb, longint unsigned access);
    bit [11:0] address = wh_tb_regs::word(offset);
    bit [31:0] value = wh_tb_regs::lanes('0, data, strb);
    case (address)
      REG_ERR_CMD: begin
        if (value[ERR_CMD_POP]) begin
          pops++;
          pop_seen  = 1;
          pop_cycle = access;
          if (held_min != 0) held_min--;
          forget_oldest();
        end
        if (value[ERR_CMD_CLEAR]) begin
          overflow_known = 0;
          dropped_min = 0;
        end
      end
      REG_CNT_CLEAR: begin
        for (int unsigned n = 0; n < CNT_COUNT; n++) begin
          if (value[n]) begin
            base_cycle[n]  = access;
            since_reset[n] = 0;
            last_valid[n]  = 0;
          end
        end
      end
      default: regs.write(address, data, strb);
    endcase
  endfunction

  // END OF TEST
  // close: cycle in which the closing reads began, long after the last
  // planted error that must be logged. drained: the log was emptied then.
  function void final_check(longint unsigned close, bit drained, bit popped, string expected_kinds,
                            bit expect_irq_fall);
    int unsigned missing = 0;
    if (!popped || options.translated()) begin
      // nothing to compare: records were not taken out, or addresses are not checked
    end else if (drops_seen) begin
      $display("registers: events were dropped, so the logging of every bus error is not checked");
    end else if (!drained) begin
      fail("the log did not empty at the end of the test");
    end else begin
      bit reported[line_index_t];
      foreach (axi.error_fill_list[i]) begin
        wh_tb_axi::error_fill_t fill = axi.error_fill_list[i];
        if (fill.beat_cycle >= close || fenced(fill) || reported.exists(fill.line)) continue;
        if (!bus_lines_seen.exists(fill.line)) begin
          reported[fill.line] = 1;
          if (++missing <= 10) begin
            fail($sformatf(
                 "the bus error of the fill of line %h in cycle %0d was not logged",
                 PA_W'(fill.line) << LINE_OFF_W,
                 fill.beat_cycle
                 ));
          end
        end
      end
      foreach (axi.fault_commits[line]) begin
        if (!bus_lines_seen.exists(line) || !bus_lines_seen[line][ERR_DEMAND_BUS]) begin
          fail($sformatf(
               "an access fault from the bus error of line %h committed in cycle %0d, with no DEMAND_BUS record of the line",
               PA_W'(line) << LINE_OFF_W,
               axi.fault_commits[line]
               ));
        end
      end
    end
    check_expected_kinds(expected_kinds);
    if (expect_irq_fall && irq_falls == 0) fail("err_irq never fell after a POP");
    check_window_targets();
  endfunction

  // CLOSING VALUES
  // For other checks at the end of a run: the counters and records that the
  // closing reads took over APB. A counter reads as not valid when its
  // closing read did not complete.
  function bit closing_counter(int unsigned n, output longint unsigned value);
    value = 0;
    if (n >= CNT_COUNT || !final_valid[n] || !final_hi_valid[n]) return 0;
    value = {16'(final_hi[n]), final_value[n]};
    return 1;
  endfunction

  function void closing_records(ref wh_tb_err_record_t list[$]);
    list = record_list;
  endfunction

  // TARGETS OVER THE MEASUREMENT WINDOW
  function void check_window_targets();
    longint unsigned issued, used, from_ic, from_uc;
    bit have;
    targets_checked = 1;
    if (window_start_pm != 0 && !window_open) fail("the measurement window never opened");
    if (min_cgp_used_pct != 0) begin
      have = closing_counter(CNT_CGP_ISSUED, issued) && closing_counter(CNT_CGP_USED, used);
      if (!have) begin
        fail_target("prefetch-use", "CGP_ISSUED and CGP_USED were not read at the end");
      end else if (issued == 0) begin
        fail_target(
            "prefetch-use", $sformatf(
            "no call-graph prefetch was issued, so at least %0d%% used is not met", min_cgp_used_pct
            ));
      end else begin
        $display("measure: cgp_used_pct %0.2f", 100.0 * real'(used) / real'(issued));
        if (used * 100 < issued * 64'(min_cgp_used_pct)) begin
          fail_target(
              "prefetch-use", $sformatf(
              "%0d of %0d call-graph prefetches used, below %0d%%", used, issued, min_cgp_used_pct
              ));
        end
      end
    end
    // A call-graph fill is used at most once: its first demand hit clears the
    // line's call-graph bit, and a demand merge makes it a demand fill.
    if (cgp_used_bound) begin
      have = closing_counter(CNT_CGP_ISSUED, issued) && closing_counter(CNT_CGP_USED, used);
      if (!have) begin
        fail("CGP_ISSUED and CGP_USED were not read at the end");
      end else if (!since_reset[CNT_CGP_ISSUED] || !since_reset[CNT_CGP_USED]) begin
        fail("CGP_USED is bounded by CGP_ISSUED only when neither was cleared");
      end else begin
        $display("measure: cgp_issued_total %0d", issued);
        $display("measure: cgp_used_total %0d", used);
        if (used > issued) begin
          fail($sformatf("CGP_USED %0d is above CGP_ISSUED %0d", used, issued));
        end
      end
    end
    if (options.watchdog_max >= 0) check_watchdog();
    if (min_uc_pct != 0) begin
      have = closing_counter(CNT_UOPS_IC, from_ic) && closing_counter(CNT_UOPS_UC, from_uc);
      if (!have) begin
        fail_target("uc-share", "UOPS_IC and UOPS_UC were not read at the end");
      end else if (from_ic + from_uc == 0) begin
        fail_target("uc-share", "no micro-op was counted in the measurement window");
      end else begin
        $display("measure: uc_share_pct %0.2f", 100.0 * real'(from_uc) / real'(from_ic + from_uc));
        if (from_uc * 100 < (from_ic + from_uc) * 64'(min_uc_pct)) begin
          fail_target("uc-share", $sformatf(
                      "%0d of %0d micro-ops came from the micro-op cache, below %0d%%",
                      from_uc,
                      from_ic + from_uc,
                      min_uc_pct
                      ));
        end
      end
    end
  endfunction

  // WATCHDOG RESTARTS
  // The counter must be read at the end and never cleared, so that it holds
  // every restart of the run.
  function void check_watchdog();
    longint unsigned restarts;
    if (!closing_counter(CNT_WATCHDOG, restarts)) begin
      fail_target("registers", "WATCHDOG was not read at the end");
    end else if (!since_reset[CNT_WATCHDOG]) begin
      fail_target("registers", "WATCHDOG was cleared during the run, so it cannot be compared");
    end else begin
      $display("measure: watchdog_restarts %0d", restarts);
      if (restarts > 64'(options.watchdog_max)) begin
        fail_target("registers", $sformatf(
                    "WATCHDOG read %0d restarts, at most %0d allowed", restarts,
                    options.watchdog_max));
      end
    end
  endfunction

  // A fill in flight across a FENCE.I is not cached, and whether it is logged is left open.
  function bit fenced(wh_tb_axi::error_fill_t fill);
    foreach (fence_cycles[i]) begin
      if (fence_cycles[i] >= fill.request_cycle && fence_cycles[i] <= fill.beat_cycle) return 1;
    end
    return 0;
  endfunction

  function void check_expected_kinds(string list);
    string names[$];
    wh_tb_split(list, names);
    foreach (names[i]) begin
      int unsigned count;
      case (names[i])
        "ic_tag_parity": count = kinds_seen[ERR_IC_TAG_PARITY];
        "ic_data_parity": count = kinds_seen[ERR_IC_DATA_PARITY];
        "uc_parity": count = kinds_seen[ERR_UC_PARITY];
        "demand_bus": count = kinds_seen[ERR_DEMAND_BUS];
        "prefetch_bus": count = kinds_seen[ERR_PREFETCH_BUS];
        "bus": count = kinds_seen[ERR_DEMAND_BUS] + kinds_seen[ERR_PREFETCH_BUS];
        "shadow_mismatch": count = kinds_seen[ERR_SHADOW_MISMATCH];
        "watchdog": count = kinds_seen[ERR_WATCHDOG];
        default: begin
          fail($sformatf("unknown record kind %s in +apb_expect", names[i]));
          count = 1;
        end
      endcase
      if (count == 0) fail($sformatf("no %s record was read from the log", names[i]));
    end
  endfunction

  function void report();
    $display("measure: err_records %0d", records);
    for (int unsigned kind = 1; kind < 8; kind++) begin
      if (kinds_seen[kind] != 0) begin
        $display("measure: err_kind_%s %0d", kind_name(kind), kinds_seen[kind]);
      end
    end
    $display("measure: err_pops %0d", pops);
    $display("measure: err_irq_falls %0d", irq_falls);
    $display("measure: err_drops_seen %0d", drops_seen);
    for (int unsigned n = 0; n < CNT_COUNT; n++) begin
      if (final_valid[n]) $display("measure: cnt_%s %0d", counter_name(n), final_value[n]);
    end
    $display("measure: backend_mispredict_redirects %0d", mispredict_total - reset_mispredicts);

    // A run that stops on its errors skips the closing reads, so its targets
    // fail as not measured rather than pass unseen.
    if (!targets_checked && min_cgp_used_pct != 0) begin
      fail_target("prefetch-use", "not measured, because the closing register reads did not run");
    end
    if (!targets_checked && options.watchdog_max >= 0) begin
      fail_target("registers", "WATCHDOG not read, because the closing register reads did not run");
    end
    if (!targets_checked && min_uc_pct != 0) begin
      fail_target("uc-share", "not measured, because the closing register reads did not run");
    end
  endfunction

  static function string kind_name(int unsigned kind);
    case (kind)
      ERR_IC_TAG_PARITY: return "ic_tag_parity";
      ERR_IC_DATA_PARITY: return "ic_data_parity";
      ERR_UC_PARITY: return "uc_parity";
      ERR_DEMAND_BUS: return "demand_bus";
      ERR_PREFETCH_BUS: return "prefetch_bus";
      ERR_SHADOW_MISMATCH: return "shadow_mismatch";
      ERR_WATCHDOG: return "watchdog";
      default: return $sformatf("kind%0d", kind);
    endcase
  endfunction

  static function string counter_name(int unsigned n);
    case (n)
      0: return "blocks";
      1: return "uops_ic";
      2: return "uops_uc";
      3: return "demand_misses";
      4: return "pf_issued";
      5: return "pf_used";
      6: return "pf_dropped";
      7: return "mispredicts";
      8: return "shadow_mismatches";
      9: return "watchdog";
      10: return "cgp_issued";
      11: return "cgp_used";
      default: return $sformatf("counter%0d", n);
    endcase
  endfunction
endclass
