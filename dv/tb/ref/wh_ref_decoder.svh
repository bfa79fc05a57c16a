// Reference decode of one RV64GC instruction into the expected micro-op.
class wh_ref_decoder;

  typedef enum logic [4:0] {
    FMT_NONE,
    FMT_R,
    FMT_I,
    FMT_SHIFT,
    FMT_S,
    FMT_B,
    FMT_U,
    FMT_J,
    FMT_FENCE,
    FMT_CSR,
    FMT_CSRI,
    FMT_SFENCE,
    FMT_LR,
    FMT_AMO,
    FMT_FLOAD,
    FMT_FSTORE,
    FMT_R4,
    FMT_FR,
    FMT_FR1,
    FMT_FCMP,
    FMT_F2X,
    FMT_X2F
  } format_e;

  typedef struct packed {
    logic [31:0] mask;
    logic [31:0] match;
    wh_op_e op;
    format_e format;
    logic rounding;  // instr[14:12] is a rounding mode
  } entry_t;

  // MASKS
  localparam logic [31:0] M_OPCODE = 32'h0000_007f;
  localparam logic [31:0] M_FUNCT3 = 32'h0000_707f;
  localparam logic [31:0] M_FUNCT7 = 32'hfe00_707f;
  localparam logic [31:0] M_FUNCT6 = 32'hfc00_707f;
  localparam logic [31:0] M_AMO = 32'hf800_707f;
  localparam logic [31:0] M_LR = 32'hf9f0_707f;
  localparam logic [31:0] M_FMA = 32'h0600_007f;
  localparam logic [31:0] M_FP_RM = 32'hfe00_007f;
  localparam logic [31:0] M_FP_RS2_RM = 32'hfff0_007f;
  localparam logic [31:0] M_FP_RS2 = 32'hfff0_707f;
  localparam logic [31:0] M_ALL = 32'hffff_ffff;

  // MAJOR OPCODES
  localparam logic [6:0] OPC_LOAD = 7'h03;
  localparam logic [6:0] OPC_LOAD_FP = 7'h07;
  localparam logic [6:0] OPC_MISC_MEM = 7'h0f;
  localparam logic [6:0] OPC_OP_IMM = 7'h13;
  localparam logic [6:0] OPC_AUIPC = 7'h17;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'h1b;
  localparam logic [6:0] OPC_STORE = 7'h23;
  localparam logic [6:0] OPC_STORE_FP = 7'h27;
  localparam logic [6:0] OPC_AMO = 7'h2f;
  localparam logic [6:0] OPC_OP = 7'h33;
  localparam logic [6:0] OPC_LUI = 7'h37;
  localparam logic [6:0] OPC_OP_32 = 7'h3b;
  localparam logic [6:0] OPC_MADD = 7'h43;
  localparam logic [6:0] OPC_MSUB = 7'h47;
  localparam logic [6:0] OPC_NMSUB = 7'h4b;
  localparam logic [6:0] OPC_NMADD = 7'h4f;
  localparam logic [6:0] OPC_OP_FP = 7'h53;
  localparam logic [6:0] OPC_BRANCH = 7'h63;
  localparam logic [6:0] OPC_JALR = 7'h67;
  localparam logic [6:0] OPC_JAL = 7'h6f;
  localparam logic [6:0] OPC_SYSTEM = 7'h73;

  entry_t entries[$];

  function new();
    build_table();
  endfunction

  // ---------------------------------------------------------------------------
  // ENCODING TABLE
  // ---------------------------------------------------------------------------
  static function logic [31:0] fields(logic [6:0] funct7, logic [4:0] rs2, logic [2:0] funct3,
                                      logic [6:0] opcode);
    return {funct7, rs2, 5'd0, funct3, 5'd0, opcode};
  endfunction

  function void add(logic [31:0] mask, logic [31:0] match, wh_op_e op, format_e format,
                    logic rounding = 1'b0);
    entry_t entry;
    entry.mask = mask;
    entry.match = match;
    entry.op = op;
    entry.format = format;
    entry.rounding = rounding;
    entries.push_back(entry);
  endfunction

  function void add_funct3(logic [6:0] opcode, logic [2:0] funct3, wh_op_e op, format_e format);
    add(M_FUNCT3, fields(7'd0, 5'd0, funct3, opcode), op, format);
  endfunction

  function void add_funct7(logic [6:0] opcode, logic [6:0] funct7, logic [2:0] funct3, wh_op_e op,
                           format_e format);
    add(M_FUNCT7, fields(funct7, 5'd0, funct3, opcode), op, format);
  endfunction

  function void add_amo(logic [4:0] funct5, wh_op_e op_w, wh_op_e op_d);
    logic [31:0] mask;
    format_e format;
    mask   = (funct5 == 5'b00010) ? M_LR : M_AMO;
    format = (funct5 == 5'b00010) ? FMT_LR : FMT_AMO;
    add(mask, fields({funct5, 2'b00}, 5'd0, 3'd2, OPC_AMO), op_w, format);
    add(mask, fields({funct5, 2'b00}, 5'd0, 3'd3, OPC_AMO), op_d, format);
  endfunction

  // One FP operation in both precisions; fmt is instr[26:25].
  function void add_fp(logic [31:0] mask, logic [4:0] funct5, logic [4:0] rs2, logic [2:0] funct3,
                       wh_op_e op_s, wh_op_e op_d, format_e format, logic rounding);
    add(mask, fields({funct5, 2'b00}, rs2, funct3, OPC_OP_FP), op_s, format, rounding);
    add(mask, fields({funct5, 2'b01}, rs2, funct3, OPC_OP_FP), op_d, format, rounding);
  endfunction

  function void build_table();
    // RV64I
    add(M_OPCODE, fields(7'd0, 5'd0, 3'd0, OPC_LUI), OP_LUI, FMT_U);
    add(M_OPCODE, fields(7'd0, 5'd0, 3'd0, OPC_AUIPC), OP_AUIPC, FMT_U);
    add(M_OPCODE, fields(7'd0, 5'd0, 3'd0, OPC_JAL), OP_JAL, FMT_J);
    add_funct3(OPC_JALR, 3'd0, OP_JALR, FMT_I);
    add_funct3(OPC_BRANCH, 3'd0, OP_BEQ, FMT_B);
    add_funct3(OPC_BRANCH, 3'd1, OP_BNE, FMT_B);
    add_funct3(OPC_BRANCH, 3'd4, OP_BLT, FMT_B);
    add_funct3(OPC_BRANCH, 3'd5, OP_BGE, FMT_B);
    add_funct3(OPC_BRANCH, 3'd6, OP_BLTU, FMT_B);
    add_funct3(OPC_BRANCH, 3'd7, OP_BGEU, FMT_B);
    add_funct3(OPC_LOAD, 3'd0, OP_LB, FMT_I);
    add_funct3(OPC_LOAD, 3'd1, OP_LH, FMT_I);
    add_funct3(OPC_LOAD, 3'd2, OP_LW, FMT_I);
    add_funct3(OPC_LOAD, 3'd3, OP_LD, FMT_I);
    add_funct3(OPC_LOAD, 3'd4, OP_LBU, FMT_I);
    add_funct3(OPC_LOAD, 3'd5, OP_LHU, FMT_I);
    add_funct3(OPC_LOAD, 3'd6, OP_LWU, FMT_I);
    add_funct3(OPC_STORE, 3'd0, OP_SB, FMT_S);
    add_funct3(OPC_STORE, 3'd1, OP_SH, FMT_S);
    add_funct3(OPC_STORE, 3'd2, OP_SW, FMT_S);
    add_funct3(OPC_STORE, 3'd3, OP_SD, FMT_S);
    add_funct3(OPC_OP_IMM, 3'd0, OP_ADDI, FMT_I);
    add_funct3(OPC_OP_IMM, 3'd2, OP_SLTI, FMT_I);
    add_funct3(OPC_OP_IMM, 3'd3, OP_SLTIU, FMT_I);
    add_funct3(OPC_OP_IMM, 3'd4, OP_XORI, FMT_I);
    add_funct3(OPC_OP_IMM, 3'd6, OP_ORI, FMT_I);
    add_funct3(OPC_OP_IMM, 3'd7, OP_ANDI, FMT_I);
    add(M_FUNCT6, fields(7'h00, 5'd0, 3'd1, OPC_OP_IMM), OP_SLLI, FMT_SHIFT);
    add(M_FUNCT6, fields(7'h00, 5'd0, 3'd5, OPC_OP_IMM), OP_SRLI, FMT_SHIFT);
    add(M_FUNCT6, fields(7'h20, 5'd0, 3'd5, OPC_OP_IMM), OP_SRAI, FMT_SHIFT);
    add_funct7(OPC_OP, 7'h00, 3'd0, OP_ADD, FMT_R);
    add_funct7(OPC_OP, 7'h20, 3'd0, OP_SUB, FMT_R);
    add_funct7(OPC_OP, 7'h00, 3'd1, OP_SLL, FMT_R);
    add_funct7(OPC_OP, 7'h00, 3'd2, OP_SLT, FMT_R);
    add_funct7(OPC_OP, 7'h00, 3'd3, OP_SLTU, FMT_R);
    add_funct7(OPC_OP, 7'h00, 3'd4, OP_XOR, FMT_R);
    add_funct7(OPC_OP, 7'h00, 3'd5, OP_SRL, FMT_R);
    add_funct7(OPC_OP, 7'h20, 3'd5, OP_SRA, FMT_R);
    add_funct7(OPC_OP, 7'h00, 3'd6, OP_OR, FMT_R);
    add_funct7(OPC_OP, 7'h00, 3'd7, OP_AND, FMT_R);
    add_funct3(OPC_OP_IMM_32, 3'd0, OP_ADDIW, FMT_I);
    add_funct7(OPC_OP_IMM_32, 7'h00, 3'd1, OP_SLLIW, FMT_SHIFT);
    add_funct7(OPC_OP_IMM_32, 7'h00, 3'd5, OP_SRLIW, FMT_SHIFT);
    add_funct7(OPC_OP_IMM_32, 7'h20, 3'd5, OP_SRAIW, FMT_SHIFT);
    add_funct7(OPC_OP_32, 7'h00, 3'd0, OP_ADDW, FMT_R);
    add_funct7(OPC_OP_32, 7'h20, 3'd0, OP_SUBW, FMT_R);
    add_funct7(OPC_OP_32, 7'h00, 3'd1, OP_SLLW, FMT_R);
    add_funct7(OPC_OP_32, 7'h00, 3'd5, OP_SRLW, FMT_R);
    add_funct7(OPC_OP_32, 7'h20, 3'd5, OP_SRAW, FMT_R);
    add_funct3(OPC_MISC_MEM, 3'd0, OP_FENCE, FMT_FENCE);
    add(M_ALL, 32'h0000_0073, OP_ECALL, FMT_NONE);
    add(M_ALL, 32'h0010_0073, OP_EBREAK, FMT_NONE);

    // Zifencei, privileged
    add_funct3(OPC_MISC_MEM, 3'd1, OP_FENCE_I, FMT_NONE);
    add(M_ALL, 32'h3020_0073, OP_MRET, FMT_NONE);
    add(M_ALL, 32'h1020_0073, OP_SRET, FMT_NONE);
    add(M_ALL, 32'h1050_0073, OP_WFI, FMT_NONE);
    add(32'hfe00_7fff, 32'h1200_0073, OP_SFENCE_VMA, FMT_SFENCE);

    // Zicsr
    add_funct3(OPC_SYSTEM, 3'd1, OP_CSRRW, FMT_CSR);
    add_funct3(OPC_SYSTEM, 3'd2, OP_CSRRS, FMT_CSR);
    add_funct3(OPC_SYSTEM, 3'd3, OP_CSRRC, FMT_CSR);
    add_funct3(OPC_SYSTEM, 3'd5, OP_CSRRWI, FMT_CSRI);
    add_funct3(OPC_SYSTEM, 3'd6, OP_CSRRSI, FMT_CSRI);
    add_funct3(OPC_SYSTEM, 3'd7, OP_CSRRCI, FMT_CSRI);

    // M
    add_funct7(OPC_OP, 7'h01, 3'd0, OP_MUL, FMT_R);
    add_funct7(OPC_OP, 7'h01, 3'd1, OP_MULH, FMT_R);
    add_funct7(OPC_OP, 7'h01, 3'd2, OP_MULHSU, FMT_R);
    add_funct7(OPC_OP, 7'h01, 3'd3, OP_MULHU, FMT_R);
    add_funct7(OPC_OP, 7'h01, 3'd4, OP_DIV, FMT_R);
    add_funct7(OPC_OP, 7'h01, 3'd5, OP_DIVU, FMT_R);
    add_funct7(OPC_OP, 7'h01, 3'd6, OP_REM, FMT_R);
    add_funct7(OPC_OP, 7'h01, 3'd7, OP_REMU, FMT_R);
    add_funct7(OPC_OP_32, 7'h01, 3'd0, OP_MULW, FMT_R);
    add_funct7(OPC_OP_32, 7'h01, 3'd4, OP_DIVW, FMT_R);
    add_funct7(OPC_OP_32, 7'h01, 3'd5, OP_DIVUW, FMT_R);
    add_funct7(OPC_OP_32, 7'h01, 3'd6, OP_REMW, FMT_R);
    add_funct7(OPC_OP_32, 7'h01, 3'd7, OP_REMUW, FMT_R);

    // A
    add_amo(5'b00010, OP_LR_W, OP_LR_D);
    add_amo(5'b00011, OP_SC_W, OP_SC_D);
    add_amo(5'b00001, OP_AMOSWAP_W, OP_AMOSWAP_D);
    add_amo(5'b00000, OP_AMOADD_W, OP_AMOADD_D);
    add_amo(5'b00100, OP_AMOXOR_W, OP_AMOXOR_D);
    add_amo(5'b01100, OP_AMOAND_W, OP_AMOAND_D);
    add_amo(5'b01000, OP_AMOOR_W, OP_AMOOR_D);
    add_amo(5'b10000, OP_AMOMIN_W, OP_AMOMIN_D);
    add_amo(5'b10100, OP_AMOMAX_W, OP_AMOMAX_D);
    add_amo(5'b11000, OP_AMOMINU_W, OP_AMOMINU_D);
    add_amo(5'b11100, OP_AMOMAXU_W, OP_AMOMAXU_D);

    // F and D loads, stores, fused multiply-add
    add_funct3(OPC_LOAD_FP, 3'd2, OP_FLW, FMT_FLOAD);
    add_funct3(OPC_LOAD_FP, 3'd3, OP_FLD, FMT_FLOAD);
    add_funct3(OPC_STORE_FP, 3'd2, OP_FSW, FMT_FSTORE);
    add_funct3(OPC_STORE_FP, 3'd3, OP_FSD, FMT_FSTORE);
    add(M_FMA, {5'd0, 2'b00, 18'd0, OPC_MADD}, OP_FMADD_S, FMT_R4, 1'b1);
    add(M_FMA, {5'd0, 2'b00, 18'd0, OPC_MSUB}, OP_FMSUB_S, FMT_R4, 1'b1);
    add(M_FMA, {5'd0, 2'b00, 18'd0, OPC_NMSUB}, OP_FNMSUB_S, FMT_R4, 1'b1);
    add(M_FMA, {5'd0, 2'b00, 18'd0, OPC_NMADD}, OP_FNMADD_S, FMT_R4, 1'b1);
    add(M_FMA, {5'd0, 2'b01, 18'd0, OPC_MADD}, OP_FMADD_D, FMT_R4, 1'b1);
    add(M_FMA, {5'd0, 2'b01, 18'd0, OPC_MSUB}, OP_FMSUB_D, FMT_R4, 1'b1);
    add(M_FMA, {5'd0, 2'b01, 18'd0, OPC_NMSUB}, OP_FNMSUB_D, FMT_R4, 1'b1);
    add(M_FMA, {5'd0, 2'b01, 18'd0, OPC_NMADD}, OP_FNMADD_D, FMT_R4, 1'b1);

    // F and D arithmetic
    add_fp(M_FP_RM, 5'b00000, 5'd0, 3'd0, OP_FADD_S, OP_FADD_D, FMT_FR, 1'b1);
    add_fp(M_FP_RM, 5'b00001, 5'd0, 3'd0, OP_FSUB_S, OP_FSUB_D, FMT_FR, 1'b1);
    add_fp(M_FP_RM, 5'b00010, 5'd0, 3'd0, OP_FMUL_S, OP_FMUL_D, FMT_FR, 1'b1);
    add_fp(M_FP_RM, 5'b00011, 5'd0, 3'd0, OP_FDIV_S, OP_FDIV_D, FMT_FR, 1'b1);
    add_fp(M_FP_RS2_RM, 5'b01011, 5'd0, 3'd0, OP_FSQRT_S, OP_FSQRT_D, FMT_FR1, 1'b1);
    add_fp(M_FUNCT7, 5'b00100, 5'd0, 3'd0, OP_FSGNJ_S, OP_FSGNJ_D, FMT_FR, 1'b0);
    add_fp(M_FUNCT7, 5'b00100, 5'd0, 3'd1, OP_FSGNJN_S, OP_FSGNJN_D, FMT_FR, 1'b0);
    add_fp(M_FUNCT7, 5'b00100, 5'd0, 3'd2, OP_FSGNJX_S, OP_FSGNJX_D, FMT_FR, 1'b0);
    add_fp(M_FUNCT7, 5'b00101, 5'd0, 3'd0, OP_FMIN_S, OP_FMIN_D, FMT_FR, 1'b0);
    add_fp(M_FUNCT7, 5'b00101, 5'd0, 3'd1, OP_FMAX_S, OP_FMAX_D, FMT_FR, 1'b0);
    add_fp(M_FUNCT7, 5'b10100, 5'd0, 3'd2, OP_FEQ_S, OP_FEQ_D, FMT_FCMP, 1'b0);
    add_fp(M_FUNCT7, 5'b10100, 5'd0, 3'd1, OP_FLT_S, OP_FLT_D, FMT_FCMP, 1'b0);
    add_fp(M_FUNCT7, 5'b10100, 5'd0, 3'd0, OP_FLE_S, OP_FLE_D, FMT_FCMP, 1'b0);
    add_fp(M_FP_RS2, 5'b11100, 5'd0, 3'd1, OP_FCLASS_S, OP_FCLASS_D, FMT_F2X, 1'b0);
    add_fp(M_FP_RS2, 5'b11100, 5'd0, 3'd0, OP_FMV_X_W, OP_FMV_X_D, FMT_F2X, 1'b0);
    add_fp(M_FP_RS2, 5'b11110, 5'd0, 3'd0, OP_FMV_W_X, OP_FMV_D_X, FMT_X2F, 1'b0);

    // Conversions
    add(M_FP_RS2_RM, fields(7'h20, 5'd1, 3'd0, OPC_OP_FP), OP_FCVT_S_D, FMT_FR1, 1'b1);
    add(M_FP_RS2_RM, fields(7'h21, 5'd0, 3'd0, OPC_OP_FP), OP_FCVT_D_S, FMT_FR1, 1'b1);
    add_fp(M_FP_RS2_RM, 5'b11000, 5'd0, 3'd0, OP_FCVT_W_S, OP_FCVT_W_D, FMT_F2X, 1'b1);
    add_fp(M_FP_RS2_RM, 5'b11000, 5'd1, 3'd0, OP_FCVT_WU_S, OP_FCVT_WU_D, FMT_F2X, 1'b1);
    add_fp(M_FP_RS2_RM, 5'b11000, 5'd2, 3'd0, OP_FCVT_L_S, OP_FCVT_L_D, FMT_F2X, 1'b1);
    add_fp(M_FP_RS2_RM, 5'b11000, 5'd3, 3'd0, OP_FCVT_LU_S, OP_FCVT_LU_D, FMT_F2X, 1'b1);
    add_fp(M_FP_RS2_RM, 5'b11010, 5'd0, 3'd0, OP_FCVT_S_W, OP_FCVT_D_W, FMT_X2F, 1'b1);
    add_fp(M_FP_RS2_RM, 5'b11010, 5'd1, 3'd0, OP_FCVT_S_WU, OP_FCVT_D_WU, FMT_X2F, 1'b1);
    add_fp(M_FP_RS2_RM, 5'b11010, 5'd2, 3'd0, OP_FCVT_S_L, OP_FCVT_D_L, FMT_X2F, 1'b1);
    add_fp(M_FP_RS2_RM, 5'b11010, 5'd3, 3'd0, OP_FCVT_S_LU, OP_FCVT_D_LU, FMT_X2F, 1'b1);
  endfunction

  // ---------------------------------------------------------------------------
  // FULL-SIZE ENCODERS FOR THE COMPRESSED EXPANSION
  // ---------------------------------------------------------------------------
  static function logic [31:0] enc_r(logic [6:0] funct7, logic [4:0] rs2, logic [4:0] rs1,
                                     logic [2:0] funct3, logic [4:0] rd, logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  static function logic [31:0] enc_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] funct3,
                                     logic [4:0] rd, logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  static function logic [31:0] enc_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                     logic [2:0] funct3, logic [6:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  static function logic [31:0] enc_b(logic [12:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                     logic [2:0] funct3);
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  static function logic [31:0] enc_j(logic [20:0] imm, logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OPC_JAL};
  endfunction

  // ---------------------------------------------------------------------------
  // COMPRESSED EXPANSION
  // ---------------------------------------------------------------------------
  // Returns 0 for a reserved or undefined parcel.
  static function bit expand(logic [15:0] c, output logic [31:0] full);
    logic [ 4:0] rd;
    logic [ 4:0] rs2;
    logic [ 4:0] rd_p;  // x8..x15 forms
    logic [ 4:0] rs1_p;
    logic [ 4:0] rs2_p;
    logic [11:0] imm6;  // sign-extended 6-bit immediate
    logic [ 5:0] shamt;
    logic [11:0] uimm;
    logic [17:0] lui_imm;
    logic [ 9:0] sp_imm;
    logic [11:0] jump_imm;
    logic [ 8:0] branch_imm;
    rd = c[11:7];
    rs2 = c[6:2];
    rd_p = {2'b01, c[4:2]};
    rs1_p = {2'b01, c[9:7]};
    rs2_p = {2'b01, c[4:2]};
    imm6 = {{6{c[12]}}, c[12], c[6:2]};
    shamt = {c[12], c[6:2]};
    full = 32'd0;
    uimm = 12'd0;
    case (c[1:0])
      // QUADRANT 0
      2'b00: begin
        case (c[15:13])
          3'b000: begin  // C.ADDI4SPN
            uimm = {2'b00, c[10:7], c[12:11], c[5], c[6], 2'b00};
            if (uimm == 12'd0) return 0;
            full = enc_i(uimm, 5'd2, 3'd0, rd_p, OPC_OP_IMM);
          end
          3'b001: begin  // C.FLD
            uimm = {4'd0, c[6:5], c[12:10], 3'b000};
            full = enc_i(uimm, rs1_p, 3'd3, rd_p, OPC_LOAD_FP);
          end
          3'b010: begin  // C.LW
            uimm = {5'd0, c[5], c[12:10], c[6], 2'b00};
            full = enc_i(uimm, rs1_p, 3'd2, rd_p, OPC_LOAD);
          end
          3'b011: begin  // C.LD
            uimm = {4'd0, c[6:5], c[12:10], 3'b000};
            full = enc_i(uimm, rs1_p, 3'd3, rd_p, OPC_LOAD);
          end
          3'b101: begin  // C.FSD
            uimm = {4'd0, c[6:5], c[12:10], 3'b000};
            full = enc_s(uimm, rs2_p, rs1_p, 3'd3, OPC_STORE_FP);
          end
          3'b110: begin  // C.SW
            uimm = {5'd0, c[5], c[12:10], c[6], 2'b00};
            full = enc_s(uimm, rs2_p, rs1_p, 3'd2, OPC_STORE);
          end
          3'b111: begin  // C.SD
            uimm = {4'd0, c[6:5], c[12:10], 3'b000};
            full = enc_s(uimm, rs2_p, rs1_p, 3'd3, OPC_STORE);
          end
          default: return 0;
        endcase
      end

      // QUADRANT 1
      2'b01: begin
        case (c[15:13])
          3'b000: full = enc_i(imm6, rd, 3'd0, rd, OPC_OP_IMM);  // C.ADDI, C.NOP
          3'b001: begin  // C.ADDIW
            if (rd == 5'd0) return 0;
            full = enc_i(imm6, rd, 3'd0, rd, OPC_OP_IMM_32);
          end
          3'b010: full = enc_i(imm6, 5'd0, 3'd0, rd, OPC_OP_IMM);  // C.LI
          3'b011: begin
            if (rd == 5'd2) begin  // C.ADDI16SP
              sp_imm = {c[12], c[4:3], c[5], c[2], c[6], 4'b0000};
              if (sp_imm == 10'd0) return 0;
              full = enc_i({{2{sp_imm[9]}}, sp_imm}, 5'd2, 3'd0, 5'd2, OPC_OP_IMM);
            end else begin  // C.OPC_LUI
              lui_imm = {c[12], c[6:2], 12'd0};
              if (lui_imm == 18'd0) return 0;
              full = {{14{lui_imm[17]}}, lui_imm[17:12], rd, OPC_LUI};
            end
          end
          3'b100: begin
            case (c[11:10])
              2'b00: full = enc_i({6'b000000, shamt}, rs1_p, 3'd5, rs1_p, OPC_OP_IMM);  // C.SRLI
              2'b01: full = enc_i({6'b010000, shamt}, rs1_p, 3'd5, rs1_p, OPC_OP_IMM);  // C.SRAI
              2'b10: full = enc_i(imm6, rs1_p, 3'd7, rs1_p, OPC_OP_IMM);  // C.ANDI
              default: begin
                case ({
                  c[12], c[6:5]
                })
                  3'b000:  full = enc_r(7'h20, rs2_p, rs1_p, 3'd0, rs1_p, OPC_OP);  // C.SUB
                  3'b001:  full = enc_r(7'h00, rs2_p, rs1_p, 3'd4, rs1_p, OPC_OP);  // C.XOR
                  3'b010:  full = enc_r(7'h00, rs2_p, rs1_p, 3'd6, rs1_p, OPC_OP);  // C.OR
                  3'b011:  full = enc_r(7'h00, rs2_p, rs1_p, 3'd7, rs1_p, OPC_OP);  // C.AND
                  3'b100:  full = enc_r(7'h20, rs2_p, rs1_p, 3'd0, rs1_p, OPC_OP_32);  // C.SUBW
                  3'b101:  full = enc_r(7'h00, rs2_p, rs1_p, 3'd0, rs1_p, OPC_OP_32);  // C.ADDW
                  default: return 0;
                endcase
              end
            endcase
          end
          3'b101: begin  // C.J
            jump_imm = {c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
            full = enc_j({{9{jump_imm[11]}}, jump_imm}, 5'd0);
          end
          default: begin  // C.BEQZ, C.BNEZ
            branch_imm = {c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0};
            full = enc_b({{4{branch_imm[8]}}, branch_imm}, 5'd0, rs1_p, {2'b00, c[13]});
          end
        endcase
      end

      // QUADRANT 2
      2'b10: begin
        case (c[15:13])
          3'b000: full = enc_i({6'b000000, shamt}, rd, 3'd1, rd, OPC_OP_IMM);  // C.SLLI
          3'b001: begin  // C.FLDSP
            uimm = {3'd0, c[4:2], c[12], c[6:5], 3'b000};
            full = enc_i(uimm, 5'd2, 3'd3, rd, OPC_LOAD_FP);
          end
          3'b010: begin  // C.LWSP
            if (rd == 5'd0) return 0;
            uimm = {4'd0, c[3:2], c[12], c[6:4], 2'b00};
            full = enc_i(uimm, 5'd2, 3'd2, rd, OPC_LOAD);
          end
          3'b011: begin  // C.LDSP
            if (rd == 5'd0) return 0;
            uimm = {3'd0, c[4:2], c[12], c[6:5], 3'b000};
            full = enc_i(uimm, 5'd2, 3'd3, rd, OPC_LOAD);
          end
          3'b100: begin
            if (!c[12]) begin
              if (rs2 == 5'd0) begin  // C.JR
                if (rd == 5'd0) return 0;
                full = enc_i(12'd0, rd, 3'd0, 5'd0, OPC_JALR);
              end else begin  // C.MV
                full = enc_r(7'h00, rs2, 5'd0, 3'd0, rd, OPC_OP);
              end
            end else begin
              if (rs2 == 5'd0 && rd == 5'd0) full = 32'h0010_0073;  // C.EBREAK
              else if (rs2 == 5'd0) full = enc_i(12'd0, rd, 3'd0, 5'd1, OPC_JALR);  // C.OPC_JALR
              else full = enc_r(7'h00, rs2, rd, 3'd0, rd, OPC_OP);  // C.ADD
            end
          end
          3'b101: begin  // C.FSDSP
            uimm = {3'd0, c[9:7], c[12:10], 3'b000};
            full = enc_s(uimm, rs2, 5'd2, 3'd3, OPC_STORE_FP);
          end
          3'b110: begin  // C.SWSP
            uimm = {4'd0, c[8:7], c[12:9], 2'b00};
            full = enc_s(uimm, rs2, 5'd2, 3'd2, OPC_STORE);
          end
          default: begin  // C.SDSP
            uimm = {3'd0, c[9:7], c[12:10], 3'b000};
            full = enc_s(uimm, rs2, 5'd2, 3'd3, OPC_STORE);
          end
        endcase
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // OPERAND HELPERS
  // ---------------------------------------------------------------------------
  static function wh_reg_t int_source(logic [4:0] idx);
    wh_reg_t r;
    r.valid = 1'b1;
    r.fp = 1'b0;
    r.idx = idx;
    return r;
  endfunction

  static function wh_reg_t int_dest(logic [4:0] idx);
    wh_reg_t r;
    r = '0;
    if (idx != 5'd0) r = int_source(idx);
    return r;
  endfunction

  static function wh_reg_t fp_reg(logic [4:0] idx);
    wh_reg_t r;
    r.valid = 1'b1;
    r.fp = 1'b1;
    r.idx = idx;
    return r;
  endfunction

  static function logic is_link(logic [4:0] idx);
    return idx == 5'd1 || idx == 5'd5;
  endfunction

  static function wh_cfi_e jalr_kind(logic [4:0] rd, logic [4:0] rs1);
    if (is_link(rd) && is_link(rs1) && rd != rs1) return CFI_CORET;
    if (is_link(rd)) return CFI_ICALL;
    if (is_link(rs1)) return CFI_RET;
    return CFI_IND;
  endfunction

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  // Table index of a full-size encoding, or -1.
  function int lookup(logic [31:0] full);
    foreach (entries[i]) begin
      if ((full & entries[i].mask) == entries[i].match) return i;
    end
    return -1;
  endfunction

  // Expected micro-op for the instruction bits at pc, not predicted taken.
  // The FTQ fields are left zero: they depend on how fetch cut the blocks.
  function wh_uop_t decode(logic [31:0] bits, logic [VA_W-1:0] pc);
    wh_uop_t uop;
    logic [31:0] full;
    logic [XLEN-1:0] pc_wide;
    entry_t entry;
    int index;
    bit legal;

    uop = '0;
    uop.pc = pc;
    uop.op2 = OP_ILLEGAL;
    if (bits[1:0] != 2'b11) begin
      uop.rvc = 1'b1;
      uop.len = 4'd2;
      uop.instr = {16'd0, bits[15:0]};
      legal = expand(bits[15:0], full);
    end else begin
      uop.len = 4'd4;
      uop.instr = bits;
      full = bits;
      legal = 1'b1;
    end
    uop.pred_npc = pc + VA_W'(uop.len);

    index = legal ? lookup(full) : -1;
    if (index >= 0) begin
      entry = entries[index];
      if (entry.rounding && (full[14:12] == 3'd5 || full[14:12] == 3'd6)) index = -1;
    end
    if (index < 0) begin
      uop.exc_valid = 1'b1;
      uop.exc_cause = EXC_ILLEGAL;
      uop.tval = XLEN'(uop.instr);
      return uop;
    end

    uop.op = entry.op;
    if (entry.rounding) uop.rm = full[14:12];
    pc_wide = XLEN'(pc);
    case (entry.format)
      FMT_R: begin
        uop.rd  = int_dest(full[11:7]);
        uop.rs1 = int_source(full[19:15]);
        uop.rs2 = int_source(full[24:20]);
      end
      FMT_I: begin
        uop.rd  = int_dest(full[11:7]);
        uop.rs1 = int_source(full[19:15]);
        uop.imm = {{52{full[31]}}, full[31:20]};
      end
      FMT_SHIFT: begin
        uop.rd  = int_dest(full[11:7]);
        uop.rs1 = int_source(full[19:15]);
        uop.imm = XLEN'(full[25:20]);
      end
      FMT_S: begin
        uop.rs1 = int_source(full[19:15]);
        uop.rs2 = int_source(full[24:20]);
        uop.imm = {{52{full[31]}}, full[31:25], full[11:7]};
      end
      FMT_B: begin
        uop.rs1 = int_source(full[19:15]);
        uop.rs2 = int_source(full[24:20]);
        uop.imm = {{52{full[31]}}, full[7], full[30:25], full[11:8], 1'b0};
      end
      FMT_U: begin
        uop.rd  = int_dest(full[11:7]);
        uop.imm = {{32{full[31]}}, full[31:12], 12'd0};
      end
      FMT_J: begin
        uop.rd  = int_dest(full[11:7]);
        uop.imm = {{44{full[31]}}, full[19:12], full[20], full[30:21], 1'b0};
      end
      FMT_FENCE: uop.imm = XLEN'(full[31:20]);
      FMT_CSR: begin
        uop.rd  = int_dest(full[11:7]);
        uop.rs1 = int_source(full[19:15]);
        uop.imm = XLEN'(full[31:20]);
      end
      FMT_CSRI: begin
        uop.rd  = int_dest(full[11:7]);
        uop.imm = XLEN'({full[19:15], full[31:20]});
      end
      FMT_SFENCE: begin
        uop.rs1 = int_source(full[19:15]);
        uop.rs2 = int_source(full[24:20]);
      end
      FMT_LR, FMT_AMO: begin
        uop.rd  = int_dest(full[11:7]);
        uop.rs1 = int_source(full[19:15]);
        if (entry.format == FMT_AMO) uop.rs2 = int_source(full[24:20]);
        uop.aq = full[26];
        uop.rl = full[25];
      end
      FMT_FLOAD: begin
        uop.rd  = fp_reg(full[11:7]);
        uop.rs1 = int_source(full[19:15]);
        uop.imm = {{52{full[31]}}, full[31:20]};
      end
      FMT_FSTORE: begin
        uop.rs1 = int_source(full[19:15]);
        uop.rs2 = fp_reg(full[24:20]);
        uop.imm = {{52{full[31]}}, full[31:25], full[11:7]};
      end
      FMT_R4: begin
        uop.rd  = fp_reg(full[11:7]);
        uop.rs1 = fp_reg(full[19:15]);
        uop.rs2 = fp_reg(full[24:20]);
        uop.rs3 = fp_reg(full[31:27]);
      end
      FMT_FR: begin
        uop.rd  = fp_reg(full[11:7]);
        uop.rs1 = fp_reg(full[19:15]);
        uop.rs2 = fp_reg(full[24:20]);
      end
      FMT_FR1: begin
        uop.rd  = fp_reg(full[11:7]);
        uop.rs1 = fp_reg(full[19:15]);
      end
      FMT_FCMP: begin
        uop.rd  = int_dest(full[11:7]);
        uop.rs1 = fp_reg(full[19:15]);
        uop.rs2 = fp_reg(full[24:20]);
      end
      FMT_F2X: begin
        uop.rd  = int_dest(full[11:7]);
        uop.rs1 = fp_reg(full[19:15]);
      end
      FMT_X2F: begin
        uop.rd  = fp_reg(full[11:7]);
        uop.rs1 = int_source(full[19:15]);
      end
      default:   ;
    endcase

    // Control transfers
    case (entry.op)
      OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU: begin
        uop.cfi = CFI_BRANCH;
        uop.target = VA_W'(pc_wide + uop.imm);
      end
      OP_JAL: begin
        uop.cfi = is_link(full[11:7]) ? CFI_CALL : CFI_JUMP;
        uop.target = VA_W'(pc_wide + uop.imm);
      end
      OP_JALR: uop.cfi = jalr_kind(full[11:7], full[19:15]);
      default: uop.cfi = CFI_NONE;
    endcase
    return uop;
  endfunction

endclass
