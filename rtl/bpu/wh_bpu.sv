// Branch prediction unit: uBTB at P1, main BTB override at P2, P3 hand-off, history and training.
module wh_bpu
  import wh_pkg::*;
  import wh_bpu_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Flushes that reach the BPU come with a restart, so flush is only checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_flush_t   flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input wh_restart_t restart,

    // Block writes
    output logic ftq_wr_valid,
    input logic ftq_wr_ready,
    output wh_block_t ftq_wr_block,
    input wh_ftq_ptr_t ftq_wr_ptr,

    // Overrides
    output logic ftq_ovr_valid,
    output wh_ftq_ptr_t ftq_ovr_ptr,
    output wh_block_t ftq_ovr_block,

    // Metadata and checkpoint, once per block
    output logic ftq_meta_valid,
    output wh_ftq_ptr_t ftq_meta_ptr,
    output logic [BPU_META_W-1:0] ftq_meta,
    output logic [BPU_CKPT_W-1:0] ftq_ckpt,
    input logic ckpt_rd_valid,
    // The checkpoint layout is narrower than the FTQ's row.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [BPU_CKPT_W-1:0] ckpt_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Training
    input logic train_valid,
    output logic train_ready,
    input wh_train_t train,

    output logic ras_full_stall,

    // Settings
    /* verilator lint_off UNUSEDSIGNAL */
    input logic tage_en,
    input logic ittage_en,

    // Return stack: state ahead of the P1 block, and each block's effect on it
    input wh_ras_ckpt_t ras_ckpt,
    input logic ras_full,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ras_act_valid,
    output wh_ras_act_t ras_act,
    output logic ras_ovr_valid,
    output wh_ras_ckpt_t ras_ovr_ckpt,
    output wh_ras_act_t ras_ovr_act,
    output logic ras_ckpt_rd_valid,
    output wh_ras_ckpt_t ras_ckpt_rd,

    // Calls predicted at P3, for the call-graph prefetcher
    output logic call_pred_valid,
    output wh_call_pred_t call_pred
);

  localparam int unsigned UBTB_IDX_W = $clog2(CFG.ubtb_entries);
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);

  typedef struct packed {
    wh_ftq_ptr_t ptr;
    logic [VA_W-1:0] start;
    wh_block_t block;
    wh_bpu_hupd_t hupd;
    wh_bpu_conds_t conds;
    logic [GH_PTR_W-1:0] gh_ptr;
    logic [PATH_W-1:0] path;
    logic ubtb_hit;
    wh_bpu_entry_t ubtb_entry;
    logic btb_read;
  } p2_t;

  typedef struct packed {
    wh_ftq_ptr_t ptr;
    wh_block_t block;
    wh_bpu_hupd_t hupd;
    wh_bpu_conds_t conds;
    logic [GH_PTR_W-1:0] gh_ptr;
    logic [PATH_W-1:0] path;
    wh_bpu_meta_t meta;
  } p3_t;

  // Blocks older than the redirect, and the redirecting block itself unless
  // it is dropped whole, stay in the FTQ and still need their metadata.
  function automatic logic survives(input wh_ftq_ptr_t ptr, input wh_ftq_ptr_t restart_ptr,
                                    input logic whole_dropped);
    return ftq_older(ptr, restart_ptr) || ((ptr == restart_ptr) && !whole_dropped);
  endfunction

  // No return stack is built yet, so prediction never waits for a free slot.
  assign ras_full_stall = 1'b0;
  assign ras_act_valid = 1'b0;
  assign ras_act = '0;
  assign ras_ovr_valid = 1'b0;
  assign ras_ovr_ckpt = '0;
  assign ras_ovr_act = '0;
  assign ras_ckpt_rd_valid = 1'b0;
  assign ras_ckpt_rd = '0;
  assign call_pred_valid = 1'b0;
  assign call_pred = '0;

  // ---------------------------------------------------------------------------
  // P1 STATE
  // ---------------------------------------------------------------------------
  logic p1_active;
  logic [VA_W-1:0] p1_pc;
  logic p1_hi_fault;
  logic p1_try;
  logic p1_fire;

  logic ovr_fire;
  logic [VA_W-1:0] ovr_next_pc;

  logic [VA_W-1:0] p1_next_pc;
  wh_block_t p1_block;
  wh_bpu_hupd_t p1_hupd;
  wh_bpu_conds_t p1_conds;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_active <= 1'b0;
      p1_pc <= '0;
      p1_hi_fault <= 1'b0;
    end else if (restart.valid) begin
      p1_active <= 1'b1;
      p1_pc <= restart.pc;
      p1_hi_fault <= restart.hi_fault;
    end else if (ovr_fire) begin
      p1_pc <= ovr_next_pc;
    end else if (p1_fire) begin
      p1_pc <= p1_next_pc;
      p1_hi_fault <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // P1 LOOKUP
  // ---------------------------------------------------------------------------
  logic ubtb_hit;
  wh_bpu_entry_t ubtb_entry;
  logic [TGT_UP_W-1:0] p1_far_upper;
  logic [GH_PTR_W-1:0] hist_gh_ptr;
  logic [PATH_W-1:0] hist_path;

  logic ubtb_train_hit;
  logic [UBTB_IDX_W-1:0] ubtb_train_idx;
  wh_bpu_entry_t ubtb_train_entry;
  logic [UBTB_TAG_W-1:0] train_tag;
  logic ubtb_write;
  logic [UBTB_IDX_W-1:0] ubtb_write_idx;
  wh_bpu_entry_t ubtb_write_entry;

  wh_bpu_ubtb #(
      .CFG(CFG)
  ) u_ubtb (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_tag(p1_pc[VA_W-1:1]),
      .lookup_fire(p1_fire),
      .lookup_hit(ubtb_hit),
      .lookup_entry(ubtb_entry),
      .train_tag(train_tag),
      .train_hit(ubtb_train_hit),
      .train_idx(ubtb_train_idx),
      .train_entry(ubtb_train_entry),
      .write_valid(ubtb_write),
      .write_idx(ubtb_write_idx),
      .write_tag(train_tag),
      .write_entry(ubtb_write_entry)
  );

  wh_bpu_block_form #(
      .CFG(CFG)
  ) u_p1_form (
      .start(p1_pc),
      .hit(ubtb_hit),
      .entry(ubtb_entry),
      .far_upper(p1_far_upper),
      .hi_fault(p1_hi_fault),
      .block(p1_block),
      .next_pc(p1_next_pc),
      .hupd(p1_hupd),
      .conds(p1_conds)
  );

  // ---------------------------------------------------------------------------
  // P1 WRITE
  // ---------------------------------------------------------------------------
  logic btb_queue_full;
  logic btb_sweep_done;
  logic btb_yield;
  logic btb_read;

  // A full training queue takes this cycle's BTB port, so P1 waits a cycle.
  // The port is given without the override, which comes from this cycle's
  // BTB compare and is too late to steer the RAM address, so an override
  // cycle wastes its read. A restart cycle still leaves the port to the
  // training queue, because the queue drains mostly there.
  assign btb_yield = btb_queue_full && btb_sweep_done;
  assign p1_try = p1_active && !btb_yield && !restart.valid && !ovr_fire;
  assign p1_fire = p1_try && ftq_wr_ready;
  assign btb_read = p1_active && btb_sweep_done && !btb_yield && ftq_wr_ready && !restart.valid;

  assign ftq_wr_valid = p1_try;
  assign ftq_wr_block = p1_block;

  // ---------------------------------------------------------------------------
  // P2 STAGE
  // ---------------------------------------------------------------------------
  logic p2_valid;
  p2_t  p2;
  logic p2_kill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= p1_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_fire) begin
      p2.ptr <= ftq_wr_ptr;
      p2.start <= p1_pc;
      p2.block <= p1_block;
      p2.hupd <= p1_hupd;
      p2.conds <= p1_conds;
      p2.gh_ptr <= hist_gh_ptr;
      p2.path <= hist_path;
      p2.ubtb_hit <= ubtb_hit;
      p2.ubtb_entry <= ubtb_entry;
      p2.btb_read <= btb_read;
    end
  end

  // ---------------------------------------------------------------------------
  // P2 MAIN BTB
  // ---------------------------------------------------------------------------
  logic btb_hit;
  logic [WAY_W-1:0] btb_way;
  wh_bpu_entry_t btb_entry;
  logic [WAY_W-1:0] btb_alloc_way;
  logic [WQ_CNT_W-1:0] btb_queue_count;
  logic btb_push;
  logic [VA_W-1:0] btb_push_start;
  logic [WAY_W-1:0] btb_push_way;
  wh_bpu_entry_t btb_push_entry;

  wh_bpu_btb #(
      .CFG(CFG),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_btb (
      .clk(clk),
      .rst_n(rst_n),
      .read_req(btb_read),
      .read_start(p1_pc),
      .match_start(p2.start),
      .match_read(p2_valid && p2.btb_read),
      .hit(btb_hit),
      .hit_way(btb_way),
      .hit_entry(btb_entry),
      .alloc_way(btb_alloc_way),
      .push_valid(btb_push),
      .push_start(btb_push_start),
      .push_way(btb_push_way),
      .push_entry(btb_push_entry),
      .queue_count(btb_queue_count),
      .queue_full(btb_queue_full),
      .sweep_done(btb_sweep_done)
  );

  // The uBTB direction bit of a conditional slot it shares with the BTB
  // entry wins, so that the two agree on a steady loop.
  wh_bpu_entry_t p2_entry;

  always_comb begin
    p2_entry = btb_entry;
    for (int s = 0; s < 2; s++) begin
      if (p2.ubtb_hit && p2.ubtb_entry.slot[s].valid && btb_entry.slot[s].valid &&
          (p2.ubtb_entry.slot[s].kind == CFI_BRANCH) && (btb_entry.slot[s].kind == CFI_BRANCH) &&
          (p2.ubtb_entry.slot[s].off == btb_entry.slot[s].off)) begin
        p2_entry.slot[s].dir = p2.ubtb_entry.slot[s].dir;
      end
    end
  end

  logic [TGT_UP_W-1:0] p2_far_upper;
  wh_block_t p2_btb_block;
  logic [VA_W-1:0] p2_btb_next_pc;
  wh_bpu_hupd_t p2_btb_hupd;
  wh_bpu_conds_t p2_btb_conds;

  wh_bpu_block_form #(
      .CFG(CFG)
  ) u_p2_form (
      .start(p2.start),
      .hit(btb_hit),
      .entry(p2_entry),
      .far_upper(p2_far_upper),
      .hi_fault(p2.block.hi_fault),
      .block(p2_btb_block),
      .next_pc(p2_btb_next_pc),
      .hupd(p2_btb_hupd),
      .conds(p2_btb_conds)
  );

  logic p2_ovr;
  wh_block_t p2_block;
  wh_bpu_hupd_t p2_hupd;
  wh_bpu_conds_t p2_conds;

  assign p2_ovr   = p2_valid && btb_hit && (p2_btb_block != p2.block);
  assign p2_block = btb_hit ? p2_btb_block : p2.block;
  assign p2_hupd  = btb_hit ? p2_btb_hupd : p2.hupd;
  assign p2_conds = btb_hit ? p2_btb_conds : p2.conds;

  // ---------------------------------------------------------------------------
  // P3 STAGE
  // ---------------------------------------------------------------------------
  logic p3_valid;
  logic p3_quiet;  // kept through a restart for its metadata, never overrides
  p3_t  p3;
  logic p3_kill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
      p3_quiet <= 1'b0;
    end else begin
      p3_valid <= p2_valid && !p2_kill;
      p3_quiet <= restart.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      p3.ptr <= p2.ptr;
      p3.block <= p2_block;
      p3.hupd <= p2_hupd;
      p3.conds <= p2_conds;
      p3.gh_ptr <= p2.gh_ptr;
      p3.path <= p2.path;
      p3.meta.btb_read <= p2.btb_read;
      p3.meta.btb_hit <= btb_hit;
      p3.meta.btb_way <= btb_way;
      p3.meta.btb_alloc_way <= btb_alloc_way;
      p3.meta.btb_entry <= btb_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // P3 SELECT
  // ---------------------------------------------------------------------------
  // The direction and indirect-target predictors replace p3_block and
  // p3_hupd here. Until they exist P3 agrees with P2 and never overrides.
  wh_block_t p3_block;
  wh_bpu_hupd_t p3_hupd;
  wh_bpu_conds_t p3_conds;
  logic p3_ovr;
  logic [VA_W-1:0] p3_next_pc;

  assign p3_block = p3.block;
  assign p3_hupd = p3.hupd;
  assign p3_conds = p3.conds;
  assign p3_ovr = p3_valid && !p3_quiet && (p3_block != p3.block);
  assign p3_next_pc = p3_block.taken ? p3_block.target : p3_block.start + VA_W'(p3_block.len);

  // ---------------------------------------------------------------------------
  // OVERRIDE
  // ---------------------------------------------------------------------------
  // A restart outranks every override. An override at P3 names an older
  // block than one at P2 and drops it.
  logic [GH_PTR_W-1:0] ovr_gh_ptr;
  logic [PATH_W-1:0] ovr_path;
  wh_bpu_hupd_t ovr_hupd;

  assign ovr_fire = (p3_ovr || p2_ovr) && !restart.valid;

  always_comb begin
    if (p3_ovr) begin
      ftq_ovr_ptr = p3.ptr;
      ftq_ovr_block = p3_block;
      ovr_next_pc = p3_next_pc;
      ovr_gh_ptr = p3.gh_ptr;
      ovr_path = p3.path;
      ovr_hupd = p3_hupd;
    end else begin
      ftq_ovr_ptr = p2.ptr;
      ftq_ovr_block = p2_btb_block;
      ovr_next_pc = p2_btb_next_pc;
      ovr_gh_ptr = p2.gh_ptr;
      ovr_path = p2.path;
      ovr_hupd = p2_btb_hupd;
    end
  end

  assign ftq_ovr_valid = ovr_fire;

  logic restart_drops_block;

  assign restart_drops_block = restart.commit_time && (restart.off == '0);
  assign p2_kill = (restart.valid && !survives(
      p2.ptr, restart.ptr, restart_drops_block
  )) || (p3_ovr && !restart.valid);
  assign p3_kill = restart.valid && !survives(p3.ptr, restart.ptr, restart_drops_block);

  // ---------------------------------------------------------------------------
  // METADATA WRITE
  // ---------------------------------------------------------------------------
  wh_bpu_ckpt_t p4_ckpt;
  wh_bpu_meta_t p4_meta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_meta_valid <= 1'b0;
    end else begin
      ftq_meta_valid <= p3_valid && !p3_kill;
    end
  end

  always_ff @(posedge clk) begin
    if (p3_valid) begin
      ftq_meta_ptr <= p3.ptr;
      p4_meta <= p3.meta;
      p4_ckpt.gh_ptr <= p3.gh_ptr;
      p4_ckpt.path <= p3.path;
      p4_ckpt.conds <= p3_conds;
    end
  end

  assign ftq_meta = BPU_META_W'(p4_meta);
  assign ftq_ckpt = BPU_CKPT_W'(p4_ckpt);

  // ---------------------------------------------------------------------------
  // HISTORY
  // ---------------------------------------------------------------------------
  wh_bpu_hist #(
      .CFG(CFG)
  ) u_hist (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart),
      .ckpt_rd_valid(ckpt_rd_valid),
      .ckpt_rd(wh_bpu_ckpt_t'(ckpt_rd_data[$bits(wh_bpu_ckpt_t)-1:0])),
      .cur_gh_ptr(hist_gh_ptr),
      .cur_path(hist_path),
      .p1_fire(p1_fire),
      .p1_hupd(p1_hupd),
      .ovr_valid(ovr_fire),
      .ovr_gh_ptr(ovr_gh_ptr),
      .ovr_path(ovr_path),
      .ovr_hupd(ovr_hupd)
  );

  // ---------------------------------------------------------------------------
  // TRAINING
  // ---------------------------------------------------------------------------
  logic [TGT_UP_W-1:0] region_upper;
  logic [REGION_W-1:0] region_idx;
  logic region_alloc;

  wh_bpu_region u_region (
      .clk(clk),
      .rst_n(rst_n),
      .p1_idx(ubtb_entry.slot[1].region),
      .p1_upper(p1_far_upper),
      .p2_idx(btb_entry.slot[1].region),
      .p2_upper(p2_far_upper),
      .search_upper(region_upper),
      .search_idx(region_idx),
      .alloc_valid(region_alloc)
  );

  wh_bpu_train #(
      .CFG(CFG),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_train (
      .clk(clk),
      .rst_n(rst_n),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .ubtb_tag(train_tag),
      .ubtb_hit(ubtb_train_hit),
      .ubtb_idx(ubtb_train_idx),
      .ubtb_entry(ubtb_train_entry),
      .ubtb_write(ubtb_write),
      .ubtb_write_idx(ubtb_write_idx),
      .ubtb_write_entry(ubtb_write_entry),
      .region_upper(region_upper),
      .region_idx(region_idx),
      .region_alloc(region_alloc),
      .queue_count(btb_queue_count),
      .btb_push(btb_push),
      .btb_push_start(btb_push_start),
      .btb_push_way(btb_push_way),
      .btb_push_entry(btb_push_entry)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The check reads only the size fields of the block.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic block_ok(input wh_block_t b);
    logic [PAGE_OFF_W:0] block_end;
    block_end = {1'b0, b.start[PAGE_OFF_W-1:0]} + (PAGE_OFF_W + 1)'(b.len);
    return !b.start[0] && !b.len[0] && (b.len >= BLOCK_OFF_W'(2)) &&
        (32'(b.len) <= CFG.fetch_bytes + 2) && (block_end <= (PAGE_OFF_W + 1)'(4096)) &&
        (!b.taken || (b.cfi_off < b.len && 32'(b.cfi_off) <= CFG.fetch_bytes - 2)) &&
        (!b.taken || (32'(b.len) <= CFG.fetch_bytes) || (32'(b.cfi_off) == CFG.fetch_bytes - 2)) &&
        (b.taken || (32'(b.len) <= CFG.fetch_bytes)) &&
        (!b.br_valid || (b.br_off < b.len && (!b.taken || b.br_off < b.cfi_off)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_wr_block :
  assert property (@(posedge clk) disable iff (!rst_n) ftq_wr_valid |-> block_ok(ftq_wr_block));
  a_ovr_block :
  assert property (@(posedge clk) disable iff (!rst_n) ftq_ovr_valid |-> block_ok(ftq_ovr_block));
  a_ovr_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_ovr_valid |-> ftq_ovr_block.start == (p3_ovr ? p3.block.start : p2.start));
  a_no_write_on_override :
  assert property (@(posedge clk) disable iff (!rst_n) ftq_ovr_valid |-> !ftq_wr_valid);
  a_no_write_on_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart.valid |-> !ftq_wr_valid && !ftq_ovr_valid);
  a_restart_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush.valid && (flush.src == FL_BACKEND || flush.src == FL_PREDECODE) |-> restart.valid);
  a_restart_src :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart.valid |-> restart.src == FL_BACKEND || restart.src == FL_PREDECODE);
  a_override_one_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_ovr_valid && !p3_ovr |-> p2.btb_read && $past(
      p1_fire
  ));
  a_wr_stable_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_wr_valid && !ftq_wr_ready && !ovr_fire |=> restart.valid || ovr_fire ||
    ftq_wr_block.start == $past(
      ftq_wr_block.start
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
