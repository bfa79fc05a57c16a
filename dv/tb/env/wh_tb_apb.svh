// APB4 requester for the register block: random reads of the whole map,
// writes of the settings the test allows, draining of the error log, and
// the closing reads of the counters.
class wh_tb_apb;
  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS,
    APB_PAUSE
  } phase_e;

  typedef enum int {
    USE_RANDOM,
    USE_INIT,
    USE_DRAIN,
    USE_FINAL,
    USE_SAMPLE
  } use_e;

  typedef struct {
    bit pause;
    int unsigned cycles;
    bit write;
    bit [11:0] offset;
    bit [31:0] data;
    bit [3:0] strb;
    bit [2:0] prot;
    use_e purpose;
  } op_t;

  localparam int unsigned DRAIN_ROUNDS = 8;
  localparam int unsigned CLOSE_DRAIN_ROUNDS = 64;
  localparam int unsigned ACCESS_TIMEOUT = 1000;

  wh_tb_options options;
  wh_tb_random random;
  wh_tb_axi axi;
  wh_tb_regs regs;
  wh_tb_reg_check check;

  // WRITES THE TEST ALLOWS
  bit write_same;  // a setting with the value it holds
  bit write_ctrl;
  bit write_irq_en;
  bit write_wd_limit;
  bit write_uc_enter;
  bit write_pf_cap;
  bit write_throttle;
  bit write_lookahead;
  bit err_pop;
  bit err_clear;
  bit cnt_clear;
  op_t init_ops[$];

  // CALL-GRAPH PREFETCH CLEARED IN TRAFFIC
  // CGP_ISSUED is read 1,000 cycles before the CTRL write, just before it,
  // and a settling time after it, and must not move from there to the end.
  localparam int unsigned CGP_OFF_LEAD = 1000;
  longint unsigned cgp_off_at;  // port cycle of the write, 0 for none
  int unsigned cgp_off_settle;
  longint unsigned cgp_samples[$];

  // ACCESS IN PROGRESS
  phase_e phase;
  wh_apb_req_t req;
  op_t current;
  op_t ops[$];
  longint unsigned setup_port_cycle;  // cycle after reset of the setup phase
  int unsigned wait_cycles;
  bit wait_reported;
  int unsigned pause_left;
  int unsigned drain_rounds;

  longint unsigned cycle;
  longint unsigned port_cycle;
  bit in_reset;
  bit closing;
  bit closed;
  bit close_drained;
  longint unsigned close_cycle;

  int unsigned errors;
  longint unsigned accesses;
  longint unsigned slave_errors;

  function new(wh_tb_options options, wh_tb_random random, wh_tb_axi axi);
    this.options = options;
    this.random = random;
    this.axi = axi;
    in_reset = 0;
    cgp_off_at = 0;
    cgp_off_settle = 64;
    void'($value$plusargs("cgp_off_at=%d", cgp_off_at));
    void'($value$plusargs("cgp_off_settle=%d", cgp_off_settle));
    read_permissions();
    reset();
  endfunction

  function void configure(wh_cfg_t cfg);
    regs  = new(cfg);
    check = new(options, axi, regs);
    read_init();
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 20) $error("apb: cycle %0d: %s", cycle, text);
  endfunction

  function int unsigned total_errors();
    return errors + (check == null ? 0 : check.errors);
  endfunction

  // Drops the access in progress; the system is about to be reset.
  function void reset();
    phase = APB_IDLE;
    req   = '0;
    ops.delete();
    wait_cycles = 0;
    pause_left  = 0;
  endfunction

  // PLUSARGS
  function void read_permissions();
    string names[$];
    wh_tb_split(options.apb_write, names);
    foreach (names[i]) begin
      case (names[i])
        "same": write_same = 1;
        "ctrl": write_ctrl = 1;
        "irq_en": write_irq_en = 1;
        "wd_limit": write_wd_limit = 1;
        "uc_enter": write_uc_enter = 1;
        "pf_cap": write_pf_cap = 1;
        "throttle": write_throttle = 1;
        "lookahead": write_lookahead = 1;
        "err_pop": err_pop = 1;
        "err_clear": err_clear = 1;
        "cnt_clear": cnt_clear = 1;
        "none": ;
        default: fail($sformatf("unknown write class %s in +apb_write", names[i]));
      endcase
    end
  endfunction

  // Writes made after every reset, "name:value" with a hex or decimal value.
  function void read_init();
    string items[$];
    wh_tb_split(options.apb_init, items);
    foreach (items[i]) begin
      int colon = -1;
      string name;
      string text;
      bit [31:0] value;
      bit [11:0] offset;
      op_t op;
      for (int c = 0; c < items[i].len(); c++) if (items[i][c] == ":") colon = c;
      if (colon <= 0) begin
        fail($sformatf("+apb_init item %s is not name:value", items[i]));
        continue;
      end
      name = items[i].substr(0, colon - 1);
      text = items[i].substr(colon + 1, items[i].len() - 1);
      if (text.len() > 2 && text.substr(0, 1) == "0x")
        value = text.substr(2, text.len() - 1).atohex();
      else value = text.atoi();
      if (!wh_tb_regs::lookup(name, offset)) begin
        fail($sformatf("+apb_init names no setting: %s", name));
        continue;
      end
      op = blank(USE_INIT);
      op.write = 1;
      op.offset = offset;
      op.data = value;
      op.strb = 4'hf;
      init_ops.push_back(op);
    end
  endfunction

  // ONE CYCLE
  // port_cycle numbers the cycles from the rise of rst_n, as the interface
  // does. The response and the events are those of the cycle that ends now.
  function void step(longint unsigned now, bit rst_n, longint unsigned port_cycle, wh_apb_rsp_t rsp,
                     wh_tb_port_events_t events);
    cycle = now;
    this.port_cycle = port_cycle;
    if (!rst_n) begin
      if (rsp.pready) fail("PREADY during reset");
      check.in_reset(now, events.err_irq);
      if (!in_reset) begin
        reset();
        check.enter_reset(now);
        foreach (init_ops[i]) ops.push_back(init_ops[i]);
      end
      in_reset = 1;
      return;
    end
    in_reset = 0;
    check.observe(now, port_cycle, events);
    if (cgp_off_at != 0) cgp_off_step();

    case (phase)
      APB_SETUP: begin
        phase = APB_ACCESS;
        req.penable = 1;
      end
      APB_ACCESS: access_cycle(rsp);
      APB_PAUSE: begin
        if (pause_left != 0) pause_left--;
        if (pause_left == 0) phase = APB_IDLE;
      end
      default: ;
    endcase
    if (phase == APB_IDLE) next_op(events.err_irq);
  endfunction

  // An access phase that stands when the ports open in cycle 3 is decoded
  // then and ends in cycle 4; later ones end without a wait state.
  function void access_cycle(wh_apb_rsp_t rsp);
    longint unsigned due = setup_port_cycle + 1 > 4 ? setup_port_cycle + 1 : 4;
    if (rsp.pready) begin
      if (port_cycle != due) begin
        fail($sformatf(
             "%s %s with setup in cycle %0d after reset ended in cycle %0d, expected %0d",
             current.write ? "write of" : "read of",
             wh_tb_regs::name(
                 current.offset
             ),
             setup_port_cycle,
             port_cycle,
             due
             ));
      end
      complete(rsp);
      phase = APB_IDLE;
      req   = '0;
      return;
    end
    if (port_cycle >= due && !wait_reported) begin
      wait_reported = 1;
      fail($sformatf("wait state on the access to %s", wh_tb_regs::name(current.offset)));
    end
    if (++wait_cycles > ACCESS_TIMEOUT) begin
      fail($sformatf("access to %s never completed", wh_tb_regs::name(current.offset)));
      phase = APB_IDLE;
      req   = '0;
    end
  endfunction

  // The access phase ends in this cycle; its setup phase, where the read was
  // taken, is the cycle before.
  function void complete(wh_apb_rsp_t rsp);
    wh_tb_reg_access_e access = wh_tb_regs::access (current.offset);
    bit expect_error = access == REG_UNMAPPED || (current.write && access == REG_READ_ONLY);
    int unsigned held;
    accesses++;
    if (options.verbose > 1) begin
      $display("apb: cycle %0d: %s %s data %h strb %b -> %h%s", cycle,
               current.write ? "write" : "read", wh_tb_regs::name(current.offset), current.data,
               current.strb, rsp.prdata, rsp.pslverr ? " PSLVERR" : "");
    end
    if (rsp.pslverr != expect_error) begin
      fail($sformatf(
           "%s %s ended %s PSLVERR",
           current.write ? "write of" : "read of",
           wh_tb_regs::name(
               current.offset
           ),
           rsp.pslverr ? "with" : "without"
           ));
    end
    if (rsp.pslverr) slave_errors++;
    if (current.write) begin
      if (!expect_error) check.write(current.offset, current.data, current.strb, cycle);
      return;
    end
    if (expect_error) begin
      if (rsp.prdata != 0) begin
        fail($sformatf(
             "read of %s returned %h with PSLVERR", wh_tb_regs::name(current.offset), rsp.prdata));
      end
      return;
    end
    held = check.read(current.offset, rsp.prdata, cycle - 1, current.purpose == USE_FINAL);
    if (current.purpose == USE_SAMPLE) cgp_samples.push_back(64'(rsp.prdata));
    if (current.purpose == USE_DRAIN && wh_tb_regs::word(current.offset) == REG_ERR_STATUS) begin
      continue_drain(held);
    end
  endfunction

  // The reads go ahead of anything queued, and the write follows the
  // second read at once.
  function void cgp_off_step();
    op_t op = blank(USE_SAMPLE);
    op.offset = REG_CNT_BASE + 12'(8 * CNT_CGP_ISSUED);
    op.strb   = '0;
    if (port_cycle + CGP_OFF_LEAD == cgp_off_at) ops.push_front(op);
    if (port_cycle == cgp_off_at) begin
      op_t write = blank(USE_INIT);
      write.write  = 1;
      write.offset = REG_CTRL;
      write.data   = 32'(regs.ctrl) & ~(32'd1 << CTRL_CGP_EN);
      write.strb   = 4'hf;
      ops.push_front(write);
      ops.push_front(op);
    end
    if (port_cycle == cgp_off_at + cgp_off_settle) ops.push_front(op);
  endfunction

  function void cgp_off_check();
    longint unsigned issued;
    if (cgp_off_at == 0) return;
    if (cgp_samples.size() != 3) begin
      fail($sformatf(
           "%0d of the 3 CGP_ISSUED reads around the CGP_EN write completed", cgp_samples.size()));
      return;
    end
    if (!check.closing_counter(CNT_CGP_ISSUED, issued)) begin
      fail("CGP_ISSUED was not read at the end");
      return;
    end
    $display("measure: cgp_issued_before_off %0d", cgp_samples[1] - cgp_samples[0]);
    $display("measure: cgp_issued_settling %0d", cgp_samples[2] - cgp_samples[1]);
    $display("measure: cgp_issued_after_off %0d", issued - cgp_samples[2]);
    // The disable must meet a walk in progress, or the run shows nothing.
    if (cgp_samples[1] <= cgp_samples[0]) begin
      errors++;
      $error("case: cycle %0d: no call-graph fill in the %0d cycles before CGP_EN was cleared",
             cycle, CGP_OFF_LEAD);
    end
    if (issued != cgp_samples[2]) begin
      fail($sformatf(
           "%0d call-graph fills sent on AR from %0d cycles after CGP_EN was cleared",
           issued - cgp_samples[2],
           cgp_off_settle
           ));
    end
  endfunction

  // SEQUENCES
  function op_t blank(use_e purpose);
    op_t op;
    op.pause = 0;
    op.cycles = 0;
    op.write = 0;
    op.offset = '0;
    op.data = '0;
    op.strb = '0;
    op.prot = '0;
    op.purpose = purpose;
    return op;
  endfunction

  function void start(op_t op);
    current = op;
    if (op.pause) begin
      phase = APB_PAUSE;
      pause_left = op.cycles;
      return;
    end
    phase = APB_SETUP;
    setup_port_cycle = in_reset ? 0 : port_cycle + 1;
    wait_cycles = 0;
    wait_reported = 0;
    req = '0;
    req.psel = 1;
    req.pwrite = op.write;
    req.paddr = op.offset;
    req.pwdata = op.data;
    req.pstrb = op.strb;
    req.pprot = op.prot;
  endfunction

  function void next_op(bit err_irq);
    if (check.window_clear_due) begin
      op_t clear = blank(USE_INIT);
      check.window_clear_due = 0;
      clear.write = 1;
      clear.offset = REG_CNT_CLEAR;
      clear.data = 32'((1 << CNT_COUNT) - 1);
      clear.strb = 4'hf;
      ops.push_front(clear);
    end
    if (ops.size() == 0 && !closing) begin
      if (err_pop && err_irq && random.percent(options.apb_irq_pct)) begin
        add_drain();
      end else if (random.per_mille(options.apb_pm)) begin
        add_random();
      end
    end
    if (ops.size() != 0) begin
      start(ops.pop_front());
    end else if (closing && !closed) begin
      closed = 1;
      check.final_check(close_cycle, close_drained, err_pop, options.apb_expect,
                        options.apb_expect_irq_fall);
      cgp_off_check();
    end
  endfunction

  // An access in the first cycle after rst_n rises, which stands until the
  // ports open.
  function void poke();
    if (phase != APB_IDLE) return;
    if (ops.size() == 0) add_random();
    start(ops.pop_front());
  endfunction

  function void add_read(bit [11:0] offset, use_e purpose);
    op_t op = blank(purpose);
    op.offset = offset | 12'(random.below(4));
    op.strb   = 4'(random.below(16));
    op.prot   = 3'(random.below(8));
    ops.push_back(op);
  endfunction

  function void add_write(bit [11:0] offset, bit [31:0] data, bit [3:0] strb, use_e purpose);
    op_t op = blank(purpose);
    op.write  = 1;
    op.offset = offset | 12'(random.below(4));
    op.data   = data;
    op.strb   = strb;
    op.prot   = 3'(random.below(8));
    ops.push_back(op);
  endfunction

  function bit [3:0] random_strobe();
    return random.percent(75) ? 4'hf : 4'(random.below(16));
  endfunction

  // Read ERR_STATUS; while records stand, read the oldest and pop it.
  function void add_drain();
    drain_rounds = 0;
    add_read(REG_ERR_STATUS, USE_DRAIN);
  endfunction

  function void continue_drain(int unsigned held);
    op_t round[$];
    if (held == 0) begin
      if (closing) close_drained = 1;
      return;
    end
    if (drain_rounds >= (closing ? CLOSE_DRAIN_ROUNDS : DRAIN_ROUNDS)) return;
    drain_rounds++;

    // the round goes in front of what is queued
    begin
      op_t queued[$] = ops;
      ops.delete();
      add_read(REG_ERR_INFO, USE_DRAIN);
      add_read(REG_ERR_ADDR_LO, USE_DRAIN);
      add_read(REG_ERR_ADDR_HI, USE_DRAIN);
      if (err_pop) begin
        bit [31:0] command = random.next();
        command[ERR_CMD_POP]   = 1;
        command[ERR_CMD_CLEAR] = err_clear && random.percent(20);
        add_write(REG_ERR_CMD, command, 4'b0001 | 4'(random.below(16)), USE_DRAIN);
        add_read(REG_ERR_STATUS, USE_DRAIN);
      end
      round = ops;
      ops   = {round, queued};
    end
  endfunction

  // The closing reads: drain the log once the last errors are in, then read
  // every counter and the log state.
  function void close();
    op_t pause = blank(USE_FINAL);
    if (closing) return;
    closing = 1;
    close_cycle = cycle;
    pause.pause = 1;
    pause.cycles = options.apb_close_wait;
    ops.push_back(pause);
    add_drain();
    for (int unsigned n = 0; n < CNT_COUNT; n++) begin
      add_read(REG_CNT_BASE + 12'(8 * n), USE_FINAL);
      add_read(REG_CNT_BASE + 12'(8 * n + 4), USE_FINAL);
    end
    add_read(REG_ERR_STATUS, USE_FINAL);
    add_read(REG_ERR_DROPPED, USE_FINAL);
  endfunction

  // RANDOM ACCESSES
  function void add_random();
    int unsigned pick = random.below(100);
    if (pick < 30) begin
      add_read(mapped_offset(), USE_RANDOM);
    end else if (pick < 38) begin
      add_read(unmapped_offset(), USE_RANDOM);
    end else if (pick < 48) begin
      // changes nothing, and ends with PSLVERR
      add_write(random.percent(50) ? read_only_offset() : unmapped_offset(), random.next(),
                random_strobe(), USE_RANDOM);
    end else if (pick < 62) begin
      add_setting_write();
    end else if (pick < 74) begin
      int unsigned n = random.below(CNT_COUNT);
      add_read(REG_CNT_BASE + 12'(8 * n), USE_RANDOM);
      add_read(REG_CNT_BASE + 12'(8 * n + 4), USE_RANDOM);
    end else if (pick < 86) begin
      if (err_pop) add_drain();
      else add_read(REG_ERR_STATUS, USE_RANDOM);
    end else if (pick < 93) begin
      if (cnt_clear) add_write(REG_CNT_CLEAR, random.next(), random_strobe(), USE_RANDOM);
      else add_read(REG_CNT_CLEAR, USE_RANDOM);
    end else begin
      if (err_clear) begin
        bit [31:0] command = random.next();
        command[ERR_CMD_POP]   = 0;
        command[ERR_CMD_CLEAR] = 1;
        add_write(REG_ERR_CMD, command, random_strobe(), USE_RANDOM);
      end else begin
        add_read(REG_ERR_CMD, USE_RANDOM);
      end
    end
  endfunction

  function bit [11:0] mapped_offset();
    bit [11:0] named[$] = '{
        REG_ID,
        REG_BUILD,
        REG_CTRL,
        REG_WD_LIMIT,
        REG_UC_ENTER,
        REG_PF_CAP,
        REG_THR_WINDOW,
        REG_THR_LEVEL,
        REG_CGP_LOOKAHEAD,
        REG_ERR_STATUS,
        REG_ERR_CMD,
        REG_ERR_DROPPED,
        REG_ERR_INFO,
        REG_ERR_ADDR_LO,
        REG_ERR_ADDR_HI,
        REG_CNT_CLEAR
    };
    if (random.percent(30)) return REG_CNT_BASE + 12'(4 * random.below(2 * CNT_COUNT));
    return named[random.below(named.size())];
  endfunction

  function bit [11:0] read_only_offset();
    bit [11:0] named[$] = '{
        REG_ID,
        REG_BUILD,
        REG_ERR_STATUS,
        REG_ERR_DROPPED,
        REG_ERR_INFO,
        REG_ERR_ADDR_LO,
        REG_ERR_ADDR_HI
    };
    if (random.percent(40)) return REG_CNT_BASE + 12'(4 * random.below(2 * CNT_COUNT));
    return named[random.below(named.size())];
  endfunction

  // Mostly next to the map, where a loose decode would show.
  function bit [11:0] unmapped_offset();
    bit [11:0] offset;
    for (int unsigned tries = 0; tries < 64; tries++) begin
      offset = random.percent(70) ? 12'(random.below(12'h180)) : 12'(random.next());
      offset = wh_tb_regs::word(offset);
      if (wh_tb_regs::access (offset) == REG_UNMAPPED) return offset;
    end
    return 12'hffc;
  endfunction

  function void add_setting_write();
    bit [11:0] offset;
    bit [31:0] data;
    int unsigned classes[$];
    if (write_same) classes.push_back(0);
    if (write_ctrl) classes.push_back(1);
    if (write_irq_en) classes.push_back(2);
    if (write_wd_limit) classes.push_back(3);
    if (write_uc_enter) classes.push_back(4);
    if (write_pf_cap) classes.push_back(5);
    if (write_throttle) classes.push_back(6);
    if (write_lookahead) classes.push_back(7);
    if (classes.size() == 0) begin
      add_read(mapped_offset(), USE_RANDOM);
      return;
    end
    data = random.next();
    case (classes[random.below(
        classes.size()
    )])
      0: begin
        bit [11:0] settings[$] = '{
            REG_CTRL,
            REG_WD_LIMIT,
            REG_UC_ENTER,
            REG_PF_CAP,
            REG_THR_WINDOW,
            REG_THR_LEVEL,
            REG_CGP_LOOKAHEAD
        };
        bit [31:0] held;
        offset = settings[random.below(settings.size())];
        held   = regs.setting(offset);
        // reserved bits take random values; they are ignored
        case (offset)
          REG_CTRL: data[8:0] = held[8:0];
          REG_PF_CAP: data[7:0] = held[7:0];
          REG_WD_LIMIT, REG_THR_WINDOW: data[15:0] = held[15:0];
          REG_UC_ENTER: data[3:0] = held[3:0];
          REG_CGP_LOOKAHEAD: data[4:0] = held[4:0];
          default: data = held;
        endcase
      end
      1: offset = REG_CTRL;
      2: begin
        offset = REG_CTRL;
        data[8:0] = regs.ctrl ^ 9'h080;
      end
      3: begin
        // a limit below the restart latency would restart fetch for ever
        offset = REG_WD_LIMIT;
        data[15:0] = 16'(random.between(256, 65535));
      end
      4: offset = REG_UC_ENTER;
      5: offset = REG_PF_CAP;
      7: begin
        // distances up to past the large build's maximum
        offset = REG_CGP_LOOKAHEAD;
        data[4:0] = 5'(random.below(19));
      end
      default: offset = random.percent(50) ? REG_THR_WINDOW : REG_THR_LEVEL;
    endcase
    add_write(offset, data, random_strobe(), USE_RANDOM);
  endfunction

  // RESULTS OF THE CLOSING READS
  // Valid once closed is set: every counter and every log record read at the
  // end of the run, as the register checks accepted them.
  function bit closing_counter(int unsigned n, output longint unsigned value);
    return check.closing_counter(n, value);
  endfunction

  function void closing_records(ref wh_tb_err_record_t list[$]);
    check.closing_records(list);
  endfunction

  function void report();
    $display("measure: apb_accesses %0d", accesses);
    $display("measure: apb_slave_errors %0d", slave_errors);
    if (check != null) check.report();
  endfunction
endclass
