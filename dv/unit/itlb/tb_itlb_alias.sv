// Directed and random tests of ITLB pages that software maps both globally and privately, or at two sizes.
module tb_itlb_alias;
  import wh_pkg::*;

  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int unsigned SEG_W = 9;
  localparam int unsigned SPACES = 3;
  localparam int unsigned REGIONS = 2;  // 1 GB regions that hold every test page
  localparam int unsigned STUCK_LIMIT = 200;

  `include "itlb_dut.svh"

  // ---------------------------------------------------------------------------
  // PAGE TABLES
  // ---------------------------------------------------------------------------
  // Each address space maps each region with one leaf size, global or not.
  // Rewrites without a fence model software that maps a page globally in one
  // address space and privately in another, or changes a page's size.
  typedef struct packed {
    logic g;
    logic [1:0] level;
    logic [PPN_W-1:0] seed;
  } mapping_t;

  mapping_t mapping[SPACES][REGIONS];
  logic [ASID_W-1:0] space_asid[SPACES];
  logic [VPN_W-1:0] region_vpn[REGIONS];

  function automatic logic [VPN_W-1:0] level_mask(input logic [1:0] level);
    logic [VPN_W-1:0] mask;
    mask = '0;
    if (level >= 2'd1) mask[SEG_W-1:0] = '1;
    if (level >= 2'd2) mask[2*SEG_W-1:SEG_W] = '1;
    if (level >= 2'd3) mask[3*SEG_W-1:2*SEG_W] = '1;
    return mask;
  endfunction

  function automatic int unsigned region_of(input logic [VPN_W-1:0] vpn);
    for (int unsigned r = 0; r < REGIONS; r++) begin
      if ((vpn & ~level_mask(2'd2)) == region_vpn[r]) return r;
    end
    return 0;
  endfunction

  function automatic int unsigned space_of(input logic [ASID_W-1:0] asid);
    for (int unsigned s = 0; s < SPACES; s++) begin
      if (asid == space_asid[s]) return s;
    end
    return 0;
  endfunction

  // Leaf for one page: the PPN is a hash of the mapping and the page base
  function automatic wh_walk_rsp_t leaf(input int unsigned space, input logic [VPN_W-1:0] vpn);
    wh_walk_rsp_t rsp;
    mapping_t m;
    logic [VPN_W-1:0] base;
    m = mapping[space][region_of(vpn)];
    base = vpn & ~level_mask(m.level);
    rsp = '0;
    rsp.level = m.level;
    rsp.g = m.g;
    rsp.ppn = (m.seed ^ PPN_W'(base * 36'h9E3_779B)) & ~level_mask(m.level);
    rsp.a = 1'b1;
    rsp.d = 1'b1;
    rsp.x = 1'b1;
    rsp.r = 1'b1;
    return rsp;
  endfunction

  function automatic mapping_t random_mapping();
    mapping_t m;
    m.g = 1'($urandom);
    m.level = 2'($urandom_range(0, 2));
    m.seed = PPN_W'({$urandom, $urandom});
    return m;
  endfunction

  function automatic logic [VA_W-1:0] random_va();
    logic [VPN_W-1:0] vpn;
    vpn = region_vpn[$urandom_range(0, REGIONS-1)];
    vpn += VPN_W'($urandom_range(0, 1)) << SEG_W;
    vpn += VPN_W'($urandom_range(0, 1));
    return {vpn, 12'($urandom_range(0, 4095) & ~1)};
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE OF THE HELD TRANSLATIONS
  // ---------------------------------------------------------------------------
  // Installs in order. A new install removes every older one whose page meets
  // it in an address space where both apply, and fences remove what they
  // cover. The design holds at most as many entries as there are here.
  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic [ASID_W-1:0] asid;
    logic g;
    logic [1:0] level;
    logic [PPN_W-1:0] ppn;
  } held_t;

  held_t held[$];

  function automatic logic pages_meet(input logic [VPN_W-1:0] vpn_a, input logic [1:0] level_a,
                                      input logic [VPN_W-1:0] vpn_b, input logic [1:0] level_b);
    logic [VPN_W-1:0] care;
    care = ~(level_mask(level_a) | level_mask(level_b));
    return ((vpn_a ^ vpn_b) & care) == '0;
  endfunction

  typedef struct packed {
    logic valid;
    logic hit;
    logic [PA_W-1:0] pa;
    logic [VA_W-1:0] va;
  } expect_t;

  int unsigned errors;
  int unsigned cycles;

  function automatic void fail(input string msg);
    errors++;
    $error("ERROR: cycle %0d: %s", cycles, msg);
  endfunction

  function automatic expect_t expect_lookup(input logic [VA_W-1:0] va);
    expect_t e;
    logic [VPN_W-1:0] vpn;
    int unsigned match_count;
    vpn = va[VA_W-1:PAGE_OFF_W];
    e = '0;
    e.valid = 1'b1;
    e.va = va;
    match_count = 0;
    foreach (held[i]) begin
      if (pages_meet(
              held[i].vpn, held[i].level, vpn, 2'd0
          ) && (held[i].g || (held[i].asid == satp.asid))) begin
        match_count++;
        e.hit = 1'b1;
        e.pa  = {held[i].ppn | (vpn & level_mask(held[i].level)), va[PAGE_OFF_W-1:0]};
      end
    end
    if (match_count > 1)
      fail($sformatf("reference holds %0d translations of va %h", match_count, va));
    return e;
  endfunction

  // Coverage of the install rule
  int unsigned cov_drop_global_mix;  // an install dropped an entry of other globalness
  int unsigned cov_drop_size;  // an install dropped an entry of another page size
  int unsigned cov_drop_space;  // an install dropped an entry of another address space
  int unsigned cov_foreign_global;  // a hit on a global page walked in another space
  int unsigned cov_hits;
  int unsigned cov_fences;

  task automatic install(input wh_walk_req_t req, input wh_walk_rsp_t rsp);
    held_t entry;
    entry.vpn = req.vpn;
    entry.asid = req.asid;
    entry.g = rsp.g;
    entry.level = rsp.level;
    entry.ppn = rsp.ppn;
    for (int i = held.size() - 1; i >= 0; i--) begin
      if (pages_meet(
              held[i].vpn, held[i].level, entry.vpn, entry.level
          ) && (held[i].g || entry.g || (held[i].asid == entry.asid))) begin
        if (held[i].g != entry.g) cov_drop_global_mix++;
        if (held[i].level != entry.level) cov_drop_size++;
        if (held[i].asid != entry.asid) cov_drop_space++;
        held.delete(i);
      end
    end
    held.push_back(entry);
    if (held.size() > CFG.itlb_entries) fail("reference holds more translations than entries");
  endtask

  task automatic apply_fence(input wh_sfence_t fence);
    for (int i = held.size() - 1; i >= 0; i--) begin
      if ((!fence.va_valid || pages_meet(
              held[i].vpn, held[i].level, fence.va[VA_W-1:PAGE_OFF_W], 2'd0
          )) && (!fence.asid_valid || (!held[i].g && (held[i].asid == fence.asid)))) begin
        held.delete(i);
      end
    end
  endtask

  task automatic check_rsp(input string port, input expect_t e, input wh_xlate_t r);
    if (!e.valid) begin
      if (r.hit || r.miss) fail($sformatf("%s: response without a request", port));
      return;
    end
    if ($isunknown({r.hit, r.miss})) begin
      fail($sformatf("%s: unknown result for va %h", port, e.va));
    end else if (r.hit == r.miss) begin
      fail($sformatf("%s: hit %0b miss %0b for va %h", port, r.hit, r.miss, e.va));
    end else if (r.hit != e.hit) begin
      fail($sformatf("%s: va %h hit %0b expected %0b", port, e.va, r.hit, e.hit));
    end else if (r.hit && r.fault) begin
      fail($sformatf("%s: va %h faults, cause %0d", port, e.va, r.cause));
    end else if (r.hit && (r.pa !== e.pa)) begin
      fail($sformatf("%s: va %h pa %h expected %h", port, e.va, r.pa, e.pa));
    end
  endtask

  // ---------------------------------------------------------------------------
  // WALKER MODEL
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    W_IDLE,
    W_WAIT
  } walker_state_e;

  walker_state_e w_state;
  wh_walk_req_t w_req;
  int unsigned w_delay;
  logic w_discard;  // a fence came while the walk was outstanding

  // ---------------------------------------------------------------------------
  // CYCLE STEP
  // ---------------------------------------------------------------------------
  // Stimulus for the next cycle, set by the random or the directed sequence
  logic want_dm;
  logic [VA_W-1:0] want_dm_va;
  logic want_pf;
  logic [VA_W-1:0] want_pf_va;
  wh_sfence_t want_fence;
  logic [ASID_W-1:0] want_asid;

  expect_t dm_exp;
  expect_t pf_exp;
  logic dm_hit_seen;
  logic [PA_W-1:0] dm_pa_seen;

  task automatic step();
    // Results of the last cycle's lookups
    check_rsp("dm", dm_exp, dm_rsp);
    check_rsp("pf", pf_exp, pf_rsp);
    dm_hit_seen = dm_exp.valid && dm_rsp.hit;
    dm_pa_seen  = dm_rsp.pa;
    if (dm_hit_seen) cov_hits++;

    // Install and fence of the last edge
    if (walk_rsp_valid) begin
      if (!w_discard && !sfence.valid) install(w_req, walk_rsp);
      w_discard = 1'b0;
      walk_rsp_valid = 1'b0;
      walk_rsp = '0;
    end
    if (sfence.valid) apply_fence(sfence);

    // Walker: accept, wait, answer from the tables as they are at the answer.
    // A request is taken at the coming edge when ready is driven high now.
    walk_req_ready = $urandom_range(0, 3) != 0;
    if (w_state == W_IDLE) begin
      if (walk_req_valid && walk_req_ready) begin
        w_state = W_WAIT;
        w_req   = walk_req;
        w_delay = $urandom_range(1, 6);
      end
    end else begin
      w_delay--;
      if (w_delay == 0) begin
        walk_rsp_valid = 1'b1;
        walk_rsp = leaf(space_of(w_req.asid), w_req.vpn);
        w_state = W_IDLE;
      end
    end

    // Fence or lookups for this cycle. A fence cycle has no lookups, as in the
    // front end, and discards the outstanding walk.
    satp.asid = want_asid;
    sfence = want_fence;
    flush_all = sfence.valid;
    if (sfence.valid && (walk_busy || (w_state != W_IDLE) || walk_rsp_valid)) w_discard = 1'b1;
    if (sfence.valid) cov_fences++;
    dm_req_valid = want_dm && !sfence.valid;
    dm_req_va = want_dm_va;
    pf_req_valid = want_pf && !sfence.valid;
    pf_req_va = want_pf_va;
    dm_exp = dm_req_valid ? expect_lookup(dm_req_va) : '0;
    pf_exp = pf_req_valid ? expect_lookup(pf_req_va) : '0;
    if (dm_exp.hit) begin
      foreach (held[i]) begin
        if (held[i].g && (held[i].asid != satp.asid) && pages_meet(
                held[i].vpn, held[i].level, dm_req_va[VA_W-1:PAGE_OFF_W], 2'd0
            )) begin
          cov_foreign_global++;
        end
      end
    end
    want_fence = '0;
  endtask

  task automatic cycle();
    @(negedge clk);
    cycles++;
    step();
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED SEQUENCE
  // ---------------------------------------------------------------------------
  // Looks a VA up in one address space until it hits, and checks the PA
  // against the leaf that the given space maps there.
  task automatic lookup_expect(input int unsigned space, input logic [VA_W-1:0] va,
                               input int unsigned leaf_space, input string what);
    wh_walk_rsp_t expected;
    logic [VPN_W-1:0] vpn;
    int unsigned waited;
    want_asid = space_asid[space];
    vpn = va[VA_W-1:PAGE_OFF_W];
    expected = leaf(leaf_space, vpn);
    want_dm = 1'b1;
    want_dm_va = va;
    waited = 0;
    cycle();
    do begin
      cycle();
      waited++;
    end while (!dm_hit_seen && (waited < STUCK_LIMIT));
    want_dm = 1'b0;
    if (!dm_hit_seen) begin
      fail($sformatf("%s: va %h never hit", what, va));
    end else if (dm_pa_seen !== {expected.ppn | (vpn & level_mask(
            expected.level
        )), va[PAGE_OFF_W-1:0]}) begin
      fail($sformatf("%s: va %h pa %h", what, va, dm_pa_seen));
    end
    repeat (8) cycle();
  endtask

  task automatic directed();
    logic [VA_W-1:0] page;
    logic [VA_W-1:0] neighbour;
    page = {region_vpn[0] + VPN_W'(3), 12'h104};
    neighbour = {region_vpn[0] + VPN_W'(1), 12'h040};

    // Private in space 1, then global in space 0: the global install drops
    // the private entry, and space 1 then sees the global page.
    mapping[1][0] = '{g: 1'b0, level: 2'd0, seed: PPN_W'(36'h1_1111_1000)};
    mapping[0][0] = '{g: 1'b1, level: 2'd0, seed: PPN_W'(36'h2_2222_2000)};
    lookup_expect(1, page, 1, "private page of space 1");
    lookup_expect(0, page, 0, "global page walked in space 0");
    lookup_expect(1, page, 0, "space 1 after the global install");

    // Private again in space 1 after a fence of the page: space 0 walks
    // again and its global install drops the private entry once more.
    want_fence = '{valid: 1'b1, va_valid: 1'b1, va: page, asid_valid: 1'b0, asid: '0};
    cycle();
    lookup_expect(1, page, 1, "private page of space 1 after the fence");
    lookup_expect(0, page, 0, "global page walked again in space 0");

    // Two sizes in one space: a 4 KB page, then a 2 MB page over it walked
    // for a neighbouring VA, without a fence.
    mapping[2][0] = '{g: 1'b0, level: 2'd0, seed: PPN_W'(36'h3_3333_3000)};
    lookup_expect(2, neighbour, 2, "4 KB page of space 2");
    mapping[2][0] = '{g: 1'b0, level: 2'd1, seed: PPN_W'(36'h4_4440_0000)};
    want_fence = '{valid: 1'b1, va_valid: 1'b1, va: page, asid_valid: 1'b0, asid: '0};
    cycle();
    lookup_expect(2, page, 2, "2 MB page of space 2");
    lookup_expect(2, neighbour, 2, "4 KB page now inside the 2 MB page");

    // A 2 MB global page over private 4 KB pages of two spaces
    mapping[1][0] = '{g: 1'b0, level: 2'd0, seed: PPN_W'(36'h5_5555_5000)};
    mapping[2][0] = '{g: 1'b0, level: 2'd0, seed: PPN_W'(36'h6_6666_6000)};
    want_fence = '{valid: 1'b1, va_valid: 1'b0, va: '0, asid_valid: 1'b0, asid: '0};
    cycle();
    lookup_expect(1, page, 1, "private 4 KB page of space 1");
    lookup_expect(2, page, 2, "private 4 KB page of space 2");
    mapping[0][0] = '{g: 1'b1, level: 2'd1, seed: PPN_W'(36'h7_7760_0000)};
    lookup_expect(0, neighbour, 0, "global 2 MB page of space 0");
    lookup_expect(1, page, 0, "space 1 under the global 2 MB page");
    lookup_expect(2, page, 0, "space 2 under the global 2 MB page");
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic random_run(input int unsigned count);
    logic [VA_W-1:0] current;
    int unsigned stuck;
    current = random_va();
    stuck   = 0;
    repeat (count) begin
      // Table rewrites, most of them without a fence
      if ($urandom_range(0, 29) == 0) begin
        mapping[$urandom_range(0, SPACES-1)][$urandom_range(0, REGIONS-1)] = random_mapping();
        if ($urandom_range(0, 3) == 0) begin
          want_fence = '0;
          want_fence.valid = 1'b1;
          want_fence.va_valid = 1'($urandom);
          want_fence.va = random_va();
          want_fence.asid_valid = 1'($urandom);
          want_fence.asid = space_asid[$urandom_range(0, SPACES-1)];
        end
      end
      if ($urandom_range(0, 39) == 0) want_asid = space_asid[$urandom_range(0, SPACES-1)];
      if (dm_hit_seen || (stuck > STUCK_LIMIT / 2)) begin
        if ($urandom_range(0, 1) == 0) current = random_va();
        stuck = 0;
      end else begin
        stuck++;
      end
      want_dm = $urandom_range(0, 9) < 8;
      want_dm_va = current;
      want_pf = $urandom_range(0, 9) < 3;
      want_pf_va = random_va();
      cycle();
    end
    want_dm = 1'b0;
    want_pf = 1'b0;
    repeat (16) cycle();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  task automatic require(input string what, input int unsigned count);
    $display("  %s: %0d", what, count);
    if (count == 0) fail($sformatf("never exercised: %s", what));
  endtask

  int unsigned n_cycles;

  initial begin
    if (!$value$plusargs("cycles=%d", n_cycles)) n_cycles = 20000;
    errors = 0;
    cycles = 0;
    space_asid[0] = 16'h0001;
    space_asid[1] = 16'h0002;
    space_asid[2] = 16'h8003;
    region_vpn[0] =
        {VPN_W'({$urandom, $urandom}) & ~level_mask(2'd2)} & ~(VPN_W'(1) << (VPN_W - 1));
    region_vpn[1] = region_vpn[0] ^ (VPN_W'(1) << (3 * SEG_W));
    for (int unsigned s = 0; s < SPACES; s++) begin
      for (int unsigned r = 0; r < REGIONS; r++) mapping[s][r] = random_mapping();
    end
    rst_n = 1'b0;
    priv = PRIV_S;
    satp = '0;
    satp.mode = SATP_SV48;
    satp.asid = space_asid[0];
    want_asid = space_asid[0];
    satp.ppn = SATP_PPN_W'(44'h123);
    sfence = '0;
    flush_all = 1'b0;
    dm_req_valid = 1'b0;
    dm_req_va = '0;
    dm_req_hi_fault = 1'b0;
    pf_req_valid = 1'b0;
    pf_req_va = '0;
    walk_req_ready = 1'b0;
    walk_rsp_valid = 1'b0;
    walk_rsp = '0;
    w_state = W_IDLE;
    w_discard = 1'b0;
    want_dm = 1'b0;
    want_dm_va = '0;
    want_pf = 1'b0;
    want_pf_va = '0;
    want_fence = '0;
    dm_exp = '0;
    pf_exp = '0;
    dm_hit_seen = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    if ($test$plusargs("directed")) begin
      directed();
      $display("ITLB overlap test, directed, %0d cycles", cycles);
      require("install dropped an entry of other globalness", cov_drop_global_mix);
      require("install dropped an entry of another size", cov_drop_size);
    end else begin
      random_run(n_cycles);
      $display("ITLB overlap test, random, %0d entries, %0d cycles", CFG.itlb_entries, cycles);
      require("install dropped an entry of other globalness", cov_drop_global_mix);
      require("install dropped an entry of another size", cov_drop_size);
      require("install dropped an entry of another address space", cov_drop_space);
      require("hit on a global page walked in another space", cov_foreign_global);
      require("fences", cov_fences);
    end
    require("hits", cov_hits);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
