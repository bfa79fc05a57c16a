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
  logic xlate;
  logic wrap;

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
      .xlate(xlate),
      .wrap(wrap),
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

  // A write offered with an override is dropped, and an override that
  // comes with a restart, as the FTQ does.
  logic ftq_wr_take;
  logic ftq_ovr_take;

  assign ftq_wr_take  = ftq_wr_valid && ftq_wr_ready && !ftq_ovr_valid;
  assign ftq_ovr_take = ftq_ovr_valid && !restart.valid;
  assign ftq_wr_ptr = ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= '0;
      ckpt_rd_valid <= 1'b0;
      booted <= 1'b0;
    end else begin
      if (restart.valid) begin
        ptr_q <= booted ? ptr_inc(restart.ptr) : '0;
      end else if (ftq_ovr_take) begin
        ptr_q <= ptr_inc(ftq_ovr_ptr);
      end else if (ftq_wr_take) begin
        ptr_q <= ptr_inc(ptr_q);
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
    if (ftq_wr_take) begin
      ftq_block[ftq_wr_ptr[FTQ_IDX_W-1:0]] <= ftq_wr_block;
      ftq_meta_written[ftq_wr_ptr[FTQ_IDX_W-1:0]] <= 1'b0;
    end
    if (ftq_ovr_take) begin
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

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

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
      fired = ftq_wr_take;

      if (restart.valid) begin
        if (ftq_wr_valid || ras_ovr_valid) fail("write or return-stack override in a restart cycle");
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
          if (ftq_wr_valid && ftq_wr_ready && dut.p1_fire) fail("P1 moved on in the override cycle");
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

    // Wait for the sweeps; P1 stays idle so that training writes drain.
    ftq_wr_ready = 1'b0;
    while (!dut.btb_sweep_done || !dut.pred_ready) step();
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
    while (!dut.btb_sweep_done || !dut.pred_ready) step();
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

  // ---------------------------------------------------------------------------
  // DIRECT TARGETS ACROSS A 2 MB BOUNDARY
  // ---------------------------------------------------------------------------
  // A block just below a 2 MB boundary jumps forward past it and the block
  // there jumps back, so the slots carry the codes for the next and the
  // previous region.
  task automatic run_cross();
    logic [VA_W-1:0] boundary;
    logic [VA_W-1:0] below[2];
    logic [VA_W-1:0] above[2];
    entry_t e;

    ftq_wr_ready = 1'b0;
    while (!dut.btb_sweep_done || !dut.pred_ready) step();
    step(4);

    boundary = 48'h0000_4020_0000 + VA_W'($urandom_range(0, 63)) * 48'h0020_0000;
    for (int i = 0; i < 2; i++) begin
      below[i] = boundary - VA_W'(W * (2 + 4 * i)) - VA_W'(2 * $urandom_range(0, 7));
      above[i] = boundary + VA_W'(W * 4 * i) + VA_W'(2 * $urandom_range(0, 7));
    end

    // Jumps: below[0] to above[0] and back
    e = make_entry(0, below[0], above[0]);
    model.set_entry(below[0], e);
    send_train(redirect_record(below[0], e, 0));
    e = make_entry(0, above[0], below[0]);
    model.set_entry(above[0], e);
    send_train(redirect_record(above[0], e, 1));

    // Jumps in the window's last parcel: below[1] to above[1] and back
    e = make_entry(1, below[1], above[1]);
    model.set_entry(below[1], e);
    send_train(redirect_record(below[1], e, 2));
    e = make_entry(2, above[1], below[1]);
    model.set_entry(above[1], e);
    send_train(redirect_record(above[1], e, 3));
    step(8);

    for (int i = 0; i < 2; i++) begin
      fires = 0;
      ftq_wr_ready = 1'b1;
      do_restart(below[i], wh_ftq_ptr_t'(i));
      step(30);
      ftq_wr_ready = 1'b0;
      step(6);
      if (fires < 20) fail($sformatf("%0d blocks on the pair across %h", fires, boundary));
    end
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTION AND INDIRECT PREDICTOR MODEL
  // ---------------------------------------------------------------------------
  localparam int TAGE_N = CFG.tage_tables;
  localparam int TAGE_IW = $clog2(CFG.tage_entries);
  localparam int IT_N = CFG.ittage_tables;
  localparam int IT_IW = $clog2(CFG.ittage_entries);
  localparam int BIM_IW = $clog2(CFG.bim_entries);
  localparam int HBITS = 300;

  typedef struct {
    bit [HBITS-1:0] h;  // newest bit at 0
    int unsigned ptr;
    logic [15:0] path;
  } hstate_t;

  function automatic int m_len(int f);
    int large_len[6] = '{16, 28, 48, 84, 147, 256};
    int small_len[6] = '{16, 40, 102, 256, 0, 0};
    int ind_len  [4] = '{16, 28, 48, 84};
    if (f >= 6) return ind_len[f-6];
    return (TAGE_N == 6) ? large_len[f] : small_len[f];
  endfunction

  function automatic longint unsigned m_fold(hstate_t st, int len, int width);
    longint unsigned r = 0;
    for (int i = 0; i < len; i++) begin
      if (st.h[i]) r ^= longint'(1) << (i % width);
    end
    return r;
  endfunction

  function automatic hstate_t m_push(hstate_t st, bit b);
    st.h   = {st.h[HBITS-2:0], b};
    st.ptr = (st.ptr + 1) % 512;
    return st;
  endfunction

  function automatic logic [15:0] m_path(logic [15:0] p, logic [3:0] src);
    return {p[13:0], 2'b00} ^ {12'b0, src};
  endfunction

  function automatic hstate_t m_apply_block(hstate_t st, wh_block_t b);
    if (b.br_valid) st = m_push(st, 1'b0);
    if (b.taken && b.cfi_kind == CFI_BRANCH) st = m_push(st, 1'b1);
    if (b.taken) st.path = m_path(st.path, b.start[4:1] + 4'(b.cfi_off >> 1));
    return st;
  endfunction

  function automatic hstate_t m_replay(hstate_t st, wh_block_t b, wh_restart_t r);
    if (b.br_valid && b.br_off < r.off) st = m_push(st, 1'b0);
    if (b.taken && b.cfi_kind == CFI_BRANCH && b.cfi_off < r.off) st = m_push(st, 1'b1);
    if (r.cfi == CFI_BRANCH) st = m_push(st, r.taken);
    if (r.taken && r.cfi != CFI_NONE) st.path = m_path(st.path, b.start[4:1] + 4'(r.off >> 1));
    return st;
  endfunction

  function automatic longint unsigned mask(int w);
    return (longint'(1) << w) - 1;
  endfunction

  function automatic int m_bim_idx(logic [VA_W-1:0] s);
    longint unsigned p = longint'(s) >> 1;
    return int'((p ^ (p >> BIM_IW)) & mask(BIM_IW));
  endfunction

  function automatic int m_tage_idx(logic [VA_W-1:0] s, hstate_t st, int t);
    longint unsigned p = longint'(s) >> 1;
    return int'((p ^ (p >> TAGE_IW) ^ m_fold(st, m_len(t), TAGE_IW)) & mask(TAGE_IW));
  endfunction

  function automatic int m_tage_tag(logic [VA_W-1:0] s, hstate_t st, int t);
    longint unsigned p = longint'(s) >> 1;
    return int'(((p >> TAGE_IW) ^ m_fold(st, m_len(t), 9) ^ (m_fold(st, m_len(t), 8) << 1)) & 511);
  endfunction

  function automatic int m_it_idx(logic [VA_W-1:0] s, hstate_t st, int t);
    longint unsigned p;
    longint unsigned ph;
    logic [15:0] pv;
    p  = longint'(s) >> 1;
    ph = 0;
    pv = st.path;
    for (int i = 0; i < 16; i++) begin
      ph = ph ^ (longint'(pv[i]) << ((i + t * (i / IT_IW)) % IT_IW));
    end
    return int'((p ^ (p >> IT_IW) ^ ph ^ m_fold(st, m_len(6 + t), IT_IW)) & mask(IT_IW));
  endfunction

  function automatic int m_it_tag(logic [VA_W-1:0] s, hstate_t st, int t);
    longint unsigned p = longint'(s) >> 1;
    return int'(((p >> IT_IW) ^ m_fold(
        st, m_len(6 + t), 9
    ) ^ (m_fold(
        st, m_len(6 + t), 8
    ) << 1)) & 511);
  endfunction

  // Tables
  wh_bim_row_t m_bim[int];
  wh_tage_row_t m_tage[int];  // key: table, slot, row
  wh_ittage_row_t m_it[int];  // key: table, row
  int m_epoch;
  int m_use_alt;
  int m_age;
  bit m_alloc_pass;

  function automatic int tkey(int t, int s, int row);
    return (t * 2 + s) * 65536 + row;
  endfunction

  function automatic wh_bim_row_t m_bim_row(int idx);
    return m_bim.exists(idx) ? m_bim[idx] : {2'b01, 2'b01};
  endfunction

  function automatic wh_tage_row_t m_tage_row(int t, int s, int row);
    return m_tage.exists(tkey(t, s, row)) ? m_tage[tkey(t, s, row)] : '0;
  endfunction

  function automatic wh_ittage_row_t m_it_row(int t, int row);
    return m_it.exists(tkey(t, 0, row)) ? m_it[tkey(t, 0, row)] : '0;
  endfunction

  // Expected metadata of a lookup
  function automatic wh_tage_meta_t m_tage_meta(logic [VA_W-1:0] s, hstate_t st, bit tag_read);
    wh_tage_meta_t m;
    wh_bim_row_t   brow;
    m = '0;
    m.bim_read = 1'b1;
    m.bim_idx = MAX_BIM_IDX_W'(m_bim_idx(s));
    m.tage_read = tag_read;
    brow = m_bim_row(m_bim_idx(s));
    if (tag_read) begin
      for (int t = 0; t < TAGE_N; t++) begin
        m.idx[t] = FOLD_IDX_W'(m_tage_idx(s, st, t));
        m.tag[t] = PRED_TAG_W'(m_tage_tag(s, st, t));
      end
    end
    for (int sl = 0; sl < 2; sl++) begin
      int prov;
      int alt;
      bit bim_dir;
      bit alt_dir;
      bit prov_dir;
      bit newish;
      wh_tage_row_t rows[6];
      prov = 0;
      alt  = 0;
      for (int t = 0; t < TAGE_N; t++) begin
        rows[t] = tag_read ? m_tage_row(t, sl, int'(m.idx[t])) : '0;
        m.slot[sl].useful[t] = tag_read && rows[t].u && (int'(rows[t].epoch) == m_epoch);
        if (tag_read && rows[t].valid && rows[t].tag == m.tag[t]) begin
          alt  = prov;
          prov = t + 1;
        end
      end
      bim_dir  = brow[sl][1];
      alt_dir  = (alt != 0) ? rows[alt-1].ctr[2] : bim_dir;
      prov_dir = bim_dir;
      newish   = 0;
      if (prov != 0) begin
        m.slot[sl].prov_ctr = rows[prov-1].ctr;
        m.slot[sl].prov_u = rows[prov-1].u;
        m.slot[sl].prov_epoch = rows[prov-1].epoch;
        prov_dir = rows[prov-1].ctr[2];
        newish = (rows[prov-1].ctr == 3 || rows[prov-1].ctr == 4) && !m.slot[sl].useful[prov-1];
      end
      m.slot[sl].prov = PROV_W'(prov);
      m.slot[sl].alt_dir = alt_dir;
      m.slot[sl].bim_ctr = brow[sl];
      if (!tage_en) m.slot[sl].dir = bim_dir;
      else if (newish && m_use_alt >= 8) m.slot[sl].dir = alt_dir;
      else m.slot[sl].dir = prov_dir;
    end
    return m;
  endfunction

  function automatic wh_ittage_meta_t m_it_meta(logic [VA_W-1:0] s, hstate_t st, bit tag_read);
    wh_ittage_meta_t m;
    wh_ittage_row_t rows[4];
    int prov;
    m = '0;
    if (!tag_read) return m;
    m.read = 1'b1;
    prov   = 0;
    for (int t = 0; t < IT_N; t++) begin
      m.idx[t] = FOLD_IDX_W'(m_it_idx(s, st, t));
      m.tag[t] = PRED_TAG_W'(m_it_tag(s, st, t));
      rows[t] = m_it_row(t, int'(m.idx[t]));
      m.useful[t] = rows[t].u && (int'(rows[t].epoch) == m_epoch);
      if (rows[t].valid && rows[t].tag == m.tag[t]) prov = t + 1;
    end
    m.prov = PROV_W'(prov);
    if (prov != 0) begin
      m.prov_conf = rows[prov-1].conf;
      m.prov_u = rows[prov-1].u;
      m.prov_epoch = rows[prov-1].epoch;
      m.prov_target = rows[prov-1].target;
    end
    return m;
  endfunction

  // Expected table writes of one training record; the model tables and
  // counters move on as the design's do.
  function automatic wh_pred_wr_t m_train(wh_tage_meta_t tm, wh_ittage_meta_t im, bit [1:0] cv,
                                          bit [1:0] ct, bit iv, logic [VA_W-1:0] itgt, bit dropped);
    wh_pred_wr_t w;
    wh_bim_row_t bnew;
    w = '0;
    bnew = {tm.slot[1].bim_ctr, tm.slot[0].bim_ctr};
    for (int sl = 0; sl < 2; sl++) begin
      if (cv[sl]) begin
        if (ct[sl] && bnew[sl] != 3) bnew[sl] = bnew[sl] + 1;
        if (!ct[sl] && bnew[sl] != 0) bnew[sl] = bnew[sl] - 1;
      end
    end
    if (tm.bim_read && bnew != {tm.slot[1].bim_ctr, tm.slot[0].bim_ctr}) begin
      w.bim_we  = 1;
      w.bim_idx = tm.bim_idx;
      w.bim_row = bnew;
    end

    if (tm.tage_read && tage_en) begin
      for (int sl = 0; sl < 2; sl++) begin
        int prov;
        bit o;
        bit pdir;
        if (!cv[sl]) continue;
        prov = int'(tm.slot[sl].prov);
        o = ct[sl];
        pdir = tm.slot[sl].prov_ctr[2];
        if (prov != 0) begin
          wh_tage_row_t r;
          wh_tage_row_t n;
          r.valid = 1;
          r.tag = tm.tag[prov-1];
          r.ctr = tm.slot[sl].prov_ctr;
          r.u = tm.slot[sl].prov_u;
          r.epoch = tm.slot[sl].prov_epoch;
          n = r;
          if (o && r.ctr != 7) n.ctr = r.ctr + 1;
          if (!o && r.ctr != 0) n.ctr = r.ctr - 1;
          if (pdir != tm.slot[sl].alt_dir) begin
            n.u = (pdir == o);
            n.epoch = EPOCH_W'(m_epoch);
          end
          if (n != r) begin
            w.tage_we[prov-1][sl]  = 1;
            w.tage_row[prov-1][sl] = n;
          end
          if ((r.ctr == 3 || r.ctr == 4) && !tm.slot[sl].useful[prov-1] &&
              pdir != tm.slot[sl].alt_dir) begin
            if (tm.slot[sl].alt_dir == o && m_use_alt < 15) m_use_alt++;
            if (tm.slot[sl].alt_dir != o && m_use_alt > 0) m_use_alt--;
          end
        end
        if (tm.slot[sl].dir != o) begin
          for (int t = prov; t < TAGE_N; t++) begin
            if (!tm.slot[sl].useful[t]) begin
              w.tage_we[t][sl] = 1;
              w.tage_row[t][sl].valid = 1;
              w.tage_row[t][sl].tag = tm.tag[t];
              w.tage_row[t][sl].ctr = o ? 4 : 3;
              w.tage_row[t][sl].epoch = EPOCH_W'(m_epoch);
              break;
            end
          end
        end
      end
    end

    if (im.read && ittage_en && iv) begin
      logic [TGT_W-1:0] a;
      int prov;
      bit miss;
      a = itgt[VA_W-1:1];
      prov = int'(im.prov);
      miss = (prov == 0) || (im.prov_target != a);
      if (prov != 0) begin
        wh_ittage_row_t r;
        wh_ittage_row_t n;
        r.valid = 1;
        r.tag = im.tag[prov-1];
        r.target = im.prov_target;
        r.conf = im.prov_conf;
        r.u = im.prov_u;
        r.epoch = im.prov_epoch;
        n = r;
        if (!miss) begin
          if (r.conf != 3) n.conf = r.conf + 1;
          n.u = 1;
          n.epoch = EPOCH_W'(m_epoch);
        end else if (r.conf == 0) begin
          n.target = a;
        end else begin
          n.conf = r.conf - 1;
        end
        if (n != r) begin
          w.ittage_we[prov-1]  = 1;
          w.ittage_row[prov-1] = n;
        end
      end
      if (miss) begin
        int cands[$];
        int pick;
        for (int t = prov; t < IT_N; t++) begin
          if (!im.useful[t]) cands.push_back(t);
        end
        pick = (m_alloc_pass && cands.size() > 1) ? 1 : 0;
        if (cands.size() > 0) m_alloc_pass = !m_alloc_pass;
        for (int t = prov; t < IT_N; t++) begin
          if (cands.size() > 0 && t == cands[pick]) begin
            w.ittage_we[t] = 1;
            w.ittage_row[t].valid = 1;
            w.ittage_row[t].tag = im.tag[t];
            w.ittage_row[t].target = a;
            w.ittage_row[t].epoch = EPOCH_W'(m_epoch);
          end
        end
      end
    end

    // Apply the writes, unless the design dropped them on a full queue, and age
    if (w.bim_we && !dropped) m_bim[int'(w.bim_idx)] = w.bim_row;
    for (int t = 0; t < TAGE_N; t++) begin
      for (int sl = 0; sl < 2; sl++) begin
        if (w.tage_we[t][sl] && !dropped) m_tage[tkey(t, sl, int'(tm.idx[t]))] = w.tage_row[t][sl];
      end
    end
    for (int t = 0; t < IT_N; t++) begin
      if (w.ittage_we[t] && !dropped) m_it[tkey(t, 0, int'(im.idx[t]))] = w.ittage_row[t];
    end
    m_age++;
    if (m_age == 2048) begin
      m_age   = 0;
      m_epoch = (m_epoch + 1) % 4;
    end
    return w;
  endfunction

  function automatic bit wr_any(wh_pred_wr_t w);
    return w.bim_we || (|w.tage_we) || (|w.ittage_we);
  endfunction

  // Fields that the writes use
  function automatic bit wr_same(wh_pred_wr_t a, wh_pred_wr_t b);
    if (a.bim_we != b.bim_we || a.tage_we != b.tage_we || a.ittage_we != b.ittage_we) return 0;
    if (a.bim_we && (a.bim_idx != b.bim_idx || a.bim_row != b.bim_row)) return 0;
    for (int t = 0; t < MAX_TAGE_TABLES; t++) begin
      for (int sl = 0; sl < 2; sl++) begin
        if (a.tage_we[t][sl] && a.tage_row[t][sl] != b.tage_row[t][sl]) return 0;
      end
    end
    for (int t = 0; t < MAX_ITTAGE_TABLES; t++) begin
      if (a.ittage_we[t] && a.ittage_row[t] != b.ittage_row[t]) return 0;
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // PREDICTOR MONITOR
  // ---------------------------------------------------------------------------
  // Histories before each block, from the blocks as written and overridden,
  // and replayed from the surviving block on every restart.
  bit pred_mon;
  hstate_t chain;
  hstate_t pre_state[1 << FTQ_IDX_W];
  bit pre_tagged[1 << FTQ_IDX_W];
  bit quiet_p3[1 << FTQ_IDX_W];
  int last_restart_cycle;
  bit model_booted;
  int hist_checks;
  int path_checks;
  bit path_due;
  logic [15:0] path_exp;
  bit zero_inst_pc;
  int meta_checks;
  int wr_checks;

  typedef struct {
    wh_tage_meta_t tm;
    wh_ittage_meta_t im;
    bit [1:0] cv;
    bit [1:0] ct;
    bit iv;
    logic [VA_W-1:0] itgt;
  } exp_rec_t;
  exp_rec_t exp_q[$];
  int it_provider;
  int it_wrong;

  function automatic void check_ckpt(int idx, wh_bpu_ckpt_t ck);
    hstate_t st;
    st = pre_state[idx];
    hist_checks++;
    if (int'(ck.gh_ptr) != int'(st.ptr)) begin
      fail($sformatf("entry %0d: history pointer %0d, model %0d", idx, ck.gh_ptr, st.ptr));
    end
    if (ck.path !== st.path) begin
      fail($sformatf("entry %0d: path %h, model %h", idx, ck.path, st.path));
    end
    for (int f = 0; f < FOLDS_N; f++) begin
      wh_bpu_fold_t e;
      int iw;
      e  = '0;
      iw = (f < 6) ? TAGE_IW : IT_IW;
      if (f < TAGE_N || f >= 6) begin
        e.idx   = FOLD_IDX_W'(m_fold(st, m_len(f), iw));
        e.tag_a = PRED_TAG_W'(m_fold(st, m_len(f), 9));
        e.tag_b = (PRED_TAG_W - 1)'(m_fold(st, m_len(f), 8));
      end
      if (ck.folds[f] !== e) begin
        fail($sformatf("entry %0d: fold %0d is %h, model %h", idx, f, ck.folds[f], e));
      end
    end
  endfunction

  function automatic void check_meta(int idx, wh_bpu_meta_t m);
    wh_tage_meta_t   et;
    wh_ittage_meta_t ei;
    wh_tage_meta_t   gt;
    wh_ittage_meta_t gi;
    et = m_tage_meta(ftq_block[idx].start, pre_state[idx], pre_tagged[idx]);
    ei = m_it_meta(ftq_block[idx].start, pre_state[idx], pre_tagged[idx]);
    gt = m.tage;
    gi = m.ittage;
    if (!gt.tage_read) begin
      gt.idx = '0;
      gt.tag = '0;
    end
    if (!gi.read) begin
      gi.idx = '0;
      gi.tag = '0;
    end
    meta_checks++;
    if (gt !== et) fail($sformatf("entry %0d: TAGE lookup %h, model %h", idx, gt, et));
    if (gi !== ei) fail($sformatf("entry %0d: ITTAGE lookup %h, model %h", idx, gi, ei));
  endfunction

  always @(posedge clk) begin
    if (rst_n && !pred_mon && dut.u_pred_train.counted) m_age++;
    if (rst_n && pred_mon) begin
      if (dut.p3_valid && dut.p3_quiet) quiet_p3[dut.p3.ptr[FTQ_IDX_W-1:0]] = 1;
      if (ftq_meta_valid) begin
        check_ckpt(int'(ftq_meta_ptr[FTQ_IDX_W-1:0]), wh_bpu_ckpt_t'(ftq_ckpt[$bits(wh_bpu_ckpt_t
                   )-1:0]));
        check_meta(int'(ftq_meta_ptr[FTQ_IDX_W-1:0]), wh_bpu_meta_t'(ftq_meta[$bits(wh_bpu_meta_t
                   )-1:0]));
      end
      // Path history restored and replayed, in the cycle after a restart
      if (path_due) begin
        path_checks++;
        if (dut.u_hist.cur_path !== path_exp) begin
          fail($sformatf("path after restart %h, model %h", dut.u_hist.cur_path, path_exp));
        end
      end
      path_due = 0;
      if (restart.valid) begin
        if (model_booted) begin
          chain = m_replay(pre_state[restart.ptr[FTQ_IDX_W-1:0]],
                           ftq_block[restart.ptr[FTQ_IDX_W-1:0]], restart);
          path_due = 1;
          path_exp = chain.path;
        end
        model_booted = 1;
        last_restart_cycle = cycle;
      end else if (ftq_ovr_take) begin
        chain = m_apply_block(pre_state[ftq_ovr_ptr[FTQ_IDX_W-1:0]], ftq_ovr_block);
      end else if (ftq_wr_take) begin
        pre_state[ftq_wr_ptr[FTQ_IDX_W-1:0]] = chain;
        pre_tagged[ftq_wr_ptr[FTQ_IDX_W-1:0]] = (cycle != last_restart_cycle + 1);
        quiet_p3[ftq_wr_ptr[FTQ_IDX_W-1:0]] = 0;
        chain = m_apply_block(chain, ftq_wr_block);
      end
      if (dut.u_pred_train.counted) begin
        exp_rec_t r;
        wh_pred_wr_t w;
        if (exp_q.size() == 0) begin
          fail("predictor training without a record");
        end else begin
          r = exp_q.pop_front();
          if (r.iv && r.im.prov != 0) begin
            it_provider++;
            if (r.im.prov_target != r.itgt[VA_W-1:1]) it_wrong++;
          end
          w = m_train(r.tm, r.im, r.cv, r.ct, r.iv, r.itgt, dut.u_pred_train.drop);
          wr_checks++;
          if (dut.u_pred_train.push_req != wr_any(
                  w
              ) || (wr_any(
                  w
              ) && !wr_same(
                  w, dut.u_pred_train.w
              ))) begin
            fail($sformatf("table writes %h, model %h", dut.u_pred_train.w, w));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PREDICTOR TEST PROGRAM
  // ---------------------------------------------------------------------------
  // Segments of three blocks: two conditionals in the window's last four
  // bytes, whose fall-through is the next block, then a jump or an indirect
  // jump. The first conditional of a segment jumps to the last block of the
  // next one. Conditionals follow per-block periods, and indirect jumps pick
  // one of three targets.
  localparam int SEG_N = 8;

  typedef struct {
    int id;
    int kind;  // 0 conditional, 1 jump, 2 indirect
    logic [VA_W-1:0] target[3];
    int count;
  } prog_t;

  prog_t prog[longint unsigned];
  logic [VA_W-1:0] seg_base[SEG_N];
  logic [VA_W-1:0] btb_tgt[longint unsigned];
  bit steady;
  int steady_tgt;

  // Dispatch loop: one indirect jump picks the next op block from a bytecode
  // sequence, and every op block jumps back to it.
  localparam int OP_N = 6;
  localparam int OP_SEQ_N = 13;
  localparam int OP_SEQ[OP_SEQ_N] = '{0, 1, 2, 0, 3, 1, 4, 0, 2, 5, 1, 3, 5};
  bit interp;
  int op_seq[OP_SEQ_N];
  logic [VA_W-1:0] op_start[OP_N];
  logic [VA_W-1:0] disp_start;
  int op_recent[4];  // newest in [3]
  int op_count;
  bit op_warm;
  int disp_n;
  int disp_misses;
  int ctx_checks;
  logic [MAX_ITTAGE_TABLES-1:0][FOLD_IDX_W-1:0] ctx_idx[int];

  typedef struct {
    wh_block_t blk;
    wh_bpu_meta_t meta;
    bit correct;
    bit o;
    logic [VA_W-1:0] next;
    int kind;
  } resolved_t;
  resolved_t resolved_q[$];

  function automatic bit cond_outcome(ref prog_t p);
    int period;
    bit o;
    period = 1 + p.id % 4;
    if (steady) o = 1;
    else if (p.id % 5 == 4) o = $urandom_range(0, 1);
    else o = (p.count % (period + 1)) != period;
    p.count++;
    return o;
  endfunction

  task automatic build_program();
    for (int i = 0; i < SEG_N; i++) begin
      seg_base[i] = 48'h0000_1000_0000 + VA_W'(i) * 48'h3000 + VA_W'(2 * $urandom_range(0, 1400));
    end
    for (int i = 0; i < SEG_N; i++) begin
      for (int b = 0; b < 3; b++) begin
        prog_t p;
        entry_t e;
        logic [VA_W-1:0] s;
        s = seg_base[i] + VA_W'(b * W);
        p.id = i * 3 + b;
        p.count = 0;
        p.kind = (b < 2) ? 0 : ((i % 4 < 2) ? 2 : 1);
        p.target[0] = (b == 0) ? seg_base[(i+1)%SEG_N] + VA_W'(2 * W) : seg_base[(i+3)%SEG_N];
        p.target[1] = seg_base[(i+2)%SEG_N];
        p.target[2] = seg_base[(i+5)%SEG_N];
        if (b == 2) p.target[0] = seg_base[(i+1)%SEG_N];
        prog[longint'(s)] = p;
        e = make_entry(0, s, p.target[0]);
        e.jump_valid = 0;
        if (p.kind == 0) begin
          e.cond_valid = 1;
          e.cond_off = W - 4;
          e.cond_taken = 1;
          e.cond_target = p.target[0];
        end else begin
          e.jump_valid = 1;
          e.jump_off = W - 4;
          e.jump_kind = (p.kind == 2) ? CFI_IND : CFI_JUMP;
          e.jump_target = p.target[0];
        end
        model.set_entry(s, e);
        btb_tgt[longint'(s)] = p.target[0];
        send_train(redirect_record(s, e, b));
      end
    end
  endtask

  function automatic wh_train_t pred_record(resolved_t r);
    wh_train_t t;
    prog_t p;
    p = prog[longint'(r.blk.start)];
    t = '0;
    t.start = r.blk.start;
    t.len = BLOCK_OFF_W'(W);
    t.pred = r.blk;
    t.pd_valid = 1'b1;
    t.pd.cfi_valid[0] = 1'b1;
    t.pd.cfi_off[0] = BLOCK_OFF_W'(W - 4);
    t.pd.cfi_kind[0] = (r.kind == 0) ? CFI_BRANCH : (r.kind == 2 ? CFI_IND : CFI_JUMP);
    t.pd.cfi_target[0] = (r.kind == 2) ? r.next : p.target[0];
    t.pd.cfi_len[0] = 4'd4;
    if (r.kind == 0) t.pd.br_mask[(W-4)/2] = 1'b1;
    t.mispredict = !r.correct;
    t.mis_off = BLOCK_OFF_W'(W - 4);
    t.mis_cfi = t.pd.cfi_kind[0];
    t.mis_taken = (r.kind == 0) ? r.o : 1'b1;
    t.mis_target = r.next;
    t.meta = BPU_META_W'(r.meta);
    return t;
  endfunction

  task automatic train_resolved();
    while (resolved_q.size() > 0) begin
      resolved_t r;
      exp_rec_t  x;
      r = resolved_q.pop_front();
      x.tm = r.meta.tage;
      x.im = r.meta.ittage;
      x.cv = {1'b0, r.kind == 0};
      x.ct = {1'b0, r.o};
      x.iv = r.kind == 2;
      x.itgt = r.next;
      exp_q.push_back(x);
      // Training compares with the entry as it was read for the prediction.
      if (r.kind != 0 && (!r.meta.btb_hit || r.meta.btb_entry.slot[1].lo != r.next[TGT_LO_W:1])) begin
        btb_tgt[longint'(r.blk.start)] = r.next;
      end
      send_train(pred_record(r));
    end
  endtask

  // Resolves the oldest unresolved block like a backend, and restarts
  // prediction where the block went another way.
  wh_ftq_ptr_t rp;
  logic [VA_W-1:0] act_pc;
  int mispredicts;
  int resolved_n;

  function automatic int in_flight();
    int d;
    d = int'(ptr_q[FTQ_IDX_W-1:0]) - int'(rp[FTQ_IDX_W-1:0]);
    if (ptr_q[FTQ_IDX_W] != rp[FTQ_IDX_W]) d += FTQ_N;
    return d;
  endfunction

  task automatic resolve_one();
    int idx;
    wh_block_t blk;
    wh_bpu_meta_t meta;
    prog_t p;
    resolved_t r;
    bit pred_cond_taken;
    idx = int'(rp[FTQ_IDX_W-1:0]);
    // The written flag of an entry outlives its lap.
    if (in_flight() == 0 || !ftq_meta_written[idx]) return;
    blk  = ftq_block[idx];
    meta = wh_bpu_meta_t'(ftq_meta_mem[idx][$bits(wh_bpu_meta_t)-1:0]);
    if (blk.start != act_pc) begin
      fail($sformatf("entry %0d starts at %h, the program is at %h", idx, blk.start, act_pc));
      act_pc = blk.start;
    end
    if (!prog.exists(longint'(blk.start))) begin
      fail($sformatf("block %h is not in the program", blk.start));
      return;
    end
    p = prog[longint'(blk.start)];
    r.blk = blk;
    r.meta = meta;
    r.kind = p.kind;
    pred_cond_taken = blk.taken && blk.cfi_kind == CFI_BRANCH && int'(blk.cfi_off) == W - 4;
    if (p.kind == 0) begin
      r.o = cond_outcome(p);
      r.next = r.o ? p.target[0] : blk.start + VA_W'(W);
      r.correct = r.o ? (pred_cond_taken && blk.target == p.target[0]) :
          (!blk.taken && int'(blk.len) == W);
      if (!quiet_p3[idx] && blk.br_valid + pred_cond_taken == 1 &&
          pred_cond_taken != meta.tage.slot[0].dir) begin
        fail($sformatf(
             "block %h: direction %0d, predictor %0d",
             blk.start,
             pred_cond_taken,
             meta.tage.slot[0].dir
             ));
      end
    end else begin
      r.o = 1;
      if (p.kind != 2) r.next = p.target[0];
      else if (steady) r.next = p.target[steady_tgt];
      else if (interp) r.next = op_start[op_seq[p.count%OP_SEQ_N]];
      else r.next = p.target[(p.count/2)%3];
      p.count++;
      r.correct = blk.taken && int'(blk.cfi_off) == W - 4 && blk.target == r.next;
      if (interp && p.kind == 2) interp_dispatch(meta, r.correct);
      if (interp && p.kind == 1) begin
        for (int i = 0; i < 3; i++) op_recent[i] = op_recent[i+1];
        op_recent[3] = p.id;
      end
      if (p.kind == 2 && !quiet_p3[idx] && blk.taken) begin
        logic [VA_W-1:0] expect_tgt;
        expect_tgt = (ittage_en && meta.ittage.prov != 0) ? {meta.ittage.prov_target, 1'b0} :
            btb_tgt[longint'(blk.start)];
        if (blk.target != expect_tgt) begin
          fail($sformatf("block %h: target %h, expected %h", blk.start, blk.target, expect_tgt));
        end
      end
    end
    prog[longint'(blk.start)] = p;
    resolved_q.push_back(r);
    resolved_n++;
    act_pc = r.next;
    if (r.correct) begin
      rp = ptr_inc(rp);
    end else begin
      mispredicts++;
      restart = '0;
      restart.valid = 1'b1;
      restart.src = FL_BACKEND;
      restart.ptr = rp;
      restart.off = BLOCK_OFF_W'(W - 4);
      restart.pc = r.next;
      restart.taken = (p.kind == 0) ? r.o : 1'b1;
      restart.cfi = (p.kind == 0) ? CFI_BRANCH : (p.kind == 2 ? CFI_IND : CFI_JUMP);
      restart.len = 4'd4;
      // Recovery leaves inst_pc at zero on a backend restart.
      restart.inst_pc = zero_inst_pc ? '0 : blk.start + VA_W'(W - 4);
      flush = '0;
      flush.valid = 1'b1;
      flush.src = FL_BACKEND;
      flush.all = 1'b1;
      for (int i = 0; i < (1 << FTQ_IDX_W); i++) ftq_meta_written[i] = 0;
      step();
      restart = '0;
      flush   = '0;
      // Metadata written at the restart edge belongs to dropped blocks.
      for (int i = 0; i < (1 << FTQ_IDX_W); i++) ftq_meta_written[i] = 0;
      rp = ptr_inc(rp);
    end
  endtask

  // One round: predict and resolve for a while, then stop and train.
  task automatic pred_round(int cycles, int ready_pct);
    for (int c = 0; c < cycles; c++) begin
      ftq_wr_ready = (in_flight() < FTQ_N - 8) && ($urandom_range(0, 99) < ready_pct);
      resolve_one();
      step();
    end
    ftq_wr_ready = 1'b0;
    step(4);
    for (int c = 0; c < 8; c++) begin
      resolve_one();
      step();
    end
    train_resolved();
    step(4);
  endtask

  // The dispatch block sees no conditional, so the op blocks of its last
  // four rounds fix its path and every ITTAGE index.
  function automatic void interp_dispatch(wh_bpu_meta_t meta, bit correct);
    int key;
    key = 0;
    for (int i = 0; i < 4; i++) key = key * OP_N + op_recent[i];
    op_count++;
    if (op_count > 4 && meta.ittage.read) begin
      ctx_checks++;
      if (!ctx_idx.exists(key)) begin
        ctx_idx[key] = meta.ittage.idx;
      end else if (ctx_idx[key] != meta.ittage.idx) begin
        fail($sformatf("dispatch after ops %p: ITTAGE indices %h, earlier %h", op_recent,
                       meta.ittage.idx, ctx_idx[key]));
      end
    end
    if (op_warm) begin
      disp_n++;
      if (!correct) disp_misses++;
    end
  endfunction

  task automatic build_interp();
    entry_t e;
    prog_t p;
    disp_start = 48'h0000_2000_0100 + VA_W'(W * $urandom_range(0, 8));
    for (int k = 0; k < OP_N; k++) begin
      op_start[k] = 48'h0000_2000_1000 + VA_W'(k) * 48'h1000 + VA_W'(W * $urandom_range(0, 8)) +
          VA_W'(2 * k);
    end
    for (int i = 0; i < OP_SEQ_N; i++) op_seq[i] = OP_SEQ[i];

    p.id = 0;
    p.kind = 2;
    p.count = 0;
    p.target[0] = op_start[op_seq[0]];
    p.target[1] = p.target[0];
    p.target[2] = p.target[0];
    prog[longint'(disp_start)] = p;
    e = make_entry(0, disp_start, p.target[0]);
    e.jump_off = W - 4;
    e.jump_kind = CFI_IND;
    model.set_entry(disp_start, e);
    btb_tgt[longint'(disp_start)] = p.target[0];
    send_train(redirect_record(disp_start, e, 0));

    for (int k = 0; k < OP_N; k++) begin
      p.id = k;
      p.kind = 1;
      p.target[0] = disp_start;
      prog[longint'(op_start[k])] = p;
      e = make_entry(0, op_start[k], disp_start);
      e.jump_off = W - 4;
      model.set_entry(op_start[k], e);
      btb_tgt[longint'(op_start[k])] = disp_start;
      send_train(redirect_record(op_start[k], e, 1));
    end
  endtask

  // Every ITTAGE index must repeat with the ops before the dispatch, and
  // after the warm-up at most 10% of the dispatch jumps may miss, as the
  // specification requires of the interpreter loop.
  task automatic run_interp();
    check_on = 0;
    ftq_wr_ready = 1'b0;
    while (!dut.btb_sweep_done || !dut.pred_ready) step();
    step(4);
    interp = 1;
    build_interp();
    step(10);

    pred_mon = 1;
    chain.h = '0;
    chain.ptr = 0;
    chain.path = '0;
    act_pc = disp_start;
    do_restart(act_pc, '0);
    rp = '0;
    for (int round = 0; round < 60; round++) begin
      if (round == 20) op_warm = 1;
      pred_round(60, (round % 3 == 0) ? 100 : 80);
    end
    step(10);
    if (exp_q.size() != 0)
      fail($sformatf("%0d training records never reached the tables", exp_q.size()));
    $display("interp: %0d resolved, %0d restarts, %0d history, %0d lookup and %0d write checks",
             resolved_n, mispredicts, hist_checks, meta_checks, wr_checks);
    $display("interp: %0d dispatch jumps after the warm-up, %0d mispredicted; %0d index checks",
             disp_n, disp_misses, ctx_checks);
    $display("interp: %0d restored paths checked", path_checks);
    if (path_checks < 10) fail("too few restored paths checked");
    if (ctx_checks < 200 || disp_n < 200) fail("too few dispatch jumps");
    if (disp_misses * 10 > disp_n) begin
      fail($sformatf("%0d of %0d dispatch jumps mispredicted, above 10%%", disp_misses, disp_n));
    end
  endtask

  task automatic run_pred();
    check_on = 0;
    ftq_wr_ready = 1'b0;
    while (!dut.btb_sweep_done || !dut.pred_ready) step();
    step(4);
    build_program();
    step(10);

    pred_mon = 1;
    chain.h = '0;
    chain.ptr = 0;
    chain.path = '0;
    act_pc = seg_base[0];
    // The first restart sets no history, so the first block starts at zero.
    do_restart(act_pc, '0);
    rp = '0;
    for (int round = 0; round < 90; round++) begin
      if (round == 30) ittage_en = 1'b0;
      if (round == 40) tage_en = 1'b0;
      if (round == 50) begin
        tage_en   = 1'b1;
        ittage_en = 1'b1;
      end
      pred_round(60, (round % 3 == 0) ? 100 : 80);
    end
    if (m_epoch == 0) fail("the usefulness epoch never advanced");

    // Steady loop: every conditional taken and every indirect jump to its
    // first target, so the segments form a loop of eight blocks that must
    // run at one block per cycle.
    // The indirect jumps then move to their second target, so that ITTAGE
    // providers turn wrong and longer tables take over.
    steady = 1;
    steady_tgt = 0;
    for (int round = 0; round < 10; round++) pred_round(60, 100);
    steady_tgt = 1;
    for (int round = 0; round < 10; round++) pred_round(60, 100);
    begin
      int fires0;
      int ovr0;
      int mis0;
      fires0 = 0;
      ovr0   = 0;
      mis0   = mispredicts;
      for (int c = 0; c < 100; c++) begin
        ftq_wr_ready = 1'b1;
        resolve_one();
        if (ftq_wr_take) fires0++;
        if (ftq_ovr_valid) ovr0++;
        step();
      end
      if (fires0 < 99 || ovr0 != 0 || mispredicts != mis0) begin
        fail($sformatf(
             "steady loop: %0d blocks, %0d overrides, %0d restarts in 100 cycles",
             fires0,
             ovr0,
             mispredicts - mis0
             ));
      end
      ftq_wr_ready = 1'b0;
      step(4);
      for (int c = 0; c < 8; c++) begin
        resolve_one();
        step();
      end
      train_resolved();
    end
    step(10);
    if (exp_q.size() != 0)
      fail($sformatf("%0d training records never reached the tables", exp_q.size()));
    $display("pred: %0d resolved, %0d restarts, %0d history, %0d lookup and %0d write checks",
             resolved_n, mispredicts, hist_checks, meta_checks, wr_checks);
    $display("pred: %0d indirect jumps with an ITTAGE provider, %0d of them wrong", it_provider,
             it_wrong);
    $display("pred: %0d restored paths checked", path_checks);
    if (hist_checks < 500 || wr_checks < 500 || it_provider < 50 || path_checks < 50) begin
      fail("too few predictor checks");
    end
  endtask

  // ---------------------------------------------------------------------------
  // RETURN STACK
  // ---------------------------------------------------------------------------
  // A behavioral stack. Each cycle's state gets a snapshot number, which is
  // what the design carries in its checkpoints and hands back.
  typedef logic [VA_W-1:0] addr_q_t[$];
  addr_q_t ras_live;
  addr_q_t ras_snap[int];
  int ras_snap_n;
  bit ras_on;
  bit ras_lost;  // the stack's top names a call that lost its slot
  wh_restart_t last_restart;
  int ras_acts;
  int ras_ovrs;
  int calls_seen;

  function automatic addr_q_t ras_apply(addr_q_t st, wh_ras_op_e op, logic [VA_W-1:0] ret_addr);
    if ((op == RAS_POP || op == RAS_POP_PUSH) && st.size() > 0) void'(st.pop_back());
    if (op == RAS_PUSH || op == RAS_POP_PUSH) st.push_back(ret_addr);
    return st;
  endfunction

  task automatic ras_drive();
    ras_snap_n++;
    ras_snap[ras_snap_n] = ras_live;
    ras_ckpt = '0;
    ras_ckpt.state = RAS_STATE_W'(ras_snap_n);
    if (ras_live.size() > 0 && ras_lost) begin
      ras_ckpt.top_lost = 1'b1;
    end else if (ras_live.size() > 0) begin
      ras_ckpt.top_valid = 1'b1;
      ras_ckpt.top_addr  = ras_live[$];
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && ras_on) begin
      if (restart.valid) last_restart = restart;
      if (ras_act_valid) begin
        ras_acts++;
        // A push carries the predicted callee as its frame's call target.
        if (ras_act.op != (ftq_wr_block.taken ? ras_op_of(ftq_wr_block.cfi_kind) : RAS_NONE) ||
            ras_act.ret_addr != ftq_wr_block.start + VA_W'(ftq_wr_block.len) ||
            (ras_act.op == RAS_PUSH && ras_act.target != ftq_wr_block.target)) begin
          fail($sformatf("return-stack action %p for block %s", ras_act, block_str(ftq_wr_block)));
        end
        if (!ras_lost && ftq_wr_block.taken && (ftq_wr_block.cfi_kind == CFI_RET) &&
            ftq_wr_block.target != (ras_live.size() > 0 ? ras_live[$] : ftq_wr_block.target)) begin
          fail($sformatf(
               "return at %h predicted to %h, the stack holds %h",
               ftq_wr_block.start,
               ftq_wr_block.target,
               ras_live[$]
               ));
        end
        ras_live = ras_apply(ras_live, ras_act.op, ras_act.ret_addr);
      end
      if (ras_ovr_valid) begin
        ras_ovrs++;
        if (!ras_snap.exists(int'(ras_ovr_ckpt.state))) begin
          fail("override names an unknown return-stack state");
        end else begin
          ras_live =
              ras_apply(ras_snap[int'(ras_ovr_ckpt.state)], ras_ovr_act.op, ras_ovr_act.ret_addr);
        end
      end
      if (call_pred_valid) begin
        wh_block_t b;
        b = ftq_block[call_pred.ptr[FTQ_IDX_W-1:0]];
        if (ftq_ovr_take && ftq_ovr_ptr == call_pred.ptr) b = ftq_ovr_block;
        calls_seen++;
        if (!b.taken || !(b.cfi_kind == CFI_CALL || b.cfi_kind == CFI_ICALL) ||
            call_pred.site != b.start + VA_W'(b.cfi_off) || call_pred.callee != b.target ||
            call_pred.ret_addr != b.start + VA_W'(b.len)) begin
          fail($sformatf("call prediction %p for block %s", call_pred, block_str(b)));
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && ras_on) begin
      if (ras_ckpt_rd_valid) begin
        if (!ras_snap.exists(int'(ras_ckpt_rd.state))) begin
          fail("checkpoint names an unknown return-stack state");
        end else begin
          ras_live = ras_apply(
            ras_snap[int'(ras_ckpt_rd.state)],
            ras_op_of(
              last_restart.cfi
            ),
            last_restart.inst_pc + VA_W'(last_restart.len)
          );
        end
      end
      ras_drive();
    end
  end

  // Callers A[i] call F, which returns to the block after each call site,
  // which jumps to the next caller.
  localparam int CALLER_N = 4;

  task automatic run_ras();
    logic [VA_W-1:0] caller[CALLER_N];
    logic [VA_W-1:0] after[CALLER_N];
    logic [VA_W-1:0] callee;
    logic [VA_W-1:0] expect_seq[$];
    int call_off;
    int seen;
    int bubbles;
    bit ovr_last;
    int held;
    bit redirect_block;

    check_on = 0;
    ftq_wr_ready = 1'b0;
    while (!dut.btb_sweep_done || !dut.pred_ready) step();
    step(4);
    call_off = 6;
    callee   = 48'h0000_0900_0100;
    for (int i = 0; i < CALLER_N; i++) begin
      caller[i] = 48'h0000_0800_0000 + VA_W'(i * 48'h1000) + VA_W'(2 * $urandom_range(0, 500));
      after[i]  = caller[i] + VA_W'(call_off + 4);
    end
    for (int i = 0; i < CALLER_N; i++) begin
      entry_t e;
      e = make_entry(0, caller[i], callee);
      e.jump_off = call_off;
      e.jump_kind = CFI_CALL;
      model.set_entry(caller[i], e);
      send_train(redirect_record(caller[i], e, 0));
      e = make_entry(0, after[i], caller[(i+1)%CALLER_N]);
      e.jump_off = 2;
      model.set_entry(after[i], e);
      send_train(redirect_record(after[i], e, 1));
    end
    begin
      entry_t e;
      e = make_entry(0, callee, after[0]);
      e.jump_off = 8;
      e.jump_kind = CFI_RET;
      model.set_entry(callee, e);
      send_train(redirect_record(callee, e, 2));
    end
    step(10);

    ras_on = 1;
    ras_live.delete();
    ftq_wr_ready = 1'b1;
    do_restart(caller[0], '0);
    for (int lap = 0; lap < 6; lap++) begin
      for (int i = 0; i < CALLER_N; i++) begin
        expect_seq.push_back(caller[i]);
        expect_seq.push_back(callee);
        expect_seq.push_back(after[i]);
      end
    end
    // A call block goes ahead as soon as it reaches P1, so the loop streams
    // a block in every cycle, apart from an override's own cycle and the
    // one after it.
    seen = 0;
    bubbles = 0;
    ovr_last = 0;
    while (seen < expect_seq.size() - 4) begin
      @(posedge clk);
      if (seen > 0 && !ftq_wr_take && !ftq_ovr_valid && !ovr_last) bubbles++;
      ovr_last = ftq_ovr_valid;
      if (ftq_wr_take) begin
        if (ftq_wr_block.start != expect_seq[seen]) begin
          fail($sformatf("block %0d at %h, expected %h", seen, ftq_wr_block.start, expect_seq[seen]
               ));
        end
        seen++;
      end
      @(negedge clk);
      if (cycle > 100000) break;
    end
    if (bubbles != 0) fail($sformatf("%0d cycles without a block in the call loop", bubbles));

    // A restart inside a call block restores the stack from its checkpoint
    // and pushes the call's own return address.
    ftq_wr_ready = 1'b0;
    step(6);
    begin
      int k;
      k = -1;
      for (int i = 0; i < FTQ_N; i++) begin
        if (ftq_block[i].start == caller[2] && ftq_meta_written[i]) k = i;
      end
      if (k < 0) begin
        fail("no call block of caller 2 in the queue");
      end else begin
        ftq_wr_ready = 1'b1;
        restart = '0;
        restart.valid = 1'b1;
        restart.src = FL_BACKEND;
        restart.ptr = wh_ftq_ptr_t'(k);
        restart.off = BLOCK_OFF_W'(call_off);
        restart.pc = callee;
        restart.taken = 1'b1;
        restart.cfi = CFI_CALL;
        restart.len = 4'd4;
        restart.inst_pc = caller[2] + VA_W'(call_off);
        step();
        restart = '0;
        expect_seq.delete();
        expect_seq.push_back(callee);
        expect_seq.push_back(after[2]);
        expect_seq.push_back(caller[3]);
        expect_seq.push_back(callee);
        expect_seq.push_back(after[3]);
        seen = 0;
        for (int c = 0; c < 30 && seen < expect_seq.size(); c++) begin
          @(posedge clk);
          if (ftq_wr_take) begin
            if (ftq_wr_block.start != expect_seq[seen]) begin
              fail($sformatf(
                   "after the restart block %0d at %h, expected %h",
                   seen,
                   ftq_wr_block.start,
                   expect_seq[seen]
                   ));
            end
            seen++;
          end
          @(negedge clk);
        end
        if (seen < expect_seq.size()) fail("the path after the restart stopped");
      end
    end
    // While every return-stack slot holds a call in flight, a call block
    // waits, unless it is the first block after a restart or override. The
    // restart's target block (a call) goes ahead, then the return and the
    // jump after it, and the next caller's call block waits until a slot is
    // free.
    ftq_wr_ready = 1'b0;
    step(6);
    ftq_wr_ready = 1'b1;
    ras_full = 1'b1;
    do_restart(caller[0], '0);
    expect_seq.delete();
    expect_seq.push_back(caller[0]);
    expect_seq.push_back(callee);
    expect_seq.push_back(after[0]);
    expect_seq.push_back(caller[1]);
    seen = 0;
    held = 0;
    redirect_block = 1;
    for (int c = 0; c < 40 && seen < expect_seq.size(); c++) begin
      if (c == 30) ras_full = 1'b0;
      @(posedge clk);
      if (ras_full_stall) begin
        held++;
        if (ftq_wr_valid) fail("a block was offered while P1 waits for a return-stack slot");
        if (!(ftq_wr_block.taken && (ftq_wr_block.cfi_kind == CFI_CALL ||
            ftq_wr_block.cfi_kind == CFI_ICALL || ftq_wr_block.cfi_kind == CFI_CORET))) begin
          fail($sformatf("block %s waits for a return-stack slot", block_str(ftq_wr_block)));
        end
      end
      if (ftq_wr_take) begin
        if (ftq_wr_block.start != expect_seq[seen]) begin
          fail($sformatf("with a full stack block %0d at %h, expected %h", seen,
                         ftq_wr_block.start, expect_seq[seen]));
        end
        if (ras_full && !redirect_block && (ras_act.op == RAS_PUSH || ras_act.op == RAS_POP_PUSH)) begin
          fail($sformatf("call block at %h written past a full stack", ftq_wr_block.start));
        end
        seen++;
        redirect_block = 0;
      end
      if (ftq_ovr_valid) redirect_block = 1;
      @(negedge clk);
    end
    ras_full = 1'b0;
    if (seen < expect_seq.size()) fail("the path past the full stack stopped");
    if (held < 20) fail($sformatf("the call block waited %0d cycles, 20 expected", held));

    // A return whose stack top lost its slot predicts nothing. P1 writes the
    // uBTB's block, and P2 overrides it with one that falls through past the
    // return, so the BTB's target is never kept.
    ftq_wr_ready = 1'b0;
    step(6);
    ftq_wr_ready = 1'b1;
    do_restart(caller[1], '0);
    seen = 0;
    for (int c = 0; c < 30 && seen < 3; c++) begin
      @(posedge clk);
      if (ftq_wr_take && ftq_wr_block.start == caller[1]) ras_lost = 1;
      if (ftq_ovr_take && ftq_ovr_block.start == callee) begin
        seen = 3;
        if (ftq_ovr_block.taken) begin
          fail($sformatf("return of a lost top predicted: %s", block_str(ftq_ovr_block)));
        end
      end
      @(negedge clk);
    end
    ras_lost = 0;
    if (seen < 3) fail("the return of a lost top was not overridden");

    ftq_wr_ready = 1'b0;
    step(8);
    $display("ras: %0d actions, %0d overrides, %0d calls", ras_acts, ras_ovrs, calls_seen);
    if (ras_acts < 60 || calls_seen < 20) fail("too few return-stack events");
  endtask

  // ---------------------------------------------------------------------------
  // BTB DUPLICATES
  // ---------------------------------------------------------------------------
  function automatic int btb_set(logic [VA_W-1:0] s);
    int win_bits;
    int idx_w;
    int low;
    win_bits = $clog2(W);
    idx_w = $clog2(CFG.btb_sets);
    low = int'(s[5:1]) & ((1 << (win_bits - 1)) - 1);
    return (int'(s >> win_bits) ^ (low << (idx_w - win_bits + 1))) & ((1 << idx_w) - 1);
  endfunction

  // Training starts in the first cycles after reset, and every record of
  // one block names another way, as blocks predicted during the sweep do.
  task automatic run_dup();
    logic [VA_W-1:0] s;
    entry_t e;
    int set;
    int copies;
    check_on = 0;
    s = 48'h0000_0600_0000 + VA_W'(2 * $urandom_range(0, 1000));
    e = make_entry(3, s, s + VA_W'(48'h400));
    model.set_entry(s, e);
    ftq_wr_ready = 1'b1;
    do_restart(s, '0);
    for (int i = 0; i < 12; i++) begin
      wh_train_t t;
      wh_bpu_meta_t m;
      t = redirect_record(s, e, i % 4);
      if (i % 3 == 2) begin
        do_restart(s, wh_ftq_ptr_t'(i));
        step(6);
        m = wh_bpu_meta_t'(ftq_meta_mem[(i+1)%FTQ_N][$bits(wh_bpu_meta_t)-1:0]);
        if (!ftq_meta_written[(i+1)%FTQ_N]) fail("no metadata for a block predicted in the sweep");
        if (m.btb_read && !dut.btb_sweep_done) fail("a lookup during the sweep");
        m.btb_alloc_way = WAY_W'(i % 4);
        t.meta = BPU_META_W'(m);
      end
      send_train(t);
      step($urandom_range(0, 3));
    end
    ftq_wr_ready = 1'b0;
    while (!dut.btb_sweep_done) begin
      send_train(redirect_record(s, e, $urandom_range(0, 3)));
      step(20);
    end
    // Racing allocations after the sweep, each with its own way
    for (int i = 0; i < 8; i++) begin
      send_train(redirect_record(s, e, i % 4));
      step($urandom_range(0, 4));
    end
    step(20);
    set = btb_set(s);
    copies = 0;
    for (int w = 0; w < CFG.btb_ways; w++) begin
      wh_bpu_btb_word_t word;
      case (w)
        0: word = wh_bpu_btb_word_t'(dut.u_btb.g_way[0].u_ram.g_store.mem[set]);
        1: word = wh_bpu_btb_word_t'(dut.u_btb.g_way[1].u_ram.g_store.mem[set]);
        2: word = wh_bpu_btb_word_t'(dut.u_btb.g_way[2].u_ram.g_store.mem[set]);
        default: word = wh_bpu_btb_word_t'(dut.u_btb.g_way[3].u_ram.g_store.mem[set]);
      endcase
      if (word.valid && word.entry.slot[0].valid && word.entry.slot[0].kind == CFI_BRANCH &&
          int'(word.entry.slot[0].off) * 2 == e.cond_off) begin
        copies++;
      end
    end
    if (copies != 1) fail($sformatf("the BTB holds %0d copies of block %h", copies, s));
    ftq_wr_ready = 1'b1;
    do_restart(s, wh_ftq_ptr_t'(1));
    step(6);
    ftq_wr_ready = 1'b0;
    step(4);
    $display("dup: %0d copies of the block in its set", copies);
  endtask

  // ---------------------------------------------------------------------------
  // PLANTED BTB DUPLICATES
  // ---------------------------------------------------------------------------
  localparam int BTB_ENTRY_W = $bits(wh_bpu_entry_t);

  function automatic wh_bpu_btb_word_t btb_word(int w, int set);
    case (w)
      0: return wh_bpu_btb_word_t'(dut.u_btb.g_way[0].u_ram.g_store.mem[set]);
      1: return wh_bpu_btb_word_t'(dut.u_btb.g_way[1].u_ram.g_store.mem[set]);
      2: return wh_bpu_btb_word_t'(dut.u_btb.g_way[2].u_ram.g_store.mem[set]);
      default: return wh_bpu_btb_word_t'(dut.u_btb.g_way[3].u_ram.g_store.mem[set]);
    endcase
  endfunction

  function automatic void btb_flip(int w, int set, int bit_index);
    case (w)
      0: dut.u_btb.g_way[0].u_ram.flip(set, bit_index);
      1: dut.u_btb.g_way[1].u_ram.flip(set, bit_index);
      2: dut.u_btb.g_way[2].u_ram.flip(set, bit_index);
      default: dut.u_btb.g_way[3].u_ram.flip(set, bit_index);
    endcase
  endfunction

  function automatic int btb_way_of(int set, logic [BTB_TAG_W-1:0] tag);
    for (int w = 0; w < CFG.btb_ways; w++) begin
      wh_bpu_btb_word_t word;
      word = btb_word(w, set);
      if (word.valid && word.tag == tag) return w;
    end
    return -1;
  endfunction

  function automatic int btb_copies(int set, logic [BTB_TAG_W-1:0] tag);
    int n;
    n = 0;
    for (int w = 0; w < CFG.btb_ways; w++) begin
      wh_bpu_btb_word_t word;
      word = btb_word(w, set);
      if (word.valid && word.tag == tag) n++;
    end
    return n;
  endfunction

  // In the plant test every lookup is watched. Two matching ways are an
  // error unless the test planted them in that set and the repair has not
  // yet been written. The lookup of the planted block must take the lowest
  // matching way whole.
  bit plant_on;
  bit plant_live;
  int plant_set;
  logic [VA_W-1:0] plant_start;
  int plant_way;
  wh_bpu_entry_t plant_entry;
  int plant_lookups;
  int plant_repairs;

  always @(posedge clk) begin
    if (rst_n && plant_on) begin
      if (dut.u_btb.match_read && dut.u_btb.match_extra != '0
          && !(plant_live && btb_set(dut.u_btb.match_start) == plant_set)) begin
        fail($sformatf("two BTB ways match for block %h with no upset planted",
                       dut.u_btb.match_start));
      end
      if (plant_live && dut.u_btb.match_read && dut.u_btb.match_start == plant_start) begin
        plant_lookups++;
        if (!dut.u_btb.hit || 32'(dut.u_btb.hit_way) != plant_way
            || dut.u_btb.hit_entry != plant_entry) begin
          fail($sformatf("lookup of %h: hit %0b way %0d, expected way %0d and its whole entry",
                         plant_start, dut.u_btb.hit, dut.u_btb.hit_way, plant_way));
        end
      end
      if (plant_live && dut.u_btb.repair_go) begin
        plant_repairs++;
        plant_live = 0;
      end
    end
  end

  // Training reaches the write queue a few cycles after the record.
  task automatic btb_drain();
    int n;
    n = 0;
    step(6);
    while ((dut.u_btb.queue_count != 0 || dut.u_btb.repair_q) && n < 200) begin
      step();
      n++;
    end
    if (n >= 200) fail("BTB writes did not drain");
  endtask

  // Blocks a and b share a set and are trained into two ways. The tag of
  // way from is then flipped to the tag of way to, and block_to is looked up.
  task automatic plant_case(logic [VA_W-1:0] a, logic [VA_W-1:0] b, bit flip_a);
    entry_t ea;
    entry_t eb;
    int set;
    int way_a;
    int way_b;
    int way_from;
    int way_to;
    logic [VA_W-1:0] start_to;
    wh_bpu_btb_word_t word_from;
    wh_bpu_btb_word_t word_to;
    logic [BTB_TAG_W-1:0] diff;
    set = btb_set(a);
    if (btb_set(b) != set) fail("planted blocks in different sets");
    ea = make_entry(3, a, a + VA_W'(48'h800));
    eb = make_entry(0, b, b + VA_W'(48'h1200));
    ftq_wr_ready = 1'b0;
    send_train(redirect_record(a, ea, 0));
    btb_drain();
    way_a = -1;
    way_b = -1;
    for (int w = 0; w < CFG.btb_ways; w++) begin
      if (btb_word(w, set).valid) way_a = w;
    end
    send_train(redirect_record(b, eb, 0));
    btb_drain();
    for (int w = 0; w < CFG.btb_ways; w++) begin
      if (btb_word(w, set).valid && w != way_a) way_b = w;
    end
    if (way_a < 0 || way_b < 0 || btb_copies(set, btb_word(way_a, set).tag) != 1) begin
      fail($sformatf("blocks %h and %h not trained into two ways of set %0d", a, b, set));
      return;
    end
    way_from = flip_a ? way_a : way_b;
    way_to = flip_a ? way_b : way_a;
    start_to = flip_a ? b : a;
    word_from = btb_word(way_from, set);
    word_to = btb_word(way_to, set);
    diff = word_from.tag ^ word_to.tag;
    for (int i = 0; i < BTB_TAG_W; i++) begin
      if (diff[i]) btb_flip(way_from, set, BTB_ENTRY_W + i);
    end
    if (btb_copies(set, word_to.tag) != 2) fail("planted duplicate not in the RAM");

    // The expected way is the lowest holding the tag, whole.
    plant_set = set;
    plant_start = start_to;
    plant_way = (way_from < way_to) ? way_from : way_to;
    plant_entry = btb_word(plant_way, set).entry;
    plant_live = 1;
    plant_lookups = 0;
    ftq_wr_ready = 1'b1;
    do_restart(start_to, '0);
    step(3);
    ftq_wr_ready = 1'b0;
    btb_drain();
    if (plant_lookups == 0) fail($sformatf("no lookup of planted block %h", start_to));
    if (plant_live) fail("planted duplicate not repaired");
    plant_live = 0;
    if (btb_copies(set, word_to.tag) != 1 || btb_way_of(set, word_to.tag) != plant_way
        || btb_word(plant_way, set).entry != plant_entry) begin
      fail($sformatf("after the repair set %0d holds %0d copies, first in way %0d", set,
                     btb_copies(set, word_to.tag), btb_way_of(set, word_to.tag)));
    end

    // Lookups and training of the block leave one copy.
    for (int i = 0; i < 6; i++) begin
      ftq_wr_ready = 1'b1;
      do_restart(start_to, wh_ftq_ptr_t'(i));
      step(4);
      ftq_wr_ready = 1'b0;
      send_train(redirect_record(start_to, flip_a ? eb : ea, i % CFG.btb_ways));
      btb_drain();
    end
    if (btb_copies(set, word_to.tag) != 1) begin
      fail($sformatf("set %0d holds %0d copies after further training", set,
                     btb_copies(set, word_to.tag)));
    end
  endtask

  task automatic run_plant();
    logic [VA_W-1:0] a;
    logic [VA_W-1:0] stride;
    check_on = 0;
    plant_on = 1;
    ftq_wr_ready = 1'b0;
    while (!dut.btb_sweep_done) step();
    stride = VA_W'(CFG.btb_sets) * VA_W'(W);
    // The duplicate above the genuine way, then below it
    a = 48'h0000_0700_0000 + VA_W'(W * $urandom_range(0, 200));
    plant_case(a, a + stride, 1'b0);
    a = 48'h0000_0740_0000 + VA_W'(W * $urandom_range(0, 200));
    plant_case(a, a + 2 * stride, 1'b1);
    $display("plant: %0d repairs", plant_repairs);
    if (plant_repairs != 2) fail($sformatf("%0d repairs, expected 2", plant_repairs));
  endtask

  // Straight code from the last page before the end of the address space:
  // the block after it starts at the wrapped address and faults exactly
  // when the 64-bit address does not fit (interface, Redirects).
  task automatic wrap_case(logic [VA_W-1:0] start, logic [VA_W-1:0] after, bit fault);
    bit seen;
    do_restart(start);
    seen = 0;
    for (int c = 0; c < 20 && !seen; c++) begin
      if (ftq_wr_take) begin
        if (ftq_wr_block.start == after) begin
          seen = 1;
          if (ftq_wr_block.hi_fault != fault || wrap != fault) begin
            fail($sformatf("block at %h after %h: hi_fault %0b, wrap %0b, expected %0b", after,
                           start, ftq_wr_block.hi_fault, wrap, fault));
          end
        end else if (ftq_wr_block.hi_fault || wrap) begin
          fail($sformatf("block at %h before the end faults", ftq_wr_block.start));
        end
      end
      step();
    end
    if (!seen) fail($sformatf("no block at %h after %h", after, start));
  endtask

  task automatic run_wrap();
    check_on = 0;
    ftq_wr_ready = 1'b1;
    xlate = 1'b0;
    wrap_case(48'hffff_ffff_ffe0, 48'h0, 1'b1);
    wrap_case(48'h7fff_ffff_ffe0, 48'h8000_0000_0000, 1'b0);
    xlate = 1'b1;
    wrap_case(48'h7fff_ffff_ffe0, 48'h8000_0000_0000, 1'b1);
    wrap_case(48'hffff_ffff_ffe0, 48'h0, 1'b0);
    wrap_case(48'h0000_0000_1fe0, 48'h0000_0000_2000, 1'b0);
    xlate = 1'b0;
  endtask

  // With the training queue full, P1 gives the table ports to training, but
  // not in the two cycles after a restart: the target's block and the next
  // one are written back to back, as a redirect to an instruction across
  // the target block's end needs.
  task automatic run_yield();
    check_on = 0;
    ftq_wr_ready = 1'b1;
    while (!dut.btb_sweep_done) step();
    force dut.pred_queue_full = 1'b1;
    for (int r = 0; r < 4; r++) begin
      do_restart(48'h0000_4000_0100 + VA_W'(r * 'h1000));
      for (int c = 1; c <= 2; c++) begin
        #1;
        if (!ftq_wr_take) fail($sformatf("no block written %0d cycles after a restart", c));
        step();
      end
      #1;
      if (ftq_wr_valid) fail("no yield to a full training queue");
      step(3);
    end
    release dut.pred_queue_full;
  endtask

  // A redirect to a block that holds only the first parcel of a branch split
  // across a page end. The next block holds the second parcel, so it must be
  // written in the cycle after the target's block, also when the uBTB misses
  // and only the main BTB holds the branch, as not taken.
  task automatic run_page_end();
    logic [VA_W-1:0] start;
    entry_t e;
    check_on = 0;
    ftq_wr_ready = 1'b0;
    while (!dut.btb_sweep_done) step();
    for (int r = 0; r < 4; r++) begin
      start = 48'h0000_8000_4ffe + VA_W'(r * 'h2000);
      e = make_entry(3, start, start - VA_W'('h1e));
      e.cond_off = 0;
      e.cond_taken = 0;
      send_train(redirect_record(start, e, 0));
      btb_drain();
      ftq_wr_ready = 1'b1;
      force dut.ubtb_hit = 1'b0;
      force dut.ubtb_shape = '0;
      do_restart(start, wh_ftq_ptr_t'(r));
      #1;
      if (!ftq_wr_take || ftq_wr_block.start != start || ftq_wr_block.len != BLOCK_OFF_W'(2)) begin
        fail($sformatf("target block %s, expected %h for 2 bytes", block_str(ftq_wr_block), start));
      end
      step();
      #1;
      if (!(dut.p2_valid && dut.btb_hit)) fail($sformatf("no main BTB hit for %h", start));
      if (!ftq_wr_take || ftq_wr_block.start != start + VA_W'(2)) begin
        fail($sformatf("block at %h not written in the cycle after the target's block",
                       start + VA_W'(2)));
      end
      release dut.ubtb_hit;
      release dut.ubtb_shape;
      step(4);
      ftq_wr_ready = 1'b0;
    end
  endtask

  // A mispredicted fused pair (a compare and BEQ or BNE, or AUIPC and JALR)
  // is named by its first instruction, which is 32-bit, with the pair's
  // length. The block learned from it must end after the pair, with the
  // transfer on the second instruction as predecode reports it, so that a
  // later block from the same start keeps the pair in one block. Half of
  // the records come with the predecode summary of the cut block.
  task automatic run_fused();
    check_on = 0;
    ftq_wr_ready = 1'b0;
    while (!dut.btb_sweep_done || !dut.pred_ready) step();
    do_restart(48'h0000_8000_0000);
    step(4);
    check_on = 1;
    for (int i = 0; i < 8; i++) begin
      logic [VA_W-1:0] start;
      logic [VA_W-1:0] target;
      int len;
      int off;
      int second;
      bit second_rvc;
      wh_cfi_e named;
      wh_cfi_e learned;
      entry_t e;
      wh_train_t t;
      wh_bpu_meta_t meta;
      wh_block_t got;
      start = 48'h0000_8000_0e50 + VA_W'(i) * 48'h0000_0000_2040;
      target = start - VA_W'('h2c) - VA_W'(i * 'h100);
      len = (i % 2 == 0) ? 8 : 6;
      second_rvc = len == 6;
      off = 2 * $urandom_range(0, (W - len) / 2);
      second = off + 4;
      named = (i % 4 < 2) ? CFI_BRANCH : CFI_CALL;
      learned = (named == CFI_CALL) ? CFI_ICALL : CFI_BRANCH;

      e = make_entry(3, start, target);
      if (learned == CFI_BRANCH) begin
        e.cond_off = second;
        e.cond_rvc = second_rvc;
      end else begin
        e.cond_valid = 0;
        e.cond_taken = 0;
        e.jump_valid = 1;
        e.jump_off = second;
        e.jump_kind = learned;
        e.jump_rvc = second_rvc;
        e.jump_target = target;
      end

      t = '0;
      t.start = start;
      t.len = BLOCK_OFF_W'(off + len);
      t.pred.start = start;
      t.pred.len = BLOCK_OFF_W'(W);
      t.mispredict = 1'b1;
      t.mis_off = BLOCK_OFF_W'(off);
      t.mis_len = 4'(len);
      t.mis_cfi = named;
      t.mis_taken = 1'b1;
      t.mis_target = target;
      if (i < 4) begin
        t.pd_valid = 1'b1;
        t.pd.cfi_valid[0] = 1'b1;
        t.pd.cfi_off[0] = BLOCK_OFF_W'(second);
        t.pd.cfi_kind[0] = learned;
        t.pd.cfi_target[0] = (learned == CFI_BRANCH) ? target : '0;
        t.pd.cfi_len[0] = second_rvc ? 4'd2 : 4'd4;
        t.pd.br_mask[second/2] = learned == CFI_BRANCH;
      end
      // The record carries the metadata of a lookup, so that the bimodal
      // counter learns the direction and the BTB picks the way.
      ftq_wr_ready = 1'b1;
      do_restart(start, wh_ftq_ptr_t'(2 * i));
      step();
      ftq_wr_ready = 1'b0;
      step(6);
      meta = wh_bpu_meta_t'(ftq_meta_mem[(2*i+1)%FTQ_N][$bits(wh_bpu_meta_t)-1:0]);
      if (!ftq_meta_written[(2*i+1)%FTQ_N] || ftq_block[(2*i+1)%FTQ_N].start != start ||
          !meta.btb_read) begin
        fail($sformatf("no lookup metadata for the block at %h", start));
      end
      t.meta = ftq_meta_mem[(2*i+1)%FTQ_N];
      send_train(t);
      btb_drain();
      model.set_entry(start, e);

      ftq_wr_ready = 1'b1;
      do_restart(start, wh_ftq_ptr_t'(2 * i));
      step(4);
      ftq_wr_ready = 1'b0;
      step(4);
      got = ftq_block[(2*i+1)%FTQ_N];
      if (got.start != start || !got.taken || got.len != BLOCK_OFF_W'(off + len) ||
          got.cfi_off != BLOCK_OFF_W'(second) || got.cfi_kind != learned) begin
        fail($sformatf("fused pair at +%0d, %0d bytes: block %s, expected taken at +%0d to +%0d",
                       off, len, block_str(got), second, off + len));
      end
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    plant_on = 0;
    plant_live = 0;
    plant_repairs = 0;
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
    xlate = 1'b0;
    pred_mon = 0;
    ras_on = 0;
    steady = 0;
    steady_tgt = 0;
    interp = 0;
    op_recent = '{default: 0};
    op_count = 0;
    op_warm = 0;
    disp_n = 0;
    disp_misses = 0;
    ctx_checks = 0;
    it_provider = 0;
    it_wrong = 0;
    m_epoch = 0;
    m_use_alt = 0;
    m_age = 0;
    m_alloc_pass = 0;
    model_booted = 0;
    last_restart_cycle = -10;
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    check_on = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "main";
    zero_inst_pc = $test$plusargs("zero_inst_pc");
    case (test_name)
      "main":   run_main();
      "region": run_region();
      "cross":  run_cross();
      "pred":   run_pred();
      "interp": run_interp();
      "ras":    run_ras();
      "dup":    run_dup();
      "plant":  run_plant();
      "wrap":   run_wrap();
      "yield":  run_yield();
      "page_end": run_page_end();
      "fused":  run_fused();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    step(10);
    $display("bpu: %0d fires, %0d overrides checked", fires, overrides);
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    if (errors != 0) $error("bpu unit test failed with %0d errors", errors);
    $finish;
  end

endmodule
