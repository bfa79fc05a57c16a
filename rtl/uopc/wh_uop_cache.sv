// Micro-op cache: path switching, restart point, and the lookup, delivery and install stages.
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
    /* verilator lint_off UNUSEDSIGNAL */  // the cut of an early redirect is read here
    input wh_restart_t restart,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input  logic ic_fetch_ready,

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
    output logic ic_wr_en,  // the I-cache path may write the queue, before the flush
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
    output logic redirect_valid,  // early redirect of a hit
    output wh_pd_redirect_t redirect,
    input logic redirect_taken,  // recovery takes it in this cycle
    output logic busy,

    // Predecode summary of every block the micro-op path delivers, for training
    output logic pd_valid,
    output wh_ftq_ptr_t pd_ptr,
    output wh_pd_info_t pd,

    output wh_err_t err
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
  localparam int unsigned HIT_CNT_W = 4;

  if (SLOTS != UC_SLOTS) begin : gen_slot_check
    $error("wh_uop_cache: line size must match the line format");
  end
  if (LINE_OFF_W + SET_W > PAGE_OFF_W) begin : gen_index_check
    $error("wh_uop_cache: set index must lie in the page offset");
  end

  // ---------------------------------------------------------------------------
  // MODE AND RESTART POINT
  // ---------------------------------------------------------------------------
  uc_mode_e mode_q;
  logic probe_first_q;  // the next lookup is the probe
  logic handover_ic_q;  // the probe wrote part of its block, the rest goes to the I-cache path
  logic [HIT_CNT_W-1:0] hits_q;

  // Restart point as recovery tracks it, plus the block length when the
  // micro-op path wrote last, so that the next block's offset can be checked.
  wh_ftq_ptr_t exp_ptr_q;
  uc_off_t exp_end_q;
  logic exp_fresh_q;  // set by a flush, nothing written since
  logic exp_len_ok_q;
  logic [BLOCK_OFF_W-1:0] exp_len_q;
  logic need_rewind_q;

  logic flush_backend;
  logic flush_rewind;
  logic flush_redirect;
  assign flush_backend  = flush.valid && flush.all;
  assign flush_rewind   = flush.valid && (flush.src == FL_REFETCH || flush.src == FL_WATCHDOG);
  assign flush_redirect = flush.valid && flush.src == FL_PREDECODE;

  // An early redirect of this path keeps the entry it writes but drops every
  // other copy of that block in the lookup stages, such as the next line of
  // a long block, which lies past the redirecting transfer.
  wh_flush_t   flush_lookup;
  wh_ftq_ptr_t u3_ptr;

  always_comb begin
    flush_lookup = flush;
    if (redirect_taken) begin
      flush_lookup.ptr = u3_ptr;
    end
  end

  // ---------------------------------------------------------------------------
  // ARRAYS AND BUILD
  // ---------------------------------------------------------------------------
  logic tag_re;
  logic [SET_W-1:0] tag_set;
  logic [WAYS-1:0] tag_set_valid;
  logic [WAYS-1:0][TAG_W-1:0] tag_rd;
  logic [WAYS-1:0] tag_perr;
  logic data_re;
  logic [WAYS-1:0] data_way_re;
  logic [WAYS-1:0][SET_W-1:0] data_set;
  logic [WAY_W-1:0] data_way;
  logic [DATA_W-1:0] data_rd;
  logic [SET_W-1:0] chk_set;
  logic [WAYS-1:0] chk_valid;
  logic touch_valid;
  logic [WAY_W-1:0] touch_way;
  logic line_valid;
  logic [SET_W-1:0] line_set;
  logic [TAG_W-1:0] line_tag;
  logic [DATA_W-1:0] line_data;
  logic line_next_valid;
  logic [SET_W-1:0] line_next_set;
  logic build_ready;
  logic line_written;
  logic [SET_W-1:0] line_written_set;
  logic [WAY_W-1:0] line_written_way;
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

  // An I-cache line drop clears its own set and the one before
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      clr_set_valid[2*i] = ic_inval[i].valid;
      clr_set_valid[2*i+1] = ic_inval[i].valid;
      clr_set[2*i] = ic_inval[i].set[SET_W-1:0];
      clr_set[2*i+1] = ic_inval[i].set[SET_W-1:0] - SET_W'(1);
    end
  end

  wh_uop_cache_array #(
      .SETS  (SETS),
      .WAYS  (WAYS),
      .TAG_W (TAG_W),
      .DATA_W(DATA_W)
  ) u_array (
      .clk(clk),
      .rst_n(rst_n),
      .tag_re(tag_re),
      .tag_set(tag_set),
      .tag_set_valid(tag_set_valid),
      .tag_rd(tag_rd),
      .tag_perr(tag_perr),
      .data_re(data_re),
      .data_way_re(data_way_re),
      .data_set(data_set),
      .data_way(data_way),
      .data_rd(data_rd),
      .chk_set(chk_set),
      .chk_valid(chk_valid),
      .touch_valid(touch_valid),
      .touch_way(touch_way),
      .wr_next_valid(line_next_valid),
      .wr_next_set(line_next_set),
      .wr_valid(line_valid),
      .wr_set(line_set),
      .wr_tag(line_tag),
      .wr_data(line_data),
      .wr_done(line_written),
      .wr_done_set(line_written_set),
      .wr_done_way(line_written_way),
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
  logic u3_fire;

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
      .fence_i(fence_i),
      .ic_inval(ic_inval),
      .info_valid(info_valid),
      .info_ptr(info_ptr),
      .info_ppn(info_ppn),
      .info_ok(info_ok),
      .info_hit(info_hit),
      .info_len(info_len),
      .in_valid(build_valid),
      .in_offer(ic_uop_valid),
      .in_uop(ic_uop),
      .uc_wr(u3_fire),
      .uc_wr_ptr(u3_ptr),
      .line_valid(line_valid),
      .line_set(line_set),
      .line_tag(line_tag),
      .line_data(line_data),
      .line_next_valid(line_next_valid),
      .line_next_set(line_next_set),
      .ready(build_ready),
      .wr_last_len(ic_last_len),
      .wr_last_len_ok(ic_last_len_ok),
      .first_valid(first_valid),
      .first_idx(first_idx),
      .first_in(first_in)
  );

  // ---------------------------------------------------------------------------
  // LOOKUP AND TAG COMPARE
  // ---------------------------------------------------------------------------
  logic issue_ok;
  logic lookup;
  logic [BLOCK_OFF_W-1:0] take_len;
  logic next_wr;
  logic [NEXT_IDX_W-1:0] next_wr_idx;
  logic [NEXT_TAG_W-1:0] next_wr_tag;
  uc_off_t next_wr_adv;
  logic u1_valid;
  logic u1_kill;
  wh_ftq_ptr_t u1_ptr;
  wh_block_t u1_block;
  logic [BLOCK_OFF_W-1:0] u1_off;
  logic [VA_W-1:0] u1_va;
  logic [PA_W-1:0] u1_pa;
  logic u1_hit;
  logic u1_tperr;
  logic [WAY_W-1:0] u1_way;
  logic u1_probe;
  logic u1_resync;
  logic u1_uc;

  wh_uop_cache_lookup #(
      .CFG(CFG)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush_lookup),
      .redirect_valid(flush_redirect),
      .redirect_next_ptr(flush.ptr),
      .uc_en(uc_en),
      .parity_en(parity_en),
      .mode(mode_q),
      .probe_first(probe_first_q),
      .issue_ok(issue_ok),
      .lookup(lookup),
      .take_len(take_len),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_ptr(fetch_ptr),
      .fetch_block(fetch_block),
      .ic_fetch_valid(ic_fetch_valid),
      .ic_fetch_ready(ic_fetch_ready),
      .ovr_valid(ovr_valid),
      .ovr_ptr(ovr_ptr),
      .ovr_block(ovr_block),
      .itlb_own(itlb_own),
      .itlb_req_valid(itlb_req_valid),
      .itlb_req_va(itlb_req_va),
      .itlb_req_hi_fault(itlb_req_hi_fault),
      .itlb_rsp(itlb_rsp),
      .tag_re(tag_re),
      .tag_set(tag_set),
      .tag_set_valid(tag_set_valid),
      .tag_rd(tag_rd),
      .tag_perr(tag_perr),
      .line_written(line_written),
      .line_set(line_written_set),
      .line_way(line_written_way),
      .data_re(data_re),
      .data_way_re(data_way_re),
      .data_set(data_set),
      .data_way(data_way),
      .tperr_clr_valid(clr_ways_valid[0]),
      .tperr_clr_set(clr_ways_set[0]),
      .tperr_clr_ways(clr_ways[0]),
      .info_valid(info_valid),
      .info_ptr(info_ptr),
      .info_ppn(info_ppn),
      .info_ok(info_ok),
      .info_hit(info_hit),
      .info_len(info_len),
      .first_valid(first_valid),
      .first_idx(first_idx),
      .first_in(first_in),
      .next_wr(next_wr),
      .next_wr_idx(next_wr_idx),
      .next_wr_tag(next_wr_tag),
      .next_wr_adv(next_wr_adv),
      .u1_valid(u1_valid),
      .u1_kill(u1_kill),
      .u1_ptr(u1_ptr),
      .u1_block(u1_block),
      .u1_off(u1_off),
      .u1_va(u1_va),
      .u1_pa(u1_pa),
      .u1_hit(u1_hit),
      .u1_tperr(u1_tperr),
      .u1_way(u1_way),
      .u1_probe(u1_probe),
      .u1_resync(u1_resync),
      .u1_uc(u1_uc)
  );

  // ---------------------------------------------------------------------------
  // DATA CHECK
  // ---------------------------------------------------------------------------
  uc_u2_t u2;

  wh_uop_cache_check #(
      .CFG(CFG)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush_lookup),
      .parity_en(parity_en),
      .ovr_valid(ovr_valid),
      .ovr_ptr(ovr_ptr),
      .u1_valid(u1_valid),
      .u1_kill(u1_kill),
      .u1_ptr(u1_ptr),
      .u1_block(u1_block),
      .u1_off(u1_off),
      .u1_va(u1_va),
      .u1_pa(u1_pa),
      .u1_hit(u1_hit),
      .u1_tperr(u1_tperr),
      .u1_way(u1_way),
      .u1_probe(u1_probe),
      .u1_resync(u1_resync),
      .u1_uc(u1_uc),
      .data_rd(data_rd),
      .chk_set(chk_set),
      .chk_valid(chk_valid),
      .touch_valid(touch_valid),
      .touch_way(touch_way),
      .dperr_clr_valid(clr_ways_valid[1]),
      .dperr_clr_set(clr_ways_set[1]),
      .dperr_clr_ways(clr_ways[1]),
      .next_wr(next_wr),
      .next_wr_idx(next_wr_idx),
      .next_wr_tag(next_wr_tag),
      .next_wr_adv(next_wr_adv),
      .u2(u2),
      .err(err)
  );

  // ---------------------------------------------------------------------------
  // DELIVERY
  // ---------------------------------------------------------------------------
  logic req_valid;
  logic req_to_uc;
  logic u3_waits;
  logic u3_valid;
  logic [BLOCK_OFF_W-1:0] u3_len;
  logic u3_hit;
  logic u3_probe;
  logic u3_uc;
  logic u3_page_end;
  logic u3_started;
  logic u3_cont;
  logic u3_kill;
  logic u3_offer;
  logic u3_finish;
  logic u3_free;
  logic u3_blocked;
  logic u3_recheck;
  logic u3_part;

  wh_uop_cache_deliver #(
      .CFG  (CFG),
      .uop_t(uop_t)
  ) u_deliver (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .uc_en(uc_en),
      .ovr_valid(ovr_valid),
      .ovr_ptr(ovr_ptr),
      .ovr_block(ovr_block),
      .u2(u2),
      .mode(mode_q),
      .exp_ptr(exp_ptr_q),
      .exp_end(exp_end_q),
      .exp_fresh(exp_fresh_q),
      .exp_len_ok(exp_len_ok_q),
      .exp_len(exp_len_q),
      .req_valid(req_valid),
      .waits(u3_waits),
      .u3_valid(u3_valid),
      .u3_ptr(u3_ptr),
      .u3_len(u3_len),
      .u3_hit(u3_hit),
      .u3_probe(u3_probe),
      .u3_uc(u3_uc),
      .u3_page_end(u3_page_end),
      .u3_started(u3_started),
      .u3_cont(u3_cont),
      .u3_kill(u3_kill),
      .u3_offer(u3_offer),
      .u3_fire(u3_fire),
      .u3_finish(u3_finish),
      .u3_free(u3_free),
      .u3_blocked(u3_blocked),
      .u3_recheck(u3_recheck),
      .u3_part(u3_part),
      .redirect_valid(redirect_valid),
      .redirect(redirect),
      .uq_ready(uq_ready),
      .wr_valid(wr_valid),
      .wr_uop(wr_uop),
      .pd_valid(pd_valid),
      .pd_ptr(pd_ptr),
      .pd(pd)
  );

  // ---------------------------------------------------------------------------
  // PATH SWITCHING
  // ---------------------------------------------------------------------------
  // Both paths write the queue in restart-point order. A micro-op cache entry
  // is written only when it continues the restart point, and a group from the
  // I-cache path only when it does not lie before it, so copies that the other
  // path has already delivered are dropped and no path needs draining. A
  // refetch at the restart point leaves micro-op mode and resynchronizes a
  // lookup that went astray.
  logic [5:0] wait_q;
  logic ic_busy_q;
  logic enter_ready;
  logic [HIT_CNT_W-1:0] enter_hits;
  logic [IN_W-1:0] ic_stale;
  logic ic_mixed;
  logic ic_take;
  logic uc_req;  // a refetch request of micro-op mode itself
  logic uc_req_to_uc;

  // Nothing is looked up for the micro-op path while the I-cache path still
  // owes older blocks, so that no lookup waits in U3 and is lost behind it.
  // A mixed group from the I-cache path also raises a refetch, but only while
  // that path owes blocks, so it is left out here. That keeps the late
  // micro-op pointers off the fetch port and the ITLB request.
  if (DELIVER_W >= SLOTS) begin : gen_issue_full
    assign issue_ok = !u3_blocked && !need_rewind_q && !uc_req && !ic_busy_q;
  end else begin : gen_issue_long
    // A line with more micro-ops than the write width takes two cycles in U3,
    // and the lookup right behind it would reach U2 in the first of them and
    // be lost. Each way remembers whether its last hit needed two writes, and
    // at which offset in the line that lookup started. Each set also keeps
    // the offset of its last install and whether that line holds more than
    // the write width, for the new line's first hit. While U1 holds a lookup
    // that matches either, no lookup starts, which leaves the gap U3 needs.
    localparam int unsigned POS_W = LINE_OFF_W - 1;
    logic [SETS-1:0][WAYS-1:0] long_q;
    logic [SETS-1:0][WAYS-1:0][POS_W-1:0] long_pos_q;
    logic long_wr_q;
    logic long_val_q;
    logic [SET_W-1:0] long_set_q;
    logic [WAY_W-1:0] long_way_q;
    logic [POS_W-1:0] u2_pos_q;
    logic [POS_W-1:0] long_pos_wr_q;
    logic [SETS-1:0] new_long_q;
    logic [SETS-1:0][POS_W-1:0] new_pos_q;
    logic ins_long_q;
    logic [POS_W-1:0] ins_pos_q;
    /* verilator lint_off UNUSEDSIGNAL */  // only the count is needed here
    uc_head_t line_head;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [WAYS-1:0] u1_long_q;
    logic [WAYS-1:0][POS_W-1:0] u1_long_pos_q;
    logic u1_new_long_q;
    logic [POS_W-1:0] u1_new_pos_q;
    logic u1_long;

    assign line_head = line_data[DATA_W-1-:$bits(uc_head_t)];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        long_q <= '0;
        long_wr_q <= 1'b0;
        new_long_q <= '0;
        u1_long_q <= '0;
        u1_new_long_q <= 1'b0;
      end else begin
        long_wr_q <= touch_valid;
        if (long_wr_q) begin
          long_q[long_set_q][long_way_q] <= long_val_q;
          if (new_pos_q[long_set_q] == long_pos_wr_q) begin
            new_long_q[long_set_q] <= 1'b0;
          end
        end
        if (line_written) begin
          new_long_q[line_written_set] <= ins_long_q;
        end
        if (lookup) begin
          u1_long_q <= long_q[tag_set] & tag_set_valid;
          u1_new_long_q <= new_long_q[tag_set];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (u1_valid) begin
        u2_pos_q <= u1_va[1+:POS_W];
      end
      long_val_q <= u2.nkeep > UC_CNT_W'(DELIVER_W);
      long_set_q <= chk_set;
      long_way_q <= touch_way;
      long_pos_wr_q <= u2_pos_q;
      if (long_wr_q) begin
        long_pos_q[long_set_q][long_way_q] <= long_pos_wr_q;
      end
      if (line_valid) begin
        ins_long_q <= line_head.cnt > SLOT_CNT_W'(DELIVER_W);
        ins_pos_q  <= line_tag[POS_W-1:0];
      end
      if (line_written) begin
        new_pos_q[line_written_set] <= ins_pos_q;
      end
      if (lookup) begin
        u1_long_pos_q <= long_pos_q[tag_set];
        u1_new_pos_q  <= new_pos_q[tag_set];
      end
    end

    always_comb begin
      u1_long = u1_new_long_q && u1_new_pos_q == u1_va[1+:POS_W];
      for (int w = 0; w < WAYS; w++) begin
        if (u1_long_q[w] && u1_long_pos_q[w] == u1_va[1+:POS_W]) begin
          u1_long = 1'b1;
        end
      end
    end

    assign issue_ok = !(u1_valid && u1_long) && !u3_blocked && !need_rewind_q && !uc_req &&
        !ic_busy_q;
  end

  // A line never holds an instruction that crosses a page, so a miss in
  // micro-op mode at the last parcel of a page is taken as that exclusion,
  // not as cold code. The I-cache path takes that block and the next one,
  // which holds the instruction's second half, and micro-op mode resumes
  // with the block after without waiting for UC_ENTER hits. If the miss was
  // cold code after all, the next lookup misses and leaves the mode again.
  // A restart point at the end of its block names the block before the
  // lookup, and the refetch starts there, so the I-cache path takes one block
  // more. Otherwise it would stop on the first parcel.
  localparam logic [1:0] CROSS_BLOCKS = 2'd2;
  logic [1:0] cross_left_q;  // blocks the I-cache path takes before the return
  logic cross_miss;
  logic cross_owed;
  logic cross_back;

  assign cross_miss = mode_q == MODE_UC && req_valid && !req_to_uc && u3_valid && u3_uc &&
      u3_page_end && !u3_hit;
  assign cross_owed = u3_ptr != exp_ptr_q;
  assign cross_back = mode_q == MODE_IC && cross_left_q == 2'd1 && ic_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_left_q <= '0;
    end else if (flush.valid) begin
      if (flush.src == FL_REFETCH && cross_miss && uc_en) begin
        cross_left_q <= cross_owed ? CROSS_BLOCKS + 2'd1 : CROSS_BLOCKS;
      end else begin
        cross_left_q <= '0;
      end
    end else if (ic_take && cross_left_q != '0) begin
      cross_left_q <= cross_left_q - 2'd1;
    end
  end

  assign enter_hits  = (uc_enter == '0) ? HIT_CNT_W'(1) : HIT_CNT_W'(uc_enter);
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
  assign ic_owes = mode_q != MODE_UC || ic_busy_q;
  assign ic_mixed = ic_owes && ic_uop_valid[0] && ic_stale[0] && ((ic_uop_valid & ~ic_stale) != '0);

  // An entry ahead of the restart point waits while the I-cache path owes
  // older blocks, for a bounded time.
  assign u3_waits = ic_busy_q && wait_q != '1;

  // Requests of micro-op mode itself
  always_comb begin
    uc_req = 1'b0;
    uc_req_to_uc = 1'b0;
    if (mode_q == MODE_UC) begin
      if (!uc_en && !u3_started) begin
        uc_req = 1'b1;
      end else if (u3_valid && u3_uc && !u3_started) begin
        if (!u3_cont && !u3_waits) begin
          uc_req = 1'b1;
          uc_req_to_uc = 1'b1;
        end else if (u3_cont && !u3_hit) begin
          uc_req = 1'b1;
        end
      end else if (need_rewind_q && !u3_valid && !ic_busy_q) begin
        uc_req = 1'b1;
        uc_req_to_uc = 1'b1;
      end
    end
  end

  // The refetch of a mixed group leaves a cycle later, from a register,
  // because the check of the decoder's micro-ops against the restart point
  // arrives too late for the refetch port. The group is neither written nor
  // dropped meanwhile, so it waits at the decoder, and the refetch goes to
  // the restart point of its own cycle.
  logic mixed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mixed_q <= 1'b0;
    end else begin
      mixed_q <= ic_mixed && !flush.valid;
    end
  end

  always_comb begin
    if (mode_q == MODE_HANDOVER) begin
      req_valid = 1'b1;
      req_to_uc = uc_en && !handover_ic_q;
    end else if (mixed_q) begin
      req_valid = 1'b1;
      req_to_uc = mode_q == MODE_UC;
    end else begin
      req_valid = uc_req;
      req_to_uc = uc_req_to_uc;
    end
  end

  assign refetch_valid = req_valid;
  assign refetch_ptr = exp_ptr_q;
  assign refetch_off = exp_end_q;

  // The I-cache path yields to an entry that a flush drops in the same
  // cycle, so that the decoder's ready and the queue's write stay off the
  // flush. The decoder drops its own flushed micro-ops. It also waits while
  // the line build may have no room for the lines of its group.
  assign ic_wr_en = ic_owes && !ic_stale[0] && !req_valid && !u3_offer && build_ready;
  assign ic_drop = !ic_owes || (ic_stale[0] && !ic_mixed);

  assign busy = u1_valid || u2.valid || u3_valid || need_rewind_q || ic_busy_q ||
      mode_q == MODE_HANDOVER;

  // Hits on the I-cache path, counted once per lookup
  logic u3_counted;
  assign u3_counted = u3_valid && !u3_uc && !u3_started;

  // The I-cache path owes blocks from its last take until the restart point
  // passes the end of that block, or a flush. A bounded wait covers a block
  // that owes no micro-op of its own. After an instruction split across a
  // block end the restart point names the block before, 2 bytes past its end,
  // so its offset in the last block is counted from there.
  wh_ftq_ptr_t ic_last_q;
  logic [BLOCK_OFF_W-1:0] ic_last_len_q;
  logic ic_done;
  logic exp_in_last;
  uc_off_t exp_last_off;  // restart point as an offset in the last block

  assign ic_take = ic_fetch_valid && ic_fetch_ready && !uc_killed(flush, fetch_ptr);

  // An override that keeps the last block taken leaves the debt in place,
  // and one of that block itself gives its new length. The owed block can
  // still raise an early redirect after an override of a younger one, and
  // its redirecting instruction must then come from the I-cache path.
  logic ic_debt_kept;
  logic ic_last_ovr;

  assign ic_debt_kept = flush.valid && flush.src == FL_OVERRIDE && !uc_killed(flush, ic_last_q);
  assign ic_last_ovr  = ic_debt_kept && ovr_valid && ovr_ptr == ic_last_q;

  always_comb begin
    exp_in_last  = ic_last_q == exp_ptr_q;
    exp_last_off = exp_end_q;
    if (exp_len_ok_q && exp_end_q > {1'b0, exp_len_q} &&
        ic_last_q == uc_ptr_inc(exp_ptr_q, CFG.ftq_entries)) begin
      exp_in_last  = 1'b1;
      exp_last_off = exp_end_q - {1'b0, exp_len_q};
    end
  end

  assign ic_done = ftq_older(ic_last_q, exp_ptr_q) ||
      (exp_in_last && exp_last_off >= {1'b0, ic_last_len_q});

  // The I-cache path stops inside its last block with nothing at the decoder
  // only on an instruction that runs into the next block, which it never
  // takes in micro-op mode. The wait then ends after a few cycles, not at the
  // bound, and the micro-op path refetches at the restart point.
  localparam logic [2:0] STRAND_CYCLES = 3'd4;
  logic [2:0] strand_q;
  logic ic_strand;

  assign ic_strand = mode_q == MODE_UC && ic_busy_q && exp_in_last &&
      exp_last_off != '0 && exp_last_off < {1'b0, ic_last_len_q} && ic_uop_valid == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_busy_q <= 1'b0;
      ic_last_q <= '0;
      ic_last_len_q <= '0;
      wait_q <= '0;
      strand_q <= '0;
    end else begin
      if (ic_take) begin
        ic_busy_q <= 1'b1;
        ic_last_q <= fetch_ptr;
        ic_last_len_q <= take_len;
      end else begin
        if ((flush.valid && !ic_debt_kept) || u3_fire || ic_done || wait_q == '1 ||
            strand_q == STRAND_CYCLES) begin
          ic_busy_q <= 1'b0;
        end
        if (ic_last_ovr) begin
          ic_last_len_q <= ovr_block.len;
        end
      end
      if (ic_strand && !flush.valid && strand_q != STRAND_CYCLES) begin
        strand_q <= strand_q + 3'd1;
      end else begin
        strand_q <= '0;
      end
      if (mode_q == MODE_UC && ic_busy_q && !uq_wr_fire && !flush.valid) begin
        wait_q <= wait_q + 6'd1;
      end else begin
        wait_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_IC;
      probe_first_q <= 1'b0;
      handover_ic_q <= 1'b0;
      hits_q <= '0;
      need_rewind_q <= 1'b0;
    end else begin
      if (flush_backend) begin
        mode_q <= uc_en ? MODE_PROBE : MODE_IC;
        probe_first_q <= 1'b1;
        hits_q <= '0;
        need_rewind_q <= 1'b0;
      end else if (flush_rewind) begin
        mode_q <= (flush.src == FL_REFETCH && req_valid && req_to_uc) ? MODE_UC : MODE_IC;
        probe_first_q <= 1'b0;
        hits_q <= '0;
        need_rewind_q <= 1'b0;
      end else if (flush_redirect && !redirect_taken && mode_q == MODE_UC && ic_busy_q) begin
        // An early redirect of the I-cache path while it still owes a block in
        // micro-op mode, such as the one after a page-end miss, comes from
        // that block. The redirecting instruction is still in decode and the
        // flush ends the debt, so the mode goes back to the I-cache path,
        // which writes it.
        mode_q <= MODE_IC;
        hits_q <= '0;
        need_rewind_q <= 1'b0;
      end else begin
        if (lookup) begin
          probe_first_q <= 1'b0;
        end
        // The I-cache path holds copies of the blocks after the probe. The
        // refetch drops them, so no copy older than a later refetch point
        // can reach the aligner.
        if (mode_q == MODE_PROBE && u3_valid && u3_probe) begin
          if (u3_finish) begin
            mode_q <= MODE_HANDOVER;
            handover_ic_q <= u3_part;
          end else if (!u3_fire && !u3_recheck) begin
            mode_q <= MODE_IC;
          end
        end else if (mode_q == MODE_PROBE && !probe_first_q && !u1_valid && !u2.valid &&
                     !u3_valid) begin
          mode_q <= MODE_IC;
        end else if (mode_q == MODE_IC && (enter_ready || (cross_back && uc_en))) begin
          mode_q <= MODE_UC;
        end
        if (mode_q == MODE_UC && u2.valid && u2.uc && (u2.ovr || (!u2.kill && !u3_free))) begin
          need_rewind_q <= 1'b1;
        end
        if (mode_q == MODE_UC && u3_valid && u3_uc && u3_kill && !uc_killed(flush, u3_ptr)) begin
          need_rewind_q <= 1'b1;
        end
        if (u3_counted) begin
          if (u3_hit) begin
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

  // An early redirect from either path cuts its block after the transfer,
  // which can end 2 bytes past the predicted end. The next block then starts
  // at offset 0, so the block's length for the restart point is the cut,
  // not the prediction the lookup or the line build saw.
  logic cut_valid_q;
  wh_ftq_ptr_t cut_ptr_q;
  logic [BLOCK_OFF_W-1:0] cut_len_q;
  logic restart_cut;
  logic [BLOCK_OFF_W-1:0] restart_cut_len;
  logic wr_cut;
  logic [BLOCK_OFF_W-1:0] wr_cut_len;

  assign restart_cut = restart.valid && restart.src == FL_PREDECODE;
  assign restart_cut_len = restart.off + BLOCK_OFF_W'(restart.len);

  always_comb begin
    wr_cut = 1'b0;
    wr_cut_len = cut_len_q;
    if (restart_cut && restart.ptr == uq_wr_last_ptr) begin
      wr_cut = 1'b1;
      wr_cut_len = restart_cut_len;
    end else if (cut_valid_q && cut_ptr_q == uq_wr_last_ptr) begin
      wr_cut = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_valid_q <= 1'b0;
      cut_ptr_q   <= '0;
      cut_len_q   <= '0;
    end else if (flush_backend || flush_rewind) begin
      cut_valid_q <= 1'b0;
    end else if (restart_cut) begin
      cut_valid_q <= 1'b1;
      cut_ptr_q   <= restart.ptr;
      cut_len_q   <= restart_cut_len;
    end else if (uq_wr_fire && ftq_older(cut_ptr_q, uq_wr_last_ptr)) begin
      // Dropped once a younger block is written, before its pointer can
      // come round again.
      cut_valid_q <= 1'b0;
    end
  end

  // Restart point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_ptr_q <= '0;
      exp_end_q <= '0;
      exp_fresh_q <= 1'b1;
      exp_len_ok_q <= 1'b0;
      exp_len_q <= '0;
    end else if (flush_backend) begin
      exp_ptr_q <= flush.ptr;
      exp_end_q <= '0;
      exp_fresh_q <= 1'b1;
      exp_len_ok_q <= 1'b0;
    end else if (flush_rewind) begin
      exp_ptr_q <= flush.ptr;
      exp_end_q <= flush.off;
      exp_fresh_q <= 1'b1;
      exp_len_ok_q <= 1'b0;
    end else if (uq_wr_fire) begin
      exp_ptr_q <= uq_wr_last_ptr;
      exp_end_q <= uq_wr_last_end;
      exp_fresh_q <= 1'b0;
      exp_len_ok_q <= u3_offer || ic_last_len_ok || wr_cut;
      if (wr_cut) begin
        exp_len_q <= wr_cut_len;
      end else begin
        exp_len_q <= u3_offer ? u3_len : ic_last_len;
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
  a_no_write_with_refetch :
  assert property (@(posedge clk) disable iff (!rst_n) refetch_valid |-> (wr_valid == '0));
  a_handover_refetches :
  assert property (@(posedge clk) disable iff (!rst_n) mode_q == MODE_HANDOVER |-> refetch_valid);
  a_redirect_writes :
  assert property (@(posedge clk) disable iff (!rst_n) redirect_taken |-> redirect_valid && u3_fire);
  a_redirect_taken_only :
  assert property (@(posedge clk) disable iff (!rst_n) redirect_taken |-> flush_redirect);
  a_strand_ends_wait :
  assert property (@(posedge clk) disable iff (!rst_n) strand_q == STRAND_CYCLES |=>
    !ic_busy_q || $past(
      ic_take
  ));
  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q == '1 |=> !ic_busy_q || $past(
      ic_take
  ));

  // I-cache path debt. Every flush ends it, except an override that keeps
  // the last block taken, and an override of that block gives its new length.
  logic ovr_keeps_last;

  assign ovr_keeps_last = flush.valid && flush.src == FL_OVERRIDE &&
      ftq_older(ic_last_q, flush.ptr);

  a_flush_ends_debt :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush.valid && !ovr_keeps_last && !ic_take |=> !ic_busy_q);
  a_override_keeps_debt :
  assert property (@(posedge clk) disable iff (!rst_n)
    ic_busy_q && ovr_keeps_last && !ic_take |=> ic_busy_q || $past(
      u3_fire || ic_done || wait_q == '1 || strand_q == STRAND_CYCLES
  ));
  a_override_last_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush.valid && flush.src == FL_OVERRIDE && ovr_valid && ovr_ptr == ic_last_q && !ic_take |=>
        ic_last_len_q == $past(
      ovr_block.len
  ));

  // An early redirect of an owed block in micro-op mode hands the mode back,
  // also after an override that kept the debt.
  a_owed_redirect_to_ic :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_redirect && !redirect_taken && mode_q == MODE_UC && ic_busy_q |=> mode_q == MODE_IC);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
