// Random predictor writes, overrides, redirects and commits on the FTQ, checked against a pointer model.
module tb_ftq;
  import wh_pkg::*;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int N = int'(CFG.ftq_entries);
  localparam int CYCLES = 60000;
  localparam int DRAIN_CYCLES = 400;
  localparam int META_DELAY = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  wh_flush_t flush;
  wh_restart_t restart;
  logic commit_valid;
  wh_commit_t commit;
  logic wr_valid;
  logic wr_ready;
  wh_block_t wr_block;
  wh_ftq_ptr_t wr_ptr;
  logic ovr_valid;
  wh_ftq_ptr_t ovr_ptr;
  wh_block_t ovr_block;
  logic meta_valid;
  wh_ftq_ptr_t meta_ptr;
  logic [BPU_META_W-1:0] meta;
  logic [BPU_CKPT_W-1:0] ckpt;
  logic ckpt_rd_valid;
  logic [BPU_CKPT_W-1:0] ckpt_rd_data;
  logic train_valid;
  logic train_ready;
  wh_train_t train;
  logic fetch_valid;
  logic fetch_ready;
  wh_ftq_ptr_t fetch_ptr;
  wh_block_t fetch_block;
  logic ra_valid;
  logic ra_ready;
  wh_line_req_t ra_req;
  logic pd_valid;
  wh_ftq_ptr_t pd_ptr;
  wh_pd_info_t pd;
  logic full;
  logic owed;

  wh_ftq #(
      .CFG(CFG),
      .commit_t(wh_commit_t)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .restart(restart),
      .commit_valid(commit_valid),
      .commit(commit),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_block(wr_block),
      .wr_ptr(wr_ptr),
      .ovr_valid(ovr_valid),
      .ovr_ptr(ovr_ptr),
      .ovr_block(ovr_block),
      .meta_valid(meta_valid),
      .meta_ptr(meta_ptr),
      .meta(meta),
      .ckpt(ckpt),
      .ckpt_rd_valid(ckpt_rd_valid),
      .ckpt_rd_data(ckpt_rd_data),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_ptr(fetch_ptr),
      .fetch_block(fetch_block),
      .ra_valid(ra_valid),
      .ra_ready(ra_ready),
      .ra_req(ra_req),
      .pd_valid(pd_valid),
      .pd_ptr(pd_ptr),
      .pd(pd),
      .full(full),
      .owed(owed)
  );

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  // Pointers are absolute block numbers. The FTQ pointer of block s is its
  // index s mod N with the lap parity as wrap bit.
  int m_bpu = 0;
  int m_fch = 0;
  int m_ret = 0;  // first block not retired
  int m_trained = 0;  // records taken from the training port
  int m_tails_freed = 0;  // tail blocks freed without a record

  wh_block_t m_blk[N];
  int m_len[N];
  int m_train_len[N];  // the cut transfer's real end
  bit m_mis[N];
  bit m_past[N];  // cut at its room, inside the redirecting instruction
  bit m_tail[N];  // tail block after a cut at the room
  bit m_no_tail[N];  // cut at the room by a backend restart, no tail after it
  logic [BLOCK_OFF_W-1:0] m_mis_off[N];
  bit m_mis_taken[N];
  wh_cfi_e m_mis_cfi[N];
  logic [3:0] m_mis_len[N];  // redirecting instruction's length
  logic [VA_W-1:0] m_mis_target[N];
  bit m_pd_have[N];
  wh_pd_info_t m_pd[N];

  // Summary merging
  localparam int MERGE_DEPTH = 4;
  typedef struct {
    int off;
    wh_cfi_e kind;
    logic [VA_W-1:0] target;
    logic [3:0] len;
  } xfer_t;
  int m_recent[MERGE_DEPTH];
  bit m_recent_valid[MERGE_DEPTH] = '{default: 0};
  int m_recent_next = 0;

  // Reload of a block's stored summary after a rewind inside it: the row is
  // read in the cycle after the rewind and enters the buffer in the next.
  bit rl_read = 0;
  int rl_read_seq;
  bit rl_load = 0;
  int rl_load_seq;
  wh_pd_info_t rl_load_pd;
  bit m_meta_have[N];
  logic [BPU_META_W-1:0] m_meta[N];
  logic [BPU_CKPT_W-1:0] m_ckpt[N];
  int m_gen[N];
  int m_wcycle[N];
  int gen_count = 0;

  // Checkpoint and metadata of a write, sent META_DELAY cycles later
  typedef struct {
    int seq;
    int gen;
    int due;
    logic [BPU_META_W-1:0] meta;
    logic [BPU_CKPT_W-1:0] ckpt;
  } meta_job_t;
  meta_job_t meta_jobs[$];

  wh_train_t train_expect[$];
  bit train_expect_tail[$];  // the entry is a tail, freed without a record

  // Fetch order check: the block fetched after one cut at its room starts
  // at that room's end.
  bit last_fetch_valid = 0;
  bit last_fetch_past = 0;
  int last_fetch_seq;
  logic [VA_W-1:0] last_fetch_end;

  // Checkpoint expected in this cycle
  bit ck_expect_valid = 0;
  bit ck_expect_have = 0;
  logic [BPU_CKPT_W-1:0] ck_expect_data;

  // Run-ahead: last line requested since the last restart
  bit ra_last_valid = 0;
  logic [VA_W-LINE_OFF_W-1:0] ra_last;

  int cycle = 0;
  int errors = 0;

  // Every line requested so far, for the completeness check of a fetch stall
  bit ra_seen[logic [VA_W-LINE_OFF_W-1:0]];
  bit stall_phase = 0;
  int stall_from = 0;
  int n_stall_checks = 0;

  // Coverage counters
  int n_writes = 0;
  int n_bypass = 0;
  int n_full = 0;
  int n_overrides = 0;
  int n_ovr_fetched = 0;
  int n_wr_dropped = 0;
  int n_mispredicts = 0;
  int n_predecode = 0;
  int n_commit_cut = 0;
  int n_cut_room = 0;
  int n_fetch_room = 0;
  int n_tails = 0;
  int n_tail_fetched = 0;
  int n_no_tail = 0;
  int n_commit_drop = 0;
  int n_rewinds = 0;
  int n_rewind_held = 0;
  int n_commits = 0;
  int n_trained = 0;
  int n_ra = 0;
  int n_ckpt = 0;
  int n_buffered = 0;
  int n_forwarded = 0;
  int n_pd = 0;
  int n_pd_merged = 0;
  int n_pd_reloaded = 0;

  // Phase knobs, in percent
  int p_write = 80;
  int p_fetch = 70;
  int p_commit = 25;
  int p_train = 80;
  int p_restart = 2;
  int p_override = 4;
  int p_rewind = 1;
  bit tail_rewind_due = 0;  // a tail block was written and no rewind has followed
  bit draining = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic wh_ftq_ptr_t ptr_of(int seq);
    return {1'((seq / N) % 2), 6'(seq % N)};
  endfunction

  function automatic int slot(int seq);
    return seq % N;
  endfunction

  function automatic logic [31:0] rand32();
    return $urandom();
  endfunction

  // Most blocks follow the previous one, so that consecutive blocks share
  // lines; the rest jump within the page or anywhere.
  logic [VA_W-1:0] next_start = 48'h1000;

  function automatic wh_block_t random_block();
    wh_block_t b;
    int len;
    int room;
    logic [VA_W-1:0] start;
    len = 2 * (1 + $urandom() % (CFG.fetch_bytes / 2 + 1));
    case ($urandom() % 10)
      0, 1: start = {rand32(), rand32()};
      2: start = {next_start[VA_W-1:PAGE_OFF_W], 12'($urandom())};
      3: start = {next_start[VA_W-1:PAGE_OFF_W], 12'(4096 - len)};
      default: start = next_start;
    endcase
    start[0] = 1'b0;
    // Blocks never cross a page.
    room = 4096 - int'(start[11:0]);
    if (len > room) len = room;
    b = '0;
    b.start = start;
    b.len = 6'(len);
    b.taken = $urandom() % 2;
    b.cfi_off = 6'(len - 2);
    b.cfi_kind = wh_cfi_e'($urandom() % 8);
    b.target = {rand32(), rand32()};
    b.br_valid = $urandom() % 2;
    b.br_off = 6'($urandom() % len);
    b.hi_fault = ($urandom() % 16) == 0;
    return b;
  endfunction

  // Summaries as predecode sends them: transfers in address order, unused
  // fields zero.
  function automatic wh_pd_info_t random_pd();
    wh_pd_info_t p;
    int first;
    p = '0;
    p.br_mask = 17'($urandom());
    first = $urandom() % 24;
    p.cfi_off[0] = 6'(first);
    p.cfi_off[1] = 6'(first + 1 + $urandom() % 8);
    for (int i = 0; i < 2; i++) begin
      p.cfi_kind[i] = wh_cfi_e'($urandom() % 8);
      p.cfi_target[i] = {rand32(), rand32()};
      p.cfi_len[i] = 4'($urandom());
    end
    case ($urandom() % 3)
      0: p.cfi_valid = 2'b00;
      1: p.cfi_valid = 2'b01;
      default: p.cfi_valid = 2'b11;
    endcase
    for (int i = 0; i < 2; i++) begin
      if (!p.cfi_valid[i]) begin
        p.cfi_off[i] = '0;
        p.cfi_kind[i] = CFI_NONE;
        p.cfi_target[i] = '0;
        p.cfi_len[i] = '0;
      end
    end
    return p;
  endfunction

  // A summary for a block among the last MERGE_DEPTH blocks that received one
  // is merged with the stored one: the first two transfers of both in address
  // order, the newer where both name an offset, and every branch of either.
  function automatic wh_pd_info_t union_pd(wh_pd_info_t older, wh_pd_info_t newer);
    xfer_t list[$];
    wh_pd_info_t u;
    for (int i = 0; i < 2; i++) begin
      if (newer.cfi_valid[i]) begin
        list.push_back('{int'(newer.cfi_off[i]), newer.cfi_kind[i], newer.cfi_target[i],
                         newer.cfi_len[i]});
      end
    end
    for (int i = 0; i < 2; i++) begin
      bit named;
      named = 0;
      foreach (list[j]) if (list[j].off == int'(older.cfi_off[i])) named = 1;
      if (older.cfi_valid[i] && !named) begin
        list.push_back('{int'(older.cfi_off[i]), older.cfi_kind[i], older.cfi_target[i],
                         older.cfi_len[i]});
      end
    end
    for (int i = 1; i < list.size(); i++) begin
      for (int j = i; j > 0 && list[j].off < list[j-1].off; j--) begin
        xfer_t t;
        t = list[j];
        list[j] = list[j-1];
        list[j-1] = t;
      end
    end
    u = '0;
    u.br_mask = older.br_mask | newer.br_mask;
    for (int i = 0; i < 2 && i < list.size(); i++) begin
      u.cfi_valid[i] = 1'b1;
      u.cfi_off[i] = 6'(list[i].off);
      u.cfi_kind[i] = list[i].kind;
      u.cfi_target[i] = list[i].target;
      u.cfi_len[i] = list[i].len;
    end
    return u;
  endfunction

  function automatic void forget_summary(int s);
    for (int i = 0; i < MERGE_DEPTH; i++) begin
      if (m_recent_valid[i] && slot(m_recent[i]) == s) m_recent_valid[i] = 0;
    end
  endfunction

  function automatic int recent_hit(int seq);
    int hit;
    hit = -1;
    for (int i = 0; i < MERGE_DEPTH; i++) begin
      if (m_recent_valid[i] && m_recent[i] == seq) hit = i;
    end
    return hit;
  endfunction

  // A summary merges with a buffered one, or with the row reloaded in the
  // same cycle. A reloaded row not yet buffered takes the next free turn.
  function automatic void store_summary(bit in_valid, int seq, wh_pd_info_t p, bit ld_valid,
                                        int ld_seq, wh_pd_info_t ld_pd);
    int hit;
    int ld_hit;
    int wr_sel;
    bit ld_same;
    hit = in_valid ? recent_hit(seq) : -1;
    ld_hit = ld_valid ? recent_hit(ld_seq) : -1;
    ld_same = ld_valid && in_valid && ld_seq == seq;
    wr_sel = m_recent_next;
    if (in_valid) begin
      if (hit >= 0) begin
        m_pd[slot(seq)] = union_pd(m_pd[slot(seq)], p);
        wr_sel = hit;
        n_pd_merged++;
      end else if (ld_same) begin
        m_pd[slot(seq)] = union_pd(ld_pd, p);
        m_recent[m_recent_next] = seq;
        m_recent_valid[m_recent_next] = 1;
        n_pd_merged++;
        n_pd_reloaded++;
      end else begin
        m_pd[slot(seq)] = p;
        m_recent[m_recent_next] = seq;
        m_recent_valid[m_recent_next] = 1;
      end
      m_pd_have[slot(seq)] = 1;
    end
    if (ld_valid && ld_hit < 0 && !ld_same) begin
      int ld_sel;
      ld_sel = (in_valid && wr_sel == m_recent_next) ? (m_recent_next + 1) % MERGE_DEPTH :
          m_recent_next;
      m_recent[ld_sel] = ld_seq;
      m_recent_valid[ld_sel] = 1;
      m_recent_next = (ld_sel + 1) % MERGE_DEPTH;
      n_pd_reloaded++;
    end else if (in_valid && hit < 0) begin
      m_recent_next = (m_recent_next + 1) % MERGE_DEPTH;
    end
  endfunction

  function automatic wh_train_t expected_record(int seq);
    wh_train_t t;
    int s;
    s = slot(seq);
    t = '0;
    t.start = m_blk[s].start;
    t.len = 6'(m_train_len[s]);
    t.pred = m_blk[s];
    t.pd = m_pd_have[s] ? m_pd[s] : '0;
    t.pd_valid = m_pd_have[s];
    t.mispredict = m_mis[s];
    if (m_mis[s]) begin
      t.mis_off = m_mis_off[s];
      t.mis_taken = m_mis_taken[s];
      t.mis_cfi = m_mis_cfi[s];
      t.mis_len = m_mis_len[s];
      t.mis_target = m_mis_target[s];
    end
    t.meta = m_meta_have[s] ? m_meta[s] : '0;
    return t;
  endfunction

  // A cut keeps the block in its page and window.
  function automatic int block_room(int s);
    int room;
    room = 4096 - int'(m_blk[s].start[11:0]);
    if (room > int'(CFG.fetch_bytes) + 2) room = int'(CFG.fetch_bytes) + 2;
    return room;
  endfunction

  // Every block up to and including seq has its metadata. A tail block
  // never gets any.
  function automatic bit meta_through(int seq);
    for (int s = m_ret; s <= seq; s++) begin
      if (!m_meta_have[slot(s)] && !m_tail[slot(s)]) return 0;
    end
    return 1;
  endfunction

  function automatic bit line_owed(logic [VA_W-LINE_OFF_W-1:0] line);
    for (int s = m_fch; s < m_bpu; s++) begin
      logic [VA_W-1:0] first;
      logic [VA_W-1:0] last;
      first = m_blk[slot(s)].start;
      last  = first + VA_W'(m_blk[slot(s)].len) - VA_W'(1);
      if (line == first[VA_W-1:LINE_OFF_W] || line == last[VA_W-1:LINE_OFF_W]) return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // Chosen in the negative half of the cycle; the model follows at the edge.
  typedef enum int {
    EV_NONE,
    EV_BOOT,
    EV_MISPREDICT,
    EV_COMMIT_TIME,
    EV_PREDECODE
  } restart_kind_e;

  restart_kind_e ev_restart;
  int ev_k;
  int ev_off;
  bit ev_override;
  int ev_ovr_k;
  bit ev_rewind;
  int ev_rew_p;
  bit ev_commit;
  int ev_commit_seq;
  bit ev_pd;
  int ev_pd_seq;
  bit ev_meta;
  meta_job_t ev_meta_job;
  bit boot_pending = 1;

  always @(negedge clk) begin
    flush = '0;
    restart = '0;
    commit_valid = 1'b0;
    commit = '0;
    ovr_valid = 1'b0;
    ovr_ptr = '0;
    ovr_block = random_block();
    meta_valid = 1'b0;
    meta_ptr = '0;
    meta = '0;
    ckpt = '0;
    pd_valid = 1'b0;
    pd_ptr = '0;
    pd = random_pd();
    ev_restart = EV_NONE;
    ev_override = 0;
    ev_rewind = 0;
    ev_commit = 0;
    ev_pd = 0;
    ev_meta = 0;

    wr_valid = !draining && ($urandom() % 100) < p_write;
    wr_block = random_block();
    fetch_ready = draining || ($urandom() % 100) < p_fetch;
    ra_ready = ($urandom() % 100) < 70;
    train_ready = draining || ($urandom() % 100) < p_train;

    if (rst_n) begin
      // Boot restart, as recovery issues it
      if (boot_pending) begin
        ev_restart   = EV_BOOT;
        boot_pending = 0;
      end else if (!draining && ($urandom() % 100) < p_restart) begin
        pick_restart();
      end

      if (ev_restart == EV_NONE && !draining) begin
        if (($urandom() % 100) < p_override) pick_override();
        // A rewind soon after a tail block is written fetches it again.
        if (($urandom() % 100) < p_rewind || (tail_rewind_due && ($urandom() % 100) < 20)) begin
          pick_rewind();
        end
      end

      if (draining || ($urandom() % 100) < p_commit) pick_commit();
      if (!draining && ($urandom() % 100) < 30) pick_pd();
      pick_meta();
      drive_events();
    end
  end

  task automatic pick_restart();
    int lo;
    int kind;
    kind = $urandom() % 3;
    // The redirecting block has been fetched and holds its checkpoint.
    lo   = m_ret;
    if (kind == 1 && m_ret > 0 && ($urandom() % 4) == 0) begin
      // A fence that ends the youngest retired block names its end.
      ev_restart = EV_COMMIT_TIME;
      ev_k = m_ret - 1;
      ev_off = m_train_len[slot(ev_k)];
      return;
    end
    if (m_fch <= lo) return;
    ev_k = lo + $urandom() % (m_fch - lo);
    // No instruction starts in a tail block, so no redirect names it.
    if (m_tail[slot(ev_k)]) return;
    // Now and then the checkpoint is still on its way, which exercises the
    // forwarding from the write buffer.
    // A commit-time redirect follows commits, so its checkpoint is written.
    if (!meta_through(ev_k) && (kind == 1 || ($urandom() % 8) != 0)) return;
    case (kind)
      0: begin
        ev_restart = EV_MISPREDICT;
        ev_off = 2 * ($urandom() % (m_len[slot(ev_k)] / 2));
        // Often the last parcel, where a 32-bit transfer runs past the end
        if (($urandom() % 4) == 0) ev_off = m_len[slot(ev_k)] - 2;
      end
      1: begin
        ev_restart = EV_COMMIT_TIME;
        ev_off = 2 * ($urandom() % (m_len[slot(ev_k)] / 2 + 1));
      end
      default: begin
        ev_restart = EV_PREDECODE;
        ev_off = 2 * ($urandom() % (m_len[slot(ev_k)] / 2));
        if (($urandom() % 4) == 0) ev_off = m_len[slot(ev_k)] - 2;
        // Predecode completes an instruction past the room with the parcel
        // of k+1, so that block is in the queue.
        if (ev_k + 1 >= m_bpu && ev_off + 4 > block_room(slot(ev_k))) ev_restart = EV_NONE;
      end
    endcase
  endtask

  task automatic pick_override();
    int cand[$];
    // Entries written one or two cycles ago and still present
    for (int s = m_ret; s < m_bpu; s++) begin
      if (cycle - m_wcycle[slot(s)] inside {[1 : 2]}) cand.push_back(s);
    end
    if (cand.size() == 0) return;
    ev_override = 1;
    ev_ovr_k = cand[$urandom()%cand.size()];
  endtask

  task automatic pick_rewind();
    int lo;
    // The restart point lies between the youngest retired block and fetch.
    lo = (m_ret > 0) ? m_ret - 1 : 0;
    if (m_fch < lo) return;
    ev_rewind = 1;
    ev_rew_p  = lo + $urandom() % (m_fch - lo + 1);
    // Half the time to a cut block, so that cut lengths are fetched again,
    // and then to one cut inside a split instruction when there is one, so
    // that its tail block is fetched again
    if ($urandom() % 2) begin
      for (int q = lo; q < m_fch; q++) begin
        if (m_mis[slot(q)]) ev_rew_p = q;
      end
      for (int q = lo; q < m_fch; q++) begin
        if (m_past[slot(q)] && !m_no_tail[slot(q)]) ev_rew_p = q;
      end
    end
    // No restart point names a tail block.
    if (m_tail[slot(ev_rew_p)] && ev_rew_p < m_bpu) ev_rewind = 0;
  endtask

  task automatic pick_commit();
    int lo;
    int hi;
    lo = (m_ret > 0) ? m_ret - 1 : 0;
    hi = m_fch - 1;
    // A redirecting block has not committed.
    if (ev_restart inside {EV_MISPREDICT, EV_PREDECODE, EV_COMMIT_TIME} && hi >= ev_k)
      hi = ev_k - 1;
    // Nothing past the restart point has been delivered.
    if (ev_rewind && hi > ev_rew_p) hi = ev_rew_p;
    if (hi < lo) return;
    ev_commit_seq = draining ? hi : lo + $urandom() % (hi - lo + 1);
    if (ev_commit_seq >= m_ret && !meta_through(ev_commit_seq)) return;
    ev_commit = 1;
  endtask

  task automatic pick_pd();
    if (m_fch <= m_ret) return;
    ev_pd = 1;
    ev_pd_seq = m_ret + $urandom() % (m_fch - m_ret);
  endtask

  task automatic pick_meta();
    while (meta_jobs.size() > 0) begin
      meta_job_t j;
      j = meta_jobs[0];
      if (j.seq >= m_bpu || m_gen[slot(j.seq)] != j.gen) begin
        void'(meta_jobs.pop_front());
        continue;
      end
      if (j.due <= cycle) begin
        ev_meta = 1;
        ev_meta_job = j;
        void'(meta_jobs.pop_front());
      end
      break;
    end
  endtask

  task automatic drive_events();
    case (ev_restart)
      EV_BOOT: begin
        flush.valid = 1'b1;
        flush.src = FL_BACKEND;
        flush.all = 1'b1;
        restart.valid = 1'b1;
        restart.src = FL_BACKEND;
        restart.pc = 48'h8000_0000;
        restart.commit_time = 1'b1;
      end
      EV_MISPREDICT, EV_COMMIT_TIME: begin
        flush.valid = 1'b1;
        flush.src = FL_BACKEND;
        flush.all = 1'b1;
        restart.valid = 1'b1;
        restart.src = FL_BACKEND;
        restart.ptr = ptr_of(ev_k);
        restart.off = 6'(ev_off);
        restart.pc = {rand32(), rand32()};
        restart.taken = $urandom() % 2;
        restart.cfi = (ev_restart == EV_MISPREDICT) ? wh_cfi_e'(1 + $urandom() % 7) : CFI_NONE;
        restart.len = (ev_restart == EV_MISPREDICT) ? (($urandom() % 2) ? 4'd2 : 4'd4) : 4'd0;
        restart.commit_time = ev_restart == EV_COMMIT_TIME;
      end
      EV_PREDECODE: begin
        flush.valid = 1'b1;
        flush.src = FL_PREDECODE;
        flush.ptr = ptr_of(ev_k + 1);
        restart.valid = 1'b1;
        restart.src = FL_PREDECODE;
        restart.ptr = ptr_of(ev_k);
        restart.off = 6'(ev_off);
        restart.pc = {rand32(), rand32()};
        restart.taken = 1'b1;
        restart.cfi = wh_cfi_e'(2 + $urandom() % 6);
        restart.len = ($urandom() % 2) ? 4'd2 : 4'd4;
        restart.inst_pc = {rand32(), rand32()};
      end
      default: ;
    endcase
    if (ev_rewind) begin
      flush.valid = 1'b1;
      flush.src   = ($urandom() % 2) ? FL_WATCHDOG : FL_REFETCH;
      flush.all   = 1'b0;
      flush.ptr   = ptr_of(ev_rew_p);
      flush.off   = 7'($urandom() % 40);
    end else if (ev_override) begin
      flush.valid = 1'b1;
      flush.src   = FL_OVERRIDE;
      flush.ptr   = ptr_of(ev_ovr_k + 1);
    end
    if (ev_override) begin
      ovr_valid = 1'b1;
      ovr_ptr   = ptr_of(ev_ovr_k);
    end
    if (ev_commit) begin
      commit_valid   = 1'b1;
      commit.ftq_ptr = ptr_of(ev_commit_seq);
    end
    if (ev_pd) begin
      pd_valid = 1'b1;
      pd_ptr   = ptr_of(ev_pd_seq);
    end
    if (ev_meta) begin
      meta_valid = 1'b1;
      meta_ptr = ptr_of(ev_meta_job.seq);
      meta = ev_meta_job.meta;
      ckpt = ev_meta_job.ckpt;
    end
  endtask

  // After a fetch stall without redirects, every line of every block written
  // during the stall has been requested, but for the last few blocks.
  task automatic check_run_ahead();
    for (int q = stall_from; q < m_bpu - 4; q++) begin
      logic [VA_W-1:0] first;
      logic [VA_W-1:0] last;
      if (q < m_fch) continue;
      first = m_blk[slot(q)].start;
      last  = first + VA_W'(m_blk[slot(q)].len) - VA_W'(1);
      if (!ra_seen.exists(
              first[VA_W-1:LINE_OFF_W]
          ) || !ra_seen.exists(
              last[VA_W-1:LINE_OFF_W]
          )) begin
        fail($sformatf("run-ahead skipped a line of block %0d", q));
      end
    end
    n_stall_checks++;
  endtask

  // Phases: balanced, full queue, redirect storm, fetch stall
  initial begin
    forever begin
      repeat (700) @(posedge clk);
      if (stall_phase && !draining) check_run_ahead();
      stall_phase = 0;
      case ($urandom() % 5)
        0: begin
          p_write = 80;
          p_fetch = 70;
          p_commit = 25;
          p_train = 80;
          p_restart = 2;
          p_override = 4;
          p_rewind = 1;
        end
        1: begin
          p_write = 95;
          p_fetch = 90;
          p_commit = 2;
          p_train = 30;
          p_restart = 0;
          p_override = 3;
          p_rewind = 0;
        end
        2: begin
          p_write = 70;
          p_fetch = 60;
          p_commit = 30;
          p_train = 60;
          p_restart = 10;
          p_override = 10;
          p_rewind = 5;
        end
        3: begin
          p_write = 90;
          p_fetch = 10;
          p_commit = 10;
          p_train = 90;
          p_restart = 1;
          p_override = 5;
          p_rewind = 1;
        end
        default: begin
          p_write = 90;
          p_fetch = 0;
          p_commit = 0;
          p_train = 90;
          p_restart = 0;
          p_override = 0;
          p_rewind = 0;
          stall_phase = 1;
          stall_from = m_bpu;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS AND MODEL UPDATE
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_meta.wr_to_buf) n_buffered++;
      if (dut.u_meta.ck_fwd_buf || dut.u_meta.ck_fwd_wr) n_forwarded++;
      check_outputs();
      update_model();
      cycle++;
    end
  end

  task automatic check_outputs();
    int design_count;
    bit exp_bypass;
    int exp_wr;

    // Predictor side. Entries are freed once dispatched for training, so the
    // occupancy counts the record on the training port as gone.
    exp_wr = m_bpu;
    if (wr_ptr !== ptr_of(exp_wr))
      fail($sformatf("wr_ptr %0h, expected block %0d", wr_ptr, exp_wr));
    design_count = m_bpu - m_trained - m_tails_freed - (train_valid ? 1 : 0);
    if (wr_ready !== (design_count < N)) begin
      fail($sformatf("wr_ready %0b with %0d entries held", wr_ready, design_count));
    end
    if (full !== !wr_ready) fail("full differs from !wr_ready");
    if (owed !== (m_fch != m_bpu)) fail("owed");
    if (design_count == N) n_full++;

    // Fetch
    exp_bypass = m_fch == m_bpu && wr_valid && wr_ready && !ovr_valid;
    if (fetch_valid !== (m_fch != m_bpu || exp_bypass)) fail("fetch_valid");
    if (fetch_valid) begin
      wh_block_t exp_blk;
      exp_blk = exp_bypass ? wr_block : m_blk[slot(m_fch)];
      // A block that a mispredict or predecode redirect cut is fetched again,
      // after a rewind, as cut: the redirecting transfer ends it.
      if (!exp_bypass && m_mis[slot(m_fch)]) begin
        int s;
        s = slot(m_fch);
        exp_blk.len = 6'(m_len[s]);
        if (m_train_len[s] != m_len[s] && fetch_ready) n_fetch_room++;
        // Cut at its room, it falls through into its tail block.
        exp_blk.taken = m_mis_taken[s] && !m_past[s];
        exp_blk.cfi_off = m_mis_off[s];
        exp_blk.cfi_kind = m_mis_cfi[s];
        exp_blk.target = m_mis_target[s];
        exp_blk.br_valid = m_blk[s].br_valid && (m_blk[s].br_off < m_mis_off[s] ||
                           (m_blk[s].br_off == m_mis_off[s] && !m_mis_taken[s]));
      end
      if (fetch_ptr !== ptr_of(m_fch))
        fail($sformatf("fetch_ptr %0h, expected block %0d", fetch_ptr, m_fch));
      if (fetch_block !== exp_blk) fail($sformatf("fetch_block of block %0d", m_fch));
      if (exp_bypass && fetch_ready) n_bypass++;
      if (fetch_ready) begin
        if (last_fetch_valid && last_fetch_past && m_fch == last_fetch_seq + 1) begin
          if (fetch_block.start !== last_fetch_end)
            fail($sformatf(
                 "block %0d starts at %0h, not at the end %0h of the cut block before",
                 m_fch,
                 fetch_block.start,
                 last_fetch_end
                 ));
          n_tail_fetched++;
        end
        last_fetch_valid = 1;
        last_fetch_seq = m_fch;
        last_fetch_past = !exp_bypass && m_mis[slot(m_fch)] && m_past[slot(m_fch)] &&
            !m_no_tail[slot(m_fch)];
        last_fetch_end = fetch_block.start + VA_W'(fetch_block.len);
      end
    end

    // Run-ahead requests name owed lines and never repeat the previous one.
    if (ra_valid && ra_ready) begin
      logic [VA_W-LINE_OFF_W-1:0] line;
      line = ra_req.va[VA_W-1:LINE_OFF_W];
      if (ra_req.va[LINE_OFF_W-1:0] != '0 || ra_req.prefetch) fail("run-ahead request format");
      if (!line_owed(line))
        fail($sformatf("run-ahead line %0h not touched by an owed block", line));
      if (ra_last_valid && line == ra_last) fail("run-ahead line repeated");
      ra_last_valid = 1;
      ra_last = line;
      ra_seen[line] = 1;
      n_ra++;
    end

    // Checkpoint read of the previous cycle's restart
    if (ck_expect_valid) begin
      if (ckpt_rd_valid !== ck_expect_have) fail($sformatf("ckpt_rd_valid %0b", ckpt_rd_valid));
      if (ck_expect_have && ckpt_rd_data !== ck_expect_data) fail("checkpoint data");
      if (ck_expect_have) n_ckpt++;
    end else if (ckpt_rd_valid) begin
      fail("ckpt_rd_valid without a restart");
    end

    // Training records in retire order
    if (train_valid && train_ready) begin
      if (train_expect.size() == 0) begin
        fail("training record with nothing retired");
      end else begin
        wh_train_t exp;
        exp = train_expect.pop_front();
        if (train_expect_tail.pop_front()) fail("training record for a tail block");
        if (train !== exp) begin
          fail($sformatf(
               "training record %0d: start %0h len %0d mis %0b pd %0b, expected start %0h len %0d mis %0b pd %0b",
               m_trained,
               train.start,
               train.len,
               train.mispredict,
               train.pd_valid,
               exp.start,
               exp.len,
               exp.mispredict,
               exp.pd_valid
               ));
          if (train.pred !== exp.pred) fail("  predicted block differs");
          if (train.pd !== exp.pd) fail("  predecode summary differs");
          if (train.meta !== exp.meta) fail("  metadata differs");
          if ({train.mis_off, train.mis_taken, train.mis_cfi, train.mis_target} !==
              {exp.mis_off, exp.mis_taken, exp.mis_cfi, exp.mis_target})
            fail("  outcome differs");
        end
      end
      m_trained++;
      n_trained++;
    end

    // A tail block leaves the queue without a record.
    if (dut.t0_issue && dut.tail_q[dut.head_idx]) begin
      if (train_expect.size() == 0) begin
        fail("tail block freed with nothing retired");
      end else begin
        void'(train_expect.pop_front());
        if (!train_expect_tail.pop_front()) fail("a block freed without its training record");
      end
      m_tails_freed++;
    end
  endtask

  task automatic update_model();
    int old_ret;
    int drop_from;
    bit drop;
    bit ld_valid;
    bit in_valid;
    bit next_load;
    wh_pd_info_t next_load_pd;
    old_ret = m_ret;

    // The reload reads the row as the previous cycle left it.
    next_load = rl_read && m_pd_have[slot(rl_read_seq)];
    next_load_pd = m_pd[slot(rl_read_seq)];
    ld_valid = rl_load && ev_restart == EV_NONE &&
        !(wr_valid && wr_ready && !ev_override && slot(m_bpu) == slot(rl_load_seq)) &&
        !(ev_override && slot(ev_ovr_k) == slot(rl_load_seq));
    drop = 0;
    drop_from = 0;
    ck_expect_valid = 0;

    if (ev_restart != EV_NONE) begin
      int k;
      int s;
      int next;
      k = ev_k;
      s = slot(k);
      ck_expect_valid = 1;
      ra_last_valid = 0;
      case (ev_restart)
        EV_BOOT: begin
          k = 0;
          next = 0;
        end
        EV_MISPREDICT, EV_PREDECODE: begin
          m_len[s] = ev_off + int'(restart.len);
          m_train_len[s] = m_len[s];
          // The fetch length stays in the page and window, and training
          // gets the real end.
          if (m_len[s] > block_room(s)) begin
            m_len[s] = block_room(s);
            n_cut_room++;
          end
          m_mis[s] = 1;
          m_past[s] = m_train_len[s] > m_len[s];
          m_mis_off[s] = 6'(ev_off);
          m_mis_taken[s] = restart.taken;
          m_mis_cfi[s] = restart.cfi;
          m_mis_len[s] = 4'(restart.len);
          m_mis_target[s] = restart.pc;
          next = k + 1;
          // An early redirect at a transfer split across the room leaves
          // its second parcel in a tail block at k+1.
          if (ev_restart == EV_PREDECODE && m_past[s]) begin
            int t;
            t = slot(k + 1);
            m_blk[t] = '0;
            m_blk[t].start = m_blk[s].start + VA_W'(block_room(s));
            m_blk[t].len = 6'd2;
            m_blk[t].target = m_blk[t].start + VA_W'(2);
            m_len[t] = 2;
            m_train_len[t] = 2;
            m_mis[t] = 0;
            m_past[t] = 0;
            m_tail[t] = 1;
            tail_rewind_due = 1;
            m_pd_have[t] = 0;
            m_meta_have[t] = 0;
            forget_summary(t);
            m_gen[t] = ++gen_count;
            m_wcycle[t] = -100;
            next = k + 2;
            m_no_tail[s] = 0;
            n_tails++;
          end else if (m_past[s]) begin
            m_no_tail[s] = 1;
            n_no_tail++;
          end
          if (ev_restart == EV_MISPREDICT) n_mispredicts++;
          else n_predecode++;
        end
        default: begin
          if (ev_off > 0) begin
            m_len[s] = ev_off;
            m_train_len[s] = ev_off;
            if (m_len[s] > block_room(s)) m_len[s] = block_room(s);
            m_past[s] = m_train_len[s] > m_len[s];
            m_no_tail[s] = m_past[s];
            next = k + 1;
            n_commit_cut++;
          end else begin
            next = k;
            n_commit_drop++;
          end
          if (m_ret < next) m_ret = next;
        end
      endcase
      drop = 1;
      drop_from = (next == k + 2) ? k + 1 : next;
      last_fetch_valid = 0;
      m_bpu = next;
      m_fch = next;
    end else begin
      if (fetch_valid && fetch_ready) m_fch++;
      if (ev_override) begin
        int s;
        s = slot(ev_ovr_k);
        m_blk[s] = ovr_block;
        m_len[s] = int'(ovr_block.len);
        m_train_len[s] = m_len[s];
        m_mis[s] = 0;
        m_past[s] = 0;
        m_tail[s] = 0;
        m_pd_have[s] = 0;
        forget_summary(s);
        m_bpu = ev_ovr_k + 1;
        // The fetched copy of k is updated in flight, so fetch goes on at k+1.
        if (ev_ovr_k < m_fch) begin
          m_fch = ev_ovr_k + 1;
          n_ovr_fetched++;
        end
        drop = 1;
        drop_from = ev_ovr_k + 1;
        last_fetch_valid = 0;
        n_overrides++;
      end
      // A write offered with an override is dropped.
      if (wr_valid && wr_ready && ev_override) n_wr_dropped++;
      if (wr_valid && wr_ready && !ev_override) begin
        int s;
        meta_job_t j;
        s = slot(m_bpu);
        m_blk[s] = wr_block;
        m_len[s] = int'(wr_block.len);
        m_train_len[s] = m_len[s];
        m_mis[s] = 0;
        m_past[s] = 0;
        m_tail[s] = 0;
        m_pd_have[s] = 0;
        m_meta_have[s] = 0;
        forget_summary(s);
        m_gen[s] = ++gen_count;
        m_wcycle[s] = cycle;
        j.seq = m_bpu;
        j.gen = gen_count;
        j.due = cycle + META_DELAY + (($urandom() % 4 == 0) ? 1 : 0);
        if (meta_jobs.size() > 0 && j.due <= meta_jobs[$].due) j.due = meta_jobs[$].due + 1;
        for (int w = 0; w < BPU_META_W / 32; w++) j.meta[w*32+:32] = rand32();
        for (int w = 0; w < BPU_CKPT_W / 32; w++) j.ckpt[w*32+:32] = rand32();
        meta_jobs.push_back(j);
        next_start = wr_block.start + VA_W'(wr_block.len);
        m_bpu++;
        n_writes++;
      end
      if (ev_rewind) begin
        tail_rewind_due = 0;
        if (ev_rew_p < m_fch) m_fch = ev_rew_p;
        if (ev_rew_p == m_ret - 1) n_rewind_held++;
        n_rewinds++;
      end
    end

    // Predecode summaries and metadata of blocks that survive this cycle
    in_valid = ev_pd && !(drop && ev_pd_seq >= drop_from) &&
        !(ev_override && ev_pd_seq >= ev_ovr_k);
    if (in_valid) n_pd++;
    store_summary(in_valid, ev_pd_seq, pd, ld_valid, rl_load_seq, rl_load_pd);
    rl_load = next_load;
    rl_load_seq = rl_read_seq;
    rl_load_pd = next_load_pd;
    rl_read = ev_rewind && ev_restart == EV_NONE && flush.off != '0;
    if (ev_rewind && ev_restart == EV_NONE) rl_read_seq = ev_rew_p;
    if (ev_meta) begin
      if (!(drop && ev_meta_job.seq >= drop_from)) begin
        m_meta_have[slot(ev_meta_job.seq)] = 1;
        m_meta[slot(ev_meta_job.seq)] = ev_meta_job.meta;
        m_ckpt[slot(ev_meta_job.seq)] = ev_meta_job.ckpt;
      end
    end

    // The checkpoint read sees a write of the same cycle.
    if (ev_restart != EV_NONE) begin
      ck_expect_have = ev_restart != EV_BOOT && m_meta_have[slot(ev_k)];
      ck_expect_data = m_ckpt[slot(ev_k)];
    end

    // Retire-through commit
    if (ev_commit) begin
      if (m_ret < ev_commit_seq + 1) m_ret = ev_commit_seq + 1;
      n_commits++;
    end
    for (int s = old_ret; s < m_ret; s++) begin
      train_expect.push_back(expected_record(s));
      train_expect_tail.push_back(m_tail[slot(s)]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  initial begin
    flush = '0;
    restart = '0;
    commit_valid = 1'b0;
    commit = '0;
    wr_valid = 1'b0;
    wr_block = '0;
    ovr_valid = 1'b0;
    ovr_ptr = '0;
    ovr_block = '0;
    meta_valid = 1'b0;
    meta_ptr = '0;
    meta = '0;
    ckpt = '0;
    train_ready = 1'b0;
    fetch_ready = 1'b0;
    ra_ready = 1'b0;
    pd_valid = 1'b0;
    pd_ptr = '0;
    pd = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);

    // Drain: no new blocks, everything fetched and committed
    draining = 1;
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (m_fch != m_bpu) fail("drain left blocks unfetched");
    if (m_ret != m_bpu) fail($sformatf("drain left blocks uncommitted (%0d of %0d)", m_ret, m_bpu));
    // The youngest retired block stays until a younger one retires.
    if (train_expect.size() != ((m_ret > 0) ? 1 : 0)) begin
      fail($sformatf("%0d retired blocks never trained", train_expect.size()));
    end

    $display(
        "ftq: %0d writes (%0d bypassed), %0d full cycles, %0d overrides (%0d of fetched entries, %0d with a write dropped)",
        n_writes, n_bypass, n_full, n_overrides, n_ovr_fetched, n_wr_dropped);
    $display(
        "ftq: %0d mispredicts, %0d predecode (%0d cut at the room, %0d fetched again), %0d commit-time cut, %0d commit-time drop",
        n_mispredicts, n_predecode, n_cut_room, n_fetch_room, n_commit_cut, n_commit_drop);
    $display(
        "ftq: %0d tail blocks (%0d fetched after their cut block), %0d backend cuts at the room",
        n_tails, n_tail_fetched, n_no_tail);
    $display(
        "ftq: %0d rewinds (%0d to the held entry), %0d commits, %0d trained, %0d run-ahead, %0d checkpoints, %0d summaries (%0d merged, %0d reloaded)",
        n_rewinds, n_rewind_held, n_commits, n_trained, n_ra, n_ckpt, n_pd, n_pd_merged,
        n_pd_reloaded);
    $display(
        "ftq: %0d run-ahead completeness checks, %0d buffered metadata writes, %0d forwarded checkpoints",
        n_stall_checks, n_buffered, n_forwarded);
    if (n_bypass == 0 || n_full == 0 || n_overrides == 0 || n_ovr_fetched == 0 || n_wr_dropped == 0 ||
        n_mispredicts == 0 ||
        n_predecode == 0 || n_cut_room == 0 || n_fetch_room == 0 || n_tails == 0 ||
        n_tail_fetched == 0 || n_commit_cut == 0 || n_commit_drop == 0 || n_rewinds == 0 ||
        n_rewind_held == 0 || n_trained == 0 || n_ra == 0 || n_ckpt == 0 || n_pd == 0 ||
        n_pd_merged == 0 || n_pd_reloaded == 0 || n_stall_checks == 0) begin
      fail("a stimulus class was never reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("ftq test failed");
    end
    $finish;
  end

endmodule
