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

  // Walker and learning activity
  int unsigned restarts;
  int unsigned restart_empty;
  int unsigned restart_absorb;
  int unsigned restart_skipped;
  int unsigned restart_other;
  int unsigned shown;
  int unsigned skips;
  int unsigned restart_busy;
  int unsigned restart_distance;
  int unsigned walks_ended;
  int unsigned clears;
  int unsigned retires;
  int unsigned absorbed;
  int unsigned walk_hits;
  int unsigned walk_misses;
  int unsigned start_misses;
  int unsigned learn_records;
  int unsigned learn_lost;
  int unsigned learn_writes;
  int unsigned fp_pushed;

  always @(posedge clk) begin
    if (rst_n) begin
      if (wh_tb_top.u_dut.u_cgp.u_walk.restart) begin
        restarts++;
        if (wh_tb_top.u_dut.u_cgp.u_walk.trail_cnt_q == 0) begin
          restart_empty++;
          if (wh_tb_top.u_dut.u_cgp.u_walk.st_q != 0) restart_busy++;
          if (wh_tb_top.u_dut.u_cgp.u_walk.st_q == 1
              && !wh_tb_top.u_dut.u_cgp.u_walk.may_read) restart_distance++;
        end
        else if (wh_tb_top.u_dut.u_cgp.u_walk.trail_q[0].placeholder) restart_absorb++;
        else begin
          int found;
          found = -1;
          for (int i = wh_tb_top.u_dut.u_cgp.u_walk.trail_cnt_q - 1; i >= 1; i--) begin
            if (!wh_tb_top.u_dut.u_cgp.u_walk.trail_q[i].placeholder
                && wh_tb_top.u_dut.u_cgp.u_walk.trail_q[i].set == wh_tb_top.u_dut.u_cgp.u_walk.cp_link_q.set
                && wh_tb_top.u_dut.u_cgp.u_walk.trail_q[i].tag == wh_tb_top.u_dut.u_cgp.u_walk.cp_link_q.tag)
              found = i;
          end
          if (found > 0) restart_skipped++;
          else restart_other++;
          if (shown < 30) begin
            shown++;
            $display("cgp restart: cycle %0d set %h tag %h, head set %h tag %h, trail %0d, found at %0d, walker state %0d",
                     cycle, wh_tb_top.u_dut.u_cgp.u_walk.cp_link_q.set,
                     wh_tb_top.u_dut.u_cgp.u_walk.cp_link_q.tag,
                     wh_tb_top.u_dut.u_cgp.u_walk.trail_q[0].set,
                     wh_tb_top.u_dut.u_cgp.u_walk.trail_q[0].tag,
                     wh_tb_top.u_dut.u_cgp.u_walk.trail_cnt_q, found,
                     wh_tb_top.u_dut.u_cgp.u_walk.st_q);
          end
        end
      end
      if (wh_tb_top.u_dut.u_cgp.u_walk.cp_valid_q && wh_tb_top.u_dut.u_cgp.u_walk.found) begin
        retires++;
        if (wh_tb_top.u_dut.u_cgp.u_walk.retired > 1) skips++;
      end
      if (wh_tb_top.u_dut.u_cgp.u_walk.absorb) absorbed++;
      if (wh_tb_top.u_dut.u_cgp.u_walk.cmp && !wh_tb_top.u_dut.u_cgp.u_walk.restart
          && !wh_tb_top.u_dut.u_cgp.u_walk.clear) begin
        if (wh_tb_top.u_dut.u_cgp.u_walk.hit) walk_hits++;
        else if (wh_tb_top.u_dut.u_cgp.u_walk.start_q) start_misses++;
        else walk_misses++;
      end
      if (wh_tb_top.u_dut.u_cgp.u_walk.st_q == 3 && wh_tb_top.u_dut.u_cgp.u_walk.sp_q == 0) walks_ended++;
      if (wh_tb_top.u_dut.u_cgp.clear && wh_tb_top.u_dut.u_cgp.u_walk.st_q != 0) clears++;
      if (wh_tb_top.u_dut.u_cgp.u_learn.emit) learn_records++;
      if (wh_tb_top.u_dut.u_cgp.u_learn.lost) learn_lost++;
      if (wh_tb_top.u_dut.u_cgp.port_write) learn_writes++;
      fp_pushed += wh_tb_top.u_dut.u_cgp.fq_push[0] + wh_tb_top.u_dut.u_cgp.fq_push[1];
    end
  end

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
      if (wh_tb_top.u_dut.u_icache.u_prefetch.take && wh_tb_top.u_dut.u_icache.u_prefetch.pick_cgp) begin
        longint unsigned line = longint'(wh_tb_top.u_dut.u_icache.u_prefetch.cgp_req.va[VA_W-1:LINE_OFF_W]);
        requests++;
        if (!wh_tb_top.u_dut.u_icache.u_prefetch.go) begin
          mark(line, wh_tb_top.u_dut.u_icache.u_prefetch.flt_hit ? R_FILTER : R_FLUSHED);
        end
      end
      r1_cgp  <= wh_tb_top.u_dut.u_icache.u_prefetch.go && wh_tb_top.u_dut.u_icache.u_prefetch.pick_cgp;
      r1_line <= longint'(wh_tb_top.u_dut.u_icache.u_prefetch.req_line);

      // R1: translation and probe
      if (r1_cgp && !wh_tb_top.u_dut.u_icache.u_prefetch.r1_pass) begin
        if (!wh_tb_top.u_dut.u_icache.u_prefetch.xl_ok) mark(r1_line, R_ITLB);
        else if (wh_tb_top.u_dut.u_icache.u_prefetch.probe_hit || wh_tb_top.u_dut.u_icache.u_prefetch.probe_bad)
          mark(r1_line, R_PROBE);
        else mark(r1_line, R_FLUSHED);
      end
      r2_cgp  <= r1_cgp && wh_tb_top.u_dut.u_icache.u_prefetch.r1_pass;
      r2_line <= r1_line;

      // R2: MSHR match and allocation
      if (r2_cgp) begin
        if (wh_tb_top.u_dut.u_icache.u_prefetch.alloc_grant) mark(r2_line, R_IN_FLIGHT);
        else if (wh_tb_top.u_dut.u_icache.u_prefetch.m_hit) mark(r2_line, R_MSHR_MATCH);
        else if (!wh_tb_top.u_dut.u_icache.u_prefetch.class_ok) mark(r2_line, R_CAP);
        else if (wh_tb_top.u_dut.u_icache.u_prefetch.r2_stale_q) mark(r2_line, R_PROBE);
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
    $display("  walker: %0d restarts, %0d trail retires, %0d absorbed, %0d hits, %0d misses, %0d start misses, %0d footprints",
             restarts, retires, absorbed, walk_hits, walk_misses, start_misses, fp_pushed);
    $display("  trail: %0d retires past the head", skips);
    $display("  walks: %0d ended, %0d emptied while walking; trail-empty restarts with the walker busy %0d",
             walks_ended, clears, restart_busy);
    $display("  restarts: %0d trail empty, %0d placeholder limit, %0d call skipped by the BPU, %0d other",
             restart_empty, restart_absorb, restart_skipped, restart_other);
    $display("  learning: %0d records, %0d lost, %0d table writes", learn_records, learn_lost,
             learn_writes);
    $display("  %-26s %8s %7s", "reason", "misses", "share");
    for (int r = 0; r < R_COUNT; r++) begin
      $display("  %-26s %8d %6.1f%%", NAMES[r], counts[r],
               misses == 0 ? 0.0 : 100.0 * real'(counts[r]) / real'(misses));
      $display("measure: cgp_miss_%s %0d", NAMES[r], counts[r]);
    end
  endfunction

endmodule
