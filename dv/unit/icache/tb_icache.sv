// Unit testbench of the instruction cache, random and directed tests selected by +test.
module tb_icache;
  import wh_pkg::*;
  import wh_icache_tb_pkg::*;

  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int unsigned WAYS = CFG.ic_ways;
  localparam int unsigned SETS = CFG.ic_sets;
  localparam int unsigned TAG_W = PA_W - PAGE_OFF_W;
  localparam int unsigned DATA_ENTRY_W = 256 + 8;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  wh_flush_t flush;
  logic fence_i;
  wh_priv_e priv;
  logic parity_en;
  logic [4:0] pf_cap;
  logic fetch_valid;
  logic fetch_ready;
  wh_ftq_ptr_t fetch_ptr;
  wh_block_t fetch_block;
  logic ovr_valid;
  wh_ftq_ptr_t ovr_ptr;
  wh_block_t ovr_block;
  logic itlb_dm_req_valid;
  logic [VA_W-1:0] itlb_dm_req_va;
  logic itlb_dm_req_hi_fault;
  wh_xlate_t itlb_dm_rsp;
  logic itlb_walk_busy;
  logic ra_valid;
  logic ra_ready;
  wh_line_req_t ra_req;
  logic cgp_valid;
  logic cgp_ready;
  wh_line_pair_req_t cgp_req;
  wh_line_pair_req_t cgp_req_second;
  wh_cgp_req_t cgp_req_port;
  assign cgp_req_port = '{second: cgp_req_second, first: cgp_req};
  logic itlb_pf_req_valid;
  logic [VA_W-1:0] itlb_pf_req_va;
  wh_xlate_t itlb_pf_rsp;
  logic fpkt_valid;
  logic fpkt_ready;
  wh_fetch_pkt_t fpkt;
  logic m_axi_arvalid;
  logic m_axi_arready;
  wh_axi_ar_t m_axi_ar;
  logic m_axi_rvalid;
  logic m_axi_rready;
  wh_axi_r_t m_axi_r;
  logic demand_wait;
  wh_err_t err;
  logic [1:0] ev_demand_miss;
  logic ev_pf_issued;
  logic ev_pf_used;
  logic [2:0] ev_pf_dropped;
  wh_ic_inval_t [1:0] uc_inval;
  wh_cgp_events_t cgp_ev;

  wh_icache #(
      .CFG(CFG),
      .axi_ar_t(wh_axi_ar_t),
      .axi_r_t(wh_axi_r_t)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .fence_i(fence_i),
      .priv(priv),
      .parity_en(parity_en),
      .pf_cap(pf_cap),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_ptr(fetch_ptr),
      .fetch_block(fetch_block),
      .ovr_valid(ovr_valid),
      .ovr_ptr(ovr_ptr),
      .ovr_block(ovr_block),
      .itlb_dm_req_valid(itlb_dm_req_valid),
      .itlb_dm_req_va(itlb_dm_req_va),
      .itlb_dm_req_hi_fault(itlb_dm_req_hi_fault),
      .itlb_dm_rsp(itlb_dm_rsp),
      .itlb_walk_busy(itlb_walk_busy),
      .ra_valid(ra_valid),
      .ra_ready(ra_ready),
      .ra_req(ra_req),
      .cgp_valid(cgp_valid),
      .cgp_ready(cgp_ready),
      .cgp_req(cgp_req_port),
      .itlb_pf_req_valid(itlb_pf_req_valid),
      .itlb_pf_req_va(itlb_pf_req_va),
      .itlb_pf_rsp(itlb_pf_rsp),
      .fpkt_valid(fpkt_valid),
      .fpkt_ready(fpkt_ready),
      .fpkt(fpkt),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_ar(m_axi_ar),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_r(m_axi_r),
      .demand_wait(demand_wait),
      .err(err),
      .ev_demand_miss(ev_demand_miss),
      .ev_pf_issued(ev_pf_issued),
      .ev_pf_used(ev_pf_used),
      .ev_pf_dropped(ev_pf_dropped),
      .uc_inval(uc_inval),
      .cgp_ev(cgp_ev)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  mem_model mem;
  tlb_model tlb;
  axi_model axi;
  ftq_model ftq;

  longint unsigned cycle;
  int unsigned errors;
  int unsigned packets;
  int unsigned fault_packets;
  int unsigned err_count[16];
  wh_err_t err_log[$];
  longint unsigned last_packet_cycle;
  longint unsigned first_packet_cycle;

  // Knobs, written by the tests between clock edges
  bit random_flush;
  bit verbose;
  bit random_ra;
  bit random_flips;
  bit drain;
  int unsigned window;
  int unsigned p_fetch;
  int unsigned p_fpkt_ready;
  int unsigned p_flush;
  int unsigned p_fence;
  int unsigned p_ra;
  int unsigned p_cgp;
  int unsigned p_flip;
  longint unsigned ra_script[$];
  longint unsigned cgp_script[$];  // one line a request
  wh_line_pair_req_t cgp_pairs[$];  // taken before cgp_script
  wh_line_pair_req_t cgp_seconds[$];  // second pair of each of cgp_pairs, lines 0 when unused
  logic cgp_paired;  // the request on the port came from cgp_pairs
  logic ra_scripted;  // the request on the port came from ra_script
  bit req_flush_all;
  bit req_fence;
  bit req_flush_part;
  wh_ftq_ptr_t req_flush_ptr;
  longint unsigned fence_lines[$];

  // Overrides, events and walk retries
  bit random_ovr;
  int unsigned p_ovr;
  int unsigned overrides;
  int unsigned ovr_at[6];  // F0, F1, holding slot, F2 with data, F2 waiting, not fetched
  int unsigned ovr_sent;  // packets that left in their override's cycle
  int unsigned ev_dm;
  int unsigned ev_issued;
  int unsigned ev_used;
  int unsigned ev_dropped;
  int unsigned ev_drop_pairs;  // cycles with drops in two or more stages
  int unsigned ev_cgp_issued;
  int unsigned ev_cgp_used;
  int unsigned ev_cgp_unused;
  int unsigned inval_sets[2][$];  // sets reported on each inclusion port
  int unsigned busy_lookups;  // F2 lookups sent while the walk was busy
  int unsigned pf_xlates;  // requests on the ITLB prefetch port
  int unsigned last_alloc_set;
  int unsigned last_alloc_way;
  longint unsigned last_alloc_line;
  longint unsigned inval_cycle[2][$];  // cycle of every inclusion report
  longint unsigned ovr_pkt_cycle;  // cycle the last overridden block left
  longint unsigned ovr_pkt_gap;  // cycles from the packet before it
  longint unsigned last_pkt_cycle;
  wh_ftq_ptr_t ovr_watch;
  bit ovr_watch_valid;

  // Parity injection, carried out at the falling edge
  logic flip_req;
  int unsigned flip_kind;  // 0 lower data, 1 upper data, 2 lookup tag, 3 probe tag
  int unsigned flip_way;
  int unsigned flip_set;
  int unsigned flip_bit;
  bit flipped[int unsigned];
  int unsigned flips_done;

  typedef struct {
    int unsigned kind;
    int unsigned way;
    int unsigned set;
    int unsigned bit_index;
  } flip_t;
  flip_t flip_queue[$];

  // Fill monitor: the set and way each fill was given, whether its beats are
  // still owed, and the line each way was last filled with
  bit fill_owed[int unsigned];
  int unsigned fill_set_of[int unsigned];
  int unsigned fill_way_of[int unsigned];
  longint unsigned way_line[int unsigned];
  bit copy_check;
  int unsigned copy_set;
  longint unsigned copy_line;

  function automatic void fail(string msg);
    $display("ERROR: cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // One line of its pair
  function automatic wh_line_pair_req_t pair_of(longint unsigned va);
    wh_line_pair_req_t r;
    r.pair  = va[VA_W-1:LINE_OFF_W+1];
    r.lines = va[LINE_OFF_W] ? 2'b10 : 2'b01;
    return r;
  endfunction

  function automatic bit is_flushed(wh_flush_t f, wh_ftq_ptr_t p);
    return f.valid && (f.all || !ftq_older(p, f.ptr));
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Expected bytes and faults come from the memory and translation models.
  function automatic void check_packet(wh_fetch_pkt_t p);
    blk_t b;
    longint unsigned pa;
    longint unsigned line;
    bit exp_fault;
    wh_exc_e exp_cause;
    int unsigned exp_off;
    int unsigned good;
    bit crossing;

    if (p.ptr != ftq.deliver_ptr) begin
      fail($sformatf("packet ptr %0h, expected %0h", p.ptr, ftq.deliver_ptr));
      return;
    end
    b = ftq.blk[32'(p.ptr)];
    if (p.block != to_block(b)) begin
      fail($sformatf(
           "packet block %0h+%0d taken %0b target %0h, expected %0h+%0d taken %0b target %0h",
           p.block.start,
           p.block.len,
           p.block.taken,
           p.block.target,
           b.start,
           b.len,
           b.taken,
           b.target
           ));
    end
    if (ovr_watch_valid && p.ptr == ovr_watch) begin
      ovr_pkt_cycle = cycle;
      ovr_pkt_gap   = cycle - last_pkt_cycle;
    end
    last_pkt_cycle = cycle;
    pa = tlb.pa_of(b.start);
    line = pa >> 6;
    crossing = 32'(b.start % 64) + b.len > 64;
    exp_fault = 0;
    exp_cause = EXC_NONE;
    exp_off = 0;
    if (b.hi_fault) begin
      exp_fault = 1;
      exp_cause = EXC_INSTR_ACCESS;
    end else if (tlb.fault_page.exists(b.start >> 12)) begin
      exp_fault = 1;
      exp_cause = EXC_INSTR_PAGE;
    end else if (mem.err_line(line)) begin
      exp_fault = 1;
      exp_cause = EXC_INSTR_ACCESS;
    end else if (crossing && mem.err_line(line + 1)) begin
      exp_fault = 1;
      exp_cause = EXC_INSTR_ACCESS;
      exp_off   = 64 - 32'(b.start % 64);
    end
    if (p.fault_valid != exp_fault
        || (exp_fault && (p.fault_cause != exp_cause || 32'(p.fault_off) != exp_off))) begin
      fail($sformatf(
           "block %0h+%0d: fault %0b/%0d@%0d, expected %0b/%0d@%0d",
           b.start,
           b.len,
           p.fault_valid,
           p.fault_cause,
           p.fault_off,
           exp_fault,
           exp_cause,
           exp_off
           ));
    end
    good = exp_fault ? exp_off : b.len;
    for (int unsigned i = 0; i < good; i++) begin
      logic [7:0] got;
      logic [7:0] want;
      got  = p.parcels[i/2][8*(i%2)+:8];
      want = mem.read_byte(pa + 64'(i));
      if (got !== want) begin
        fail($sformatf(
             "block %0h+%0d byte %0d: %02h, expected %02h (pa %0h)",
             b.start,
             b.len,
             i,
             got,
             want,
             pa + 64'(i)
             ));
        break;
      end
    end
    if (exp_fault) begin
      fault_packets++;
    end
    packets++;
    if (first_packet_cycle == 0) begin
      first_packet_cycle = cycle;
    end
    last_packet_cycle = cycle;
    ftq.deliver_ptr   = ftq.inc(ftq.deliver_ptr);
  endfunction

  function automatic void check_ar(wh_axi_ar_t ar);
    longint unsigned line;
    line = 64'(ar.addr) >> 6;
    if (ar.addr[5:0] != 0 || ar.len != 8'd1 || ar.size != 3'd5 || ar.burst != 2'b01
        || ar.cache != 4'b1111 || ar.prot != {1'b1, 1'b0, priv != PRIV_U}) begin
      fail($sformatf("AR fields %p", ar));
    end
    if (32'(ar.id) >= CFG.mshrs) begin
      fail($sformatf("AR id %0d out of range", ar.id));
    end
    if (axi.id_outstanding(32'(ar.id))) begin
      fail($sformatf("AR id %0d already outstanding", ar.id));
    end
    if (axi.line_outstanding(line)) begin
      fail($sformatf("AR for line %0h already outstanding", line << 6));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVER
  // ---------------------------------------------------------------------------
  // Outputs are sampled at the rising edge; every input is driven for the
  // next cycle with a nonblocking assignment.
  int unsigned r_idx;
  bit r_busy;
  longint unsigned last_fetch_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      wh_flush_t fl;
      wh_xlate_t dm;
      wh_xlate_t pf;
      wh_block_t blk_out;
      blk_t b;
      bit fence_now;
      bit ovr_now;

      cycle <= cycle + 1;
      tlb.tick();

      // Observe the cycle that ends here
      if (fetch_valid && fetch_ready && !is_flushed(flush, fetch_ptr)) begin
        last_fetch_line = 64'(fetch_block.start) >> 6;
        ftq.fetch_ptr   = ftq.inc(ftq.fetch_ptr);
      end
      // The override's own flush drops only younger blocks. A packet of the
      // overridden block that leaves in this cycle must carry the new block.
      if (ovr_valid) begin
        blk_t nb;
        nb = ftq.blk[32'(ovr_ptr)];
        nb.len = 32'(ovr_block.len);
        nb.taken = ovr_block.taken;
        nb.cfi_off = 32'(ovr_block.cfi_off);
        nb.cfi_kind = 32'(ovr_block.cfi_kind);
        nb.target = 64'(ovr_block.target);
        nb.br_valid = ovr_block.br_valid;
        nb.br_off = 32'(ovr_block.br_off);
        ftq.apply_override(ovr_ptr, nb);
        overrides++;
        if (fetch_valid && fetch_ready && fetch_ptr == ovr_ptr) begin
          ovr_at[0]++;
        end else if (dut.u_front.f1_valid_q && dut.u_front.f1_ptr_q == ovr_ptr) begin
          ovr_at[1]++;
        end else if (dut.u_front.h_valid_q && dut.u_front.h_ptr_q == ovr_ptr) begin
          ovr_at[2]++;
        end else if (dut.f2_valid_q && dut.f2_ptr_q == ovr_ptr) begin
          ovr_at[(dut.f2_look_q||dut.f2_ready_q)?3 : 4]++;
        end else begin
          ovr_at[5]++;
        end
      end
      if (fpkt_valid && fpkt_ready && !is_flushed(flush, fpkt.ptr)) begin
        if (ovr_valid && fpkt.ptr == ovr_ptr) begin
          ovr_sent++;
        end
        check_packet(fpkt);
      end
      if (flush.valid && !(ovr_valid && !flush.all && flush.ptr == ftq.inc(ovr_ptr))) begin
        if (flush.all) begin
          ftq.flush_all();
        end else begin
          ftq.flush_from(flush.ptr);
        end
      end
      ev_dm += 32'(ev_demand_miss);
      ev_issued += 32'(ev_pf_issued);
      ev_used += 32'(ev_pf_used);
      ev_dropped += 32'(ev_pf_dropped);
      if (verbose && ev_pf_dropped != 0) begin
        $display("%0d: %0d prefetches dropped", cycle, ev_pf_dropped);
      end
      if (verbose && cgp_valid && cgp_ready) begin
        $display("%0d: call-graph pair %0h lines %b taken", cycle, cgp_req.pair, cgp_req.lines);
      end
      if (verbose && ra_valid && ra_ready) begin
        $display("%0d: run-ahead line %0h taken", cycle, ra_req.va);
      end
      if (verbose && itlb_pf_req_valid) begin
        $display("%0d: prefetch translation of %0h", cycle, itlb_pf_req_va);
      end
      ev_drop_pairs += 32'(ev_pf_dropped >= 2'd2);
      ev_cgp_issued += 32'(cgp_ev.issued);
      ev_cgp_used += 32'(cgp_ev.used);
      ev_cgp_unused += 32'(cgp_ev.unused);
      for (int p = 0; p < 2; p++) begin
        if (uc_inval[p].valid) begin
          inval_sets[p].push_back(32'(uc_inval[p].set));
          inval_cycle[p].push_back(cycle);
        end
      end
      if (itlb_pf_req_valid) begin
        pf_xlates++;
      end
      // Without a block offered, a lookup can only be a retry of the held one.
      if (itlb_walk_busy && itlb_dm_req_valid && !fetch_valid) begin
        busy_lookups++;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        check_ar(m_axi_ar);
        if (verbose) begin
          $display("%0d: AR id %0d addr %0h", cycle, m_axi_ar.id, m_axi_ar.addr);
        end
        axi.accept(32'(m_axi_ar.id), 64'(m_axi_ar.addr) >> 6, mem, cycle);
      end
      // A new fill never takes a way whose fill still owes beats.
      if (dut.alloc_valid) begin
        int unsigned id;
        id = 32'(dut.free_id);
        foreach (fill_owed[j]) begin
          if (fill_owed[j] && j != id && fill_set_of[j] == 32'(dut.alloc_set)
              && fill_way_of[j] == 32'(dut.alloc_way)) begin
            fail($sformatf(
                 "fill of line %0h given set %0d way %0d while fill %0d owes beats there",
                 64'(dut.alloc_line) << 6,
                 dut.alloc_set,
                 dut.alloc_way,
                 j
                 ));
          end
        end
        fill_owed[id]   = 1;
        fill_set_of[id] = 32'(dut.alloc_set);
        fill_way_of[id] = 32'(dut.alloc_way);
        last_alloc_set  = 32'(dut.alloc_set);
        last_alloc_way  = 32'(dut.alloc_way);
        last_alloc_line = 64'(dut.alloc_line);
      end
      if (m_axi_rvalid && m_axi_rready) begin
        axi.txns[r_idx].beats++;
        if (axi.txns[r_idx].beats == 2) begin
          fill_owed[axi.txns[r_idx].id] = 0;
          axi.txns.delete(r_idx);
        end else begin
          axi.txns[r_idx].ready_at = cycle + 64'(axi.beat_gap);
        end
        r_busy = 0;
      end
      if (dut.fill_ins) begin
        way_line[32'(dut.fill_set)*WAYS+32'(dut.fill_way)] = 64'(dut.fill_line);
        copy_check = 1;
        copy_set = 32'(dut.fill_set);
        copy_line = 64'(dut.fill_line);
      end
      if (ra_valid && ra_ready && ra_scripted) begin
        void'(ra_script.pop_front());
      end
      if (cgp_valid && cgp_ready && !random_ra) begin
        if (cgp_paired && cgp_pairs.size() > 0) begin
          void'(cgp_pairs.pop_front());
          void'(cgp_seconds.pop_front());
        end else if (!cgp_paired && cgp_script.size() > 0) begin
          void'(cgp_script.pop_front());
        end
      end
      if (err.valid) begin
        err_count[err.kind]++;
        err_log.push_back(err);
      end
      if (random_flips && dut.fill_ins) begin
        flipped.delete(32'(dut.fill_set) * WAYS + 32'(dut.fill_way));
      end

      // Translation responses, one cycle after the request
      dm = '0;
      if (itlb_dm_req_valid) begin
        dm = tlb.lookup(64'(itlb_dm_req_va), itlb_dm_req_hi_fault, 1);
      end
      itlb_dm_rsp <= dm;
      itlb_walk_busy <= tlb.walk_busy;
      pf = '0;
      if (itlb_pf_req_valid) begin
        pf = tlb.lookup(64'(itlb_pf_req_va), 0, 0);
      end
      itlb_pf_rsp <= pf;

      // Flush and FENCE.I
      fl = '0;
      fence_now = 0;
      ovr_now = 0;
      if (req_fence || (random_flush && $urandom_range(9999, 0) < p_fence)) begin
        fence_now = 1;
        fl.valid = 1;
        fl.all = 1;
        fl.src = FL_BACKEND;
        req_fence = 0;
      end else if (req_flush_all || (random_flush && $urandom_range(999, 0) < p_flush / 3)) begin
        fl.valid = 1;
        fl.all = 1;
        fl.src = FL_BACKEND;
        req_flush_all = 0;
      end else if (req_flush_part) begin
        fl.valid = 1;
        fl.src = FL_OVERRIDE;
        fl.ptr = req_flush_ptr;
        req_flush_part = 0;
      end else if (random_ovr && $urandom_range(
              999, 0
          ) < p_ovr && ftq.distance(
              ftq.deliver_ptr, ftq.write_ptr
          ) > 0) begin
        // Override of any block not yet delivered, in flight or not
        wh_ftq_ptr_t k;
        blk_t nb;
        k = ftq.deliver_ptr;
        repeat ($urandom_range(
            ftq.distance(ftq.deliver_ptr, ftq.write_ptr) - 1, 0
        )) begin
          k = ftq.inc(k);
        end
        nb = ftq.new_length(k, $urandom_range(1, 0));
        ovr_now = 1;
        ovr_ptr   <= k;
        ovr_block <= to_block(nb);
        fl.valid = 1;
        fl.src   = FL_OVERRIDE;
        fl.ptr   = ftq.inc(k);
      end else if (random_flush && $urandom_range(
              999, 0
          ) < p_flush && ftq.distance(
              ftq.deliver_ptr, ftq.fetch_ptr
          ) > 0) begin
        fl.valid = 1;
        fl.src   = $urandom_range(1, 0) ? FL_PREDECODE : FL_OVERRIDE;
        fl.ptr   = ftq.deliver_ptr;
        repeat ($urandom_range(
            ftq.distance(ftq.deliver_ptr, ftq.fetch_ptr), 0
        )) begin
          fl.ptr = ftq.inc(fl.ptr);
        end
      end
      if (fence_now) begin
        // Stores made before the FENCE.I
        foreach (fence_lines[i]) begin
          mem.store(fence_lines[i]);
        end
        fence_lines.delete();
        if (random_flush) begin
          repeat (4) begin
            mem.store(tlb.pa_of(ftq.entry_points[$urandom_range(ftq.entry_points.size()-1, 0)]
                      ) >> 6);
          end
          mem.store(tlb.pa_of(last_fetch_line << 6) >> 6);
        end
      end
      flush <= fl;
      fence_i <= fence_now;
      ovr_valid <= ovr_now;

      // Fetch blocks; the flush just driven takes effect first. The block an
      // override keeps may be offered in the override's cycle, still with its
      // old length, as the FTQ rewrites it at the end of that cycle.
      if (fl.valid && !(ovr_now && ftq.older(ftq.fetch_ptr, fl.ptr))) begin
        fetch_valid <= 1'b0;
      end else begin
        if (ftq.fetch_ptr == ftq.write_ptr && !drain) begin
          void'(ftq.generate_next(window));
        end
        if (ftq.fetch_ptr != ftq.write_ptr && $urandom_range(99, 0) < p_fetch) begin
          b = ftq.blk[32'(ftq.fetch_ptr)];
          blk_out = to_block(b);
          fetch_valid <= 1'b1;
          fetch_ptr   <= ftq.fetch_ptr;
          fetch_block <= blk_out;
        end else begin
          fetch_valid <= 1'b0;
        end
      end
      fpkt_ready <= $urandom_range(99, 0) < p_fpkt_ready;

      // Run-ahead and call-graph prefetch requests
      if (!(ra_valid && !ra_ready)) begin
        wh_line_req_t r;
        r = '0;
        if (random_ra) begin
          if ($urandom_range(99, 0) < p_ra) begin
            if ($urandom_range(1, 0) == 0) begin
              r.va = VA_W'((last_fetch_line + 64'($urandom_range(4, 1))) << 6);
            end else begin
              r.va =
                  VA_W'(ftq.entry_points[$urandom_range(ftq.entry_points.size()-1, 0)] & ~64'h3F);
            end
            ra_valid <= 1'b1;
            ra_req   <= r;
          end else begin
            ra_valid <= 1'b0;
          end
          ra_scripted <= 1'b0;
        end else if (ra_script.size() > 0) begin
          r.va = VA_W'(ra_script[0]);
          ra_valid <= 1'b1;
          ra_req <= r;
          ra_scripted <= 1'b1;
        end else begin
          ra_valid <= 1'b0;
          ra_scripted <= 1'b0;
        end
      end
      if (!(cgp_valid && !cgp_ready)) begin
        wh_line_pair_req_t r;
        wh_line_pair_req_t r2;
        longint unsigned va;
        va = ftq.region_base + 64'($urandom_range(ftq.region_bytes - 1, 0));
        r = pair_of(va);
        r.lines = 2'($urandom_range(3, 1));
        // Half of the random requests add a pair of the other VA[7] in the page
        va = (va & ~64'hF80) | (64'($urandom_range(15, 0)) << 8) | (~va & 64'h80);
        r2 = pair_of(va);
        r2.lines = ($urandom_range(1, 0) == 1) ? 2'($urandom_range(3, 1)) : 2'b00;
        cgp_paired <= 1'b0;
        if (random_ra) begin
          cgp_valid <= $urandom_range(99, 0) < p_cgp;
        end else if (cgp_pairs.size() > 0) begin
          cgp_valid  <= 1'b1;
          cgp_paired <= 1'b1;
          r = cgp_pairs[0];
          r2 = cgp_seconds[0];
        end else begin
          cgp_valid <= cgp_script.size() > 0;
          r2 = '0;
          if (cgp_script.size() > 0) begin
            r = pair_of(cgp_script[0]);
          end
        end
        cgp_req <= r;
        cgp_req_second <= r2;
      end

      // AXI subordinate
      m_axi_arready <= $urandom_range(99, 0) < axi.p_arready;
      if (!r_busy) begin
        int unsigned idx;
        if (axi.pick(cycle, idx)) begin
          wh_axi_r_t r;
          txn_t t;
          t = axi.txns[idx];
          r.id = AXI_ID_W'(t.id);
          r.data = mem.half(t.line, t.beats, t.ep);
          r.resp = (t.err && (t.beats == 32'(t.line % 2))) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          r.last = t.beats == 1;
          m_axi_r <= r;
          m_axi_rvalid <= 1'b1;
          r_idx  = idx;
          r_busy = 1;
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end

      // Parity flips on valid lines, each (set, way) once until refilled
      flip_req <= 1'b0;
      if (flip_queue.size() > 0) begin
        flip_t f;
        f = flip_queue.pop_front();
        flip_req  <= 1'b1;
        flip_set  <= f.set;
        flip_way  <= f.way;
        flip_kind <= f.kind;
        flip_bit  <= f.bit_index;
      end else if (random_flips && $urandom_range(9999, 0) < p_flip) begin
        int unsigned s;
        int unsigned w;
        s = $urandom_range(SETS - 1, 0);
        w = $urandom_range(WAYS - 1, 0);
        if (dut.u_valid.valid_q[s][w] && !flipped.exists(s * WAYS + w)) begin
          flipped[s*WAYS+w] = 1;
          flip_req  <= 1'b1;
          flip_set  <= s;
          flip_way  <= w;
          flip_kind <= $urandom_range(3, 0);
          flip_bit  <= $urandom_range(DATA_ENTRY_W - 1, 0);
        end
      end
    end
  end

  // Flip one stored bit through the RAM models' injection function.
  for (genvar w = 0; w < WAYS; w++) begin : g_flip
    always @(negedge clk) begin
      if (flip_req && flip_way == w) begin
        flips_done++;
        case (flip_kind)
          0: dut.u_data.g_way[w].u_lo.flip(flip_set, flip_bit);
          1: dut.u_data.g_way[w].u_hi.flip(flip_set, flip_bit);
          2: begin
            if (flip_set % 2 == 1) begin
              dut.u_tags.g_way[w].u_odd.flip(flip_set / 2, flip_bit % (TAG_W + 1));
            end else begin
              dut.u_tags.g_way[w].u_even.flip(flip_set / 2, flip_bit % (TAG_W + 1));
            end
          end
          // The probe bank that the set's lines read
          default: begin
            case (flip_set % 4)
              0: dut.u_tags.g_way[w].g_probe[0].u_probe.flip(flip_set / 2, flip_bit % (TAG_W + 1));
              1: dut.u_tags.g_way[w].g_probe[1].u_probe.flip(flip_set / 2, flip_bit % (TAG_W + 1));
              2: dut.u_tags.g_way[w].g_probe[2].u_probe.flip(flip_set / 2, flip_bit % (TAG_W + 1));
              default:
              dut.u_tags.g_way[w].g_probe[3].u_probe.flip(flip_set / 2, flip_bit % (TAG_W + 1));
            endcase
          end
        endcase
      end
    end
  end

  // A line installed is valid in one way of its set at most.
  always @(negedge clk) begin
    if (copy_check) begin
      int unsigned n;
      n = 0;
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (dut.u_valid.valid_q[copy_set][w] && way_line.exists(
                copy_set * WAYS + w
            ) && way_line[copy_set*WAYS+w] == copy_line) begin
          n++;
        end
      end
      if (n > 1) begin
        fail($sformatf("line %0h valid in %0d ways of set %0d", copy_line << 6, n, copy_set));
      end
      copy_check = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // TEST HELPERS
  // ---------------------------------------------------------------------------
  task automatic cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic send_block(longint unsigned start, int unsigned len);
    blk_t b;
    b.start = start;
    b.len = len;
    b.hi_fault = 0;
    ftq.script.push_back(b);
  endtask

  task automatic wait_delivered(int unsigned limit, string what);
    int unsigned n;
    n = 0;
    while ((ftq.script.size() > 0 || ftq.deliver_ptr != ftq.write_ptr) && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (n >= limit) begin
      fail($sformatf("%s: blocks not delivered after %0d cycles", what, limit));
    end
  endtask

  // Idle means no fill for 16 cycles in a row, since a request still in the
  // run-ahead stages can start one a few cycles later.
  task automatic wait_idle_axi(int unsigned limit);
    int unsigned n;
    int unsigned quiet;
    n = 0;
    quiet = 0;
    while (quiet < 16 && n < limit) begin
      @(negedge clk);
      n++;
      if (axi.txns.size() > 0 || m_axi_arvalid || ra_script.size() > 0) begin
        quiet = 0;
      end else begin
        quiet++;
      end
    end
  endtask

  task automatic wait_ar(longint unsigned line, int unsigned count, int unsigned limit,
                         string what);
    int unsigned n;
    n = 0;
    while (!(axi.ar_per_line.exists(
        line
    ) && axi.ar_per_line[line] >= count) && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (n >= limit) begin
      fail($sformatf("%s: no AR %0d for line %0h", what, count, line << 6));
    end
  endtask

  function automatic int unsigned ars(longint unsigned line);
    return axi.ar_per_line.exists(line) ? axi.ar_per_line[line] : 0;
  endfunction

  task automatic fence();
    req_fence = 1;
    cycles(2);
  endtask

  task automatic directed_setup();
    mem.err_enable = 0;
    random_ra = 0;
    random_flush = 0;
    random_ra = 0;
    random_flips = 0;
    ftq.scripted = 1;
    p_fetch = 100;
    p_fpkt_ready = 100;
    tlb.identity = 1;
  endtask

  // ---------------------------------------------------------------------------
  // CALL-GRAPH CLASS, INCLUSION AND DROPS
  // ---------------------------------------------------------------------------
  task automatic expect_cgp(string what, int unsigned issued, int unsigned used,
                            int unsigned unused);
    if (ev_cgp_issued != issued || ev_cgp_used != used || ev_cgp_unused != unused) begin
      fail($sformatf(
           "%s: call-graph issued %0d, used %0d, unused %0d; expected %0d %0d %0d",
           what,
           ev_cgp_issued,
           ev_cgp_used,
           ev_cgp_unused,
           issued,
           used,
           unused
           ));
    end
  endtask

  function automatic int unsigned set_of(longint unsigned va);
    return 32'((va >> 6) % SETS);
  endfunction

  task automatic expect_inval(string what, int unsigned port, int unsigned want[$]);
    if (inval_sets[port].size() != want.size()) begin
      fail($sformatf(
           "%s: %0d lines reported on port %0d, expected %0d",
           what,
           inval_sets[port].size(),
           port,
           want.size()
           ));
    end else begin
      foreach (want[i]) begin
        if (inval_sets[port][i] != want[i]) begin
          fail($sformatf(
               "%s: report %0d names set %0d, expected %0d", what, i, inval_sets[port][i], want[i]
               ));
        end
      end
    end
    inval_sets[port].delete();
    inval_cycle[port].delete();
  endtask

  // Call-graph fills are told apart from run-ahead fills: issued, used on the
  // first demand hit, and unused when evicted first.
  task automatic test_cgp_class();
    longint unsigned base;
    longint unsigned victim;
    int unsigned want[$];
    directed_setup();
    fence();
    base = 64'h8020_0000;
    inval_sets[0].delete();
    inval_sets[1].delete();

    cgp_script.push_back(base);
    wait_ar(base >> 6, 1, 200, "cgp_class issue");
    wait_idle_axi(400);
    expect_cgp("issued", 1, 0, 0);
    if (ev_issued != 1) begin
      fail("cgp_class: a call-graph fill is not counted as a prefetch fill");
    end
    send_block(base + 4, 16);
    wait_delivered(400, "cgp_class use");
    send_block(base + 4, 16);
    wait_delivered(400, "cgp_class use again");
    expect_cgp("used", 1, 1, 0);

    // A run-ahead fill counts for PF_USED only.
    ra_script.push_back(base + 64'h100);
    wait_ar((base + 64'h100) >> 6, 1, 200, "cgp_class run-ahead");
    wait_idle_axi(400);
    send_block(base + 64'h100, 16);
    wait_delivered(400, "cgp_class run-ahead use");
    expect_cgp("run-ahead", 1, 1, 0);
    if (ev_used != 2) begin
      fail($sformatf("cgp_class: %0d prefetch uses, expected 2", ev_used));
    end

    // A call-graph line no demand touches, then WAYS + 3 demand lines of its
    // set: every fill past the ways evicts a valid line.
    victim = base + 64'h200;
    cgp_script.push_back(victim);
    wait_ar(victim >> 6, 1, 200, "cgp_class victim");
    wait_idle_axi(400);
    for (int unsigned k = 1; k <= WAYS + 3; k++) begin
      send_block(victim + 64'(k) * 64'(SETS * 64), 16);
      wait_delivered(400, "cgp_class evict");
    end
    wait_idle_axi(400);
    expect_cgp("evicted", 2, 1, 1);
    for (int unsigned k = 0; k < 4; k++) begin
      want.push_back(set_of(victim));
    end
    expect_inval("cgp_class evictions", 0, want);
    want.delete();
    expect_inval("cgp_class parity", 1, want);
  endtask

  // Parity invalidations are reported on port 1, both lines of a crossing
  // block one cycle apart, and a call-graph line lost this way is unused.
  task automatic test_cgp_inval();
    longint unsigned va;
    int unsigned want[$];
    directed_setup();
    fence();
    va = 64'h8021_0000 + 64 - 8;
    inval_sets[0].delete();
    inval_sets[1].delete();
    cgp_script.push_back(va & ~64'h3F);
    cgp_script.push_back((va & ~64'h3F) + 64);
    wait_ar(((va & ~64'h3F) + 64) >> 6, 1, 200, "cgp_inval fill");
    wait_idle_axi(400);
    expect_cgp("cgp_inval fills", 2, 0, 0);
    flip_set_all(2, set_of(va), 5);
    flip_set_all(2, set_of(va) + 1, 5);
    err_log.delete();
    send_block(va, 16);
    wait_delivered(400, "cgp_inval refetch");
    wait_idle_axi(400);
    cycles(4);
    // Both lines are lost in one cycle and count as one unused prefetch.
    expect_cgp("cgp_inval", 2, 0, 1);
    want.push_back(set_of(va));
    want.push_back(set_of(va) + 1);
    expect_inval("cgp_inval parity", 1, want);
    want.delete();
    expect_inval("cgp_inval victims", 0, want);
    if (err_log.size() != 2) begin
      fail($sformatf("cgp_inval: %0d parity records, expected 2", err_log.size()));
    end
  endtask

  // The request paths: ITLB miss and fault, drops in two stages of one
  // cycle, the MSHR match both ways, and FENCE.I with the fill in flight.
  task automatic test_cgp_paths();
    longint unsigned base;
    longint unsigned fault_va;
    int unsigned drops;
    int unsigned fills;
    directed_setup();
    fence();
    base = 64'h8022_0000;
    fault_va = 64'h8023_0000;
    tlb.fault_page[fault_va>>12] = 1;

    // A fault and a translation miss drop the request, without a fill.
    fills = 32'(axi.ar_count);
    drops = ev_dropped;
    cgp_script.push_back(fault_va);
    cycles(10);
    tlb.identity = 0;
    cgp_script.push_back(64'h8024_0000);
    cycles(10);
    tlb.identity = 1;
    if (32'(axi.ar_count) != fills || ev_dropped != drops + 2) begin
      fail($sformatf(
           "cgp_paths: ITLB drops gave %0d fills and %0d drops",
           32'(axi.ar_count) - fills,
           ev_dropped - drops
           ));
    end

    // A translation fault and a filter drop of the next request, spaced 0 to
    // 3 cycles apart, are both counted. Both lines of a pair reach the same
    // stage together, so two drops in one cycle are checked with pairs.
    cgp_script.push_back(base);
    wait_ar(base >> 6, 1, 200, "cgp_paths warm");
    wait_idle_axi(400);
    drops = ev_dropped;
    for (int unsigned gap = 0; gap < 4; gap++) begin
      cgp_script.push_back(fault_va + 64);
      cycles(gap);
      cgp_script.push_back(base);
      cycles(10);
    end
    if (ev_dropped != drops + 8) begin
      fail($sformatf(
           "cgp_paths: %0d drops of four faults and four filtered lines, expected 8",
           ev_dropped - drops
           ));
    end

    // A call-graph request for a line a demand miss holds is dropped at the
    // MSHR match.
    axi.hold_all = 1;
    send_block(base + 64'h400, 16);
    wait_ar((base + 64'h400) >> 6, 1, 200, "cgp_paths demand");
    drops = ev_dropped;
    cgp_script.push_back(base + 64'h400);
    cycles(10);
    axi.hold_all = 0;
    wait_delivered(400, "cgp_paths demand");
    wait_idle_axi(400);
    if (ars((base + 64'h400) >> 6) != 1 || ev_dropped != drops + 1) begin
      fail("cgp_paths: call-graph request to a held line not dropped at the match");
    end

    // A demand miss merges into a call-graph fill, which becomes a demand
    // fill: it leaves the prefetch class and its line is not a call-graph line.
    // Its address was already sent, so the merge counts as a use.
    axi.hold_all = 1;
    cgp_script.push_back(base + 64'h800);
    wait_ar((base + 64'h800) >> 6, 1, 200, "cgp_paths prefetch");
    cycles(2);
    if (dut.pf_cnt != 1) begin
      fail("cgp_paths: call-graph fill not in the prefetch class");
    end
    send_block(base + 64'h800, 16);
    cycles(20);
    if (dut.pf_cnt != 0) begin
      fail("cgp_paths: merged fill still in the prefetch class");
    end
    axi.hold_all = 0;
    wait_delivered(400, "cgp_paths merge");
    send_block(base + 64'h800, 16);
    wait_delivered(400, "cgp_paths merge hit");
    wait_idle_axi(400);
    if (ars((base + 64'h800) >> 6) != 1) begin
      fail("cgp_paths: demand miss did not merge into the call-graph fill");
    end
    expect_cgp("merge", 2, 1, 0);

    // FENCE.I while a call-graph fill of the same line is in flight: the
    // demand waits for the stale fill, then fetches the line again.
    axi.hold_all = 1;
    cgp_script.push_back(base + 64'hC00);
    wait_ar((base + 64'hC00) >> 6, 1, 200, "cgp_paths fence");
    fence_lines.push_back((base + 64'hC00) >> 6);
    fence();
    send_block(base + 64'hC00 + 8, 24);
    cycles(40);
    if (ars((base + 64'hC00) >> 6) != 1 || !demand_wait) begin
      fail("cgp_paths: demand did not wait for the stale call-graph fill");
    end
    axi.hold_all = 0;
    wait_delivered(400, "cgp_paths fence");
    wait_idle_axi(400);
    if (ars((base + 64'hC00) >> 6) != 2) begin
      fail($sformatf(
           "cgp_paths: %0d fills of the fenced line, expected 2", ars((base + 64'hC00) >> 6)));
    end
    expect_cgp("fence", 3, 1, 0);
  endtask

  // ---------------------------------------------------------------------------
  // LINE PAIRS, PROBE REFRESH AND VICTIM RESERVATION
  // ---------------------------------------------------------------------------
  function automatic void push_pair(wh_line_pair_req_t first, wh_line_pair_req_t second);
    cgp_pairs.push_back(first);
    cgp_seconds.push_back(second);
  endfunction

  function automatic wh_line_pair_req_t pair_req(longint unsigned va, logic [1:0] lines);
    wh_line_pair_req_t r;
    r = pair_of(va);
    r.lines = lines;
    return r;
  endfunction

  // Ways of set s that hold line, valid
  function automatic int unsigned ways_holding(int unsigned s, longint unsigned line);
    int unsigned n;
    n = 0;
    for (int w = 0; w < WAYS; w++) begin
      if (dut.u_valid.valid_q[s][w] && way_line.exists(
              s * WAYS + w
          ) && way_line[s*WAYS+w] == line) begin
        n++;
      end
    end
    return n;
  endfunction

  task automatic demand_line(longint unsigned va, string what);
    send_block(va, 16);
    wait_delivered(400, what);
  endtask

  // Both lines of a pair are checked in one cycle under one translation:
  // both absent, both present, and one of each. Lines are made present by
  // demand fetches, which leave the recent-request filter empty, so that
  // the probe tags drop them.
  task automatic test_cgp_pair();
    longint unsigned base;
    int unsigned xlates;
    int unsigned drops;
    int unsigned drop_cycles;
    longint unsigned fills;
    int unsigned first_ar;
    directed_setup();
    fence();
    base = 64'h8026_0000;

    // BOTH ABSENT, ALLOCATED IN ORDER
    xlates = pf_xlates;
    drops = ev_dropped;
    first_ar = axi.ar_log.size();
    push_pair(pair_req(base, 2'b11), '0);
    wait_ar(base >> 6, 1, 200, "cgp_pair both absent, line 0");
    wait_ar((base + 64) >> 6, 1, 200, "cgp_pair both absent, line 1");
    wait_idle_axi(400);
    if (pf_xlates != xlates + 1) begin
      fail($sformatf("cgp_pair: %0d translations for one pair, expected 1", pf_xlates - xlates));
    end
    if (ev_dropped != drops) begin
      fail($sformatf("cgp_pair: %0d drops of two absent lines", ev_dropped - drops));
    end
    expect_cgp("cgp_pair both absent", 2, 0, 0);
    if (axi.ar_log.size() != first_ar + 2 || axi.ar_log[first_ar].line != base >> 6) begin
      fail("cgp_pair: the lines of a pair were not fetched lower line first");
    end

    // BOTH PRESENT
    demand_line(base + 64'h100, "cgp_pair present 0");
    demand_line(base + 64'h140, "cgp_pair present 1");
    wait_idle_axi(400);
    xlates = pf_xlates;
    drops = ev_dropped;
    drop_cycles = ev_drop_pairs;
    fills = axi.ar_count;
    push_pair(pair_req(base + 64'h100, 2'b11), '0);
    cycles(20);
    if (axi.ar_count != fills) begin
      fail($sformatf("cgp_pair: %0d fills for two present lines", axi.ar_count - fills));
    end
    if (ev_dropped != drops + 2 || ev_drop_pairs != drop_cycles + 1) begin
      fail($sformatf(
           "cgp_pair: two present lines gave %0d drops in %0d two-drop cycles, expected 2 in 1",
           ev_dropped - drops,
           ev_drop_pairs - drop_cycles
           ));
    end
    if (pf_xlates != xlates + 1) begin
      fail($sformatf("cgp_pair: %0d translations for a present pair, expected 1", pf_xlates - xlates
           ));
    end

    // ONE PRESENT, ONE ABSENT
    demand_line(base + 64'h200, "cgp_pair one present");
    wait_idle_axi(400);
    xlates = pf_xlates;
    drops  = ev_dropped;
    fills  = axi.ar_count;
    push_pair(pair_req(base + 64'h200, 2'b11), '0);
    wait_ar((base + 64'h240) >> 6, 1, 200, "cgp_pair absent half");
    wait_idle_axi(400);
    if (axi.ar_count != fills + 1 || ars((base + 64'h200) >> 6) != 1) begin
      fail($sformatf(
           "cgp_pair: %0d fills for one present and one absent line, %0d of the present one",
           axi.ar_count - fills,
           ars(
               (base + 64'h200) >> 6
           )
           ));
    end
    if (ev_dropped != drops + 1) begin
      fail($sformatf("cgp_pair: %0d drops for one present line", ev_dropped - drops));
    end
    if (pf_xlates != xlates + 1) begin
      fail($sformatf("cgp_pair: %0d translations for a mixed pair, expected 1", pf_xlates - xlates
           ));
    end
    expect_cgp("cgp_pair mixed", 3, 0, 0);

    // ONE LINE OF A PAIR, THE UPPER ONE
    fills = axi.ar_count;
    push_pair(pair_req(base + 64'h300, 2'b10), '0);
    wait_ar((base + 64'h340) >> 6, 1, 200, "cgp_pair upper line");
    wait_idle_axi(400);
    if (axi.ar_count != fills + 1 || ars((base + 64'h300) >> 6) != 0) begin
      fail("cgp_pair: a pair asking for its upper line fetched the lower one");
    end
    expect_cgp("cgp_pair upper", 4, 0, 0);
  endtask

  // Two pairs of one page in one request: four lines under one translation,
  // each line in its own probe bank and the two pairs at different rows.
  task automatic test_cgp_quad();
    longint unsigned base;
    longint unsigned lines[4];
    int unsigned xlates;
    int unsigned drops;
    int unsigned issued;
    longint unsigned fills;
    directed_setup();
    fence();
    base = 64'h8029_0000;

    // FOUR ABSENT LINES
    xlates = pf_xlates;
    drops = ev_dropped;
    issued = ev_cgp_issued;
    fills = axi.ar_count;
    lines = '{base + 64'h400, base + 64'h440, base + 64'h980, base + 64'h9C0};
    push_pair(pair_req(base + 64'h400, 2'b11), pair_req(base + 64'h980, 2'b11));
    foreach (lines[k]) begin
      wait_ar(lines[k] >> 6, 1, 200, "cgp_quad absent");
    end
    wait_idle_axi(400);
    if (axi.ar_count != fills + 4 || ev_dropped != drops || ev_cgp_issued != issued + 4) begin
      fail($sformatf("cgp_quad: %0d fills, %0d drops and %0d issued for four absent lines",
                     axi.ar_count - fills, ev_dropped - drops, ev_cgp_issued - issued));
    end
    if (pf_xlates != xlates + 1) begin
      fail($sformatf("cgp_quad: %0d translations for two pairs of one page", pf_xlates - xlates));
    end

    // TWO PRESENT, TWO ABSENT, SECOND PAIR BELOW THE FIRST
    demand_line(base + 64'h1C80, "cgp_quad present 0");
    demand_line(base + 64'h1440, "cgp_quad present 1");
    wait_idle_axi(400);
    xlates = pf_xlates;
    drops  = ev_dropped;
    fills  = axi.ar_count;
    push_pair(pair_req(base + 64'h1C80, 2'b11), pair_req(base + 64'h1400, 2'b11));
    wait_ar((base + 64'h1CC0) >> 6, 1, 200, "cgp_quad mixed, first pair");
    wait_ar((base + 64'h1400) >> 6, 1, 200, "cgp_quad mixed, second pair");
    wait_idle_axi(400);
    if (axi.ar_count != fills + 2 || ev_dropped != drops + 2 || pf_xlates != xlates + 1) begin
      fail($sformatf(
           "cgp_quad: %0d fills, %0d drops, %0d translations for two present and two absent lines",
           axi.ar_count - fills,
           ev_dropped - drops,
           pf_xlates - xlates
           ));
    end

    // THE SAME REQUEST AGAIN, EVERY LINE IN THE FILTER
    xlates = pf_xlates;
    drops  = ev_dropped;
    fills  = axi.ar_count;
    push_pair(pair_req(base + 64'h1C80, 2'b11), pair_req(base + 64'h1400, 2'b11));
    cycles(20);
    if (axi.ar_count != fills || ev_dropped != drops + 4 || pf_xlates != xlates) begin
      fail($sformatf(
           "cgp_quad: a repeated request gave %0d fills, %0d drops and %0d translations",
           axi.ar_count - fills,
           ev_dropped - drops,
           pf_xlates - xlates
           ));
    end

    // ONE LINE IN EACH PAIR
    fills = axi.ar_count;
    push_pair(pair_req(base + 64'h2000, 2'b10), pair_req(base + 64'h2F80, 2'b01));
    wait_ar((base + 64'h2040) >> 6, 1, 200, "cgp_quad one line a pair, first");
    wait_ar((base + 64'h2F80) >> 6, 1, 200, "cgp_quad one line a pair, second");
    wait_idle_axi(400);
    if (axi.ar_count != fills + 2) begin
      fail($sformatf("cgp_quad: %0d fills for one line in each pair", axi.ar_count - fills));
    end
  endtask

  // Run-ahead and a pair ask for the same line in one cycle, then run-ahead
  // ahead of the pair. The line costs one check and one fill each time.
  task automatic test_cgp_ra_pair();
    longint unsigned base;
    int unsigned xlates;
    int unsigned drops;
    longint unsigned fills;
    directed_setup();
    fence();
    base   = 64'h8027_0000;

    xlates = pf_xlates;
    drops  = ev_dropped;
    fills  = axi.ar_count;
    @(negedge clk);
    ra_script.push_back(base);
    push_pair(pair_req(base, 2'b01), '0);
    wait_ar(base >> 6, 1, 200, "cgp_ra_pair same cycle");
    wait_idle_axi(400);
    if (axi.ar_count != fills + 1) begin
      fail($sformatf("cgp_ra_pair: %0d fills for one line asked twice", axi.ar_count - fills));
    end
    if (pf_xlates != xlates + 1) begin
      fail($sformatf(
           "cgp_ra_pair: %0d translations for one line asked twice, expected 1", pf_xlates - xlates
           ));
    end
    if (ev_dropped != drops + 1) begin
      fail($sformatf(
           "cgp_ra_pair: %0d drops for one line asked twice, expected 1", ev_dropped - drops));
    end

    // Run-ahead first, the pair a cycle later, with the other line absent
    xlates = pf_xlates;
    fills  = axi.ar_count;
    @(negedge clk);
    ra_script.push_back(base + 64'h100);
    @(negedge clk);
    push_pair(pair_req(base + 64'h100, 2'b11), '0);
    wait_ar((base + 64'h140) >> 6, 1, 200, "cgp_ra_pair other line");
    wait_idle_axi(400);
    if (axi.ar_count != fills + 2 || ars((base + 64'h100) >> 6) != 1) begin
      fail($sformatf(
           "cgp_ra_pair: %0d fills, %0d of the line asked twice",
           axi.ar_count - fills,
           ars(
               (base + 64'h100) >> 6
           )
           ));
    end
    if (pf_xlates > xlates + 2) begin
      fail($sformatf(
           "cgp_ra_pair: %0d translations for a run-ahead line and a pair", pf_xlates - xlates));
    end
  endtask

  // Fills every way of a set by demand, oldest first, so that the tree
  // PLRU names the first line as the next victim.
  task automatic fill_set(longint unsigned base, string what);
    for (int unsigned k = 0; k < WAYS; k++) begin
      demand_line(base + 64'(k) * 64'(SETS * 64), what);
    end
    wait_idle_axi(400);
  endtask

  // A call-graph line dropped as present becomes most recently used, so the
  // next fill of its set takes another way. The same steps without the
  // prefetch, in another set, evict the line.
  task automatic test_probe_refresh();
    longint unsigned stride;
    longint unsigned plain;
    longint unsigned kept;
    int unsigned drops;
    longint unsigned fills;
    directed_setup();
    fence();
    stride = 64'(SETS * 64);
    plain  = 64'h8028_0040;
    kept   = 64'h8028_0080;

    // Without a prefetch the first line is the victim
    fill_set(plain, "probe_refresh plain");
    demand_line(plain + 64'(WAYS) * stride, "probe_refresh plain new line");
    wait_idle_axi(400);
    demand_line(plain, "probe_refresh plain first line");
    wait_idle_axi(400);
    if (ars(plain >> 6) != 2) begin
      fail("probe_refresh: without a prefetch the oldest line was not the victim");
    end

    // The dropped prefetch refreshes the first line
    fill_set(kept, "probe_refresh kept");
    drops = ev_dropped;
    fills = axi.ar_count;
    cgp_script.push_back(kept);
    cycles(16);
    if (ev_dropped != drops + 1 || axi.ar_count != fills) begin
      fail("probe_refresh: a call-graph request for a present line was not dropped");
    end
    demand_line(kept + 64'(WAYS) * stride, "probe_refresh kept new line");
    wait_idle_axi(400);
    if (ways_holding(set_of(kept), kept >> 6) != 1) begin
      fail("probe_refresh: the refreshed line was the next victim of its set");
    end
    demand_line(kept, "probe_refresh kept first line");
    wait_idle_axi(400);
    if (ars(kept >> 6) != 1) begin
      fail($sformatf("probe_refresh: the refreshed line was fetched %0d times", ars(kept >> 6)));
    end
    if (ways_holding(set_of(kept), (kept + 64'(WAYS) * stride) >> 6) != 1) begin
      fail("probe_refresh: the new line was not installed once");
    end
  endtask

  // A run-ahead miss reserves the way of a valid line. From then on neither
  // the probe tags nor a lookup find that line, and a call-graph request fetches
  // it into another way, and so does a demand block. The reservation is
  // reported on the inclusion port before the fill's first beat.
  task automatic test_victim_reserve();
    longint unsigned stride;
    longint unsigned base;
    longint unsigned incoming;
    longint unsigned victim;
    int unsigned s;
    longint unsigned reserved_at;
    directed_setup();
    fence();
    stride = 64'(SETS * 64);

    for (int pass = 0; pass < 2; pass++) begin
      base = 64'h8029_0100 + 64'(pass) * 64'h40;
      s = set_of(base);
      incoming = base + 64'(WAYS) * stride;
      fill_set(base, "victim_reserve fill");
      inval_sets[0].delete();
      inval_cycle[0].delete();
      axi.hold_all = 1;
      ra_script.push_back(incoming);
      wait_ar(incoming >> 6, 1, 200, "victim_reserve reservation");
      reserved_at = cycle;
      if (last_alloc_set != s || last_alloc_line != incoming >> 6) begin
        fail($sformatf(
             "victim_reserve: the incoming line was given set %0d, expected %0d", last_alloc_set, s
             ));
        axi.hold_all = 0;
        return;
      end
      if (!way_line.exists(s * WAYS + last_alloc_way)) begin
        fail("victim_reserve: the reserved way held no line");
        axi.hold_all = 0;
        return;
      end
      victim = way_line[s*WAYS+last_alloc_way];
      cycles(2);
      if (ways_holding(s, victim) != 0) begin
        fail($sformatf("victim_reserve: line %0h still valid in its reserved way", victim << 6));
      end
      if (inval_sets[0].size() != 1 || inval_sets[0][0] != s) begin
        fail($sformatf(
             "victim_reserve: %0d inclusion reports at the reservation, expected one of set %0d",
             inval_sets[0].size(),
             s
             ));
      end
      if (pass == 0) begin
        cgp_script.push_back(victim << 6);
        wait_ar(victim, 2, 200, "victim_reserve probe");
      end else begin
        send_block((victim << 6) + 8, 16);
        wait_ar(victim, 2, 200, "victim_reserve lookup");
      end
      axi.hold_all = 0;
      wait_delivered(400, "victim_reserve");
      wait_idle_axi(400);
      if (ways_holding(s, victim) != 1) begin
        fail($sformatf(
             "victim_reserve: line %0h valid in %0d ways after the fills",
             victim << 6,
             ways_holding(
                 s, victim
             )
             ));
      end
      if (ways_holding(s, incoming >> 6) != 1) begin
        fail("victim_reserve: the incoming line was not installed once");
      end
      demand_line((victim << 6) + 24, "victim_reserve hit");
      wait_idle_axi(400);
      if (ars(victim) != 2) begin
        fail($sformatf(
             "victim_reserve: line %0h fetched %0d times, expected 2", victim << 6, ars(victim)));
      end
      if (inval_sets[0].size() != 2) begin
        fail($sformatf("victim_reserve: %0d inclusion reports, expected 2", inval_sets[0].size()));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED TESTS
  // ---------------------------------------------------------------------------
  // FENCE.I while a run-ahead fill of the same line is in flight: the demand
  // waits for the stale fill, then fetches the line again and sees the store.
  task automatic test_fence_ra();
    longint unsigned va;
    directed_setup();
    va = 64'h8000_4000;
    axi.hold_all = 1;
    ra_script.push_back(va);
    wait_ar(va >> 6, 1, 200, "fence_ra");
    fence_lines.push_back(va >> 6);
    fence();
    send_block(va + 8, 24);
    cycles(40);
    if (ars(va >> 6) != 1) begin
      fail("fence_ra: a second fill started while the stale one was outstanding");
    end
    if (!demand_wait || packets != 0) begin
      fail("fence_ra: demand did not wait on the stale fill");
    end
    axi.hold_all = 0;
    wait_delivered(400, "fence_ra");
    if (ars(va >> 6) != 2) begin
      fail($sformatf("fence_ra: %0d fills of the line, expected 2", ars(va >> 6)));
    end
  endtask

  // Demand merging into run-ahead fills, good and failing.
  task automatic test_merge();
    longint unsigned va;
    longint unsigned bad;
    longint unsigned pf_bad;
    int unsigned count_before;
    directed_setup();
    va = 64'h8001_0040;
    bad = 64'h8001_2080;
    pf_bad = 64'h8001_3000;
    mem.forced_err[bad>>6] = 1;
    mem.forced_err[pf_bad>>6] = 1;

    axi.hold_all = 1;
    ra_script.push_back(va);
    wait_ar(va >> 6, 1, 200, "merge");
    send_block(va, CFG.fetch_bytes);
    cycles(30);
    if (!demand_wait) begin
      fail("merge: demand not waiting on the run-ahead fill");
    end
    axi.hold_all = 0;
    wait_delivered(400, "merge");
    if (ars(va >> 6) != 1) begin
      fail("merge: demand miss did not merge into the run-ahead fill");
    end

    // A merged demand turns a failing run-ahead fill into a demand fill.
    count_before = err_count[ERR_DEMAND_BUS];
    axi.hold_all = 1;
    ra_script.push_back(bad);
    wait_ar(bad >> 6, 1, 200, "merge error");
    send_block(bad + 4, 20);
    cycles(20);
    axi.hold_all = 0;
    wait_delivered(400, "merge error");
    wait_idle_axi(400);
    if (fault_packets != 1 || err_count[ERR_DEMAND_BUS] != count_before + 1 || ars(
            bad >> 6
        ) != 1) begin
      fail($sformatf(
           "merge error: %0d faults, %0d demand bus errors, %0d fills",
           fault_packets,
           err_count[ERR_DEMAND_BUS] - count_before,
           ars(
               bad >> 6
           )
           ));
    end

    // A run-ahead fill that nobody needed is only logged.
    count_before = err_count[ERR_PREFETCH_BUS];
    ra_script.push_back(pf_bad);
    wait_ar(pf_bad >> 6, 1, 200, "prefetch error");
    wait_idle_axi(400);
    cycles(10);
    if (err_count[ERR_PREFETCH_BUS] != count_before + 1) begin
      fail("merge: run-ahead bus error not logged as a prefetch error");
    end

    // Call-graph prefetches stop at the cap, run-ahead requests do not.
    axi.hold_all = 1;
    count_before = 32'(axi.ar_count);
    for (int unsigned k = 0; k < 2 * CFG.pf_mshr_cap; k++) begin
      cgp_script.push_back(64'h8001_8000 + 64'(k) * 64);
    end
    cycles(4 * CFG.pf_mshr_cap + 20);
    if (32'(axi.ar_count) != count_before + CFG.pf_mshr_cap) begin
      fail($sformatf(
           "merge: %0d prefetch fills with a cap of %0d",
           32'(axi.ar_count) - count_before,
           CFG.pf_mshr_cap
           ));
    end
    ra_script.push_back(64'h8001_C000);
    cycles(20);
    if (32'(axi.ar_count) != count_before + CFG.pf_mshr_cap + 1) begin
      fail("merge: run-ahead request held back by the prefetch cap");
    end
    // A demand merging into a prefetch fill makes it a demand fill.
    send_block(64'h8001_8000, 16);
    cycles(20);
    axi.hold_all = 0;
    wait_delivered(400, "merge prefetch");
    cgp_script.delete();
    wait_idle_axi(400);
  endtask

  // Misses to one set: every way reserved, the rest dropped or waiting, data
  // intact, including a crossing block missing on both lines.
  task automatic test_set_conflict();
    longint unsigned base;
    int unsigned n;
    int unsigned fills;
    directed_setup();
    base = 64'h8002_0180;
    n = WAYS + 3;
    axi.hold_all = 1;
    for (int unsigned k = 0; k < n; k++) begin
      ra_script.push_back(base + 64'(k) * 8192);
    end
    cycles(60);
    fills = 0;
    for (int unsigned k = 0; k < n; k++) begin
      fills += ars((base + 64'(k) * 8192) >> 6);
    end
    if (fills != WAYS) begin
      fail($sformatf("set_conflict: %0d fills in one set, expected %0d", fills, WAYS));
    end
    // A miss to a further line of the set finds every way reserved.
    send_block(base + 64'(n) * 8192 + 16, 16);
    cycles(30);
    if (!demand_wait || !dut.f2_starved_q || packets != 0) begin
      fail("set_conflict: miss with every way reserved did not wait");
    end
    for (int unsigned k = 0; k < n; k++) begin
      send_block(base + 64'(k) * 8192 + 16, 16);
    end
    cycles(20);
    axi.hold_all = 0;
    axi.lat_min  = 2;
    axi.lat_max  = 30;
    wait_delivered(2000, "set_conflict");

    // Every MSHR busy: the demand miss waits for one, ahead of run-ahead.
    fence();
    axi.hold_all = 1;
    fills = 32'(axi.ar_count);
    for (int unsigned k = 0; k < CFG.mshrs; k++) begin
      ra_script.push_back(base + 64'h1_0000 + 64'(k) * 64);
    end
    cycles(CFG.mshrs + 20);
    send_block(base + 64'h2_0000, 16);
    ra_script.push_back(base + 64'h3_0000);
    cycles(30);
    if (!demand_wait || !dut.f2_starved_q || 32'(axi.ar_count) != fills + CFG.mshrs) begin
      fail("set_conflict: miss with every MSHR busy did not wait");
    end
    axi.hold_all = 0;
    wait_delivered(2000, "set_conflict all busy");
    wait_idle_axi(400);

    // Two demand misses to one set, back to back, and a crossing block
    fence();
    send_block(base + 64'h4000, 8);
    send_block(base + 64'h6000, 8);
    send_block(base + 64'h8000 - 64 + 62, 6);
    send_block(base + 64'hA000 - 64 + 40, 34 < CFG.fetch_bytes + 2 ? 34 : CFG.fetch_bytes + 2);
    wait_delivered(2000, "set_conflict demand");
  endtask

  // A lookup that finds a data parity error, a fill landing, and a flush, in
  // every alignment of the three within a few cycles.
  task automatic test_parity_flush();
    longint unsigned va;
    longint unsigned other;
    int unsigned count_before;
    directed_setup();
    count_before = err_count[ERR_IC_DATA_PARITY];
    for (int unsigned f_off = 0; f_off < 5; f_off++) begin
      for (int unsigned r_off = 0; r_off < 4; r_off++) begin
        va = 64'h8003_0000 + 64'(f_off * 4 + r_off) * 128;
        other = va + 64'h40000;
        fence();
        send_block(va, 16);
        wait_delivered(400, "parity warm");
        axi.hold_all = 1;
        axi.lat_min  = 1;
        axi.lat_max  = 1;
        ra_script.push_back(other);
        wait_ar(other >> 6, 1, 100, "parity fill");
        // Corrupt one word of the warm line in every valid way of its set
        for (int w = 0; w < WAYS; w++) begin
          int unsigned s;
          s = 32'((va >> 6) % SETS);
          if (dut.u_valid.valid_q[s][w]) begin
            flip_t f;
            f.way = w;
            f.set = s;
            f.kind = 0;
            f.bit_index = 32 + (f_off + r_off) % 32;
            flip_queue.push_back(f);
          end
        end
        cycles(WAYS + 2);
        send_block(va, 16);
        // F0 takes the block at the next edge; the lookup is checked two
        // cycles later.
        fork
          begin
            cycles(r_off);
            axi.hold_all = 0;
          end
          begin
            cycles(f_off);
            req_flush_all = 1;
          end
        join
        cycles(6);
        ftq.script.delete();
        send_block(va, 16);
        wait_delivered(400, "parity refetch");
        wait_idle_axi(200);
        axi.lat_min = 2;
        axi.lat_max = 40;
      end
    end
    if (err_count[ERR_IC_DATA_PARITY] == count_before) begin
      fail("parity_flush: no data parity error logged");
    end
  endtask

  // Parity errors on either line of a crossing block: each is logged with
  // its line address, and the bytes delivered are still those of memory.
  task automatic flip_set_all(int unsigned kind, int unsigned s, int unsigned bit_index);
    for (int w = 0; w < WAYS; w++) begin
      if (dut.u_valid.valid_q[s][w]) begin
        flip_t f;
        f.way = w;
        f.set = s;
        f.kind = kind;
        f.bit_index = bit_index;
        flip_queue.push_back(f);
      end
    end
    cycles(WAYS + 2);
  endtask

  task automatic test_parity_cross();
    longint unsigned va;
    int unsigned set_a;
    int unsigned kinds[5];
    int unsigned sets[5];
    wh_err_kind_e want[5];
    directed_setup();
    va = 64'h8007_0000 + 64 - 10;
    set_a = 32'((va >> 6) % SETS);
    kinds = '{0, 1, 2, 2, 3};
    sets = '{set_a + 1, set_a, set_a + 1, set_a, set_a + 1};
    want = '{
        ERR_IC_DATA_PARITY,
        ERR_IC_DATA_PARITY,
        ERR_IC_TAG_PARITY,
        ERR_IC_TAG_PARITY,
        ERR_IC_TAG_PARITY
    };
    fence();
    send_block(va, 20);
    wait_delivered(400, "parity_cross warm");
    for (int i = 0; i < 5; i++) begin
      err_log.delete();
      // Word 0 of line B and word 7 of line A hold bytes of the block.
      flip_set_all(kinds[i], sets[i], (kinds[i] == 1) ? 7 * 32 + 3 : 5);
      if (kinds[i] == 3) begin
        // A bad probe copy drops a run-ahead request for a line it may hold.
        int unsigned fills_before;
        fills_before = ars((va + 64) >> 6);
        ra_script.push_back(va + 64);
        cycles(10);
        if (ars((va + 64) >> 6) != fills_before) begin
          fail("parity_cross: run-ahead request with a bad probe tag was not dropped");
        end
        continue;
      end
      send_block(va, 20);
      wait_delivered(400, "parity_cross");
      wait_idle_axi(400);
      cycles(4);
      if (err_log.size() != 1 || err_log[0].kind != want[i]
          || 64'(err_log[0].addr) != (va & ~64'h3F) + 64'(sets[i] - set_a) * 64) begin
        fail($sformatf(
             "parity_cross %0d: %0d events, first %p",
             i,
             err_log.size(),
             err_log.size() > 0 ? err_log[0] : '0
             ));
      end
    end
  endtask

  // A cold sequential stream with run-ahead: fills return one line every
  // two cycles and lookups read while beats are written. The subordinate
  // returns lines in request order; with random interleaving the fill order
  // jitters and the figure is only reported.
  task automatic test_stream(bit interleave);
    longint unsigned base;
    int unsigned nlines;
    int unsigned overlap;
    longint unsigned t_mid;
    int unsigned p_mid;
    real per_line;
    real limit;
    string note;
    directed_setup();
    base = 64'h8004_0000;
    nlines = 96;
    axi.lat_min = 16;
    axi.lat_max = 16;
    axi.p_arready = 100;
    axi.p_rvalid = 100;
    axi.in_order = !interleave;
    fence();
    for (int unsigned k = 0; k < nlines; k++) begin
      ra_script.push_back(base + 64'(k) * 64);
    end
    for (int unsigned a = 0; a < nlines * 64; a += CFG.fetch_bytes) begin
      send_block(base + 64'(a), CFG.fetch_bytes);
    end
    overlap = 0;
    t_mid   = 0;
    p_mid   = packets;
    while (ftq.script.size() > 0 || ftq.deliver_ptr != ftq.write_ptr) begin
      @(negedge clk);
      if (dut.fill_wr && dut.rp_issue) begin
        overlap++;
      end
      if (t_mid == 0 && packets - p_mid >= nlines * 64 / CFG.fetch_bytes / 3) begin
        t_mid = cycle;
        p_mid = packets;
      end
      if (cycle > 64'd1000000) begin
        break;
      end
    end
    per_line = real'(cycle - t_mid) / (real'(packets - p_mid) * CFG.fetch_bytes / 64.0);
    limit = 64.0 / CFG.fetch_bytes + 0.25;
    note = interleave ? ", interleaved beats, not checked" : "";
    $display(
        "stream: %0.2f cycles per line over the last two thirds (limit %0.2f%s), %0d cycles with a fill write and a lookup together",
        per_line, limit, note, overlap);
    if (per_line > limit && !interleave) begin
      fail("stream: miss stream slower than one line every two cycles");
    end
    if (overlap == 0) begin
      fail("stream: no cycle overlapped a fill write and a lookup");
    end
  endtask

  // Redirect to a cached block while beats arrive every cycle: the packet
  // still appears two cycles after F0.
  task automatic test_latency();
    longint unsigned warm;
    longint unsigned t0;
    int unsigned trials;
    directed_setup();
    warm = 64'h8005_0000;
    axi.p_arready = 100;
    axi.p_rvalid = 100;
    fence();
    for (int unsigned k = 0; k < 8; k++) begin
      send_block(warm + 64'(k) * 64, 16);
    end
    wait_delivered(2000, "latency warm");
    trials = 0;
    for (int unsigned k = 0; k < 8; k++) begin
      axi.lat_min = 2;
      axi.lat_max = 3;
      for (int unsigned j = 0; j < 2 * CFG.mshrs; j++) begin
        ra_script.push_back(64'h8006_0000 + 64'(k) * 8192 + 64'(32 + j) * 64);
      end
      // Wait for back-to-back beats
      while (!(m_axi_rvalid && dut.fill_wr)) begin
        @(negedge clk);
      end
      req_flush_all = 1;
      @(negedge clk);
      send_block(warm + 64'(k) * 64 + 8, 16);
      while (!dut.u_front.f0_take) begin
        @(negedge clk);
      end
      t0 = cycle;
      while (!fpkt_valid) begin
        @(negedge clk);
      end
      if (!dut.fill_wr && axi.txns.size() == 0) begin
        fail("latency: fill traffic ended count_before the lookup");
      end
      if (cycle - t0 != 2) begin
        fail($sformatf("latency: packet %0d cycles after F0 under fill traffic", cycle - t0));
      end
      trials++;
      wait_delivered(400, "latency");
      wait_idle_axi(2000);
    end
    $display("latency: %0d trials, F0 to packet in 2 cycles under fill traffic", trials);
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED OVERRIDE
  // ---------------------------------------------------------------------------
  // Raised at the falling edge once the block reaches the chosen place, with
  // the override's flush of the younger blocks.
  localparam int unsigned AT_F0 = 0;  // taken by F0 in this cycle
  localparam int unsigned AT_F1 = 1;
  localparam int unsigned AT_F2 = 2;  // in F2 with its packet offered
  localparam int unsigned AT_F2_HELD = 3;  // offered and refused by the aligner
  localparam int unsigned AT_F2_WAIT = 4;  // in F2 waiting on a fill

  bit dir_ovr_arm;
  int unsigned dir_ovr_where;
  wh_ftq_ptr_t dir_ovr_ptr;
  blk_t dir_ovr_blk;
  longint unsigned dir_ovr_cycle;

  always @(negedge clk) begin
    if (dir_ovr_arm) begin
      bit now;
      case (dir_ovr_where)
        AT_F0: now = fetch_valid && fetch_ready && fetch_ptr == dir_ovr_ptr;
        AT_F1: now = dut.u_front.f1_valid_q && dut.u_front.f1_ptr_q == dir_ovr_ptr;
        AT_F2: now = dut.f2_valid_q && dut.f2_ptr_q == dir_ovr_ptr && fpkt_valid;
        AT_F2_HELD:
        now = dut.f2_valid_q && dut.f2_ptr_q == dir_ovr_ptr && fpkt_valid && !fpkt_ready;
        default: now = dut.f2_valid_q && dut.f2_ptr_q == dir_ovr_ptr && demand_wait;
      endcase
      if (now) begin
        ovr_valid = 1'b1;
        ovr_ptr = dir_ovr_ptr;
        ovr_block = to_block(dir_ovr_blk);
        flush = '0;
        flush.valid = 1'b1;
        flush.src = FL_OVERRIDE;
        flush.ptr = ftq.inc(dir_ovr_ptr);
        dir_ovr_arm = 0;
        dir_ovr_cycle = cycle;
      end
    end
  end

  // One case: block k at start, first len0, overridden at where to len1. A
  // younger block follows k and is dropped by the override. Returns the
  // cycles from the override to k's packet.
  task automatic override_case(longint unsigned start, int unsigned len0, int unsigned len1,
                               int unsigned where, string what, output longint unsigned delay);
    wh_ftq_ptr_t k;
    int unsigned n;
    k = ftq.write_ptr;
    repeat (ftq.script.size()) begin
      k = ftq.inc(k);
    end
    send_block(start, len0);
    send_block(start + 64'(len0), 4);
    dir_ovr_blk.start = start;
    dir_ovr_blk.len = len1;
    dir_ovr_blk.hi_fault = 0;
    predict(dir_ovr_blk);
    dir_ovr_ptr = k;
    dir_ovr_where = where;
    ovr_watch = k;
    ovr_watch_valid = 1;
    ovr_pkt_cycle = 0;
    if (where == AT_F2_HELD) begin
      p_fpkt_ready = 0;
    end
    dir_ovr_arm = 1;
    n = 0;
    while (dir_ovr_arm && n < 2000) begin
      @(negedge clk);
      n++;
    end
    if (dir_ovr_arm) begin
      fail($sformatf("override %s: block never reached the place", what));
      dir_ovr_arm = 0;
    end
    cycles(3);
    p_fpkt_ready = 100;
    wait_delivered(2000, what);
    wait_idle_axi(400);
    if (ovr_pkt_cycle == 0) begin
      fail($sformatf("override %s: no packet for the overridden block", what));
    end
    delay = ovr_pkt_cycle - dir_ovr_cycle;
    ovr_watch_valid = 0;
    $display("override %s: packet %0d cycles after the override", what, delay);
  endtask

  // Shorter and longer overrides at F0, F1 and F2, on cached lines (the
  // packet keeps its timing, and leaves with the new block in the override's
  // cycle at F2), with the new line cold or failing, and while F2 waits on a
  // fill.
  task automatic test_override();
    longint unsigned base;
    longint unsigned start;
    longint unsigned delay;
    int unsigned long_len;
    int unsigned short_len;
    int unsigned want;
    string names[4];
    directed_setup();
    base = 64'h8008_0000;
    long_len = CFG.fetch_bytes + 2;
    short_len = 6;
    names = '{"F0", "F1", "F2", "F2 held"};
    for (int unsigned where = AT_F0; where <= AT_F2_HELD; where++) begin
      for (int unsigned longer = 0; longer < 2; longer++) begin
        string what;
        // Start 14 bytes before the end of a line: len 12 stays in it, the
        // window plus two crosses.
        start = base + 64'((where * 2 + longer) * 256) + 50;
        what  = $sformatf("%s %s", names[where], longer ? "longer" : "shorter");
        send_block(start, long_len);
        wait_delivered(400, "override warm");
        wait_idle_axi(400);
        override_case(start, longer ? 12 : CFG.fetch_bytes, longer ? long_len : short_len, where,
                      what, delay);
        want = (where == AT_F0) ? 2 : (where == AT_F1) ? 1 : 0;
        if (where != AT_F2_HELD && delay != want) begin
          fail($sformatf(
               "override %s: packet %0d cycles after the override, expected %0d", what, delay, want
               ));
        end
      end
    end

    // Longer at F2 into a cold line: the block reads again and misses.
    start = base + 64'h4000 + 50;
    send_block(start, 12);
    wait_delivered(400, "override cold warm");
    wait_idle_axi(400);
    override_case(start, 12, long_len, AT_F2, "F2 longer, next line cold", delay);
    if (ars((start + 64) >> 6) != 1) begin
      fail("override F2 longer: the new line was not filled once");
    end

    // Longer at F2 into a failing line: fault at the line boundary.
    start = base + 64'h5000 + 50;
    mem.forced_err[(start+64)>>6] = 1;
    send_block(start, 12);
    wait_delivered(400, "override error warm");
    wait_idle_axi(400);
    override_case(start, 12, long_len, AT_F2, "F2 longer, next line failing", delay);

    // Shorter at F2 after the second line failed: no fault any more.
    start = base + 64'h6000 + 50;
    mem.forced_err[(start+64)>>6] = 1;
    send_block(start, 12);
    wait_delivered(400, "override error warm 2");
    wait_idle_axi(400);
    override_case(start, CFG.fetch_bytes, short_len, AT_F2, "F2 shorter, failed line dropped",
                  delay);

    // Longer and shorter while F2 waits on a fill of a cold line.
    axi.lat_min = 20;
    axi.lat_max = 30;
    start = base + 64'h7000 + 50;
    override_case(start, 12, long_len, AT_F2_WAIT, "F2 waiting, longer", delay);
    start = base + 64'h8000 + 50;
    override_case(start, CFG.fetch_bytes, short_len, AT_F2_WAIT, "F2 waiting, shorter", delay);
    axi.lat_min = 2;
    axi.lat_max = 40;
    if (overrides != 13) begin
      fail($sformatf("override: %0d overrides applied, expected 13", overrides));
    end
  endtask

  // A block that holds only the first parcel of an instruction split across
  // a page end, and the next block, overridden in its first F2 cycle to the
  // window, the window plus two and a shorter length. The instruction waits
  // on the second block, so its packet must follow the first one's at once.
  task automatic test_override_page_end();
    longint unsigned page;
    longint unsigned delay;
    int unsigned lens[3];
    directed_setup();
    lens = '{CFG.fetch_bytes, CFG.fetch_bytes + 2, 4};
    for (int unsigned i = 0; i < 3; i++) begin
      for (int unsigned j = 0; j < 3; j++) begin
        string what;
        page = 64'h8009_1000 + 64'((i * 3 + j) * 'h1000);
        what = $sformatf("page end %0h, next block to %0d", page, lens[i]);
        send_block(page - 2, 2);
        send_block(page, CFG.fetch_bytes + 2);
        wait_delivered(400, "page end warm");
        wait_idle_axi(400);
        send_block(page - 2, 2);
        override_case(page, 6, lens[i], AT_F2, what, delay);
        if (delay != 0 || ovr_pkt_gap != 1) begin
          fail($sformatf(
               "override %s: packet %0d cycles after the override and %0d after the block before, expected 0 and 1",
               what,
               delay,
               ovr_pkt_gap
               ));
        end
      end
    end
    if (ovr_sent != 9) begin
      fail($sformatf(
           "override page end: %0d packets left in their override's cycle, expected 9", ovr_sent));
    end
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED WALK, EVENTS AND PREFETCH CAP
  // ---------------------------------------------------------------------------
  // Blocks in pages without a translation: the held block looks up again
  // only after the walk, and demand_wait stays high meanwhile.
  task automatic test_walk();
    longint unsigned page_a;
    longint unsigned page_b;
    int unsigned busy_cycles;
    int unsigned low_wait;
    directed_setup();
    tlb.identity = 0;
    tlb.walk_min = 30;
    tlb.walk_max = 40;
    page_a = 64'h8010_0000;
    page_b = 64'h8011_0000;
    send_block(page_a + 64'h100, 16);
    send_block(page_b + 64'h200, 16);
    busy_cycles = 0;
    low_wait = 0;
    while (ftq.script.size() > 0 || ftq.deliver_ptr != ftq.write_ptr) begin
      @(negedge clk);
      if (itlb_walk_busy && dut.f2_valid_q) begin
        busy_cycles++;
        if (!demand_wait) begin
          low_wait++;
        end
      end
      if (cycle > 64'd100000) begin
        break;
      end
    end
    wait_delivered(10, "walk");
    if (tlb.walks != 2 || busy_lookups != 0 || low_wait != 0 || busy_cycles < 40) begin
      fail($sformatf(
           "walk: %0d walks, %0d lookups during a walk, %0d of %0d walk cycles without demand_wait",
           tlb.walks,
           busy_lookups,
           low_wait,
           busy_cycles
           ));
    end
  endtask

  task automatic expect_events(string what, int unsigned dm, int unsigned issued, int unsigned used,
                               int unsigned dropped);
    if (ev_dm != dm || ev_issued != issued || ev_used != used || ev_dropped != dropped) begin
      fail($sformatf(
           "events %s: demand miss %0d, issued %0d, used %0d, dropped %0d; expected %0d %0d %0d %0d",
           what,
           ev_dm,
           ev_issued,
           ev_used,
           ev_dropped,
           dm,
           issued,
           used,
           dropped
           ));
    end
  endtask

  // Each counter event from a known sequence of requests.
  task automatic test_events();
    longint unsigned base;
    longint unsigned cross_start;
    directed_setup();
    fence();
    base = 64'h8012_0000;
    ev_dm = 0;
    ev_issued = 0;
    ev_used = 0;
    ev_dropped = 0;

    // Demand misses: a crossing block on two cold lines, then one cold line,
    // then a hit.
    cross_start = base + 64 - 8;
    send_block(cross_start, 16);
    wait_delivered(400, "events crossing");
    send_block(base + 64'h400, 16);
    wait_delivered(400, "events single");
    send_block(base + 64'h400, 16);
    wait_delivered(400, "events hit");
    wait_idle_axi(400);
    expect_events("demand", 3, 0, 0, 0);

    // A run-ahead fill, then the demand hit on it and a second hit.
    ra_script.push_back(base + 64'h800);
    wait_ar((base + 64'h800) >> 6, 1, 200, "events run-ahead");
    wait_idle_axi(400);
    expect_events("run-ahead", 3, 1, 0, 0);
    send_block(base + 64'h800 + 4, 16);
    wait_delivered(400, "events used");
    send_block(base + 64'h800 + 4, 16);
    wait_delivered(400, "events used again");
    expect_events("used", 3, 1, 1, 0);

    // The same line again (filter), a cached line (probe hit).
    ra_script.push_back(base + 64'h800);
    ra_script.push_back(base + 64'h400);
    wait_idle_axi(400);
    cycles(8);
    expect_events("dropped", 3, 1, 1, 2);

    // A demand fill in flight: the run-ahead request matches its MSHR.
    axi.hold_all = 1;
    send_block(base + 64'hC00, 16);
    cycles(20);
    ra_script.push_back(base + 64'hC00);
    cycles(20);
    axi.hold_all = 0;
    wait_delivered(400, "events match");
    wait_idle_axi(400);
    expect_events("MSHR match", 4, 1, 1, 3);

    // A run-ahead fill held on the bus, joined by a demand miss.
    axi.hold_all = 1;
    ra_script.push_back(base + 64'h1000);
    wait_ar((base + 64'h1000) >> 6, 1, 200, "events merge");
    send_block(base + 64'h1000, 16);
    cycles(20);
    axi.hold_all = 0;
    wait_delivered(400, "events merge");
    wait_idle_axi(400);
    expect_events("merge", 5, 2, 1, 3);

    // A run-ahead request in a page without a translation
    tlb.identity = 0;
    ra_script.push_back(64'h8013_0000);
    wait_idle_axi(400);
    cycles(8);
    tlb.identity = 1;
    expect_events("translation miss", 5, 2, 1, 4);
  endtask

  // The call-graph cap follows the setting and saturates at the
  // configuration's value.
  task automatic test_pf_cap();
    longint unsigned base;
    int unsigned fills_before;
    int unsigned issued_before;
    directed_setup();
    base = 64'h8014_0000;
    axi.hold_all = 1;
    pf_cap = 5'd2;
    fills_before = 32'(axi.ar_count);
    issued_before = ev_issued;
    for (int unsigned k = 0; k < 2 * CFG.pf_mshr_cap; k++) begin
      cgp_script.push_back(base + 64'(k) * 64);
    end
    cycles(60);
    if (32'(axi.ar_count) != fills_before + 2) begin
      fail($sformatf("pf_cap: %0d prefetch fills with a cap of 2", 32'(axi.ar_count) - fills_before
           ));
    end
    pf_cap = 5'd31;
    cycles(60);
    if (32'(axi.ar_count) != fills_before + CFG.pf_mshr_cap) begin
      fail($sformatf(
           "pf_cap: %0d prefetch fills with a cap of 31, expected %0d",
           32'(axi.ar_count) - fills_before,
           CFG.pf_mshr_cap
           ));
    end
    if (ev_issued - issued_before != CFG.pf_mshr_cap) begin
      fail($sformatf(
           "pf_cap: %0d prefetch events for %0d prefetch fills",
           ev_issued - issued_before,
           CFG.pf_mshr_cap
           ));
    end
    axi.hold_all = 0;
    cgp_script.delete();
    wait_idle_axi(400);
    pf_cap = 5'(CFG.pf_mshr_cap);
  endtask

  // Call-graph lines that find their class at the cap wait in the queue
  // instead of being dropped, a run-ahead line behind them still goes, and
  // the waiting lines go once the class has room.
  task automatic test_cap_hold();
    longint unsigned base;
    longint unsigned lines[4];
    int unsigned drops;
    longint unsigned fills;
    directed_setup();
    fence();
    base = 64'h802A_0000;
    axi.hold_all = 1;
    pf_cap = 5'd1;
    cycles(4);
    drops = ev_dropped;
    fills = axi.ar_count;
    lines = '{base, base + 64'h40, base + 64'h180, base + 64'h1C0};
    push_pair(pair_req(base, 2'b11), pair_req(base + 64'h180, 2'b11));
    cycles(30);
    if (axi.ar_count != fills + 1) begin
      fail($sformatf("cap_hold: %0d call-graph fills with a cap of one", axi.ar_count - fills));
    end

    // RUN-AHEAD GOES ON
    ra_script.push_back(base + 64'h800);
    wait_ar((base + 64'h800) >> 6, 1, 100, "cap_hold run-ahead behind waiting lines");
    if (ev_dropped != drops) begin
      fail($sformatf("cap_hold: %0d lines dropped at the cap", ev_dropped - drops));
    end

    // THE WAITING LINES GO ONE BY ONE
    axi.hold_all = 0;
    foreach (lines[k]) begin
      wait_ar(lines[k] >> 6, 1, 400, "cap_hold waiting line");
    end
    wait_idle_axi(400);
    if (axi.ar_count != fills + 5 || ev_dropped != drops) begin
      fail($sformatf("cap_hold: %0d fills and %0d drops, expected 5 and 0", axi.ar_count - fills,
                     ev_dropped - drops));
    end
    pf_cap = 5'(CFG.pf_mshr_cap);
  endtask

  // Cached blocks back to back: one packet per cycle with the aligner always
  // ready, and no cycle lost when it is ready only now and then.
  task automatic test_throughput();
    longint unsigned base;
    longint unsigned t_first;
    int unsigned p0;
    int unsigned n;
    int unsigned bubbles;
    int unsigned pcts[2];
    directed_setup();
    pcts = '{100, 40};
    base = 64'h8015_0000;
    n = 256;
    for (int unsigned k = 0; k < 16; k++) begin
      send_block(base + 64'(k) * 64, CFG.fetch_bytes);
      send_block(base + 64'(k) * 64 + 64'(CFG.fetch_bytes), CFG.fetch_bytes);
    end
    wait_delivered(2000, "throughput warm");
    foreach (pcts[phase]) begin
      int unsigned ready_pct;
      ready_pct = pcts[phase];
      p_fpkt_ready = ready_pct;
      p0 = packets;
      bubbles = 0;
      t_first = 0;
      for (int unsigned k = 0; k < n; k++) begin
        send_block(base + 64'(k % 32) * 32 + 64'(k % 3) * 2, CFG.fetch_bytes - 4);
      end
      while (ftq.script.size() > 0 || ftq.deliver_ptr != ftq.write_ptr) begin
        @(negedge clk);
        if (t_first == 0 && packets > p0) begin
          t_first = cycle - 1;
        end
        if (t_first != 0 && fpkt_ready && !fpkt_valid
            && (ftq.script.size() > 0 || ftq.deliver_ptr != ftq.write_ptr)) begin
          bubbles++;
        end
        if (cycle > 64'd200000) begin
          break;
        end
      end
      $display(
          "throughput: %0d packets in %0d cycles with the aligner ready %0d%%, %0d lost cycles",
          packets - p0, last_packet_cycle - t_first + 1, ready_pct, bubbles);
      if (packets - p0 != n || bubbles != 0) begin
        fail($sformatf(
             "throughput: %0d cycles without a packet while the aligner was ready", bubbles));
      end
    end
    p_fpkt_ready = 100;
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED FILL PROTOCOL
  // ---------------------------------------------------------------------------
  // Lines of one set lie 8 KB apart, since the set index is VA[12:6] and the
  // directed tests translate one to one.
  localparam longint unsigned SET_STRIDE = 64'h2000;

  task automatic wait_ar_count(longint unsigned count, int unsigned limit, string what);
    int unsigned n;
    n = 0;
    while (axi.ar_count < count && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (n >= limit) begin
      fail($sformatf("%s: %0d fills sent, expected %0d", what, axi.ar_count, count));
    end
  endtask

  // Lets the held fill of one line return and checks that the next fill
  // sent is the one of want_line, on the ID that the returned fill freed.
  task automatic release_expect(longint unsigned freed_line, longint unsigned want_line,
                                string what);
    int id;
    int unsigned n;
    id = axi.line_id(freed_line);
    n = axi.ar_log.size();
    axi.open_line[freed_line] = 1;
    wait_ar_count(axi.ar_count + 1, 200, what);
    if (axi.ar_log.size() > n
        && (axi.ar_log[n].line != want_line || int'(axi.ar_log[n].id) != id)) begin
      fail($sformatf(
           "%s: fill of line %0h on ID %0d came first, expected line %0h on ID %0d",
           what,
           axi.ar_log[n].line << 6,
           axi.ar_log[n].id,
           want_line << 6,
           id
           ));
    end
  endtask

  // Run-ahead requests keep every MSHR busy while a demand miss waits for
  // one: the demand takes the first MSHR that frees, for a single line and
  // for both lines of a crossing block in turn.
  task automatic test_demand_first();
    longint unsigned base;
    longint unsigned dm;
    longint unsigned span;
    longint unsigned count;
    directed_setup();
    fence();
    base = 64'h8020_0000;
    axi.hold_all = 1;
    axi.p_arready = 100;
    count = axi.ar_count;
    for (int unsigned k = 0; k < CFG.mshrs; k++) begin
      ra_script.push_back(base + 64'(k) * 64);
    end
    wait_ar_count(count + CFG.mshrs, 400, "demand_first run-ahead");
    for (int unsigned k = 0; k < 4 * CFG.mshrs; k++) begin
      ra_script.push_back(base + 64'h4000 + 64'(k) * 64);
    end

    dm = base + 64'h8000 + 8;
    send_block(dm, 16);
    cycles(30);
    if (!demand_wait || packets != 0 || axi.ar_count != count + CFG.mshrs) begin
      fail("demand_first: demand miss did not wait with every MSHR busy");
    end
    release_expect(base >> 6, dm >> 6, "demand_first single line");
    axi.open_line[dm>>6] = 1;
    wait_delivered(400, "demand_first single line");
    // The MSHR freed by the demand goes back to the run-ahead requests.
    wait_ar_count(count + CFG.mshrs + 2, 400, "demand_first refill");

    span = base + 64'hA000 + 64 - 6;
    send_block(span, 16);
    cycles(30);
    if (!demand_wait || packets != 1) begin
      fail("demand_first: crossing demand miss did not wait with every MSHR busy");
    end
    release_expect((base + 64) >> 6, span >> 6, "demand_first crossing, line A");
    cycles(10);
    release_expect((base + 128) >> 6, (span >> 6) + 1, "demand_first crossing, line B");
    axi.open_line[span>>6] = 1;
    axi.open_line[(span>>6)+1] = 1;
    wait_delivered(400, "demand_first crossing");
    if (ars(dm >> 6) != 1 || ars(span >> 6) != 1 || ars((span >> 6) + 1) != 1) begin
      fail($sformatf(
           "demand_first: %0d, %0d and %0d fills of the demand lines, expected one each",
           ars(
               dm >> 6
           ),
           ars(
               span >> 6
           ),
           ars(
               (span >> 6) + 1
           )
           ));
    end
    axi.hold_all = 0;
    axi.open_line.delete();
    wait_idle_axi(4000);
  endtask

  // A demand woken by its fill replays and hits before any run-ahead fill
  // may take the line's way. Every other way of the set is held by a
  // run-ahead fill, so a run-ahead request of the set has only that way to
  // take. A crossing block woken by line A still waits for line B, and line
  // A must stay in its way until the block has both.
  task automatic test_hold_replay();
    longint unsigned base;
    longint unsigned line_a;
    longint unsigned count;
    int unsigned taken;
    int unsigned n;
    int unsigned quiet;
    directed_setup();
    axi.p_arready = 100;

    // Single line
    base = 64'h8022_0000 + 3 * 64;
    line_a = base >> 6;
    fence();
    axi.hold_all = 1;
    count = axi.ar_count;
    for (int unsigned k = 1; k < WAYS; k++) begin
      ra_script.push_back(base + 64'(k) * SET_STRIDE);
    end
    wait_ar_count(count + WAYS - 1, 400, "hold_replay ways");
    send_block(base + 8, 16);
    wait_ar(line_a, 1, 200, "hold_replay demand");
    cycles(10);
    // One run-ahead request a cycle until well after the fill has returned
    axi.open_line[line_a] = 1;
    n = 0;
    quiet = 0;
    while (quiet < 12 && n < 200) begin
      longint unsigned y;
      y = base + 64'(WAYS + n) * SET_STRIDE;
      axi.open_line[y>>6] = 1;
      ra_script.push_back(y);
      n++;
      @(negedge clk);
      if (!axi.line_outstanding(line_a)) begin
        quiet++;
      end
    end
    wait_delivered(400, "hold_replay single line");
    wait_idle_axi(400);
    taken = 0;
    for (int unsigned j = 0; j < n; j++) begin
      taken += ars((base + 64'(WAYS + j) * SET_STRIDE) >> 6);
    end
    $display("hold_replay: single line, %0d run-ahead fills took the way after the replay", taken);
    if (ars(line_a) != 1) begin
      fail($sformatf("hold_replay single line: %0d fills of the line, expected 1", ars(line_a)));
    end
    axi.hold_all = 0;
    axi.open_line.delete();
    wait_idle_axi(400);

    // Crossing block, line A woken first
    base   = 64'h8024_0000 + 10 * 64;
    line_a = base >> 6;
    fence();
    axi.hold_all = 1;
    count = axi.ar_count;
    for (int unsigned k = 1; k < WAYS; k++) begin
      ra_script.push_back(base + 64'(k) * SET_STRIDE);
    end
    wait_ar_count(count + WAYS - 1, 400, "hold_replay crossing ways");
    send_block(base + 64 - 8, 16);
    wait_ar(line_a, 1, 200, "hold_replay crossing line A");
    wait_ar(line_a + 1, 1, 200, "hold_replay crossing line B");
    cycles(10);
    axi.open_line[line_a] = 1;
    while (axi.line_outstanding(
        line_a
    )) begin
      @(negedge clk);
    end
    cycles(8);
    if (!demand_wait || packets != 1) begin
      fail("hold_replay crossing: block not waiting on line B");
    end
    for (int unsigned j = 0; j < 8; j++) begin
      longint unsigned y;
      y = base + 64'(WAYS + j) * SET_STRIDE;
      axi.open_line[y>>6] = 1;
      ra_script.push_back(y);
    end
    cycles(60);
    axi.open_line[line_a+1] = 1;
    wait_delivered(400, "hold_replay crossing");
    if (ars(line_a) != 1 || ars(line_a + 1) != 1) begin
      fail($sformatf(
           "hold_replay crossing: %0d and %0d fills of lines A and B, expected 1 each",
           ars(
               line_a
           ),
           ars(
               line_a + 1
           )
           ));
    end
    axi.hold_all = 0;
    axi.open_line.delete();
    wait_idle_axi(400);
  endtask

  // FENCE.I with a run-ahead fill of A owing its beats: later fills of the
  // set never take A's way until A's last beat, and every line then fetched
  // holds its own bytes, A with the store made before the FENCE.I.
  task automatic test_stale_ways();
    longint unsigned base;
    longint unsigned line_a;
    longint unsigned dm;
    longint unsigned count;
    int unsigned fills;
    directed_setup();
    axi.p_arready = 100;
    base = 64'h8026_0000 + 5 * 64;
    line_a = base >> 6;
    fence();
    axi.hold_all = 1;
    ra_script.push_back(base);
    wait_ar(line_a, 1, 200, "stale_ways A");
    fence_lines.push_back(line_a);
    fence();

    // One more request than there are free ways
    count = axi.ar_count;
    for (int unsigned k = 1; k <= WAYS; k++) begin
      ra_script.push_back(base + 64'(k) * SET_STRIDE);
    end
    cycles(60);
    fills = 0;
    for (int unsigned k = 1; k <= WAYS; k++) begin
      fills += ars((base + 64'(k) * SET_STRIDE) >> 6);
    end
    if (fills != WAYS - 1) begin
      fail($sformatf("stale_ways: %0d run-ahead fills in the set, expected %0d", fills, WAYS - 1));
    end

    // A demand miss in the set waits while A's beats are owed.
    dm = base + 64'(WAYS + 1) * SET_STRIDE;
    send_block(dm + 4, 16);
    cycles(30);
    if (ars(dm >> 6) != 0 || !demand_wait) begin
      fail("stale_ways: demand miss took a way while the stale fill owed beats");
    end

    // The run-ahead fills land, and new requests take their ways while A's
    // beats are still owed.
    for (int unsigned k = 1; k < WAYS; k++) begin
      axi.open_line[(base+64'(k)*SET_STRIDE)>>6] = 1;
    end
    axi.open_line[dm>>6] = 1;
    cycles(60);
    for (int unsigned k = 0; k < WAYS; k++) begin
      longint unsigned y;
      y = base + 64'(2 * WAYS + k) * SET_STRIDE;
      axi.open_line[y>>6] = 1;
      ra_script.push_back(y);
    end
    cycles(60);
    if (!axi.line_outstanding(line_a)) begin
      fail("stale_ways: stale fill returned early");
    end
    axi.open_line[line_a] = 1;
    axi.beat_gap = 6;
    wait_delivered(400, "stale_ways demand");
    axi.hold_all = 0;
    axi.open_line.delete();
    wait_idle_axi(400);
    axi.beat_gap = 0;

    // Every line of the set, fetched and checked against memory
    send_block(base, 16);
    for (int unsigned k = 1; k < 3 * WAYS; k++) begin
      send_block(base + 64'(k) * SET_STRIDE + 16, 16);
    end
    wait_delivered(4000, "stale_ways refetch");
    wait_idle_axi(400);
    if (ars(line_a) != 2) begin
      fail($sformatf("stale_ways: %0d fills of A, expected 2", ars(line_a)));
    end
  endtask

  // FENCE.I between a fill's address and its beats: its ID is not sent again
  // until both beats are back, then goes to the waiting demand miss.
  task automatic test_stale_busy();
    longint unsigned base;
    longint unsigned line_a;
    longint unsigned dm;
    int id_a;
    int unsigned n;
    directed_setup();
    axi.p_arready = 100;
    base = 64'h8028_0000;
    line_a = base >> 6;
    fence();
    axi.hold_all = 1;
    ra_script.push_back(base);
    wait_ar(line_a, 1, 200, "stale_busy A");
    id_a = axi.line_id(line_a);
    fence_lines.push_back(line_a);
    fence();

    n = axi.ar_log.size();
    for (int unsigned k = 1; k <= 2 * CFG.mshrs; k++) begin
      ra_script.push_back(base + 64'(k) * 64);
    end
    cycles(CFG.mshrs + 40);
    dm = base + 64'h4000 + 4;
    send_block(dm, 16);
    cycles(40);
    if (axi.ar_log.size() != n + CFG.mshrs - 1 || !demand_wait) begin
      fail($sformatf(
           "stale_busy: %0d fills after FENCE.I, expected %0d with the demand waiting",
           axi.ar_log.size() - n,
           CFG.mshrs - 1
           ));
    end
    for (int unsigned i = n; i < axi.ar_log.size(); i++) begin
      if (int'(axi.ar_log[i].id) == id_a) begin
        fail($sformatf("stale_busy: ID %0d sent again while the stale burst was owed", id_a));
      end
    end
    n = axi.ar_log.size();
    release_expect(line_a, dm >> 6, "stale_busy demand");
    axi.hold_all = 0;
    axi.open_line.delete();
    wait_delivered(400, "stale_busy");
    wait_idle_axi(4000);
    send_block(base + 16, 16);
    wait_delivered(400, "stale_busy refetch");
    if (ars(line_a) != 2) begin
      fail($sformatf("stale_busy: %0d fills of A, expected 2", ars(line_a)));
    end
  endtask

  // A fill of B evicts A while a stream of blocks of A is looked up. Every
  // other way of the set is held, so B can only take A's way. A's valid bit
  // is cleared when B reserves the way, so the blocks of A miss from then on,
  // wait for B's way to come free and fetch A again; none may hit on B's
  // bytes. The gap between B's beats is swept.
  task automatic test_valid_window();
    longint unsigned base;
    longint unsigned line_b;
    longint unsigned count;
    int unsigned set_a;
    int unsigned in_window;
    int unsigned at_last;
    int unsigned n;
    bit inside_fill;
    directed_setup();
    axi.p_arready = 100;
    axi.p_rvalid = 100;
    axi.lat_min = 1;
    axi.lat_max = 1;
    in_window = 0;
    at_last = 0;
    for (int unsigned g = 0; g < 4; g++) begin
      for (int unsigned off = 0; off < 2; off++) begin
        set_a  = 20 + g * 2 + off;
        base   = 64'h802A_0000 + 64'(set_a) * 64;
        line_b = (base + 64'(WAYS) * SET_STRIDE) >> 6;
        fence();
        send_block(base, 16);
        wait_delivered(400, "valid_window warm");
        axi.hold_all = 1;
        count = axi.ar_count;
        for (int unsigned k = 1; k < WAYS; k++) begin
          ra_script.push_back(base + 64'(k) * SET_STRIDE);
        end
        wait_ar_count(count + WAYS - 1, 400, "valid_window ways");
        for (int unsigned i = 0; i < 48; i++) begin
          send_block(base + 64'((i + off) % 3) * 16, 16 + 2 * off);
        end
        cycles(6);
        axi.beat_gap = g;
        axi.open_line[line_b] = 1;
        axi.open_line[base>>6] = 1;
        ra_script.push_back(line_b << 6);
        inside_fill = 0;
        n = 0;
        while ((ftq.script.size() > 0 || ftq.deliver_ptr != ftq.write_ptr) && n < 3000) begin
          @(posedge clk);
          if (dut.fill_wr && 32'(dut.fill_set) == set_a && 64'(dut.fill_line) == line_b) begin
            inside_fill = !dut.fill_ins;
            if (dut.rp_issue && 32'(dut.rp_set_a) == set_a) begin
              in_window++;
              if (dut.fill_ins) begin
                at_last++;
              end
            end
          end else if (inside_fill && dut.rp_issue && 32'(dut.rp_set_a) == set_a) begin
            in_window++;
          end
          @(negedge clk);
          n++;
        end
        if (n >= 3000) begin
          // The other fills are held, so only B's end can free a way for A.
          fail($sformatf(
               "valid_window gap %0d: blocks of A not delivered after B's fill %s",
               g,
               axi.line_outstanding(
                   line_b
               ) ? "started" : "ended and freed its way"
               ));
          axi.hold_all = 0;
          axi.open_line.delete();
          axi.beat_gap = 0;
          wait_idle_axi(4000);
          return;
        end
        if (ars(line_b) != 1) begin
          fail($sformatf("valid_window gap %0d: %0d fills of B, expected 1", g, ars(line_b)));
        end
        if (ars(base >> 6) != 2) begin
          fail($sformatf("valid_window gap %0d: %0d fills of A, expected 2", g, ars(base >> 6)));
        end
        axi.hold_all = 0;
        axi.open_line.delete();
        axi.beat_gap = 0;
        wait_idle_axi(400);
      end
    end
    $display("valid_window: %0d lookups of the set during a fill of it, %0d at its last beat",
             in_window, at_last);
  endtask

  // A run-ahead fill of A lands while blocks of A are looked up, at every
  // offset of the lookups against the install. A lookup that read the set
  // before the install must not allocate a second fill of A.
  task automatic test_install_reread();
    longint unsigned base;
    int unsigned rereads;
    int unsigned wakes;
    directed_setup();
    axi.p_arready = 100;
    axi.p_rvalid = 100;
    axi.lat_min = 4;
    axi.lat_max = 4;
    rereads = 0;
    wakes = 0;
    for (int unsigned d = 0; d < 24; d++) begin
      base = 64'h802C_0000 + 64'(d) * SET_STRIDE + 12 * 64;
      fence();
      ra_script.push_back(base);
      cycles(d);
      send_block(base, 8);
      send_block(base + 8, 8);
      send_block(base + 16, 24);
      while (ftq.script.size() > 0 || ftq.deliver_ptr != ftq.write_ptr) begin
        @(posedge clk);
        if (dut.u_f2.eval && |(dut.u_f2.miss & dut.u_f2.f2_sstale_q)) begin
          rereads++;
        end
        if (dut.u_f2.eval && |(dut.u_f2.miss & dut.u_f2.done_match & dut.m_hit[1:0])) begin
          wakes++;
        end
        @(negedge clk);
        if (cycle > 64'd1000000) begin
          break;
        end
      end
      wait_idle_axi(400);
      if (ars(base >> 6) != 1) begin
        fail($sformatf(
             "install_reread offset %0d: %0d fills of the line, expected 1", d, ars(base >> 6)));
      end
    end
    $display("install_reread: %0d lookups read in the install cycle, %0d compared in it", rereads,
             wakes);
    if (rereads == 0 || wakes == 0) begin
      fail("install_reread: lookups did not meet the install in both cycles");
    end
  endtask

  // ---------------------------------------------------------------------------
  // DUPLICATE TAGS
  // ---------------------------------------------------------------------------
  function automatic int way_of(int unsigned s, longint unsigned line);
    for (int w = 0; w < WAYS; w++) begin
      if (dut.u_valid.valid_q[s][w] && way_line.exists(
              s * WAYS + w
          ) && way_line[s*WAYS+w] == line) begin
        return w;
      end
    end
    return -1;
  endfunction

  // A line and a second line of its set whose tag differs in the bits of
  // diff. Flipping those bits of the second way's lookup tag makes it equal
  // to the first: with an even count parity still holds and both ways match,
  // with an odd count the flipped way fails parity and must not hit. Tag bit
  // 0 is also an index bit, so diff leaves it alone.
  task automatic dup_case(string what, longint unsigned start, int unsigned len,
                          longint unsigned line, longint unsigned diff);
    longint unsigned other;
    int unsigned s;
    int way_keep;
    int way_dup;
    int unsigned fills_before;
    int unsigned copies;
    bit good_parity;
    other = line ^ (diff << (PAGE_OFF_W - LINE_OFF_W));
    s = 32'(line % SETS);
    good_parity = ($countones(diff) % 2) == 0;
    fence();
    send_block(start, len);
    send_block(other << 6, 16);
    wait_delivered(400, {what, " warm"});
    wait_idle_axi(400);
    way_keep = way_of(s, line);
    way_dup  = way_of(s, other);
    if (way_keep < 0 || way_dup < 0) begin
      fail($sformatf("%s: lines %0h and %0h not both cached", what, line << 6, other << 6));
      return;
    end
    for (int b = 0; b < TAG_W; b++) begin
      if (diff[b]) begin
        flip_t f;
        f.kind = 2;
        f.way = way_dup;
        f.set = s;
        f.bit_index = b;
        flip_queue.push_back(f);
      end
    end
    cycles(8);
    err_log.delete();
    fills_before = ars(line);
    send_block(start, len);
    wait_delivered(400, what);
    wait_idle_axi(400);
    cycles(4);

    // One tag error names the line; only a good-parity match refetches it.
    if (err_log.size() != 1 || err_log[0].kind != ERR_IC_TAG_PARITY
        || 64'(err_log[0].addr) != line << 6) begin
      fail($sformatf(
           "%s: %0d error records, first %p",
           what,
           err_log.size(),
           err_log.size() > 0 ? err_log[0] : '0
           ));
    end
    if (ars(line) != fills_before + (good_parity ? 1 : 0)) begin
      fail($sformatf(
           "%s: %0d fills of line %0h, expected %0d",
           what,
           ars(
               line
           ) - fills_before,
           line << 6,
           good_parity ? 1 : 0
           ));
    end
    if (dut.u_valid.valid_q[s][way_dup] && way_line[s*WAYS+way_dup] == other) begin
      fail($sformatf("%s: the flipped way %0d is still valid", what, way_dup));
    end
    copies = 0;
    for (int w = 0; w < WAYS; w++) begin
      if (dut.u_valid.valid_q[s][w] && way_line[s*WAYS+w] == line) begin
        copies++;
      end
    end
    if (copies != 1) begin
      fail($sformatf("%s: line %0h valid in %0d ways", what, line << 6, copies));
    end

    // The next lookup hits the one copy left.
    err_log.delete();
    fills_before = ars(line);
    send_block(start, len);
    wait_delivered(400, {what, " again"});
    wait_idle_axi(400);
    if (err_log.size() != 0 || ars(line) != fills_before) begin
      fail($sformatf(
           "%s: %0d errors and %0d fills on the lookup after the repair",
           what,
           err_log.size(),
           ars(
               line
           ) - fills_before
           ));
    end
  endtask

  task automatic test_dup_tag();
    longint unsigned crossing;
    directed_setup();
    crossing = 64'h800A_0000 + 64 - 10;
    dup_case("dup_tag line A, good parity", 64'h8009_0140, 16, 64'h8009_0140 >> 6, 'h6);
    dup_case("dup_tag line A, bad parity", 64'h8009_0180, 16, 64'h8009_0180 >> 6, 'h4);
    dup_case("dup_tag line A, four bits", 64'h8009_01C0, 16, 64'h8009_01C0 >> 6, 'h1E);
    dup_case("dup_tag line B, good parity", crossing, 20, (crossing >> 6) + 1, 'hA);
    dup_case("dup_tag line B, bad parity", crossing, 20, (crossing >> 6) + 1, 'h10);
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  string test_name;
  int unsigned run_cycles;

  initial begin
    mem = new();
    tlb = new();
    axi = new();
    ftq = new(CFG.ftq_entries, CFG.fetch_bytes);
    cycle = 0;
    errors = 0;
    packets = 0;
    fault_packets = 0;
    first_packet_cycle = 0;
    last_packet_cycle = 0;
    flips_done = 0;
    foreach (err_count[i]) begin
      err_count[i] = 0;
    end
    priv = PRIV_M;
    random_flush = 1;
    random_ra = 1;
    random_flips = 0;
    drain = 0;
    window = 6;
    p_fetch = 85;
    p_fpkt_ready = 80;
    p_flush = 8;
    p_fence = 6;
    p_ra = 30;
    p_cgp = 10;
    p_flip = 20;
    req_flush_all = 0;
    req_fence = 0;
    req_flush_part = 0;
    r_busy = 0;
    copy_check = 0;
    random_ovr = 0;
    p_ovr = 40;
    overrides = 0;
    foreach (ovr_at[i]) begin
      ovr_at[i] = 0;
    end
    ev_dm = 0;
    ev_issued = 0;
    ev_used = 0;
    ev_dropped = 0;
    ev_drop_pairs = 0;
    ev_cgp_issued = 0;
    ev_cgp_used = 0;
    ev_cgp_unused = 0;
    busy_lookups = 0;
    pf_xlates = 0;
    ovr_sent = 0;
    ovr_pkt_cycle = 0;
    ovr_pkt_gap = 0;
    last_pkt_cycle = 0;
    ovr_watch = '0;
    ovr_watch_valid = 0;
    dir_ovr_arm = 0;
    dir_ovr_where = 0;
    dir_ovr_ptr = '0;
    dir_ovr_cycle = 0;
    last_fetch_line = ftq.region_base >> 6;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 20000;
    end
    if ($test$plusargs("errors")) begin
      mem.err_enable = 1;
    end
    if ($test$plusargs("flips")) begin
      random_flips = 1;
    end
    if ($test$plusargs("identity")) begin
      tlb.identity = 1;
    end
    verbose = $test$plusargs("verbose");
    // A hot region that mostly hits, with heavy flush and FENCE.I traffic
    if ($test$plusargs("hot")) begin
      ftq.set_region(40 * 1024);
      p_flush = 30;
      p_fence = 20;
      p_fpkt_ready = 60;
    end
    if ($test$plusargs("override")) begin
      random_ovr = 1;
    end
    if ($test$plusargs("user")) begin
      priv = PRIV_U;
    end
    if ($test$plusargs("hi_fault")) begin
      ftq.p_hi_fault = 3;
    end
    // Two faulting pages in the code region
    tlb.fault_page[(ftq.region_base>>12)+7] = 1;
    tlb.fault_page[(ftq.region_base>>12)+40] = 1;

    rst_n = 1'b0;
    flush = '0;
    fence_i = 1'b0;
    parity_en = 1'b1;
    pf_cap = 5'(CFG.pf_mshr_cap);
    ovr_valid = 1'b0;
    ovr_ptr = '0;
    ovr_block = '0;
    itlb_walk_busy = 1'b0;
    fetch_valid = 1'b0;
    fetch_ptr = '0;
    fetch_block = '0;
    itlb_dm_rsp = '0;
    itlb_pf_rsp = '0;
    ra_valid = 1'b0;
    ra_scripted = 1'b0;
    ra_req = '0;
    cgp_valid = 1'b0;
    cgp_paired = 1'b0;
    cgp_req = '0;
    cgp_req_second = '0;
    fpkt_ready = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_r = '0;
    flip_req = 1'b0;
    flip_kind = 0;
    flip_way = 0;
    flip_set = 0;
    flip_bit = 0;
    if (test_name != "random") begin
      directed_setup();
      ftq.p_hi_fault = 0;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    cycles(2);

    case (test_name)
      "fence_ra": test_fence_ra();
      "merge": test_merge();
      "set_conflict": test_set_conflict();
      "parity_flush": test_parity_flush();
      "parity_cross": test_parity_cross();
      "stream": test_stream(0);
      "stream_interleaved": test_stream(1);
      "latency": test_latency();
      "override": test_override();
      "override_page_end": test_override_page_end();
      "walk": test_walk();
      "events": test_events();
      "pf_cap": test_pf_cap();
      "cap_hold": test_cap_hold();
      "throughput": test_throughput();
      "demand_first": test_demand_first();
      "hold_replay": test_hold_replay();
      "stale_ways": test_stale_ways();
      "stale_busy": test_stale_busy();
      "valid_window": test_valid_window();
      "install_reread": test_install_reread();
      "cgp_class": test_cgp_class();
      "cgp_inval": test_cgp_inval();
      "cgp_paths": test_cgp_paths();
      "cgp_pair": test_cgp_pair();
      "cgp_ra_pair": test_cgp_ra_pair();
      "cgp_quad": test_cgp_quad();
      "probe_refresh": test_probe_refresh();
      "victim_reserve": test_victim_reserve();
      "dup_tag": test_dup_tag();
      default: begin
        longint unsigned last;
        last = 0;
        while (cycle < 64'(run_cycles)) begin
          @(negedge clk);
          if (packets != last) begin
            last = packets;
            last_packet_cycle = cycle;
          end
          if (cycle - last_packet_cycle > 5000) begin
            fail("no packet for 5000 cycles");
            break;
          end
        end
        random_flush = 0;
        random_flips = 0;
        drain = 1;
        wait_delivered(20000, "drain");
      end
    endcase
    random_ra  = 0;
    random_ovr = 0;
    wait_idle_axi(5000);
    if (busy_lookups != 0) begin
      fail($sformatf("%0d translation retries while the walk was busy", busy_lookups));
    end
    if (axi.txns.size() != 0) begin
      fail($sformatf("%0d fills still outstanding at the end", axi.txns.size()));
    end

    $display("%s: %0d packets (%0d with faults), %0d fills, %0d walks, %0d flips, %0d overrides",
             test_name, packets, fault_packets, axi.ar_count, tlb.walks, flips_done, overrides);
    $display("events: demand miss %0d, prefetch issued %0d, used %0d, dropped %0d", ev_dm,
             ev_issued, ev_used, ev_dropped);
    $display(
        "overrides at F0 %0d, F1 %0d, holding slot %0d, F2 with data %0d, F2 waiting %0d, not fetched %0d, packets sent in the override cycle %0d",
        ovr_at[0], ovr_at[1], ovr_at[2], ovr_at[3], ovr_at[4], ovr_at[5], ovr_sent);
    $display("errors logged: tag %0d, data %0d, demand bus %0d, prefetch bus %0d",
             err_count[ERR_IC_TAG_PARITY], err_count[ERR_IC_DATA_PARITY],
             err_count[ERR_DEMAND_BUS], err_count[ERR_PREFETCH_BUS]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("icache unit test failed");
    end
    $finish;
  end

endmodule
