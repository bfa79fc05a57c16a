// Commit-time training: builds the new uBTB and BTB entries of a retired block and writes only changes.
module wh_bpu_train
  import wh_pkg::*;
  import wh_bpu_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter int unsigned WQ_DEPTH = 4,
    localparam int unsigned UBTB_IDX_W = $clog2(CFG.ubtb_entries),
    localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic hold,  // the uBTB port is kept for a return learned at a restart
    input logic train_valid,
    output logic train_ready,
    input wh_train_t train,

    // uBTB search and write
    output logic [UBTB_TAG_W-1:0] ubtb_tag,
    input logic ubtb_hit,
    input logic [UBTB_IDX_W-1:0] ubtb_idx,
    input wh_bpu_entry_t ubtb_entry,
    output logic ubtb_write,
    output logic [UBTB_IDX_W-1:0] ubtb_write_idx,
    output wh_bpu_entry_t ubtb_write_entry,

    // Region table for far targets
    output logic [TGT_UP_W-1:0] region_upper,
    input logic [REGION_W-1:0] region_idx,
    output logic region_alloc,

    // BTB write queue
    input logic [WQ_CNT_W-1:0] queue_count,
    output logic btb_push,
    output logic [VA_W-1:0] btb_push_start,
    output logic [WAY_W-1:0] btb_push_way,
    output logic btb_push_alloc,  // no lookup hit, so the set is read first
    output logic btb_push_clear,  // the lookup found a second matching way
    output logic [WAY_W-1:0] btb_push_clear_way,
    output wh_bpu_entry_t btb_push_entry,

    // Direction and indirect predictors
    output logic rec_usable,
    output wh_tage_meta_t tage_meta,
    output wh_ittage_meta_t ittage_meta,
    output logic [1:0] cond_valid,
    output logic [1:0] cond_taken,
    output logic ind_valid,
    output logic [VA_W-1:0] ind_target,
    input logic [1:0] dir_valid,
    input logic [1:0] dir
);

  localparam int unsigned WIN_PARCELS = CFG.fetch_bytes / 2;
  localparam int unsigned ROOM_W = 12;

  // A transfer seen at commit, before slot encoding.
  typedef struct packed {
    logic valid;
    logic [PARCEL_W-1:0] off;
    wh_cfi_e kind;
    logic rvc;
    logic taken;
    logic [VA_W-1:0] target;
  } seen_t;

  // ---------------------------------------------------------------------------
  // INPUT REGISTER
  // ---------------------------------------------------------------------------
  logic rec_valid;
  wh_train_t rec;
  logic accept;

  // Every record in flight may need one queue row.
  assign train_ready = !hold &&
      ((WQ_CNT_W'(queue_count) + WQ_CNT_W'(rec_valid)) < WQ_CNT_W'(WQ_DEPTH));
  assign accept = train_valid && train_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else begin
      rec_valid <= accept;
    end
  end

  // The backend names a fused transfer by its first instruction, with the
  // pair's length. Both transferring idioms start with a 32-bit instruction,
  // so the record is moved to the second one, where predecode finds it and
  // reports the indirect kind of a JALR. The learned block then ends past
  // the pair, and the pair stays in one block.
  logic fused_mis;

  assign fused_mis = train.mispredict && (train.mis_len > 4'd4);

  always_ff @(posedge clk) begin
    if (accept) begin
      rec <= train;
      if (fused_mis) begin
        rec.mis_off <= train.mis_off + BLOCK_OFF_W'(4);
        rec.mis_len <= train.mis_len - 4'd4;
        if (train.mis_cfi == CFI_CALL) begin
          rec.mis_cfi <= CFI_ICALL;
        end else if (train.mis_cfi == CFI_JUMP) begin
          rec.mis_cfi <= CFI_IND;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OBSERVED TRANSFERS
  // ---------------------------------------------------------------------------
  wh_bpu_meta_t meta;
  logic usable;
  logic [PARCEL_W-1:0] seen_end;  // parcels executed in the block
  logic [ROOM_W-1:0] room;
  logic [PARCEL_W-1:0] default_fall;
  seen_t pd_cfi[2];
  seen_t mis;
  seen_t cfi[2];
  logic third_valid;
  logic [PARCEL_W-1:0] third_off;
  logic mask_third_valid;
  logic [PARCEL_W-1:0] mask_third_off;

  assign meta = wh_bpu_meta_t'(rec.meta[$bits(wh_bpu_meta_t)-1:0]);
  assign seen_end = PARCEL_W'(rec.len >> 1);
  assign room = ROOM_W'(PAGE_PARCELS) - ROOM_W'(rec.start[PAGE_OFF_W-1:1]);
  assign default_fall = (room < ROOM_W'(WIN_PARCELS)) ? PARCEL_W'(room) : PARCEL_W'(WIN_PARCELS);

  // A commit-time redirect without a transfer says nothing about the block.
  assign usable = !(rec.mispredict && (rec.mis_cfi == CFI_NONE));

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      pd_cfi[i].valid = rec.pd_valid && rec.pd.cfi_valid[i] && (rec.pd.cfi_off[i] < rec.len);
      pd_cfi[i].off = PARCEL_W'(rec.pd.cfi_off[i] >> 1);
      pd_cfi[i].kind = rec.pd.cfi_kind[i];
      pd_cfi[i].rvc = rec.pd.cfi_len[i] == 4'd2;
      pd_cfi[i].taken = 1'b0;
      pd_cfi[i].target = rec.pd.cfi_target[i];
    end
    pd_cfi[1].valid = pd_cfi[1].valid && pd_cfi[0].valid && (pd_cfi[1].off > pd_cfi[0].off);

    // A commit-time cut can leave the block shorter than the redirecting
    // instruction's end, so its size comes from the outcome's own length.
    // A transfer that the predecode summary lists keeps the summary's size.
    mis.valid = rec.mispredict && usable;
    mis.off = PARCEL_W'(rec.mis_off >> 1);
    mis.kind = rec.mis_cfi;
    mis.rvc = rec.mis_len == 4'd2;
    mis.taken = rec.mis_taken || (rec.mis_cfi != CFI_BRANCH);
    mis.target = rec.mis_target;
  end

  // Merge the redirect into the predecoded list and resolve directions. A
  // conditional that did not redirect went the predicted way.
  always_comb begin
    cfi = pd_cfi;
    third_valid = 1'b0;
    third_off = '0;
    if (mis.valid) begin
      if (cfi[0].valid && (cfi[0].off == mis.off)) begin
        cfi[0].kind = mis.kind;
        if (mis.taken) begin
          cfi[0].target = mis.target;
        end
      end else if (cfi[1].valid && (cfi[1].off == mis.off)) begin
        cfi[1].kind = mis.kind;
        if (mis.taken) begin
          cfi[1].target = mis.target;
        end
      end else if (!cfi[0].valid || (mis.off < cfi[0].off)) begin
        cfi[1] = cfi[0];
        cfi[0] = mis;
      end else if (!cfi[1].valid) begin
        cfi[1] = mis;
      end else begin
        third_valid = 1'b1;
        third_off   = mis.off;
      end
    end

    for (int i = 0; i < 2; i++) begin
      if (mis.valid && (cfi[i].off == mis.off)) begin
        cfi[i].taken = mis.taken;
      end else if (!mis.valid && rec.pred.taken &&
                   (rec.pred.cfi_off == BLOCK_OFF_W'({cfi[i].off, 1'b0}))) begin
        // Retired as predicted, so the predicted target is the resolved one.
        // Predecode cannot know the target of an indirect jump.
        cfi[i].taken  = 1'b1;
        cfi[i].target = rec.pred.target;
      end else begin
        cfi[i].taken = cfi[i].kind != CFI_BRANCH;
      end
    end

    // Nothing after a taken transfer belongs to the block.
    if (cfi[0].valid && cfi[0].taken) begin
      cfi[1].valid = 1'b0;
      third_valid  = 1'b0;
    end

    // A conditional beyond the two slots ends the fall-through path before it.
    mask_third_valid = 1'b0;
    mask_third_off   = '0;
    for (int p = MAX_PARCELS - 1; p >= 0; p--) begin
      if (rec.pd_valid && rec.pd.br_mask[p] && (PARCEL_W'(p) > cfi[1].off) &&
          (PARCEL_W'(p) < seen_end)) begin
        mask_third_valid = 1'b1;
        mask_third_off   = PARCEL_W'(p);
      end
    end
    if (mask_third_valid && (!third_valid || (mask_third_off < third_off))) begin
      third_valid = 1'b1;
      third_off   = mask_third_off;
    end
    if (!(cfi[0].valid && (cfi[0].kind == CFI_BRANCH) && cfi[1].valid && !cfi[1].taken)) begin
      third_valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT ENCODING
  // ---------------------------------------------------------------------------
  seen_t seen_slot[2];
  logic first_is_jump;  // the first transfer is unconditional
  wh_bpu_slot_t enc_slot[2];
  logic [TGT_UP_W-1:0] start_upper;
  logic [1:0] far;

  always_comb begin
    seen_slot[0]  = '0;
    seen_slot[1]  = '0;
    first_is_jump = cfi[0].valid && (cfi[0].kind != CFI_BRANCH);
    if (cfi[0].valid && (cfi[0].kind == CFI_BRANCH)) begin
      seen_slot[0] = cfi[0];
      seen_slot[1] = cfi[1];
    end else if (first_is_jump) begin
      seen_slot[1] = cfi[0];
    end
  end

  assign start_upper = rec.start[VA_W-1:TGT_UP_LSB];

  // Outcomes for the direction and indirect predictors, by slot
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      cond_valid[s] = seen_slot[s].valid && (seen_slot[s].kind == CFI_BRANCH);
      cond_taken[s] = seen_slot[s].taken;
    end
    ind_valid = seen_slot[1].valid && seen_slot[1].taken &&
        ((seen_slot[1].kind == CFI_IND) || (seen_slot[1].kind == CFI_ICALL));
    ind_target = seen_slot[1].target;
  end

  assign rec_usable = rec_valid && usable;
  assign tage_meta = meta.tage;
  assign ittage_meta = meta.ittage;
  assign region_upper = seen_slot[1].target[VA_W-1:TGT_UP_LSB];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic [TGT_UP_W-1:0] up;
      up = seen_slot[s].target[VA_W-1:TGT_UP_LSB];
      enc_slot[s] = '0;
      enc_slot[s].valid = seen_slot[s].valid;
      enc_slot[s].off = seen_slot[s].off;
      enc_slot[s].kind = seen_slot[s].kind;
      enc_slot[s].rvc = seen_slot[s].rvc;
      // The direction bit follows the bimodal counter once the tables run,
      // so that P3 agrees with it on a steady loop.
      enc_slot[s].dir = (seen_slot[s].kind == CFI_BRANCH) &&
          (dir_valid[s] ? dir[s] : seen_slot[s].taken);
      enc_slot[s].lo = seen_slot[s].target[TGT_LO_W:1];
      far[s] = 1'b0;
      if (up == start_upper) begin
        enc_slot[s].code = TC_SAME;
      end else if (up == start_upper + TGT_UP_W'(1)) begin
        enc_slot[s].code = TC_PLUS;
      end else if (up == start_upper - TGT_UP_W'(1)) begin
        enc_slot[s].code = TC_MINUS;
      end else begin
        enc_slot[s].code = TC_FAR;
        enc_slot[s].region = region_idx;
        far[s] = seen_slot[s].valid;
      end
      if (!seen_slot[s].valid) begin
        enc_slot[s] = '0;
      end
    end
    // Only indirect transfers reach beyond the adjacent regions, and they
    // never sit in slot 0.
    if (far[0]) begin
      enc_slot[0] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // MERGE WITH THE OLD ENTRIES
  // ---------------------------------------------------------------------------
  logic any_taken;
  logic alloc_ok;

  assign any_taken = (seen_slot[0].valid && seen_slot[0].taken) ||
                     (seen_slot[1].valid && seen_slot[1].taken);
  assign alloc_ok = usable && (any_taken || rec.mispredict) &&
                    (enc_slot[0].valid || enc_slot[1].valid);

  // Slots beyond the executed bytes were not observed and are kept.
  function automatic wh_bpu_entry_t merge_entry(
      input logic old_hit, input wh_bpu_entry_t old, input wh_bpu_slot_t enc[2],
      input seen_t seen[2], input logic first_jump, input logic third_ok,
      input logic [PARCEL_W-1:0] third_at, input logic [PARCEL_W-1:0] seen_to,
      input logic [PARCEL_W-1:0] fall_default);
    wh_bpu_entry_t merged;
    logic [PARCEL_W-1:0] fall;
    merged.slot[0] = enc[0];
    merged.slot[1] = enc[1];
    if (!seen[0].valid && !first_jump && old_hit && old.slot[0].valid &&
        (old.slot[0].off >= seen_to)) begin
      merged.slot[0] = old.slot[0];
    end
    if (!seen[1].valid && !first_jump && old_hit && old.slot[1].valid &&
        (old.slot[1].off >= seen_to) &&
        (!merged.slot[0].valid || (old.slot[1].off > merged.slot[0].off))) begin
      merged.slot[1] = old.slot[1];
    end

    if (third_ok) begin
      fall = third_at;
    end else if (old_hit) begin
      fall = old.fall;
    end else begin
      fall = fall_default;
    end
    if ((fall == '0) || (fall > fall_default) ||
        (merged.slot[0].valid && (merged.slot[0].off >= fall)) ||
        (merged.slot[1].valid && (merged.slot[1].off >= fall))) begin
      fall = fall_default;
    end
    merged.fall = fall;
    return merged;
  endfunction

  wh_bpu_entry_t ubtb_new;
  wh_bpu_entry_t btb_old;
  wh_bpu_entry_t btb_new;
  logic btb_hit;

  assign btb_hit = meta.btb_read && meta.btb_hit;
  assign btb_old = btb_hit ? meta.btb_entry : '0;
  always_comb begin
    ubtb_new = merge_entry(
      ubtb_hit,
      ubtb_entry,
      enc_slot,
      seen_slot,
      first_is_jump,
      third_valid,
      third_off,
      seen_end,
      default_fall
    );
    btb_new = merge_entry(
      btb_hit,
      btb_old,
      enc_slot,
      seen_slot,
      first_is_jump,
      third_valid,
      third_off,
      seen_end,
      default_fall
    );
  end

  // ---------------------------------------------------------------------------
  // WRITES
  // ---------------------------------------------------------------------------
  assign ubtb_tag = rec.start[VA_W-1:1];
  assign ubtb_write = rec_valid && usable && (ubtb_hit ? (ubtb_new != ubtb_entry) : alloc_ok);
  assign ubtb_write_idx = ubtb_idx;
  assign ubtb_write_entry = ubtb_new;

  assign btb_push = rec_valid && usable && (btb_hit ? (btb_new != btb_old) : alloc_ok);
  assign btb_push_start = rec.start;
  assign btb_push_way = btb_hit ? meta.btb_way : meta.btb_alloc_way;
  assign btb_push_alloc = !btb_hit;
  assign btb_push_clear = btb_hit && meta.btb_dup;
  assign btb_push_clear_way = meta.btb_dup_way;
  assign btb_push_entry = btb_new;

  // A far target takes a region row whether or not its entries change, which
  // keeps the allocation off the entry compare.
  assign region_alloc = far[1] && rec_valid && usable;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_train_hold :
  assert property (@(posedge clk) disable iff (!rst_n) train_valid && !train_ready |=> train_valid);
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) btb_push |-> (32'(queue_count) < WQ_DEPTH));
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    btb_push && btb_new.slot[0].valid && btb_new.slot[1].valid
    |-> btb_new.slot[1].off > btb_new.slot[0].off);
  a_slot0_cond :
  assert property (@(posedge clk) disable iff (!rst_n)
    btb_push && btb_new.slot[0].valid |-> btb_new.slot[0].kind == CFI_BRANCH);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
