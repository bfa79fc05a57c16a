// Main BTB: one RAM per way, post-reset sweep, and a write queue for training that checks the set before it allocates.
module wh_bpu_btb
  import wh_pkg::*;
  import wh_bpu_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter int unsigned WQ_DEPTH = 4,
    localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1),
    localparam int unsigned CANDS = CFG.btb_ways + 1
) (
    input logic clk,
    input logic rst_n,

    // P1 read
    input logic read_req,
    input logic [VA_W-1:0] read_start,

    // P2 match, on the word read in the previous read cycle
    input logic [VA_W-1:0] match_start,
    input logic match_read,
    output logic hit,
    output logic [WAY_W-1:0] hit_way,
    output wh_bpu_entry_t hit_entry,
    output logic [WAY_W-1:0] alloc_way,
    output logic hit_known,  // hit_way is where the block will be written
    output logic dup,
    output logic [WAY_W-1:0] dup_way,
    output wh_bpu_entry_t cand_entry[CANDS],  // every way's word, then the forwarded write
    output logic [CANDS-1:0] cand_sel,  // one-hot, the candidate in hit_entry

    // Training writes
    input logic push_valid,
    input logic [VA_W-1:0] push_start,
    input logic [WAY_W-1:0] push_way,
    input logic push_alloc,
    input logic push_clear,
    input logic [WAY_W-1:0] push_clear_way,
    input wh_bpu_entry_t push_entry,
    output logic [WQ_CNT_W-1:0] queue_count,
    output logic queue_full,

    output logic sweep_done
);

  localparam int unsigned SETS = CFG.btb_sets;
  localparam int unsigned WAYS = CFG.btb_ways;
  localparam int unsigned IDX_W = $clog2(SETS);
  localparam int unsigned WIN_BITS = $clog2(CFG.fetch_bytes);
  localparam int unsigned LOW_W = WIN_BITS - 1;
  localparam int unsigned UP_LSB = WIN_BITS + IDX_W;
  localparam int unsigned UP_W = VA_W - UP_LSB;
  localparam int unsigned FOLD_W = BTB_TAG_W - LOW_W;
  localparam int unsigned WORD_W = $bits(wh_bpu_btb_word_t);
  localparam int unsigned WQ_PTR_W = $clog2(WQ_DEPTH);

  // ---------------------------------------------------------------------------
  // INDEX AND TAG
  // ---------------------------------------------------------------------------
  // The parcel offset inside the window is folded into the top index bits, so
  // that blocks starting after a taken transfer spread over the sets.
  // Each hash reads its own part of the address.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IDX_W-1:0] set_index(input logic [VA_W-1:0] start);
    return start[WIN_BITS+:IDX_W] ^ (IDX_W'(start[WIN_BITS-1:1]) << (IDX_W - LOW_W));
  endfunction

  function automatic logic [BTB_TAG_W-1:0] set_tag(input logic [VA_W-1:0] start);
    logic [FOLD_W-1:0] fold;
    fold = '0;
    for (int i = 0; i < UP_W; i++) begin
      fold[i%FOLD_W] ^= start[UP_LSB+i];
    end
    return {fold, start[WIN_BITS-1:1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // SWEEP
  // ---------------------------------------------------------------------------
  logic [IDX_W-1:0] sweep_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_idx  <= '0;
      sweep_done <= 1'b0;
    end else if (!sweep_done) begin
      sweep_idx <= sweep_idx + IDX_W'(1);
      if (sweep_idx == IDX_W'(SETS - 1)) begin
        sweep_done <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE QUEUE
  // ---------------------------------------------------------------------------
  // A push for a block already waiting replaces that word and keeps its way,
  // so a block retiring many times in a row keeps at most one write queued.
  logic [WQ_DEPTH-1:0] q_valid;
  logic [IDX_W-1:0] q_idx[WQ_DEPTH];
  logic [WAY_W-1:0] q_way[WQ_DEPTH];
  logic [WQ_DEPTH-1:0] q_probe;  // the set must be read before the write
  logic [WQ_DEPTH-1:0] q_clear;
  logic [WAY_W-1:0] q_clear_way[WQ_DEPTH];
  wh_bpu_btb_word_t q_word[WQ_DEPTH];
  logic [WQ_PTR_W-1:0] q_head;
  logic [WQ_PTR_W-1:0] q_tail;

  logic [IDX_W-1:0] push_idx;
  wh_bpu_btb_word_t push_word;
  logic push_take;
  logic pop;
  logic [WQ_DEPTH-1:0] merge_match;
  logic merge;
  logic [WQ_PTR_W-1:0] merge_slot;

  assign push_idx = set_index(push_start);

  always_comb begin
    push_word.valid = 1'b1;
    push_word.tag   = set_tag(push_start);
    push_word.entry = push_entry;
  end

  // Training writes that arrive during the sweep are dropped. The queue
  // cannot drain while the sweep owns the port, and a full queue would hold
  // back training, which frees FTQ entries, until the sweep ends.
  logic probe_rd;
  logic probe_wait;
  logic probe_done;
  logic [WAY_W-1:0] probe_way;
  logic probe_dup;
  logic [WAY_W-1:0] probe_dup_way;
  logic [WAY_W-1:0] head_way;
  logic head_clear;
  logic [WAY_W-1:0] head_clear_way;

  // The probe result is used in the cycle after the probe read, and the
  // write goes out in that same cycle when the port is free.
  assign push_take = push_valid && sweep_done;
  assign probe_done = probe_wait;
  assign probe_rd = sweep_done && !read_req && q_valid[q_head] && q_probe[q_head] && !probe_wait;
  assign pop = sweep_done && !read_req && q_valid[q_head] && (!q_probe[q_head] || probe_done);
  assign head_way = probe_done ? probe_way : q_way[q_head];
  assign head_clear = probe_done ? probe_dup : q_clear[q_head];
  assign head_clear_way = probe_done ? probe_dup_way : q_clear_way[q_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_wait <= 1'b0;
    end else begin
      probe_wait <= probe_rd;
    end
  end

  always_comb begin
    merge_slot = '0;
    for (int i = 0; i < WQ_DEPTH; i++) begin
      merge_match[i] = q_valid[i] && (q_idx[i] == push_idx) &&
                       (q_word[i].tag == push_word.tag) && !(pop && (WQ_PTR_W'(i) == q_head));
      if (merge_match[i]) begin
        merge_slot = WQ_PTR_W'(i);
      end
    end
    merge = push_take && (|merge_match);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid <= '0;
      q_head  <= '0;
      q_tail  <= '0;
    end else begin
      if (pop) begin
        q_valid[q_head] <= 1'b0;
        q_head <= q_head + WQ_PTR_W'(1);
      end
      if (push_take && !merge) begin
        q_valid[q_tail] <= 1'b1;
        q_tail <= q_tail + WQ_PTR_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_take) begin
      if (merge) begin
        q_word[merge_slot] <= push_word;
      end else begin
        q_idx[q_tail] <= push_idx;
        q_way[q_tail] <= push_way;
        q_word[q_tail] <= push_word;
        q_probe[q_tail] <= push_alloc;
        q_clear[q_tail] <= push_clear && (push_clear_way != push_way);
        q_clear_way[q_tail] <= push_clear_way;
      end
    end
    // The probe result names the way, and any second copy is cleared.
    if (probe_done && !pop) begin
      q_probe[q_head] <= 1'b0;
      q_way[q_head] <= probe_way;
      q_clear[q_head] <= probe_dup;
      q_clear_way[q_head] <= probe_dup_way;
    end
  end

  always_comb begin
    queue_count = '0;
    for (int i = 0; i < WQ_DEPTH; i++) begin
      queue_count = queue_count + WQ_CNT_W'(q_valid[i]);
    end
  end

  assign queue_full = &q_valid;

  // ---------------------------------------------------------------------------
  // DUPLICATE REPAIR
  // ---------------------------------------------------------------------------
  // Training reads the set before it allocates, so only an upset can make two
  // ways of a set match one block. The lookup that sees it takes the lowest
  // way and records the others here, and they are cleared in the next cycle
  // the port is idle. One set is repaired at a time; a duplicate found while
  // another waits is caught again at its next lookup.
  logic repair_q;
  logic [IDX_W-1:0] repair_idx_q;
  logic [WAYS-1:0] repair_mask_q;
  logic repair_go;
  logic repair_take;
  logic [WAYS-1:0] match_extra;  // matching ways above the lowest
  logic [IDX_W-1:0] match_idx;

  assign repair_go   = repair_q && sweep_done && !read_req && !pop && !probe_rd;
  assign repair_take = match_read && (match_extra != '0) && (!repair_q || repair_go);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_q <= 1'b0;
    end else if (repair_take) begin
      repair_q <= 1'b1;
    end else if (repair_go) begin
      repair_q <= 1'b0;
    end
  end

  // A queued write that lands in a recorded way is newer than the duplicate,
  // so that way is dropped from the repair.
  logic [IDX_W-1:0] repair_idx_d;
  logic [ WAYS-1:0] repair_mask_d;

  always_comb begin
    repair_idx_d  = repair_take ? match_idx : repair_idx_q;
    repair_mask_d = repair_take ? match_extra : repair_mask_q;
    if (pop && q_idx[q_head] == repair_idx_d) begin
      repair_mask_d[head_way] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    repair_idx_q  <= repair_idx_d;
    repair_mask_q <= repair_mask_d;
  end

  // ---------------------------------------------------------------------------
  // WAY RAMS
  // ---------------------------------------------------------------------------
  logic [IDX_W-1:0] read_idx;
  wh_bpu_btb_word_t rdata[WAYS];

  assign read_idx = set_index(read_start);

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic req;
    logic we;
    logic [IDX_W-1:0] addr;
    logic [WORD_W-1:0] wdata;
    logic [WORD_W-1:0] word;

    logic keep;
    logic clear;
    logic repair;

    always_comb begin
      keep = pop && (head_way == WAY_W'(w));
      clear = pop && head_clear && (head_clear_way == WAY_W'(w));
      repair = repair_go && repair_mask_q[w];
      we = !sweep_done || keep || clear || repair;
      req = read_req || we || probe_rd;
      addr = read_idx;
      wdata = '0;
      if (!sweep_done) begin
        addr = sweep_idx;
      end else if (repair) begin
        addr = repair_idx_q;
      end else if (we || probe_rd) begin
        addr = q_idx[q_head];
        if (keep) begin
          wdata = q_word[q_head];
        end
      end
    end

    wh_ram_1rw #(
        .DEPTH(SETS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk(clk),
        .req(req),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .rdata(word)
    );

    assign rdata[w] = wh_bpu_btb_word_t'(word);
  end

  // ---------------------------------------------------------------------------
  // P2 MATCH
  // ---------------------------------------------------------------------------
  logic [BTB_TAG_W-1:0] match_tag;
  logic [WAYS-1:0] way_match;
  logic [WAYS-1:0] way_free;
  logic [WAY_W-1:0] free_way;
  logic free_found;
  logic [WAY_W-1:0] rotate;

  assign match_idx = set_index(match_start);

  // A queued write for the block is newer than the RAM word, so it is
  // forwarded. Without it the uBTB, written at once, and the BTB would
  // disagree until the write drains, and P2 would override with old data.
  // The tag and the queue search are worked out in the read cycle against
  // the queue as that cycle's pop and push leave it, so that P2 starts from
  // registers. A P2 match always follows the read one cycle later.
  logic [BTB_TAG_W-1:0] read_tag;
  logic [WQ_DEPTH-1:0] fwd_next;
  logic [WQ_DEPTH-1:0] fwd_q;
  logic [WQ_DEPTH-1:0] fwd_match;
  logic fwd_hit;
  logic [WQ_PTR_W-1:0] fwd_slot;

  assign read_tag = set_tag(read_start);

  always_comb begin
    for (int i = 0; i < WQ_DEPTH; i++) begin
      fwd_next[i] = (q_valid[i] && !(pop && (WQ_PTR_W'(i) == q_head)) && (q_idx[i] == read_idx) &&
                     (q_word[i].tag == read_tag)) ||
          (push_take && !merge && (WQ_PTR_W'(i) == q_tail) && (push_idx == read_idx) &&
           (push_word.tag == read_tag));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_q <= '0;
      match_tag <= '0;
    end else begin
      fwd_q <= fwd_next;
      match_tag <= read_tag;
    end
  end

  // The forwarded word is copied in the read cycle as this cycle's push
  // leaves its slot, so that the P2 block former starts from a register
  // instead of the slot select.
  logic [WQ_PTR_W-1:0] fwd_next_slot;
  wh_bpu_entry_t fwd_entry_next;
  wh_bpu_entry_t fwd_entry_q;

  always_comb begin
    fwd_next_slot = '0;
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (fwd_next[i]) begin
        fwd_next_slot = WQ_PTR_W'(i);
      end
    end
    fwd_entry_next = q_word[fwd_next_slot].entry;
    if (push_take && (merge ? (merge_slot == fwd_next_slot) : (q_tail == fwd_next_slot))) begin
      fwd_entry_next = push_entry;
    end
  end

  always_ff @(posedge clk) begin
    fwd_entry_q <= fwd_entry_next;
  end

  always_comb begin
    fwd_slot = '0;
    for (int i = 0; i < WQ_DEPTH; i++) begin
      fwd_match[i] = match_read && fwd_q[i];
      if (fwd_match[i]) begin
        fwd_slot = WQ_PTR_W'(i);
      end
    end
    fwd_hit = |fwd_match;
  end

  // Should an upset make two ways match, the lowest wins. The block's
  // training also clears the second one if the repair has not yet done so.
  always_comb begin
    hit = 1'b0;
    hit_way = '0;
    free_way = '0;
    free_found = 1'b0;
    dup = 1'b0;
    dup_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      way_match[w] = match_read && rdata[w].valid && (rdata[w].tag == match_tag);
      way_free[w]  = match_read && !rdata[w].valid;
      if (way_match[w]) begin
        dup = hit;
        dup_way = hit ? hit_way : dup_way;
        hit = 1'b1;
        hit_way = WAY_W'(w);
      end
      if (way_free[w]) begin
        free_found = 1'b1;
        free_way   = WAY_W'(w);
      end
    end
    hit_entry = hit ? rdata[hit_way].entry : '0;
    hit_known = 1'b1;
    if (fwd_hit) begin
      hit = 1'b1;
      hit_way = q_way[fwd_slot];
      hit_entry = q_word[fwd_slot].entry;
      hit_known = !q_probe[fwd_slot];
      dup = 1'b0;
    end
    alloc_way = free_found ? free_way : rotate;
  end

  // The same choice as one-hot bits over the raw words, so that a user can
  // work on every candidate beside the tag compare and select late.
  always_comb begin
    cand_sel = '0;
    for (int w = 0; w < WAYS; w++) begin
      cand_entry[w] = rdata[w].entry;
      cand_sel[w] = !fwd_hit && way_match[w] && ((way_match & ((WAYS'(1) << w) - WAYS'(1))) == '0);
    end
    cand_entry[WAYS] = fwd_entry_q;
    cand_sel[WAYS]   = fwd_hit;
  end

  always_comb begin
    match_extra = '0;
    for (int w = 0; w < WAYS; w++) begin
      match_extra[w] = way_match[w] && ((way_match & ((WAYS'(1) << w) - WAYS'(1))) != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // PROBE BEFORE ALLOCATION
  // ---------------------------------------------------------------------------
  logic [BTB_TAG_W-1:0] probe_tag;
  logic [WAYS-1:0] probe_match;
  logic probe_hit;
  logic probe_free_found;
  logic [WAY_W-1:0] probe_free_way;

  assign probe_tag = q_word[q_head].tag;

  always_comb begin
    probe_hit = 1'b0;
    probe_way = q_way[q_head];
    probe_dup = 1'b0;
    probe_dup_way = '0;
    probe_free_found = 1'b0;
    probe_free_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      probe_match[w] = rdata[w].valid && (rdata[w].tag == probe_tag);
      if (probe_match[w]) begin
        probe_dup = probe_hit;
        probe_dup_way = probe_hit ? probe_way : probe_dup_way;
        probe_hit = 1'b1;
        probe_way = WAY_W'(w);
      end
      if (!rdata[w].valid) begin
        probe_free_found = 1'b1;
        probe_free_way   = WAY_W'(w);
      end
    end
    if (!probe_hit && probe_free_found) begin
      probe_way = probe_free_way;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate <= '0;
    end else if (match_read) begin
      rotate <= (32'(rotate) == WAYS - 1) ? '0 : rotate + WAY_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (WAYS <= MAX_BTB_WAYS && WAYS > 1);
    assert ((1 << IDX_W) == SETS);
    assert (IDX_W >= LOW_W);
  end

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_no_read_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) read_req |-> sweep_done);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_take && !merge |-> !queue_full || pop);
  a_queue_empty_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_done |-> queue_count == '0);
  a_pop_not_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !read_req);
  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_count != '0) |-> q_valid[q_head]);
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= WQ_DEPTH);
  a_fwd_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fwd_match));
  a_fwd_lookahead :
  assert property (@(posedge clk) disable iff (!rst_n) match_read |-> match_tag == set_tag(
      match_start
  ) && fwd_match == (q_valid & fwd_search(
      match_start
  )));
  a_fwd_copy :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_hit |-> fwd_entry_q == q_word[fwd_slot].entry);
  a_cand_sel :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      cand_sel
  ) && (hit == (cand_sel != '0)));
  a_hit_needs_read :
  assert property (@(posedge clk) disable iff (!rst_n) hit |-> match_read);

  // Benches that flip RAM bits can make two ways match, so the checks for no
  // duplicate at all run only without them. The prediction checks after them
  // hold in every run.
  function automatic logic [WQ_DEPTH-1:0] fwd_search(input logic [VA_W-1:0] start);
    for (int i = 0; i < WQ_DEPTH; i++) begin
      fwd_search[i] = (q_idx[i] == set_index(start)) && (q_word[i].tag == set_tag(start));
    end
  endfunction

  bit upsets;
  initial upsets = $test$plusargs("flip_pm") || $test$plusargs("plant_dup");

  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) !upsets |-> $onehot0(way_match));
  a_probe_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) probe_done && !upsets |-> $onehot0(
      probe_match
  ));
  a_hit_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
    hit && !fwd_hit |-> way_match[hit_way] && (way_match & ((WAYS'(1) << hit_way) - WAYS'(1))) == '0);
  a_hit_one_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    hit && !fwd_hit |-> hit_entry == rdata[hit_way].entry);
  a_dup_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
    match_read && match_extra != '0 |=> repair_q);
  a_repair_keeps_hit :
  assert property (@(posedge clk) disable iff (!rst_n) repair_take |-> !match_extra[hit_way] || fwd_hit);
  a_probe_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
    probe_done && probe_hit |-> (probe_match & ((WAYS'(1) << probe_way) - WAYS'(1))) == '0);
  a_probe_alone :
  assert property (@(posedge clk) disable iff (!rst_n) probe_done |-> !match_read);
  a_clear_other_way :
  assert property (@(posedge clk) disable iff (!rst_n) pop && head_clear |-> head_clear_way != head_way);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
