// F3 predecode of one fetch packet into a parcel buffer entry.
module wh_aligner_predecode
  import wh_pkg::*;
  import wh_aligner_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic pkt_valid,
    input wh_fetch_pkt_t pkt,
    input logic [POS_W:0] skip_pos,  // parcels of the block already delivered
    input logic skip_split,  // parcel 0 is skipped as the end of the block before
    input logic tail_pending,  // the previous block waits for parcel 0
    input logic [PARCEL_W-1:0] tail_first,
    output wh_al_entry_t entry,
    output logic entry_live,
    output wh_al_tail_t tail,
    output wh_pd_info_t pd
);

  localparam int unsigned NP = CFG.fetch_bytes / 2 + 1;

  // ---------------------------------------------------------------------------
  // PARCEL DECODE
  // ---------------------------------------------------------------------------
  logic [POS_W:0] num_parcels;
  logic [POS_W:0] first_pos;
  logic [POS_W:0] slot;
  logic [MAX_PARCELS-1:0] len32;
  logic [NP-1:0] in_block;
  logic [NP-1:0] faulted;
  logic [NP-1:0] in_range;
  wh_al_cfi_t cfi[MAX_PARCELS];

  always_comb begin
    num_parcels = (POS_W + 1)'(pkt.block.len[BLOCK_OFF_W-1:1]);
    if (num_parcels > (POS_W + 1)'(NP)) num_parcels = (POS_W + 1)'(NP);
    first_pos = (tail_pending && (skip_pos == '0)) ? (POS_W + 1)'(1) : skip_pos;
    slot = (POS_W + 1)'(pkt.block.cfi_off[BLOCK_OFF_W-1:1]);
    len32 = '0;
    for (int p = NP; p < MAX_PARCELS; p++) cfi[p] = '0;
    for (int p = 0; p < NP; p++) begin
      len32[p] = pkt.parcels[p][1:0] == 2'b11;
      in_block[p] = (POS_W + 1)'(p) < num_parcels;
      faulted[p] = pkt.fault_valid && ((BLOCK_OFF_W + 1)'(2 * p + 1) >= {1'b0, pkt.fault_off});
      in_range[p] = in_block[p] && (!pkt.block.taken || ((POS_W + 1)'(p) <= slot));
      if (p + 1 < NP) begin
        cfi[p] = cfi_decode({pkt.parcels[p+1], pkt.parcels[p]});
      end else begin
        cfi[p] = cfi_decode({16'h0, pkt.parcels[p]});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BOUNDARIES
  // ---------------------------------------------------------------------------
  // The chain runs from the first owed parcel. Parcels behind a fault carry
  // junk, but nothing past the first exception is used.
  logic [NP-1:0] boundary;

  always_comb begin
    logic [NP+1:0] chain;  // chain[p + 2] is the boundary at parcel p
    chain = '0;
    for (int p = 0; p < NP; p++) begin
      if ((POS_W + 1)'(p) == first_pos) begin
        chain[p+2] = 1'b1;
      end else if ((POS_W + 1)'(p) > first_pos) begin
        chain[p+2] = (chain[p+1] && ((p < 1) || !len32[(p>=1)?p-1:0]))
                   || (chain[p] && ((p >= 2) && len32[(p>=2)?p-2:0]));
      end
    end
    boundary = chain[NP+1:2];
  end

  // ---------------------------------------------------------------------------
  // LIVE INSTRUCTIONS
  // ---------------------------------------------------------------------------
  // Live instructions start from the first owed parcel up to the predicted
  // slot and stop at the first exception or at a 32-bit instruction that
  // needs the next block.
  logic [NP-1:0] live;  // emitted, exception included
  logic [NP-1:0] plain;  // live and not an exception
  logic exc_valid;
  logic [POS_W-1:0] exc_pos;
  logic exc_second;
  logic dangling;
  logic [POS_W-1:0] dangling_pos;
  logic any_plain;
  logic [POS_W-1:0] last_plain;

  always_comb begin
    logic stop;
    stop = 1'b0;
    live = '0;
    plain = '0;
    exc_valid = 1'b0;
    exc_pos = '0;
    exc_second = 1'b0;
    dangling = 1'b0;
    dangling_pos = '0;
    any_plain = 1'b0;
    last_plain = '0;
    for (int p = 0; p < NP; p++) begin
      if (!stop && boundary[p] && in_range[p]) begin
        if (faulted[p] || (len32[p] && (p + 1 < NP) && in_block[(p+1<NP)?p+1:p]
                           && faulted[(p+1<NP)?p+1:p])) begin
          live[p] = 1'b1;
          exc_valid = 1'b1;
          exc_pos = POS_W'(p);
          exc_second = !faulted[p];
          stop = 1'b1;
        end else if (len32[p] && ((p + 1 >= NP) || !in_block[(p+1<NP)?p+1 : p])) begin
          dangling = 1'b1;
          dangling_pos = POS_W'(p);
          stop = 1'b1;
        end else begin
          live[p] = 1'b1;
          plain[p] = 1'b1;
          any_plain = 1'b1;
          last_plain = POS_W'(p);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // EARLY REDIRECT
  // ---------------------------------------------------------------------------
  // The oldest redirect wins: a direct jump before the predicted end, then
  // the check of the predicted slot against what sits there.
  typedef enum logic [1:0] {
    TGT_ENCODED,
    TGT_PREDICTED,
    TGT_FALL_THROUGH,
    TGT_BLOCK_END
  } target_sel_e;

  logic rd_valid;
  logic rd_split;
  logic rd_skip;
  logic rd_check;
  logic [POS_W-1:0] rd_pos;
  logic rd_taken;
  wh_cfi_e rd_cfi;
  logic [3:0] rd_len;
  target_sel_e rd_sel;
  logic slot_taken;

  always_comb begin
    logic found;
    wh_cfi_e q_kind;
    logic q_direct;
    found = 1'b0;
    rd_valid = 1'b0;
    rd_split = 1'b0;
    rd_skip = 1'b0;
    rd_check = 1'b0;
    rd_pos = '0;
    rd_taken = 1'b0;
    rd_cfi = CFI_NONE;
    rd_len = 4'd2;
    rd_sel = TGT_ENCODED;
    slot_taken = 1'b0;
    q_kind = cfi[last_plain].kind;
    q_direct = cfi[last_plain].direct;

    // hidden direct jump or call
    for (int p = 0; p < NP; p++) begin
      if (!found && plain[p] && ((cfi[p].kind == CFI_JUMP) || (cfi[p].kind == CFI_CALL))
          && (!pkt.block.taken || ((POS_W + 1)'(p) < slot))) begin
        found = 1'b1;
        rd_valid = 1'b1;
        rd_pos = POS_W'(p);
        rd_taken = 1'b1;
        rd_cfi = cfi[p].kind;
        rd_len = len32[p] ? 4'd4 : 4'd2;
        rd_sel = TGT_ENCODED;
      end
    end

    // predicted-taken slot
    if (!found && skip_split && pkt.block.taken && (slot == '0)) begin
      // The slot lies on the second parcel of an instruction that was
      // delivered with the block before, which falls through. Nothing is
      // emitted, and the block is cut after that parcel.
      rd_valid = 1'b1;
      rd_skip  = 1'b1;
      rd_pos   = '0;
      rd_taken = 1'b0;
      rd_cfi   = CFI_NONE;
      rd_len   = 4'd2;
      rd_sel   = TGT_FALL_THROUGH;
    end else if (!found && pkt.block.taken && !exc_valid) begin
      if (dangling && ((POS_W + 1)'(dangling_pos) == slot)) begin
        // The transfer runs into the next block, which the prediction does
        // not fetch. Fall through so that the next block completes it. The
        // length covers the first parcel only, so the block keeps its end.
        rd_valid = 1'b1;
        rd_split = 1'b1;
        rd_pos   = dangling_pos;
        rd_taken = 1'b0;
        rd_cfi   = CFI_NONE;
        rd_len   = 4'd2;
        rd_sel   = TGT_BLOCK_END;
      end else if (any_plain && ((POS_W + 1)'(last_plain) == slot)) begin
        rd_pos = last_plain;
        rd_len = len32[last_plain] ? 4'd4 : 4'd2;
        rd_cfi = q_kind;
        // An upset BTB entry can predict kind CFI_NONE taken. Such a slot
        // never matches, or the ordinary instruction would carry pred_taken.
        if ((q_kind == pkt.block.cfi_kind) && (q_kind != CFI_NONE)) begin
          slot_taken = 1'b1;
          rd_valid = q_direct;
          rd_check = 1'b1;
          rd_taken = 1'b1;
          rd_sel = TGT_ENCODED;
        end else if (q_kind != CFI_NONE) begin
          rd_valid = 1'b1;
          rd_taken = 1'b1;
          rd_sel   = q_direct ? TGT_ENCODED : TGT_PREDICTED;
        end else begin
          rd_valid = 1'b1;
          rd_taken = 1'b0;
          rd_sel   = TGT_FALL_THROUGH;
        end
      end else if (any_plain && len32[last_plain]
                   && ((POS_W + 1)'(last_plain) + 1'b1 == slot)) begin
        // The slot is the second parcel of an instruction. An indirect jump
        // keeps the predicted target; anything else falls through.
        rd_valid = 1'b1;
        rd_pos   = last_plain;
        rd_len   = 4'd4;
        rd_cfi   = q_kind;
        if ((q_kind != CFI_NONE) && !q_direct) begin
          rd_taken = 1'b1;
          rd_sel   = TGT_PREDICTED;
        end else begin
          rd_taken = 1'b0;
          rd_sel   = TGT_FALL_THROUGH;
        end
      end
    end
  end

  // Redirect target: one adder on the selected position
  logic [VA_W-1:0] rd_target;
  logic [VA_W-1:0] rd_pc;

  always_comb begin
    logic [VA_W-1:0] addend;
    rd_pc  = pkt.block.start + VA_W'({rd_pos, 1'b0});
    addend = VA_W'($signed(cfi[rd_pos].imm));
    unique case (rd_sel)
      TGT_PREDICTED: rd_target = pkt.block.target;
      TGT_FALL_THROUGH: rd_target = rd_pc + VA_W'(rd_len);
      TGT_BLOCK_END: rd_target = pkt.block.start + VA_W'(pkt.block.len);
      default: rd_target = rd_pc + addend;
    endcase
  end

  // ---------------------------------------------------------------------------
  // ENTRY
  // ---------------------------------------------------------------------------
  always_comb begin
    entry = '0;
    entry.ptr = pkt.ptr;
    entry.start = pkt.block.start;
    entry.start_hi_inc = pkt.block.start[VA_W-1:LINE_OFF_W] + 1'b1;
    for (int p = 0; p < NP; p++) begin
      entry.parcels[p] = pkt.parcels[p];
      entry.starts[p]  = live[p];
    end
    if (exc_valid) begin
      entry.last_pos = exc_pos;
    end else if (dangling) begin
      entry.last_pos = dangling_pos;
    end else begin
      entry.last_pos = last_plain;
    end
    entry.slot_taken = slot_taken;
    entry.slot_pos = POS_W'(slot);
    entry.target = pkt.block.target;
    entry.hi_fault = pkt.block.hi_fault;
    entry.exc_valid = exc_valid;
    entry.exc_pos = exc_pos;
    entry.exc_second = exc_second;
    entry.exc_cause = pkt.fault_cause;
    entry.rd_valid = rd_valid;
    entry.rd_split = rd_split;
    entry.rd_skip = rd_skip;
    entry.rd_check = rd_check;
    entry.rd_pos = rd_pos;
    entry.rd_target = rd_target;
    entry.rd_taken = rd_taken;
    entry.rd_cfi = rd_cfi;
    entry.rd_len = rd_len;
    entry.tail_pending = dangling;
    entry.tail_exc = 1'b0;
    entry.tail_cause = EXC_NONE;
  end

  assign entry_live = (|live) || dangling || rd_skip;

  // ---------------------------------------------------------------------------
  // SPLIT COMPLETION
  // ---------------------------------------------------------------------------
  // Parcel 0 completes the previous block's last instruction. A direct jump
  // there needs a redirect, because that block falls through. So does a slot
  // at offset 0, which lies on the second parcel of that instruction: an
  // indirect jump keeps the predicted target and anything else falls through.
  always_comb begin
    wh_al_cfi_t d;
    logic [VA_W-1:0] tail_pc;
    logic jump;
    logic slot_inside;
    d = cfi_decode({pkt.parcels[0], tail_first});
    tail_pc = pkt.block.start - VA_W'(2);
    jump = d.direct && ((d.kind == CFI_JUMP) || (d.kind == CFI_CALL));
    slot_inside = pkt.block.taken && (pkt.block.cfi_off == '0);
    tail = '0;
    tail.parcel = pkt.parcels[0];
    tail.exc = faulted[0];
    tail.cause = faulted[0] ? pkt.fault_cause : EXC_NONE;
    tail.hi_fault = pkt.block.hi_fault;
    tail.page_cross = pkt.block.start[PAGE_OFF_W-1:0] == '0;
    tail.rd_valid = !faulted[0] && (jump || slot_inside);
    tail.rd_taken = jump || ((d.kind != CFI_NONE) && !d.direct);
    if (jump) begin
      tail.rd_target = tail_pc + VA_W'($signed(d.imm));
    end else if (tail.rd_taken) begin
      tail.rd_target = pkt.block.target;
    end else begin
      tail.rd_target = pkt.block.start + VA_W'(2);
    end
    tail.rd_cfi = d.kind;
  end

  // ---------------------------------------------------------------------------
  // PREDECODE SUMMARY
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [1:0] seen;
    pd   = '0;
    seen = '0;
    for (int p = 0; p < NP; p++) begin
      if (plain[p] && (cfi[p].kind == CFI_BRANCH)) pd.br_mask[p] = 1'b1;
      if (plain[p] && (cfi[p].kind != CFI_NONE) && !seen[1]) begin
        if (!seen[0]) begin
          pd.cfi_valid[0] = 1'b1;
          pd.cfi_off[0] = BLOCK_OFF_W'(2 * p);
          pd.cfi_kind[0] = cfi[p].kind;
          pd.cfi_len[0] = len32[p] ? 4'd4 : 4'd2;
          seen[0] = 1'b1;
        end else begin
          pd.cfi_valid[1] = 1'b1;
          pd.cfi_off[1] = BLOCK_OFF_W'(2 * p);
          pd.cfi_kind[1] = cfi[p].kind;
          pd.cfi_len[1] = len32[p] ? 4'd4 : 4'd2;
          seen[1] = 1'b1;
        end
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (pd.cfi_valid[i] && cfi[pd.cfi_off[i][BLOCK_OFF_W-1:1]].direct) begin
        pd.cfi_target[i] = pkt.block.start + VA_W'(pd.cfi_off[i]) +
            VA_W'($signed(cfi[pd.cfi_off[i][BLOCK_OFF_W-1:1]].imm));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_len_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_valid |-> (pkt.block.len != '0) && !pkt.block.len[0]
                  && (32'(pkt.block.len) <= CFG.fetch_bytes + 2));

  a_slot_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_valid && pkt.block.taken |-> pkt.block.cfi_off < pkt.block.len);

  a_hi_fault_faults_first_parcel :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_valid && pkt.block.hi_fault |-> pkt.fault_valid && (pkt.fault_off == '0));

  a_one_exception :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid |-> $onehot0(live & ~plain));

  // Exceptions aside, a taken slot at or past the first owed parcel is
  // either confirmed or redirected.
  a_taken_slot_resolved :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_valid && pkt.block.taken && !exc_valid && (slot >= first_pos) |-> rd_valid || slot_taken);

  a_slot_taken_is_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_valid && slot_taken |-> cfi[rd_pos].kind != CFI_NONE);

  a_dangling_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_valid && dangling |-> ((POS_W + 1)'(dangling_pos) + 1'b1 == num_parcels) && !exc_valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
