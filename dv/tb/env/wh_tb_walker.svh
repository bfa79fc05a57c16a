// Page walker model: page tables as a map from VPN prefix to leaf per ASID,
// with 4 KB, 2 MB and 1 GB leaves and faults planted on chosen pages.
class wh_tb_walker;
  typedef enum int {
    FAULT_NONE,
    FAULT_INVALID,       // walker page fault
    FAULT_ACCESS,        // walker access fault
    FAULT_NO_EXECUTE,
    FAULT_NOT_ACCESSED,
    FAULT_WRONG_USER,
    FAULT_MISALIGNED
  } fault_e;

  typedef struct {
    bit [PPN_W-1:0] ppn;  // first page of the leaf
    int unsigned level;
    bit g;
    bit u;
    fault_e fault;
  } leaf_t;

  typedef struct {
    bit found;
    bit page_fault;
    bit access_fault;
    bit [PA_W-1:0] pa;
  } result_t;

  wh_tb_options options;
  wh_tb_random random;

  // key: {asid, level, VPN >> 9*level}
  leaf_t leaves[bit [63:0]];
  int unsigned asid;  // address space of the last redirect

  // next-cycle outputs
  bit req_ready;
  bit rsp_valid;
  wh_walk_rsp_t rsp;

  bit busy;
  longint unsigned rsp_cycle;
  wh_walk_rsp_t pending;
  int unsigned errors;
  longint unsigned walks;

  function new(wh_tb_options options, wh_tb_random random);
    this.options = options;
    this.random  = random;
    reset();
  endfunction

  function void reset();
    asid = options.asid;
    busy = 0;
    req_ready = 0;
    rsp_valid = 0;
    rsp = '0;
  endfunction

  static function bit [63:0] key(int unsigned asid, int unsigned level, bit [VPN_W-1:0] vpn);
    return {16'(asid), 8'(level), 40'(vpn >> (9 * level))};
  endfunction

  function int unsigned top_level();
    return options.satp_mode == SATP_SV48 ? 3 : 2;
  endfunction

  // Maps the page of va with a leaf of the given level, unless it is mapped.
  function void map(bit [VA_W-1:0] va, int unsigned level);
    map_in(options.asid, va, level, 64'(va) + options.phys_offset());
  endfunction

  // With a second address space nothing is global, and the pages at alt_va
  // hold other code in it.
  function void map_in(int unsigned space, bit [VA_W-1:0] va, int unsigned level,
                       bit [63:0] physical);
    leaf_t leaf;
    bit [VPN_W-1:0] vpn = va[VA_W-1:PAGE_OFF_W];
    bit [63:0] pa;
    if (find_leaf(space, vpn, leaf)) return;
    // a superpage may not cover a page already mapped by a smaller leaf
    for (int unsigned l = level; l > 0; l--) begin
      if (covers_smaller(space, vpn, l)) level = l - 1;
    end
    pa = physical >> PAGE_OFF_W;
    leaf.ppn = PPN_W'((pa >> (9 * level)) << (9 * level));
    leaf.level = level;
    leaf.g = options.alt_pages == 0 && random.percent(20);
    leaf.u = options.priv == PRIV_U;
    leaf.fault = FAULT_NONE;
    leaves[key(space, level, vpn)] = leaf;
  endfunction

  function bit covers_smaller(int unsigned asid, bit [VPN_W-1:0] vpn, int unsigned level);
    bit [VPN_W-1:0] base = (vpn >> (9 * level)) << (9 * level);
    foreach (leaves[k]) begin
      if (k[63:48] == asid && k[47:40] < level) begin
        bit [63:0] first = 64'(k[39:0]) << (9 * k[47:40]);
        if (first >= 64'(base) && first < 64'(base) + (64'(1) << (9 * level))) return 1;
      end
    end
    return 0;
  endfunction

  function bit find_leaf(int unsigned asid, bit [VPN_W-1:0] vpn, output leaf_t leaf);
    for (int level = 0; level <= 3; level++) begin
      bit [63:0] k = key(asid, level, vpn);
      if (leaves.exists(k)) begin
        leaf = leaves[k];
        return 1;
      end
    end
    return 0;
  endfunction

  function bit set_fault(bit [VA_W-1:0] va, fault_e fault);
    leaf_t leaf;
    bit [VPN_W-1:0] vpn = va[VA_W-1:PAGE_OFF_W];
    if (!find_leaf(options.asid, vpn, leaf)) return 0;
    if (fault == FAULT_MISALIGNED && leaf.level == 0) fault = FAULT_NO_EXECUTE;
    leaf.fault = fault;
    leaves[key(options.asid, leaf.level, vpn)] = leaf;
    return 1;
  endfunction

  function fault_e fault_of(bit [VA_W-1:0] va);
    leaf_t leaf;
    if (!find_leaf(options.asid, va[VA_W-1:PAGE_OFF_W], leaf)) return FAULT_INVALID;
    return leaf.fault;
  endfunction

  function void clear_fault(bit [VA_W-1:0] va);
    void'(set_fault(va, FAULT_NONE));
  endfunction

  // Translation of one address as the front end must see it.
  function result_t translate(bit [63:0] va);
    result_t result;
    leaf_t leaf;
    bit [63:0] page_mask;
    result = '{default: 0};
    result.found = 1;
    if (!options.translated()) begin
      result.pa = PA_W'(va);
      return result;
    end
    if (!find_leaf(asid, va[VA_W-1:PAGE_OFF_W], leaf) || leaf.fault == FAULT_INVALID) begin
      result.page_fault = 1;
      return result;
    end
    case (leaf.fault)
      FAULT_ACCESS: result.access_fault = 1;
      FAULT_NONE: ;
      default: result.page_fault = 1;
    endcase
    page_mask = (64'(1) << (PAGE_OFF_W + 9 * leaf.level)) - 1;
    result.pa = PA_W'(((64'(leaf.ppn) << PAGE_OFF_W) & ~page_mask) | (va & page_mask));
    return result;
  endfunction

  function wh_walk_rsp_t respond(wh_walk_req_t request);
    wh_walk_rsp_t response;
    leaf_t leaf;
    response = '0;
    if (request.mode != options.satp_mode || request.asid != ASID_W'(asid)
        || request.root_ppn != options.satp().ppn) begin
      $error("walker: request mode %0d asid %0d root %h does not match satp", request.mode,
             request.asid, request.root_ppn);
      errors++;
    end
    if (!find_leaf(int'(request.asid), request.vpn, leaf) || leaf.fault == FAULT_INVALID) begin
      response.page_fault = 1;
      return response;
    end
    response.ppn = leaf.ppn;
    response.level = 2'(leaf.level);
    response.d = 1;
    response.a = 1;
    response.g = leaf.g;
    response.u = leaf.u;
    response.x = 1;
    response.w = 0;
    response.r = 1;
    case (leaf.fault)
      FAULT_ACCESS: response.access_fault = 1;
      FAULT_NO_EXECUTE: response.x = 0;
      FAULT_NOT_ACCESSED: response.a = 0;
      FAULT_WRONG_USER: response.u = !leaf.u;
      FAULT_MISALIGNED: response.ppn[0] = 1'b1;
      default: ;
    endcase
    return response;
  endfunction

  function void step(longint unsigned cycle, bit in_reset, bit req_valid, wh_walk_req_t request);
    if (in_reset) begin
      reset();
      return;
    end
    rsp_valid = 0;
    if (req_valid && req_ready) begin
      if (busy) begin
        $error("walker: second request while one is outstanding");
        errors++;
      end
      walks++;
      busy = 1;
      pending = respond(request);
      rsp_cycle = cycle + random.between(options.walk_lat_min, options.walk_lat_max);
    end
    if (busy && cycle + 1 >= rsp_cycle) begin
      rsp_valid = 1;
      rsp = pending;
      busy = 0;
    end
    req_ready = random.percent(options.walk_ready_pct);
  endfunction
endclass
