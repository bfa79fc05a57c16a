// Unit testbench of the branch prediction unit against a reference model of fetch-block formation.
`timescale 1ns / 1ps

module tb;
  import wh_pkg::*;
  import wh_bpu_pkg::*;

  localparam wh_cfg_t CFG = WH_CFG_BUILD;
  localparam int W = CFG.fetch_bytes;
  localparam int FTQ_N = CFG.ftq_entries;

  // Reference model: the transfers trained for each block start, and the block
  // each start must give under the fetch-block rules.
  class bpu_ref_model;
    typedef struct {
      bit cond_valid;  // conditional branch, first transfer
      int cond_off;
      bit cond_rvc;
      bit cond_taken;
      logic [VA_W-1:0] cond_target;
      bit jump_valid;  // any other transfer after it
      int jump_off;
      wh_cfi_e jump_kind;
      bit jump_rvc;
      logic [VA_W-1:0] jump_target;
    } entry_t;

    int fetch_bytes;
    entry_t table_by_start[longint unsigned];

    function new(int fetch_bytes_in);
      fetch_bytes = fetch_bytes_in;
    endfunction

    function void set_entry(logic [VA_W-1:0] start, entry_t entry);
      table_by_start[longint'(start)] = entry;
    endfunction

    function bit has_entry(logic [VA_W-1:0] start);
      return table_by_start.exists(longint'(start));
    endfunction

    function entry_t get_entry(logic [VA_W-1:0] start);
      return table_by_start[longint'(start)];
    endfunction

    // Block rules: end after the first predicted-taken transfer, else at the
    // window or page end; a 32-bit transfer in the window's last parcel adds
    // two bytes; nothing crosses a page.
    function wh_block_t predict(logic [VA_W-1:0] start, bit hi_fault, bit use_table,
                                output logic [VA_W-1:0] next_pc);
      wh_block_t block;
      entry_t entry;
      int room;
      int window;
      int len;
      int transfer_end;
      bit taken;
      room = 4096 - int'(start[11:0]);
      window = (room < fetch_bytes) ? room : fetch_bytes;
      block = '0;
      block.start = start;
      block.hi_fault = hi_fault;
      len = window;
      taken = 0;
      if (use_table && has_entry(start)) begin
        entry = get_entry(start);
        if (entry.cond_valid && entry.cond_off < window) begin
          transfer_end = entry.cond_off + (entry.cond_rvc ? 2 : 4);
          if (entry.cond_taken && transfer_end <= room) begin
            taken = 1;
            len = transfer_end;
            block.cfi_off = BLOCK_OFF_W'(entry.cond_off);
            block.cfi_kind = CFI_BRANCH;
            block.target = entry.cond_target;
          end else begin
            block.br_valid = 1'b1;
            block.br_off   = BLOCK_OFF_W'(entry.cond_off);
          end
        end
        if (!taken && entry.jump_valid && entry.jump_off < window &&
            (!entry.cond_valid || entry.jump_off > entry.cond_off)) begin
          transfer_end = entry.jump_off + (entry.jump_rvc ? 2 : 4);
          if (transfer_end <= room) begin
            taken = 1;
            len = transfer_end;
            block.cfi_off = BLOCK_OFF_W'(entry.jump_off);
            block.cfi_kind = entry.jump_kind;
            block.target = entry.jump_target;
          end
        end
      end
      block.len = BLOCK_OFF_W'(len);
      block.taken = taken;
      next_pc = taken ? block.target : start + VA_W'(len);
      return block;
    endfunction

    // Conditional branches the block holds before byte offset limit.
    function int conds_before(logic [VA_W-1:0] start, int limit);
      entry_t entry;
      if (!has_entry(start)) return 0;
      entry = get_entry(start);
      return (entry.cond_valid && entry.cond_off < limit) ? 1 : 0;
    endfunction
  endclass

  typedef bpu_ref_model::entry_t entry_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  wh_flush_t flush;
  wh_restart_t restart;
  logic ftq_wr_valid;
  logic ftq_wr_ready;
  wh_block_t ftq_wr_block;
  wh_ftq_ptr_t ftq_wr_ptr;
  logic ftq_ovr_valid;
  wh_ftq_ptr_t ftq_ovr_ptr;
  wh_block_t ftq_ovr_block;
  logic ftq_meta_valid;
  wh_ftq_ptr_t ftq_meta_ptr;
  logic [BPU_META_W-1:0] ftq_meta;
  logic [BPU_CKPT_W-1:0] ftq_ckpt;
  logic ckpt_rd_valid;
  logic [BPU_CKPT_W-1:0] ckpt_rd_data;
  logic train_valid;
  logic train_ready;
  wh_train_t train;
  logic ras_full_stall;
  logic tage_en;
  logic ittage_en;
  wh_ras_ckpt_t ras_ckpt;
  logic ras_full;
  logic ras_act_valid;
  wh_ras_act_t ras_act;
  logic ras_ovr_valid;
  wh_ras_ckpt_t ras_ovr_ckpt;
  wh_ras_act_t ras_ovr_act;
  logic ras_ckpt_rd_valid;
  wh_ras_ckpt_t ras_ckpt_rd;
  logic call_pred_valid;
  wh_call_pred_t call_pred;

  wh_bpu #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .restart(restart),
      .ftq_wr_valid(ftq_wr_valid),
      .ftq_wr_ready(ftq_wr_ready),
      .ftq_wr_block(ftq_wr_block),
      .ftq_wr_ptr(ftq_wr_ptr),
      .ftq_ovr_valid(ftq_ovr_valid),
      .ftq_ovr_ptr(ftq_ovr_ptr),
      .ftq_ovr_block(ftq_ovr_block),
      .ftq_meta_valid(ftq_meta_valid),
      .ftq_meta_ptr(ftq_meta_ptr),
      .ftq_meta(ftq_meta),
      .ftq_ckpt(ftq_ckpt),
      .ckpt_rd_valid(ckpt_rd_valid),
      .ckpt_rd_data(ckpt_rd_data),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .ras_full_stall(ras_full_stall),
      .tage_en(tage_en),
      .ittage_en(ittage_en),
      .ras_ckpt(ras_ckpt),
      .ras_full(ras_full),
      .ras_act_valid(ras_act_valid),
      .ras_act(ras_act),
      .ras_ovr_valid(ras_ovr_valid),
      .ras_ovr_ckpt(ras_ovr_ckpt),
      .ras_ovr_act(ras_ovr_act),
      .ras_ckpt_rd_valid(ras_ckpt_rd_valid),
      .ras_ckpt_rd(ras_ckpt_rd),
      .call_pred_valid(call_pred_valid),
      .call_pred(call_pred)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // FTQ MODEL
  // ---------------------------------------------------------------------------
  function automatic wh_ftq_ptr_t ptr_inc(wh_ftq_ptr_t ptr);
    if (32'(ptr[FTQ_IDX_W-1:0]) == FTQ_N - 1) return {~ptr[FTQ_IDX_W], FTQ_IDX_W'(0)};
    return ptr + wh_ftq_ptr_t'(1);
  endfunction

  // Rows are indexed by the pointer's index field.
  wh_ftq_ptr_t ptr_q;
  wh_block_t ftq_block[1 << FTQ_IDX_W];
  logic [BPU_META_W-1:0] ftq_meta_mem[1 << FTQ_IDX_W];
  logic [BPU_CKPT_W-1:0] ftq_ckpt_mem[1 << FTQ_IDX_W];
  bit ftq_meta_written[1 << FTQ_IDX_W];
  bit booted;

  assign ftq_wr_ptr = ftq_ovr_valid ? ptr_inc(ftq_ovr_ptr) : ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= '0;
      ckpt_rd_valid <= 1'b0;
      booted <= 1'b0;
    end else begin
      if (restart.valid) begin
        ptr_q <= booted ? ptr_inc(restart.ptr) : '0;
      end else if (ftq_wr_valid && ftq_wr_ready) begin
        ptr_q <= ptr_inc(ftq_wr_ptr);
      end else begin
        ptr_q <= ftq_wr_ptr;
      end
      ckpt_rd_valid <= restart.valid && booted;
      if (restart.valid) begin
        booted <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (restart.valid) begin
      ckpt_rd_data <= ftq_ckpt_mem[restart.ptr[FTQ_IDX_W-1:0]];
    end
    if (ftq_wr_valid && ftq_wr_ready) begin
      ftq_block[ftq_wr_ptr[FTQ_IDX_W-1:0]] <= ftq_wr_block;
      ftq_meta_written[ftq_wr_ptr[FTQ_IDX_W-1:0]] <= 1'b0;
    end
    if (ftq_ovr_valid) begin
      ftq_block[ftq_ovr_ptr[FTQ_IDX_W-1:0]] <= ftq_ovr_block;
    end
    if (ftq_meta_valid) begin
      ftq_meta_mem[ftq_meta_ptr[FTQ_IDX_W-1:0]] <= ftq_meta;
      ftq_ckpt_mem[ftq_meta_ptr[FTQ_IDX_W-1:0]] <= ftq_ckpt;
      ftq_meta_written[ftq_meta_ptr[FTQ_IDX_W-1:0]] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKER
  // ---------------------------------------------------------------------------
  bpu_ref_model model;
  string test_name;
  int errors;
  int cycle;
  int fires;
  int overrides;
  int ubtb_writes;
  int btb_pushes;
  bit check_on;
  bit expect_no_bubble;
  bit have_expect;
  logic [VA_W-1:0] expect_start;
  bit expect_hi_fault;
  bit ovr_due;
  wh_ftq_ptr_t ovr_due_ptr;
  wh_block_t ovr_due_block;
  logic [VA_W-1:0] ovr_due_next;
  bit last_fire_clean;  // last cycle wrote a block that needs no override
  wh_ftq_ptr_t last_fire_ptr;

  function automatic string block_str(wh_block_t b);
    return $sformatf(
        "start=%h len=%0d taken=%0d off=%0d kind=%0d target=%h br=%0d/%0d hi=%0d",
        b.start,
        b.len,
        b.taken,
        b.cfi_off,
        b.cfi_kind,
        b.target,
        b.br_valid,
        b.br_off,
        b.hi_fault
    );
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (dut.ubtb_write) ubtb_writes++;
      if (dut.btb_push) btb_pushes++;
    end
    if (rst_n && check_on) begin
      wh_block_t expect_block;
      wh_block_t fall_block;
      logic [VA_W-1:0] expect_next;
      logic [VA_W-1:0] fall_next;
      bit fired;
      bit was_clean;

      was_clean = last_fire_clean;
      last_fire_clean = 0;
      fired = ftq_wr_valid && ftq_wr_ready;

      if (restart.valid) begin
        if (ftq_wr_valid || ftq_ovr_valid) fail("write or override in a restart cycle");
        have_expect = 1;
        expect_start = restart.pc;
        expect_hi_fault = restart.hi_fault;
        ovr_due = 0;
      end else begin
        if (ovr_due) begin
          if (!ftq_ovr_valid) begin
            fail($sformatf("override of %h expected one cycle after its write", ovr_due_block.start
                 ));
          end else begin
            overrides++;
            if (ftq_ovr_ptr != ovr_due_ptr) fail("override names the wrong entry");
            if (ftq_ovr_block != ovr_due_block) begin
              fail($sformatf(
                   "override block %s, expected %s",
                   block_str(
                       ftq_ovr_block
                   ),
                   block_str(
                       ovr_due_block
                   )
                   ));
            end
          end
          if (ftq_wr_valid) fail("block written in the override cycle");
          expect_start = ovr_due_next;
          ovr_due = 0;
        end else if (ftq_ovr_valid) begin
          fail($sformatf("unexpected override %s", block_str(ftq_ovr_block)));
        end

        if (expect_no_bubble && was_clean && ftq_wr_ready && !ftq_wr_valid) begin
          fail("bubble after a uBTB-predicted block");
        end

        if (fired) begin
          fires++;
          if (!have_expect || ftq_wr_block.start != expect_start) begin
            fail($sformatf("block starts at %h, expected %h", ftq_wr_block.start, expect_start));
          end
          if (ftq_wr_block.hi_fault != expect_hi_fault) fail("hi_fault wrong");
          expect_hi_fault = 0;
          expect_block = model.predict(ftq_wr_block.start, ftq_wr_block.hi_fault, 1, expect_next);
          fall_block = model.predict(ftq_wr_block.start, ftq_wr_block.hi_fault, 0, fall_next);
          if (ftq_wr_block == expect_block) begin
            expect_start = expect_next;
            last_fire_clean = 1;
          end else if (ftq_wr_block == fall_block) begin
            // uBTB miss: the main BTB must correct it in the next cycle.
            expect_start = fall_next;
            ovr_due = 1;
            ovr_due_ptr = ftq_wr_ptr;
            ovr_due_block = expect_block;
            ovr_due_next = expect_next;
          end else begin
            fail($sformatf("block %s, expected %s", block_str(ftq_wr_block), block_str(expect_block)
                 ));
            expect_start = expect_next;
          end
          last_fire_ptr = ftq_wr_ptr;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_restart(logic [VA_W-1:0] pc, wh_ftq_ptr_t ptr = '0, bit hi_fault = 0,
                            int off = 0, wh_cfi_e cfi = CFI_NONE, bit taken = 0,
                            bit commit_time = 0);
    restart = '0;
    restart.valid = 1'b1;
    restart.src = FL_BACKEND;
    restart.ptr = ptr;
    restart.off = BLOCK_OFF_W'(off);
    restart.pc = pc;
    restart.hi_fault = hi_fault;
    restart.taken = taken;
    restart.cfi = cfi;
    restart.len = 4'd4;
    restart.inst_pc = pc;
    restart.commit_time = commit_time;
    flush = '0;
    flush.valid = 1'b1;
    flush.src = FL_BACKEND;
    flush.all = 1'b1;
    step();
    restart = '0;
    flush   = '0;
  endtask

  // Ready is sampled before the edge that takes the record.
  task automatic send_train(wh_train_t record);
    bit taken;
    train = record;
    train_valid = 1'b1;
    do begin
      taken = train_ready;
      step();
    end while (!taken);
    train_valid = 1'b0;
    train = '0;
  endtask

  // A retired block whose taken transfer (or not-taken conditional) was
  // found by a redirect, with the main BTB entry not found at prediction.
  function automatic wh_train_t redirect_record(logic [VA_W-1:0] start, entry_t e, int way);
    wh_train_t t;
    wh_bpu_meta_t meta;
    int n;
    int room;
    room = 4096 - int'(start[11:0]);
    t = '0;
    t.start = start;
    t.pd_valid = 1'b1;
    t.mispredict = 1'b1;
    n = 0;
    if (e.cond_valid) begin
      t.pd.cfi_valid[n] = 1'b1;
      t.pd.cfi_off[n] = BLOCK_OFF_W'(e.cond_off);
      t.pd.cfi_kind[n] = CFI_BRANCH;
      t.pd.cfi_target[n] = e.cond_target;
      t.pd.cfi_len[n] = e.cond_rvc ? 4'd2 : 4'd4;
      t.pd.br_mask[e.cond_off/2] = 1'b1;
      n++;
    end
    if (e.jump_valid && !(e.cond_valid && e.cond_taken)) begin
      t.pd.cfi_valid[n] = 1'b1;
      t.pd.cfi_off[n] = BLOCK_OFF_W'(e.jump_off);
      t.pd.cfi_kind[n] = e.jump_kind;
      t.pd.cfi_target[n] = e.jump_target;
      t.pd.cfi_len[n] = e.jump_rvc ? 4'd2 : 4'd4;
    end
    if (e.cond_valid && (e.cond_taken || !e.jump_valid)) begin
      t.mis_off = BLOCK_OFF_W'(e.cond_off);
      t.mis_cfi = CFI_BRANCH;
      t.mis_taken = e.cond_taken;
      t.len = BLOCK_OFF_W'(e.cond_off + (e.cond_rvc ? 2 : 4));
      t.mis_target = e.cond_taken ? e.cond_target : start + VA_W'(t.len);
    end else begin
      t.mis_off = BLOCK_OFF_W'(e.jump_off);
      t.mis_cfi = e.jump_kind;
      t.mis_taken = 1'b1;
      t.len = BLOCK_OFF_W'(e.jump_off + (e.jump_rvc ? 2 : 4));
      t.mis_target = e.jump_target;
    end
    t.pred.start = start;
    t.pred.len = BLOCK_OFF_W'((room < W) ? room : W);
    meta = '0;
    meta.btb_alloc_way = WAY_W'(way);
    t.meta = BPU_META_W'(meta);
    return t;
  endfunction

  // A retired block that went exactly as predicted, with its own metadata.
  function automatic wh_train_t correct_record(int idx);
    wh_train_t t;
    wh_block_t b;
    entry_t e;
    int n;
    b = ftq_block[idx];
    t = '0;
    t.start = b.start;
    t.len = b.len;
    t.pred = b;
    t.pd_valid = 1'b1;
    t.meta = ftq_meta_mem[idx];
    n = 0;
    if (model.has_entry(b.start)) begin
      e = model.get_entry(b.start);
      if (e.cond_valid && e.cond_off < int'(b.len)) begin
        t.pd.cfi_valid[n] = 1'b1;
        t.pd.cfi_off[n] = BLOCK_OFF_W'(e.cond_off);
        t.pd.cfi_kind[n] = CFI_BRANCH;
        t.pd.cfi_target[n] = e.cond_target;
        t.pd.cfi_len[n] = e.cond_rvc ? 4'd2 : 4'd4;
        t.pd.br_mask[e.cond_off/2] = 1'b1;
        n++;
      end
      if (e.jump_valid && e.jump_off < int'(b.len)) begin
        t.pd.cfi_valid[n] = 1'b1;
        t.pd.cfi_off[n] = BLOCK_OFF_W'(e.jump_off);
        t.pd.cfi_kind[n] = e.jump_kind;
        t.pd.cfi_target[n] = e.jump_target;
        t.pd.cfi_len[n] = e.jump_rvc ? 4'd2 : 4'd4;
      end
    end
    return t;
  endfunction

  // Loop of blocks, each ending in a transfer to the next one.
  localparam int LOOP_N = 10;
  localparam int SWEEP_N = 12;
  logic [VA_W-1:0] loop_start[LOOP_N];
  entry_t loop_entry[LOOP_N];

  function automatic entry_t make_entry(int kind, logic [VA_W-1:0] start, logic [VA_W-1:0] target);
    entry_t e;
    int room;
    int window;
    room = 4096 - int'(start[11:0]);
    window = (room < W) ? room : W;
    e.cond_valid = 0;
    e.cond_off = 0;
    e.cond_rvc = 0;
    e.cond_taken = 0;
    e.cond_target = '0;
    e.jump_valid = 0;
    e.jump_off = 0;
    e.jump_kind = CFI_JUMP;
    e.jump_rvc = 0;
    e.jump_target = '0;
    case (kind)
      0: begin  // jump in the window
        e.jump_valid = 1;
        e.jump_off = 2 * $urandom_range(0, window / 2 - 2);
        e.jump_target = target;
      end
      1: begin  // 32-bit jump in the last parcel: two-byte extension
        e.jump_valid = 1;
        e.jump_off = W - 2;
        e.jump_target = target;
      end
      2: begin  // compressed jump in the last parcel
        e.jump_valid = 1;
        e.jump_off = W - 2;
        e.jump_rvc = 1;
        e.jump_target = target;
      end
      3: begin  // taken conditional
        e.cond_valid = 1;
        e.cond_off = 2 * $urandom_range(0, window / 2 - 2);
        e.cond_taken = 1;
        e.cond_target = target;
      end
      4: begin  // not-taken conditional, then a call
        e.cond_valid = 1;
        e.cond_off = 2;
        e.cond_rvc = 1;
        e.cond_target = start + VA_W'(64);
        e.jump_valid = 1;
        e.jump_off = 6;
        e.jump_kind = CFI_CALL;
        e.jump_target = target;
      end
      default: begin  // far indirect jump, through the region table
        e.jump_valid = 1;
        e.jump_off = 2 * $urandom_range(0, window / 2 - 2);
        e.jump_kind = CFI_IND;
        e.jump_target = target;
      end
    endcase
    return e;
  endfunction

  // Training, prediction, override and replay checks
  task automatic run_main();
    // -------------------------------------------------------------------------
    // Fall-through blocks during the sweep, including a page end
    // -------------------------------------------------------------------------
    do_restart(48'h0000_1234_5672, '0);
    repeat (150) begin
      ftq_wr_ready = ($urandom_range(0, 9) < 7);
      step();
    end
    ftq_wr_ready = 1'b1;
    do_restart(48'h0000_0040_0FF6, 7'd3);
    step(20);
    do_restart(48'h0000_0040_1FFE, 7'd5, 1);
    step(20);
    if (fires < 100) fail($sformatf("only %0d blocks written in the fall-through runs", fires));

    // -------------------------------------------------------------------------
    // Training during the sweep never waits for it, and the uBTB still learns
    // -------------------------------------------------------------------------
    begin
      logic [VA_W-1:0] sweep_start[SWEEP_N];
      for (int i = 0; i < SWEEP_N; i++) begin
        sweep_start[i] = 48'h0000_0500_0000 + VA_W'(i * 256 + 2 * $urandom_range(0, 40));
      end
      ftq_wr_ready = 1'b0;
      for (int i = 0; i < SWEEP_N; i++) begin
        entry_t e;
        int sent_at;
        e = make_entry(0, sweep_start[i], sweep_start[(i+1)%SWEEP_N]);
        model.set_entry(sweep_start[i], e);
        sent_at = cycle;
        send_train(redirect_record(sweep_start[i], e, i % 4));
        if (cycle - sent_at > 3) begin
          fail($sformatf(
               "training record %0d waited %0d cycles during the sweep", i, cycle - sent_at));
        end
      end
      if (dut.btb_sweep_done) fail("the sweep ended before the training check");
      step(4);
      ftq_wr_ready = 1'b1;
      fires = 0;
      expect_no_bubble = 1;
      do_restart(sweep_start[0], 7'd4);
      step(2 * SWEEP_N);
      expect_no_bubble = 0;
      if (fires != 2 * SWEEP_N)
        fail($sformatf("%0d blocks on the chain trained in the sweep", fires));
      if (dut.btb_sweep_done) fail("the sweep ended before the chain ran");
    end

    // Wait for the sweep; P1 stays idle so that training writes drain.
    ftq_wr_ready = 1'b0;
    while (!dut.btb_sweep_done) step();
    step(4);

    // -------------------------------------------------------------------------
    // Train a loop and run it back to back
    // -------------------------------------------------------------------------
    for (int i = 0; i < LOOP_N; i++) begin
      logic [VA_W-1:0] base;
      base = 48'h0003_FFF0_0000 + VA_W'(i) * 48'h0001_1000;
      loop_start[i] = base + VA_W'(2 * $urandom_range(0, 1000));
    end
    // Block 7 starts near its page end, where the page limits the window.
    loop_start[7] = {loop_start[7][VA_W-1:12], 12'hFF0} + VA_W'(W > 16 ? 0 : 4);
    // Block 8 and block 9 lie in a far region.
    loop_start[8] = loop_start[8] + 48'h0100_0000_0000;
    loop_start[9] = loop_start[9] + 48'h0100_0000_0000;
    // Each loop block is predicted once before it is trained, and its record
    // carries the metadata of that lookup, so the BTB picks the way. Random
    // starts can share a set, and a fixed way would let one loop block evict
    // another. The sets are empty after the sweep, so the loop takes the low
    // ways, and the later blocks use ways 2 and 3 so that they never evict it.
    for (int i = 0; i < LOOP_N; i++) begin
      int kind;
      wh_train_t t;
      wh_bpu_meta_t meta;
      kind = (i == 7 || i == 8 || i == 9) ? (i == 7 ? 0 : 5) : (i % 5);
      loop_entry[i] = make_entry(kind, loop_start[i], loop_start[(i+1)%LOOP_N]);

      ftq_wr_ready = 1'b1;
      do_restart(loop_start[i], '0);
      step();
      ftq_wr_ready = 1'b0;
      step(6);
      meta = wh_bpu_meta_t'(ftq_meta_mem[1][$bits(wh_bpu_meta_t)-1:0]);
      if (!ftq_meta_written[1] || ftq_block[1].start != loop_start[i] || !meta.btb_read) begin
        fail($sformatf("no lookup metadata for loop block %0d", i));
      end

      model.set_entry(loop_start[i], loop_entry[i]);
      t = redirect_record(loop_start[i], loop_entry[i], 0);
      t.meta = ftq_meta_mem[1];
      send_train(t);
      step(4);
    end
    step(8);

    ftq_wr_ready = 1'b1;
    fires = 0;
    expect_no_bubble = 1;
    do_restart(loop_start[0], 7'd2);
    step(80);
    expect_no_bubble = 0;
    if (fires != 80) fail($sformatf("%0d blocks in 80 cycles on uBTB hits", fires));

    // Back-pressure on the same loop
    repeat (100) begin
      ftq_wr_ready = ($urandom_range(0, 3) != 0);
      step();
    end
    ftq_wr_ready = 1'b0;
    step(6);

    // -------------------------------------------------------------------------
    // A block retired as predicted writes nothing
    // -------------------------------------------------------------------------
    ftq_wr_ready = 1'b1;
    do_restart(loop_start[0], 7'd10);
    step(2 * LOOP_N);
    ftq_wr_ready = 1'b0;
    step(6);
    ubtb_writes = 0;
    btb_pushes  = 0;
    for (int i = 0; i < 2 * LOOP_N; i++) begin
      int idx;
      idx = (11 + i) % FTQ_N;
      if (!ftq_meta_written[idx]) fail($sformatf("no metadata for entry %0d", idx));
      send_train(correct_record(idx));
    end
    step(4);
    if (ubtb_writes != 0 || btb_pushes != 0) begin
      fail($sformatf("unchanged blocks wrote %0d uBTB and %0d BTB entries", ubtb_writes, btb_pushes
           ));
    end

    // A direction change and a target change write each table once.
    begin
      entry_t e;
      wh_train_t t;
      wh_train_t t2;
      int idx;
      int idx0;
      idx  = -1;
      idx0 = -1;
      for (int i = 0; i < LOOP_N; i++) begin
        if (ftq_block[(11+i)%FTQ_N].start == loop_start[3]) idx = (11 + i) % FTQ_N;
        if (ftq_block[(11+i)%FTQ_N].start == loop_start[0]) idx0 = (11 + i) % FTQ_N;
      end
      t2 = correct_record(idx0);
      t2.mispredict = 1'b1;
      t2.mis_off = t2.pred.cfi_off;
      t2.mis_cfi = CFI_JUMP;
      t2.mis_taken = 1'b1;
      t2.mis_target = loop_start[0] + VA_W'(48'h2000);
      t2.pd.cfi_target[0] = t2.mis_target;
      t = correct_record(idx);
      t.mispredict = 1'b1;
      t.mis_off = t.pred.cfi_off;
      t.mis_cfi = CFI_BRANCH;
      t.mis_taken = 1'b0;
      t.mis_target = t.start + VA_W'(t.len);
      // P1 keeps the BTB port busy, so the write stays queued for the
      // lookup below.
      ftq_wr_ready = 1'b1;
      do_restart(48'h0000_0700_0000, 7'd18);
      ubtb_writes = 0;
      btb_pushes  = 0;
      send_train(t);
      send_train(t2);
      step(1);
      if (ubtb_writes != 2 || btb_pushes != 2) begin
        fail($sformatf(
             "direction change wrote %0d uBTB and %0d BTB entries", ubtb_writes, btb_pushes));
      end
      e = loop_entry[3];
      e.cond_taken = 0;
      loop_entry[3] = e;
      model.set_entry(loop_start[3], e);
      e = loop_entry[0];
      e.jump_target = t2.mis_target;
      model.set_entry(loop_start[0], e);
      // Right after the change the queued BTB words must agree with the uBTB.
      // The restart cycle drains the older word only.
      do_restart(loop_start[0], 7'd2);
      step(3);
      do_restart(loop_start[3], 7'd20);
      step(3);
      ftq_wr_ready = 1'b0;
      step(6);
    end

    // -------------------------------------------------------------------------
    // Blocks beyond the uBTB's reach: the BTB overrides one cycle later
    // -------------------------------------------------------------------------
    begin
      logic [VA_W-1:0] starts[80];
      for (int i = 0; i < 80; i++) begin
        entry_t e;
        starts[i] = 48'h0000_2000_0000 + VA_W'(i * W * 3);
        e = make_entry(0, starts[i], starts[i] + VA_W'(4096 + 2 * $urandom_range(0, 500)));
        model.set_entry(starts[i], e);
        send_train(redirect_record(starts[i], e, 2 + i % 2));
      end
      // A 32-bit jump in the page's last parcel is not predicted.
      begin
        entry_t e;
        logic [VA_W-1:0] s;
        s = 48'h0000_3000_0FF8;
        e = make_entry(0, s, 48'h0000_3000_4000);
        e.jump_off = 6;
        model.set_entry(s, e);
        send_train(redirect_record(s, e, 1));
        ftq_wr_ready = 1'b0;
        step(10);
        ftq_wr_ready = 1'b1;
        do_restart(s, '0);
        step(4);
      end
      ftq_wr_ready = 1'b0;
      step(10);
      ftq_wr_ready = 1'b1;
      overrides = 0;
      for (int i = 0; i < 80; i++) begin
        do_restart(starts[i], wh_ftq_ptr_t'(i % FTQ_N));
        step(4);
      end
      if (overrides < 10) fail($sformatf("only %0d overrides seen for 80 uBTB misses", overrides));
    end

    // -------------------------------------------------------------------------
    // Checkpoint restore and replay of the redirecting block
    // -------------------------------------------------------------------------
    begin
      wh_bpu_ckpt_t ck;
      int idx;
      int g;
      int rp;
      rp = 5;
      idx = rp + 1;
      ftq_wr_ready = 1'b1;
      do_restart(loop_start[4], wh_ftq_ptr_t'(rp));
      step(8);
      ftq_wr_ready = 1'b0;
      step(4);
      if (ftq_block[idx].start != loop_start[4]) fail("replay setup: wrong entry");
      ck = wh_bpu_ckpt_t'(ftq_ckpt_mem[idx][$bits(wh_bpu_ckpt_t)-1:0]);
      g  = int'(ck.gh_ptr);
      // The next block follows one not-taken conditional.
      ck = wh_bpu_ckpt_t'(ftq_ckpt_mem[(idx+1)%FTQ_N][$bits(wh_bpu_ckpt_t)-1:0]);
      if (int'(ck.gh_ptr) != ((g + 1) % 512)) fail("history pointer after one conditional");

      for (int v = 0; v < 4; v++) begin
        int off;
        wh_cfi_e cfi;
        bit taken;
        bit ct;
        int expect_ptr;
        off = (v == 0) ? loop_entry[4].jump_off : loop_entry[4].cond_off;
        cfi = (v == 0) ? CFI_CALL : (v == 3 ? CFI_NONE : CFI_BRANCH);
        taken = (v != 2);
        ct = (v == 3);
        if (v == 3) off = 0;
        expect_ptr = (g + model.conds_before(loop_start[4], off) + (cfi == CFI_BRANCH ? 1 : 0)) %
            512;
        ftq_wr_ready = 1'b1;
        do_restart(loop_start[5], wh_ftq_ptr_t'(idx), 0, off, cfi, taken, ct);
        // The FTQ model reuses entry idx + 1 for the first new block.
        step(6);
        ftq_wr_ready = 1'b0;
        step(4);
        ck = wh_bpu_ckpt_t'(ftq_ckpt_mem[(idx+1)%FTQ_N][$bits(wh_bpu_ckpt_t)-1:0]);
        if (int'(ck.gh_ptr) != expect_ptr) begin
          fail($sformatf(
               "replay case %0d: history pointer %0d, expected %0d", v, ck.gh_ptr, expect_ptr));
        end
        if (cfi == CFI_BRANCH && dut.u_hist.ghist[(expect_ptr+511)%512] != taken) begin
          fail($sformatf("replay case %0d: redirect outcome not in the history", v));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // REGION TABLE
  // ---------------------------------------------------------------------------
  // Two blocks jump to each other across far regions, so both targets sit in
  // the region table. Blocks that jump within their own region need no row,
  // so however many of them are trained, the pair keeps its whole targets.
  localparam int NEAR_N = 2 * REGION_N + 2;

  task automatic run_region();
    logic [VA_W-1:0] far_start[2];
    logic [VA_W-1:0] near_start[NEAR_N];

    ftq_wr_ready = 1'b0;
    while (!dut.btb_sweep_done) step();
    step(4);

    far_start[0] = 48'h0000_0800_0000 + VA_W'(2 * $urandom_range(0, 1000));
    far_start[1] = 48'h0200_0000_0000 + VA_W'(2 * $urandom_range(0, 1000));
    for (int i = 0; i < 2; i++) begin
      entry_t e;
      e = make_entry(5, far_start[i], far_start[1-i]);
      model.set_entry(far_start[i], e);
      send_train(redirect_record(far_start[i], e, i));
    end
    step(8);

    fires = 0;
    ftq_wr_ready = 1'b1;
    do_restart(far_start[0], wh_ftq_ptr_t'(1));
    step(20);
    ftq_wr_ready = 1'b0;
    step(6);
    if (fires < 10) fail($sformatf("%0d blocks on the far pair before the near blocks", fires));

    // Near blocks, one region each, in the ways the pair does not use
    for (int i = 0; i < NEAR_N; i++) begin
      entry_t e;
      near_start[i] = 48'h0000_4000_0000 + VA_W'(i) * 48'h0020_0000 +
          VA_W'(2 * $urandom_range(0, 1000));
      e = make_entry(0, near_start[i], near_start[i] + VA_W'(256 + 2 * $urandom_range(0, 500)));
      model.set_entry(near_start[i], e);
      send_train(redirect_record(near_start[i], e, 2 + i % 2));
    end
    step(8);

    ftq_wr_ready = 1'b1;
    for (int i = 0; i < NEAR_N; i++) begin
      do_restart(near_start[i], wh_ftq_ptr_t'(i % FTQ_N));
      step(3);
    end
    ftq_wr_ready = 1'b0;
    step(6);

    fires = 0;
    overrides = 0;
    ftq_wr_ready = 1'b1;
    do_restart(far_start[0], wh_ftq_ptr_t'(2));
    step(20);
    do_restart(far_start[1], wh_ftq_ptr_t'(3));
    step(20);
    ftq_wr_ready = 1'b0;
    step(6);
    if (fires < 20) fail($sformatf("%0d blocks on the far pair after the near blocks", fires));
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    fires = 0;
    overrides = 0;
    check_on = 0;
    expect_no_bubble = 0;
    have_expect = 0;
    ovr_due = 0;
    model = new(W);
    restart = '0;
    flush = '0;
    train = '0;
    train_valid = 1'b0;
    ftq_wr_ready = 1'b1;
    tage_en = 1'b1;
    ittage_en = 1'b1;
    ras_ckpt = '0;
    ras_full = 1'b0;
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    check_on = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "main";
    case (test_name)
      "main":   run_main();
      "region": run_region();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    step(10);
    $display("bpu: %0d fires, %0d overrides checked", fires, overrides);
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    if (errors != 0) $error("bpu unit test failed with %0d errors", errors);
    $finish;
  end

endmodule
