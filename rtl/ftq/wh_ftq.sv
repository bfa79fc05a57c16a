// Fetch target queue with the predicted blocks, fetch and run-ahead pointers, redirects and training dispatch.
module wh_ftq
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter type commit_t = wh_commit_t
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // fields for other units
    input wh_flush_t flush,
    input wh_restart_t restart,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic commit_valid,
    input commit_t commit,

    // Predictor
    input logic wr_valid,
    output logic wr_ready,
    input wh_block_t wr_block,
    output wh_ftq_ptr_t wr_ptr,
    input logic ovr_valid,
    input wh_ftq_ptr_t ovr_ptr,
    input wh_block_t ovr_block,
    input logic meta_valid,
    input wh_ftq_ptr_t meta_ptr,
    input logic [BPU_META_W-1:0] meta,
    input logic [BPU_CKPT_W-1:0] ckpt,
    output logic ckpt_rd_valid,
    output logic [BPU_CKPT_W-1:0] ckpt_rd_data,
    output logic train_valid,
    input logic train_ready,
    output wh_train_t train,

    // Fetch
    output logic fetch_valid,
    input logic fetch_ready,
    output wh_ftq_ptr_t fetch_ptr,
    output wh_block_t fetch_block,
    output logic ra_valid,
    input logic ra_ready,
    output wh_line_req_t ra_req,
    input logic pd_valid,
    input wh_ftq_ptr_t pd_ptr,
    input wh_pd_info_t pd,

    output logic full,
    output logic owed
);

  // ---------------------------------------------------------------------------
  // SIZES AND POINTER ARITHMETIC
  // ---------------------------------------------------------------------------
  localparam int unsigned ENTRIES = CFG.ftq_entries;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned CNT_W = FTQ_IDX_W + 1;
  localparam int unsigned LINE_W = VA_W - LINE_OFF_W;
  localparam int unsigned PD_W = $bits(wh_pd_info_t);
  localparam int unsigned PD_MERGE_DEPTH = 4;  // recent blocks whose summary can be merged

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [LINE_W-1:0] line_t;

  typedef struct packed {
    logic [BLOCK_OFF_W-1:0] off;
    logic taken;
    wh_cfi_e cfi;
    logic [3:0] len;
    logic [VA_W-1:0] target;
  } outcome_t;

  if (ENTRIES > MAX_FTQ_ENTRIES || ENTRIES < 4 || ENTRIES % 2 != 0) begin : gen_size_check
    $error("wh_ftq: entry count out of range");
  end

  function automatic wh_ftq_ptr_t ptr_inc(wh_ftq_ptr_t p);
    wh_ftq_ptr_t n;
    if (32'(p[FTQ_IDX_W-1:0]) == ENTRIES - 1) begin
      n = {~p[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    end else begin
      n = {p[FTQ_IDX_W], p[FTQ_IDX_W-1:0] + FTQ_IDX_W'(1)};
    end
    return n;
  endfunction

  // Entries from b up to a
  function automatic cnt_t ptr_dist(wh_ftq_ptr_t a, wh_ftq_ptr_t b);
    cnt_t d;
    if (a[FTQ_IDX_W] == b[FTQ_IDX_W]) begin
      d = cnt_t'(a[FTQ_IDX_W-1:0]) - cnt_t'(b[FTQ_IDX_W-1:0]);
    end else begin
      d = cnt_t'(a[FTQ_IDX_W-1:0]) + cnt_t'(ENTRIES) - cnt_t'(b[FTQ_IDX_W-1:0]);
    end
    return d;
  endfunction

  // Age order inside the queue. Every live pointer lies within ENTRIES
  // positions from head, where a full queue puts the predictor pointer one
  // whole lap ahead, so ages are compared as distances from head.
  function automatic logic older_in_queue(wh_ftq_ptr_t a, wh_ftq_ptr_t b, wh_ftq_ptr_t head);
    return ptr_dist(a, head) < ptr_dist(b, head);
  endfunction

  function automatic logic not_younger(wh_ftq_ptr_t a, wh_ftq_ptr_t b, wh_ftq_ptr_t head);
    return ptr_dist(a, head) <= ptr_dist(b, head);
  endfunction

  // The pointer format fits the largest build, so index bits above IDX_W are
  // always zero and the wrap bit is not part of the index.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic idx_t ptr_idx(wh_ftq_ptr_t p);
    return p[IDX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  // Pointer order: head <= retire <= fetch + 1, fetch <= prefetch <= bpu.
  // head is the oldest entry not yet dispatched for training, retire the
  // oldest entry not yet retired.
  wh_ftq_ptr_t head_q;
  wh_ftq_ptr_t ret_q;
  wh_ftq_ptr_t fch_q;
  wh_ftq_ptr_t pf_q;
  wh_ftq_ptr_t bpu_q;
  logic pf_second_q;  // first line of the block at pf_q requested
  logic last_line_valid_q;
  line_t last_line_q;

  // Entry contents
  wh_block_t blk_q[ENTRIES];
  logic [BLOCK_OFF_W-1:0] len_q[ENTRIES];  // after any cut
  logic past_room_q[ENTRIES];  // the cut transfer ends 2 bytes past len_q
  logic [ENTRIES-1:0] tail_q;  // holds only the second parcel of the block before
  outcome_t outcome_q[ENTRIES];
  logic [ENTRIES-1:0] mis_q;
  logic [ENTRIES-1:0] pd_have_q;
  logic [ENTRIES-1:0] meta_have_q;
  idx_t wr_idx;
  idx_t ovr_idx;

  // ---------------------------------------------------------------------------
  // REDIRECT DECODE
  // ---------------------------------------------------------------------------
  // A restart from the backend or predecode beats an override in the same
  // cycle, and also drops the predictor's write of that cycle.
  logic rst_valid;
  logic rst_keep_k;  // entry k survives the restart
  logic rst_mis;  // cut after the redirecting instruction, outcome kept
  logic rst_commit_cut;  // cut at off and retired
  wh_ftq_ptr_t rst_k;
  wh_ftq_ptr_t rst_next;
  logic [BLOCK_OFF_W-1:0] rst_cut_len;
  logic ovr_take;
  wh_ftq_ptr_t ovr_next;
  logic rew_take;

  assign rst_valid = restart.valid;
  assign rst_k = restart.ptr;
  assign rst_keep_k = !(restart.commit_time && restart.off == '0);
  assign rst_next = rst_keep_k ? ptr_inc(rst_k) : rst_k;
  assign rst_mis = rst_valid && !restart.commit_time;
  assign rst_commit_cut = rst_valid && restart.commit_time && rst_keep_k;

  // A cut block stays within its room, the page end or the window plus 2
  // bytes. A transfer split across that end is then completed from the next
  // block, as in the first fetch, and is never read with this page's
  // translation. Training still gets the transfer's real end.
  localparam int unsigned ROOM_W = PAGE_OFF_W + 1;
  localparam int unsigned MAX_LEN = CFG.fetch_bytes + 2;

  logic [ROOM_W-1:0] rst_page_room;
  logic [BLOCK_OFF_W:0] rst_room;
  logic [BLOCK_OFF_W:0] rst_end;
  logic rst_past_room;

  assign rst_page_room = ROOM_W'(1 << PAGE_OFF_W) -
      ROOM_W'(blk_q[ptr_idx(rst_k)].start[PAGE_OFF_W-1:0]);
  assign rst_room = (rst_page_room < ROOM_W'(MAX_LEN)) ? (BLOCK_OFF_W + 1)'(rst_page_room) :
      (BLOCK_OFF_W + 1)'(MAX_LEN);
  assign rst_end = restart.commit_time ? {1'b0, restart.off} :
      {1'b0, restart.off} + (BLOCK_OFF_W + 1)'(restart.len);
  assign rst_past_room = rst_end > rst_room;
  assign rst_cut_len = rst_past_room ? rst_room[BLOCK_OFF_W-1:0] : rst_end[BLOCK_OFF_W-1:0];

  // After an early redirect, the second parcel of a transfer past the room
  // is kept in a tail block at k+1 that starts at the room's end and falls
  // through, so a rewind through k completes the instruction with the right
  // parcel. The forward pointers then resume after the tail. A backend
  // restart needs no tail, because its flush leaves nothing of k owed. The
  // tail always replaces an entry, because predecode completed the
  // instruction with the parcel of k+1, and no micro-op line holds an
  // instruction split across a page end.
  logic rst_tail;
  idx_t tail_idx;
  wh_ftq_ptr_t rst_resume;

  assign rst_tail   = rst_mis && restart.src == FL_PREDECODE && rst_past_room;
  assign tail_idx   = ptr_idx(rst_next);
  assign rst_resume = rst_tail ? ptr_inc(rst_next) : rst_next;

  // The tail's block is written in the next cycle from registers, which
  // keeps the restart inputs and their hold padding off the adder and the
  // entry writes. Nothing reads the entry in that cycle, because every
  // pointer resumes after it and no restart point names a tail.
  logic tail_wr_q;
  idx_t tail_wr_idx_q;
  idx_t tail_base_idx_q;
  logic [BLOCK_OFF_W:0] tail_room_q;
  wh_block_t tail_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_wr_q <= 1'b0;
    end else begin
      tail_wr_q <= rst_tail;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_tail) begin
      tail_wr_idx_q <= tail_idx;
      tail_base_idx_q <= ptr_idx(rst_k);
      tail_room_q <= rst_room;
    end
  end

  always_comb begin
    tail_block = '0;
    tail_block.start = blk_q[tail_base_idx_q].start + VA_W'(tail_room_q);
    tail_block.len = BLOCK_OFF_W'(2);
    tail_block.target = tail_block.start + VA_W'(2);
  end

  assign ovr_take = ovr_valid && !rst_valid;
  assign ovr_next = ptr_inc(ovr_ptr);
  assign rew_take = flush.valid && !rst_valid &&
      (flush.src == FL_WATCHDOG || flush.src == FL_REFETCH);

  // Entries from this pointer on leave the queue in this cycle
  logic drop_valid;
  wh_ftq_ptr_t drop_ptr;

  assign drop_valid = rst_valid || ovr_take;
  assign drop_ptr   = rst_valid ? rst_next : ovr_next;

  // ---------------------------------------------------------------------------
  // PREDICTOR WRITE
  // ---------------------------------------------------------------------------
  logic wr_take;

  // The predictor offers its write before it knows of an override, so a
  // write that comes with one is dropped. Its block follows the overridden
  // one and is predicted again from the new next start.
  assign full = ptr_dist(bpu_q, head_q) == cnt_t'(ENTRIES);
  assign wr_ready = !full;
  assign wr_ptr = bpu_q;
  assign wr_take = wr_valid && wr_ready && !rst_valid && !ovr_valid;

  // ---------------------------------------------------------------------------
  // FETCH
  // ---------------------------------------------------------------------------
  // With nothing left to fetch, the block the predictor writes in this cycle
  // goes straight to F0. An override in the same cycle moves the fetch
  // pointer back, so the bypass waits.
  logic fetch_empty;
  logic bypass_ok;
  logic fetch_fire;

  // The write's valid comes last in the cycle, so it meets one gate.
  assign fetch_empty = fch_q == bpu_q;
  assign bypass_ok = fetch_empty && wr_ready && !ovr_valid;
  assign fetch_valid = !fetch_empty || (wr_valid && bypass_ok);
  assign fetch_ptr = fch_q;
  // A block that a restart cut is fetched again only by a rewind to a restart
  // point inside it. It must then be fetched as cut, because the uncut copy
  // can end inside the redirecting instruction or run past it. A block cut
  // at its room is fetched as falling through, so that the aligner completes
  // the split transfer from the tail block and redirects from there.
  // The queued block is finished first, so that the predictor's block meets
  // a single choice on its way to the port.
  wh_block_t fch_stored;

  always_comb begin
    idx_t fch_idx;
    fch_idx = ptr_idx(fch_q);
    fch_stored = blk_q[fch_idx];
    if (mis_q[fch_idx]) begin
      fch_stored.len = len_q[fch_idx];
      fch_stored.taken = outcome_q[fch_idx].taken && !past_room_q[fch_idx];
      fch_stored.cfi_off = outcome_q[fch_idx].off;
      fch_stored.cfi_kind = outcome_q[fch_idx].cfi;
      fch_stored.target = outcome_q[fch_idx].target;
      fch_stored.br_valid = blk_q[fch_idx].br_valid &&
          (blk_q[fch_idx].br_off < outcome_q[fch_idx].off ||
           (blk_q[fch_idx].br_off == outcome_q[fch_idx].off && !outcome_q[fch_idx].taken));
    end
  end

  assign fetch_block = fetch_empty ? wr_block : fch_stored;
  assign fetch_fire = fetch_valid && fetch_ready;
  assign owed = !fetch_empty;

  // ---------------------------------------------------------------------------
  // RUN-AHEAD
  // ---------------------------------------------------------------------------
  // One demand-class request per line a block touches. Blocks never cross a
  // page, so the second line differs from the first in the low index bits only.
  logic [VA_W-1:0] pf_start;
  logic [BLOCK_OFF_W-1:0] pf_len;
  line_t pf_line0;
  line_t pf_line1;
  logic [LINE_OFF_W:0] pf_end;
  logic pf_cross;
  logic pf_has;
  logic pf_dup0;
  logic pf_req_second;
  logic pf_skip;
  logic pf_done_block;
  logic ra_fire;
  wh_ftq_ptr_t pf_adv;
  logic pf_second_adv;

  assign pf_start = blk_q[ptr_idx(pf_q)].start;
  assign pf_len = blk_q[ptr_idx(pf_q)].len;
  assign pf_line0 = pf_start[VA_W-1:LINE_OFF_W];
  assign pf_line1 = {
    pf_line0[LINE_W-1:PAGE_OFF_W-LINE_OFF_W],
    pf_line0[PAGE_OFF_W-LINE_OFF_W-1:0] + (PAGE_OFF_W - LINE_OFF_W)'(1)
  };
  assign pf_end = {1'b0, pf_start[LINE_OFF_W-1:0]} + (LINE_OFF_W + 1)'(pf_len) -
      (LINE_OFF_W + 1)'(1);
  assign pf_cross = pf_len != '0 && pf_end[LINE_OFF_W];
  assign pf_has = pf_q != bpu_q;
  assign pf_dup0 = last_line_valid_q && last_line_q == pf_line0;

  // The first line is skipped when it repeats the last request.
  assign pf_req_second = pf_second_q || pf_dup0;
  assign pf_skip = !pf_second_q && pf_dup0 && !pf_cross;
  assign ra_valid = pf_has && !pf_skip;
  assign ra_fire = ra_valid && ra_ready;

  always_comb begin
    ra_req = '0;
    ra_req.va = {pf_req_second ? pf_line1 : pf_line0, {LINE_OFF_W{1'b0}}};
    ra_req.prefetch = 1'b0;
  end

  assign pf_done_block = pf_has && (pf_skip || (ra_fire && (pf_req_second || !pf_cross)));

  always_comb begin
    pf_adv = pf_q;
    pf_second_adv = pf_second_q;
    if (pf_done_block) begin
      pf_adv = ptr_inc(pf_q);
      pf_second_adv = 1'b0;
    end else if (ra_fire) begin
      pf_second_adv = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // TRAINING DISPATCH
  // ---------------------------------------------------------------------------
  // The youngest retired entry stays until a younger one retires, because a
  // watchdog or refetch restart point may still name it. A tail block is
  // freed without training, because no instruction starts in it and its
  // start can be that of a real block with its own entry in the predictor.
  logic t1_valid_q;
  wh_block_t t1_blk_q;
  logic [BLOCK_OFF_W-1:0] t1_len_q;
  logic t1_mis_q;
  outcome_t t1_outcome_q;
  logic t1_pd_have_q;
  logic [BPU_META_W-1:0] t1_meta;
  logic [PD_W-1:0] t1_pd_raw;

  logic t0_room;
  logic t0_want;
  logic t0_grant;
  logic pd_reload_rd_q;  // the predecode read port reloads a summary
  logic t0_issue;
  idx_t head_idx;

  assign head_idx = ptr_idx(head_q);
  assign t0_room  = ptr_dist(ret_q, head_q) >= cnt_t'(2) && (!t1_valid_q || train_ready);
  assign t0_want  = t0_room && !pd_reload_rd_q;
  assign t0_issue = t0_want && t0_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
    end else if (t0_issue) begin
      t1_valid_q <= !tail_q[head_idx];
    end else if (train_ready) begin
      t1_valid_q <= 1'b0;
    end
  end

  // The stage loads on every request, granted or not, because the grant
  // waits on a restart's checkpoint read. A request finds the stage empty or
  // leaving, and an ungranted one leaves it invalid.
  always_ff @(posedge clk) begin
    if (t0_want) begin
      t1_blk_q <= blk_q[head_idx];
      t1_len_q <= past_room_q[head_idx] ? len_q[head_idx] + BLOCK_OFF_W'(2) : len_q[head_idx];
      t1_mis_q <= mis_q[head_idx];
      t1_outcome_q <= outcome_q[head_idx];
      t1_pd_have_q <= pd_have_q[head_idx];
    end
  end

  // RAM read data is valid only in the cycle after the read, so a stalled
  // stage takes the predecode word from a hold register.
  logic t1_pd_fresh_q;
  logic [PD_W-1:0] t1_pd_hold_q;
  logic [PD_W-1:0] t1_pd_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_pd_fresh_q <= 1'b0;
    end else begin
      t1_pd_fresh_q <= t0_want;
    end
  end

  always_ff @(posedge clk) begin
    if (t1_pd_fresh_q) begin
      t1_pd_hold_q <= t1_pd_raw;
    end
  end

  assign t1_pd_word  = t1_pd_fresh_q ? t1_pd_raw : t1_pd_hold_q;

  assign train_valid = t1_valid_q;

  always_comb begin
    train = '0;
    train.start = t1_blk_q.start;
    train.len = t1_len_q;
    train.pred = t1_blk_q;
    train.pd = t1_pd_have_q ? wh_pd_info_t'(t1_pd_word) : '0;
    train.pd_valid = t1_pd_have_q;
    train.mispredict = t1_mis_q;
    if (t1_mis_q) begin
      train.mis_off = t1_outcome_q.off;
      train.mis_taken = t1_outcome_q.taken;
      train.mis_cfi = t1_outcome_q.cfi;
      train.mis_len = t1_outcome_q.len;
      train.mis_target = t1_outcome_q.target;
    end
    train.meta = t1_meta;
  end

  // ---------------------------------------------------------------------------
  // METADATA AND CHECKPOINTS
  // ---------------------------------------------------------------------------
  logic meta_keep;

  function automatic logic allocated(wh_ftq_ptr_t p, wh_ftq_ptr_t head, wh_ftq_ptr_t bpu);
    return ptr_dist(p, head) < ptr_dist(bpu, head);
  endfunction

  assign meta_keep = meta_valid && allocated(
      meta_ptr, head_q, bpu_q
  ) && !(drop_valid && not_younger(
      drop_ptr, meta_ptr, head_q
  ));

  wh_ftq_meta #(
      .ENTRIES(ENTRIES)
  ) u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(meta_keep),
      .wr_ptr(meta_ptr),
      .wr_meta(meta),
      .wr_ckpt(ckpt),
      .drop_valid(drop_valid),
      .drop_ptr(drop_ptr),
      .head_ptr(head_q),
      .ck_req(rst_valid),
      .ck_ptr(rst_k),
      .ck_have(meta_have_q[ptr_idx(rst_k)]),
      .ck_valid(ckpt_rd_valid),
      .ck_data(ckpt_rd_data),
      .tr_req(t0_want),
      .tr_idx(FTQ_IDX_W'(head_idx)),
      .tr_have(meta_have_q[head_idx]),
      .tr_grant(t0_grant),
      .tr_meta(t1_meta)
  );

  // ---------------------------------------------------------------------------
  // PREDECODE SUMMARIES
  // ---------------------------------------------------------------------------
  // The RAM row is read only once the summary has arrived.
  logic pd_keep;

  assign pd_keep = pd_valid && allocated(
      pd_ptr, head_q, bpu_q
  ) && !(rst_valid && not_younger(
      rst_next, pd_ptr, head_q
  )) && !(ovr_take && not_younger(
      ovr_ptr, pd_ptr, head_q
  ));

  // A block that both paths deliver in parts gets a summary from each. The
  // later one covers only its own part, so it is merged with the earlier one
  // rather than written over it. Training would otherwise lose the block's
  // first transfers, and the BTB entry with them the history bits they add.
  wh_pd_info_t pd_merged;

  // A rewind inside a block hands the rest of it to a path that summarizes
  // only that part, and the stored summary may have left the merge buffer by
  // then. The row is read back into the buffer two cycles after the rewind,
  // before either path can send the part, and takes the training read port
  // for that cycle.
  logic pd_reload_q;
  wh_ftq_ptr_t pd_reload_ptr_q;
  wh_ftq_ptr_t pd_load_ptr_q;
  idx_t pd_load_idx;
  logic pd_reload_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_reload_rd_q <= 1'b0;
      pd_reload_q <= 1'b0;
    end else begin
      pd_reload_rd_q <= rew_take && flush.off != '0;
      pd_reload_q <= pd_reload_rd_q && pd_have_q[ptr_idx(pd_reload_ptr_q)];
    end
  end

  always_ff @(posedge clk) begin
    if (rew_take) begin
      pd_reload_ptr_q <= flush.ptr;
    end
    if (pd_reload_rd_q) begin
      pd_load_ptr_q <= pd_reload_ptr_q;
    end
  end

  // A row rewritten in the reload cycle is no longer the block's.
  assign pd_load_idx = ptr_idx(pd_load_ptr_q);
  assign pd_reload_valid = pd_reload_q && !rst_valid && !(wr_take && wr_idx == pd_load_idx) &&
      !(ovr_take && ovr_idx == pd_load_idx);

  wh_ftq_pd_merge #(
      .DEPTH(PD_MERGE_DEPTH)
  ) u_pd_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pd_keep),
      .in_ptr(pd_ptr),
      .in_pd(pd),
      .ld_valid(pd_reload_valid),
      .ld_ptr(pd_load_ptr_q),
      .ld_pd(wh_pd_info_t'(t1_pd_raw)),
      .clr_a_valid(wr_take),
      .clr_a_idx(FTQ_IDX_W'(wr_idx)),
      .clr_b_valid(ovr_take || rst_tail),
      .clr_b_idx(FTQ_IDX_W'(rst_tail ? tail_idx : ovr_idx)),
      .out_pd(pd_merged)
  );

  wh_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(PD_W)
  ) u_pd_ram (
      .clk(clk),
      .re(pd_reload_rd_q || (t0_want && pd_have_q[head_idx])),
      .raddr(pd_reload_rd_q ? ptr_idx(pd_reload_ptr_q) : head_idx),
      .rdata(t1_pd_raw),
      .we(pd_keep),
      .waddr(ptr_idx(pd_ptr)),
      .wdata(pd_merged)
  );

  // ---------------------------------------------------------------------------
  // POINTER UPDATE
  // ---------------------------------------------------------------------------
  // Each pointer is worked out for both outcomes of this cycle's fetch or
  // write handshake, which the bypass ties to the predictor's write, so the
  // handshake only selects between finished results.
  wh_ftq_ptr_t fch_inc;
  wh_ftq_ptr_t bpu_inc;
  wh_ftq_ptr_t pf_inc;
  logic pf_trail;  // prefetch sits on the fetch block and stays there

  assign fch_inc  = ptr_inc(fch_q);
  assign bpu_inc  = ptr_inc(bpu_q);
  assign pf_inc   = ptr_inc(pf_q);
  assign pf_trail = (pf_q == fch_q) && !pf_done_block;

  // Fetch: an override of a fetched entry updates the copy in flight, so
  // fetch goes on after it; a rewind moves it back. The rewind is worked out
  // for both outcomes of the override, whose decision comes late from the
  // predictor's P2 and P3 compares and only selects the result.
  function automatic wh_ftq_ptr_t fetch_next(wh_ftq_ptr_t p);
    wh_ftq_ptr_t kept;
    wh_ftq_ptr_t moved;
    kept = p;
    if (rew_take && older_in_queue(flush.ptr, p, head_q)) begin
      kept = flush.ptr;
    end
    moved = ovr_next;
    if (rew_take && older_in_queue(flush.ptr, ovr_next, head_q)) begin
      moved = flush.ptr;
    end
    return (ovr_take && older_in_queue(ovr_ptr, p, head_q)) ? moved : kept;
  endfunction

  // Prefetch returns after an override of an entry it has passed.
  function automatic logic [FTQ_IDX_W+1:0] prefetch_next(wh_ftq_ptr_t p, logic second);
    wh_ftq_ptr_t n;
    logic s;
    n = p;
    s = second;
    if (ovr_take) begin
      if (older_in_queue(ovr_ptr, n, head_q)) begin
        n = ovr_next;
        s = 1'b0;
      end else if (n == ovr_ptr) begin
        s = 1'b0;
      end
    end
    return {n, s};
  endfunction

  wh_ftq_ptr_t fch_hold;
  wh_ftq_ptr_t fch_step;
  wh_ftq_ptr_t pf_hold;
  wh_ftq_ptr_t pf_step;
  logic pf_second_hold;
  logic pf_second_step;

  assign fch_hold = fetch_next(fch_q);
  assign fch_step = fetch_next(fch_inc);
  assign {pf_hold, pf_second_hold} = prefetch_next(pf_adv, pf_second_adv);
  assign {pf_step, pf_second_step} = prefetch_next(pf_inc, 1'b0);

  wh_ftq_ptr_t fch_n;
  wh_ftq_ptr_t bpu_n;
  wh_ftq_ptr_t ret_n;
  wh_ftq_ptr_t pf_n;
  logic pf_second_n;

  always_comb begin
    wh_ftq_ptr_t commit_next;

    fch_n = fetch_fire ? fch_step : fch_hold;
    if (rst_valid) begin
      fch_n = rst_resume;
    end

    // Predictor write pointer
    if (rst_valid) begin
      bpu_n = rst_resume;
    end else if (ovr_take) begin
      bpu_n = ovr_next;
    end else begin
      bpu_n = wr_take ? bpu_inc : bpu_q;
    end

    // Retire-through commit. A commit-time redirect retires everything
    // before its first dropped entry.
    ret_n = ret_q;
    commit_next = ptr_inc(wh_ftq_ptr_t'(commit.ftq_ptr));
    if (commit_valid && older_in_queue(ret_n, commit_next, head_q)) begin
      ret_n = commit_next;
    end
    if (rst_valid && restart.commit_time && older_in_queue(ret_n, rst_next, head_q)) begin
      ret_n = rst_next;
    end

    // Prefetch stays between fetch and the predictor. It can only fall
    // behind when it waits on the block F0 takes now.
    if (rst_valid) begin
      pf_n = rst_resume;
      pf_second_n = 1'b0;
    end else if (fetch_fire && pf_trail && !rew_take) begin
      pf_n = pf_step;
      pf_second_n = pf_second_step;
    end else begin
      pf_n = pf_hold;
      pf_second_n = pf_second_hold;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      ret_q <= '0;
      fch_q <= '0;
      pf_q <= '0;
      bpu_q <= '0;
      pf_second_q <= 1'b0;
      last_line_valid_q <= 1'b0;
      last_line_q <= '0;
    end else begin
      head_q <= t0_issue ? ptr_inc(head_q) : head_q;
      ret_q <= ret_n;
      fch_q <= fch_n;
      pf_q <= pf_n;
      bpu_q <= bpu_n;
      pf_second_q <= pf_second_n;
      // The I-cache empties its run-ahead filter on FENCE.I, which restarts.
      if (rst_valid) begin
        last_line_valid_q <= 1'b0;
      end else if (ra_fire) begin
        last_line_valid_q <= 1'b1;
        last_line_q <= ra_req.va[VA_W-1:LINE_OFF_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ENTRY UPDATE
  // ---------------------------------------------------------------------------
  idx_t rst_idx;
  outcome_t rst_outcome;

  assign wr_idx = ptr_idx(wr_ptr);
  assign ovr_idx = ptr_idx(ovr_ptr);
  assign rst_idx = ptr_idx(rst_k);
  assign rst_outcome = '{
          off: restart.off,
          taken: restart.taken,
          cfi: restart.cfi,
          len: restart.len,
          target: restart.pc
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mis_q <= '0;
      tail_q <= '0;
      pd_have_q <= '0;
      meta_have_q <= '0;
    end else begin
      if (wr_take) begin
        mis_q[wr_idx] <= 1'b0;
        tail_q[wr_idx] <= 1'b0;
        pd_have_q[wr_idx] <= 1'b0;
        meta_have_q[wr_idx] <= 1'b0;
      end
      if (pd_keep) begin
        pd_have_q[ptr_idx(pd_ptr)] <= 1'b1;
      end
      if (meta_keep) begin
        meta_have_q[ptr_idx(meta_ptr)] <= 1'b1;
      end
      if (ovr_take) begin
        mis_q[ovr_idx] <= 1'b0;
        tail_q[ovr_idx] <= 1'b0;
        pd_have_q[ovr_idx] <= 1'b0;
      end
      if (rst_mis) begin
        mis_q[rst_idx] <= 1'b1;
      end

      // Tail block
      if (rst_tail) begin
        mis_q[tail_idx] <= 1'b0;
        tail_q[tail_idx] <= 1'b1;
        pd_have_q[tail_idx] <= 1'b0;
        meta_have_q[tail_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tail_wr_q) begin
      blk_q[tail_wr_idx_q] <= tail_block;
      len_q[tail_wr_idx_q] <= tail_block.len;
      past_room_q[tail_wr_idx_q] <= 1'b0;
    end
    if (wr_take) begin
      blk_q[wr_idx] <= wr_block;
      len_q[wr_idx] <= wr_block.len;
      past_room_q[wr_idx] <= 1'b0;
    end
    if (ovr_take) begin
      blk_q[ovr_idx] <= ovr_block;
      len_q[ovr_idx] <= ovr_block.len;
      past_room_q[ovr_idx] <= 1'b0;
    end
    if (rst_mis || rst_commit_cut) begin
      len_q[rst_idx] <= rst_cut_len;
      past_room_q[rst_idx] <= rst_past_room;
    end
    if (rst_mis) begin
      outcome_q[rst_idx] <= rst_outcome;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Every entry leaves exactly once: a shadow allocation bit per entry,
  // set by a write and cleared by training dispatch or a flush, must agree
  // with the pointers.
  logic [ENTRIES-1:0] alloc_q;
  logic [ENTRIES-1:0] drop_mask;
  logic [ENTRIES-1:0] alloc_expect;

  always_comb begin
    cnt_t live;
    cnt_t keep;
    live = ptr_dist(bpu_q, head_q);
    keep = drop_valid ? ptr_dist(drop_ptr, head_q) : live;
    for (int i = 0; i < ENTRIES; i++) begin
      cnt_t pos;
      pos = (i >= 32'(head_idx)) ? cnt_t'(i) - cnt_t'(head_idx) :
          cnt_t'(i) + cnt_t'(ENTRIES) - cnt_t'(head_idx);
      alloc_expect[i] = pos < live;
      drop_mask[i] = drop_valid && pos >= keep && pos < live;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
    end else begin
      logic [ENTRIES-1:0] next;
      next = alloc_q & ~drop_mask;
      if (t0_issue) begin
        next[head_idx] = 1'b0;
      end
      if (wr_take) begin
        next[wr_idx] = 1'b1;
      end
      if (rst_tail) begin
        next[tail_idx] = 1'b1;
      end
      alloc_q <= next;
    end
  end

  // Cuts at the room by a backend restart, which no rewind passes
  logic [ENTRIES-1:0] backend_cut_q;
  idx_t fch_idx_now;
  idx_t fch_idx_next;

  assign fch_idx_now  = ptr_idx(fch_q);
  assign fch_idx_next = ptr_idx(fch_inc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backend_cut_q <= '0;
    end else if (rst_mis || rst_commit_cut) begin
      backend_cut_q[rst_idx] <= rst_past_room && !rst_tail;
    end
  end

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_alloc_matches_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_q == alloc_expect);
  a_no_double_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_take |-> !alloc_q[wr_idx] || drop_mask[wr_idx]);
  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    t0_issue |-> alloc_q[head_idx] && !drop_mask[head_idx]);
  a_drop_only_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (drop_mask & ~alloc_q) == '0);
  a_drop_not_retired :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> not_younger(
      ret_n, drop_ptr, head_q
  ));
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_dist(bpu_q, head_q) <= cnt_t'(ENTRIES));
  a_full_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
    full == (alloc_q == '1) && wr_ready == !full);
  a_empty_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) (head_q == bpu_q) == (alloc_q == '0));
  a_order_retire :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_dist(
      ret_q, head_q
  ) <= ptr_dist(
      bpu_q, head_q
  ));
  a_commit_not_past_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_dist(
      ret_q, head_q
  ) <= ptr_dist(
      fch_q, head_q
  ) + cnt_t'(1));
  a_order_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_dist(
      fch_q, head_q
  ) <= ptr_dist(
      bpu_q, head_q
  ));
  a_order_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_dist(
      fch_q, head_q
  ) <= ptr_dist(
      pf_q, head_q
  ) && ptr_dist(
      pf_q, head_q
  ) <= ptr_dist(
      bpu_q, head_q
  ));
  a_pointers_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(head_q[FTQ_IDX_W-1:0]) < ENTRIES && 32'(ret_q[FTQ_IDX_W-1:0]) < ENTRIES &&
    32'(fch_q[FTQ_IDX_W-1:0]) < ENTRIES && 32'(pf_q[FTQ_IDX_W-1:0]) < ENTRIES &&
    32'(bpu_q[FTQ_IDX_W-1:0]) < ENTRIES);
  a_input_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!ovr_valid || 32'(ovr_ptr[FTQ_IDX_W-1:0]) < ENTRIES) &&
    (!meta_valid || 32'(meta_ptr[FTQ_IDX_W-1:0]) < ENTRIES) &&
    (!pd_valid || 32'(pd_ptr[FTQ_IDX_W-1:0]) < ENTRIES) &&
    (!rst_valid || 32'(rst_k[FTQ_IDX_W-1:0]) < ENTRIES));
  a_owed_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) owed == (fch_q != bpu_q));
  a_commit_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> not_younger(
      ret_q, ptr_inc(wh_ftq_ptr_t'(commit.ftq_ptr)), head_q
  ));
  a_commit_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> ptr_dist(
      ptr_inc(wh_ftq_ptr_t'(commit.ftq_ptr)), head_q
  ) <= ptr_dist(
      fch_q, head_q
  ) + cnt_t'(1));
  a_override_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) ovr_take |-> allocated(
      ovr_ptr, head_q, bpu_q
  ) && not_younger(
      ret_q, ovr_ptr, head_q
  ));
  a_restart_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) rst_valid |-> allocated(
      rst_k, head_q, bpu_q
  ) || (!rst_keep_k && rst_k == bpu_q));
  a_rewind_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rew_take |-> not_younger(
      head_q, flush.ptr, head_q
  ) && not_younger(
      flush.ptr, fch_q, head_q
  ) && ptr_dist(
      ret_q, head_q
  ) <= ptr_dist(
      flush.ptr, head_q
  ) + cnt_t'(1));
  a_fetch_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_valid && !fetch_ready && !flush.valid && !ovr_valid |=> fetch_valid && fetch_ptr == $past(
      fetch_ptr
  ));
  a_train_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    train_valid && !train_ready |=> train_valid && train == $past(
      train
  ));
  a_ra_demand_class :
  assert property (@(posedge clk) disable iff (!rst_n) ra_valid |-> !ra_req.prefetch);
  a_ra_no_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
    ra_valid && last_line_valid_q |-> ra_req.va[VA_W-1:LINE_OFF_W] != last_line_q);
  a_ckpt_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_rd_valid |-> $past(rst_valid));
  a_block_len_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_take |-> wr_block.len != '0 && 32'(wr_block.len) <= MAX_BLOCK_BYTES);
  // The block after one cut at its room by an early redirect is its tail,
  // which starts at that room's end and replaces an allocated entry.
  a_tail_follows_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_valid && !fetch_empty && mis_q[fch_idx_now] && past_room_q[fch_idx_now] &&
    !backend_cut_q[fch_idx_now] && fch_inc != bpu_q |-> tail_q[fch_idx_next] &&
    blk_q[fch_idx_next].start == fetch_block.start + VA_W'(fetch_block.len));
  a_tail_replaces_entry :
  assert property (@(posedge clk) disable iff (!rst_n) rst_tail |-> allocated(
      rst_next, head_q, bpu_q
  ));
  // No restart point names a tail block. A free entry may keep a stale bit.
  a_rewind_not_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    rew_take && allocated(flush.ptr, head_q, bpu_q) |-> !tail_q[ptr_idx(flush.ptr)]);
  a_tail_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_valid && !fetch_empty && tail_q[fch_idx_now] |->
    fetch_block.len == BLOCK_OFF_W'(2) && !fetch_block.taken);
  a_fetch_in_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_valid |-> 32'(fetch_block.len) <= MAX_LEN &&
                    32'(fetch_block.start[PAGE_OFF_W-1:0]) + 32'(fetch_block.len) <= 1 << PAGE_OFF_W);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
