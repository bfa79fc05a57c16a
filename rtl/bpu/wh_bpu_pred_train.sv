// Commit-time training of the TAGE and ITTAGE tables, with a write queue that drains in idle read cycles.
module wh_bpu_pred_train
  import wh_pkg::*;
  import wh_bpu_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter int unsigned PQ_DEPTH = 2,
    localparam int unsigned PQ_CNT_W = $clog2(PQ_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic ready,  // tables swept
    input logic tage_en,
    input logic ittage_en,

    // Record in the training stage
    input logic rec_valid,
    input wh_tage_meta_t tage_meta,
    input wh_ittage_meta_t ittage_meta,
    input logic [1:0] cond_valid,
    input logic [1:0] cond_taken,
    input logic ind_valid,
    // Targets are parcel aligned.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [VA_W-1:0] ind_target,
    /* verilator lint_on UNUSEDSIGNAL */

    // Direction bits for the uBTB and BTB entries
    output logic [1:0] dir_valid,
    output logic [1:0] dir,

    // Shared predictor state
    output logic [  EPOCH_W-1:0] epoch,
    output logic [USE_ALT_W-1:0] use_alt,

    // Write queue
    input logic read_req,
    output logic wr_valid,
    output wh_pred_wr_t wr,
    output logic queue_full
);

  localparam int unsigned TAGE_N = CFG.tage_tables;
  localparam int unsigned ITTAGE_N = CFG.ittage_tables;
  localparam int unsigned PQ_PTR_W = (PQ_DEPTH > 1) ? $clog2(PQ_DEPTH) : 1;

  // ---------------------------------------------------------------------------
  // BIMODAL
  // ---------------------------------------------------------------------------
  wh_pred_wr_t w;
  wh_bim_row_t bim_old;
  wh_bim_row_t bim_new;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      bim_old[s] = tage_meta.slot[s].bim_ctr;
      bim_new[s] = bim_old[s];
      if (cond_valid[s]) begin
        if (cond_taken[s] && (bim_old[s] != '1)) begin
          bim_new[s] = bim_old[s] + BIM_CTR_W'(1);
        end else if (!cond_taken[s] && (bim_old[s] != '0)) begin
          bim_new[s] = bim_old[s] - BIM_CTR_W'(1);
        end
      end
      dir_valid[s] = ready && tage_meta.bim_read && cond_valid[s];
      dir[s] = bim_new[s][BIM_CTR_W-1];
    end
  end

  // ---------------------------------------------------------------------------
  // TAGGED DIRECTION TABLES
  // ---------------------------------------------------------------------------
  logic [USE_ALT_W-1:0] use_alt_next;
  logic [MAX_ITTAGE_TABLES-1:0] it_we;
  wh_ittage_row_t [MAX_ITTAGE_TABLES-1:0] it_row;

  always_comb begin
    w = '0;
    w.ittage_we = it_we;
    w.ittage_idx = ittage_meta.idx;
    w.ittage_row = it_row;
    w.bim_we = tage_meta.bim_read && (bim_new != bim_old);
    w.bim_idx = tage_meta.bim_idx;
    w.bim_row = bim_new;
    w.tage_idx = tage_meta.idx;
    use_alt_next = use_alt;

    for (int s = 0; s < 2; s++) begin
      // The bimodal counter is trained above.
      /* verilator lint_off UNUSEDSIGNAL */
      wh_tage_slot_meta_t sm;
      /* verilator lint_on UNUSEDSIGNAL */
      logic o;
      logic prov_dir;
      logic newish;
      logic alloc_done;
      wh_tage_row_t old_row;
      wh_tage_row_t new_row;

      sm = tage_meta.slot[s];
      o = cond_taken[s];
      prov_dir = sm.prov_ctr[TAGE_CTR_W-1];
      newish = 1'b0;
      alloc_done = 1'b0;
      old_row = '0;
      new_row = '0;

      if (tage_meta.tage_read && tage_en && cond_valid[s]) begin
        // Provider counter and usefulness
        if (sm.prov != '0) begin
          old_row.valid = 1'b1;
          old_row.tag = tage_meta.tag[sm.prov-1];
          old_row.ctr = sm.prov_ctr;
          old_row.u = sm.prov_u;
          old_row.epoch = sm.prov_epoch;
          new_row = old_row;
          if (o && (sm.prov_ctr != '1)) begin
            new_row.ctr = sm.prov_ctr + TAGE_CTR_W'(1);
          end else if (!o && (sm.prov_ctr != '0)) begin
            new_row.ctr = sm.prov_ctr - TAGE_CTR_W'(1);
          end
          if (prov_dir != sm.alt_dir) begin
            new_row.u = prov_dir == o;
            new_row.epoch = epoch;
          end
          if (new_row != old_row) begin
            w.tage_we[sm.prov-1][s]  = 1'b1;
            w.tage_row[sm.prov-1][s] = new_row;
          end
          newish = ((sm.prov_ctr == TAGE_CTR_W'(3)) || (sm.prov_ctr == TAGE_CTR_W'(4))) &&
              !sm.useful[sm.prov-1];
        end

        // Use-alternate counter
        if (newish && (prov_dir != sm.alt_dir)) begin
          if ((sm.alt_dir == o) && (use_alt_next != '1)) begin
            use_alt_next = use_alt_next + USE_ALT_W'(1);
          end else if ((sm.alt_dir != o) && (use_alt_next != '0)) begin
            use_alt_next = use_alt_next - USE_ALT_W'(1);
          end
        end

        // Allocation in the shortest longer table whose row is not useful
        if (sm.dir != o) begin
          for (int t = 0; t < TAGE_N; t++) begin
            if ((PROV_W'(t) >= sm.prov) && !sm.useful[t] && !alloc_done) begin
              alloc_done = 1'b1;
              w.tage_we[t][s] = 1'b1;
              w.tage_row[t][s].valid = 1'b1;
              w.tage_row[t][s].tag = tage_meta.tag[t];
              w.tage_row[t][s].ctr = o ? TAGE_CTR_W'(4) : TAGE_CTR_W'(3);
              w.tage_row[t][s].u = 1'b0;
              w.tage_row[t][s].epoch = epoch;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INDIRECT TABLES
  // ---------------------------------------------------------------------------
  logic [TGT_W-1:0] actual;
  logic it_miss;
  logic [ITTAGE_N-1:0] it_cand;  // longer than the provider and not useful
  logic [ITTAGE_N-1:0] it_later;  // a candidate lies in a longer table
  logic it_alloc;
  logic alloc_pass;  // allocate in the second candidate

  assign actual = ind_target[VA_W-1:1];
  assign it_miss = (ittage_meta.prov == '0) || (ittage_meta.prov_target != actual);

  always_comb begin
    for (int t = 0; t < ITTAGE_N; t++) begin
      it_cand[t] = (PROV_W'(t) >= ittage_meta.prov) && !ittage_meta.useful[t];
    end
    it_later[ITTAGE_N-1] = 1'b0;
    for (int t = ITTAGE_N - 2; t >= 0; t--) begin
      it_later[t] = it_later[t+1] || it_cand[t+1];
    end
  end

  assign it_alloc = ittage_meta.read && ittage_en && ind_valid && it_miss && (|it_cand);

  always_comb begin
    wh_ittage_row_t old_row;
    wh_ittage_row_t new_row;
    logic alloc_done;
    logic pass;

    it_we = '0;
    it_row = '0;
    old_row = '0;
    new_row = '0;
    alloc_done = 1'b0;
    pass = alloc_pass;

    if (ittage_meta.read && ittage_en && ind_valid) begin
      if (ittage_meta.prov != '0) begin
        old_row.valid = 1'b1;
        old_row.tag = ittage_meta.tag[ittage_meta.prov-1];
        old_row.target = ittage_meta.prov_target;
        old_row.conf = ittage_meta.prov_conf;
        old_row.u = ittage_meta.prov_u;
        old_row.epoch = ittage_meta.prov_epoch;
        new_row = old_row;
        if (!it_miss) begin
          if (old_row.conf != '1) begin
            new_row.conf = old_row.conf + CONF_W'(1);
          end
          new_row.u = 1'b1;
          new_row.epoch = epoch;
        end else if (old_row.conf == '0) begin
          new_row.target = actual;
        end else begin
          new_row.conf = old_row.conf - CONF_W'(1);
        end
        if (new_row != old_row) begin
          it_we[ittage_meta.prov-1]  = 1'b1;
          it_row[ittage_meta.prov-1] = new_row;
        end
      end

      // Every other allocation passes over the first candidate, so that two
      // jumps whose rows meet in one table do not evict each other forever.
      if (it_miss) begin
        for (int t = 0; t < ITTAGE_N; t++) begin
          if (it_cand[t] && pass && it_later[t]) begin
            pass = 1'b0;
          end else if (it_cand[t] && !alloc_done) begin
            alloc_done = 1'b1;
            it_we[t] = 1'b1;
            it_row[t].valid = 1'b1;
            it_row[t].tag = ittage_meta.tag[t];
            it_row[t].target = actual;
            it_row[t].epoch = epoch;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AGING AND USE-ALTERNATE STATE
  // ---------------------------------------------------------------------------
  logic [AGE_PERIOD_W-1:0] age_count;
  logic counted;

  assign counted = rec_valid && ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_count <= '0;
      epoch <= '0;
      use_alt <= '0;
      alloc_pass <= 1'b0;
    end else if (counted) begin
      age_count <= age_count + AGE_PERIOD_W'(1);
      if (age_count == '1) begin
        epoch <= epoch + EPOCH_W'(1);
      end
      use_alt <= use_alt_next;
      if (it_alloc) begin
        alloc_pass <= !alloc_pass;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE QUEUE
  // ---------------------------------------------------------------------------
  logic push_req;
  logic push;
  logic drop;
  logic pop;
  logic [PQ_DEPTH-1:0] q_valid;
  wh_pred_wr_t q_wr[PQ_DEPTH];
  logic [PQ_PTR_W-1:0] q_head;
  logic [PQ_PTR_W-1:0] q_tail;
  logic [PQ_CNT_W-1:0] q_count;

  // A full queue makes P1 yield, so it drains in the next cycle. Only in the
  // cycle after a restart, which never yields, can a record find it full,
  // and its writes are then dropped.
  assign push_req = counted && (w.bim_we || (|w.tage_we) || (|w.ittage_we));
  assign pop = !read_req && q_valid[q_head];
  assign drop = push_req && queue_full && !pop;
  assign push = push_req && !drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid <= '0;
      q_head  <= '0;
      q_tail  <= '0;
    end else begin
      if (pop) begin
        q_valid[q_head] <= 1'b0;
        q_head <= (32'(q_head) == PQ_DEPTH - 1) ? '0 : q_head + PQ_PTR_W'(1);
      end
      if (push) begin
        q_valid[q_tail] <= 1'b1;
        q_tail <= (32'(q_tail) == PQ_DEPTH - 1) ? '0 : q_tail + PQ_PTR_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      q_wr[q_tail] <= w;
    end
  end

  always_comb begin
    q_count = '0;
    for (int i = 0; i < PQ_DEPTH; i++) begin
      q_count = q_count + PQ_CNT_W'(q_valid[i]);
    end
  end

  assign wr_valid = pop;
  assign wr = q_wr[q_head];
  assign queue_full = &q_valid;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (TAGE_N <= MAX_TAGE_TABLES && ITTAGE_N == MAX_ITTAGE_TABLES);
  end

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !queue_full || pop);
  a_pop_not_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !read_req);
  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) (q_count != '0) |-> q_valid[q_head]);
  a_push_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> ready);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
