// Parcel buffer entry layout and branch predecode helpers of the aligner.
package wh_aligner_pkg;
  import wh_pkg::*;

  localparam int unsigned POS_W = 5;  // parcel index within a block
  localparam int unsigned IMM_W = 21;  // widest direct offset (JAL)
  localparam int unsigned PARCEL_W = 16;

  // Control-transfer decode of one instruction
  typedef struct packed {
    wh_cfi_e kind;
    logic direct;  // branch, JAL or C.J
    logic [IMM_W-1:0] imm;  // signed byte offset of a direct transfer
  } wh_al_cfi_t;

  // One predecoded block in the parcel buffer. Position p stands for the
  // instruction whose first parcel is parcel p.
  typedef struct packed {
    wh_ftq_ptr_t ptr;
    logic [VA_W-1:0] start;
    logic [VA_W-1:LINE_OFF_W] start_hi_inc;  // start[47:6] + 1
    logic [MAX_PARCELS-1:0][PARCEL_W-1:0] parcels;
    logic [MAX_PARCELS-1:0] starts;  // instructions still to be emitted
    logic [POS_W-1:0] last_pos;  // last instruction of the block
    logic slot_taken;  // the predicted-taken transfer was found at slot_pos
    logic [POS_W-1:0] slot_pos;
    logic [VA_W-1:0] target;  // predicted target
    logic hi_fault;
    // first fetch exception
    logic exc_valid;
    logic [POS_W-1:0] exc_pos;
    logic exc_second;  // only the second parcel faulted
    wh_exc_e exc_cause;
    // first early redirect
    logic rd_valid;
    logic rd_split;  // raised on the waiting first parcel, which stays
    logic rd_skip;  // raised on a skipped parcel, which is not emitted
    logic rd_check;  // raised only if rd_target differs from target
    logic [POS_W-1:0] rd_pos;
    logic [VA_W-1:0] rd_target;
    logic rd_taken;
    wh_cfi_e rd_cfi;
    logic [3:0] rd_len;
    // 32-bit instruction in the last parcel, completed by the next block
    logic tail_pending;
    logic tail_done;
    logic [PARCEL_W-1:0] tail_parcel;
    logic tail_exc;
    wh_exc_e tail_cause;
    logic tail_hi_fault;
    logic tail_page_cross;
  } wh_al_entry_t;

  // Completion of a waiting first parcel by the next block
  typedef struct packed {
    logic [PARCEL_W-1:0] parcel;
    logic exc;
    wh_exc_e cause;
    logic hi_fault;
    logic page_cross;
    logic rd_valid;
    logic rd_taken;
    logic [VA_W-1:0] rd_target;
    wh_cfi_e rd_cfi;
  } wh_al_tail_t;

  function automatic logic link_reg(logic [4:0] r);
    return (r == 5'd1) || (r == 5'd5);
  endfunction

  function automatic wh_cfi_e jalr_kind(logic [4:0] rd, logic [4:0] rs1);
    if (link_reg(rd) && link_reg(rs1) && (rd != rs1)) return CFI_CORET;
    if (link_reg(rd)) return CFI_ICALL;
    if (link_reg(rs1)) return CFI_RET;
    return CFI_IND;
  endfunction

  // Decode of the transfer kind and direct offset. The first parcel sits in
  // bits[15:0]; bits[31:16] matter for a 32-bit instruction only.
  function automatic wh_al_cfi_t cfi_decode(logic [31:0] bits);
    wh_al_cfi_t d;
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [2:0] funct3;
    d = '0;
    d.kind = CFI_NONE;
    rd = bits[11:7];
    rs1 = bits[19:15];
    funct3 = bits[14:12];
    if (bits[1:0] == 2'b11) begin
      unique case (bits[6:0])
        7'b1100011: begin
          if ((funct3 != 3'b010) && (funct3 != 3'b011)) begin
            d.kind = CFI_BRANCH;
            d.direct = 1'b1;
            d.imm = IMM_W'($signed({bits[31], bits[7], bits[30:25], bits[11:8], 1'b0}));
          end
        end
        7'b1101111: begin
          d.kind = link_reg(rd) ? CFI_CALL : CFI_JUMP;
          d.direct = 1'b1;
          d.imm = {bits[31], bits[19:12], bits[20], bits[30:21], 1'b0};
        end
        7'b1100111: begin
          if (funct3 == 3'b000) d.kind = jalr_kind(rd, rs1);
        end
        default: ;
      endcase
    end else if (bits[1:0] == 2'b01) begin
      // C.J and C.BEQZ/C.BNEZ. Funct3 001 is C.ADDIW in RV64, not C.JAL.
      if (bits[15:13] == 3'b101) begin
        d.kind = CFI_JUMP;
        d.direct = 1'b1;
        d.imm = IMM_W'($signed({bits[12], bits[8], bits[10:9], bits[6], bits[7], bits[2], bits[11],
                                bits[5:3], 1'b0}));
      end else if (bits[15:14] == 2'b11) begin
        d.kind = CFI_BRANCH;
        d.direct = 1'b1;
        d.imm = IMM_W'($signed({bits[12], bits[6:5], bits[2], bits[11:10], bits[4:3], 1'b0}));
      end
    end else if (bits[1:0] == 2'b10) begin
      // C.JR and C.JALR; rs1 = x0 is reserved or C.EBREAK
      if ((bits[15:13] == 3'b100) && (bits[6:2] == 5'd0) && (rd != 5'd0)) begin
        d.kind = bits[12] ? jalr_kind(5'd1, rd) : jalr_kind(5'd0, rd);
      end
    end
    return d;
  endfunction

  // Fault address as the trap value: sign-extended under Sv39/Sv48 and
  // zero-extended in bare translation.
  function automatic logic [XLEN-1:0] fetch_tval(logic xlate_on, logic [VA_W-1:0] addr);
    if (xlate_on) return {{(XLEN - VA_W) {addr[VA_W-1]}}, addr};
    return {{(XLEN - VA_W) {1'b0}}, addr};
  endfunction

  function automatic wh_ftq_ptr_t ptr_inc(wh_ftq_ptr_t p, int unsigned entries);
    wh_ftq_ptr_t n;
    if (32'(p[FTQ_IDX_W-1:0]) == entries - 1) begin
      n = {~p[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    end else begin
      n = p + 1'b1;
    end
    return n;
  endfunction

endpackage
