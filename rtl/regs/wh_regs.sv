// APB4 register block of the front end: settings, error log and event counters.
module wh_regs
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter type apb_req_t = wh_apb_req_t,
    parameter type apb_rsp_t = wh_apb_rsp_t,
    parameter int unsigned ERR_SOURCES = 4  // I-cache, recovery, micro-op cache, shadow stack
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    /* verilator lint_off UNUSEDSIGNAL */  // PPROT is ignored
    input  apb_req_t apb_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp,

    output wh_settings_t settings,
    input wh_perf_t perf,
    input wh_err_t err_in[ERR_SOURCES],
    output logic err_irq
);

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned ERR_RECORDS = 4;
  localparam int unsigned HELD_W = $clog2(ERR_RECORDS + 1);
  localparam int unsigned REPEAT_W = 16;
  localparam int unsigned DROPPED_W = 32;
  localparam int unsigned COUNTERS = 12;
  localparam int unsigned COUNTER_W = 48;
  localparam int unsigned HIGH_W = COUNTER_W - 32;
  localparam int unsigned CNT_IDX_W = $clog2(COUNTERS);
  localparam int unsigned WORD_W = APB_ADDR_W - 2;

  // ---------------------------------------------------------------------------
  // REGISTER MAP
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] OFF_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] OFF_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] OFF_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] OFF_WD_LIMIT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] OFF_UC_ENTER = 12'h018;
  localparam logic [APB_ADDR_W-1:0] OFF_PF_CAP = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] OFF_THR_WINDOW = 12'h020;
  localparam logic [APB_ADDR_W-1:0] OFF_THR_LEVEL = 12'h024;
  localparam logic [APB_ADDR_W-1:0] OFF_CGP_LOOKAHEAD = 12'h028;
  localparam logic [APB_ADDR_W-1:0] OFF_ERR_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] OFF_ERR_CMD = 12'h044;
  localparam logic [APB_ADDR_W-1:0] OFF_ERR_DROPPED = 12'h048;
  localparam logic [APB_ADDR_W-1:0] OFF_ERR_INFO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] OFF_ERR_ADDR_LO = 12'h054;
  localparam logic [APB_ADDR_W-1:0] OFF_ERR_ADDR_HI = 12'h058;
  localparam logic [APB_ADDR_W-1:0] OFF_CNT_CLEAR = 12'h080;
  localparam logic [APB_ADDR_W-1:0] OFF_CNT_BASE = 12'h100;  // 8 bytes per counter

  localparam logic [31:0] ID_VALUE = 32'h5748_0100;
  localparam logic [7:0] PF_CAP_MAX = 8'(CFG.pf_mshr_cap);
  localparam logic [31:0] BUILD_VALUE = {
    8'h00, PF_CAP_MAX, 4'(CFG.deliver_w), 4'(CFG.decode_w), 8'(CFG.fetch_bytes)
  };

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_BUILD,
    SEL_CTRL,
    SEL_WD_LIMIT,
    SEL_UC_ENTER,
    SEL_PF_CAP,
    SEL_THR_WINDOW,
    SEL_THR_LEVEL,
    SEL_CGP_LOOKAHEAD,
    SEL_ERR_STATUS,
    SEL_ERR_CMD,
    SEL_ERR_DROPPED,
    SEL_ERR_INFO,
    SEL_ERR_ADDR_LO,
    SEL_ERR_ADDR_HI,
    SEL_CNT_CLEAR,
    SEL_CNT_LO,
    SEL_CNT_HI
  } sel_e;

  // CTRL bit 0 is uc_en.
  typedef struct packed {
    logic ras_en;
    logic irq_en;
    logic wd_en;
    logic parity_en;
    logic ittage_en;
    logic tage_en;
    logic ftq_pf_en;
    logic cgp_en;
    logic uc_en;
  } ctrl_t;

  localparam ctrl_t CTRL_RESET = '1;
  localparam logic [15:0] WD_LIMIT_RESET = 16'd1024;
  localparam logic [3:0] UC_ENTER_RESET = 4'd4;
  localparam logic [4:0] LOOKAHEAD_RESET = 5'd16;
  localparam logic [15:0] THR_WINDOW_RESET = 16'd256;
  localparam logic [15:0] THR_HI_RESET = 16'd192;
  localparam logic [15:0] THR_LO_RESET = 16'd64;

  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] wdata,
                                              logic [3:0] strb);
    logic [31:0] result;
    result = old;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) begin
        result[8*b+:8] = wdata[8*b+:8];
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  ctrl_t ctrl_q;
  logic [15:0] wd_limit_q;
  logic [3:0] uc_enter_q;
  logic [4:0] pf_cap_q;
  logic [15:0] thr_window_q;
  logic [15:0] thr_hi_q;
  logic [15:0] thr_lo_q;
  logic [4:0] lookahead_q;
  logic err_irq_q;

  // APB transfer state
  logic captured_q;  // the current transfer has been decoded
  sel_e wr_sel_q;  // register written in the access phase, SEL_NONE for reads and errors
  logic slverr_q;
  logic [APB_DATA_W-1:0] rdata_q;

  // ---------------------------------------------------------------------------
  // APB HANDSHAKE
  // ---------------------------------------------------------------------------
  // The transfer is decoded and read in its setup phase, so the access phase
  // completes at once from flops. An access phase that stands when reset ends
  // has not been decoded, and it gets one wait state while that happens.
  logic decode;
  logic access_done;

  assign decode = apb_req.psel && !captured_q;
  assign access_done = apb_req.psel && apb_req.penable && captured_q;

  always_comb begin
    apb_rsp = '0;
    apb_rsp.pready = access_done;
    apb_rsp.prdata = rdata_q;
    apb_rsp.pslverr = access_done && slverr_q;
  end

  // ---------------------------------------------------------------------------
  // ADDRESS DECODE
  // ---------------------------------------------------------------------------
  sel_e sel;
  logic [CNT_IDX_W-1:0] cnt_idx;
  logic writable;
  logic decode_err;

  // Offsets are word aligned, so their two low bits are never looked at.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WORD_W-1:0] word_of(logic [APB_ADDR_W-1:0] offset);
    return offset[APB_ADDR_W-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic [WORD_W-1:0] word;
    logic [WORD_W-1:0] cnt_word;

    word = apb_req.paddr[APB_ADDR_W-1:2];
    cnt_word = word - word_of(OFF_CNT_BASE);
    cnt_idx = cnt_word[CNT_IDX_W:1];
    sel = SEL_NONE;
    if (word == word_of(OFF_ID)) sel = SEL_ID;
    if (word == word_of(OFF_BUILD)) sel = SEL_BUILD;
    if (word == word_of(OFF_CTRL)) sel = SEL_CTRL;
    if (word == word_of(OFF_WD_LIMIT)) sel = SEL_WD_LIMIT;
    if (word == word_of(OFF_UC_ENTER)) sel = SEL_UC_ENTER;
    if (word == word_of(OFF_PF_CAP)) sel = SEL_PF_CAP;
    if (word == word_of(OFF_THR_WINDOW)) sel = SEL_THR_WINDOW;
    if (word == word_of(OFF_THR_LEVEL)) sel = SEL_THR_LEVEL;
    if (word == word_of(OFF_CGP_LOOKAHEAD)) sel = SEL_CGP_LOOKAHEAD;
    if (word == word_of(OFF_ERR_STATUS)) sel = SEL_ERR_STATUS;
    if (word == word_of(OFF_ERR_CMD)) sel = SEL_ERR_CMD;
    if (word == word_of(OFF_ERR_DROPPED)) sel = SEL_ERR_DROPPED;
    if (word == word_of(OFF_ERR_INFO)) sel = SEL_ERR_INFO;
    if (word == word_of(OFF_ERR_ADDR_LO)) sel = SEL_ERR_ADDR_LO;
    if (word == word_of(OFF_ERR_ADDR_HI)) sel = SEL_ERR_ADDR_HI;
    if (word == word_of(OFF_CNT_CLEAR)) sel = SEL_CNT_CLEAR;
    if (word >= word_of(OFF_CNT_BASE) && 32'(cnt_word) < 2 * COUNTERS) begin
      sel = cnt_word[0] ? SEL_CNT_HI : SEL_CNT_LO;
    end

    writable = sel inside {SEL_CTRL, SEL_WD_LIMIT, SEL_UC_ENTER, SEL_PF_CAP, SEL_THR_WINDOW,
                           SEL_THR_LEVEL, SEL_CGP_LOOKAHEAD, SEL_ERR_CMD, SEL_CNT_CLEAR};
    decode_err = (sel == SEL_NONE) || (apb_req.pwrite && !writable);
  end

  // ---------------------------------------------------------------------------
  // ERROR LOG
  // ---------------------------------------------------------------------------
  logic err_pop;
  logic err_clear;
  logic [HELD_W-1:0] err_held;
  logic [HELD_W-1:0] err_held_next;
  logic err_overflow;
  logic [DROPPED_W-1:0] err_dropped;
  wh_err_kind_e err_head_kind;
  logic [PA_W-1:0] err_head_addr;
  logic [REPEAT_W-1:0] err_head_repeats;

  wh_regs_errlog #(
      .SOURCES  (ERR_SOURCES),
      .RECORDS  (ERR_RECORDS),
      .COUNT_W  (REPEAT_W),
      .DROPPED_W(DROPPED_W)
  ) u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .ev(err_in),
      .pop(err_pop),
      .clear(err_clear),
      .held(err_held),
      .held_next(err_held_next),
      .overflow(err_overflow),
      .dropped(err_dropped),
      .head_kind(err_head_kind),
      .head_addr(err_head_addr),
      .head_count(err_head_repeats)
  );

  // ---------------------------------------------------------------------------
  // EVENT COUNTERS
  // ---------------------------------------------------------------------------
  logic [COUNTERS-1:0] cnt_clear;
  logic [COUNTERS-1:0] cnt_latch;
  logic [COUNTERS-1:0][COUNTER_W-1:0] cnt_value;
  logic [COUNTERS-1:0][HIGH_W-1:0] cnt_shadow;

  // The low-word read copies the high word in its setup phase, the same cycle
  // that samples the low word.
  always_comb begin
    cnt_latch = '0;
    if (decode && !apb_req.pwrite && sel == SEL_CNT_LO) begin
      cnt_latch[cnt_idx] = 1'b1;
    end
  end

  wh_regs_counters #(
      .WIDTH(COUNTER_W)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .perf(perf),
      .clear(cnt_clear),
      .latch(cnt_latch),
      .count(cnt_value),
      .shadow(cnt_shadow)
  );

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  logic [APB_DATA_W-1:0] rdata;

  always_comb begin
    rdata = '0;
    unique case (sel)
      SEL_ID: rdata = ID_VALUE;
      SEL_BUILD: rdata = BUILD_VALUE;
      SEL_CTRL: rdata = 32'(ctrl_q);
      SEL_WD_LIMIT: rdata = 32'(wd_limit_q);
      SEL_UC_ENTER: rdata = 32'(uc_enter_q);
      SEL_PF_CAP: rdata = 32'(pf_cap_q);
      SEL_THR_WINDOW: rdata = 32'(thr_window_q);
      SEL_THR_LEVEL: rdata = {thr_hi_q, thr_lo_q};
      SEL_CGP_LOOKAHEAD: rdata = 32'(lookahead_q);
      SEL_ERR_STATUS: rdata = {23'd0, err_overflow, 5'd0, 3'(err_held)};
      SEL_ERR_DROPPED: rdata = err_dropped;
      SEL_ERR_INFO: rdata = {err_head_repeats, 12'd0, err_head_kind};
      SEL_ERR_ADDR_LO: rdata = err_head_addr[31:0];
      SEL_ERR_ADDR_HI: rdata = 32'(err_head_addr[PA_W-1:32]);
      SEL_CNT_LO: rdata = cnt_value[cnt_idx][31:0];
      SEL_CNT_HI: rdata = 32'(cnt_shadow[cnt_idx]);
      default: rdata = '0;  // command registers and unmapped space
    endcase
    if (apb_req.pwrite || decode_err) begin
      rdata = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_q <= 1'b0;
      wr_sel_q <= SEL_NONE;
      slverr_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      captured_q <= decode || (captured_q && apb_req.psel && !apb_req.penable);
      if (decode) begin
        wr_sel_q <= (apb_req.pwrite && !decode_err) ? sel : SEL_NONE;
        slverr_q <= decode_err;
        rdata_q  <= rdata;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITES
  // ---------------------------------------------------------------------------
  // Writes take the access-phase data and strobes. Reserved bits are dropped.
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic [COUNTERS-1:0] cmd_bits;
  sel_e wr_sel;

  assign wdata = apb_req.pwdata;
  assign wstrb = apb_req.pstrb;
  assign wr_sel = access_done ? wr_sel_q : SEL_NONE;
  assign cmd_bits = COUNTERS'(merge_bytes('0, wdata, wstrb));

  assign err_pop = (wr_sel == SEL_ERR_CMD) && cmd_bits[0];
  assign err_clear = (wr_sel == SEL_ERR_CMD) && cmd_bits[1];
  assign cnt_clear = (wr_sel == SEL_CNT_CLEAR) ? cmd_bits[COUNTERS-1:0] : '0;

  ctrl_t ctrl_d;
  logic [15:0] wd_limit_d;
  logic [3:0] uc_enter_d;
  logic [4:0] pf_cap_d;
  logic [15:0] thr_window_d;
  logic [15:0] thr_hi_d;
  logic [15:0] thr_lo_d;
  logic [4:0] lookahead_d;

  always_comb begin
    logic [31:0] merged;
    logic [ 7:0] cap_req;

    ctrl_d = ctrl_q;
    wd_limit_d = wd_limit_q;
    uc_enter_d = uc_enter_q;
    pf_cap_d = pf_cap_q;
    thr_window_d = thr_window_q;
    thr_hi_d = thr_hi_q;
    thr_lo_d = thr_lo_q;
    lookahead_d = lookahead_q;
    merged = '0;
    cap_req = '0;

    unique case (wr_sel)
      SEL_CTRL: begin
        merged = merge_bytes(32'(ctrl_q), wdata, wstrb);
        ctrl_d = ctrl_t'(merged[8:0]);
      end
      SEL_WD_LIMIT: begin
        merged = merge_bytes(32'(wd_limit_q), wdata, wstrb);
        wd_limit_d = merged[15:0];
      end
      SEL_UC_ENTER: begin
        merged = merge_bytes(32'(uc_enter_q), wdata, wstrb);
        uc_enter_d = merged[3:0];
      end
      SEL_PF_CAP: begin
        // Requests above the build's MSHR share saturate to it.
        if (wstrb[0]) begin
          cap_req  = wdata[7:0];
          pf_cap_d = (cap_req > PF_CAP_MAX) ? PF_CAP_MAX[4:0] : cap_req[4:0];
        end
      end
      SEL_THR_WINDOW: begin
        merged = merge_bytes(32'(thr_window_q), wdata, wstrb);
        thr_window_d = merged[15:0];
      end
      SEL_THR_LEVEL: begin
        merged   = merge_bytes({thr_hi_q, thr_lo_q}, wdata, wstrb);
        thr_hi_d = merged[31:16];
        thr_lo_d = merged[15:0];
      end
      SEL_CGP_LOOKAHEAD: begin
        merged = merge_bytes(32'(lookahead_q), wdata, wstrb);
        lookahead_d = merged[4:0];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= CTRL_RESET;
      wd_limit_q <= WD_LIMIT_RESET;
      uc_enter_q <= UC_ENTER_RESET;
      pf_cap_q <= PF_CAP_MAX[4:0];
      thr_window_q <= THR_WINDOW_RESET;
      thr_hi_q <= THR_HI_RESET;
      thr_lo_q <= THR_LO_RESET;
      lookahead_q <= LOOKAHEAD_RESET;
      err_irq_q <= 1'b0;
    end else begin
      ctrl_q <= ctrl_d;
      wd_limit_q <= wd_limit_d;
      uc_enter_q <= uc_enter_d;
      pf_cap_q <= pf_cap_d;
      thr_window_q <= thr_window_d;
      thr_hi_q <= thr_hi_d;
      thr_lo_q <= thr_lo_d;
      lookahead_q <= lookahead_d;
      err_irq_q <= (err_held_next != '0) && ctrl_d.irq_en;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign err_irq = err_irq_q;

  always_comb begin
    settings = '0;
    settings.uc_en = ctrl_q.uc_en;
    settings.cgp_en = ctrl_q.cgp_en;
    settings.ftq_pf_en = ctrl_q.ftq_pf_en;
    settings.tage_en = ctrl_q.tage_en;
    settings.ittage_en = ctrl_q.ittage_en;
    settings.ras_en = ctrl_q.ras_en;
    settings.parity_en = ctrl_q.parity_en;
    settings.wd_en = ctrl_q.wd_en;
    settings.wd_limit = wd_limit_q;
    settings.uc_enter = uc_enter_q;
    settings.pf_cap = pf_cap_q;
    settings.throttle_window = thr_window_q;
    settings.throttle_hi = thr_hi_q;
    settings.throttle_lo = thr_lo_q;
    settings.cgp_lookahead = lookahead_q;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  // One cycle out of reset, so that a transfer standing at reset release is
  // not taken for a protocol error.
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  a_cap_fits :
  assert property (@(posedge clk) CFG.pf_mshr_cap < 32 && CFG.pf_mshr_cap > 0);
  a_sources :
  assert property (@(posedge clk) ERR_SOURCES > 0 && ERR_SOURCES <= 8);
  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q && apb_req.psel && apb_req.penable |->
      $past(
      apb_req.psel
  ) && (!$past(
      apb_req.penable
  ) || !$past(
      apb_rsp.pready
  )));
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_req.psel && !apb_req.penable |=> apb_req.psel && apb_req.penable);
  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q && apb_req.psel && apb_req.penable |->
      $stable(
      apb_req.paddr
  ) && $stable(
      apb_req.pwrite
  ) && (!apb_req.pwrite || ($stable(
      apb_req.pwdata
  ) && $stable(
      apb_req.pstrb
  ))));
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_rsp.pready |-> apb_req.psel && apb_req.penable);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_rsp.pslverr |-> apb_rsp.pready);
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_req.psel && !apb_req.penable |=> apb_rsp.pready);
  a_cap_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) pf_cap_q <= PF_CAP_MAX[4:0]);
  a_held_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(err_held) <= ERR_RECORDS);
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_irq == ((err_held != '0) && ctrl_q.irq_en));
  a_no_write_on_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    access_done && slverr_q |-> wr_sel == SEL_NONE);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
