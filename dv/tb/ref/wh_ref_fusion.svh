// Reference fusion of two adjacent decoded instructions into one micro-op.
class wh_ref_fusion;

  static function bit is_int_load(wh_op_e op);
    return op inside {OP_LB, OP_LH, OP_LW, OP_LD, OP_LBU, OP_LHU, OP_LWU};
  endfunction

  // Idiom of the pair, FUSE_NONE when it has none. Both micro-ops come from
  // the reference decoder, so x0 destinations are already invalid.
  static function wh_fuse_e idiom(wh_uop_t first, wh_uop_t second);
    logic [4:0] rd1;
    bit writes_rd1;
    bit reads_rd1;

    if (first.exc_valid || second.exc_valid || first.fused || second.fused) return FUSE_NONE;
    if (!first.rd.valid || first.rd.fp) return FUSE_NONE;
    rd1 = first.rd.idx;
    writes_rd1 = second.rd.valid && !second.rd.fp && second.rd.idx == rd1;
    reads_rd1 = second.rs1.valid && !second.rs1.fp && second.rs1.idx == rd1;

    case (first.op)
      OP_LUI:  if (second.op == OP_ADDI && writes_rd1 && reads_rd1) return FUSE_LUI_ADDI;
      OP_AUIPC: begin
        if (writes_rd1 && reads_rd1) begin
          if (second.op == OP_ADDI) return FUSE_AUIPC_ADDI;
          if (second.op == OP_JALR) return FUSE_AUIPC_JALR;
          if (is_int_load(second.op)) return FUSE_AUIPC_LOAD;
        end
      end
      OP_SLLI: begin
        if (second.op == OP_ADD && writes_rd1) begin
          if (second.rs1.idx == rd1 && second.rs2.idx != rd1) return FUSE_SLLI_ADD;
          if (second.rs2.idx == rd1 && second.rs1.idx != rd1) return FUSE_SLLI_ADD;
        end
      end
      OP_SLT, OP_SLTU, OP_SLTI, OP_SLTIU: begin
        if (second.op inside {OP_BEQ, OP_BNE}) begin
          if (second.rs1.idx == rd1 && second.rs2.idx == 5'd0) return FUSE_SLT_BRANCH;
          if (second.rs1.idx == 5'd0 && second.rs2.idx == rd1) return FUSE_SLT_BRANCH;
        end
      end
      default: ;
    endcase
    return FUSE_NONE;
  endfunction

  // Expected fused micro-op; returns 0 when the pair has no idiom. The second
  // instruction's prediction fields are taken over.
  static function bit fuse(wh_uop_t first, wh_uop_t second, output wh_uop_t fused);
    wh_fuse_e kind;
    logic [XLEN-1:0] pc_wide;

    fused = '0;
    kind  = idiom(first, second);
    if (kind == FUSE_NONE) return 0;

    fused.pc = first.pc;
    fused.ftq_ptr = first.ftq_ptr;
    fused.ftq_off = first.ftq_off;
    fused.len = first.len + second.len;
    fused.rvc = first.rvc;
    fused.instr = first.instr;
    fused.fused = 1'b1;
    fused.fuse = kind;
    fused.op = first.op;
    fused.op2 = second.op;
    fused.rd = first.rd;
    fused.pred_taken = second.pred_taken;
    fused.pred_npc = second.pred_taken ? second.pred_npc : first.pc + VA_W'(fused.len);
    pc_wide = XLEN'(first.pc);

    case (kind)
      FUSE_LUI_ADDI, FUSE_AUIPC_ADDI, FUSE_AUIPC_LOAD: fused.imm = first.imm + second.imm;
      FUSE_AUIPC_JALR: begin
        fused.imm = first.imm + second.imm;
        // JALR clears bit 0 of its target.
        fused.target = VA_W'(pc_wide + fused.imm) & ~VA_W'(1);
        fused.cfi = wh_ref_decoder::is_link(first.rd.idx) ? CFI_CALL : CFI_JUMP;
      end
      FUSE_SLLI_ADD: begin
        fused.rs1 = first.rs1;
        fused.rs2 = (second.rs1.idx == first.rd.idx) ? second.rs2 : second.rs1;
        fused.imm = first.imm;
      end
      default: begin  // FUSE_SLT_BRANCH
        fused.rs1 = first.rs1;
        fused.rs2 = first.rs2;
        fused.imm = first.imm;
        fused.target = second.target;
        fused.cfi = CFI_BRANCH;
      end
    endcase
    return 1;
  endfunction

endclass
