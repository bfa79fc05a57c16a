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
  localparam int W_READ = 1;
  localparam int W_WAIT = 2;
  localparam int W_SLOT = 3;
  localparam int W_POP = 4;
  localparam int W_MISS = 5;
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

  // Walker counts inside the measurement window
  typedef struct {
    longint unsigned cycles;
    longint unsigned idle;
    longint unsigned held;
    longint unsigned queue_stalls;
    longint unsigned port_stalls;
    longint unsigned icache_waits;
    longint unsigned icache_takes;
    longint unsigned states[9];
    int unsigned calls;
    int unsigned restarts;
    int unsigned behind;
    int unsigned ended;
    int unsigned placeholder;
    int unsigned left_walk;
    int unsigned retires;
    int unsigned absorbed;
    int unsigned emptied;
    int unsigned reads;
    int unsigned climbs;
    int unsigned slots;
    int unsigned leaves;
    int unsigned pops;
  } window_t;

  // Lead of a requested line: request and fill to its first fetch lookup
  localparam int LEAD_BINS = 8;
  localparam int LEAD_EDGE[LEAD_BINS] = '{0, 4, 16, 32, 64, 128, 256, 512};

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
  window_t win;
  longint unsigned asked_at[longint unsigned];  // requested lines not yet fetched
  longint unsigned filled_at[longint unsigned];
  int unsigned lead_count[LEAD_BINS];
  int unsigned fill_lead_count[LEAD_BINS];
  longint unsigned lead_sum;
  longint unsigned fill_lead_sum;
  int unsigned leads;
  int unsigned fill_leads;
  int unsigned fetched_unfilled;  // fetch lookup before the fill's first beat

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

  function automatic int lead_bin(longint unsigned lead);
    for (int b = LEAD_BINS - 1; b > 0; b--) begin
      if (lead >= longint'(LEAD_EDGE[b])) return b;
    end
    return 0;
  endfunction

  function automatic logic walker_queue_stall();
    int st = int'(wh_tb_top.u_dut.u_cgp.u_walk.st_q);
    if (st == W_SLOT) begin
      return wh_tb_top.u_dut.u_cgp.u_walk.have_slot && !wh_tb_top.u_dut.u_cgp.u_walk.fq_room2;
    end
    if (st == W_POP) begin
      return wh_tb_top.u_dut.u_cgp.u_walk.sp_q != 0 && !wh_tb_top.u_dut.u_cgp.u_walk.fq_room;
    end
    return st == W_MISS && !wh_tb_top.u_dut.u_cgp.u_walk.fq_room;
  endfunction

  // ---------------------------------------------------------------------------
  // WINDOW COUNTS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int st;
    if (rst_n && in_window()) begin
      st = int'(wh_tb_top.u_dut.u_cgp.u_walk.st_q);
      win.cycles++;
      if (st < 9) win.states[st]++;
      if (st == W_IDLE) win.idle++;
      if (walker_held()) win.held++;
      if (walker_queue_stall()) win.queue_stalls++;
      if (st == W_READ && !wh_tb_top.u_dut.u_cgp.walk_grant) win.port_stalls++;
      if (wh_tb_top.u_dut.u_cgp.cgp_valid) begin
        if (wh_tb_top.u_dut.u_cgp.cgp_ready) win.icache_takes++;
        else win.icache_waits++;
      end
      if (wh_tb_top.u_dut.u_cgp.walk_grant) win.reads++;
      if (wh_tb_top.u_dut.u_cgp.u_walk.climb_go) win.climbs++;
      if (wh_tb_top.u_dut.u_cgp.u_walk.slot_go) begin
        win.slots++;
        if (!wh_tb_top.u_dut.u_cgp.u_walk.cur_calls) win.leaves++;
      end
      if (wh_tb_top.u_dut.u_cgp.u_walk.pop_go) win.pops++;
      if (wh_tb_top.u_dut.u_cgp.u_walk.cp_valid_q) win.calls++;
      if (wh_tb_top.u_dut.u_cgp.u_walk.retire) win.retires++;
      if (wh_tb_top.u_dut.u_cgp.u_walk.absorb) win.absorbed++;
      if (wh_tb_top.u_dut.u_cgp.clear && st != W_IDLE) win.emptied++;
      if (wh_tb_top.u_dut.u_cgp.u_walk.restart) begin
        win.restarts++;
        if (st == W_IDLE) win.ended++;
        else if (wh_tb_top.u_dut.u_cgp.u_walk.trail_cnt == 0) win.behind++;
        else if (wh_tb_top.u_dut.u_cgp.u_walk.u_trail.trail_q[0].placeholder) win.placeholder++;
        else win.left_walk++;
      end
    end
  end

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
            if (!asked_at.exists(line)) asked_at[line] = cycle;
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

      // First beat of a call-graph fill
      if (wh_tb_top.u_dut.u_icache.fill_wr && wh_tb_top.u_dut.u_icache.fill_cgp) begin
        line = longint'(wh_tb_top.u_dut.u_icache.fill_line);
        if (asked_at.exists(line) && !filled_at.exists(line)) filled_at[line] = cycle;
      end

      // First fetch lookup of a requested line
      for (int l = 0; l < 2; l++) begin
        line = longint'(wh_tb_top.u_dut.u_icache.f2_line[l]);
        if (wh_tb_top.u_dut.u_icache.u_f2.eval && wh_tb_top.u_dut.u_icache.u_f2.f2_need[l]
            && asked_at.exists(line)) begin
          if (in_window() && cycle - asked_at[line] <= STALE_CYCLES) begin
            leads++;
            lead_sum += cycle - asked_at[line];
            lead_count[lead_bin(cycle - asked_at[line])]++;
            if (filled_at.exists(line)) begin
              fill_leads++;
              fill_lead_sum += cycle - filled_at[line];
              fill_lead_count[lead_bin(cycle - filled_at[line])]++;
            end else begin
              fetched_unfilled++;
            end
          end
          asked_at.delete(line);
          if (filled_at.exists(line)) filled_at.delete(line);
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
  function automatic void report_window();
    string lead_text;
    string fill_text;
    $display("  in the measurement window, %0d cycles:", win.cycles);
    $display(
        "    walker: %0d idle, %0d held at the distance, %0d queue stalls, %0d table port stalls (cycles)",
        win.idle, win.held, win.queue_stalls, win.port_stalls);
    $display("    requests: %0d taken at the I-cache port, %0d cycles refused there", win.icache_takes,
             win.icache_waits);
    $display(
        "    cycles by state: %0d read, %0d read answer, %0d slot, %0d pop, %0d unknown caller, %0d climb, %0d frame read, %0d frame answer",
        win.states[1], win.states[2], win.states[3], win.states[4], win.states[5], win.states[6],
        win.states[7], win.states[8]);
    $display(
        "    steps: %0d table reads, %0d climbs, %0d slots (%0d leaves), %0d pops; %0d calls, %0d retires, %0d absorbed",
        win.reads, win.climbs, win.slots, win.leaves, win.pops, win.calls, win.retires,
        win.absorbed);
    $display(
        "    restarts: %0d, %0d behind with the trail empty, %0d walk ended, %0d placeholder, %0d left the walk; %0d emptied while walking",
        win.restarts, win.behind, win.ended, win.placeholder, win.left_walk, win.emptied);
    lead_text = "";
    fill_text = "";
    for (int b = 0; b < LEAD_BINS; b++) begin
      lead_text = {lead_text, $sformatf(" %0d+:%0d", LEAD_EDGE[b], lead_count[b])};
      fill_text = {fill_text, $sformatf(" %0d+:%0d", LEAD_EDGE[b], fill_lead_count[b])};
    end
    $display("    lead, request to fetch: %0d lines, mean %0.1f cycles,%s", leads,
             leads == 0 ? 0.0 : real'(lead_sum) / real'(leads), lead_text);
    $display("    lead, fill to fetch: %0d lines, mean %0.1f cycles,%s; %0d fetched before their fill",
             fill_leads, fill_leads == 0 ? 0.0 : real'(fill_lead_sum) / real'(fill_leads),
             fill_text, fetched_unfilled);
    $display("measure: cgp_win_idle %0d", win.idle);
    $display("measure: cgp_win_held %0d", win.held);
    $display("measure: cgp_win_queue_stalls %0d", win.queue_stalls);
    $display("measure: cgp_win_port_stalls %0d", win.port_stalls);
    $display("measure: cgp_win_icache_waits %0d", win.icache_waits);
    $display("measure: cgp_win_restart_behind %0d", win.behind);
    $display("measure: cgp_win_restart_ended %0d", win.ended);
    $display("measure: cgp_win_lead_mean %0.1f", leads == 0 ? 0.0 : real'(lead_sum) / real'(leads));
    $display("measure: cgp_win_fill_lead_mean %0.1f",
             fill_leads == 0 ? 0.0 : real'(fill_lead_sum) / real'(fill_leads));
    $display("measure: cgp_win_fetched_unfilled %0d", fetched_unfilled);
  endfunction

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
    report_window();
    $display("  %-28s %8s %7s", "reason", "misses", "share");
    for (int r = 0; r < R_COUNT; r++) begin
      $display("  %-28s %8d %6.1f%%", NAMES[r], counts[r],
               misses == 0 ? 0.0 : 100.0 * real'(counts[r]) / real'(misses));
      $display("measure: cgp_miss_%s %0d", NAMES[r], counts[r]);
    end
  endfunction

endmodule
