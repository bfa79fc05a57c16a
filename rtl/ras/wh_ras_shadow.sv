// Shadow call stack: committed calls and returns from the training stream, return checks, resynchronization and the word cache.
module wh_ras_shadow
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_BUILD,
    parameter type train_t = wh_train_t,
    localparam int unsigned ENTRIES = CFG.shadow_entries,
    localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES),
    localparam int unsigned DEPTH_W = ENTRY_IDX_W + 2,
    localparam int unsigned WORD_ENTRIES = 4,
    localparam int unsigned WORDS = ENTRIES / WORD_ENTRIES,
    localparam int unsigned TARGET_W = VA_W - 1,  // call target without its zero bit
    localparam int unsigned WORD_IDX_W = ENTRY_IDX_W - 2,
    localparam int unsigned HELD = 8,
    parameter int unsigned FAR = 0,  // words held for the walker alone
    localparam int unsigned WALK_WORDS = HELD + FAR
) (
    input logic clk,
    input logic rst_n,

    // Retired blocks, of which the block's range, prediction and outcome are used
    input  logic   train_valid,
    output logic   train_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  train_t train,
    /* verilator lint_on UNUSEDSIGNAL */

    // Speculative side
    input logic [DEPTH_W-1:0] spec_cursor,  // speculative numbering
    output logic [HELD-1:0] held_valid,
    output logic [WORD_IDX_W-1:0] held_tag[HELD],
    output logic [WORD_ENTRIES-1:0][VA_W-1:0] held_data[HELD],
    output logic [DEPTH_W-1:0] depth,  // committed depth, own numbering
    output logic [ENTRY_IDX_W:0] count,  // entries that survive below and at depth
    output logic unsynced,
    output logic [DEPTH_W-1:0] sync_floor,  // unknown region at and below, while unsynced
    output logic [DEPTH_W-1:0] offset,  // speculative depth minus own depth
    output logic [DEPTH_W-1:0] clamp_depth,  // speculative numbering, queued update included
    output logic call_commit,

    // Every held word, as the walker port reads them
    output logic [WALK_WORDS-1:0] walk_valid,
    output logic [WORD_IDX_W-1:0] walk_tag[WALK_WORDS],
    output logic [WORD_ENTRIES-1:0][VA_W-1:0] walk_data[WALK_WORDS],
    output logic [WORD_ENTRIES-1:0][TARGET_W-1:0] walk_target[WALK_WORDS],

    output wh_err_t err,
    output logic ev_mismatch
);

  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [WORD_ENTRIES-1:0][VA_W-1:0] word_t;
  typedef logic [WORD_ENTRIES-1:0][TARGET_W-1:0] target_word_t;
  typedef logic [ENTRY_IDX_W:0] count_t;
  typedef logic [$clog2(HELD)-1:0] held_idx_t;

  localparam int unsigned SCAN = CFG.shadow_scan;
  localparam int unsigned NEED = 3;  // words kept around each cursor

  // Depths wrap around the RAM, and the word index drops the entry offset.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_idx_t word_of(depth_t d);
    return d[ENTRY_IDX_W-1:2];
  endfunction

  function automatic depth_t word_span(depth_t hi);
    return depth_t'(hi[1:0]) + depth_t'(1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // COMMIT DECODE
  // ---------------------------------------------------------------------------
  // A block ends with at most one taken call or return, from the mispredict
  // outcome or the predicted taken slot. Transfers before it that the
  // predecode summary lists went to their fall-through, since anything else
  // would have redirected and cut the block there, so they are applied
  // first with the fall-through as their target. Up to three updates of one
  // block are queued, one applied at a time.
  localparam int unsigned UPDATES = 3;

  typedef struct packed {
    wh_ras_op_e op;
    logic [VA_W-1:0] push_addr;
    logic [VA_W-1:0] target;
    logic [VA_W-1:0] inst_pc;
  } update_t;

  logic c1_valid_q;
  wh_ras_op_e c1_op_q;
  logic [VA_W-1:0] c1_push_addr_q;
  logic [VA_W-1:0] c1_target_q;
  logic [VA_W-1:0] c1_inst_pc_q;
  logic [UPDATES-2:0] queue_valid_q;
  update_t queue_q[UPDATES-1];

  logic last_valid;
  logic [BLOCK_OFF_W-1:0] last_off;
  logic last_update_valid;
  update_t last_update;
  logic [1:0] fall_valid;
  update_t fall[2];
  logic [UPDATES-1:0] dec_valid;
  update_t dec[UPDATES];
  update_t dec_list[UPDATES];
  logic [1:0] dec_count;

  // Final transfer of the block
  always_comb begin
    logic [3:0] inst_len;
    wh_cfi_e kind;
    kind = train.pred.cfi_kind;
    inst_len = 4'(train.pred.len - train.pred.cfi_off);
    last_off = train.pred.cfi_off;
    last_valid = train.pred.taken && train.pred.cfi_off < train.len;
    last_update.target = train.pred.target;
    // The slot's size and kind may be those of other code at the same
    // address, so the predecoded instruction at the slot wins.
    for (int i = 0; i < 2; i++) begin
      if (train.pd_valid && train.pd.cfi_valid[i] && train.pd.cfi_off[i] == train.pred.cfi_off) begin
        kind = train.pd.cfi_kind[i];
        inst_len = train.pd.cfi_len[i];
      end
    end
    if (train.mispredict) begin
      kind = train.mis_cfi;
      inst_len = train.mis_len;
      last_off = train.mis_off;
      last_valid = train.mis_off < train.len;
      last_update.target = train.mis_target;
    end
    last_update_valid = last_valid && ras_op_of(kind) != RAS_NONE;
    last_update.op = ras_op_of(kind);
    last_update.inst_pc = train.start + VA_W'(last_off);
    last_update.push_addr = last_update.inst_pc + VA_W'(inst_len);
  end

  // Transfers to the fall-through ahead of it
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      fall_valid[i] = train.pd_valid && train.pd.cfi_valid[i] &&
          train.pd.cfi_off[i] < (last_valid ? last_off : train.len) &&
          ras_op_of(train.pd.cfi_kind[i]) != RAS_NONE;
      fall[i].op = ras_op_of(train.pd.cfi_kind[i]);
      fall[i].inst_pc = train.start + VA_W'(train.pd.cfi_off[i]);
      fall[i].push_addr = fall[i].inst_pc + VA_W'(train.pd.cfi_len[i]);
      fall[i].target = fall[i].push_addr;
    end
  end

  assign dec_valid = {last_update_valid, fall_valid};
  assign dec = '{fall[0], fall[1], last_update};

  // In program order, empty places dropped
  always_comb begin
    dec_count = '0;
    for (int j = 0; j < UPDATES; j++) begin
      dec_list[j] = last_update;
    end
    for (int i = 0; i < UPDATES; i++) begin
      if (dec_valid[i]) begin
        dec_list[dec_count] = dec[i];
        dec_count = dec_count + 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT SKID
  // ---------------------------------------------------------------------------
  // A block the update stage cannot take waits, decoded, in one register, so
  // that train_ready comes from a flop and never from the stage's progress.
  // A waiting block counts as one still held by the FTQ. A block without
  // calls or returns is taken and dropped even while the stage is busy.
  logic skid_valid_q;
  logic [1:0] skid_count_q;
  update_t skid_list_q[UPDATES];
  logic take_valid;
  logic take_ready;
  logic [1:0] take_count;
  update_t take_list[UPDATES];
  logic train_fire;

  assign train_ready = !skid_valid_q;
  assign take_valid  = skid_valid_q || train_valid;
  assign take_count  = skid_valid_q ? skid_count_q : dec_count;
  assign take_list   = skid_valid_q ? skid_list_q : dec_list;
  assign train_fire  = take_valid && take_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q) begin
      skid_valid_q <= !take_ready;
    end else begin
      skid_valid_q <= train_valid && !take_ready && dec_count != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!skid_valid_q && train_valid) begin
      skid_count_q <= dec_count;
      skid_list_q  <= dec_list;
    end
  end

  logic c1_go;
  logic c1_done;
  logic c1_next;  // a queued update of the same block follows

  assign c1_next    = queue_valid_q[0];
  assign take_ready = (!c1_valid_q || c1_done) && !c1_next;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  depth_t depth_q;
  count_t count_q;
  logic unsynced_q;
  depth_t floor_q;
  depth_t offset_q;

  logic [HELD-1:0] held_valid_q;
  word_idx_t held_tag_q[HELD];
  word_t held_data_q[HELD];
  target_word_t held_target_q[HELD];

  typedef enum logic [1:0] {
    SEARCH_IDLE,
    SEARCH_READ,
    SEARCH_DONE
  } search_state_e;

  search_state_e search_q;
  depth_t search_rd_hi_q;  // highest depth of the next word to read
  depth_t search_rd_left_q;  // entries still to read
  depth_t search_hi_q;  // highest depth of the word compared next
  depth_t search_left_q;  // entries still to compare, this word included
  logic search_compare_q;  // the read data of a search arrives in this cycle
  logic search_hit_q;
  depth_t search_hit_depth_q;

  // ---------------------------------------------------------------------------
  // WORD LOOKUP
  // ---------------------------------------------------------------------------
  function automatic logic in_window(depth_t d, depth_t top, count_t n);
    depth_t below;
    below = top - d;
    return {1'b0, below} < {{(DEPTH_W - ENTRY_IDX_W) {1'b0}}, n};
  endfunction

  logic [HELD-1:0] held_hit_word[NEED];
  logic [NEED-1:0] commit_need;
  logic [NEED-1:0] commit_have;
  word_idx_t commit_word[NEED];
  logic [NEED-1:0] spec_need;
  logic [NEED-1:0] spec_have;
  word_idx_t spec_word[NEED];
  depth_t spec_top;

  // Highest depth of each word the commit side may touch next
  depth_t commit_hi[NEED];
  depth_t spec_hi[NEED];

  // Word above the top, by the depth its last entry had one lap ago
  depth_t next_hi;
  word_idx_t next_word;
  logic next_need;
  logic next_have;

  assign next_hi = {depth_q[DEPTH_W-1:2], 2'b00} + depth_t'(2 * WORD_ENTRIES - 1) - depth_t'(ENTRIES);
  assign next_word = word_of(next_hi);
  assign next_need = in_window(next_hi, depth_q, count_q);

  always_comb begin
    next_have = 1'b0;
    for (int h = 0; h < HELD; h++) begin
      next_have |= held_valid_q[h] && held_tag_q[h] == next_word;
    end
  end

  assign spec_top = spec_cursor - offset_q;

  always_comb begin
    for (int i = 0; i < NEED; i++) begin
      commit_hi[i] = depth_q;
      spec_hi[i]   = spec_top;
      if (i > 0) begin
        commit_hi[i] = {depth_q[DEPTH_W-1:2], 2'b00} - depth_t'(WORD_ENTRIES * (i - 1) + 1);
        spec_hi[i]   = {spec_top[DEPTH_W-1:2], 2'b00} - depth_t'(WORD_ENTRIES * (i - 1) + 1);
      end
      commit_word[i] = word_of(commit_hi[i]);
      spec_word[i] = word_of(spec_hi[i]);
      commit_need[i] = in_window(commit_hi[i], depth_q, count_q);
      spec_need[i] = in_window(spec_hi[i], depth_q, count_q) &&
          !(unsynced_q && !in_window(spec_hi[i], depth_q, count_t'(depth_q - floor_q)));
      commit_have[i] = 1'b0;
      spec_have[i] = 1'b0;
      for (int h = 0; h < HELD; h++) begin
        held_hit_word[i][h] = held_valid_q[h] && held_tag_q[h] == commit_word[i];
        commit_have[i] |= held_hit_word[i][h];
        spec_have[i] |= held_valid_q[h] && held_tag_q[h] == spec_word[i];
      end
    end
  end

  // Entry at a depth from the held words
  function automatic logic [VA_W-1:0] held_entry(depth_t d, logic [HELD-1:0] valid,
                                                 word_idx_t tags[HELD], word_t data[HELD]);
    logic [VA_W-1:0] value;
    value = '0;
    for (int h = 0; h < HELD; h++) begin
      if (valid[h] && tags[h] == word_of(d)) begin
        value = data[h][d[1:0]];
      end
    end
    return value;
  endfunction

  // Entries no cursor needs may be replaced
  logic [HELD-1:0] held_free;

  always_comb begin
    for (int h = 0; h < HELD; h++) begin
      held_free[h] = !held_valid_q[h];
      if (held_valid_q[h]) begin
        held_free[h] = 1'b1;
        for (int i = 0; i < NEED; i++) begin
          if (held_tag_q[h] == commit_word[i] || held_tag_q[h] == spec_word[i]) begin
            held_free[h] = 1'b0;
          end
        end
        if (next_need && held_tag_q[h] == next_word) begin
          held_free[h] = 1'b0;
        end
      end
    end
  end

  // The commit side allocates from the low end and the read capture from the
  // high end, so both can take a free entry in one cycle.
  logic low_free_valid;
  held_idx_t low_free;
  logic high_free_valid;
  held_idx_t high_free;

  always_comb begin
    low_free_valid = 1'b0;
    low_free = '0;
    high_free_valid = 1'b0;
    high_free = '0;
    for (int h = HELD - 1; h >= 0; h--) begin
      if (held_free[h]) begin
        low_free_valid = 1'b1;
        low_free = held_idx_t'(h);
      end
    end
    for (int h = 0; h < HELD; h++) begin
      if (held_free[h]) begin
        high_free_valid = 1'b1;
        high_free = held_idx_t'(h);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COMMIT APPLY
  // ---------------------------------------------------------------------------
  logic words_ready;
  logic push_crosses;
  logic searching;
  logic pop_op;
  logic push_op;
  logic pop_in_window;
  logic pop_search;
  logic [VA_W-1:0] popped;
  logic scan_found;
  depth_t scan_levels;

  assign searching = search_q != SEARCH_IDLE;
  // Once the stack has wrapped, the word above the top still holds entries
  // of the window from the last lap, so a push into it needs the word held.
  assign push_crosses = c1_op_q == RAS_PUSH && depth_q[1:0] == 2'd3;
  assign words_ready = (commit_have[0] || !commit_need[0]) && (commit_have[1] || !commit_need[1]) &&
      !(push_crosses && next_need && !next_have);
  assign c1_go = c1_valid_q && words_ready && !searching;
  assign pop_op = c1_op_q == RAS_POP || c1_op_q == RAS_POP_PUSH;
  assign push_op = c1_op_q == RAS_PUSH || c1_op_q == RAS_POP_PUSH;
  assign pop_in_window = count_q != '0;
  assign pop_search = pop_op && pop_in_window && unsynced_q && depth_q == floor_q;
  assign popped = held_entry(depth_q, held_valid_q, held_tag_q, held_data_q);

  // Entries below the popped one that the target may name, nearest first
  always_comb begin
    scan_found  = 1'b0;
    scan_levels = '0;
    for (int i = SCAN - 1; i >= 1; i--) begin
      if (count_t'(i) < count_q && held_entry(
              depth_q - depth_t'(i), held_valid_q, held_tag_q, held_data_q
          ) == c1_target_q) begin
        scan_found  = 1'b1;
        scan_levels = depth_t'(i);
      end
    end
  end

  // Next depth, count and synchronization after the step
  depth_t next_depth;
  count_t next_count;
  logic   next_unsynced;
  depth_t next_floor;
  depth_t next_offset;
  logic   mismatch;
  logic   search_start;
  logic   search_end;

  always_comb begin
    next_depth = depth_q;
    next_count = count_q;
    next_unsynced = unsynced_q;
    next_floor = floor_q;
    next_offset = offset_q;
    mismatch = 1'b0;
    search_start = 1'b0;

    if (search_end) begin
      // A hit at depth j leaves j - 1 committed, and the speculative side,
      // which popped one level, is that far above.
      if (search_hit_q) begin
        next_depth = search_hit_depth_q - depth_t'(1);
        next_count = count_q - count_t'(depth_q - search_hit_depth_q + depth_t'(1));
        next_offset = offset_q + (depth_q - search_hit_depth_q);
        next_unsynced = 1'b0;
      end else begin
        next_depth = depth_q - depth_t'(1);
        next_count = count_q - count_t'(1);
        next_floor = depth_q - depth_t'(1);
      end
    end else if (c1_go && pop_op) begin
      if (!pop_in_window) begin
        next_depth = depth_q - depth_t'(1);
      end else if (pop_search) begin
        search_start = 1'b1;
      end else if (popped == c1_target_q) begin
        next_depth = depth_q - depth_t'(1);
        next_count = count_q - count_t'(1);
      end else begin
        mismatch = 1'b1;
        if (scan_found) begin
          next_depth  = depth_q - scan_levels - depth_t'(1);
          next_count  = count_q - count_t'(scan_levels) - count_t'(1);
          next_offset = offset_q + scan_levels;
        end else begin
          next_depth = depth_q - depth_t'(1);
          next_count = count_q - count_t'(1);
          next_unsynced = 1'b1;
          next_floor = depth_q - depth_t'(1);
        end
      end
    end

    // An unwind past the unknown depth leaves everything under its cut
    // unknown, and a stack with no entry left has nothing unknown.
    if (mismatch && scan_found && unsynced_q && depth_q - next_depth > depth_q - floor_q) begin
      next_floor = next_depth;
    end
    if (next_count == '0) begin
      next_unsynced = 1'b0;
    end

    // A co-routine return pushes after its pop; after a search the push is
    // applied as a plain push in a later cycle.
    if (c1_go && push_op && !search_start) begin
      next_depth = next_depth + depth_t'(1);
      if (next_count != count_t'(ENTRIES)) begin
        next_count = next_count + count_t'(1);
      end
    end
  end

  // c1 is done with a plain step or at the end of a search for a pop.
  assign c1_done = (c1_go && !search_start) || (search_end && c1_op_q == RAS_POP);

  // ---------------------------------------------------------------------------
  // ENTRY WRITE
  // ---------------------------------------------------------------------------
  // A pushed entry lands in its held word, or in a fresh one when the word is
  // not held: then every entry of that word below it has left the window.
  logic entry_write;
  logic held_write_hit;
  held_idx_t held_write_idx;
  word_t write_word;
  target_word_t write_target;

  assign entry_write = c1_go && push_op && !search_start;
  assign call_commit = entry_write;

  always_comb begin
    held_write_hit = 1'b0;
    held_write_idx = low_free;
    for (int h = 0; h < HELD; h++) begin
      if (held_valid_q[h] && held_tag_q[h] == word_of(next_depth)) begin
        held_write_hit = 1'b1;
        held_write_idx = held_idx_t'(h);
      end
    end
    write_word = held_data_q[held_write_idx];
    write_word[next_depth[1:0]] = c1_push_addr_q;
    write_target = held_target_q[held_write_idx];
    write_target[next_depth[1:0]] = c1_target_q[VA_W-1:1];
  end

  // ---------------------------------------------------------------------------
  // RAM AND READ SCHEDULE
  // ---------------------------------------------------------------------------
  // Every write to a word goes through its held copy and on to the RAM in the
  // same cycle, so the RAM is never behind the held words. A RAM word holds
  // the call targets of its entries above their return addresses.
  logic ram_re;
  word_idx_t ram_raddr;
  word_t ram_rdata;
  target_word_t ram_rtarget;

  wh_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_ENTRIES * (VA_W + TARGET_W))
  ) u_ram (
      .clk(clk),
      .re(ram_re),
      .raddr(ram_raddr),
      .rdata({ram_rtarget, ram_rdata}),
      .we(entry_write),
      .waddr(word_of(next_depth)),
      .wdata({write_target, write_word})
  );

  logic rd_valid_q;
  logic rd_search_q;
  word_idx_t rd_word_q;
  logic search_read;

  // Searches take the port, then the commit cursor's words, then the
  // speculative cursor's, nearest first, then the words held for the walker
  // alone. A word already on its way is not read twice.
  logic far_read;
  word_idx_t far_read_word;

  always_comb begin
    ram_re = 1'b0;
    ram_raddr = '0;
    search_read = 1'b0;
    if (searching) begin
      search_read = search_q == SEARCH_READ && search_rd_left_q != '0;
      ram_re = search_read;
      ram_raddr = word_of(search_rd_hi_q);
    end else begin
      if (far_read) begin
        ram_re = 1'b1;
        ram_raddr = far_read_word;
      end
      for (int i = NEED - 1; i >= 0; i--) begin
        if (spec_need[i] && !spec_have[i] && !(rd_valid_q && rd_word_q == spec_word[i])) begin
          ram_re = 1'b1;
          ram_raddr = spec_word[i];
        end
      end
      if (next_need && !next_have && !(rd_valid_q && rd_word_q == next_word)) begin
        ram_re = 1'b1;
        ram_raddr = next_word;
      end
      for (int i = NEED - 1; i >= 0; i--) begin
        if (commit_need[i] && !commit_have[i] && !(rd_valid_q && rd_word_q == commit_word[i])) begin
          ram_re = 1'b1;
          ram_raddr = commit_word[i];
        end
      end
    end
  end

  // The read data is taken in the cycle it arrives or not at all.
  logic capture;
  logic capture_dup;

  always_comb begin
    capture_dup = 1'b0;
    for (int h = 0; h < HELD; h++) begin
      if (held_valid_q[h] && held_tag_q[h] == rd_word_q) begin
        capture_dup = 1'b1;
      end
    end
  end

  assign capture = rd_valid_q && !rd_search_q && !capture_dup && high_free_valid &&
      !(entry_write && (held_write_idx == high_free || word_of(
      next_depth
  ) == rd_word_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      rd_search_q <= 1'b0;
      rd_word_q   <= '0;
    end else begin
      rd_valid_q  <= ram_re;
      rd_search_q <= search_read;
      rd_word_q   <= ram_raddr;
    end
  end

  // Held words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
      for (int h = 0; h < HELD; h++) begin
        held_tag_q[h] <= '0;
      end
    end else begin
      if (capture) begin
        held_valid_q[high_free] <= 1'b1;
        held_tag_q[high_free]   <= rd_word_q;
      end
      if (entry_write) begin
        held_valid_q[held_write_idx] <= 1'b1;
        held_tag_q[held_write_idx]   <= word_of(next_depth);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      held_data_q[high_free]   <= ram_rdata;
      held_target_q[high_free] <= ram_rtarget;
    end
    if (entry_write) begin
      held_data_q[held_write_idx]   <= write_word;
      held_target_q[held_write_idx] <= write_target;
    end
  end

  // ---------------------------------------------------------------------------
  // WALKER WORDS
  // ---------------------------------------------------------------------------
  // The walker climbs further below each cursor than the held words reach.
  // The next words down are kept in words of their own, which the restored
  // checkpoint's view never compares. They are filled by reads that take the
  // port only when no cursor needs it, and every push writes through them.
  for (genvar h = 0; h < HELD; h++) begin : g_walk_near
    assign walk_valid[h]  = held_valid_q[h];
    assign walk_tag[h]    = held_tag_q[h];
    assign walk_data[h]   = held_data_q[h];
    assign walk_target[h] = held_target_q[h];
  end

  if (FAR > 0) begin : g_far
    localparam int unsigned ROLES = FAR / 2;  // words on each side

    typedef logic [$clog2(FAR)-1:0] far_idx_t;

    logic [FAR-1:0] far_valid_q;
    word_idx_t far_tag_q[FAR];
    word_t far_data_q[FAR];
    target_word_t far_target_q[FAR];
    logic rd_written_q;  // the word read was written in its read cycle

    // Commit side, then speculative side
    word_idx_t role_word[FAR];
    logic [FAR-1:0] role_need;
    logic [FAR-1:0] role_have;

    always_comb begin
      for (int r = 0; r < ROLES; r++) begin
        depth_t commit_below;
        depth_t spec_below;
        commit_below = {depth_q[DEPTH_W-1:2], 2'b00} - depth_t'(WORD_ENTRIES * (NEED + r - 1) + 1);
        spec_below = {spec_top[DEPTH_W-1:2], 2'b00} - depth_t'(WORD_ENTRIES * (NEED + r - 1) + 1);
        role_word[r] = word_of(commit_below);
        role_need[r] = in_window(commit_below, depth_q, count_q);
        role_word[ROLES+r] = word_of(spec_below);
        role_need[ROLES+r] = in_window(spec_below, depth_q, count_q) &&
            !(unsynced_q && !in_window(spec_below, depth_q, count_t'(depth_q - floor_q)));
      end
      for (int r = 0; r < FAR; r++) begin
        role_have[r] = 1'b0;
        for (int h = 0; h < HELD; h++) begin
          role_have[r] |= held_valid_q[h] && held_tag_q[h] == role_word[r];
        end
        for (int f = 0; f < FAR; f++) begin
          role_have[r] |= far_valid_q[f] && far_tag_q[f] == role_word[r];
        end
      end
    end

    // Nearest word first
    always_comb begin
      far_read = 1'b0;
      far_read_word = '0;
      for (int r = FAR - 1; r >= 0; r--) begin
        if (role_need[r] && !role_have[r] && !(rd_valid_q && rd_word_q == role_word[r])) begin
          far_read = 1'b1;
          far_read_word = role_word[r];
        end
      end
    end

    // A read is taken when its word has a role and is held nowhere. A word
    // written while its read was on its way is read again, because the
    // RAM's read-during-write data is not relied on.
    logic [FAR-1:0] far_free;
    logic far_free_valid;
    far_idx_t far_free_idx;
    logic rd_role;
    logic rd_held;
    logic far_capture;

    always_comb begin
      rd_role = 1'b0;
      rd_held = 1'b0;
      for (int r = 0; r < FAR; r++) begin
        rd_role |= role_need[r] && role_word[r] == rd_word_q;
      end
      for (int h = 0; h < HELD; h++) begin
        rd_held |= held_valid_q[h] && held_tag_q[h] == rd_word_q;
      end
      far_free_valid = 1'b0;
      far_free_idx = '0;
      for (int f = FAR - 1; f >= 0; f--) begin
        far_free[f] = 1'b1;
        for (int r = 0; r < FAR; r++) begin
          if (far_valid_q[f] && role_need[r] && far_tag_q[f] == role_word[r]) begin
            far_free[f] = 1'b0;
          end
        end
        if (far_valid_q[f] && far_tag_q[f] == rd_word_q) begin
          rd_held = 1'b1;
        end
        if (far_free[f]) begin
          far_free_valid = 1'b1;
          far_free_idx = far_idx_t'(f);
        end
      end
    end

    assign far_capture = rd_valid_q && !rd_search_q && rd_role && !rd_held && far_free_valid &&
        !rd_written_q && !(entry_write && word_of(next_depth) == rd_word_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        far_valid_q  <= '0;
        rd_written_q <= 1'b0;
        for (int f = 0; f < FAR; f++) begin
          far_tag_q[f] <= '0;
        end
      end else begin
        rd_written_q <= entry_write && word_of(next_depth) == ram_raddr;
        if (far_capture) begin
          far_valid_q[far_free_idx] <= 1'b1;
          far_tag_q[far_free_idx]   <= rd_word_q;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int f = 0; f < FAR; f++) begin
        if (entry_write && far_valid_q[f] && far_tag_q[f] == word_of(next_depth)) begin
          far_data_q[f]   <= write_word;
          far_target_q[f] <= write_target;
        end
      end
      if (far_capture) begin
        far_data_q[far_free_idx]   <= ram_rdata;
        far_target_q[far_free_idx] <= ram_rtarget;
      end
    end

    for (genvar f = 0; f < FAR; f++) begin : g_walk_far
      assign walk_valid[HELD+f]  = far_valid_q[f];
      assign walk_tag[HELD+f]    = far_tag_q[f];
      assign walk_data[HELD+f]   = far_data_q[f];
      assign walk_target[HELD+f] = far_target_q[f];
    end
  end else begin : g_no_far
    assign far_read = 1'b0;
    assign far_read_word = '0;
  end

  // ---------------------------------------------------------------------------
  // SEARCH
  // ---------------------------------------------------------------------------
  // One word per cycle from the committed top down through the window. Reads
  // run one cycle ahead of the compares, and the first hit from the top wins.
  logic   search_word_hit;
  depth_t search_word_depth;
  depth_t search_base;

  assign search_base = {search_hi_q[DEPTH_W-1:2], 2'b00};
  assign search_end  = search_q == SEARCH_DONE;

  always_comb begin
    search_word_hit   = 1'b0;
    search_word_depth = '0;
    for (int k = 0; k < WORD_ENTRIES; k++) begin
      depth_t d;
      d = search_base + depth_t'(k);
      if (ram_rdata[k] == c1_target_q && k <= int'(search_hi_q[1:0]) &&
          (search_hi_q - d) < search_left_q) begin
        search_word_hit   = 1'b1;
        search_word_depth = d;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_q <= SEARCH_IDLE;
      search_rd_hi_q <= '0;
      search_rd_left_q <= '0;
      search_hi_q <= '0;
      search_left_q <= '0;
      search_hit_q <= 1'b0;
      search_hit_depth_q <= '0;
      search_compare_q <= 1'b0;
    end else begin
      search_compare_q <= search_read;
      if (search_read) begin
        search_rd_hi_q <= {search_rd_hi_q[DEPTH_W-1:2], 2'b00} - depth_t'(1);
        search_rd_left_q <= (search_rd_left_q > word_span(
            search_rd_hi_q
        )) ? search_rd_left_q - word_span(
            search_rd_hi_q
        ) : '0;
      end
      case (search_q)
        SEARCH_IDLE: begin
          if (search_start) begin
            search_q <= SEARCH_READ;
            search_rd_hi_q <= depth_q;
            search_rd_left_q <= depth_t'(count_q);
            search_hi_q <= depth_q;
            search_left_q <= depth_t'(count_q);
            search_hit_q <= 1'b0;
          end
        end
        SEARCH_READ: begin
          if (search_compare_q) begin
            search_hi_q   <= search_base - depth_t'(1);
            search_left_q <= search_left_q - word_span(search_hi_q);
            if (search_word_hit) begin
              search_q <= SEARCH_DONE;
              search_hit_q <= 1'b1;
              search_hit_depth_q <= search_word_depth;
            end else if (search_left_q <= word_span(search_hi_q)) begin
              search_q <= SEARCH_DONE;
            end
          end
        end
        default: begin
          search_q <= SEARCH_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      c1_op_q <= RAS_NONE;
      queue_valid_q <= '0;
      depth_q <= '0;
      count_q <= '0;
      unsynced_q <= 1'b0;
      floor_q <= '0;
      offset_q <= '0;
    end else begin
      if (train_fire) begin
        c1_valid_q <= take_count != '0;
        c1_op_q <= take_list[0].op;
        for (int i = 0; i < UPDATES - 1; i++) begin
          queue_valid_q[i] <= 32'(take_count) > i + 1;
        end
      end else if (c1_done && c1_next) begin
        c1_op_q <= queue_q[0].op;
        queue_valid_q <= queue_valid_q >> 1;
      end else if (c1_done) begin
        c1_valid_q <= 1'b0;
      end else if (search_end) begin
        c1_op_q <= RAS_PUSH;
      end
      depth_q <= next_depth;
      count_q <= next_count;
      unsynced_q <= next_unsynced;
      floor_q <= next_floor;
      offset_q <= next_offset;
    end
  end

  always_ff @(posedge clk) begin
    if (train_fire) begin
      c1_push_addr_q <= take_list[0].push_addr;
      c1_target_q <= take_list[0].target;
      c1_inst_pc_q <= take_list[0].inst_pc;
      for (int i = 0; i < UPDATES - 1; i++) begin
        queue_q[i] <= take_list[i+1];
      end
    end else if (c1_done && c1_next) begin
      c1_push_addr_q <= queue_q[0].push_addr;
      c1_target_q <= queue_q[0].target;
      c1_inst_pc_q <= queue_q[0].inst_pc;
      for (int i = 0; i < UPDATES - 2; i++) begin
        queue_q[i] <= queue_q[i+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LOG
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err <= '0;
      ev_mismatch <= 1'b0;
    end else begin
      err.valid <= mismatch;
      err.kind <= ERR_SHADOW_MISMATCH;
      err.addr <= PA_W'(c1_inst_pc_q);
      ev_mismatch <= mismatch;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  depth_t queued_step;

  function automatic depth_t step_of(logic valid, wh_ras_op_e op);
    if (valid && op == RAS_PUSH) return depth_t'(1);
    if (valid && op == RAS_POP) return '1;
    return '0;
  endfunction

  always_comb begin
    queued_step = step_of(c1_valid_q, c1_op_q);
    for (int i = 0; i < UPDATES - 1; i++) begin
      queued_step = queued_step + step_of(queue_valid_q[i], queue_q[i].op);
    end
  end

  assign held_valid = held_valid_q;
  assign held_tag = held_tag_q;
  assign held_data = held_data_q;
  assign depth = depth_q;
  assign count = count_q;
  assign unsynced = unsynced_q;
  assign sync_floor = floor_q;
  assign offset = offset_q;
  assign clamp_depth = depth_q + offset_q + queued_step;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SCAN >= 1 && SCAN <= WORD_ENTRIES + 1);
    assert (ENTRIES == (1 << ENTRY_IDX_W) && ENTRIES >= 2 * WORD_ENTRIES);
  end

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!queue_valid_q[0] || c1_valid_q) && (!queue_valid_q[UPDATES-2] || queue_valid_q[0]));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= ENTRIES);

  a_step_words_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    c1_go && pop_op && pop_in_window |-> commit_have[0]);

  a_write_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_write && !held_write_hit |-> low_free_valid);

  a_one_log_per_step :
  assert property (@(posedge clk) disable iff (!rst_n) mismatch |-> c1_go && pop_op);

  a_search_holds_stream :
  assert property (@(posedge clk) disable iff (!rst_n) searching |-> c1_valid_q && !c1_go);

  a_skid_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    skid_valid_q && !take_ready |=> skid_valid_q && $stable(
      skid_count_q
  ));

  a_train_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    c1_valid_q && !c1_done && !search_end |=> c1_valid_q && $stable(
      c1_target_q
  ));
`endif

endmodule
