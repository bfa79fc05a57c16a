// Micro-op cache lookup: block take, lookup offset, translation and tag compare (U0 and U1).
module wh_uop_cache_lookup
  import wh_pkg::*;
  import wh_uop_cache_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    localparam int unsigned WAYS = CFG.uc_ways,
    localparam int unsigned SET_W = $clog2(CFG.uc_sets),
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned TAG_W = PA_W - SET_W - 1
) (
    input logic clk,
    input logic rst_n,
    input wh_flush_t flush,
    input logic redirect_valid,  // early redirect: the next block starts at offset 0
    input wh_ftq_ptr_t redirect_next_ptr,
    input logic uc_en,
    input logic parity_en,

    // Path switching
    input uc_mode_e mode,
    input logic probe_first,
    input logic issue_ok,  // the micro-op path may start a lookup
    output logic lookup,  // a lookup enters U1
    output logic [BLOCK_OFF_W-1:0] take_len,  // length of the block at the fetch port

    // FTQ fetch port and the I-cache path
    input logic fetch_valid,
    output logic fetch_ready,
    input wh_ftq_ptr_t fetch_ptr,
    input wh_block_t fetch_block,
    output logic ic_fetch_valid,
    input logic ic_fetch_ready,

    // BPU override
    input logic ovr_valid,
    input wh_ftq_ptr_t ovr_ptr,
    input wh_block_t ovr_block,

    // ITLB
    output logic itlb_own,
    output logic itlb_req_valid,
    output logic [VA_W-1:0] itlb_req_va,
    output logic itlb_req_hi_fault,
    /* verilator lint_off UNUSEDSIGNAL */  // the fault cause matters to the I-cache path only
    input wh_xlate_t itlb_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Tag array
    output logic tag_re,
    output logic [SET_W-1:0] tag_set,
    input logic [WAYS-1:0] tag_set_valid,
    input logic [WAYS-1:0][TAG_W-1:0] tag_rd,
    input logic [WAYS-1:0] tag_perr,
    input logic line_written,
    input logic [SET_W-1:0] line_set,
    input logic [WAY_W-1:0] line_way,

    // Data read of the hit way
    output logic data_re,
    output logic [WAYS-1:0] data_way_re,  // ways whose data RAMs read
    output logic [WAYS-1:0][SET_W-1:0] data_set,  // one copy per way
    output logic [WAY_W-1:0] data_way,

    // Tag parity clear
    output logic tperr_clr_valid,
    output logic [SET_W-1:0] tperr_clr_set,
    output logic [WAYS-1:0] tperr_clr_ways,

    // Block translations for the build
    output logic info_valid,
    output wh_ftq_ptr_t info_ptr,
    output logic [PPN_W-1:0] info_ppn,
    output logic info_ok,
    output logic info_hit,
    output logic [BLOCK_OFF_W-1:0] info_len,

    // First-instruction table, written from the build
    input logic first_valid,
    input logic [NEXT_IDX_W+NEXT_TAG_W:1] first_idx,
    input logic first_in,

    // Next-position table, written at every hit
    input logic next_wr,
    input logic [NEXT_IDX_W-1:0] next_wr_idx,
    input logic [NEXT_TAG_W-1:0] next_wr_tag,
    input uc_off_t next_wr_adv,

    // U1 result
    output logic u1_valid,
    output logic u1_kill,
    output wh_ftq_ptr_t u1_ptr,
    output wh_block_t u1_block,
    output logic [BLOCK_OFF_W-1:0] u1_off,
    output logic [VA_W-1:0] u1_va,
    output logic [PA_W-1:0] u1_pa,
    output logic u1_hit,
    output logic u1_tperr,
    output logic [WAY_W-1:0] u1_way,
    output logic u1_probe,
    output logic u1_resync,
    output logic u1_uc
);

  localparam int unsigned NEXT_N = 1 << NEXT_IDX_W;

  // U1 registers
  logic u1_valid_q;
  wh_ftq_ptr_t u1_ptr_q;
  wh_block_t u1_block_q;
  uc_off_t u1_off_q;
  logic [VA_W-1:0] u1_va_q;
  logic [WAYS-1:0] u1_vsnap_q;
  logic u1_probe_q;
  logic u1_resync_q;
  logic u1_uc_q;
  logic u1_may_stay_q;  // looked up in micro-op mode

  // ---------------------------------------------------------------------------
  // LOOKUP OFFSET
  // ---------------------------------------------------------------------------
  // Zero unless a flush, a skipped block or the next-position table set it
  wh_ftq_ptr_t off_ptr_q;
  uc_off_t off_q;
  logic resync_q;

  // A block that needs a second line is taken at its first lookup and held
  // here, and U0 looks it up again from the U1 copy.
  logic hold_q;
  uc_off_t hold_off_q;
  logic hold;
  uc_off_t hold_off;
  logic hold_done;

  // Offset of the next block, learned in U1 and passed on in the same cycle
  logic next_fwd;
  wh_ftq_ptr_t next_fwd_ptr;
  uc_off_t next_fwd_off;

  wh_ftq_ptr_t u0_ptr;
  uc_off_t u0_off;
  wh_block_t u0_block;
  logic u0_skip;
  logic [VA_W-1:0] u0_va;
  logic u0_go;
  logic u0_take;

  // Straight code in mixed lengths starts half its blocks 2 bytes in. The
  // offset is known from the block before when that block was looked up;
  // otherwise it comes from what the I-cache path saw at this address.
  logic [NEXT_N-1:0] first_in_q;
  logic [NEXT_TAG_W-1:0] first_tag_q[NEXT_N];
  logic [NEXT_IDX_W-1:0] port_first_idx;
  logic port_first_in;
  uc_off_t port_off;

  assign port_first_idx = fetch_block.start[1+:NEXT_IDX_W];
  assign port_first_in = first_in_q[port_first_idx] &&
      first_tag_q[port_first_idx] == fetch_block.start[1+NEXT_IDX_W+:NEXT_TAG_W];

  always_comb begin
    if (next_fwd && fetch_ptr == next_fwd_ptr) begin
      port_off = next_fwd_off;
    end else if (fetch_ptr == off_ptr_q) begin
      port_off = off_q;
    end else begin
      port_off = port_first_in ? uc_off_t'(2) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_in_q <= '0;
    end else if (first_valid) begin
      first_in_q[first_idx[NEXT_IDX_W:1]] <= first_in;
    end
  end

  always_ff @(posedge clk) begin
    if (first_valid) begin
      first_tag_q[first_idx[NEXT_IDX_W:1]] <= first_idx[NEXT_IDX_W+NEXT_TAG_W:NEXT_IDX_W+1];
    end
  end

  // ---------------------------------------------------------------------------
  // U0: TAKE A BLOCK, ITLB LOOKUP, TAG READ
  // ---------------------------------------------------------------------------
  assign u0_ptr = hold ? u1_ptr : fetch_ptr;
  assign u0_off = hold ? hold_off : port_off;
  always_comb begin
    if (hold) begin
      u0_block = u1_block;
    end else if (ovr_valid && ovr_ptr == fetch_ptr) begin
      u0_block = ovr_block;
    end else begin
      u0_block = fetch_block;
    end
  end
  assign u0_skip = u0_off >= {1'b0, u0_block.len};

  // The offset wraps inside the page.
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    logic [VA_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    sum   = uc_add(VA_W'(u0_block.start[PAGE_OFF_W-1:0]), VA_W'(u0_off), 1'b0);
    u0_va = {u0_block.start[VA_W-1:PAGE_OFF_W], sum[PAGE_OFF_W-1:0]};
  end
  assign take_len = u0_block.len;

  always_comb begin
    unique case (mode)
      MODE_UC: begin
        fetch_ready = issue_ok && uc_en && !hold;
        ic_fetch_valid = 1'b0;
      end
      MODE_HANDOVER: begin
        fetch_ready = 1'b0;
        ic_fetch_valid = 1'b0;
      end
      default: begin
        fetch_ready = ic_fetch_ready;
        ic_fetch_valid = fetch_valid;
      end
    endcase
  end

  assign u0_go = (mode == MODE_UC) ? (fetch_valid || hold) && issue_ok && uc_en :
      fetch_valid && fetch_ready;
  assign u0_take = u0_go && !uc_killed(flush, u0_ptr);
  assign lookup = u0_take && !u0_skip;

  // The ITLB is asked for every block taken in micro-op mode, also for one
  // that is skipped, and with the block's start. Only the page matters, and
  // the lookup offset and the override come too late for the port. An
  // override keeps the block's start.
  assign itlb_own = mode == MODE_UC;
  assign itlb_req_valid = u0_go;
  assign itlb_req_va = hold ? u1_block_q.start : fetch_block.start;
  assign itlb_req_hi_fault = hold ? u1_block_q.hi_fault : fetch_block.hi_fault;

  assign tag_re = fetch_valid || hold;
  assign tag_set = u0_va[LINE_OFF_W+:SET_W];

  // A way written in the cycle of its tag read returns the old tag, while its
  // data read in U1 returns the new line, so that way is left out of the
  // lookup. The other ways of the set read as usual.
  logic [WAYS-1:0] u0_written;
  assign u0_written = (line_written && line_set == tag_set) ? WAYS'(1) << line_way : '0;

  // ---------------------------------------------------------------------------
  // U1: TAG COMPARE
  // ---------------------------------------------------------------------------
  logic u1_xl_ok;
  logic [WAYS-1:0] u1_match;
  logic u1_multi;  // two or more ways match
  logic [WAYS-1:0] u1_tperr_way;
  logic [TAG_W-1:0] u1_key;

  assign u1_key = {u1_pa[PA_W-1:LINE_OFF_W+SET_W], u1_pa[LINE_OFF_W-1:1]};

  assign u1_block = (ovr_valid && ovr_ptr == u1_ptr_q) ? ovr_block : u1_block_q;
  assign u1_kill = uc_killed(flush, u1_ptr_q);
  assign u1_xl_ok = itlb_rsp.hit && !itlb_rsp.miss && !itlb_rsp.fault && !u1_block_q.hi_fault;
  assign u1_pa = {itlb_rsp.pa[PA_W-1:PAGE_OFF_W], u1_va_q[PAGE_OFF_W-1:0]};

  always_comb begin
    u1_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      u1_match[w] = u1_vsnap_q[w] && tag_rd[w] == u1_key;
      u1_tperr_way[w] = parity_en && u1_vsnap_q[w] && tag_perr[w];
      if (u1_match[w]) begin
        u1_way = WAY_W'(w);
      end
    end
  end

  // Installs never place a line in two ways, so two matches mean an even
  // number of flips in one tag, which parity cannot see. Neither way is
  // trusted: the lookup misses and both are dropped as a tag parity error.
  assign u1_multi = u1_xl_ok && (u1_match & (u1_match - WAYS'(1))) != '0;
  assign u1_hit = u1_xl_ok && (u1_match != '0) && !u1_multi && (u1_tperr_way == '0);
  assign u1_tperr = (u1_tperr_way != '0) || u1_multi;

  assign u1_valid = u1_valid_q;
  assign u1_ptr = u1_ptr_q;
  assign u1_off = u1_off_q[BLOCK_OFF_W-1:0];
  assign u1_va = u1_va_q;
  assign u1_probe = u1_probe_q;
  assign u1_resync = u1_resync_q;
  assign u1_uc = u1_uc_q;

  // Each way's data RAM takes its read address from a register of its own,
  // loaded only when the way is valid in the lookup's snapshot, because only
  // such a way can hit. A shared register would drive the address pins of
  // every data macro and the valid-bit decode through one unbuffered net.
  logic [WAYS-1:0][SET_W-1:0] u1_data_set_q;

  always_ff @(posedge clk) begin
    for (int w = 0; w < WAYS; w++) begin
      if (lookup && tag_set_valid[w]) begin
        u1_data_set_q[w] <= tag_set;
      end
    end
  end

  // A way's data RAMs read when the way is valid and its tag's offset bits,
  // which lie in the page offset, match the lookup. That needs no
  // translation, so the read enables of the macros stay off the ITLB path,
  // and the hit way is always among the ways read.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      data_way_re[w] = u1_valid_q && u1_vsnap_q[w] &&
          tag_rd[w][LINE_OFF_W-2:0] == u1_va_q[LINE_OFF_W-1:1];
    end
  end

  assign data_re = u1_valid_q && u1_hit;
  assign data_set = u1_data_set_q;
  assign data_way = u1_way;

  // A tag parity error drops every way that shows it, and a double match
  // every matching way.
  assign tperr_clr_valid = u1_valid_q && u1_tperr;
  assign tperr_clr_set = u1_va_q[LINE_OFF_W+:SET_W];
  assign tperr_clr_ways = u1_tperr_way | (u1_multi ? u1_match : '0);

  // Block translations for the build, from lookups of blocks that the
  // I-cache path takes. The probe after a redirect is one of them, or a
  // target reached only by redirects would never be built.
  assign info_valid = u1_valid_q && !u1_may_stay_q && !u1_kill;
  assign info_ptr = u1_ptr_q;
  assign info_ppn = itlb_rsp.pa[PA_W-1:PAGE_OFF_W];
  assign info_ok = u1_xl_ok;
  assign info_hit = u1_hit && u1_off_q == '0;
  assign info_len = u1_block.len;

  // ---------------------------------------------------------------------------
  // NEXT POSITION
  // ---------------------------------------------------------------------------
  // Where the lookup after this one starts, learned from earlier hits at the
  // same address. Without it every fall-through block that starts inside an
  // instruction, and every second line of a block, would cost a refetch. It
  // is read in U1 so that the fetch port sees no table on its path.
  logic [NEXT_N-1:0] next_valid_q;
  uc_off_t next_adv_q[NEXT_N];
  logic [NEXT_TAG_W-1:0] next_tag_q[NEXT_N];
  logic [NEXT_IDX_W-1:0] u0_next_idx;
  logic u1_next_valid_q;
  logic [NEXT_TAG_W-1:0] u1_next_tag_q;
  uc_off_t u1_next_adv_q;
  logic u1_next_hit;
  uc_off_t u1_reach;
  logic u1_stay;

  // The entry is read in U0 and its tag compared in U1.
  assign u0_next_idx = u0_va[1+:NEXT_IDX_W];
  assign u1_next_hit = u1_next_valid_q && u1_next_tag_q == u1_va_q[1+NEXT_IDX_W+:NEXT_TAG_W];

  // The U1 copy of the block is taken without an override in this cycle,
  // which comes too late. A block that the override lengthens can then be
  // left a line short, and the restart point check refetches it.
  assign u1_reach = u1_next_hit ? u1_off_q + u1_next_adv_q : {1'b0, u1_block_q.len};
  assign u1_stay = u1_may_stay_q && mode == MODE_UC && u1_reach < {1'b0, u1_block_q.len};

  // The block after a taken one starts at its target, at offset 0. A hit of
  // a fall-through block ends at most 2 bytes past the block, so a reach
  // beyond that was learned for a longer block and is not passed on. A reach
  // short of the block's end, as before an instruction that crosses the page,
  // says nothing of the next block, whose offset then comes from the
  // first-instruction table.
  logic u1_reach_stale;
  assign u1_reach_stale = !u1_block_q.taken &&
      (u1_reach > uc_off_t'(u1_block_q.len) + uc_off_t'(2) ||
       u1_reach < {1'b0, u1_block_q.len});

  assign next_fwd = u1_valid_q && u1_next_hit && !u1_stay && !u1_reach_stale;
  assign next_fwd_ptr = uc_ptr_inc(u1_ptr_q, CFG.ftq_entries);
  assign next_fwd_off = u1_block_q.taken ? '0 : u1_reach - uc_off_t'(u1_block_q.len);

  // A held block that a flush removes is not looked up (see u0_take), and the
  // flush is kept off the port paths.
  assign hold = mode == MODE_UC && ((u1_valid_q && u1_stay) || (hold_q && !u1_valid_q));
  assign hold_off = u1_valid_q ? u1_reach : hold_off_q;

  // An override that ends the held block at or before the held offset leaves
  // nothing for a second line, so the hold ends there. Only the hold register
  // sees it, because the override comes too late for the port. In that cycle
  // U0 skips the block with the override's length.
  assign hold_done = ovr_valid && ovr_ptr == u1_ptr_q && hold_off >= {1'b0, ovr_block.len};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= '0;
    end else if (next_wr) begin
      next_valid_q[next_wr_idx] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (next_wr) begin
      next_adv_q[next_wr_idx] <= next_wr_adv;
      next_tag_q[next_wr_idx] <= next_wr_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_ptr_q <= '0;
      off_q <= '0;
      resync_q <= 1'b0;
      hold_q <= 1'b0;
      hold_off_q <= '0;
    end else if (flush.valid && flush.all) begin
      off_ptr_q <= flush.ptr;
      off_q <= '0;
      resync_q <= 1'b0;
      hold_q <= 1'b0;
    end else if (flush.valid && (flush.src == FL_REFETCH || flush.src == FL_WATCHDOG)) begin
      off_ptr_q <= flush.ptr;
      off_q <= flush.off;
      resync_q <= 1'b1;
      hold_q <= 1'b0;
    end else if (redirect_valid) begin
      // The offset learned at the hit of the redirecting block was for the
      // block that followed it on the old path.
      off_ptr_q <= redirect_next_ptr;
      off_q <= '0;
      resync_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      // A restart point past the end of a skipped block carries into the next
      // block only when the skipped one falls through. After a taken block the
      // next one starts at its target.
      if (u0_take && u0_skip) begin
        off_ptr_q <= uc_ptr_inc(u0_ptr, CFG.ftq_entries);
        off_q <= u0_block.taken ? '0 : u0_off - uc_off_t'(u0_block.len);
      end else if (next_fwd) begin
        off_ptr_q <= next_fwd_ptr;
        off_q <= next_fwd_off;
      end
      if (lookup) begin
        resync_q <= 1'b0;
      end
      hold_q <= hold && !lookup && !u1_kill && !hold_done;
      hold_off_q <= hold_off;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid_q <= 1'b0;
    end else begin
      u1_valid_q <= lookup;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup) begin
      u1_ptr_q <= u0_ptr;
      u1_block_q <= u0_block;
      u1_off_q <= u0_off;
      u1_va_q <= u0_va;
      u1_vsnap_q <= tag_set_valid & ~u0_written;
      u1_probe_q <= mode == MODE_PROBE && probe_first;
      u1_resync_q <= resync_q;
      u1_uc_q <= mode == MODE_UC || mode == MODE_PROBE;
      u1_may_stay_q <= mode == MODE_UC;
      u1_next_valid_q <= next_valid_q[u0_next_idx];
      u1_next_tag_q <= next_tag_q[u0_next_idx];
      u1_next_adv_q <= next_adv_q[u0_next_idx];
    end else if (ovr_valid && ovr_ptr == u1_ptr_q) begin
      u1_block_q <= ovr_block;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_fetch_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_valid && !fetch_ready && !flush.valid && !ovr_valid |=> fetch_valid);
  a_uc_mode_no_ic_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) mode == MODE_UC |-> !ic_fetch_valid);
  a_one_way_hit :
  assert property (@(posedge clk) disable iff (!rst_n) u1_valid_q && u1_hit |-> $onehot(u1_match));
  a_multi_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) u1_valid_q && u1_multi |->
    !u1_hit && !data_re && u1_tperr && tperr_clr_valid && (tperr_clr_ways & u1_match) == u1_match);
  a_hit_way_read :
  assert property (@(posedge clk) disable iff (!rst_n) data_re |-> data_way_re[u1_way]);
  a_hold_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> hold_off < {1'b0, u1_block_q.len});
  a_hold_done_ends_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold_done |=> !hold_q);
  a_hold_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !fetch_ready);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
