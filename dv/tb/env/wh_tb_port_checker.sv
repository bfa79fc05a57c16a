// Port rules and invariants of the front end, bound to its top level.
module wh_tb_port_checker
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input wh_apb_req_t apb_req,
    input wh_apb_rsp_t apb_rsp,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input wh_axi_ar_t m_axi_ar,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input wh_axi_r_t m_axi_r,
    input logic [CFG.deliver_w-1:0] deliver_valid,
    input wh_uop_t deliver_uop[CFG.deliver_w],
    input logic deliver_ready,
    input logic redirect_valid,
    input wh_redirect_t redirect,
    input logic commit_valid,
    input wh_commit_t commit,
    input logic walk_req_valid,
    input logic walk_req_ready,
    input wh_walk_req_t walk_req,
    input logic walk_rsp_valid,
    input wh_walk_rsp_t walk_rsp,
    input logic err_irq
);
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned LINE_W = PA_W - LINE_OFF_W;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // RESET SYNCHRONISATION SEEN AT THE PORTS
  logic [1:0] sync_count;
  logic in_service;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_count <= '0;
    else if (sync_count != 2'd3) sync_count <= sync_count + 2'd1;
  end

  assign in_service = rst_n && sync_count == 2'd3;

  // OUTSTANDING FILLS AND WALKS
  logic [IDS-1:0] fill_busy;
  logic [LINE_W-1:0] fill_line[IDS];
  logic walk_busy;
  logic ar_fire;
  logic r_last_fire;
  logic same_line_busy;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_r.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy <= '0;
      walk_busy <= 1'b0;
    end else begin
      if (r_last_fire) fill_busy[m_axi_r.id] <= 1'b0;
      if (ar_fire) fill_busy[m_axi_ar.id] <= 1'b1;
      if (walk_rsp_valid) walk_busy <= 1'b0;
      if (walk_req_valid && walk_req_ready) walk_busy <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) fill_line[m_axi_ar.id] <= m_axi_ar.addr[PA_W-1:LINE_OFF_W];
  end

  // A burst whose last beat lands in this cycle no longer counts.
  always_comb begin
    same_line_busy = 1'b0;
    for (int unsigned id = 0; id < IDS; id++) begin
      if (fill_busy[id] && !(r_last_fire && m_axi_r.id == AXI_ID_W'(id))
          && fill_line[id] == m_axi_ar.addr[PA_W-1:LINE_OFF_W]) begin
        same_line_busy = 1'b1;
      end
    end
  end

  // ASSERTIONS
  function automatic void port_error(string text);
    wh_tb_pkg::port_failures++;
    $error("%s", text);
  endfunction

  // reset
  reset_arvalid_a :
  assert property (@(posedge clk) !in_service |-> !m_axi_arvalid)
  else port_error("port: ARVALID while the block is in reset");

  reset_rready_a :
  assert property (@(posedge clk) !in_service |-> !m_axi_rready)
  else port_error("port: RREADY while the block is in reset");

  reset_deliver_a :
  assert property (@(posedge clk) !in_service |-> deliver_valid == '0)
  else port_error("port: delivery while the block is in reset");

  reset_walk_a :
  assert property (@(posedge clk) !in_service |-> !walk_req_valid)
  else port_error("port: walk request while the block is in reset");

  reset_pready_a :
  assert property (@(posedge clk) !in_service |-> !apb_rsp.pready)
  else port_error("port: PREADY while the block is in reset");

  rready_a :
  assert property (@(posedge clk) in_service |-> m_axi_rready)
  else port_error("port: RREADY low outside reset");

  // AXI read address
  ar_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_ar
  ))
  else port_error("port: AR changed or dropped before ARREADY");

  ar_format_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> m_axi_ar.len == 8'd1 && m_axi_ar.size == 3'd5
                   && m_axi_ar.burst == BURST_INCR && m_axi_ar.cache == 4'b1111
                   && m_axi_ar.addr[LINE_OFF_W-1:0] == '0 && m_axi_ar.prot[2]
                   && !m_axi_ar.prot[1] && 32'(m_axi_ar.id) < CFG.mshrs)
  else
    port_error($sformatf(
               "port: AR %h id %0d len %0d size %0d burst %0d cache %h prot %b",
               m_axi_ar.addr,
               m_axi_ar.id,
               m_axi_ar.len,
               m_axi_ar.size,
               m_axi_ar.burst,
               m_axi_ar.cache,
               m_axi_ar.prot
               ));

  ar_id_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_fire |-> !fill_busy[m_axi_ar.id] || (r_last_fire && m_axi_r.id == m_axi_ar.id))
  else port_error($sformatf("port: ARID %0d reused while its burst is outstanding", m_axi_ar.id));

  ar_line_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !same_line_busy)
  else
    port_error($sformatf("port: second fill of line %h while one is outstanding", m_axi_ar.addr));

  // delivery
  deliver_contiguous_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (deliver_valid & (deliver_valid + 1'b1)) == '0)
  else port_error($sformatf("port: deliver_valid %b not contiguous from slot 0", deliver_valid));

  deliver_held_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   deliver_valid[0] && !deliver_ready && !redirect_valid |=>
                   redirect_valid || (deliver_valid & $past(
      deliver_valid
  )) == $past(
      deliver_valid
  ))
  else port_error("port: a valid slot of a waiting delivery group went invalid");

  // The previous cycle's micro-op is kept in a register rather than taken
  // from $stable, because Verilator mixes up $past of a struct across the
  // iterations of a generate loop.
  for (genvar slot = 0; slot < CFG.deliver_w; slot++) begin : g_held
    wh_uop_t slot_uop;
    wh_uop_t slot_uop_q;
    logic slot_waiting_q;
    assign slot_uop = deliver_uop[slot];

    always_ff @(posedge clk) begin
      slot_uop_q <= slot_uop;
      slot_waiting_q <= rst_n && deliver_valid[slot] && !deliver_ready && !redirect_valid;
    end

    deliver_held_uop_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slot_waiting_q |-> redirect_valid || slot_uop == slot_uop_q)
    else port_error($sformatf("port: waiting micro-op in slot %0d changed", slot));
  end

  // walker
  walk_single_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   walk_req_valid && walk_req_ready |-> !walk_busy || walk_rsp_valid)
  else port_error("port: second walk while one is outstanding");

  // APB and interrupt
  apb_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_rsp.pready |-> apb_req.psel && apb_req.penable)
  else port_error("port: PREADY outside an access phase");

  reset_err_irq_a :
  assert property (@(posedge clk) !in_service |-> !err_irq)
  else port_error("port: err_irq high while the block is in reset");

  // ---------------------------------------------------------------------------
  // REDIRECT LATENCY
  // ---------------------------------------------------------------------------
  // Cycles from a backend redirect to the first micro-op valid at the port,
  // which must be the instruction at the target. Every redirect is classified
  // when it arrives, from the fills, walks, deliveries and register writes
  // seen at the ports, as a micro-op cache hit, an I-cache hit, or neither.
  // A hit is claimed only where no replacement choice could have removed the
  // code, since the specification leaves the victim choice open. The rules
  // are those of the interface specification, section Redirects.
  localparam int unsigned UC_LIMIT = 6;
  localparam int unsigned IC_LIMIT = 10;
  localparam int unsigned PAGE_LINES = 1 << (PAGE_OFF_W - LINE_OFF_W);
  localparam int unsigned LEVEL_BITS = 9;
  // The line build runs behind the queue. A redirect that discards the block
  // this soon after a later block shows may still drop its line, and a line
  // is taken as installed only this long after it closed.
  localparam longint unsigned BUILD_LAG = 6;
  localparam longint unsigned INSTALL_LAG = 8;

  typedef enum int unsigned {
    SKIP_FENCE_I,
    SKIP_TARGET_RANGE,
    SKIP_ITLB,
    SKIP_LINE_NOT_FILLED,
    SKIP_LINE_FLIPPED,
    SKIP_SET_FULL,
    SKIP_FETCH_FAULT,
    SKIP_FILL_INTO_SET,
    SKIP_FTQ_FULL,
    SKIP_SUPERSEDED,
    SKIP_COUNT
  } skip_e;

  typedef enum int unsigned {
    CLASS_NONE,
    CLASS_UC,
    CLASS_IC
  } class_e;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic [1:0] level;
    logic [ASID_W-1:0] asid;
    logic global_page;
    logic user;
    logic usable;  // executable and accessed
    logic [PPN_W-1:0] ppn;
  } itlb_entry_t;

  typedef struct packed {
    longint unsigned flips;
    longint unsigned cycle;
    logic translated;
    wh_ftq_ptr_t ptr;
    logic [PA_W-1:0] pa;  // where the line is keyed
  } built_t;

  int unsigned uc_limit;
  int unsigned ic_limit;
  bit require_uc;
  bit require_ic;
  int unsigned uc_samples_min;
  int unsigned fence_fills_min;  // FENCE.I redirects with a fill outstanding
  longint unsigned latency_cycle;

  // lines and sets as seen at the ports
  longint unsigned fill_flips[logic [LINE_W-1:0]];  // resident lines, RAM flips when filled
  longint unsigned fill_cycle[logic [LINE_W-1:0]];
  bit ic_seen[logic [LINE_W-1:0]];
  int unsigned ic_set_lines[CFG.ic_sets];
  bit fill_error[IDS];
  bit fill_current[IDS];  // issued since the last FENCE.I
  bit fill_open[IDS];
  bit translated_since_clear;

  // micro-op cache lines that could be held
  bit uc_en;
  longint unsigned ctrl_write_cycle;  // 0 when CTRL was not written since reset
  bit uc_seen[logic [VA_W-1:0]];
  bit full_line_keys[logic [VA_W-1:0]];  // keyed after a full line, never built
  int unsigned uc_set_keys[CFG.uc_sets];
  built_t built[logic [VA_W-1:0]];
  logic [VA_W-1:0] recent_keys[$];  // built within BUILD_LAG cycles
  bit block_open;
  wh_ftq_ptr_t block_ptr;
  int unsigned block_uops;
  int unsigned block_line_uops;  // in the block's open line
  bit block_line_open;  // a line is still being built in the block
  bit block_fault;
  logic [VA_W-1:0] block_keys[$];
  itlb_entry_t pass_walks[$];  // pages walked since the last redirect or reset

  // translations the ITLB holds
  itlb_entry_t itlb[$];
  bit itlb_overflow;
  bit walk_pending;
  bit walk_discard;
  logic [VPN_W-1:0] walk_vpn;
  logic [ASID_W-1:0] walk_asid;
  wh_priv_e cur_priv;
  wh_satp_t cur_satp;
  bit cur_translated;

  // FTQ blocks that may hold an entry
  bit ftq_known;  // a block was presented or committed since reset
  bit ftq_commit_seen;
  wh_ftq_ptr_t ftq_oldest;
  wh_ftq_ptr_t ftq_committed;

  // the redirect being measured
  bit latency_armed;
  longint unsigned latency_start;
  logic [XLEN-1:0] latency_target;
  wh_redirect_cause_e latency_cause;
  class_e latency_class;
  skip_e latency_skip;
  logic [PA_W-1:0] latency_pa;
  bit latency_next_line;  // the block also reads the line after the target's
  logic [PA_W-1:0] latency_next_pa;
  string latency_facts;
  bit window_refetch;
  bit window_walk;
  bit window_set_fill;
  bit hot_redirect;  // the last redirect was classified a micro-op cache hit

  // results
  longint unsigned uc_samples;
  longint unsigned uc_max;
  longint unsigned uc_sum;
  longint unsigned uc_over;
  longint unsigned ic_samples;
  longint unsigned ic_max;
  longint unsigned ic_sum;
  longint unsigned ic_over;
  longint unsigned skipped[SKIP_COUNT];
  longint unsigned fence_redirects;
  longint unsigned walked_blocks;  // block starts left out after a walk of their page
  longint unsigned full_line_targets;  // redirects to a line keyed after a full line only
  longint unsigned fence_fills_in_flight;  // FENCE.I redirects with a fill outstanding

  initial begin
    int unsigned value;
    uc_limit = UC_LIMIT;
    ic_limit = IC_LIMIT;
    require_uc = 0;
    require_ic = 0;
    uc_samples_min = 0;
    fence_fills_min = 0;
    // These only ask for samples, and may tighten the limit.
    if ($value$plusargs("uc_redirect_limit=%d", value)) begin
      require_uc = 1;
      if (value < uc_limit) uc_limit = value;
    end
    if ($value$plusargs("ic_redirect_limit=%d", value)) begin
      require_ic = 1;
      if (value < ic_limit) ic_limit = value;
    end
    void'($value$plusargs("uc_redirect_samples_min=%d", uc_samples_min));
    void'($value$plusargs("fence_fills_in_flight_min=%d", fence_fills_min));
    latency_cycle = 0;
    uc_samples = 0;
    uc_max = 0;
    uc_sum = 0;
    uc_over = 0;
    ic_samples = 0;
    ic_max = 0;
    ic_sum = 0;
    ic_over = 0;
    foreach (skipped[i]) skipped[i] = 0;
    fence_redirects = 0;
    walked_blocks = 0;
    full_line_targets = 0;
    fence_fills_in_flight = 0;
    hot_redirect = 0;
    latency_armed = 0;
    reset_model();
  end

  function automatic string skip_name(skip_e reason);
    case (reason)
      SKIP_FENCE_I: return "fence_i";
      SKIP_TARGET_RANGE: return "target_range";
      SKIP_ITLB: return "itlb_miss";
      SKIP_LINE_NOT_FILLED: return "line_not_filled";
      SKIP_LINE_FLIPPED: return "ram_flip";
      SKIP_SET_FULL: return "set_full";
      SKIP_FETCH_FAULT: return "fetch_fault";
      SKIP_FILL_INTO_SET: return "fill_into_set";
      SKIP_FTQ_FULL: return "ftq_full";
      default: return "superseded";
    endcase
  endfunction

  // MODEL STATE
  function automatic void clear_caches();
    fill_flips.delete();
    fill_cycle.delete();
    ic_seen.delete();
    foreach (ic_set_lines[set]) ic_set_lines[set] = 0;
    uc_seen.delete();
    full_line_keys.delete();
    foreach (uc_set_keys[set]) uc_set_keys[set] = 0;
    built.delete();
    recent_keys.delete();
    translated_since_clear = cur_translated;
    // A fill in flight still holds the way it reserved.
    for (int unsigned id = 0; id < IDS; id++) begin
      fill_current[id] = 0;
      if (fill_open[id]) note_line(fill_line[id]);
    end
  endfunction

  function automatic void reset_model();
    for (int unsigned id = 0; id < IDS; id++) begin
      fill_open[id] = 0;
      fill_error[id] = 0;
      fill_current[id] = 0;
    end
    cur_priv = PRIV_M;
    cur_satp = '0;
    cur_translated = 0;
    clear_caches();
    uc_en = 1;
    ctrl_write_cycle = 0;
    block_open = 0;
    block_keys.delete();
    pass_walks.delete();
    itlb.delete();
    itlb_overflow = 0;
    walk_pending  = 0;
    walk_discard  = 0;
    ftq_known = 0;
    ftq_commit_seen = 0;
    ftq_oldest = '0;
    ftq_committed = '0;
  endfunction

  function automatic int unsigned ic_set(logic [LINE_W-1:0] line);
    return int'(line % CFG.ic_sets);
  endfunction

  function automatic int unsigned uc_set(logic [VA_W-1:0] va);
    return int'((va >> LINE_OFF_W) % CFG.uc_sets);
  endfunction

  function automatic void note_line(logic [LINE_W-1:0] line);
    if (ic_seen.exists(line)) return;
    ic_seen[line] = 1;
    ic_set_lines[ic_set(line)]++;
  endfunction

  // No line of the set can have been evicted since the last clear. Fills
  // carry physical addresses, so once a translated fetch may have filled,
  // every set with the same page-offset bits counts.
  function automatic bit ic_set_safe(int unsigned set);
    int unsigned lines = 0;
    if (!translated_since_clear) return ic_set_lines[set] <= CFG.ic_ways;
    for (int unsigned other = 0; other < CFG.ic_sets; other++) begin
      if (other % PAGE_LINES == set % PAGE_LINES) lines += ic_set_lines[other];
    end
    return lines <= CFG.ic_ways;
  endfunction

  // An evicted I-cache line clears the micro-op cache sets of itself and of
  // the line before it.
  function automatic bit uc_inclusion_safe(int unsigned set);
    int unsigned index;
    for (int unsigned other = 0; other < CFG.ic_sets; other++) begin
      index = other % CFG.uc_sets;
      if (index != set && index != (set + 1) % CFG.uc_sets) continue;
      if (!ic_set_safe(other)) return 0;
    end
    return 1;
  endfunction

  // ITLB
  function automatic logic [VPN_W-1:0] level_mask(logic [1:0] level);
    return (VPN_W'(1) << (LEVEL_BITS * level)) - VPN_W'(1);
  endfunction

  function automatic bit entry_covers(itlb_entry_t entry, logic [VPN_W-1:0] vpn);
    return ((entry.vpn ^ vpn) & ~level_mask(entry.level)) == '0;
  endfunction

  function automatic bit entries_overlap(itlb_entry_t a, itlb_entry_t b);
    logic [1:0] level = a.level > b.level ? a.level : b.level;
    if (!(a.global_page || b.global_page || a.asid == b.asid)) return 0;
    return ((a.vpn ^ b.vpn) & ~level_mask(level)) == '0;
  endfunction

  function automatic void itlb_install(wh_walk_rsp_t rsp);
    itlb_entry_t entry;
    entry.level = rsp.level;
    entry.vpn = walk_vpn & ~level_mask(rsp.level);
    entry.asid = walk_asid;
    entry.global_page = rsp.g;
    entry.user = rsp.u;
    entry.usable = rsp.x && rsp.a;
    entry.ppn = rsp.ppn;
    if (rsp.page_fault || rsp.access_fault) return;
    if ((PPN_W'(rsp.ppn) & PPN_W'(level_mask(rsp.level))) != '0) return;
    for (int index = itlb.size() - 1; index >= 0; index--) begin
      if (entries_overlap(itlb[index], entry)) itlb.delete(index);
    end
    itlb.push_back(entry);
    if (itlb.size() > CFG.itlb_entries) itlb_overflow = 1;
  endfunction

  function automatic void itlb_sfence(wh_redirect_t r);
    logic [VPN_W-1:0] vpn = r.sfence_va[VA_W-1:PAGE_OFF_W];
    if (!r.sfence_va_valid && !r.sfence_asid_valid) begin
      itlb.delete();
      itlb_overflow = 0;
      return;
    end
    for (int index = itlb.size() - 1; index >= 0; index--) begin
      bit address_match = !r.sfence_va_valid || entry_covers(itlb[index], vpn);
      bit space_match = !r.sfence_asid_valid || !itlb[index].global_page
          && itlb[index].asid == r.sfence_asid;
      if (address_match && space_match) itlb.delete(index);
    end
  endfunction

  function automatic bit translate(logic [VA_W-1:0] va, output logic [PA_W-1:0] pa);
    logic [VPN_W-1:0] vpn = va[VA_W-1:PAGE_OFF_W];
    pa = PA_W'(va);
    if (!cur_translated) return 1;
    if (itlb_overflow) return 0;
    foreach (itlb[index]) begin
      itlb_entry_t entry = itlb[index];
      logic [PPN_W-1:0] low = PPN_W'(level_mask(entry.level));
      if (!entry_covers(entry, vpn)) continue;
      if (!entry.global_page && entry.asid != cur_satp.asid) continue;
      if (!entry.usable || entry.user != (cur_priv == PRIV_U)) return 0;
      pa = {(entry.ppn & ~low) | (PPN_W'(vpn) & low), va[PAGE_OFF_W-1:0]};
      return 1;
    end
    return 0;
  endfunction

  // MICRO-OP CACHE LINES
  // A line can be keyed at the first micro-op of every block and after every
  // full line. Each such micro-op counts against its set whichever path
  // delivered it. Only the line at the block's first micro-op counts as
  // built, once a later block shows that the block closed with no fault
  // micro-op. A line after a full line is left out, because the I-cache path
  // starts none after a handover inside the block, and the ports do not show
  // a handover.
  function automatic void note_key(logic [VA_W-1:0] pc);
    if (uc_seen.exists(pc)) return;
    uc_seen[pc] = 1;
    uc_set_keys[uc_set(pc)]++;
  endfunction

  function automatic bit line_recent(logic [VA_W-1:0] key);
    return built.exists(key) && latency_cycle - built[key].cycle <= BUILD_LAG;
  endfunction

  function automatic bit build_is_new(logic [VA_W-1:0] key, built_t record);
    if (!built.exists(key)) return 1;
    return built[key].flips != record.flips || built[key].pa != record.pa;
  endfunction

  // A block whose first lookup after a redirect met an ITLB miss is not
  // built in that pass. The ports do not show when a block was looked up, so
  // no block of a page walked in the pass counts as built until the next
  // redirect.
  function automatic bit walked_in_pass(logic [VA_W-1:0] va);
    foreach (pass_walks[index]) begin
      if (entry_covers(pass_walks[index], va[VA_W-1:PAGE_OFF_W])) return 1;
    end
    return 0;
  endfunction

  function automatic void observe_delivery();
    bit open = block_open;
    wh_ftq_ptr_t ptr = block_ptr;
    int unsigned uops = block_uops;
    int unsigned line_uops = block_line_uops;
    bit line_open = block_line_open;
    bit fault = block_fault;
    logic [VA_W-1:0] keys[$] = block_keys;
    wh_uop_t uop;
    bit key;
    built_t record;
    for (int unsigned slot = 0; slot < CFG.deliver_w; slot++) begin
      if (!deliver_valid[slot]) break;
      uop = deliver_uop[slot];
      if (!open || uop.ftq_ptr != ptr) begin
        if (open && !fault && uc_en) begin
          record.flips = wh_tb_pkg::ram_flips;
          record.cycle = latency_cycle;
          record.translated = cur_translated;
          record.ptr = ptr;
          // A line already held is not installed again, so the first build counts.
          foreach (keys[index]) begin
            if (!translate(keys[index], record.pa)) continue;
            if (build_is_new(keys[index], record)) begin
              built[keys[index]] = record;
              recent_keys.push_back(keys[index]);
            end
          end
          while (recent_keys.size() != 0) begin
            if (line_recent(recent_keys[0])) break;
            void'(recent_keys.pop_front());
          end
        end
        open  = 1;
        ptr   = uop.ftq_ptr;
        uops  = 0;
        line_uops = 0;
        line_open = 1;
        fault = 0;
        keys.delete();
        key = 1;
      end else begin
        key = uops % CFG.uc_line_uops == 0;
      end
      if (uop.exc_valid) fault = 1;

      // The build starts a line after a full one, and after a transfer other
      // than a conditional branch, a fault or a page-crossing instruction it
      // starts none in the block.
      if (uops != 0 && line_open && line_uops == CFG.uc_line_uops) begin
        full_line_keys[uop.pc] = 1;
        line_uops = 0;
      end
      if (uop.exc_valid || (uop.cfi != CFI_NONE && uop.cfi != CFI_BRANCH) ||
          32'(uop.pc[PAGE_OFF_W-1:0]) + 32'(uop.len) > 32'(1 << PAGE_OFF_W)) begin
        line_open = 0;
      end
      line_uops++;

      if (key) begin
        note_key(uop.pc);
        // a line holds no page-crossing instruction
        if (uops == 0 && 32'(uop.pc[PAGE_OFF_W-1:0]) + 32'(uop.len) <= 32'(1 << PAGE_OFF_W)) begin
          if (!walked_in_pass(uop.pc)) keys.push_back(uop.pc);
          else if (deliver_ready && !redirect_valid) walked_blocks++;
        end
      end
      uops++;
    end
    if (deliver_ready && !redirect_valid) begin
      block_open  = open;
      block_ptr   = ptr;
      block_uops  = uops;
      block_line_uops = line_uops;
      block_line_open = line_open;
      block_fault = fault;
      block_keys  = keys;
    end
  endfunction

  // PORT EVENTS
  // The register block ignores address bits 1:0, and the requester sets them
  // at random, so CTRL is matched on the word address.
  function automatic void observe_apb();
    if (apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready && !apb_rsp.pslverr
        && apb_req.paddr[11:2] == wh_tb_pkg::REG_CTRL[11:2] && apb_req.pstrb[0]) begin
      uc_en = apb_req.pwdata[0];
      ctrl_write_cycle = latency_cycle;
      if (!uc_en) built.delete();
    end
  endfunction

  function automatic bit same_page_index(logic [LINE_W-1:0] a, logic [PA_W-1:0] b);
    return a % PAGE_LINES == (b >> LINE_OFF_W) % PAGE_LINES;
  endfunction

  function automatic void observe_fills();
    logic [LINE_W-1:0] line;
    bit into_target;
    bit into_next;
    if (m_axi_rvalid && m_axi_rready) begin
      line = fill_line[m_axi_r.id];
      if (m_axi_r.resp != AXI_RESP_OKAY) fill_error[m_axi_r.id] = 1;
      into_target = same_page_index(line, latency_pa);
      into_next   = latency_next_line && same_page_index(line, latency_next_pa);
      if (latency_armed && latency_class == CLASS_IC && (into_target || into_next)) begin
        window_set_fill = 1;
      end
      if (m_axi_r.last) begin
        fill_open[m_axi_r.id] = 0;
        if (!fill_error[m_axi_r.id] && fill_current[m_axi_r.id]) begin
          fill_flips[line] = wh_tb_pkg::ram_flips;
          fill_cycle[line] = latency_cycle;
        end
      end
    end
    // The way is reserved before the address handshake, so the line counts from ARVALID.
    if (m_axi_arvalid) note_line(m_axi_ar.addr[PA_W-1:LINE_OFF_W]);
    if (ar_fire) begin
      line = m_axi_ar.addr[PA_W-1:LINE_OFF_W];
      fill_open[m_axi_ar.id] = 1;
      fill_error[m_axi_ar.id] = 0;
      fill_current[m_axi_ar.id] = 1;
      if (latency_armed && (line == latency_pa[PA_W-1:LINE_OFF_W]
          || latency_next_line && line == latency_next_pa[PA_W-1:LINE_OFF_W])) begin
        window_refetch = 1;
      end
    end
  endfunction

  function automatic void observe_walks();
    itlb_entry_t page;
    if (walk_rsp_valid && walk_pending) begin
      walk_pending = 0;
      if (pass_walks.size() != 0 && !walk_rsp.page_fault && !walk_rsp.access_fault) begin
        pass_walks[$].level = walk_rsp.level;
      end
      if (!walk_discard && !(redirect_valid && redirect.cause == RD_SFENCE_VMA)) begin
        itlb_install(walk_rsp);
      end
    end
    if (walk_req_valid && walk_req_ready) begin
      walk_pending = 1;
      walk_discard = 0;
      walk_vpn = walk_req.vpn;
      walk_asid = walk_req.asid;
      if (latency_armed) window_walk = 1;
      page = '0;
      page.vpn = walk_req.vpn;
      pass_walks.push_back(page);
    end
  endfunction

  // CLASSIFICATION
  function automatic skip_e line_ready(logic [PA_W-1:0] pa, logic [VA_W-1:0] va);
    logic [LINE_W-1:0] line = pa[PA_W-1:LINE_OFF_W];
    if (!fill_flips.exists(line)) return SKIP_LINE_NOT_FILLED;
    if (fill_flips[line] != wh_tb_pkg::ram_flips) return SKIP_LINE_FLIPPED;
    if (!ic_set_safe(ic_set(LINE_W'(va >> LINE_OFF_W)))) return SKIP_SET_FULL;
    return SKIP_COUNT;
  endfunction

  function automatic bit uc_holds(logic [VA_W-1:0] va);
    if (!uc_en || !built.exists(va) || built[va].pa != latency_pa) return 0;
    if (built[va].flips != wh_tb_pkg::ram_flips) return 0;
    if (latency_cycle - built[va].cycle < INSTALL_LAG) return 0;
    if (uc_set_keys[uc_set(va)] > CFG.uc_ways) return 0;
    return uc_inclusion_safe(uc_set(va));
  endfunction

  function automatic void classify(wh_redirect_t r);
    logic [VA_W-1:0] va = r.target[VA_W-1:0];
    logic [VA_W-1:0] next_va = (va | VA_W'(64 - 1)) + VA_W'(1);
    bit in_range;
    skip_e reason;
    int unsigned set;
    logic [LINE_W-1:0] line;
    latency_class = CLASS_NONE;
    latency_skip = SKIP_COUNT;
    latency_next_line = va[LINE_OFF_W-1];
    latency_next_pa = '0;
    latency_facts = "";
    if (cur_translated) begin
      in_range = r.target[XLEN-1:VA_W-1] == '0 || r.target[XLEN-1:VA_W-1] == '1;
      if (cur_satp.mode == SATP_SV39) begin
        in_range = in_range && (r.target[VA_W-1:38] == '0 || r.target[VA_W-1:38] == '1);
      end
    end else begin
      in_range = r.target[XLEN-1:VA_W] == '0;
    end
    if (r.cause == RD_FENCE_I) begin
      latency_skip = SKIP_FENCE_I;
      return;
    end
    if (!in_range) begin
      latency_skip = SKIP_TARGET_RANGE;
      return;
    end
    if (!translate(va, latency_pa)) begin
      latency_skip = SKIP_ITLB;
      return;
    end
    set = uc_set(va);
    if (full_line_keys.exists(va) && !built.exists(va)) full_line_targets++;
    if (uc_holds(va)) begin
      latency_class = CLASS_UC;
      latency_facts = $sformatf(
          "line built at cycle %0d, %0d line starts in micro-op cache set %0d",
          built[va].cycle,
          uc_set_keys[set],
          set
      );
      if (ctrl_write_cycle != 0) begin
        latency_facts = {latency_facts, $sformatf(", CTRL written at cycle %0d", ctrl_write_cycle)};
      end
      return;
    end
    reason = line_ready(latency_pa, va);
    if (reason == SKIP_COUNT && latency_next_line) begin
      if (!translate(next_va, latency_next_pa)) reason = SKIP_ITLB;
      else reason = line_ready(latency_next_pa, next_va);
    end
    if (reason != SKIP_COUNT) begin
      latency_skip = reason;
      return;
    end
    latency_class = CLASS_IC;
    line = latency_pa[PA_W-1:LINE_OFF_W];
    set = ic_set(line);
    latency_facts = $sformatf(
        "line %h filled at cycle %0d, %0d lines in I-cache set %0d, UC_EN %0d",
        line,
        fill_cycle[line],
        ic_set_lines[set],
        set,
        uc_en
    );
    if (latency_next_line) begin
      line = latency_next_pa[PA_W-1:LINE_OFF_W];
      latency_facts = {
        latency_facts, $sformatf(", next line %h filled at cycle %0d", line, fill_cycle[line])
      };
    end
  endfunction

  // Block a is older than block b. The wrap bit tells laps apart.
  function automatic bit ftq_older(wh_ftq_ptr_t a, wh_ftq_ptr_t b);
    if (a[FTQ_IDX_W] == b[FTQ_IDX_W]) return a[FTQ_IDX_W-1:0] < b[FTQ_IDX_W-1:0];
    return a[FTQ_IDX_W-1:0] > b[FTQ_IDX_W-1:0];
  endfunction

  function automatic wh_ftq_ptr_t ftq_next(wh_ftq_ptr_t ptr);
    if (32'(ptr[FTQ_IDX_W-1:0]) == CFG.ftq_entries - 1) return {~ptr[FTQ_IDX_W], FTQ_IDX_W'(0)};
    return ptr + wh_ftq_ptr_t'(1);
  endfunction

  // Blocks from a through b, where a is not younger than b.
  function automatic int unsigned ftq_span(wh_ftq_ptr_t a, wh_ftq_ptr_t b);
    int unsigned span = 32'(b[FTQ_IDX_W-1:0]) + 1 - 32'(a[FTQ_IDX_W-1:0]);
    if (a[FTQ_IDX_W] != b[FTQ_IDX_W]) span += CFG.ftq_entries;
    return span;
  endfunction

  // Training frees entries out of sight of the ports. A block holds its entry
  // until a younger block is committed and the older retired blocks have
  // freed theirs at one a cycle.
  function automatic bit ftq_may_be_full(wh_redirect_t r);
    wh_ftq_ptr_t first = r.ftq_ptr;
    if (r.cause == RD_MISPREDICT || r.ftq_off != '0) first = ftq_next(r.ftq_ptr);
    if (!ftq_known || ftq_older(first, ftq_oldest)) return 0;
    return ftq_span(ftq_oldest, first) > CFG.ftq_entries;
  endfunction

  function automatic void observe_commits();
    if (ftq_commit_seen && ftq_older(ftq_oldest, ftq_committed)) begin
      ftq_oldest = ftq_next(ftq_oldest);
    end
    if (!ftq_known && deliver_valid[0]) begin
      ftq_known  = 1;
      ftq_oldest = deliver_uop[0].ftq_ptr;
    end
    if (commit_valid) begin
      if (!ftq_known) begin
        ftq_known  = 1;
        ftq_oldest = commit.ftq_ptr;
      end
      if (!ftq_commit_seen || ftq_older(ftq_committed, commit.ftq_ptr)) begin
        ftq_committed = commit.ftq_ptr;
      end
      ftq_commit_seen = 1;
    end
  endfunction

  function automatic void drop_recent_lines(wh_redirect_t r);
    logic [VA_W-1:0] kept[$];
    foreach (recent_keys[index]) begin
      logic [VA_W-1:0] key = recent_keys[index];
      wh_ftq_ptr_t ptr;
      bit from_start;
      if (!line_recent(key)) continue;
      ptr = built[key].ptr;
      from_start = r.ftq_ptr == ptr && r.ftq_off == '0 && r.cause != RD_MISPREDICT;
      if (ftq_older(r.ftq_ptr, ptr) || from_start) begin
        built.delete(key);
      end else begin
        kept.push_back(key);
      end
    end
    recent_keys = kept;
  endfunction

  // A line built under translation may no longer be where the target maps.
  function automatic void drop_translated_lines();
    logic [VA_W-1:0] stale[$];
    foreach (built[key]) if (built[key].translated) stale.push_back(key);
    foreach (stale[index]) built.delete(stale[index]);
  endfunction

  function automatic void on_redirect();
    if (latency_armed) skipped[SKIP_SUPERSEDED]++;
    case (redirect.cause)
      RD_FENCE_I: begin
        fence_redirects++;
        if (fill_busy != '0) fence_fills_in_flight++;
        clear_caches();
      end
      RD_SFENCE_VMA: begin
        itlb_sfence(redirect);
        if (walk_pending) walk_discard = 1;
        drop_translated_lines();
      end
      default: ;
    endcase
    drop_recent_lines(redirect);
    cur_priv = redirect.priv;
    cur_satp = redirect.satp;
    cur_translated = redirect.priv != PRIV_M && redirect.satp.mode != SATP_BARE;
    if (cur_translated) translated_since_clear = 1;
    block_open = 0;
    block_keys.delete();

    // A walk still in flight may answer the first lookups of the new pass.
    pass_walks.delete();
    if (walk_pending) begin
      itlb_entry_t page = '0;
      page.vpn = walk_vpn;
      pass_walks.push_back(page);
    end

    classify(redirect);
    if (latency_class != CLASS_NONE && ftq_may_be_full(redirect)) begin
      latency_class = CLASS_NONE;
      latency_skip  = SKIP_FTQ_FULL;
    end
    hot_redirect = latency_class == CLASS_UC;
    latency_armed = 1;
    latency_start = latency_cycle;
    latency_target = redirect.target;
    latency_cause = redirect.cause;
    window_refetch = 0;
    window_walk = 0;
    window_set_fill = 0;
  endfunction

  function automatic void redirect_sample(longint unsigned latency, wh_uop_t uop);
    int unsigned limit;
    string kind;
    string mode;
    string seen;
    if (latency_skip == SKIP_TARGET_RANGE) begin
      skipped[SKIP_TARGET_RANGE]++;
      return;
    end
    if (uop.pc != latency_target[VA_W-1:0]) begin
      port_error($sformatf(
                 "port: first micro-op after a redirect to %h is at %h", latency_target, uop.pc));
      return;
    end
    if (latency_class == CLASS_NONE) begin
      skipped[latency_skip]++;
      return;
    end
    // Faults are never cached, and a lookup that meets a fill into its row
    // waits for that fill.
    if (uop.exc_valid && (uop.exc_cause == EXC_INSTR_ACCESS || uop.exc_cause == EXC_INSTR_PAGE)) begin
      skipped[SKIP_FETCH_FAULT]++;
      return;
    end
    if (latency_class == CLASS_IC && window_set_fill) begin
      skipped[SKIP_FILL_INTO_SET]++;
      return;
    end
    if (latency_class == CLASS_UC) begin
      limit = uc_limit;
      uc_samples++;
      uc_sum += latency;
      if (latency > uc_max) uc_max = latency;
    end else begin
      limit = ic_limit;
      ic_samples++;
      ic_sum += latency;
      if (latency > ic_max) ic_max = latency;
    end
    if (latency > 64'(limit)) begin
      if (latency_class == CLASS_UC) uc_over++;
      else ic_over++;
      kind = latency_class == CLASS_UC ? "a micro-op cache hit" : "an I-cache hit";
      mode = $sformatf("%s %s, pa %h", cur_priv.name(), cur_translated ? "translated" : "bare",
                       latency_pa);
      seen = "";
      if (window_refetch) seen = {seen, ", the target line was fetched again"};
      if (window_walk) seen = {seen, ", a walk was requested"};
      if (uop.exc_valid) seen = {seen, ", the first micro-op carries an exception"};
      port_error($sformatf(
                 "%s: redirect %s at cycle %0d (time %0t) to %h took %0d cycles, %s",
                 latency_class == CLASS_UC ? "redirect-latency-uc" : "redirect-latency-ic",
                 latency_cause.name(),
                 latency_start,
                 $time,
                 latency_target,
                 latency,
                 $sformatf(
                     "limit %0d on %s; %s; %s%s", limit, kind, mode, latency_facts, seen
                 )
                 ));
    end
  endfunction

  always @(posedge clk) begin
    latency_cycle++;
    if (!in_service) begin
      if (latency_armed) skipped[SKIP_SUPERSEDED]++;
      latency_armed = 0;
      hot_redirect  = 0;
      reset_model();
    end else begin
      observe_apb();
      observe_fills();
      observe_walks();
      observe_delivery();
      if (redirect_valid) begin
        on_redirect();
      end else if (latency_armed && deliver_valid[0]) begin
        latency_armed = 0;
        redirect_sample(latency_cycle - latency_start, deliver_uop[0]);
      end
      observe_commits();
    end
  end

  final begin
    int unsigned full_sets;
    $display("measure: redirect_uc_hit_samples %0d", uc_samples);
    if (uc_samples != 0) begin
      $display("measure: redirect_uc_hit_latency_max %0d", uc_max);
      $display("measure: redirect_uc_hit_latency_mean %0.2f", real'(uc_sum) / real'(uc_samples));
    end else begin
      $display("measure: redirect_uc_hit_latency_max none");
    end
    $display("measure: redirect_uc_hit_over_limit %0d", uc_over);
    $display("measure: redirect_ic_hit_samples %0d", ic_samples);
    if (ic_samples != 0) begin
      $display("measure: redirect_ic_hit_latency_max %0d", ic_max);
      $display("measure: redirect_ic_hit_latency_mean %0.2f", real'(ic_sum) / real'(ic_samples));
    end else begin
      $display("measure: redirect_ic_hit_latency_max none");
    end
    $display("measure: redirect_ic_hit_over_limit %0d", ic_over);
    for (int reason = 0; reason < SKIP_COUNT; reason++) begin
      $display("measure: redirect_unclassified_%s %0d", skip_name(skip_e'(reason)),
               skipped[reason]);
    end
    full_sets = 0;
    foreach (uc_set_keys[set]) if (uc_set_keys[set] > CFG.uc_ways) full_sets++;
    $display("measure: redirect_uc_sets_over_ways %0d", full_sets);
    $display("measure: redirect_uc_blocks_after_walk %0d", walked_blocks);
    $display("measure: redirect_to_full_line_keys %0d", full_line_targets);
    $display("measure: fence_i_redirects %0d", fence_redirects);
    $display("measure: fence_i_with_fills_in_flight %0d", fence_fills_in_flight);
    // A test that asks for a class with no sample did not run its check.
    if (require_uc && uc_samples == 0) begin
      $display(
          "ERROR: redirect-latency-uc: no redirect classified as a micro-op cache hit was measured");
    end
    if (fence_fills_in_flight < fence_fills_min) begin
      $display("ERROR: case: %0d FENCE.I redirects with a fill outstanding, %0d required",
               fence_fills_in_flight, fence_fills_min);
    end
    if (uc_samples < uc_samples_min) begin
      $display(
          "ERROR: redirect-latency-uc: %0d redirects classified as micro-op cache hits, %0d required",
          uc_samples, uc_samples_min);
    end
    if (require_ic && ic_samples == 0) begin
      $display("ERROR: redirect-latency-ic: no redirect classified as an I-cache hit was measured");
    end
  end

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  // The cover points of the test plan, as seen at the ports. The coverage run
  // sums them over every test.
  wh_uop_t first_uop;
  assign first_uop = deliver_uop[0];

  c_ar_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);
  c_r_error :
  cover property (@(posedge clk) disable iff (!rst_n)
                  m_axi_rvalid && m_axi_r.resp != AXI_RESP_OKAY);
  c_r_back_to_back_ids :
  cover property (@(posedge clk) disable iff (!rst_n)
                  m_axi_rvalid && !m_axi_r.last ##1 m_axi_rvalid && m_axi_r.id != $past(
      m_axi_r.id
  ));
  c_full_group :
  cover property (@(posedge clk) disable iff (!rst_n) &deliver_valid && deliver_ready);
  c_group_waits :
  cover property (@(posedge clk) disable iff (!rst_n) deliver_valid[0] && !deliver_ready);
  c_redirect_drops_group :
  cover property (@(posedge clk) disable iff (!rst_n) redirect_valid && deliver_valid[0]);
  c_redirect_mispredict :
  cover property (@(posedge clk) disable iff (!rst_n)
                  redirect_valid && redirect.cause == RD_MISPREDICT);
  c_redirect_trap :
  cover property (@(posedge clk) disable iff (!rst_n) redirect_valid && redirect.cause == RD_TRAP);
  c_redirect_xret :
  cover property (@(posedge clk) disable iff (!rst_n) redirect_valid && redirect.cause == RD_XRET);
  c_redirect_fence_i :
  cover property (@(posedge clk) disable iff (!rst_n)
                  redirect_valid && redirect.cause == RD_FENCE_I);
  c_redirect_sfence :
  cover property (@(posedge clk) disable iff (!rst_n)
                  redirect_valid && redirect.cause == RD_SFENCE_VMA);
  c_redirect_refetch :
  cover property (@(posedge clk) disable iff (!rst_n)
                  redirect_valid && redirect.cause == RD_REFETCH);
  c_commit_with_redirect :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && redirect_valid);
  c_walk_waits :
  cover property (@(posedge clk) disable iff (!rst_n) walk_req_valid && !walk_req_ready);
  c_walk_page_fault :
  cover property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid && walk_rsp.page_fault);
  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) apb_rsp.pready && apb_rsp.pslverr);
  c_err_irq :
  cover property (@(posedge clk) disable iff (!rst_n) err_irq);
  c_uop_access_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
                  deliver_valid[0] && first_uop.exc_valid && first_uop.exc_cause == EXC_INSTR_ACCESS);
  c_uop_page_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
                  deliver_valid[0] && first_uop.exc_valid && first_uop.exc_cause == EXC_INSTR_PAGE);
  c_uop_split_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
                  deliver_valid[0] && first_uop.exc_valid && first_uop.len == 4'd4);
  c_uop_fused :
  cover property (@(posedge clk) disable iff (!rst_n) deliver_valid[0] && first_uop.fused);
  c_uop_line_crossing :
  cover property (@(posedge clk) disable iff (!rst_n)
                  deliver_valid[0] && !first_uop.exc_valid && first_uop.len == 4'd4
                  && first_uop.pc[5:0] == 6'd62);
  c_uop_page_crossing :
  cover property (@(posedge clk) disable iff (!rst_n)
                  deliver_valid[0] && !first_uop.exc_valid && first_uop.len == 4'd4
                  && first_uop.pc[11:0] == 12'hffe);
  c_redirect_hot_target :
  cover property (@(posedge clk) disable iff (!rst_n) hot_redirect);
  c_fence_i_fill_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
                  redirect_valid && redirect.cause == RD_FENCE_I && fill_busy != '0);
  c_redirect_on_last_beat :
  cover property (@(posedge clk) disable iff (!rst_n) redirect_valid && r_last_fire);

endmodule
