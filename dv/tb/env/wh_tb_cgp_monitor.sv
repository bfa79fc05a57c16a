// Bench monitor that gives the reason why the call-graph prefetcher did not cover each demand miss.
module wh_tb_cgp_monitor
  import wh_pkg::*;
#(
    parameter int unsigned STALE_CYCLES = 20000
) (
    input logic clk,
    input logic rst_n
);

  typedef enum int {
    R_NEVER,
    R_QUEUED,
    R_WAITING,
    R_FILTER,
    R_ITLB,
    R_PROBE,
    R_MSHR_MATCH,
    R_CAP,
    R_NO_MSHR,
    R_FLUSHED,
    R_IN_FLIGHT,
    R_EVICTED,
    R_COUNT
  } reason_e;

  localparam string NAMES[R_COUNT] = '{
      "never_requested",
      "queued_in_prefetcher",
      "waiting_at_icache_port",
      "dropped_filter",
      "dropped_itlb",
      "dropped_probe",
      "dropped_mshr_match",
      "dropped_cap",
      "dropped_no_mshr",
      "dropped_flush",
      "issued_in_flight",
      "filled_evicted"
  };

  typedef struct {
    reason_e state;
    longint unsigned cycle;
  } status_t;

  // Bare mode only: the VA line stands for the PA line.
  status_t status[longint unsigned];
  int unsigned counts[R_COUNT];
  int unsigned misses;
  int unsigned requests;
  longint unsigned cycle;
  longint unsigned r1_line;
  longint unsigned r2_line;
  logic r1_cgp;
  logic r2_cgp;

  function automatic void mark(longint unsigned line, reason_e state);
    status_t s;
    s.state = state;
    s.cycle = cycle;
    status[line] = s;
  endfunction

  function automatic logic queued(longint unsigned line);
    for (int i = 0; i < wh_tb_top.u_dut.u_cgp.fq_cnt_q; i++) begin
      longint unsigned base = longint'(wh_tb_top.u_dut.u_cgp.fq_q[i].base);
      for (int b = 0; b < 8; b++) begin
        if (wh_tb_top.u_dut.u_cgp.fq_q[i].fp[b] && base + b == line) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic reason_e classify(longint unsigned line, logic merged);
    if (merged && status.exists(line) && status[line].state == R_IN_FLIGHT) return R_IN_FLIGHT;
    if (queued(line)) return R_QUEUED;
    if (wh_tb_top.u_dut.u_cgp.out_valid_q
        && longint'(wh_tb_top.u_dut.u_cgp.out_va_q[VA_W-1:LINE_OFF_W]) == line) begin
      return R_WAITING;
    end
    if (!status.exists(line) || cycle - status[line].cycle > STALE_CYCLES) return R_NEVER;
    if (status[line].state == R_IN_FLIGHT) return merged ? R_IN_FLIGHT : R_EVICTED;
    return status[line].state;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // R0: accept and filter
      if (wh_tb_top.u_dut.u_icache.u_pf.take && wh_tb_top.u_dut.u_icache.u_pf.pick_cgp) begin
        longint unsigned line = longint'(wh_tb_top.u_dut.u_icache.u_pf.cgp_req.va[VA_W-1:LINE_OFF_W]);
        requests++;
        if (!wh_tb_top.u_dut.u_icache.u_pf.go) begin
          mark(line, wh_tb_top.u_dut.u_icache.u_pf.flt_hit ? R_FILTER : R_FLUSHED);
        end
      end
      r1_cgp <= wh_tb_top.u_dut.u_icache.u_pf.go && wh_tb_top.u_dut.u_icache.u_pf.pick_cgp;
      r1_line <= longint'(wh_tb_top.u_dut.u_icache.u_pf.req_line);

      // R1: translation and probe
      if (r1_cgp && !wh_tb_top.u_dut.u_icache.u_pf.r1_pass) begin
        if (!wh_tb_top.u_dut.u_icache.u_pf.xl_ok) mark(r1_line, R_ITLB);
        else if (wh_tb_top.u_dut.u_icache.u_pf.probe_hit
                 || wh_tb_top.u_dut.u_icache.u_pf.probe_bad) mark(r1_line, R_PROBE);
        else mark(r1_line, R_FLUSHED);
      end
      r2_cgp <= r1_cgp && wh_tb_top.u_dut.u_icache.u_pf.r1_pass;
      r2_line <= r1_line;

      // R2: MSHR match and allocation
      if (r2_cgp) begin
        if (wh_tb_top.u_dut.u_icache.u_pf.alloc_grant) mark(r2_line, R_IN_FLIGHT);
        else if (wh_tb_top.u_dut.u_icache.u_pf.m_hit) mark(r2_line, R_MSHR_MATCH);
        else if (!wh_tb_top.u_dut.u_icache.u_pf.class_ok) mark(r2_line, R_CAP);
        else if (wh_tb_top.u_dut.u_icache.u_pf.r2_stale_q) mark(r2_line, R_PROBE);
        else mark(r2_line, R_NO_MSHR);
      end

      // Demand misses, both lines of a block
      for (int l = 0; l < 2; l++) begin
        if (wh_tb_top.u_dut.u_icache.u_f2.dm_event[l]) begin
          longint unsigned line = longint'(wh_tb_top.u_dut.u_icache.f2_line[l]);
          reason_e why = classify(line, wh_tb_top.u_dut.u_icache.m_hit[l]);
          counts[why]++;
          misses++;
          status.delete(line);
        end
      end
    end
  end

  function automatic void report();
    if (!wh_tb_top.u_dut.settings.cgp_en) return;
    $display("call-graph prefetch: %0d demand misses, %0d line requests taken at the I-cache",
             misses, requests);
    $display("  %-26s %8s %7s", "reason", "misses", "share");
    for (int r = 0; r < R_COUNT; r++) begin
      $display("  %-26s %8d %6.1f%%", NAMES[r], counts[r],
               misses == 0 ? 0.0 : 100.0 * real'(counts[r]) / real'(misses));
      $display("measure: cgp_miss_%s %0d", NAMES[r], counts[r]);
    end
  endfunction

endmodule
