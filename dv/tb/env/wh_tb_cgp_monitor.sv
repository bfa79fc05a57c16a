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
    R_FIRST_TOUCH,
    R_SITE_ABSENT,
    R_OUTSIDE_FP,
    R_END_TOP,
    R_END_NONE,
    R_END_LIMIT,
    R_BEHIND,
    R_HELD,
    R_PLACEHOLDER,
    R_STALE_WALK,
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
      "never_first_touch",
      "never_site_absent",
      "never_outside_footprint",
      "never_walk_ended_top",
      "never_walk_ended_none",
      "never_walk_ended_limit",
      "never_behind_at_restart",
      "never_held_at_distance",
      "never_under_placeholder",
      "dropped_older_walk",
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

  // What happened at the last call the BPU predicted
  typedef enum int {
    C_NONE,
    C_VISITED,
    C_PLACEHOLDER,
    C_BEHIND,
    C_ABSENT,
    C_ENDED
  } call_outcome_e;

  // Walker states and lookup kinds, as numbered in the walker
  localparam int W_IDLE = 0;
  localparam int W_READ = 1;
  localparam int W_CMP = 2;
  localparam int W_CLIMB = 4;
  localparam int W_ANSWER = 6;
  localparam int K_START = 0;
  localparam int K_CLIMB = 2;

  typedef struct {
    reason_e state;
    longint unsigned cycle;
  } status_t;

  // Bare mode only: the VA line stands for the PA line.
  status_t status[longint unsigned];
  bit seen[longint unsigned];
  int unsigned counts[R_COUNT];
  int unsigned misses;
  int unsigned requests;
  longint unsigned cycle;
  longint unsigned r1_line;
  longint unsigned r2_line;
  logic r1_cgp;
  logic r2_cgp;
  int unsigned window_start_pm;
  call_outcome_e last_call;
  reason_e last_end;

  // Walker and learning activity
  int unsigned restarts;
  int unsigned restart_empty;
  int unsigned restart_ended;
  int unsigned restart_placeholder;
  int unsigned restart_skipped;
  int unsigned restart_other;
  int unsigned skips;
  int unsigned clears;
  int unsigned retires;
  int unsigned absorbed;
  int unsigned walk_hits;
  int unsigned walk_misses;
  int unsigned start_misses;
  int unsigned climb_reads;
  int unsigned climb_hits;
  int unsigned climb_misses;
  int unsigned climb_unlearned;
  int unsigned miss_unlearned;
  bit learned[longint unsigned];  // set and tag of every call site learning has completed
  bit learned_addr[longint unsigned];
  bit predicted_addr[longint unsigned];
  int unsigned frames_unpredicted;
  int unsigned frames_unlearned;
  int unsigned ends[3];
  int unsigned stale_footprints;
  int unsigned learn_records;
  int unsigned learn_lost;
  int unsigned learn_writes;
  int unsigned fp_pushed;

  initial begin
    window_start_pm = 0;
    void'($value$plusargs("window_start_pm=%d", window_start_pm));
    last_call = C_NONE;
    last_end = R_END_TOP;
  end

  function automatic logic in_window();
    if (window_start_pm == 0) return 1'b1;
    if (wh_tb_top.env == null || wh_tb_top.env.axi == null) return 1'b0;
    return wh_tb_top.env.axi.window_open;
  endfunction

  function automatic longint unsigned link_key(wh_cgp_pkg::cgp_link_t link);
    return longint'({link.set, link.tag});
  endfunction

  function automatic logic walker_held();
    int st = int'(wh_tb_top.u_dut.u_cgp.u_walk.st_q);
    return !wh_tb_top.u_dut.u_cgp.u_walk.may_step
        && ((st == W_READ && int'(wh_tb_top.u_dut.u_cgp.u_walk.kind_q) != K_START) || st == W_CLIMB);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (wh_tb_top.u_dut.u_cgp.u_walk.restart) begin
        restarts++;
        if (wh_tb_top.u_dut.u_cgp.u_walk.trail_cnt_q == 0) restart_empty++;
        else if (!wh_tb_top.u_dut.u_cgp.u_walk.walk_live) restart_ended++;
        else if (wh_tb_top.u_dut.u_cgp.u_walk.trail_q[0].placeholder) restart_placeholder++;
        else restart_other++;
        if (!wh_tb_top.u_dut.u_cgp.u_walk.walk_live) last_call = C_ENDED;
        else last_call = C_BEHIND;
      end
      if (wh_tb_top.u_dut.u_cgp.u_walk.cp_valid_q && wh_tb_top.u_dut.u_cgp.u_walk.found) begin
        retires++;
        last_call = C_VISITED;
        if (wh_tb_top.u_dut.u_cgp.u_walk.retired > 1) skips++;
      end
      if (wh_tb_top.u_dut.u_cgp.u_walk.absorb) begin
        absorbed++;
        last_call = C_PLACEHOLDER;
      end
      if (wh_tb_top.u_dut.u_cgp.u_walk.cmp && !wh_tb_top.u_dut.u_cgp.u_walk.restart
          && !wh_tb_top.u_dut.u_cgp.u_walk.clear) begin
        if (int'(wh_tb_top.u_dut.u_cgp.u_walk.kind_q) == K_START) begin
          if (!wh_tb_top.u_dut.u_cgp.u_walk.hit) begin
            start_misses++;
            if (last_call == C_BEHIND || last_call == C_ENDED) last_call = C_ABSENT;
          end
        end else if (int'(wh_tb_top.u_dut.u_cgp.u_walk.kind_q) == K_CLIMB) begin
          if (wh_tb_top.u_dut.u_cgp.u_walk.hit) climb_hits++;
          else begin
            climb_misses++;
            if (!learned.exists(link_key(wh_tb_top.u_dut.u_cgp.u_walk.cur_q))) climb_unlearned++;
          end
        end else if (wh_tb_top.u_dut.u_cgp.u_walk.hit) walk_hits++;
        else begin
          walk_misses++;
          if (!learned.exists(link_key(wh_tb_top.u_dut.u_cgp.u_walk.cur_q))) miss_unlearned++;
        end
      end
      if (wh_tb_top.u_dut.u_cgp.u_walk.climb_go && !wh_tb_top.u_dut.u_cgp.u_walk.clear
          && !wh_tb_top.u_dut.u_cgp.u_walk.restart) climb_reads++;
      if (wh_tb_top.u_dut.u_cgp.u_walk.walk_end && !wh_tb_top.u_dut.u_cgp.u_walk.clear
          && !wh_tb_top.u_dut.u_cgp.u_walk.restart) begin
        if (int'(wh_tb_top.u_dut.u_cgp.u_walk.st_q) == W_ANSWER) last_end = R_END_NONE;
        else if (!wh_tb_top.u_dut.u_cgp.u_walk.climb_q.valid) last_end = R_END_TOP;
        else last_end = R_END_LIMIT;
        ends[int'(last_end) - int'(R_END_TOP)]++;
      end
      if (wh_tb_top.u_dut.u_cgp.clear && int'(wh_tb_top.u_dut.u_cgp.u_walk.st_q) != W_IDLE) clears++;
      if (wh_tb_top.u_dut.u_cgp.call_pred_valid)
        predicted_addr[longint'(wh_tb_top.u_dut.u_cgp.call_pred.ret_addr)] = 1'b1;
      if (int'(wh_tb_top.u_dut.u_cgp.u_walk.st_q) == W_ANSWER
          && wh_tb_top.u_dut.u_cgp.u_walk.answer_ok) begin
        if (!predicted_addr.exists(longint'(wh_tb_top.u_dut.u_cgp.ras_rsp.ret_addr)))
          frames_unpredicted++;
        if (!learned_addr.exists(longint'(wh_tb_top.u_dut.u_cgp.ras_rsp.ret_addr))) frames_unlearned++;
      end
      if (wh_tb_top.u_dut.u_cgp.u_learn.emit) begin
        learned_addr[longint'({wh_tb_top.u_dut.u_cgp.u_learn.fresh.ret_addr, 1'b0})] = 1'b1;
        learn_records++;
        learned[link_key(wh_cgp_pkg::link_of(wh_tb_top.u_dut.u_cgp.u_learn.fresh.ret_addr,
                                             wh_tb_top.u_dut.u_cgp.SET_W))] = 1'b1;
      end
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

  // A line never requested is charged to the last predicted call's outcome
  // and the walker's state at the miss. This is a heuristic: the bench does
  // not know which call's footprint should have held the line.
  function automatic reason_e never_why(longint unsigned line);
    if (!seen.exists(line)) return R_FIRST_TOUCH;
    case (last_call)
      C_ABSENT: return R_SITE_ABSENT;
      C_PLACEHOLDER: return R_PLACEHOLDER;
      C_BEHIND: return R_BEHIND;
      C_ENDED: return last_end;
      default: ;
    endcase
    if (int'(wh_tb_top.u_dut.u_cgp.u_walk.st_q) == W_IDLE) return last_end;
    if (walker_held()) return R_HELD;
    return R_OUTSIDE_FP;
  endfunction

  function automatic reason_e classify(longint unsigned line, logic merged);
    if (merged && status.exists(line) && status[line].state == R_IN_FLIGHT) return R_IN_FLIGHT;
    if (queued(line)) return R_QUEUED;
    if (wh_tb_top.u_dut.u_cgp.out_valid_q
        && longint'(wh_tb_top.u_dut.u_cgp.out_va_q[VA_W-1:LINE_OFF_W]) == line) begin
      return R_WAITING;
    end
    if (!status.exists(line) || cycle - status[line].cycle > STALE_CYCLES) return never_why(line);
    if (status[line].state == R_IN_FLIGHT) return merged ? R_IN_FLIGHT : R_EVICTED;
    return status[line].state;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // Footprints of an older walk
      if (wh_tb_top.u_dut.u_cgp.head_stale) begin
        longint unsigned base = longint'(wh_tb_top.u_dut.u_cgp.fq_q[0].base);
        stale_footprints++;
        for (int b = 0; b < 8; b++) begin
          if (wh_tb_top.u_dut.u_cgp.fq_q[0].fp[b]) mark(base + b, R_STALE_WALK);
        end
      end

      // R0: accept and filter
      if (wh_tb_top.u_dut.u_icache.u_prefetch.take && wh_tb_top.u_dut.u_icache.u_prefetch.pick_cgp) begin
        longint unsigned line = longint'(wh_tb_top.u_dut.u_icache.u_prefetch.cgp_req.va[VA_W-1:LINE_OFF_W]);
        requests++;
        seen[line] = 1'b1;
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
          if (in_window()) begin
            counts[why]++;
            if (why >= R_FIRST_TOUCH && why <= R_PLACEHOLDER) counts[R_NEVER]++;
            misses++;
          end
          seen[line] = 1'b1;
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
    $display("  climbs: %0d frame reads, %0d table hits, %0d table misses (%0d never learned)",
             climb_reads, climb_hits, climb_misses, climb_unlearned);
    $display("  walk misses never learned: %0d; frames answered with an address never predicted %0d, never learned %0d",
             miss_unlearned, frames_unpredicted, frames_unlearned);
    $display("  walks ended: %0d nothing left to climb, %0d answered none, %0d climb limit; %0d emptied while walking",
             ends[0], ends[1], ends[2], clears);
    $display("  trail: %0d retires past the head, %0d footprints of older walks dropped", skips,
             stale_footprints);
    $display("  restarts: %0d trail empty, %0d walk ended, %0d placeholder, %0d other",
             restart_empty, restart_ended, restart_placeholder, restart_other);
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
