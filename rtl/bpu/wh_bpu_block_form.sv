// Forms one fetch block, its next start and its history effect from a predictor entry.
module wh_bpu_block_form
  import wh_pkg::*;
  import wh_bpu_pkg::*;
(
    input logic [VA_W-1:0] start,
    input wh_bpu_limits_t limits,  // limits_of(start)
    input logic hit,
    input wh_bpu_entry_t entry,
    input logic [TGT_UP_W-1:0] far_upper,  // region table row named by slot 1
    input logic hi_fault,
    input logic xlate,  // Sv39 or Sv48 translation, else bare
    input logic tgt_valid,  // slot 1 target from the return stack or ITTAGE
    input logic [VA_W-1:0] tgt,
    output wh_block_t block,
    output logic [VA_W-1:0] next_pc,
    output logic next_hi_fault,  // the fall-through leaves the address space
    output logic tgt_taken,  // slot 1 is the taken transfer, so a given tgt is the target
    output logic page_end,  // the block falls through to the next page
    output wh_bpu_hupd_t hupd,
    output wh_bpu_conds_t conds
);

  localparam int unsigned ROOM_W = LIMIT_W;

  // ---------------------------------------------------------------------------
  // WINDOW AND PAGE LIMITS
  // ---------------------------------------------------------------------------
  logic [ROOM_W-1:0] room;  // parcels left in the page, 1 to 2048
  logic [ROOM_W-1:0] window;
  logic own_fall;  // the entry's fall-through length is shorter than the window
  logic [ROOM_W-1:0] fall;

  assign room = limits.room;
  assign window = limits.window;

  // A zero or oversized fall-through length can only come from an upset entry.
  assign own_fall = hit && (entry.fall != '0) && (ROOM_W'(entry.fall) < window);
  assign fall = own_fall ? ROOM_W'(entry.fall) : window;

  // ---------------------------------------------------------------------------
  // SLOT SELECTION
  // ---------------------------------------------------------------------------
  // Every compare and sum of a slot is made beside the fall-through choice
  // and the other slot, so that the taken slot only picks finished results.
  logic [1:0] in_block;
  logic [1:0] wants_taken;
  logic [1:0] is_cond;
  logic [ROOM_W-1:0] slot_end[2];
  logic [1:0] slot_fits;  // the transfer ends inside the page
  logic sel;  // slot of the taken transfer
  logic taken;
  logic [ROOM_W-1:0] len;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic before_own;
      logic before_window;
      before_own = ROOM_W'(entry.slot[s].off) < ROOM_W'(entry.fall);
      before_window = ROOM_W'(entry.slot[s].off) < window;
      in_block[s] = hit && entry.slot[s].valid && (own_fall ? before_own : before_window);
      is_cond[s] = entry.slot[s].kind == CFI_BRANCH;
      wants_taken[s] = in_block[s] && (!is_cond[s] || entry.slot[s].dir);
      slot_end[s] = ROOM_W'(entry.slot[s].off) + (entry.slot[s].rvc ? ROOM_W'(1) : ROOM_W'(2));
      slot_fits[s] = slot_end[s] <= room;
    end
    // Slot 1 follows slot 0 in the block, so slot 0 wins.
    in_block[1] = in_block[1] && !(in_block[0] && (entry.slot[1].off <= entry.slot[0].off));
    wants_taken[1] = wants_taken[1] && in_block[1];
    sel = !wants_taken[0];
  end

  // A 32-bit transfer in the page's last parcel is not predicted. The block
  // then ends at the page and the instruction is completed from the next one.
  assign taken = wants_taken[0] ? slot_fits[0] : (wants_taken[1] && slot_fits[1]);
  assign len = taken ? slot_end[sel] : fall;
  assign tgt_taken = taken && sel;

  // ---------------------------------------------------------------------------
  // TARGET
  // ---------------------------------------------------------------------------
  logic [TGT_UP_W-1:0] upper;
  logic [TGT_UP_W-1:0] upper_plus;
  logic [TGT_UP_W-1:0] upper_minus;
  logic [VA_W-1:0] slot_target[2];

  assign upper = start[VA_W-1:TGT_UP_LSB];
  assign upper_plus = limits.upper_plus;
  assign upper_minus = limits.upper_minus;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic [TGT_UP_W-1:0] target_upper;
      unique case (entry.slot[s].code)
        TC_SAME:  target_upper = upper;
        TC_PLUS:  target_upper = upper_plus;
        TC_MINUS: target_upper = upper_minus;
        default:  target_upper = far_upper;
      endcase
      slot_target[s] = {target_upper, entry.slot[s].lo, 1'b0};
    end
  end

  // The given target comes late, so it passes one select only.
  logic use_tgt;
  logic [VA_W-1:0] own_target;

  assign own_target = sel ? slot_target[1] : slot_target[0];
  assign use_tgt = tgt_valid && tgt_taken;

  // ---------------------------------------------------------------------------
  // FALL-THROUGH ADDRESS
  // ---------------------------------------------------------------------------
  // The fall-through address only counts for a block that is not taken,
  // whose length is the fall-through length, so the sum does not wait for
  // the taken decision.
  logic [ROOM_W-1:0] end_parcel;
  logic [ROOM_W-1:0] end_own;
  logic [ROOM_W-1:0] end_window;
  logic [  VA_W-1:0] fall_pc;

  assign end_own = ROOM_W'(start[PAGE_OFF_W-1:1]) + ROOM_W'(entry.fall);
  assign end_window = ROOM_W'(start[PAGE_OFF_W-1:1]) + window;
  assign end_parcel = own_fall ? end_own : end_window;

  always_comb begin
    if (end_parcel[ROOM_W-1]) begin
      fall_pc = {limits.next_page, PAGE_OFF_W'(0)};
    end else begin
      fall_pc = {start[VA_W-1:PAGE_OFF_W], end_parcel[ROOM_W-2:0], 1'b0};
    end
  end

  assign next_pc = use_tgt ? tgt : (taken ? own_target : fall_pc);

  // Straight code that runs off the last bare page passes 48 bits, and code
  // that runs off the top of the lower half under translation is no longer
  // canonical. The 48-bit fall-through wraps in both cases and must fault.
  assign page_end = !taken && end_parcel[ROOM_W-1];
  assign next_hi_fault = page_end && last_page_of(start, xlate);

  // ---------------------------------------------------------------------------
  // BLOCK
  // ---------------------------------------------------------------------------
  always_comb begin
    block = '0;
    block.start = start;
    block.len = BLOCK_OFF_W'({len, 1'b0});
    block.taken = taken;
    block.hi_fault = hi_fault;
    if (taken) begin
      block.cfi_off  = BLOCK_OFF_W'({entry.slot[sel].off, 1'b0});
      block.cfi_kind = entry.slot[sel].kind;
      block.target   = own_target;
    end
    if (use_tgt) begin
      block.target = tgt;
    end
    if (in_block[0] && is_cond[0] && !(taken && !sel)) begin
      block.br_valid = 1'b1;
      block.br_off   = BLOCK_OFF_W'({entry.slot[0].off, 1'b0});
    end
  end

  // ---------------------------------------------------------------------------
  // HISTORY EFFECT
  // ---------------------------------------------------------------------------
  logic [1:0] cond_in;
  logic [1:0] cond_taken;
  logic [PATH_SRC_W-1:0] slot_cfi_lo[2];

  assign slot_cfi_lo[0] = start[PATH_SRC_W:1] + PATH_SRC_W'(entry.slot[0].off);
  assign slot_cfi_lo[1] = start[PATH_SRC_W:1] + PATH_SRC_W'(entry.slot[1].off);

  always_comb begin
    cond_in[0] = in_block[0] && is_cond[0];
    cond_in[1] = in_block[1] && is_cond[1] && !(taken && !sel);
    cond_taken[0] = taken && !sel;
    cond_taken[1] = taken && sel;

    hupd = '0;
    conds.valid = cond_in;
    conds.off[0] = entry.slot[0].off;
    conds.off[1] = entry.slot[1].off;
    unique case (cond_in)
      2'b01: begin
        hupd.n = 2'd1;
        hupd.bits = {1'b0, cond_taken[0]};
      end
      2'b10: begin
        hupd.n = 2'd1;
        hupd.bits = {1'b0, cond_taken[1]};
      end
      2'b11: begin
        hupd.n = 2'd2;
        hupd.bits = cond_taken;
      end
      default: begin
        hupd.n = 2'd0;
        hupd.bits = 2'b00;
      end
    endcase
    hupd.taken  = taken;
    hupd.cfi_lo = sel ? slot_cfi_lo[1] : slot_cfi_lo[0];
  end

endmodule
