// Random testbench of the ITLB against a hashed page-table reference and a walker model.
module tb_itlb;
  import wh_pkg::*;

  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int unsigned SEG_W = 9;
  localparam int unsigned POOL = 24;
  localparam int unsigned STUCK_LIMIT = 400;

  `include "itlb_dut.svh"

  // ---------------------------------------------------------------------------
  // PAGE-TABLE REFERENCE
  // ---------------------------------------------------------------------------
  // Every leaf is a hash of the address space, the table generation and its
  // region. The upper half of the VA space is global and the same in every
  // address space. Changing a generation or a leaf version models a
  // page-table store that software follows with the matching SFENCE.VMA.
  typedef struct packed {
    logic [1:0] level;
    logic [PPN_W-1:0] ppn;
    logic a;
    logic u;
    logic x;
    logic g;
    logic page_fault;
    logic access_fault;
    logic misaligned;
  } leaf_t;

  logic [63:0] seed_key;
  int unsigned gen_all;
  int unsigned gen_asid[logic [ASID_W-1:0]];
  int unsigned leaf_version[string];

  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [VPN_W-1:0] level_mask(input logic [1:0] level);
    logic [VPN_W-1:0] mask;
    mask = '0;
    if (level >= 2'd1) mask[SEG_W-1:0] = '1;
    if (level >= 2'd2) mask[2*SEG_W-1:SEG_W] = '1;
    if (level >= 2'd3) mask[3*SEG_W-1:2*SEG_W] = '1;
    return mask;
  endfunction

  function automatic logic [63:0] space_key(input logic [3:0] mode, input logic [ASID_W-1:0] asid,
                                            input logic global_half);
    int unsigned asid_gen;
    asid_gen = gen_asid.exists(asid) ? gen_asid[asid] : 0;
    if (global_half) return mix64(seed_key ^ 64'(gen_all) ^ (64'(mode) << 56) ^ 64'h5A5A_0000_0000);
    return mix64(
        seed_key ^ 64'(gen_all) ^ (64'(mode) << 56) ^ (64'(asid) << 32)
                 ^ (64'(asid_gen) << 8) ^ 64'h1
    );
  endfunction

  function automatic string leaf_name(input logic [3:0] mode, input logic [ASID_W-1:0] asid,
                                      input logic [VPN_W-1:0] vpn, output logic [1:0] level);
    logic [63:0] key;
    logic global_half;
    global_half = vpn[VPN_W-1];
    key = space_key(mode, asid, global_half);
    if ((mode == SATP_SV48) && (mix64(key ^ 64'(vpn[VPN_W-1:3*SEG_W]) ^ 64'h3000) % 16 == 0)) begin
      level = 2'd3;
    end else if (mix64(key ^ 64'(vpn[VPN_W-1:2*SEG_W]) ^ 64'h2000) % 6 == 0) begin
      level = 2'd2;
    end else if (mix64(key ^ 64'(vpn[VPN_W-1:SEG_W]) ^ 64'h1000) % 4 == 0) begin
      level = 2'd1;
    end else begin
      level = 2'd0;
    end
    return $sformatf("%h_%0d_%h", key, level, vpn & ~level_mask(level));
  endfunction

  function automatic leaf_t ref_leaf(input logic [3:0] mode, input logic [ASID_W-1:0] asid,
                                     input logic [VPN_W-1:0] vpn);
    leaf_t leaf;
    logic [1:0] level;
    string name;
    logic [63:0] r;
    int unsigned version;
    name = leaf_name(mode, asid, vpn, level);
    version = leaf_version.exists(name) ? leaf_version[name] : 0;
    r = mix64(
        mix64(
            64'(version) ^ seed_key
        ) ^ 64'(vpn & ~level_mask(
            level
        )) ^ (64'(level) << 40) ^ space_key(
            mode, asid, vpn[VPN_W-1])
    );
    leaf.level = level;
    leaf.g = vpn[VPN_W-1];
    leaf.ppn = r[PPN_W-1:0] & ~level_mask(level);
    leaf.misaligned = 1'b0;
    if ((level != 2'd0) && (r[63:58] == 6'd0)) begin
      leaf.ppn[0] = 1'b1;
      leaf.misaligned = 1'b1;
    end
    leaf.a = r[40+:5] != 5'd0;
    leaf.x = r[45+:4] != 4'd0;
    leaf.u = leaf.g ? (r[49+:4] == 4'd0) : (r[49+:4] != 4'd0);
    leaf.page_fault = r[53+:5] == 5'd1;
    leaf.access_fault = r[53+:5] == 5'd2;
    return leaf;
  endfunction

  // Expected lookup result
  typedef struct packed {
    logic            valid;
    logic            may_miss;
    logic            must_hit;
    logic            fault;
    wh_exc_e         cause;
    logic [PA_W-1:0] pa;
    logic [1:0]      level;
    logic            walk_fault;
    logic            perm;        // not executable at this privilege
    logic [1:0]      kind;        // translated, bare, high bits, non-canonical
    logic [VA_W-1:0] va;
  } expect_t;

  function automatic expect_t expect_lookup(input logic [VA_W-1:0] va, input logic hi_fault);
    expect_t e;
    leaf_t leaf;
    logic [VPN_W-1:0] vpn;
    logic sv39;
    logic translate;
    e = '0;
    e.valid = 1'b1;
    e.va = va;
    e.pa = va;
    vpn = va[VA_W-1:PAGE_OFF_W];
    sv39 = satp.mode == SATP_SV39;
    translate = (priv != PRIV_M) && (sv39 || (satp.mode == SATP_SV48));
    if (!translate) begin
      e.kind  = 2'd1;
      e.fault = hi_fault;
      e.cause = hi_fault ? EXC_INSTR_ACCESS : EXC_NONE;
      return e;
    end
    if (hi_fault || (sv39 && !((&va[VA_W-1:38]) || (va[VA_W-1:38] == '0)))) begin
      e.kind  = hi_fault ? 2'd2 : 2'd3;
      e.fault = 1'b1;
      e.cause = EXC_INSTR_PAGE;
      return e;
    end
    e.may_miss = 1'b1;
    leaf = ref_leaf(satp.mode, satp.asid, vpn);
    e.level = leaf.level;
    if (leaf.access_fault) begin
      e.fault = 1'b1;
      e.walk_fault = 1'b1;
      e.cause = EXC_INSTR_ACCESS;
    end else if (leaf.page_fault || leaf.misaligned || !leaf.a) begin
      e.fault = 1'b1;
      e.walk_fault = 1'b1;
      e.cause = EXC_INSTR_PAGE;
    end else if (!leaf.x || ((priv == PRIV_U) != leaf.u)) begin
      // Not executable at this privilege: a fault that is not cached either.
      e.fault = 1'b1;
      e.walk_fault = 1'b1;
      e.perm = 1'b1;
      e.cause = EXC_INSTR_PAGE;
    end else begin
      e.pa = {leaf.ppn | (vpn & level_mask(leaf.level)), va[PAGE_OFF_W-1:0]};
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // ADDRESS POOL
  // ---------------------------------------------------------------------------
  logic [VA_W-1:0] pool39[POOL];
  logic [VA_W-1:0] pool48[POOL];
  logic [ASID_W-1:0] asids[4];

  function automatic logic [VA_W-1:0] pick_va();
    logic [VA_W-1:0] base;
    logic [VA_W-1:0] offset;
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 4) return VA_W'({$urandom, $urandom});
    base = (satp.mode == SATP_SV39) ? pool39[$urandom_range(0, POOL-1)] :
        pool48[$urandom_range(0, POOL-1)];
    offset = VA_W'($urandom_range(0, 3)) << 12;
    if ($urandom_range(0, 2) == 0) offset += VA_W'($urandom_range(0, 1)) << 21;
    if ($urandom_range(0, 3) == 0) offset += VA_W'($urandom_range(0, 1)) << 30;
    return base + offset + VA_W'($urandom_range(0, 4095) & ~1);
  endfunction

  // ---------------------------------------------------------------------------
  // STATE OF THE TESTBENCH
  // ---------------------------------------------------------------------------
  int unsigned errors;
  int unsigned cycles;
  int unsigned cov_level_hit[4];
  int unsigned cov_bare;
  int unsigned cov_bare_fault;
  int unsigned cov_hi_fault;
  int unsigned cov_noncanon;
  int unsigned cov_perm_fault;
  int unsigned cov_walk_pf;
  int unsigned cov_walk_af;
  int unsigned cov_miss;
  int unsigned cov_pf_hit;
  int unsigned cov_pf_miss;
  int unsigned cov_walks;
  int unsigned cov_discard;
  int unsigned cov_sfence[4];
  int unsigned cov_kept_global;
  int unsigned cov_must_hit;
  int unsigned cov_flush;

  // Walker model
  typedef enum logic [1:0] {
    W_IDLE,
    W_REQ,
    W_WAIT
  } wstate_e;
  wstate_e w_state;
  int unsigned w_delay;
  logic w_discard;
  wh_walk_req_t w_req;
  wh_walk_rsp_t w_rsp_next;

  // Translation known to be cached: the last walk that installed or faulted
  logic known_valid;
  logic known_fault;
  logic [VPN_W-1:0] known_vpn;
  logic [ASID_W-1:0] known_asid;
  logic [3:0] known_mode;
  logic [1:0] known_level;
  logic known_global;

  // Previous cycle
  expect_t dm_exp;
  expect_t pf_exp;
  logic prev_walk_idle;
  logic prev_sfence;

  // Requester
  logic [VA_W-1:0] cur_va;
  logic cur_hi;
  int unsigned stuck;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  task automatic fail(input string msg);
    errors++;
    $error("ERROR: cycle %0d: %s", cycles, msg);
  endtask

  task automatic check_rsp(input string port, input expect_t e, input wh_xlate_t r);
    if (!e.valid) begin
      if (r.hit || r.miss) fail($sformatf("%s: response without a request", port));
      return;
    end
    if (r.hit == r.miss) begin
      fail($sformatf("%s: hit %0b miss %0b for va %h", port, r.hit, r.miss, e.va));
      return;
    end
    if (r.miss) begin
      if (!e.may_miss) fail($sformatf("%s: miss for va %h, none allowed", port, e.va));
      if (e.must_hit) fail($sformatf("%s: miss for va %h after its walk", port, e.va));
      return;
    end
    if (r.fault != e.fault) begin
      fail($sformatf("%s: va %h fault %0b expected %0b", port, e.va, r.fault, e.fault));
    end else if (e.fault && (r.cause != e.cause)) begin
      fail($sformatf("%s: va %h cause %0d expected %0d", port, e.va, r.cause, e.cause));
    end else if (!e.fault && (r.pa != e.pa)) begin
      fail($sformatf("%s: va %h pa %h expected %h", port, e.va, r.pa, e.pa));
    end
  endtask

  task automatic count_rsp(input expect_t e, input wh_xlate_t r);
    if (!e.valid || !r.hit) return;
    if (e.kind == 2'd1) begin
      if (e.fault) cov_bare_fault++;
      else cov_bare++;
    end else if (e.kind == 2'd2) begin
      cov_hi_fault++;
    end else if (e.kind == 2'd3) begin
      cov_noncanon++;
    end else if (!e.fault) begin
      cov_level_hit[e.level]++;
    end else if (e.perm) begin
      cov_perm_fault++;
    end else if (e.walk_fault) begin
      if (e.cause == EXC_INSTR_ACCESS) cov_walk_af++;
      else cov_walk_pf++;
    end else begin
      cov_perm_fault++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic change_context();
    logic [3:0] new_mode;
    int unsigned pick;
    pick = $urandom_range(0, 9);
    priv = (pick < 4) ? PRIV_S : (pick < 8) ? PRIV_U : PRIV_M;
    satp.asid = asids[$urandom_range(0, 3)];
    satp.ppn = SATP_PPN_W'({$urandom, $urandom});
    pick = $urandom_range(0, 9);
    new_mode = (pick < 4) ? SATP_SV39 : (pick < 9) ? SATP_SV48 : SATP_BARE;
    // Another mode reads other tables, so software fences everything.
    if (new_mode != satp.mode) begin
      satp.mode = new_mode;
      gen_all++;
      sfence = '0;
      sfence.valid = 1'b1;
    end
    cur_va = pick_va();
    cur_hi = $urandom_range(0, 19) == 0;
  endtask

  task automatic issue_sfence();
    int unsigned kind;
    logic [1:0] level;
    string name;
    logic [ASID_W-1:0] asid;
    logic [VA_W-1:0] va;
    kind = $urandom_range(0, 3);
    asid = ($urandom_range(0, 1) == 0) ? satp.asid : asids[$urandom_range(0, 3)];
    va = pick_va();
    sfence = '0;
    sfence.valid = 1'b1;
    cov_sfence[kind]++;
    case (kind)
      0: gen_all++;
      1: begin
        sfence.asid_valid = 1'b1;
        sfence.asid = asid;
        gen_asid[asid] = (gen_asid.exists(asid) ? gen_asid[asid] : 0) + 1;
      end
      2: begin
        sfence.va_valid = 1'b1;
        sfence.va = va;
        name = leaf_name(satp.mode, satp.asid, va[VA_W-1:PAGE_OFF_W], level);
        leaf_version[name] = (leaf_version.exists(name) ? leaf_version[name] : 0) + 1;
      end
      default: begin
        sfence.va_valid = 1'b1;
        sfence.va = va;
        sfence.asid_valid = 1'b1;
        sfence.asid = satp.asid;
        // With an ASID the fence leaves global pages, so only private ones move.
        if (!va[VA_W-1]) begin
          name = leaf_name(satp.mode, satp.asid, va[VA_W-1:PAGE_OFF_W], level);
          leaf_version[name] = (leaf_version.exists(name) ? leaf_version[name] : 0) + 1;
        end
      end
    endcase
  endtask

  // Whether the fence just issued keeps the known translation cached
  // The record of a faulting walk is cleared by every fence.
  function automatic logic fence_keeps_known();
    logic [VPN_W-1:0] care;
    logic va_hit;
    if (known_fault) return 1'b0;
    care   = ~level_mask(known_level);
    va_hit = ((sfence.va[VA_W-1:PAGE_OFF_W] ^ known_vpn) & care) == '0;
    if (sfence.asid_valid && (known_global || (sfence.asid != known_asid))) return 1'b1;
    return sfence.va_valid && !va_hit;
  endfunction

  // ---------------------------------------------------------------------------
  // MAIN LOOP
  // ---------------------------------------------------------------------------
  int unsigned n_cycles;

  initial begin
    if (!$value$plusargs("cycles=%d", n_cycles)) n_cycles = 40000;
    seed_key = {$urandom, $urandom};
    asids[0] = 16'h0001;
    asids[1] = 16'h0002;
    asids[2] = 16'h8003;
    asids[3] = 16'h0000;
    for (int i = 0; i < POOL; i++) begin
      logic [VA_W-1:0] raw;
      raw = VA_W'({$urandom, $urandom}) & ~VA_W'(32'hFFFF_FFFF);
      pool48[i] = raw;
      pool39[i] = {{9{raw[38]}}, raw[38:0]};
    end
    errors = 0;
    cycles = 0;
    rst_n = 1'b0;
    priv = PRIV_M;
    satp = '0;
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
    known_valid = 1'b0;
    dm_exp = '0;
    pf_exp = '0;
    prev_walk_idle = 1'b1;
    prev_sfence = 1'b0;
    cur_va = '0;
    cur_hi = 1'b0;
    stuck = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (n_cycles) begin
      @(negedge clk);
      cycles++;
      step();
    end
    @(negedge clk);
    finish_test();
  end

  task automatic step();
    logic walk_started;
    logic lookups_allowed;

    // Observe the cycle's outputs
    check_rsp("dm", dm_exp, dm_rsp);
    check_rsp("pf", pf_exp, pf_rsp);
    count_rsp(dm_exp, dm_rsp);
    if (dm_exp.valid && dm_rsp.miss) cov_miss++;
    if (pf_exp.valid && pf_rsp.hit) cov_pf_hit++;
    if (pf_exp.valid && pf_rsp.miss) cov_pf_miss++;
    if (walk_busy != ((w_state != W_IDLE) || walk_req_valid)) begin
      fail($sformatf("walk_busy %0b, walker model state %0d", walk_busy, w_state));
    end

    // A new walk follows a demand miss of the previous cycle, and every such
    // miss starts one when no walk is outstanding.
    walk_started = walk_req_valid && (w_state == W_IDLE);
    if (walk_started) begin
      cov_walks++;
      if (!(dm_exp.valid && dm_rsp.miss)) fail("walk without a demand miss");
      else if (walk_req.vpn != dm_exp.va[VA_W-1:PAGE_OFF_W]) fail("walk for another VPN");
      if ((walk_req.asid != satp.asid) || (walk_req.mode != satp.mode)
          || (walk_req.root_ppn != satp.ppn)) begin
        fail("walk request context differs from the lookup's");
      end
      w_state = W_REQ;
      w_req = walk_req;
      w_discard = 1'b0;
      if (known_fault) known_valid = 1'b0;
    end else if (dm_exp.valid && dm_rsp.miss && prev_walk_idle && !prev_sfence) begin
      fail("demand miss with the walker idle started no walk");
    end
    if ((w_state == W_REQ) && !walk_req_valid) fail("walk request withdrawn");
    if ((w_state == W_REQ) && (walk_req != w_req)) fail("walk request changed while waiting");

    // Responses of the previous cycle were applied at the last edge.
    if (walk_rsp_valid) begin
      if (!w_discard && (satp.mode == w_req.mode)) begin
        known_valid = 1'b1;
        known_fault = walk_rsp.access_fault || walk_rsp.page_fault || !walk_rsp.a
                   || ((walk_rsp.ppn & level_mask(walk_rsp.level)) != '0) || !walk_rsp.x ||
            ((priv == PRIV_U) != walk_rsp.u);
        known_vpn = w_req.vpn;
        known_asid = w_req.asid;
        known_mode = w_req.mode;
        known_level = walk_rsp.level;
        known_global = walk_rsp.g;
        // A redirect in the response cycle keeps the fault from being recorded.
        if (known_fault && flush_all) known_valid = 1'b0;
      end else begin
        cov_discard++;
      end
      walk_rsp_valid = 1'b0;
      walk_rsp = '0;
    end

    // Requester: move on after a hit, never wait for ever on a miss
    if (dm_exp.valid && dm_rsp.hit) begin
      stuck = 0;
      if ($urandom_range(0, 2) != 0) begin
        cur_va = pick_va();
        cur_hi = $urandom_range(0, 29) == 0;
      end
    end else if (stuck > STUCK_LIMIT) begin
      fail($sformatf("demand lookup of %h made no progress", cur_va));
      stuck = 0;
    end else begin
      stuck++;
    end

    // Context, fences and page-table changes for this cycle. Each comes with a
    // backend redirect, which also arrives alone.
    sfence = '0;
    flush_all = $urandom_range(0, 79) == 0;
    if ($urandom_range(0, 149) == 0) begin
      wh_satp_t satp_before;
      flush_all   = 1'b1;
      satp_before = satp;
      change_context();
      if (known_fault || (satp.mode != satp_before.mode)) known_valid = 1'b0;
    end else if ($urandom_range(0, 59) == 0) begin
      flush_all = 1'b1;
      issue_sfence();
      if (known_valid) begin
        if (fence_keeps_known()) begin
          if (known_global && sfence.asid_valid) cov_kept_global++;
        end else begin
          known_valid = 1'b0;
        end
      end
    end
    if (flush_all) begin
      cov_flush++;
      if (known_fault) known_valid = 1'b0;
    end

    // Walker
    walk_req_ready = $urandom_range(0, 2) != 0;
    if ((w_state != W_IDLE) && (sfence.valid || (satp.mode != w_req.mode))) w_discard = 1'b1;
    if ((w_state == W_REQ) && walk_req_ready) begin
      leaf_t leaf;
      leaf = ref_leaf(w_req.mode, w_req.asid, w_req.vpn);
      w_rsp_next = '0;
      w_rsp_next.ppn = leaf.ppn;
      w_rsp_next.level = leaf.level;
      w_rsp_next.d = 1'b1;
      w_rsp_next.a = leaf.a;
      w_rsp_next.g = leaf.g;
      w_rsp_next.u = leaf.u;
      w_rsp_next.x = leaf.x;
      w_rsp_next.r = 1'b1;
      w_rsp_next.page_fault = leaf.page_fault;
      w_rsp_next.access_fault = leaf.access_fault;
      if (leaf.page_fault || leaf.access_fault) begin
        w_rsp_next.ppn = PPN_W'({$urandom, $urandom});
        w_rsp_next.a   = 1'($urandom);
      end
      w_delay = $urandom_range(1, 10);
      w_state = W_WAIT;
    end else if (w_state == W_WAIT) begin
      w_delay--;
      if (w_delay == 0) begin
        walk_rsp_valid = 1'b1;
        walk_rsp = w_rsp_next;
        w_state = W_IDLE;
      end
    end
    prev_walk_idle = (w_state == W_IDLE) && !walk_rsp_valid;
    prev_sfence = sfence.valid;

    // Lookups: none in a fence cycle, whose lookups the front end flushes
    lookups_allowed = !sfence.valid;
    dm_exp = '0;
    pf_exp = '0;
    dm_req_valid = 1'b0;
    pf_req_valid = 1'b0;
    if (lookups_allowed && ($urandom_range(0, 9) < 7)) begin
      if ($urandom_range(0, 39) == 0) begin
        cur_va = pick_va();
        cur_hi = $urandom_range(0, 19) == 0;
      end
      dm_req_valid = 1'b1;
      dm_req_va = cur_va;
      dm_req_hi_fault = cur_hi;
      dm_exp = expect_lookup(cur_va, cur_hi);
      if (known_valid && dm_exp.may_miss && (cur_va[VA_W-1:PAGE_OFF_W] == known_vpn)
          && (satp.asid == known_asid) && (satp.mode == known_mode)) begin
        dm_exp.must_hit = 1'b1;
        cov_must_hit++;
      end
    end
    if (lookups_allowed && ($urandom_range(0, 9) < 4)) begin
      pf_req_valid = 1'b1;
      pf_req_va = pick_va();
      pf_exp = expect_lookup(pf_req_va, 1'b0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // END OF TEST
  // ---------------------------------------------------------------------------
  task automatic require(input string what, input int unsigned count);
    $display("  %s: %0d", what, count);
    if (count == 0) fail($sformatf("never exercised: %s", what));
  endtask

  task automatic finish_test();
    $display("ITLB test, %0d entries, %0d cycles", CFG.itlb_entries, cycles);
    require("hit 4 KB", cov_level_hit[0]);
    require("hit 2 MB", cov_level_hit[1]);
    require("hit 1 GB", cov_level_hit[2]);
    require("hit 512 GB", cov_level_hit[3]);
    require("bare hit", cov_bare);
    require("bare access fault", cov_bare_fault);
    require("high-bit page fault", cov_hi_fault);
    require("non-canonical page fault", cov_noncanon);
    require("permission fault", cov_perm_fault);
    require("walk page fault", cov_walk_pf);
    require("walk access fault", cov_walk_af);
    require("demand miss", cov_miss);
    require("prefetch hit", cov_pf_hit);
    require("prefetch miss", cov_pf_miss);
    require("walks", cov_walks);
    require("discarded walk", cov_discard);
    require("sfence all", cov_sfence[0]);
    require("sfence asid", cov_sfence[1]);
    require("sfence va", cov_sfence[2]);
    require("sfence va asid", cov_sfence[3]);
    require("global kept by asid fence", cov_kept_global);
    require("lookup after its walk", cov_must_hit);
    require("backend redirect", cov_flush);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed (%0d errors)", errors);
    $finish;
  endtask

endmodule
