// Micro-op cache: lookup pipeline, delivery into the micro-op queue and switching between the two paths.
module wh_uop_cache
  import wh_pkg::*;
  import wh_uop_cache_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter int unsigned IN_W = CFG.decode_w,
    parameter type uop_t = wh_uop_t,
    localparam int unsigned DELIVER_W = CFG.deliver_w
) (
    input logic clk,
    input logic rst_n,
    input wh_flush_t flush,
    input logic fence_i,

    // Settings
    input logic uc_en,
    input logic parity_en,
    input logic [3:0] uc_enter,

    // FTQ fetch port
    input logic fetch_valid,
    output logic fetch_ready,
    input wh_ftq_ptr_t fetch_ptr,
    input wh_block_t fetch_block,

    // Fetch port passed on to the I-cache
    output logic ic_fetch_valid,
    input logic ic_fetch_ready,

    // BPU override
    input logic ovr_valid,
    input wh_ftq_ptr_t ovr_ptr,
    input wh_block_t ovr_block,

    // ITLB demand port, driven from here in micro-op mode
    output logic itlb_own,
    output logic itlb_req_valid,
    output logic [VA_W-1:0] itlb_req_va,
    output logic itlb_req_hi_fault,
    /* verilator lint_off UNUSEDSIGNAL */  // the fault cause matters to the I-cache path only
    input wh_xlate_t itlb_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Micro-ops offered by the I-cache path
    input logic [IN_W-1:0] ic_uop_valid,
    input uop_t ic_uop[IN_W],
    output logic ic_wr_en,  // the I-cache path may write the queue
    output logic ic_drop,  // the I-cache path's output is discarded

    // Micro-op queue
    input logic uq_ready,
    input logic uq_wr_fire,
    input wh_ftq_ptr_t uq_wr_last_ptr,
    input logic [BLOCK_OFF_W:0] uq_wr_last_end,
    output logic [DELIVER_W-1:0] wr_valid,
    output uop_t wr_uop[DELIVER_W],

    // Inclusion
    input wh_ic_inval_t [1:0] ic_inval,

    // Recovery
    output logic refetch_valid,
    output wh_ftq_ptr_t refetch_ptr,
    output logic [BLOCK_OFF_W:0] refetch_off,
    output logic busy,

    // Predecode summary of every block the micro-op path delivers, for training
    output logic pd_valid,
    output wh_ftq_ptr_t pd_ptr,
    output wh_pd_info_t pd,

    output wh_err_t err,
    output logic [3:0] uops_written
);

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned SETS = CFG.uc_sets;
  localparam int unsigned WAYS = CFG.uc_ways;
  localparam int unsigned SLOTS = CFG.uc_line_uops;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned TAG_W = PA_W - SET_W - 1;
  localparam int unsigned DATA_W = $bits(uc_head_t) + SLOTS * $bits(uc_slot_t);
  localparam int unsigned CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned FTQ_ENTRIES = CFG.ftq_entries;
  localparam int unsigned HIT_CNT_W = 4;
  localparam int unsigned NEXT_IDX_W = 8;  // position tables, indexed by VA[8:1]
  localparam int unsigned NEXT_N = 1 << NEXT_IDX_W;
  localparam int unsigned NEXT_TAG_W = 6;  // and tagged with VA[14:9]

  typedef logic [BLOCK_OFF_W:0] off_t;

  typedef enum logic [1:0] {
    M_IC = 2'd0,         // blocks go to the I-cache path, lookups count hits
    M_PROBE = 2'd1,      // after a backend redirect, blocks go to both paths
    M_HANDOVER = 2'd2,   // the probe hit; refetch at the restart point
    M_UC = 2'd3          // blocks go to the micro-op path
  } mode_e;

  if (SLOTS > (1 << (SLOT_CNT_W - 1)) || SLOTS < 2) begin : gen_slot_check
    $error("wh_uop_cache: line size out of range");
  end
  if (LINE_OFF_W + SET_W > PAGE_OFF_W) begin : gen_index_check
    $error("wh_uop_cache: set index must lie in the page offset");
  end

  function automatic wh_ftq_ptr_t ptr_inc(wh_ftq_ptr_t p);
    wh_ftq_ptr_t n;
    if (32'(p[FTQ_IDX_W-1:0]) == FTQ_ENTRIES - 1) begin
      n = {~p[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    end else begin
      n = {p[FTQ_IDX_W], p[FTQ_IDX_W-1:0] + FTQ_IDX_W'(1)};
    end
    return n;
  endfunction

  function automatic logic killed(logic valid, logic all, wh_ftq_ptr_t first, wh_ftq_ptr_t ptr);
    return valid && (all || !ftq_older(ptr, first));
  endfunction

  // ---------------------------------------------------------------------------
  // MODE AND RESTART POINT
  // ---------------------------------------------------------------------------
  mode_e mode_q;
  logic probe_first_q;  // the next lookup is the probe
  logic [HIT_CNT_W-1:0] hits_q;

  // Restart point as recovery tracks it, plus the block length when the
  // micro-op path wrote last, so that the next block's offset can be checked.
  wh_ftq_ptr_t exp_ptr_q;
  off_t exp_end_q;
  logic exp_fresh_q;  // set by a flush, nothing written since
  logic exp_len_ok_q;
  logic [BLOCK_OFF_W-1:0] exp_len_q;
  logic need_rewind_q;

  // Offset of the next lookup: zero unless a flush or a skipped block set it
  wh_ftq_ptr_t off_ptr_q;
  off_t off_q;
  logic resync_q;

  logic flush_backend;
  logic flush_rewind;
  assign flush_backend = flush.valid && flush.all;
  assign flush_rewind = flush.valid && (flush.src == FL_REFETCH || flush.src == FL_WATCHDOG);

  // ---------------------------------------------------------------------------
  // ARRAYS AND BUILD
  // ---------------------------------------------------------------------------
  logic tag_re;
  logic [SET_W-1:0] tag_set;
  logic [WAYS-1:0] tag_set_valid;
  logic [WAYS-1:0][TAG_W-1:0] tag_rd;
  logic [WAYS-1:0] tag_perr_raw;
  logic data_re;
  logic [SET_W-1:0] data_set;
  logic [WAY_W-1:0] data_way;
  logic [DATA_W-1:0] data_rd;
  logic [SET_W-1:0] chk_set;
  logic [WAYS-1:0] chk_valid;
  logic line_valid;
  logic [SET_W-1:0] line_set;
  logic [TAG_W-1:0] line_tag;
  logic [DATA_W-1:0] line_data;
  logic line_written;
  logic [3:0] clr_set_valid;
  logic [3:0][SET_W-1:0] clr_set;
  logic [1:0] clr_ways_valid;
  logic [1:0][SET_W-1:0] clr_ways_set;
  logic [1:0][WAYS-1:0] clr_ways;
  logic [BLOCK_OFF_W-1:0] ic_last_len;
  logic ic_last_len_ok;
  logic first_valid;
  logic [NEXT_IDX_W+NEXT_TAG_W:1] first_idx;
  logic first_in;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      clr_set_valid[2*i] = ic_inval[i].valid;
      clr_set_valid[2*i+1] = ic_inval[i].valid;
      clr_set[2*i] = ic_inval[i].set[SET_W-1:0];
      clr_set[2*i+1] = ic_inval[i].set[SET_W-1:0] - SET_W'(1);
    end
  end

  wh_uop_cache_array #(
      .SETS(SETS),
      .WAYS(WAYS),
      .TAG_W(TAG_W),
      .DATA_W(DATA_W)
  ) u_array (
      .clk(clk),
      .rst_n(rst_n),
      .tag_re(tag_re),
      .tag_set(tag_set),
      .tag_set_valid(tag_set_valid),
      .tag_rd(tag_rd),
      .tag_perr(tag_perr_raw),
      .data_re(data_re),
      .data_set(data_set),
      .data_way(data_way),
      .data_rd(data_rd),
      .chk_set(chk_set),
      .chk_valid(chk_valid),
      .wr_valid(line_valid),
      .wr_set(line_set),
      .wr_tag(line_tag),
      .wr_data(line_data),
      .wr_done(line_written),
      .clr_all(fence_i),
      .clr_set_valid(clr_set_valid),
      .clr_set(clr_set),
      .clr_ways_valid(clr_ways_valid),
      .clr_ways_set(clr_ways_set),
      .clr_ways(clr_ways)
  );

  logic info_valid;
  wh_ftq_ptr_t info_ptr;
  logic [PPN_W-1:0] info_ppn;
  logic info_ok;
  logic info_hit;
  logic [BLOCK_OFF_W-1:0] info_len;
  logic [IN_W-1:0] build_valid;

  assign build_valid = ic_uop_valid & {IN_W{ic_wr_en && uq_ready}};

  wh_uop_cache_build #(
      .CFG  (CFG),
      .IN_W (IN_W),
      .uop_t(uop_t)
  ) u_build (
      .clk(clk),
      .rst_n(rst_n),
      .en(uc_en),
      .flush(flush),
      .ic_inval(ic_inval),
      .info_valid(info_valid),
      .info_ptr(info_ptr),
      .info_ppn(info_ppn),
      .info_ok(info_ok),
      .info_hit(info_hit),
      .info_len(info_len),
      .in_valid(build_valid),
      .in_uop(ic_uop),
      .line_valid(line_valid),
      .line_set(line_set),
      .line_tag(line_tag),
      .line_data(line_data),
      .wr_last_len(ic_last_len),
      .wr_last_len_ok(ic_last_len_ok),
      .first_valid(first_valid),
      .first_idx(first_idx),
      .first_in(first_in)
  );

  // ---------------------------------------------------------------------------
  // U0: TAKE A BLOCK, ITLB LOOKUP, TAG READ
  // ---------------------------------------------------------------------------
  logic u1_valid_q;
  logic u2_valid_q;
  logic u3_valid_q;
  logic [5:0] wait_q;
  logic u3_waits;
  logic req_valid;
  logic issue_ok;
  off_t u0_off;
  wh_block_t u0_block;
  logic u0_skip;
  logic [VA_W-1:0] u0_va;
  logic u0_fire;
  logic u0_go;
  logic u0_take;
  logic u0_lookup;
  logic u0_stay;
  off_t u0_next_off;
  logic u3_blocked;

  // Straight code in mixed lengths starts half its blocks 2 bytes in. The
  // offset is known from the block before when that block was looked up;
  // otherwise it comes from what the I-cache path saw at this address.
  logic [NEXT_N-1:0] first_in_q;
  logic [NEXT_TAG_W-1:0] first_tag_q[NEXT_N];
  logic [NEXT_IDX_W-1:0] u0_first_idx;
  logic u0_first_in;

  assign u0_first_idx = fetch_block.start[1+:NEXT_IDX_W];
  assign u0_first_in = first_in_q[u0_first_idx] &&
      first_tag_q[u0_first_idx] == fetch_block.start[1+NEXT_IDX_W+:NEXT_TAG_W];
  assign u0_off = (fetch_ptr == off_ptr_q) ? off_q : (u0_first_in ? off_t'(2) : '0);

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
  assign u0_block = (ovr_valid && ovr_ptr == fetch_ptr) ? ovr_block : fetch_block;
  assign u0_skip = u0_off >= {1'b0, u0_block.len};
  assign u0_va = {
    u0_block.start[VA_W-1:PAGE_OFF_W],
    u0_block.start[PAGE_OFF_W-1:0] + PAGE_OFF_W'(u0_off)
  };

  // Where the lookup after this one starts, learned from earlier hits at the
  // same address. Without it every fall-through block that starts inside an
  // instruction, and every second line of a block, would cost a refetch.
  logic [NEXT_N-1:0] next_valid_q;
  off_t next_adv_q[NEXT_N];
  logic [NEXT_TAG_W-1:0] next_tag_q[NEXT_N];
  logic [NEXT_IDX_W-1:0] u0_next_idx;
  logic u0_next_hit;
  off_t u0_adv;

  assign u0_next_idx = u0_va[1+:NEXT_IDX_W];
  assign u0_next_hit = next_valid_q[u0_next_idx] &&
      next_tag_q[u0_next_idx] == u0_va[1+NEXT_IDX_W+:NEXT_TAG_W];
  assign u0_adv = u0_next_hit ? next_adv_q[u0_next_idx] :
      off_t'(u0_block.len) - u0_off;

  always_comb begin
    off_t reach;
    reach = u0_off + u0_adv;
    u0_stay = mode_q == M_UC && reach < {1'b0, u0_block.len} && !u0_skip;
    u0_next_off = u0_stay ? reach : reach - off_t'(u0_block.len);
    if (reach < {1'b0, u0_block.len}) begin
      u0_next_off = u0_stay ? reach : '0;
    end
  end

  // The small build delivers a line over two cycles, so it looks up one block
  // at a time rather than lose lookups behind a busy write stage.
  // Nothing is looked up for the micro-op path while the I-cache path still
  // owes older blocks, so that no lookup waits in U3 and is lost behind it.
  logic ic_busy_q;

  if (DELIVER_W >= SLOTS) begin : gen_issue_full
    assign issue_ok = !u3_blocked && !need_rewind_q && !req_valid && !ic_busy_q;
  end else begin : gen_issue_one
    assign issue_ok = !u1_valid_q && !u2_valid_q && !u3_valid_q && !need_rewind_q && !req_valid &&
        !ic_busy_q;
    logic unused_blocked;
    assign unused_blocked = u3_blocked;
  end

  always_comb begin
    unique case (mode_q)
      M_UC: begin
        fetch_ready = issue_ok && uc_en && !u0_stay;
        ic_fetch_valid = 1'b0;
      end
      M_HANDOVER: begin
        fetch_ready = 1'b0;
        ic_fetch_valid = 1'b0;
      end
      default: begin
        fetch_ready = ic_fetch_ready;
        ic_fetch_valid = fetch_valid;
      end
    endcase
  end

  // A second line of the same block is looked up without taking the block.
  assign u0_fire = fetch_valid && fetch_ready;
  assign u0_go = (mode_q == M_UC) ? fetch_valid && issue_ok && uc_en : u0_fire;
  assign u0_take = u0_go && !killed(flush.valid, flush.all, flush.ptr, fetch_ptr);
  assign u0_lookup = u0_take && !u0_skip;

  assign itlb_own = mode_q == M_UC;
  assign itlb_req_valid = u0_go && !u0_skip;
  assign itlb_req_va = u0_va;
  assign itlb_req_hi_fault = u0_block.hi_fault;

  assign tag_re = fetch_valid;
  assign tag_set = u0_va[LINE_OFF_W+:SET_W];

  // ---------------------------------------------------------------------------
  // U1: TAG COMPARE
  // ---------------------------------------------------------------------------
  wh_ftq_ptr_t u1_ptr_q;
  wh_block_t u1_block_q;
  logic [BLOCK_OFF_W-1:0] u1_off_q;
  logic [VA_W-1:0] u1_va_q;
  logic [WAYS-1:0] u1_vsnap_q;
  logic u1_conflict_q;
  logic u1_probe_q;
  logic u1_resync_q;
  logic u1_uc_q;
  logic u1_ic_q;  // the I-cache path takes the block too

  wh_block_t u1_block;
  logic u1_kill;
  logic u1_xl_ok;
  logic [PA_W-1:0] u1_pa;
  logic [WAYS-1:0] u1_match;
  logic [WAYS-1:0] u1_tperr;
  logic u1_hit;
  logic [WAY_W-1:0] u1_way;
  logic [VA_W-1:0] u1_exp_delta;
  logic [TAG_W-1:0] u1_key;

  assign u1_key = {u1_pa[PA_W-1:LINE_OFF_W+SET_W], u1_pa[LINE_OFF_W-1:1]};

  assign u1_block = (ovr_valid && ovr_ptr == u1_ptr_q) ? ovr_block : u1_block_q;
  assign u1_kill = killed(flush.valid, flush.all, flush.ptr, u1_ptr_q);
  assign u1_xl_ok = itlb_rsp.hit && !itlb_rsp.miss && !itlb_rsp.fault && !u1_block_q.hi_fault;
  assign u1_pa = {itlb_rsp.pa[PA_W-1:PAGE_OFF_W], u1_va_q[PAGE_OFF_W-1:0]};

  always_comb begin
    u1_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      u1_match[w] = u1_vsnap_q[w] && tag_rd[w] == u1_key;
      u1_tperr[w] = parity_en && u1_vsnap_q[w] && tag_perr_raw[w];
      if (u1_match[w]) begin
        u1_way = WAY_W'(w);
      end
    end
  end

  assign u1_hit = u1_xl_ok && (u1_match != '0) && (u1_tperr == '0) && !u1_conflict_q;
  assign u1_exp_delta = u1_block.target - (u1_block.start + VA_W'(u1_block.cfi_off));

  assign data_re = u1_valid_q && u1_hit;
  assign data_set = u1_va_q[LINE_OFF_W+:SET_W];
  assign data_way = u1_way;

  // A tag parity error drops every way that shows it.
  assign clr_ways_valid[0] = u1_valid_q && (u1_tperr != '0);
  assign clr_ways_set[0] = u1_va_q[LINE_OFF_W+:SET_W];
  assign clr_ways[0] = u1_tperr;

  // Block translations for the build, from lookups of blocks that the
  // I-cache path takes. The probe after a redirect is one of them, or a
  // target reached only by redirects would never be built.
  assign info_valid = u1_valid_q && u1_ic_q && !u1_kill;
  assign info_ptr = u1_ptr_q;
  assign info_ppn = itlb_rsp.pa[PA_W-1:PAGE_OFF_W];
  assign info_ok = u1_xl_ok;
  assign info_hit = u1_hit && u1_off_q == '0;
  assign info_len = u1_block.len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid_q <= 1'b0;
    end else begin
      u1_valid_q <= u0_lookup;
    end
  end

  always_ff @(posedge clk) begin
    if (u0_lookup) begin
      u1_ptr_q <= fetch_ptr;
      u1_block_q <= u0_block;
      u1_off_q <= u0_off[BLOCK_OFF_W-1:0];
      u1_va_q <= u0_va;
      u1_vsnap_q <= tag_set_valid;
      u1_conflict_q <= line_written && line_set == tag_set;
      u1_probe_q <= mode_q == M_PROBE && probe_first_q;
      u1_resync_q <= resync_q;
      u1_uc_q <= mode_q == M_UC || mode_q == M_PROBE;
      u1_ic_q <= mode_q != M_UC;
    end else if (ovr_valid && ovr_ptr == u1_ptr_q) begin
      u1_block_q <= ovr_block;
    end
  end

  // ---------------------------------------------------------------------------
  // U2: DATA READ, PARITY, CUT AND PREDICTION CHECK
  // ---------------------------------------------------------------------------
  wh_ftq_ptr_t u2_ptr_q;
  /* verilator lint_off UNUSEDSIGNAL */  // start and fall-through slot are not needed past U1
  wh_block_t u2_block_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BLOCK_OFF_W-1:0] u2_off_q;
  logic [VA_W-1:0] u2_va_q;
  logic [PA_W-1:0] u2_pa_q;
  logic u2_hit_q;
  logic u2_tperr_q;
  logic [WAY_W-1:0] u2_way_q;
  logic [VA_W-1:0] u2_exp_delta_q;
  logic u2_probe_q;
  logic u2_resync_q;
  logic u2_uc_q;

  uc_head_t u2_head;
  uc_slot_t [SLOTS-1:0] u2_slot;
  logic u2_kill;
  logic u2_ovr;
  logic u2_dperr;
  logic u2_cnt_ok;
  logic [SLOTS-1:0] u2_kept;
  logic [SLOTS-1:0] u2_pred;
  logic [SLOTS-1:0] u2_on_slot;
  logic u2_straddle;
  logic u2_bad_jump;
  logic u2_pred_ok;
  logic u2_last_pred;  // the last kept micro-op is the predicted transfer
  logic [CNT_W-1:0] u2_nkeep;
  off_t u2_last_end;
  off_t u2_start[SLOTS];
  logic [VA_W-1:0] u2_pc[SLOTS];
  logic [VA_W-1:0] u2_cfi_pc[SLOTS];
  logic u2_hit;

  assign {u2_head, u2_slot} = data_rd;
  assign u2_kill = killed(flush.valid, flush.all, flush.ptr, u2_ptr_q);
  assign u2_ovr = ovr_valid && ovr_ptr == u2_ptr_q;
  assign chk_set = u2_va_q[LINE_OFF_W+:SET_W];

  /* verilator lint_off UNUSEDSIGNAL */  // U2 uses the slot's position and transfer fields
  always_comb begin
    logic any_perr;
    logic [VA_W-1:0] line_va;
    any_perr = ^u2_head;
    u2_nkeep = '0;
    u2_last_end = '0;
    u2_straddle = 1'b0;
    u2_last_pred = 1'b0;
    u2_bad_jump = 1'b0;
    line_va = u2_va_q;
    u2_cnt_ok = u2_head.cnt != '0 && u2_head.cnt <= SLOT_CNT_W'(SLOTS);
    for (int i = 0; i < SLOTS; i++) begin
      uc_uop_t u;
      off_t cpos;
      u = u2_slot[i].uop;
      any_perr = any_perr || ^u2_slot[i];
      u2_start[i] = {1'b0, u2_off_q} + off_t'(u.rel);
      u2_pc[i] = line_va + VA_W'(u.rel);
      u2_cfi_pc[i] = line_va + VA_W'({1'b0, u.rel} + 7'(cfi_pos(u.fused, u.rvc, u.cfi)));
      cpos = u2_start[i] + off_t'(cfi_pos(u.fused, u.rvc, u.cfi));
      u2_kept[i] = SLOT_CNT_W'(i) < u2_head.cnt && u2_start[i] < {1'b0, u2_block_q.len};
      u2_on_slot[i] = u2_kept[i] && u2_block_q.taken && cpos == {1'b0, u2_block_q.cfi_off};
      u2_pred[i] = u2_on_slot[i] && u.cfi == u2_block_q.cfi_kind &&
          (!is_direct(u.cfi) || (u.tgt_rel && u.delta == u2_exp_delta_q));
      if (u2_kept[i]) begin
        u2_nkeep = CNT_W'(i + 1);
        u2_last_pred = u2_pred[i];
        u2_last_end = u2_start[i] + off_t'(u.len);
        if (u.fused && u2_start[i] + (u.rvc ? off_t'(2) : off_t'(4)) >= {1'b0, u2_block_q.len}) begin
          u2_straddle = 1'b1;
        end
        if ((u.cfi == CFI_JUMP || u.cfi == CFI_CALL) && !u2_on_slot[i]) begin
          u2_bad_jump = 1'b1;
        end
      end
    end
    u2_dperr = parity_en && any_perr;

    // A predicted-taken slot inside the part of the block this line covers
    // must sit on a transfer of its kind and, if direct, of its target. A
    // direct jump or call anywhere else was not predicted; predecode on the
    // I-cache path redirects it, and the backend expects it to.
    // The taken transfer must also be the last micro-op kept, or the block's
    // end disagrees with the transfer's length.
    u2_pred_ok = !u2_block_q.taken ||
        (u2_last_pred && u2_last_end == {1'b0, u2_block_q.len}) ||
        ({1'b0, u2_block_q.cfi_off} >= u2_last_end && (u2_on_slot == '0));
    u2_hit = u2_hit_q && !u2_dperr && u2_cnt_ok && u2_nkeep != '0 && !u2_straddle && u2_pred_ok &&
        !u2_bad_jump && chk_valid[u2_way_q];
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Next-position training from every hit
  logic next_wr;
  logic [NEXT_IDX_W-1:0] next_wr_idx;
  off_t next_wr_adv;

  assign next_wr = u2_valid_q && u2_hit;
  assign next_wr_idx = u2_va_q[1+:NEXT_IDX_W];
  assign next_wr_adv = u2_last_end - off_t'(u2_off_q);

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
      next_tag_q[next_wr_idx] <= u2_va_q[1+NEXT_IDX_W+:NEXT_TAG_W];
    end
  end

  // A data parity error drops the line.
  assign clr_ways_valid[1] = u2_valid_q && u2_hit_q && u2_dperr;
  assign clr_ways_set[1] = u2_va_q[LINE_OFF_W+:SET_W];
  assign clr_ways[1] = WAYS'(1) << u2_way_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u2_valid_q <= 1'b0;
    end else begin
      u2_valid_q <= u1_valid_q && !u1_kill;
    end
  end

  always_ff @(posedge clk) begin
    if (u1_valid_q) begin
      u2_ptr_q <= u1_ptr_q;
      u2_block_q <= u1_block;
      u2_off_q <= u1_off_q;
      u2_va_q <= u1_va_q;
      u2_pa_q <= u1_pa;
      u2_hit_q <= u1_hit;
      u2_tperr_q <= u1_tperr != '0;
      u2_way_q <= u1_way;
      u2_exp_delta_q <= u1_exp_delta;
      u2_probe_q <= u1_probe_q;
      u2_resync_q <= u1_resync_q;
      u2_uc_q <= u1_uc_q;
    end
  end

  // ---------------------------------------------------------------------------
  // U3: QUEUE WRITE
  // ---------------------------------------------------------------------------
  wh_ftq_ptr_t u3_ptr_q;
  logic [BLOCK_OFF_W-1:0] u3_off_q;
  logic [BLOCK_OFF_W-1:0] u3_len_q;
  logic [VA_W-1:0] u3_target_q;
  logic u3_hit_q;
  logic u3_probe_q;
  logic u3_resync_q;
  logic u3_uc_q;
  logic u3_started_q;
  logic [CNT_W-1:0] u3_nkeep_q;
  logic [CNT_W-1:0] u3_done_q;
  uc_uop_t u3_uop_q[SLOTS];
  logic [BLOCK_OFF_W-1:0] u3_start_q[SLOTS];
  logic [VA_W-1:0] u3_pc_q[SLOTS];
  logic [VA_W-1:0] u3_cfi_pc_q[SLOTS];
  logic [SLOTS-1:0] u3_pred_q;

  logic u3_kill;
  logic u3_cont;
  logic u3_write;
  logic u3_fire;
  logic u3_finish;
  logic u3_free;
  logic u3_load;
  logic [CNT_W-1:0] u3_left;
  logic [CNT_W-1:0] u3_count;
  logic req_to_uc;

  assign u3_kill = killed(flush.valid, flush.all, flush.ptr, u3_ptr_q) || (ovr_valid && ovr_ptr == u3_ptr_q);

  // The entry continues the restart point directly, follows the last written
  // block into the next one, or is the first lookup after a refetch, which
  // started at the restart point itself.
  always_comb begin
    off_t next_off;
    next_off = exp_end_q - off_t'(exp_len_q);
    u3_cont = (u3_ptr_q == exp_ptr_q && {1'b0, u3_off_q} == exp_end_q) ||
        (exp_len_ok_q && exp_end_q >= {1'b0, exp_len_q} && u3_ptr_q == ptr_inc(exp_ptr_q) &&
         {1'b0, u3_off_q} == next_off) ||
        (u3_resync_q && exp_fresh_q) || u3_started_q;
  end

  assign u3_left = u3_nkeep_q - u3_done_q;
  assign u3_count = (u3_left > CNT_W'(DELIVER_W)) ? CNT_W'(DELIVER_W) : u3_left;

  always_comb begin
    u3_write = 1'b0;
    if (u3_valid_q && u3_hit_q && u3_cont && uc_en && !u3_kill) begin
      if (mode_q == M_UC) begin
        u3_write = u3_uc_q;
      end else if (mode_q == M_PROBE) begin
        u3_write = u3_probe_q;
      end
    end
  end

  assign u3_fire = u3_write && uq_ready;

  // An entry of the micro-op path that waits for the I-cache path to catch up
  logic u3_hold;
  assign u3_hold = mode_q == M_UC && u3_uc_q && u3_hit_q && !u3_cont && u3_waits && !u3_kill;
  assign u3_finish = u3_fire && u3_count == u3_left;
  assign u3_blocked = u3_valid_q && (!uq_ready || u3_hold);
  assign u3_free = !u3_valid_q || u3_finish || (!u3_write && !u3_hold);
  assign u3_load = u2_valid_q && !u2_kill && !u2_ovr && u3_free;

  always_comb begin
    for (int s = 0; s < DELIVER_W; s++) begin
      int unsigned idx;
      /* verilator lint_off UNUSEDSIGNAL */  // the line offset is already in the start and pc
      uc_uop_t u;
      /* verilator lint_on UNUSEDSIGNAL */
      idx = (DELIVER_W >= SLOTS) ? s : s + int'(u3_done_q);
      if (idx >= SLOTS) begin
        idx = SLOTS - 1;
      end
      u = u3_uop_q[idx];
      wr_valid[s] = u3_fire && CNT_W'(s) < u3_count;
      wr_uop[s] = '0;
      wr_uop[s].pc = u3_pc_q[idx];
      wr_uop[s].ftq_ptr = u3_ptr_q;
      wr_uop[s].ftq_off = u3_start_q[idx];
      wr_uop[s].len = u.len;
      wr_uop[s].rvc = u.rvc;
      wr_uop[s].fused = u.fused;
      wr_uop[s].fuse = u.fuse;
      wr_uop[s].op = u.op;
      wr_uop[s].op2 = u.op2;
      wr_uop[s].rd = u.rd;
      wr_uop[s].rs1 = u.rs1;
      wr_uop[s].rs2 = u.rs2;
      wr_uop[s].rs3 = u.rs3;
      wr_uop[s].imm = u.imm;
      wr_uop[s].rm = u.rm;
      wr_uop[s].aq = u.aq;
      wr_uop[s].rl = u.rl;
      wr_uop[s].cfi = u.cfi;
      wr_uop[s].target = u.tgt_rel ? u3_cfi_pc_q[idx] + u.delta : '0;
      wr_uop[s].pred_taken = u3_pred_q[idx];
      wr_uop[s].pred_npc = u3_pred_q[idx] ? u3_target_q : u3_pc_q[idx] + VA_W'(u.len);
      wr_uop[s].exc_valid = 1'b0;
      wr_uop[s].exc_cause = EXC_NONE;
      wr_uop[s].tval = '0;
      wr_uop[s].instr = u.instr;
    end
  end

  assign uops_written = u3_fire ? 4'(u3_count) : 4'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u3_valid_q <= 1'b0;
      u3_started_q <= 1'b0;
      u3_done_q <= '0;
    end else begin
      if (u3_load) begin
        u3_valid_q <= 1'b1;
        u3_started_q <= 1'b0;
        u3_done_q <= '0;
      end else if (u3_valid_q && (u3_kill || u3_finish || req_valid || (!u3_write && !u3_hold))) begin
        u3_valid_q <= 1'b0;
        u3_started_q <= 1'b0;
      end else if (u3_fire) begin
        u3_started_q <= 1'b1;
        u3_done_q <= u3_done_q + u3_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u3_load) begin
      u3_ptr_q <= u2_ptr_q;
      u3_off_q <= u2_off_q;
      u3_len_q <= u2_block_q.len;
      u3_target_q <= u2_block_q.target;
      u3_hit_q <= u2_hit;
      u3_probe_q <= u2_probe_q;
      u3_resync_q <= u2_resync_q;
      u3_uc_q <= u2_uc_q;
      u3_nkeep_q <= u2_nkeep;
      u3_pred_q <= u2_pred;
      for (int i = 0; i < SLOTS; i++) begin
        u3_uop_q[i] <= u2_slot[i].uop;
        u3_start_q[i] <= u2_start[i][BLOCK_OFF_W-1:0];
        u3_pc_q[i] <= u2_pc[i];
        u3_cfi_pc_q[i] <= u2_cfi_pc[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PREDECODE SUMMARY
  // ---------------------------------------------------------------------------
  // Training needs the transfers of a block as predecode would report them.
  // Without them a block from this path trains as if it held no transfer and
  // wears its own BTB entry out. A block that takes two lines is summed over
  // both.
  logic pd_acc_valid_q;
  wh_ftq_ptr_t pd_acc_ptr_q;
  wh_pd_info_t pd_acc_q;
  wh_pd_info_t u3_pd;

  always_comb begin
    logic [1:0] seen;
    u3_pd = (pd_acc_valid_q && pd_acc_ptr_q == u3_ptr_q && u3_off_q != '0) ? pd_acc_q : '0;
    seen = u3_pd.cfi_valid;
    for (int i = 0; i < SLOTS; i++) begin
      logic [BLOCK_OFF_W-1:0] cpos;
      logic [3:0] clen;
      cpos = u3_start_q[i] + BLOCK_OFF_W'(cfi_pos(u3_uop_q[i].fused, u3_uop_q[i].rvc, u3_uop_q[i].cfi));
      clen = u3_uop_q[i].len - cfi_pos(u3_uop_q[i].fused, u3_uop_q[i].rvc, u3_uop_q[i].cfi);
      if (CNT_W'(i) < u3_nkeep_q && u3_uop_q[i].cfi != CFI_NONE) begin
        if (u3_uop_q[i].cfi == CFI_BRANCH) begin
          u3_pd.br_mask[cpos[BLOCK_OFF_W-1:1]] = 1'b1;
        end
        if (!seen[1]) begin
          u3_pd.cfi_valid[seen[0]] = 1'b1;
          u3_pd.cfi_off[seen[0]] = cpos;
          u3_pd.cfi_kind[seen[0]] = u3_uop_q[i].cfi;
          u3_pd.cfi_len[seen[0]] = clen;
          u3_pd.cfi_target[seen[0]] = u3_uop_q[i].tgt_rel ? u3_cfi_pc_q[i] + u3_uop_q[i].delta : '0;
          seen = {seen[0], 1'b1};
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_valid <= 1'b0;
      pd_acc_valid_q <= 1'b0;
    end else begin
      pd_valid <= u3_finish;
      if (flush.valid) begin
        pd_acc_valid_q <= 1'b0;
      end else if (u3_finish) begin
        pd_acc_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u3_finish) begin
      pd_ptr <= u3_ptr_q;
      pd <= u3_pd;
      pd_acc_ptr_q <= u3_ptr_q;
      pd_acc_q <= u3_pd;
    end
  end

  // ---------------------------------------------------------------------------
  // ERRORS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      err.valid <= u2_valid_q && (u2_tperr_q || (u2_hit_q && u2_dperr));
      err.kind <= ERR_UC_PARITY;
      err.addr <= u2_pa_q;
    end
  end

  // ---------------------------------------------------------------------------
  // PATH SWITCHING
  // ---------------------------------------------------------------------------
  // Both paths write the queue in restart-point order. A micro-op cache entry
  // is written only when it continues the restart point, and a group from the
  // I-cache path only when it does not lie before it, so copies that the other
  // path has already delivered are dropped and no path needs draining. A
  // refetch at the restart point leaves micro-op mode and resynchronizes a
  // lookup that went astray.
  logic enter_ready;
  logic [HIT_CNT_W-1:0] enter_hits;
  logic [IN_W-1:0] ic_stale;
  logic ic_mixed;

  assign enter_hits = (uc_enter == '0) ? HIT_CNT_W'(1) : HIT_CNT_W'(uc_enter);
  assign enter_ready = uc_en && hits_q >= enter_hits;

  always_comb begin
    for (int j = 0; j < IN_W; j++) begin
      wh_ftq_ptr_t p;
      p = wh_ftq_ptr_t'(ic_uop[j].ftq_ptr);
      ic_stale[j] = ftq_older(p, exp_ptr_q) ||
          (p == exp_ptr_q && {1'b0, ic_uop[j].ftq_off} < exp_end_q);
    end
  end

  // In micro-op mode the I-cache path writes only while it owes older blocks;
  // anything else it still holds is a copy of what the micro-op path writes.
  logic ic_owes;
  assign ic_owes = mode_q != M_UC || ic_busy_q;
  assign ic_mixed = ic_owes && ic_uop_valid[0] && ic_stale[0] &&
      ((ic_uop_valid & ~ic_stale) != '0);

  // An entry ahead of the restart point waits while the I-cache path owes
  // older blocks, for a bounded time.
  assign u3_waits = ic_busy_q && wait_q != '1;

  always_comb begin
    req_valid = 1'b0;
    req_to_uc = 1'b0;
    if (mode_q == M_HANDOVER) begin
      req_valid = 1'b1;
      req_to_uc = uc_en;
    end else if (ic_mixed) begin
      req_valid = 1'b1;
      req_to_uc = mode_q == M_UC;
    end else if (mode_q == M_UC) begin
      if (!uc_en && !u3_started_q) begin
        req_valid = 1'b1;
      end else if (u3_valid_q && u3_uc_q && !u3_started_q) begin
        if (!u3_cont && !u3_waits) begin
          req_valid = 1'b1;
          req_to_uc = 1'b1;
        end else if (u3_cont && !u3_hit_q) begin
          req_valid = 1'b1;
        end
      end else if (need_rewind_q && !u3_valid_q && !ic_busy_q) begin
        req_valid = 1'b1;
        req_to_uc = 1'b1;
      end
    end
  end

  assign refetch_valid = req_valid;
  assign refetch_ptr = exp_ptr_q;
  assign refetch_off = exp_end_q;

  assign ic_wr_en = ic_owes && !ic_stale[0] && !req_valid && !u3_write;
  assign ic_drop = !ic_owes || (ic_stale[0] && !ic_mixed);

  assign busy = u1_valid_q || u2_valid_q || u3_valid_q || need_rewind_q || ic_busy_q ||
      mode_q == M_HANDOVER;

  // Hits on the I-cache path, counted once per lookup
  logic u3_counted;
  assign u3_counted = u3_valid_q && !u3_uc_q && !u3_started_q;

  // The I-cache path owes blocks from its last take until the restart point
  // passes the end of that block, or a flush. A bounded wait covers a block
  // that owes no micro-op of its own.
  wh_ftq_ptr_t ic_last_q;
  logic [BLOCK_OFF_W-1:0] ic_last_len_q;
  logic ic_take;
  logic ic_done;

  assign ic_take = ic_fetch_valid && ic_fetch_ready && !killed(flush.valid, flush.all, flush.ptr,
                                                               fetch_ptr);
  assign ic_done = ftq_older(ic_last_q, exp_ptr_q) ||
      (ic_last_q == exp_ptr_q && exp_end_q >= {1'b0, ic_last_len_q});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_busy_q <= 1'b0;
      ic_last_q <= '0;
      ic_last_len_q <= '0;
      wait_q <= '0;
    end else begin
      if (ic_take) begin
        ic_busy_q <= 1'b1;
        ic_last_q <= fetch_ptr;
        ic_last_len_q <= u0_block.len;
      end else if (flush.valid || u3_fire || ic_done || wait_q == '1) begin
        ic_busy_q <= 1'b0;
      end
      if (mode_q == M_UC && ic_busy_q && !uq_wr_fire && !flush.valid) begin
        wait_q <= wait_q + 6'd1;
      end else begin
        wait_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= M_IC;
      probe_first_q <= 1'b0;
      hits_q <= '0;
      need_rewind_q <= 1'b0;
    end else begin
      if (flush_backend) begin
        mode_q <= uc_en ? M_PROBE : M_IC;
        probe_first_q <= 1'b1;
        hits_q <= '0;
        need_rewind_q <= 1'b0;
      end else if (flush_rewind) begin
        mode_q <= (flush.src == FL_REFETCH && req_valid && req_to_uc) ? M_UC : M_IC;
        probe_first_q <= 1'b0;
        hits_q <= '0;
        need_rewind_q <= 1'b0;
      end else begin
        if (u0_lookup) begin
          probe_first_q <= 1'b0;
        end
        // The I-cache path holds copies of the blocks after the probe. The
        // refetch drops them, so no copy older than a later refetch point
        // can reach the aligner.
        if (mode_q == M_PROBE && u3_valid_q && u3_probe_q) begin
          if (u3_finish) begin
            mode_q <= M_HANDOVER;
          end else if (!u3_fire) begin
            mode_q <= M_IC;
          end
        end else if (mode_q == M_PROBE && !probe_first_q && !u1_valid_q && !u2_valid_q &&
                     !u3_valid_q) begin
          mode_q <= M_IC;
        end else if (mode_q == M_IC && enter_ready) begin
          mode_q <= M_UC;
        end
        if (mode_q == M_UC && u2_valid_q && u2_uc_q && (u2_ovr || (!u2_kill && !u3_free))) begin
          need_rewind_q <= 1'b1;
        end
        if (mode_q == M_UC && u3_valid_q && u3_uc_q && u3_kill &&
            !killed(flush.valid, flush.all, flush.ptr, u3_ptr_q)) begin
          need_rewind_q <= 1'b1;
        end
        if (u3_counted) begin
          if (u3_hit_q) begin
            if (hits_q != '1) begin
              hits_q <= hits_q + HIT_CNT_W'(1);
            end
          end else begin
            hits_q <= '0;
          end
        end
      end
    end
  end

  // Restart point and lookup offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_ptr_q <= '0;
      exp_end_q <= '0;
      exp_fresh_q <= 1'b1;
      exp_len_ok_q <= 1'b0;
      exp_len_q <= '0;
      off_ptr_q <= '0;
      off_q <= '0;
      resync_q <= 1'b0;
    end else begin
      if (flush_backend) begin
        exp_ptr_q <= flush.ptr;
        exp_end_q <= '0;
        exp_fresh_q <= 1'b1;
        exp_len_ok_q <= 1'b0;
        off_ptr_q <= flush.ptr;
        off_q <= '0;
        resync_q <= 1'b0;
      end else if (flush_rewind) begin
        exp_ptr_q <= flush.ptr;
        exp_end_q <= flush.off;
        exp_fresh_q <= 1'b1;
        exp_len_ok_q <= 1'b0;
        off_ptr_q <= flush.ptr;
        off_q <= flush.off;
        resync_q <= 1'b1;
      end else begin
        if (uq_wr_fire) begin
          exp_ptr_q <= uq_wr_last_ptr;
          exp_end_q <= uq_wr_last_end;
          exp_fresh_q <= 1'b0;
          exp_len_ok_q <= u3_fire || ic_last_len_ok;
          exp_len_q <= u3_fire ? u3_len_q : ic_last_len;
        end
        if (u0_take && u0_skip) begin
          off_ptr_q <= ptr_inc(fetch_ptr);
          off_q <= u0_off - off_t'(u0_block.len);
        end else if (u0_take && (u0_stay || u0_next_hit)) begin
          off_ptr_q <= u0_stay ? fetch_ptr : ptr_inc(fetch_ptr);
          off_q <= u0_next_off;
        end
        if (u0_lookup) begin
          resync_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_valid != '0) |-> !ic_wr_en);
  a_wr_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_valid & (wr_valid + 1'b1)) == '0);
  a_no_write_with_refetch :
  assert property (@(posedge clk) disable iff (!rst_n) refetch_valid |-> (wr_valid == '0));
  a_uc_mode_no_ic_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) mode_q == M_UC |-> !ic_fetch_valid);
  a_done_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) u3_valid_q |-> u3_done_q <= u3_nkeep_q);
  a_line_fits :
  assert property (@(posedge clk) disable iff (!rst_n) u3_valid_q && u3_hit_q |->
    u3_nkeep_q != '0 && u3_nkeep_q <= CNT_W'(SLOTS));
  a_fetch_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_valid && !fetch_ready && !flush.valid && !ovr_valid |=> fetch_valid);
  a_pd_order :
  assert property (@(posedge clk) disable iff (!rst_n) pd_valid && pd.cfi_valid[1] |->
    pd.cfi_valid[0] && pd.cfi_off[1] > pd.cfi_off[0]);
  a_err_kind :
  assert property (@(posedge clk) disable iff (!rst_n) err.valid |-> err.kind == ERR_UC_PARITY);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
