// Random APB traffic, error events and counter increments on the register block, checked against a model of its documented behaviour.
module tb_regs;
  import wh_pkg::*;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int SOURCES = 4;
  localparam int RECORDS = 4;
  localparam int COUNTERS = 12;
  localparam int STORM_CYCLES = 16600;  // enough identical events to saturate REPEATS
  localparam longint unsigned CNT_MASK = 64'h0000_ffff_ffff_ffff;
  localparam int unsigned REPEATS_MAX = 'hffff;

  // Offsets and values from the register map
  localparam int unsigned A_ID = 'h000;
  localparam int unsigned A_BUILD = 'h004;
  localparam int unsigned A_CTRL = 'h010;
  localparam int unsigned A_WD_LIMIT = 'h014;
  localparam int unsigned A_UC_ENTER = 'h018;
  localparam int unsigned A_PF_CAP = 'h01c;
  localparam int unsigned A_THR_WINDOW = 'h020;
  localparam int unsigned A_THR_LEVEL = 'h024;
  localparam int unsigned A_CGP_LOOKAHEAD = 'h028;
  localparam int unsigned A_ERR_STATUS = 'h040;
  localparam int unsigned A_ERR_CMD = 'h044;
  localparam int unsigned A_ERR_DROPPED = 'h048;
  localparam int unsigned A_ERR_INFO = 'h050;
  localparam int unsigned A_ERR_ADDR_LO = 'h054;
  localparam int unsigned A_ERR_ADDR_HI = 'h058;
  localparam int unsigned A_CNT_CLEAR = 'h080;
  localparam int unsigned A_CNT_BASE = 'h100;
  localparam int unsigned ID_VALUE = 'h5748_0100;
  localparam int unsigned BUILD_LARGE = 'h0008_8620;
  localparam int unsigned BUILD_SMALL = 'h0004_4310;
  localparam int unsigned PF_CAP_MAX = (CFG.fetch_bytes == 32) ? 8 : 4;

  typedef enum int {
    ACC_NONE,
    ACC_RO,
    ACC_RW,
    ACC_WO
  } access_e;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  wh_apb_req_t apb_req;
  wh_apb_rsp_t apb_rsp;
  wh_settings_t settings;
  wh_perf_t perf;
  wh_err_t err_in[SOURCES];
  logic err_irq;

  wh_regs #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .settings(settings),
      .perf(perf),
      .err_in(err_in),
      .err_irq(err_irq)
  );

  // ---------------------------------------------------------------------------
  // MODEL STATE
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned kind;
    longint unsigned addr;
    int unsigned repeats;
  } record_t;

  int unsigned m_ctrl;
  int unsigned m_wd_limit;
  int unsigned m_uc_enter;
  int unsigned m_pf_cap;
  int unsigned m_thr_window;
  int unsigned m_thr_lo;
  int unsigned m_thr_hi;
  int unsigned m_cgp_lookahead;
  record_t m_log[$];
  bit m_overflow;
  longint unsigned m_dropped;
  longint unsigned m_cnt[COUNTERS];
  int unsigned m_shadow[COUNTERS];
  int unsigned m_inc_stage[COUNTERS];  // presented last cycle, counted at this edge
  bit m_ev_valid[SOURCES];  // presented last cycle, logged at this edge
  int unsigned m_ev_kind[SOURCES];
  longint unsigned m_ev_addr[SOURCES];
  bit m_decoded;  // the current transfer has been decoded
  bit m_exp_err;
  int unsigned m_exp_rdata;

  // ---------------------------------------------------------------------------
  // BOOKKEEPING
  // ---------------------------------------------------------------------------
  int cycle = 0;
  int errors = 0;
  bit in_reset = 1'b1;

  int n_reads = 0;
  int n_writes = 0;
  int n_partial = 0;
  int n_unmapped = 0;
  int n_ro_writes = 0;
  int n_pops = 0;
  int n_pop_with_event = 0;
  int n_clears = 0;
  int n_cnt_clears = 0;
  int n_merge_tail = 0;
  int n_merge_same_cycle = 0;
  int n_drops = 0;
  int n_multi_source = 0;
  int n_irq_rise = 0;
  int n_pair_reads = 0;
  int n_pair_carry = 0;
  int n_resets = 0;
  int n_first_cycle = 0;
  int n_standing = 0;
  int n_cap_saturate = 0;
  int n_repeats_saturated = 0;
  int n_wraps = 0;
  bit prev_irq = 1'b0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) begin
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // MODEL FUNCTIONS
  // ---------------------------------------------------------------------------
  function automatic void model_reset();
    m_ctrl = 'h1ff;
    m_wd_limit = 1024;
    m_uc_enter = 4;
    m_pf_cap = PF_CAP_MAX;
    m_thr_window = 256;
    m_thr_lo = 64;
    m_thr_hi = 192;
    m_cgp_lookahead = 16;
    m_log.delete();
    m_overflow = 1'b0;
    m_dropped  = 0;
    for (int i = 0; i < COUNTERS; i++) begin
      m_cnt[i] = 0;
      m_shadow[i] = 0;
      m_inc_stage[i] = 0;
    end
    for (int s = 0; s < SOURCES; s++) begin
      m_ev_valid[s] = 1'b0;
    end
    m_decoded = 1'b0;
  endfunction

  function automatic access_e access_of(int unsigned addr);
    int unsigned a;
    a = addr & 'hffc;
    if (a >= A_CNT_BASE && a < A_CNT_BASE + 8 * COUNTERS) return ACC_RO;
    case (a)
      A_ID, A_BUILD, A_ERR_STATUS, A_ERR_DROPPED, A_ERR_INFO, A_ERR_ADDR_LO, A_ERR_ADDR_HI:
      return ACC_RO;
      A_CTRL, A_WD_LIMIT, A_UC_ENTER, A_PF_CAP, A_THR_WINDOW, A_THR_LEVEL, A_CGP_LOOKAHEAD:
      return ACC_RW;
      A_ERR_CMD, A_CNT_CLEAR: return ACC_WO;
      default: return ACC_NONE;
    endcase
  endfunction

  function automatic int unsigned merge_lanes(int unsigned old, int unsigned data, bit [3:0] strb);
    int unsigned result;
    result = old;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) begin
        result[8*b+:8] = data[8*b+:8];
      end
    end
    return result;
  endfunction

  function automatic int unsigned model_value(int unsigned addr);
    int unsigned a;
    int n;
    a = addr & 'hffc;
    if (a >= A_CNT_BASE && a < A_CNT_BASE + 8 * COUNTERS) begin
      n = (a - A_CNT_BASE) / 8;
      return (a % 8 == 0) ? int'(m_cnt[n] & 'hffff_ffff) : m_shadow[n];
    end
    case (a)
      A_ID: return ID_VALUE;
      A_BUILD: return (CFG.fetch_bytes == 32) ? BUILD_LARGE : BUILD_SMALL;
      A_CTRL: return m_ctrl;
      A_WD_LIMIT: return m_wd_limit;
      A_UC_ENTER: return m_uc_enter;
      A_PF_CAP: return m_pf_cap;
      A_THR_WINDOW: return m_thr_window;
      A_THR_LEVEL: return (m_thr_hi << 16) | m_thr_lo;
      A_CGP_LOOKAHEAD: return m_cgp_lookahead;
      A_ERR_STATUS: return (int'(m_overflow) << 8) | m_log.size();
      A_ERR_DROPPED: return m_dropped > 'hffff_ffff ? 'hffff_ffff : int'(m_dropped);
      A_ERR_INFO: return m_log.size() == 0 ? 0 : (m_log[0].repeats << 16) | m_log[0].kind;
      A_ERR_ADDR_LO: return m_log.size() == 0 ? 0 : int'(m_log[0].addr & 'hffff_ffff);
      A_ERR_ADDR_HI: return m_log.size() == 0 ? 0 : int'(m_log[0].addr >> 32);
      default: return 0;
    endcase
  endfunction

  function automatic wh_settings_t model_settings();
    wh_settings_t s;
    s = '0;
    s.uc_en = m_ctrl[0];
    s.cgp_en = m_ctrl[1];
    s.ftq_pf_en = m_ctrl[2];
    s.tage_en = m_ctrl[3];
    s.ittage_en = m_ctrl[4];
    s.parity_en = m_ctrl[5];
    s.wd_en = m_ctrl[6];
    s.ras_en = m_ctrl[8];
    s.wd_limit = 16'(m_wd_limit);
    s.uc_enter = 4'(m_uc_enter);
    s.pf_cap = 5'(m_pf_cap);
    s.throttle_window = 16'(m_thr_window);
    s.throttle_hi = 16'(m_thr_hi);
    s.throttle_lo = 16'(m_thr_lo);
    s.cgp_lookahead = 5'(m_cgp_lookahead);
    return s;
  endfunction

  // Events of one cycle in source order: merge into the newest record, take a
  // new record, or drop and count.
  function automatic void model_log_events();
    int created = -1;
    int valid_count = 0;
    for (int s = 0; s < SOURCES; s++) begin
      if (!m_ev_valid[s]) continue;
      valid_count++;
      if (m_log.size() > 0 && m_log[$].kind == m_ev_kind[s] && m_log[$].addr == m_ev_addr[s]) begin
        if (m_log[$].repeats < REPEATS_MAX) begin
          m_log[$].repeats++;
        end else begin
          n_repeats_saturated++;
        end
        if (created == m_log.size() - 1) n_merge_same_cycle++;
        else n_merge_tail++;
      end else if (m_log.size() < RECORDS) begin
        m_log.push_back('{kind: m_ev_kind[s], addr: m_ev_addr[s], repeats: 0});
        created = m_log.size() - 1;
      end else begin
        m_overflow = 1'b1;
        m_dropped++;
        n_drops++;
      end
    end
    if (valid_count >= 3) n_multi_source++;
  endfunction

  // ---------------------------------------------------------------------------
  // APB REQUESTER
  // ---------------------------------------------------------------------------
  typedef struct {
    bit write;
    int unsigned addr;
    int unsigned data;
    bit [3:0] strb;
    int pair;  // 1: low word of a 64-bit read, 2: its high word
  } txn_t;

  typedef enum int {
    PH_IDLE,
    PH_SETUP,
    PH_ACCESS
  } phase_e;

  phase_e phase = PH_IDLE;
  txn_t cur;
  txn_t txq[$];
  int idle_wait = 0;
  int unsigned pair_lo;
  longint unsigned pair_expect;
  int pair_counter;

  // Traffic knobs
  int pm_idle = 400;  // per mille chance of idle cycles after a transfer
  int pct_pop = 10;
  int pct_cnt_clear = 3;
  bit storm = 1'b0;  // identical events on every source, no pops

  function automatic int unsigned random_mapped_addr();
    int unsigned table_addr[16] = '{
        A_ID,
        A_BUILD,
        A_CTRL,
        A_WD_LIMIT,
        A_UC_ENTER,
        A_PF_CAP,
        A_THR_WINDOW,
        A_THR_LEVEL,
        A_CGP_LOOKAHEAD,
        A_ERR_STATUS,
        A_ERR_CMD,
        A_ERR_DROPPED,
        A_ERR_INFO,
        A_ERR_ADDR_LO,
        A_ERR_ADDR_HI,
        A_CNT_CLEAR
    };
    if ($urandom_range(99) < 35) return A_CNT_BASE + 4 * $urandom_range(2 * COUNTERS - 1);
    return table_addr[$urandom_range(15)];
  endfunction

  function automatic int unsigned random_rw_addr();
    int unsigned table_addr[7] = '{
        A_CTRL,
        A_WD_LIMIT,
        A_UC_ENTER,
        A_PF_CAP,
        A_THR_WINDOW,
        A_THR_LEVEL,
        A_CGP_LOOKAHEAD
    };
    return table_addr[$urandom_range(6)];
  endfunction

  function automatic bit [3:0] random_strb();
    if ($urandom_range(99) < 50) return 4'hf;
    return 4'($urandom_range(15));
  endfunction

  // Writes to CTRL keep IRQ_EN and the enables mostly set, so that the
  // interrupt is seen both ways.
  function automatic int unsigned random_data(int unsigned addr);
    int unsigned d;
    d = $urandom();
    if (addr == A_PF_CAP && $urandom_range(99) < 60) d = $urandom_range(PF_CAP_MAX + 3);
    if (addr == A_PF_CAP && $urandom_range(99) < 20) begin
      case ($urandom_range(
          3
      ))
        0: d = 31;
        1: d = 32;
        2: d = 255;
        default: d = 'h100 | PF_CAP_MAX;
      endcase
    end
    if (addr == A_CTRL && $urandom_range(99) < 50) d = d | 'h80;
    // Distances around the build's maximum, where the walker clamps
    if (addr == A_CGP_LOOKAHEAD && $urandom_range(99) < 60) d = (d & ~'h1f) | $urandom_range(18);
    return d;
  endfunction

  function automatic void generate_traffic();
    txn_t t;
    int   pick;
    int   n;
    t = '{write: 1'b0, addr: 0, data: $urandom(), strb: 4'h0, pair: 0};
    pick = $urandom_range(99);
    if (storm) pick = $urandom_range(39);  // reads only during a storm
    if (pick < 30) begin
      t.addr = random_mapped_addr();
    end else if (pick < 40) begin
      n = $urandom_range(COUNTERS - 1);
      t.addr = A_CNT_BASE + 8 * n;
      t.pair = 1;
      txq.push_back(t);
      t.addr = A_CNT_BASE + 8 * n + 4;
      t.pair = 2;
    end else if (pick < 40 + pct_pop) begin
      t.write = 1'b1;
      t.addr  = A_ERR_CMD;
      t.strb  = ($urandom_range(99) < 85) ? 4'hf : random_strb();
      t.data  = ($urandom_range(99) < 90) ? 32'h1 : $urandom();
    end else if (pick < 60) begin
      t.write = 1'b1;
      t.addr  = random_rw_addr();
      t.strb  = random_strb();
      t.data  = random_data(t.addr);
    end else if (pick < 60 + pct_cnt_clear) begin
      t.write = 1'b1;
      t.addr  = A_CNT_CLEAR;
      t.strb  = random_strb();
      t.data  = $urandom();
    end else if (pick < 70) begin
      // unmapped space, either direction
      t.write = $urandom_range(1);
      do t.addr = $urandom_range('hfff); while (access_of(t.addr) != ACC_NONE);
      t.strb = t.write ? random_strb() : 4'h0;
    end else if (pick < 76) begin
      // read-only registers written
      t.write = 1'b1;
      do t.addr = random_mapped_addr(); while (access_of(t.addr) != ACC_RO);
      t.strb = random_strb();
    end else if (pick < 80) begin
      t.write = 1'b1;
      t.addr  = A_ERR_CMD;
      t.strb  = random_strb();
      t.data  = 32'h2 | ($urandom_range(1));
    end else begin
      t.addr = random_mapped_addr();
    end
    // address bits 1:0 are ignored
    if ($urandom_range(99) < 10) t.addr = t.addr | $urandom_range(3);
    txq.push_back(t);
  endfunction

  function automatic void start_next();
    if (txq.size() == 0) generate_traffic();
    cur   = txq.pop_front();
    phase = PH_SETUP;
  endfunction

  // Inputs for the coming cycle, driven after the clock edge
  task automatic drive_apb();
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'($urandom_range(1));
    apb_req.paddr = 12'($urandom());
    apb_req.pwdata = $urandom();
    apb_req.pstrb = 4'($urandom());
    apb_req.pprot = 3'($urandom());
    if (phase == PH_IDLE) begin
      if (idle_wait > 0) begin
        idle_wait--;
        return;
      end
      start_next();
    end
    apb_req.psel = 1'b1;
    apb_req.penable = (phase == PH_ACCESS);
    apb_req.pwrite = cur.write;
    apb_req.paddr = 12'(cur.addr);
    apb_req.pwdata = cur.data;
    apb_req.pstrb = cur.write ? cur.strb : 4'h0;
  endtask

  // ---------------------------------------------------------------------------
  // EVENT SOURCES
  // ---------------------------------------------------------------------------
  int pm_event = 30;  // per mille per source
  int pm_same = 100;  // per mille of cycles where the sources repeat one event
  longint unsigned addr_pool[3];

  task automatic drive_events();
    int unsigned kind;
    longint unsigned addr;
    bit same;
    same = $urandom_range(999) < pm_same;
    kind = $urandom_range(1, 7);
    addr = addr_pool[$urandom_range(2)];
    for (int s = 0; s < SOURCES; s++) begin
      err_in[s].valid = $urandom_range(999) < pm_event;
      if (storm) begin
        err_in[s].valid = 1'b1;
        err_in[s].kind  = ERR_WATCHDOG;
        err_in[s].addr  = addr_pool[0];
      end else if (same) begin
        err_in[s].kind = wh_err_kind_e'(kind);
        err_in[s].addr = addr;
      end else begin
        err_in[s].kind = wh_err_kind_e'($urandom_range(1, 7));
        err_in[s].addr = ($urandom_range(99) < 70) ?
            addr_pool[$urandom_range(2)] : {$urandom(), $urandom()};
      end
    end

    perf.block = 1'($urandom_range(1));
    perf.uops_ic = 4'($urandom_range(15));
    perf.uops_uc = ($urandom_range(99) < 50) ? 4'($urandom_range(15)) : 4'h0;
    perf.demand_miss = ($urandom_range(99) < 10) ? 2'($urandom_range(2, 1)) : 2'd0;
    perf.pf_issued = $urandom_range(99) < 20;
    perf.pf_used = $urandom_range(99) < 15;
    perf.pf_dropped = $urandom_range(99) < 5;
    perf.mispredict = $urandom_range(99) < 5;
    perf.shadow_mismatch = $urandom_range(99) < 2;
    perf.watchdog = $urandom_range(999) < 5;
    // Drawn from the other events, so the random sequence of the older
    // fields stays as it was.
    perf.cgp_issued = perf.pf_issued ^ perf.mispredict;
    perf.cgp_used = perf.pf_used ^ perf.block;
  endtask

  function automatic int unsigned increment_of(int n);
    case (n)
      0: return perf.block;
      1: return perf.uops_ic;
      2: return perf.uops_uc;
      3: return perf.demand_miss;
      4: return perf.pf_issued;
      5: return perf.pf_used;
      6: return perf.pf_dropped;
      7: return perf.mispredict;
      8: return perf.shadow_mismatch;
      9: return perf.watchdog;
      10: return perf.cgp_issued;
      default: return perf.cgp_used;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // COUNTER PRESET
  // ---------------------------------------------------------------------------
  // Counting to the 32-bit boundary takes too long, so a counter is moved
  // close to it through the hierarchy. The model takes the same value.
  logic [47:0] preset_value;
  int preset_target = -1;
  event preset_go;

  for (genvar k = 0; k < COUNTERS; k++) begin : g_preset
    always @(preset_go) begin
      if (preset_target == k) begin
        force dut.u_counters.g_counter[k].value_q = preset_value;
        release dut.u_counters.g_counter[k].value_q;
      end
    end
  end

  task automatic preset_counter(int n, longint unsigned value);
    preset_value = 48'(value);
    preset_target = n;
    ->preset_go;
    m_cnt[n] = value & CNT_MASK;
  endtask

  // ---------------------------------------------------------------------------
  // CHECK AND ADVANCE, ONCE PER CYCLE
  // ---------------------------------------------------------------------------
  task automatic check_reset_outputs();
    if (apb_rsp.pready) fail("PREADY in reset");
    if (err_irq) fail("err_irq in reset");
    if (settings !== model_settings()) fail("settings differ from the reset values in reset");
  endtask

  task automatic step();
    bit decode;
    bit complete;
    bit pop;
    bit clear;
    bit [COUNTERS-1:0] cnt_clear;
    int latch;
    int unsigned eff;
    wh_settings_t expect_settings;
    bit expect_irq;

    // outputs of this cycle
    expect_settings = model_settings();
    expect_irq = (m_log.size() != 0) && m_ctrl[7];
    if (settings !== expect_settings) begin
      fail($sformatf("settings %h, expected %h", settings, expect_settings));
    end
    if (err_irq !== expect_irq) fail($sformatf("err_irq %b, expected %b", err_irq, expect_irq));
    if (err_irq && !prev_irq) n_irq_rise++;
    prev_irq = err_irq;

    // APB handshake of this cycle
    decode   = apb_req.psel && !m_decoded;
    complete = apb_req.psel && apb_req.penable && m_decoded;
    if (apb_rsp.pready !== complete) begin
      fail($sformatf("PREADY %b, expected %b (addr %h)", apb_rsp.pready, complete, apb_req.paddr));
    end
    latch = -1;
    if (decode) begin
      m_exp_err = (access_of(apb_req.paddr) == ACC_NONE) ||
          (apb_req.pwrite && access_of(apb_req.paddr) == ACC_RO);
      m_exp_rdata = (apb_req.pwrite || m_exp_err) ? 0 : model_value(apb_req.paddr);
      if (!apb_req.pwrite && !m_exp_err && (apb_req.paddr & 'hffc) >= A_CNT_BASE &&
          (apb_req.paddr & 'h4) == 0) begin
        latch = ((apb_req.paddr & 'hffc) - A_CNT_BASE) / 8;
        if (cur.pair == 1) begin
          pair_counter = latch;
          pair_expect  = m_cnt[latch];
        end
      end
    end
    pop = 1'b0;
    clear = 1'b0;
    cnt_clear = '0;
    if (complete) begin
      if (apb_rsp.pslverr !== m_exp_err) begin
        fail($sformatf(
             "PSLVERR %b, expected %b at %h write %b",
             apb_rsp.pslverr,
             m_exp_err,
             apb_req.paddr,
             apb_req.pwrite
             ));
      end
      if (!apb_req.pwrite && apb_rsp.prdata !== m_exp_rdata) begin
        fail($sformatf("read %h: %h, expected %h", apb_req.paddr, apb_rsp.prdata, m_exp_rdata));
      end
      if (m_exp_err && access_of(apb_req.paddr) == ACC_NONE) n_unmapped++;
      if (m_exp_err && access_of(apb_req.paddr) == ACC_RO) n_ro_writes++;
      if (apb_req.pwrite) n_writes++;
      else n_reads++;
      if (apb_req.pwrite && apb_req.pstrb != 4'hf && apb_req.pstrb != 4'h0) n_partial++;

      // a 64-bit read is consistent with the counter when the low word was read
      if (!apb_req.pwrite && cur.pair == 1) pair_lo = apb_rsp.prdata;
      if (!apb_req.pwrite && cur.pair == 2) begin
        n_pair_reads++;
        if ({16'(apb_rsp.prdata), pair_lo} != 48'(pair_expect)) begin
          fail($sformatf(
               "64-bit read of counter %0d: %h_%h, expected %h",
               pair_counter,
               apb_rsp.prdata,
               pair_lo,
               pair_expect
               ));
        end
        if ((m_cnt[pair_counter] >> 32) != (pair_expect >> 32)) n_pair_carry++;
      end

      // writes, applied at the end of the access phase
      if (apb_req.pwrite && !m_exp_err) begin
        eff = merge_lanes(0, apb_req.pwdata, apb_req.pstrb);
        case (apb_req.paddr & 'hffc)
          A_CTRL: m_ctrl = merge_lanes(m_ctrl, apb_req.pwdata, apb_req.pstrb) & 'h1ff;
          A_WD_LIMIT: m_wd_limit = merge_lanes(m_wd_limit, apb_req.pwdata, apb_req.pstrb) & 'hffff;
          A_UC_ENTER: m_uc_enter = merge_lanes(m_uc_enter, apb_req.pwdata, apb_req.pstrb) & 'hf;
          A_PF_CAP: begin
            if (apb_req.pstrb[0]) begin
              m_pf_cap = (eff & 'hff) > PF_CAP_MAX ? PF_CAP_MAX : (eff & 'hff);
              if ((eff & 'hff) > PF_CAP_MAX) n_cap_saturate++;
            end
          end
          A_THR_WINDOW:
          m_thr_window = merge_lanes(m_thr_window, apb_req.pwdata, apb_req.pstrb) & 'hffff;
          A_THR_LEVEL: begin
            eff = merge_lanes((m_thr_hi << 16) | m_thr_lo, apb_req.pwdata, apb_req.pstrb);
            m_thr_lo = eff & 'hffff;
            m_thr_hi = eff >> 16;
          end
          A_CGP_LOOKAHEAD:
          m_cgp_lookahead = merge_lanes(m_cgp_lookahead, apb_req.pwdata, apb_req.pstrb) & 'h1f;
          A_ERR_CMD: begin
            pop   = eff[0];
            clear = eff[1];
          end
          A_CNT_CLEAR: cnt_clear = eff[COUNTERS-1:0];
          default: ;
        endcase
      end
    end

    // error log: pop, clear, then the events of the previous cycle
    if (pop && m_log.size() > 0) begin
      void'(m_log.pop_front());
      n_pops++;
      for (int s = 0; s < SOURCES; s++) begin
        if (m_ev_valid[s]) begin
          n_pop_with_event++;
          break;
        end
      end
    end
    if (clear) begin
      m_overflow = 1'b0;
      m_dropped  = 0;
      n_clears++;
    end
    model_log_events();

    // counters
    if (cnt_clear != '0) n_cnt_clears++;
    for (int n = 0; n < COUNTERS; n++) begin
      if (cnt_clear[n]) begin
        m_cnt[n] = 0;
        m_shadow[n] = 0;
      end else begin
        if (n == latch) m_shadow[n] = int'(m_cnt[n] >> 32);
        if (m_cnt[n] + m_inc_stage[n] > CNT_MASK) n_wraps++;
        m_cnt[n] = (m_cnt[n] + m_inc_stage[n]) & CNT_MASK;
      end
    end

    // pipeline stages
    for (int n = 0; n < COUNTERS; n++) m_inc_stage[n] = increment_of(n);
    for (int s = 0; s < SOURCES; s++) begin
      m_ev_valid[s] = err_in[s].valid;
      m_ev_kind[s]  = err_in[s].kind;
      m_ev_addr[s]  = err_in[s].addr;
    end

    if (decode) m_decoded = 1'b1;
    else if (complete) m_decoded = 1'b0;

    // requester
    if (phase == PH_SETUP) begin
      phase = PH_ACCESS;
    end else if (phase == PH_ACCESS && apb_rsp.pready) begin
      phase = PH_IDLE;
      if (txq.size() == 0 && $urandom_range(999) < pm_idle) begin
        idle_wait = ($urandom_range(9) == 0) ? $urandom_range(5, 20) : $urandom_range(1, 3);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // RESET EPISODES
  // ---------------------------------------------------------------------------
  // Reset falls in the middle of a cycle, with traffic in flight. With
  // standing set the requester holds an access phase through reset;
  // otherwise it starts a setup phase in the first cycle out of reset.
  task automatic reset_episode(bit standing, int cycles);
    #2;
    rst_n = 1'b0;
    in_reset = 1'b1;
    model_reset();
    n_resets++;
    txq.delete();
    if (standing) begin
      cur = '{
          write: $urandom_range(1),
          addr: random_mapped_addr(),
          data: $urandom(),
          strb: random_strb(),
          pair: 0
      };
      if (cur.addr >= A_CNT_BASE) cur.write = 1'b0;
      phase = PH_ACCESS;
      n_standing++;
      drive_apb();
    end else begin
      phase = PH_IDLE;
    end
    idle_wait = 0;
    @(negedge clk);
    check_reset_outputs();
    repeat (cycles) begin
      @(posedge clk);
      #1;
      if (standing) begin
        drive_apb();
      end else begin
        apb_req = '0;
        apb_req.paddr = 12'($urandom());
      end
      drive_events();
      @(negedge clk);
      check_reset_outputs();
    end

    // first cycle out of reset
    @(posedge clk);
    #1;
    if (!standing) begin
      cur = '{write: 1'b0, addr: A_ID, data: 0, strb: 4'h0, pair: 0};
      if ($urandom_range(1)) cur.addr = random_mapped_addr();
      phase = PH_SETUP;
      n_first_cycle++;
    end
    drive_apb();
    drive_events();
    #1;
    rst_n = 1'b1;
    in_reset = 1'b0;
    @(negedge clk);
    step();
    cycle++;
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  int cycles_total;
  int next_phase;
  int next_reset;
  int next_preset;
  int preset_n;
  bit storm_done = 1'b0;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles_total)) cycles_total = 100000;
    addr_pool[0] = 64'h0000_8000_1234_5670;
    addr_pool[1] = 64'h0000_0000_0000_0040;
    addr_pool[2] = 64'h0000_ffff_ffff_ffc0;
    apb_req = '0;
    perf = '0;
    for (int s = 0; s < SOURCES; s++) err_in[s] = '0;
    model_reset();

    // power-on reset, then a transfer in the first cycle out of it
    repeat (3) @(posedge clk);
    reset_episode(1'b0, 2);

    next_phase  = 500;
    next_reset  = 20000 + $urandom_range(5000);
    next_preset = 1000;
    while (cycle < cycles_total) begin
      @(posedge clk);
      #1;

      // traffic phases
      if (cycle >= next_phase) begin
        storm = 1'b0;
        pm_event = $urandom_range(3) == 0 ? 0 : $urandom_range(1, 400);
        pm_same = $urandom_range(500);
        pct_pop = $urandom_range(2, 20);
        pct_cnt_clear = $urandom_range(3);
        pm_idle = $urandom_range(800);
        next_phase = cycle + $urandom_range(300, 3000);
        if (!storm_done && cycle > cycles_total / 3) begin
          storm = 1'b1;
          storm_done = 1'b1;
          txq.delete();
          // room for the storm's record
          repeat (RECORDS)
          txq.push_back('{write: 1'b1, addr: A_ERR_CMD, data: 1, strb: 4'hf, pair: 0});
          next_phase = cycle + STORM_CYCLES;
        end
      end

      // counters close to the 32-bit and 48-bit boundaries
      // followed by 64-bit reads of that counter
      if (cycle >= next_preset && cur.pair == 0 && txq.size() == 0 && !storm) begin
        preset_n = $urandom_range(COUNTERS - 1);
        preset_counter(preset_n, ($urandom_range(3
                       ) == 0 ? 64'h0000_ffff_ffff_ffc0 : 64'h0000_0000_ffff_ffc0) + $urandom_range(
                       63));
        repeat ($urandom_range(
            4, 12
        )) begin
          txq.push_back('{write: 1'b0, addr: A_CNT_BASE + 8 * preset_n, data: 0, strb: 4'h0,
                        pair: 1});
          txq.push_back('{write: 1'b0, addr: A_CNT_BASE + 8 * preset_n + 4, data: 0, strb: 4'h0,
                        pair: 2});
        end
        next_preset = cycle + $urandom_range(500, 4000);
      end

      drive_apb();
      drive_events();

      if (cycle >= next_reset && phase != PH_IDLE && !storm) begin
        next_reset = cycle + $urandom_range(8000, 20000);
        reset_episode($urandom_range(1), $urandom_range(1, 4));
        continue;
      end

      @(negedge clk);
      step();
      cycle++;
    end

    // ---------------------------------------------------------------------------
    // REPORT
    // ---------------------------------------------------------------------------
    $display("reads %0d writes %0d partial %0d unmapped %0d ro_writes %0d", n_reads, n_writes,
             n_partial, n_unmapped, n_ro_writes);
    $display("pops %0d pop_with_event %0d clears %0d cnt_clears %0d", n_pops, n_pop_with_event,
             n_clears, n_cnt_clears);
    $display("merge_tail %0d merge_same_cycle %0d drops %0d multi_source %0d irq_rise %0d",
             n_merge_tail, n_merge_same_cycle, n_drops, n_multi_source, n_irq_rise);
    $display("pair_reads %0d pair_carry %0d wraps %0d cap_saturate %0d repeats_saturated %0d",
             n_pair_reads, n_pair_carry, n_wraps, n_cap_saturate, n_repeats_saturated);
    $display("resets %0d first_cycle %0d standing %0d", n_resets, n_first_cycle, n_standing);

    // every feature must have been exercised
    if (n_partial == 0 || n_unmapped == 0 || n_ro_writes == 0) fail("APB cases not covered");
    if (n_pops == 0 || n_pop_with_event == 0 || n_clears == 0 || n_cnt_clears == 0) begin
      fail("command cases not covered");
    end
    if (n_merge_tail == 0 || n_merge_same_cycle == 0 || n_drops == 0 || n_multi_source == 0) begin
      fail("error log cases not covered");
    end
    if (n_irq_rise < 2 || n_pair_reads == 0 || n_cap_saturate == 0) fail("cases not covered");
    if (cycles_total >= 50000 && (n_pair_carry == 0 || n_repeats_saturated == 0 ||
                                  n_standing == 0 || n_resets < 3)) begin
      fail("long-run cases not covered");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
