// Decodes one instruction of the group into a micro-op.
module wh_decoder_lane
  import wh_pkg::*;
  import wh_decoder_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid,
    // The split and page-crossing flags only matter to the micro-op cache builder
    /* verilator lint_off UNUSEDSIGNAL */
    input wh_inst_t inst,
    /* verilator lint_on UNUSEDSIGNAL */
    output wh_uop_t uop,
    output logic [VA_W-1:0] pc_imm_sum  // pc + U immediate, for AUIPC fusion
);

  localparam int unsigned LEN_W = 4;
  localparam int unsigned OFFSET_W = 21;  // widest direct offset (JAL)
  localparam int unsigned UPPER_IMM_LO = 12;  // U immediate, bits 31:12
  localparam int unsigned UPPER_IMM_HI = 32;

  // ---------------------------------------------------------------------------
  // EXPANSION
  // ---------------------------------------------------------------------------
  logic [INSTR_W-1:0] raw;
  logic [INSTR_W-1:0] expanded;
  logic rvc_illegal;
  logic [INSTR_W-1:0] word;

  assign raw = inst.rvc ? {16'h0000, inst.bits[PARCEL_W-1:0]} : inst.bits;

  wh_decoder_rvc u_rvc (
      .clk(clk),
      .rst_n(rst_n),
      .valid(valid && inst.rvc && !inst.exc_valid),
      .parcel(inst.bits[PARCEL_W-1:0]),
      .expanded(expanded),
      .illegal(rvc_illegal)
  );

  assign word = inst.rvc ? expanded : inst.bits;

  // ---------------------------------------------------------------------------
  // FIELDS
  // ---------------------------------------------------------------------------
  logic [OPCODE_W-1:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [4:0] rd_idx;
  logic [4:0] rs1_idx;
  logic [4:0] rs2_idx;
  logic [4:0] rs3_idx;

  assign opcode  = word[6:0];
  assign rd_idx  = word[11:7];
  assign funct3  = word[14:12];
  assign rs1_idx = word[19:15];
  assign rs2_idx = word[24:20];
  assign funct7  = word[31:25];
  assign funct5  = word[31:27];
  assign rs3_idx = word[31:27];

  // ---------------------------------------------------------------------------
  // FLOATING-POINT DECODE
  // ---------------------------------------------------------------------------
  wh_op_e fp_op;
  logic fp_legal;
  wh_reg_file_e fp_rd_file;
  wh_reg_file_e fp_rs1_file;
  wh_reg_file_e fp_rs2_file;
  wh_reg_file_e fp_rs3_file;
  wh_imm_sel_e fp_imm_sel;
  logic fp_has_rm;

  wh_decoder_fp u_fp (
      .clk(clk),
      .rst_n(rst_n),
      .valid(valid && !inst.exc_valid),
      .opcode(opcode),
      .funct3(funct3),
      .rs2_idx(rs2_idx),
      .funct7(funct7),
      .op(fp_op),
      .legal(fp_legal),
      .rd_file(fp_rd_file),
      .rs1_file(fp_rs1_file),
      .rs2_file(fp_rs2_file),
      .rs3_file(fp_rs3_file),
      .imm_sel(fp_imm_sel),
      .has_rm(fp_has_rm)
  );

  // ---------------------------------------------------------------------------
  // OPCODE DECODE
  // ---------------------------------------------------------------------------
  wh_op_e op;
  logic legal;
  wh_reg_file_e rd_file;
  wh_reg_file_e rs1_file;
  wh_reg_file_e rs2_file;
  wh_reg_file_e rs3_file;
  wh_imm_sel_e imm_sel;
  logic has_rm;
  logic has_aqrl;

  always_comb begin
    op = OP_ILLEGAL;
    legal = 1'b1;
    rd_file = RF_NONE;
    rs1_file = RF_NONE;
    rs2_file = RF_NONE;
    rs3_file = RF_NONE;
    imm_sel = IMM_NONE;
    has_rm = 1'b0;
    has_aqrl = 1'b0;

    unique case (opcode)
      OPC_LUI: begin
        op = OP_LUI;
        rd_file = RF_INT;
        imm_sel = IMM_U;
      end

      OPC_AUIPC: begin
        op = OP_AUIPC;
        rd_file = RF_INT;
        imm_sel = IMM_U;
      end

      OPC_JAL: begin
        op = OP_JAL;
        rd_file = RF_INT;
        imm_sel = IMM_J;
      end

      OPC_JALR: begin
        op = OP_JALR;
        legal = funct3 == 3'b000;
        rd_file = RF_INT;
        rs1_file = RF_INT;
        imm_sel = IMM_I;
      end

      OPC_BRANCH: begin
        rs1_file = RF_INT;
        rs2_file = RF_INT;
        imm_sel  = IMM_B;
        unique case (funct3)
          3'b000:  op = OP_BEQ;
          3'b001:  op = OP_BNE;
          3'b100:  op = OP_BLT;
          3'b101:  op = OP_BGE;
          3'b110:  op = OP_BLTU;
          3'b111:  op = OP_BGEU;
          default: legal = 1'b0;
        endcase
      end

      OPC_LOAD: begin
        rd_file  = RF_INT;
        rs1_file = RF_INT;
        imm_sel  = IMM_I;
        unique case (funct3)
          3'b000:  op = OP_LB;
          3'b001:  op = OP_LH;
          3'b010:  op = OP_LW;
          3'b011:  op = OP_LD;
          3'b100:  op = OP_LBU;
          3'b101:  op = OP_LHU;
          3'b110:  op = OP_LWU;
          default: legal = 1'b0;
        endcase
      end

      OPC_STORE: begin
        rs1_file = RF_INT;
        rs2_file = RF_INT;
        imm_sel  = IMM_S;
        unique case (funct3)
          3'b000:  op = OP_SB;
          3'b001:  op = OP_SH;
          3'b010:  op = OP_SW;
          3'b011:  op = OP_SD;
          default: legal = 1'b0;
        endcase
      end

      OPC_OP_IMM: begin
        rd_file  = RF_INT;
        rs1_file = RF_INT;
        imm_sel  = IMM_I;
        unique case (funct3)
          3'b000: op = OP_ADDI;
          3'b010: op = OP_SLTI;
          3'b011: op = OP_SLTIU;
          3'b100: op = OP_XORI;
          3'b110: op = OP_ORI;
          3'b111: op = OP_ANDI;
          3'b001: begin
            op = OP_SLLI;
            legal = word[31:26] == 6'b000000;
            imm_sel = IMM_SHAMT;
          end
          default: begin
            imm_sel = IMM_SHAMT;
            unique case (word[31:26])
              6'b000000: op = OP_SRLI;
              6'b010000: op = OP_SRAI;
              default:   legal = 1'b0;
            endcase
          end
        endcase
      end

      OPC_OP_IMM_32: begin
        rd_file  = RF_INT;
        rs1_file = RF_INT;
        imm_sel  = IMM_SHAMT;
        // funct7 covers shamt[5], so a W shift by 32 or more is refused here
        unique case ({
          funct7, funct3
        })
          {7'b0000000, 3'b001} : op = OP_SLLIW;
          {7'b0000000, 3'b101} : op = OP_SRLIW;
          {7'b0100000, 3'b101} : op = OP_SRAIW;
          default: begin
            op = OP_ADDIW;
            legal = funct3 == 3'b000;
            imm_sel = IMM_I;
          end
        endcase
      end

      OPC_OP: begin
        rd_file  = RF_INT;
        rs1_file = RF_INT;
        rs2_file = RF_INT;
        unique case ({
          funct7, funct3
        })
          {7'b0000000, 3'b000} : op = OP_ADD;
          {7'b0100000, 3'b000} : op = OP_SUB;
          {7'b0000000, 3'b001} : op = OP_SLL;
          {7'b0000000, 3'b010} : op = OP_SLT;
          {7'b0000000, 3'b011} : op = OP_SLTU;
          {7'b0000000, 3'b100} : op = OP_XOR;
          {7'b0000000, 3'b101} : op = OP_SRL;
          {7'b0100000, 3'b101} : op = OP_SRA;
          {7'b0000000, 3'b110} : op = OP_OR;
          {7'b0000000, 3'b111} : op = OP_AND;
          {7'b0000001, 3'b000} : op = OP_MUL;
          {7'b0000001, 3'b001} : op = OP_MULH;
          {7'b0000001, 3'b010} : op = OP_MULHSU;
          {7'b0000001, 3'b011} : op = OP_MULHU;
          {7'b0000001, 3'b100} : op = OP_DIV;
          {7'b0000001, 3'b101} : op = OP_DIVU;
          {7'b0000001, 3'b110} : op = OP_REM;
          {7'b0000001, 3'b111} : op = OP_REMU;
          default: legal = 1'b0;
        endcase
      end

      OPC_OP_32: begin
        rd_file  = RF_INT;
        rs1_file = RF_INT;
        rs2_file = RF_INT;
        unique case ({
          funct7, funct3
        })
          {7'b0000000, 3'b000} : op = OP_ADDW;
          {7'b0100000, 3'b000} : op = OP_SUBW;
          {7'b0000000, 3'b001} : op = OP_SLLW;
          {7'b0000000, 3'b101} : op = OP_SRLW;
          {7'b0100000, 3'b101} : op = OP_SRAW;
          {7'b0000001, 3'b000} : op = OP_MULW;
          {7'b0000001, 3'b100} : op = OP_DIVW;
          {7'b0000001, 3'b101} : op = OP_DIVUW;
          {7'b0000001, 3'b110} : op = OP_REMW;
          {7'b0000001, 3'b111} : op = OP_REMUW;
          default: legal = 1'b0;
        endcase
      end

      OPC_MISC_MEM: begin
        // Unused FENCE and FENCE.I fields are ignored, as the ISA requires
        unique case (funct3)
          3'b000: begin
            op = OP_FENCE;
            imm_sel = IMM_FENCE;
          end
          3'b001:  op = OP_FENCE_I;
          default: legal = 1'b0;
        endcase
      end

      OPC_SYSTEM: begin
        unique case (funct3)
          3'b000: begin
            if (funct7 == 7'b0001001 && rd_idx == REG_ZERO) begin
              op = OP_SFENCE_VMA;
              rs1_file = RF_INT;
              rs2_file = RF_INT;
            end else begin
              unique case (word[31:7])
                {12'h000, 13'h0000} : op = OP_ECALL;
                {12'h001, 13'h0000} : op = OP_EBREAK;
                {12'h302, 13'h0000} : op = OP_MRET;
                {12'h102, 13'h0000} : op = OP_SRET;
                {12'h105, 13'h0000} : op = OP_WFI;
                default: legal = 1'b0;
              endcase
            end
          end
          3'b001: begin
            op = OP_CSRRW;
            rd_file = RF_INT;
            rs1_file = RF_INT;
            imm_sel = IMM_CSR;
          end
          3'b010: begin
            op = OP_CSRRS;
            rd_file = RF_INT;
            rs1_file = RF_INT;
            imm_sel = IMM_CSR;
          end
          3'b011: begin
            op = OP_CSRRC;
            rd_file = RF_INT;
            rs1_file = RF_INT;
            imm_sel = IMM_CSR;
          end
          3'b101: begin
            op = OP_CSRRWI;
            rd_file = RF_INT;
            imm_sel = IMM_CSRI;
          end
          3'b110: begin
            op = OP_CSRRSI;
            rd_file = RF_INT;
            imm_sel = IMM_CSRI;
          end
          3'b111: begin
            op = OP_CSRRCI;
            rd_file = RF_INT;
            imm_sel = IMM_CSRI;
          end
          default: legal = 1'b0;
        endcase
      end

      OPC_AMO: begin
        rd_file = RF_INT;
        rs1_file = RF_INT;
        rs2_file = RF_INT;
        has_aqrl = 1'b1;
        legal = funct3 == 3'b010 || funct3 == 3'b011;
        unique case ({
          funct3[0], funct5
        })
          {
            1'b0, 5'b00010
          } : begin
            op = OP_LR_W;
            rs2_file = RF_NONE;
            legal = legal && rs2_idx == REG_ZERO;
          end
          {1'b0, 5'b00011} : op = OP_SC_W;
          {1'b0, 5'b00001} : op = OP_AMOSWAP_W;
          {1'b0, 5'b00000} : op = OP_AMOADD_W;
          {1'b0, 5'b00100} : op = OP_AMOXOR_W;
          {1'b0, 5'b01100} : op = OP_AMOAND_W;
          {1'b0, 5'b01000} : op = OP_AMOOR_W;
          {1'b0, 5'b10000} : op = OP_AMOMIN_W;
          {1'b0, 5'b10100} : op = OP_AMOMAX_W;
          {1'b0, 5'b11000} : op = OP_AMOMINU_W;
          {1'b0, 5'b11100} : op = OP_AMOMAXU_W;
          {
            1'b1, 5'b00010
          } : begin
            op = OP_LR_D;
            rs2_file = RF_NONE;
            legal = legal && rs2_idx == REG_ZERO;
          end
          {1'b1, 5'b00011} : op = OP_SC_D;
          {1'b1, 5'b00001} : op = OP_AMOSWAP_D;
          {1'b1, 5'b00000} : op = OP_AMOADD_D;
          {1'b1, 5'b00100} : op = OP_AMOXOR_D;
          {1'b1, 5'b01100} : op = OP_AMOAND_D;
          {1'b1, 5'b01000} : op = OP_AMOOR_D;
          {1'b1, 5'b10000} : op = OP_AMOMIN_D;
          {1'b1, 5'b10100} : op = OP_AMOMAX_D;
          {1'b1, 5'b11000} : op = OP_AMOMINU_D;
          {1'b1, 5'b11100} : op = OP_AMOMAXU_D;
          default: legal = 1'b0;
        endcase
      end

      OPC_LOAD_FP, OPC_STORE_FP, OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD, OPC_OP_FP: begin
        op = fp_op;
        legal = fp_legal;
        rd_file = fp_rd_file;
        rs1_file = fp_rs1_file;
        rs2_file = fp_rs2_file;
        rs3_file = fp_rs3_file;
        imm_sel = fp_imm_sel;
        has_rm = fp_has_rm;
      end

      default: legal = 1'b0;
    endcase

    // Static rounding modes 5 and 6 are reserved
    if (has_rm && (funct3 == 3'b101 || funct3 == 3'b110)) begin
      legal = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // IMMEDIATE
  // ---------------------------------------------------------------------------
  logic [XLEN-1:0] imm;

  always_comb begin
    unique case (imm_sel)
      IMM_I: imm = {{52{word[31]}}, word[31:20]};
      IMM_S: imm = {{52{word[31]}}, word[31:25], word[11:7]};
      IMM_B: imm = {{52{word[31]}}, word[7], word[30:25], word[11:8], 1'b0};
      IMM_U: imm = {{32{word[31]}}, word[31:12], 12'h000};
      IMM_J: imm = {{44{word[31]}}, word[19:12], word[20], word[30:21], 1'b0};
      IMM_SHAMT: imm = {58'h0, word[25:20]};
      IMM_CSR, IMM_FENCE: imm = {52'h0, word[31:20]};
      IMM_CSRI: imm = {47'h0, word[19:15], word[31:20]};
      default: imm = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // CONTROL TRANSFER
  // ---------------------------------------------------------------------------
  logic is_branch;
  logic is_jal;
  logic is_jalr;
  wh_cfi_e cfi;
  logic [LEN_W-1:0] len;
  logic [VA_W-1:0] next_pc;

  assign is_branch = opcode == OPC_BRANCH;
  assign is_jal = opcode == OPC_JAL;
  assign is_jalr = opcode == OPC_JALR;

  always_comb begin
    cfi = CFI_NONE;
    if (is_branch) begin
      cfi = CFI_BRANCH;
    end else if (is_jal) begin
      cfi = is_link(rd_idx) ? CFI_CALL : CFI_JUMP;
    end else if (is_jalr) begin
      if (is_link(rd_idx)) begin
        cfi = is_link(rs1_idx) && rd_idx != rs1_idx ? CFI_CORET : CFI_ICALL;
      end else begin
        cfi = is_link(rs1_idx) ? CFI_RET : CFI_IND;
      end
    end
  end

  assign len = inst.rvc ? LEN_W'(2) : LEN_W'(4);
  assign next_pc = inst.pc + VA_W'(len);

  // ---------------------------------------------------------------------------
  // DIRECT TARGET
  // ---------------------------------------------------------------------------
  // The offset is taken from the raw bits by format, not from the decoded
  // immediate, so the adder runs in parallel with the decode. The upper part
  // is the PC's upper bits, stepped by one from the low carry and the sign.
  logic [OFFSET_W-1:0] branch_offset;
  logic [OFFSET_W-1:0] jump_offset;
  logic [OFFSET_W-1:0] rvc_branch_offset;
  logic [OFFSET_W-1:0] rvc_jump_offset;
  logic [OFFSET_W-1:0] offset;
  logic [OFFSET_W:0] offset_low;
  logic [VA_W-1:OFFSET_W] pc_upper;
  logic [VA_W-1:0] direct_target;
  logic [11:0] rvc_jump_field;
  logic [8:0] rvc_branch_field;
  logic [12:0] branch_field;

  assign branch_field = {inst.bits[31], inst.bits[7], inst.bits[30:25], inst.bits[11:8], 1'b0};
  assign rvc_branch_field = {
    inst.bits[12], inst.bits[6:5], inst.bits[2], inst.bits[11:10], inst.bits[4:3], 1'b0
  };
  assign rvc_jump_field = {
    inst.bits[12],
    inst.bits[8],
    inst.bits[10:9],
    inst.bits[6],
    inst.bits[7],
    inst.bits[2],
    inst.bits[11],
    inst.bits[5:3],
    1'b0
  };

  assign branch_offset = OFFSET_W'($signed(branch_field));
  assign jump_offset = {inst.bits[31], inst.bits[19:12], inst.bits[20], inst.bits[30:21], 1'b0};
  assign rvc_branch_offset = OFFSET_W'($signed(rvc_branch_field));
  assign rvc_jump_offset = OFFSET_W'($signed(rvc_jump_field));

  // Format select
  always_comb begin
    unique case ({
      inst.rvc, inst.rvc ? inst.bits[14] : inst.bits[3]
    })
      2'b00:   offset = branch_offset;
      2'b01:   offset = jump_offset;
      2'b10:   offset = rvc_jump_offset;
      default: offset = rvc_branch_offset;
    endcase
  end

  assign offset_low = {1'b0, inst.pc[OFFSET_W-1:0]} + {1'b0, offset};
  assign pc_upper = inst.pc[VA_W-1:OFFSET_W];
  assign direct_target[OFFSET_W-1:0] = offset_low[OFFSET_W-1:0];
  assign direct_target[VA_W-1:OFFSET_W] = (VA_W - OFFSET_W)'(step_by_one(
      VA_W'(pc_upper),
      offset_low[OFFSET_W] && !offset[OFFSET_W-1],
      !offset_low[OFFSET_W] && offset[OFFSET_W-1]
  ));

  // ---------------------------------------------------------------------------
  // AUIPC SUM
  // ---------------------------------------------------------------------------
  logic [UPPER_IMM_HI-UPPER_IMM_LO-1:0] upper_imm;
  logic [UPPER_IMM_HI-UPPER_IMM_LO:0] auipc_mid;
  logic [VA_W-1:UPPER_IMM_HI] auipc_top;

  assign upper_imm = inst.bits[UPPER_IMM_HI-1:UPPER_IMM_LO];
  assign auipc_mid = {1'b0, inst.pc[UPPER_IMM_HI-1:UPPER_IMM_LO]} + {1'b0, upper_imm};
  assign auipc_top = inst.pc[VA_W-1:UPPER_IMM_HI];
  assign pc_imm_sum[UPPER_IMM_LO-1:0] = inst.pc[UPPER_IMM_LO-1:0];
  assign pc_imm_sum[UPPER_IMM_HI-1:UPPER_IMM_LO] = auipc_mid[UPPER_IMM_HI-UPPER_IMM_LO-1:0];
  assign pc_imm_sum[VA_W-1:UPPER_IMM_HI] = (VA_W - UPPER_IMM_HI)'(step_by_one(
      VA_W'(auipc_top),
      auipc_mid[UPPER_IMM_HI-UPPER_IMM_LO] && !upper_imm[UPPER_IMM_HI-UPPER_IMM_LO-1],
      !auipc_mid[UPPER_IMM_HI-UPPER_IMM_LO] && upper_imm[UPPER_IMM_HI-UPPER_IMM_LO-1]
  ));

  // ---------------------------------------------------------------------------
  // MICRO-OP
  // ---------------------------------------------------------------------------
  logic decoded;

  assign decoded = legal && !(inst.rvc && rvc_illegal);

  always_comb begin
    uop = '0;
    uop.pc = inst.pc;
    uop.ftq_ptr = inst.ptr;
    uop.ftq_off = inst.off;
    uop.len = len;
    uop.rvc = inst.rvc;
    uop.fuse = FUSE_NONE;
    uop.op2 = OP_ILLEGAL;
    uop.pred_npc = next_pc;
    uop.exc_cause = EXC_NONE;

    if (inst.exc_valid) begin
      // A fetch fault has no instruction, so it is not marked compressed.
      uop.rvc = 1'b0;
      uop.op = OP_ILLEGAL;
      uop.exc_valid = 1'b1;
      uop.exc_cause = inst.exc_cause;
      uop.tval = inst.tval;
    end else if (!decoded) begin
      uop.op = OP_ILLEGAL;
      uop.instr = raw;
      uop.exc_valid = 1'b1;
      uop.exc_cause = EXC_ILLEGAL;
      uop.tval = XLEN'(raw);
    end else begin
      uop.op = op;
      uop.instr = raw;
      uop.imm = imm;
      uop.cfi = cfi;
      uop.target = is_branch || is_jal ? direct_target : '0;
      uop.pred_taken = inst.pred_taken;
      uop.pred_npc = inst.pred_taken ? inst.pred_npc : next_pc;
      uop.rm = has_rm ? funct3 : 3'b000;
      uop.aq = has_aqrl && word[26];
      uop.rl = has_aqrl && word[25];

      if (rd_file != RF_NONE && !(rd_file == RF_INT && rd_idx == REG_ZERO)) begin
        uop.rd = '{valid: 1'b1, fp: rd_file == RF_FP, idx: rd_idx};
      end
      if (rs1_file != RF_NONE) begin
        uop.rs1 = '{valid: 1'b1, fp: rs1_file == RF_FP, idx: rs1_idx};
      end
      if (rs2_file != RF_NONE) begin
        uop.rs2 = '{valid: 1'b1, fp: rs2_file == RF_FP, idx: rs2_idx};
      end
      if (rs3_file != RF_NONE) begin
        uop.rs3 = '{valid: 1'b1, fp: 1'b1, idx: rs3_idx};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // An exception micro-op carries no operation, registers or immediate
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid && uop.exc_valid |-> uop.op == OP_ILLEGAL && uop.rd == '0 && uop.rs1 == '0
                   && uop.rs2 == '0 && uop.rs3 == '0 && uop.imm == '0 && uop.cfi == CFI_NONE
                   && !uop.pred_taken);

  // A decoded micro-op names an operation and no exception
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid && !uop.exc_valid |-> uop.op != OP_ILLEGAL && uop.exc_cause == EXC_NONE);

  // The integer x0 is never a destination
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid && uop.rd.valid && !uop.rd.fp |-> uop.rd.idx != REG_ZERO);

  // Lengths follow the compressed flag
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid |-> uop.len == (inst.rvc ? LEN_W'(2) : LEN_W'(4)));

  // The split adders agree with a plain sum of the decoded immediate
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid && !uop.exc_valid && (is_branch || is_jal)
                   |-> uop.target == inst.pc + imm[VA_W-1:0]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid && !uop.exc_valid && uop.op == OP_AUIPC
                   |-> pc_imm_sum == inst.pc + imm[VA_W-1:0]);

  // Only the low half of a compressed instruction is kept
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid && inst.rvc |-> uop.instr[INSTR_W-1:PARCEL_W] == '0);
`endif

endmodule
