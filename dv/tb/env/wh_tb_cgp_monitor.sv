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
    R_ABSENT_NEVER,
    R_ABSENT_REPLACED,
    R_ABSENT_FULL,
    R_SLOT_NOT_FOUND,
    R_PLACEHOLDER,
    R_END_TOP,
    R_END_NONE,
    R_END_LIMIT,
    R_BEHIND,
    R_LEFT_WALK,
    R_HELD,
    R_OUTSIDE_FP,
    R_STALE_WALK,
    R_QUEUED,
    R_WAITING,
    R_FILTER,
    R_ITLB,
    R_PROBE,
    R_MSHR_MATCH,
    R_CAP,
    R_FLUSHED,
    R_IN_FLIGHT,
    R_EVICTED,
    R_COUNT
  } reason_e;

  localparam string NAMES[R_COUNT] = '{
      "never_requested",
      "never_first_touch",
      "never_entry_never_learned",
      "never_entry_replaced",
      "never_entry_set_full",
      "never_slot_not_found",
      "never_under_placeholder",
      "never_walk_ended_top",
      "never_walk_ended_none",
      "never_walk_ended_limit",
      "never_behind_at_restart",
      "never_left_the_walk",
      "never_held_at_distance",
      "never_outside_footprint",
      "dropped_older_walk",
      "queued_in_prefetcher",
      "waiting_at_icache_port",
      "dropped_filter",
      "dropped_itlb",
      "dropped_probe",
      "dropped_mshr_match",
      "dropped_cap",
      "dropped_flush",
      "issued_in_flight",
      "filled_evicted"
  };

  // Walker states and read kinds, as numbered in the walker
  localparam int W_IDLE = 0;
  localparam int W_WAIT = 2;
  localparam int W_SLOT = 3;
  localparam int W_POP = 4;
  localparam int W_CLIMB = 6;
  localparam int W_ANSWER = 8;
  localparam int K_START = 0;
  localparam int K_CLIMB = 1;
  localparam int K_CALLEE = 2;
  localparam int K_TOP = 3;
  localparam int K_CONT = 4;
  localparam int KINDS = 5;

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
  int unsigned pair_requests;
  longint unsigned cycle;
  int unsigned window_start_pm;
  reason_e last_call;  // what the last predicted call left behind
  reason_e last_end;

  // Table residence by set and tag, from the learning writes
  bit ever_resident[longint unsigned];
  bit refused[longint unsigned];

  // Walker and learning activity
  int unsigned restarts;
  int unsigned restart_empty;
  int unsigned restart_ended;
  int unsigned restart_placeholder;
  int unsigned restart_other;
  int unsigned retires;
  int unsigned consumed;
  int unsigned skips;
  int unsigned absorbed;
  int unsigned clears;
  int unsigned slot_steps;
  int unsigned leaf_steps;
  int unsigned pops;
  int unsigned reads[KINDS];
  int unsigned read_misses[KINDS];
  int unsigned miss_never[KINDS];
  int unsigned miss_replaced[KINDS];
  int unsigned miss_full[KINDS];
  int unsigned seek_not_found[KINDS];
  int unsigned placeholders;
  int unsigned climb_reads;
  int unsigned ends[3];
  int unsigned held_cycles;
  int unsigned dropped_footprints;
  int unsigned learn_parts;
  int unsigned learn_writes;
  int unsigned learn_refused;
  int unsigned fp_pushed;
  longint unsigned state_cycles[9];  // by walker state

  initial begin
    window_start_pm = 0;
    void'($value$plusargs("window_start_pm=%d", window_start_pm));
    last_call = R_OUTSIDE_FP;
    last_end  = R_END_TOP;
  end

  function automatic logic in_window();
    if (window_start_pm == 0) return 1'b1;
    if (wh_tb_top.env == null || wh_tb_top.env.axi == null) return 1'b0;
    return wh_tb_top.env.axi.window_open;
  endfunction

  function automatic longint unsigned key_code(wh_cgp_pkg::cgp_key_t key);
    return longint'({key.set, key.tag});
  endfunction

  function automatic reason_e absent_why(longint unsigned key);
    if (ever_resident.exists(key)) return R_ABSENT_REPLACED;
    if (refused.exists(key)) return R_ABSENT_FULL;
    return R_ABSENT_NEVER;
  endfunction

  function automatic logic walker_held();
    int st = int'(wh_tb_top.u_dut.u_cgp.u_walk.st_q);
    return !wh_tb_top.u_dut.u_cgp.u_walk.trail_room
        && (st == W_SLOT || st == W_POP || st == W_CLIMB);
  endfunction

  // ---------------------------------------------------------------------------
  // LEARNING AND WALKER
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    longint unsigned key;
    int kind;
    int st;
    if (rst_n) begin
      st   = int'(wh_tb_top.u_dut.u_cgp.u_walk.st_q);
      kind = int'(wh_tb_top.u_dut.u_cgp.u_walk.kind_q);
      if (st < 9) state_cycles[st]++;

      // Learning writes decide which parts are resident.
      if (wh_tb_top.u_dut.u_cgp.op_pop) learn_parts++;
      if (wh_tb_top.u_dut.u_cgp.port_write) learn_writes++;
      if (wh_tb_top.u_dut.u_cgp.lr_cmp_q) begin
        key = key_code(wh_tb_top.u_dut.u_cgp.lr_key);
        if ((|wh_tb_top.u_dut.u_cgp.lr_hit) || wh_tb_top.u_dut.u_cgp.lr_found) begin
          ever_resident[key] = 1'b1;
        end else begin
          refused[key] = 1'b1;
          learn_refused++;
        end
      end

      // Predicted calls
      if (wh_tb_top.u_dut.u_cgp.u_walk.restart) begin
        restarts++;
        if (wh_tb_top.u_dut.u_cgp.u_walk.trail_cnt == 0) begin
          if (st == W_IDLE) begin
            restart_ended++;
            last_call = last_end;
          end else begin
            restart_empty++;
            last_call = R_BEHIND;
          end
        end else if (st == W_IDLE) begin
          restart_ended++;
          last_call = last_end;
        end else if (wh_tb_top.u_dut.u_cgp.u_walk.u_trail.trail_q[0].placeholder) begin
          restart_placeholder++;
          last_call = R_PLACEHOLDER;
        end else begin
          restart_other++;
          last_call = R_LEFT_WALK;
        end
      end
      if (wh_tb_top.u_dut.u_cgp.u_walk.retire) begin
        retires++;
        last_call = R_OUTSIDE_FP;
        if (wh_tb_top.u_dut.u_cgp.u_walk.u_trail.match_next > 1) skips++;
      end
      if (wh_tb_top.u_dut.u_cgp.u_walk.consume) begin
        consumed++;
        last_call = R_OUTSIDE_FP;
      end
      if (wh_tb_top.u_dut.u_cgp.u_walk.absorb) begin
        absorbed++;
        last_call = R_PLACEHOLDER;
      end

      // Table reads
      if (st == W_WAIT && !wh_tb_top.u_dut.u_cgp.u_walk.restart && !wh_tb_top.u_dut.u_cgp.clear) begin
        key = key_code(wh_tb_top.u_dut.u_cgp.u_walk.key);
        reads[kind]++;
        if (!wh_tb_top.u_dut.u_cgp.u_walk.rd_hit) begin
          read_misses[kind]++;
          case (absent_why(
              key
          ))
            R_ABSENT_REPLACED: miss_replaced[kind]++;
            R_ABSENT_FULL: miss_full[kind]++;
            default: miss_never[kind]++;
          endcase
          if (kind == K_START && wh_tb_top.u_dut.u_cgp.u_walk.part_q == 0) begin
            last_call = absent_why(key);
          end
        end else if ((kind == K_START || kind == K_CLIMB) && !wh_tb_top.u_dut.u_cgp.u_walk.seek_found
                     && !(wh_tb_top.u_dut.u_cgp.u_walk.sel.cont
                          && wh_tb_top.u_dut.u_cgp.u_walk.more_parts)) begin
          seek_not_found[kind]++;
          if (kind == K_START) last_call = R_SLOT_NOT_FOUND;
        end
      end
      if (wh_tb_top.u_dut.u_cgp.u_walk.slot_go) begin
        slot_steps++;
        if (!wh_tb_top.u_dut.u_cgp.u_walk.cur_calls) leaf_steps++;
      end
      if (wh_tb_top.u_dut.u_cgp.u_walk.pop_go) pops++;
      if (wh_tb_top.u_dut.u_cgp.u_walk.trail_push
          && wh_tb_top.u_dut.u_cgp.u_walk.trail_in.placeholder)
        placeholders++;
      if (walker_held()) held_cycles++;
      if (wh_tb_top.u_dut.u_cgp.u_walk.climb_go) climb_reads++;

      // Walk ends
      if (!wh_tb_top.u_dut.u_cgp.clear && !wh_tb_top.u_dut.u_cgp.u_walk.restart) begin
        if (st == W_CLIMB && wh_tb_top.u_dut.u_cgp.u_walk.climb_none) begin
          last_end = R_END_TOP;
          ends[0]++;
        end else if (st == W_CLIMB && wh_tb_top.u_dut.u_cgp.u_walk.climb_limit) begin
          last_end = R_END_LIMIT;
          ends[2]++;
        end else if (st == W_ANSWER && !wh_tb_top.u_dut.u_cgp.u_walk.answer_ok) begin
          last_end = R_END_NONE;
          ends[1]++;
        end
      end
      if (wh_tb_top.u_dut.u_cgp.clear && st != W_IDLE) clears++;
      if (wh_tb_top.u_dut.u_cgp.new_walk) dropped_footprints += wh_tb_top.u_dut.u_cgp.fq_cnt_q;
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
    longint unsigned base;
    for (int i = 0; i < wh_tb_top.u_dut.u_cgp.fq_cnt_q; i++) begin
      base = longint'(wh_tb_top.u_dut.u_cgp.fq_q[i].base);
      for (int b = 0; b < 8; b++) begin
        if (wh_tb_top.u_dut.u_cgp.fq_q[i].fp[b] && base + b == line) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic waiting(longint unsigned line);
    longint unsigned pair;
    if (!wh_tb_top.u_dut.u_cgp.out_valid_q) return 1'b0;
    pair = longint'(wh_tb_top.u_dut.u_cgp.out_req_q.first.pair);
    for (int b = 0; b < 2; b++) begin
      if (wh_tb_top.u_dut.u_cgp.out_req_q.first.lines[b] && pair * 2 + b == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A line never requested is charged to the last predicted call's outcome
  // and the walker's state at the miss. This is a heuristic: the bench does
  // not know which call's footprint should have held the line.
  function automatic reason_e never_why(longint unsigned line);
    if (!seen.exists(line)) return R_FIRST_TOUCH;
    if (last_call != R_OUTSIDE_FP) return last_call;
    if (int'(wh_tb_top.u_dut.u_cgp.u_walk.st_q) == W_IDLE) return last_end;
    if (walker_held()) return R_HELD;
    return R_OUTSIDE_FP;
  endfunction

  function automatic reason_e classify(longint unsigned line, logic merged);
    if (merged && status.exists(line) && status[line].state == R_IN_FLIGHT) return R_IN_FLIGHT;
    if (queued(line)) return R_QUEUED;
    if (waiting(line)) return R_WAITING;
    if (!status.exists(line) || cycle - status[line].cycle > STALE_CYCLES) return never_why(line);
    if (status[line].state == R_IN_FLIGHT) return merged ? R_IN_FLIGHT : R_EVICTED;
    return status[line].state;
  endfunction

  // ---------------------------------------------------------------------------
  // I-CACHE PREFETCH PATH
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    longint unsigned line;
    longint unsigned pair;
    logic [3:0] left;
    reason_e why;
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // Footprints of a walk that a restart ended
      if (wh_tb_top.u_dut.u_cgp.new_walk) begin
        for (int i = 0; i < wh_tb_top.u_dut.u_cgp.fq_cnt_q; i++) begin
          for (int b = 0; b < 8; b++) begin
            if (wh_tb_top.u_dut.u_cgp.fq_q[i].fp[b]) begin
              mark(longint'(wh_tb_top.u_dut.u_cgp.fq_q[i].base) + b, R_STALE_WALK);
            end
          end
        end
      end

      // Requests taken at the port, and lines the filter drops
      if (wh_tb_top.u_dut.u_icache.u_prefetch.cgp_in) begin
        left = wh_tb_top.u_dut.u_icache.u_prefetch.cgp_left;
        pair_requests++;
        for (int b = 0; b < 4; b++) begin
          if (wh_tb_top.u_dut.u_icache.u_prefetch.cgp_in_g.lines[b]) begin
            pair = {longint'(wh_tb_top.u_dut.u_icache.u_prefetch.cgp_in_g.page),
                    4'(wh_tb_top.u_dut.u_icache.u_prefetch.cgp_in_g.hi[b/2]), 1'(b / 2)};
            line = pair * 2 + b % 2;
            requests++;
            seen[line] = 1'b1;
            if (!left[b]) mark(line, R_FILTER);
          end
        end
      end

      // Translation and probe
      if (wh_tb_top.u_dut.u_icache.u_prefetch.p1_valid_q && wh_tb_top.u_dut.u_icache.u_prefetch.p1_pf_q) begin
        for (int b = 0; b < 4; b++) begin
          if (wh_tb_top.u_dut.u_icache.u_prefetch.p1_lines_q[b]) begin
            line = longint'(wh_tb_top.u_dut.u_icache.u_prefetch.p1_line[b]);
            if (!wh_tb_top.u_dut.u_icache.u_prefetch.xl_ok) mark(line, R_ITLB);
            else if (wh_tb_top.u_dut.u_icache.u_prefetch.present[b]
                     || wh_tb_top.u_dut.u_icache.u_prefetch.bad[b]) begin
              mark(line, R_PROBE);
            end
          end
        end
      end

      // Allocation at the head of the line queue
      if (wh_tb_top.u_dut.u_icache.u_prefetch.h_valid && wh_tb_top.u_dut.u_icache.u_prefetch.q_pf_q[0]) begin
        line = longint'(wh_tb_top.u_dut.u_icache.u_prefetch.q_line_q[0]);
        if (wh_tb_top.u_dut.u_icache.u_prefetch.alloc_grant) mark(line, R_IN_FLIGHT);
        else if (wh_tb_top.u_dut.u_icache.u_prefetch.h_drop) begin
          if (wh_tb_top.u_dut.u_icache.u_prefetch.m_hit) mark(line, R_MSHR_MATCH);
          else if (!wh_tb_top.u_dut.u_icache.u_prefetch.class_ok) mark(line, R_CAP);
          else if (wh_tb_top.u_dut.u_icache.u_prefetch.q_stale_q[0]) mark(line, R_PROBE);
          else mark(line, R_FLUSHED);
        end
      end

      // Demand misses, both lines of a block
      for (int l = 0; l < 2; l++) begin
        if (wh_tb_top.u_dut.u_icache.u_f2.dm_event[l]) begin
          line = longint'(wh_tb_top.u_dut.u_icache.f2_line[l]);
          why  = classify(line, wh_tb_top.u_dut.u_icache.m_hit[l]);
          if (in_window()) begin
            counts[why]++;
            if (why >= R_FIRST_TOUCH && why <= R_OUTSIDE_FP) counts[R_NEVER]++;
            misses++;
          end
          seen[line] = 1'b1;
          status.delete(line);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REPORT
  // ---------------------------------------------------------------------------
  function automatic void report();
    string kinds[KINDS] = '{"restart", "climb", "callee", "restart callee", "next part"};
    if (!wh_tb_top.u_dut.settings.cgp_en) return;
    $display("call-graph prefetch: %0d demand misses, %0d pairs (%0d lines) taken at the I-cache",
             misses, pair_requests, requests);
    $display("  walker: %0d restarts, %0d trail retires, %0d visited at the walker, %0d absorbed",
             restarts, retires, consumed, absorbed);
    $display("  steps: %0d slots (%0d leaves), %0d pops, %0d placeholders, %0d footprints queued",
             slot_steps, leaf_steps, pops, placeholders, fp_pushed);
    for (int k = 0; k < KINDS; k++) begin
      $display(
          "  %-15s reads %6d, entry absent %6d (never learned %0d, replaced %0d, set full %0d), slot not found %0d",
          kinds[k], reads[k], read_misses[k], miss_never[k], miss_replaced[k], miss_full[k],
          seek_not_found[k]);
    end
    $display("  climbs: %0d frame reads", climb_reads);
    $display(
        "  walker cycles: %0d idle, %0d read, %0d read answer, %0d slot, %0d pop, %0d unknown caller, %0d climb, %0d frame read, %0d frame answer",
        state_cycles[0], state_cycles[1], state_cycles[2], state_cycles[3], state_cycles[4],
        state_cycles[5], state_cycles[6], state_cycles[7], state_cycles[8]);
    $display(
        "  walks ended: %0d nothing left to climb, %0d answered none, %0d climb limit; %0d emptied while walking",
        ends[0], ends[1], ends[2], clears);
    $display(
        "  trail: %0d retires past the head, %0d cycles held at the distance, %0d footprints dropped at restarts",
        skips, held_cycles, dropped_footprints);
    $display(
        "  restarts: %0d behind with the trail empty, %0d walk ended, %0d placeholder, %0d left the walk",
        restart_empty, restart_ended, restart_placeholder, restart_other);
    $display("  learning: %0d parts, %0d table writes, %0d refused in full sets", learn_parts,
             learn_writes, learn_refused);
    $display("  %-28s %8s %7s", "reason", "misses", "share");
    for (int r = 0; r < R_COUNT; r++) begin
      $display("  %-28s %8d %6.1f%%", NAMES[r], counts[r],
               misses == 0 ? 0.0 : 100.0 * real'(counts[r]) / real'(misses));
      $display("measure: cgp_miss_%s %0d", NAMES[r], counts[r]);
    end
  endfunction

endmodule
