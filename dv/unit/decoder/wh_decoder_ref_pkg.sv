// Reference decode of RV64GC from the opcode map of the ISA manual, for the decoder testbench.
package wh_decoder_ref_pkg;
  import wh_pkg::*;

  // ---------------------------------------------------------------------------
  // TABLE TYPES
  // ---------------------------------------------------------------------------
  typedef enum int {
    RK_NONE,
    RK_X,
    RK_F
  } ref_reg_kind_e;

  typedef enum int {
    IK_NONE,
    IK_I,
    IK_S,
    IK_B,
    IK_U,
    IK_J,
    IK_SHAMT,
    IK_CSR,
    IK_CSRI,
    IK_FENCE
  } ref_imm_kind_e;

  // One mnemonic of the 32-bit opcode map
  typedef struct {
    string name;
    logic [31:0] match;
    logic [31:0] mask;
    wh_op_e op;
    ref_reg_kind_e rd;
    ref_reg_kind_e rs1;
    ref_reg_kind_e rs2;
    ref_reg_kind_e rs3;
    ref_imm_kind_e imm;
    bit rm;
    bit amo;
  } ref_base_t;

  // Operand sources of a compressed form, as named in the manual's format tables
  typedef enum int {
    CR_NONE,
    CR_X0,
    CR_RA,
    CR_SP,
    CR_FULL_RD,     // bits 11:7
    CR_FULL_RS2,    // bits 6:2
    CR_PRIME_HIGH,  // rs1' and rd' of CB, CA, CL, CS: bits 9:7
    CR_PRIME_LOW    // rd' and rs2' of CIW, CL, CS, CA: bits 4:2
  } ref_creg_e;

  typedef enum int {
    CC_NONE,
    CC_NONZERO_IMM,
    CC_NONZERO_RD
  } ref_ccond_e;

  typedef struct {
    string name;
    logic [15:0] match;
    logic [15:0] mask;
    wh_op_e base;
    ref_creg_e rd;
    ref_creg_e rs1;
    ref_creg_e rs2;
    string imm;  // "insn_hi:insn_lo=imm bits|..." segments separated by ';'
    bit imm_signed;
    ref_ccond_e cond;
  } ref_rvc_t;

  ref_base_t base_table[$];
  ref_rvc_t rvc_table[$];

  // ---------------------------------------------------------------------------
  // MASKS OF THE OPCODE MAP
  // ---------------------------------------------------------------------------
  localparam logic [31:0] M_OPC = 32'h0000_007f;
  localparam logic [31:0] M_F3 = 32'h0000_707f;
  localparam logic [31:0] M_F7F3 = 32'hfe00_707f;
  localparam logic [31:0] M_F6F3 = 32'hfc00_707f;
  localparam logic [31:0] M_F5F3 = 32'hf800_707f;
  localparam logic [31:0] M_LR = 32'hf9f0_707f;
  localparam logic [31:0] M_F7 = 32'hfe00_007f;
  localparam logic [31:0] M_F7RS2 = 32'hfff0_007f;
  localparam logic [31:0] M_F7RS2F3 = 32'hfff0_707f;
  localparam logic [31:0] M_FMT = 32'h0600_007f;
  localparam logic [31:0] M_SFENCE = 32'hfe00_7fff;
  localparam logic [31:0] M_ALL = 32'hffff_ffff;

  function automatic logic [31:0] code(int funct7, int rs2, int funct3, int opcode);
    return (32'(funct7) << 25) | (32'(rs2) << 20) | (32'(funct3) << 12) | 32'(opcode);
  endfunction

  function automatic ref_reg_kind_e kind_of(byte c);
    if (c == "x") return RK_X;
    if (c == "f") return RK_F;
    return RK_NONE;
  endfunction

  // regs: four letters for rd, rs1, rs2, rs3 ('x' integer, 'f' FP, '-' none)
  function automatic void add(string name, logic [31:0] match, logic [31:0] mask, wh_op_e op,
                              string regs, ref_imm_kind_e imm, bit rm = 0, bit amo = 0);
    ref_base_t e;
    e.name = name;
    e.match = match;
    e.mask = mask;
    e.op = op;
    e.rd = kind_of(regs[0]);
    e.rs1 = kind_of(regs[1]);
    e.rs2 = kind_of(regs[2]);
    e.rs3 = kind_of(regs[3]);
    e.imm = imm;
    e.rm = rm;
    e.amo = amo;
    base_table.push_back(e);
  endfunction

  function automatic void addc(string name, logic [15:0] match, logic [15:0] mask, wh_op_e base,
                               ref_creg_e rd, ref_creg_e rs1, ref_creg_e rs2, string imm,
                               bit imm_signed, ref_ccond_e cond);
    ref_rvc_t e;
    e.name = name;
    e.match = match;
    e.mask = mask;
    e.base = base;
    e.rd = rd;
    e.rs1 = rs1;
    e.rs2 = rs2;
    e.imm = imm;
    e.imm_signed = imm_signed;
    e.cond = cond;
    rvc_table.push_back(e);
  endfunction

  // ---------------------------------------------------------------------------
  // OPCODE MAP
  // ---------------------------------------------------------------------------
  function automatic void build_tables();
    string w_names[11];
    int w_funct5[11];
    wh_op_e w_ops[11];
    wh_op_e d_ops[11];
    base_table.delete();
    rvc_table.delete();

    // RV64I
    add("lui", code(0, 0, 0, 'h37), M_OPC, OP_LUI, "x---", IK_U);
    add("auipc", code(0, 0, 0, 'h17), M_OPC, OP_AUIPC, "x---", IK_U);
    add("jal", code(0, 0, 0, 'h6f), M_OPC, OP_JAL, "x---", IK_J);
    add("jalr", code(0, 0, 0, 'h67), M_F3, OP_JALR, "xx--", IK_I);
    add("beq", code(0, 0, 0, 'h63), M_F3, OP_BEQ, "-xx-", IK_B);
    add("bne", code(0, 0, 1, 'h63), M_F3, OP_BNE, "-xx-", IK_B);
    add("blt", code(0, 0, 4, 'h63), M_F3, OP_BLT, "-xx-", IK_B);
    add("bge", code(0, 0, 5, 'h63), M_F3, OP_BGE, "-xx-", IK_B);
    add("bltu", code(0, 0, 6, 'h63), M_F3, OP_BLTU, "-xx-", IK_B);
    add("bgeu", code(0, 0, 7, 'h63), M_F3, OP_BGEU, "-xx-", IK_B);
    add("lb", code(0, 0, 0, 'h03), M_F3, OP_LB, "xx--", IK_I);
    add("lh", code(0, 0, 1, 'h03), M_F3, OP_LH, "xx--", IK_I);
    add("lw", code(0, 0, 2, 'h03), M_F3, OP_LW, "xx--", IK_I);
    add("ld", code(0, 0, 3, 'h03), M_F3, OP_LD, "xx--", IK_I);
    add("lbu", code(0, 0, 4, 'h03), M_F3, OP_LBU, "xx--", IK_I);
    add("lhu", code(0, 0, 5, 'h03), M_F3, OP_LHU, "xx--", IK_I);
    add("lwu", code(0, 0, 6, 'h03), M_F3, OP_LWU, "xx--", IK_I);
    add("sb", code(0, 0, 0, 'h23), M_F3, OP_SB, "-xx-", IK_S);
    add("sh", code(0, 0, 1, 'h23), M_F3, OP_SH, "-xx-", IK_S);
    add("sw", code(0, 0, 2, 'h23), M_F3, OP_SW, "-xx-", IK_S);
    add("sd", code(0, 0, 3, 'h23), M_F3, OP_SD, "-xx-", IK_S);
    add("addi", code(0, 0, 0, 'h13), M_F3, OP_ADDI, "xx--", IK_I);
    add("slti", code(0, 0, 2, 'h13), M_F3, OP_SLTI, "xx--", IK_I);
    add("sltiu", code(0, 0, 3, 'h13), M_F3, OP_SLTIU, "xx--", IK_I);
    add("xori", code(0, 0, 4, 'h13), M_F3, OP_XORI, "xx--", IK_I);
    add("ori", code(0, 0, 6, 'h13), M_F3, OP_ORI, "xx--", IK_I);
    add("andi", code(0, 0, 7, 'h13), M_F3, OP_ANDI, "xx--", IK_I);
    add("slli", code(0, 0, 1, 'h13), M_F6F3, OP_SLLI, "xx--", IK_SHAMT);
    add("srli", code(0, 0, 5, 'h13), M_F6F3, OP_SRLI, "xx--", IK_SHAMT);
    add("srai", code('h20, 0, 5, 'h13), M_F6F3, OP_SRAI, "xx--", IK_SHAMT);
    add("add", code(0, 0, 0, 'h33), M_F7F3, OP_ADD, "xxx-", IK_NONE);
    add("sub", code('h20, 0, 0, 'h33), M_F7F3, OP_SUB, "xxx-", IK_NONE);
    add("sll", code(0, 0, 1, 'h33), M_F7F3, OP_SLL, "xxx-", IK_NONE);
    add("slt", code(0, 0, 2, 'h33), M_F7F3, OP_SLT, "xxx-", IK_NONE);
    add("sltu", code(0, 0, 3, 'h33), M_F7F3, OP_SLTU, "xxx-", IK_NONE);
    add("xor", code(0, 0, 4, 'h33), M_F7F3, OP_XOR, "xxx-", IK_NONE);
    add("srl", code(0, 0, 5, 'h33), M_F7F3, OP_SRL, "xxx-", IK_NONE);
    add("sra", code('h20, 0, 5, 'h33), M_F7F3, OP_SRA, "xxx-", IK_NONE);
    add("or", code(0, 0, 6, 'h33), M_F7F3, OP_OR, "xxx-", IK_NONE);
    add("and", code(0, 0, 7, 'h33), M_F7F3, OP_AND, "xxx-", IK_NONE);
    add("addiw", code(0, 0, 0, 'h1b), M_F3, OP_ADDIW, "xx--", IK_I);
    add("slliw", code(0, 0, 1, 'h1b), M_F7F3, OP_SLLIW, "xx--", IK_SHAMT);
    add("srliw", code(0, 0, 5, 'h1b), M_F7F3, OP_SRLIW, "xx--", IK_SHAMT);
    add("sraiw", code('h20, 0, 5, 'h1b), M_F7F3, OP_SRAIW, "xx--", IK_SHAMT);
    add("addw", code(0, 0, 0, 'h3b), M_F7F3, OP_ADDW, "xxx-", IK_NONE);
    add("subw", code('h20, 0, 0, 'h3b), M_F7F3, OP_SUBW, "xxx-", IK_NONE);
    add("sllw", code(0, 0, 1, 'h3b), M_F7F3, OP_SLLW, "xxx-", IK_NONE);
    add("srlw", code(0, 0, 5, 'h3b), M_F7F3, OP_SRLW, "xxx-", IK_NONE);
    add("sraw", code('h20, 0, 5, 'h3b), M_F7F3, OP_SRAW, "xxx-", IK_NONE);
    add("fence", code(0, 0, 0, 'h0f), M_F3, OP_FENCE, "----", IK_FENCE);
    add("fence.i", code(0, 0, 1, 'h0f), M_F3, OP_FENCE_I, "----", IK_NONE);
    add("ecall", 32'h0000_0073, M_ALL, OP_ECALL, "----", IK_NONE);
    add("ebreak", 32'h0010_0073, M_ALL, OP_EBREAK, "----", IK_NONE);

    // Privileged
    add("mret", 32'h3020_0073, M_ALL, OP_MRET, "----", IK_NONE);
    add("sret", 32'h1020_0073, M_ALL, OP_SRET, "----", IK_NONE);
    add("wfi", 32'h1050_0073, M_ALL, OP_WFI, "----", IK_NONE);
    add("sfence.vma", code('h09, 0, 0, 'h73), M_SFENCE, OP_SFENCE_VMA, "-xx-", IK_NONE);

    // Zicsr
    add("csrrw", code(0, 0, 1, 'h73), M_F3, OP_CSRRW, "xx--", IK_CSR);
    add("csrrs", code(0, 0, 2, 'h73), M_F3, OP_CSRRS, "xx--", IK_CSR);
    add("csrrc", code(0, 0, 3, 'h73), M_F3, OP_CSRRC, "xx--", IK_CSR);
    add("csrrwi", code(0, 0, 5, 'h73), M_F3, OP_CSRRWI, "x---", IK_CSRI);
    add("csrrsi", code(0, 0, 6, 'h73), M_F3, OP_CSRRSI, "x---", IK_CSRI);
    add("csrrci", code(0, 0, 7, 'h73), M_F3, OP_CSRRCI, "x---", IK_CSRI);

    // M
    add("mul", code(1, 0, 0, 'h33), M_F7F3, OP_MUL, "xxx-", IK_NONE);
    add("mulh", code(1, 0, 1, 'h33), M_F7F3, OP_MULH, "xxx-", IK_NONE);
    add("mulhsu", code(1, 0, 2, 'h33), M_F7F3, OP_MULHSU, "xxx-", IK_NONE);
    add("mulhu", code(1, 0, 3, 'h33), M_F7F3, OP_MULHU, "xxx-", IK_NONE);
    add("div", code(1, 0, 4, 'h33), M_F7F3, OP_DIV, "xxx-", IK_NONE);
    add("divu", code(1, 0, 5, 'h33), M_F7F3, OP_DIVU, "xxx-", IK_NONE);
    add("rem", code(1, 0, 6, 'h33), M_F7F3, OP_REM, "xxx-", IK_NONE);
    add("remu", code(1, 0, 7, 'h33), M_F7F3, OP_REMU, "xxx-", IK_NONE);
    add("mulw", code(1, 0, 0, 'h3b), M_F7F3, OP_MULW, "xxx-", IK_NONE);
    add("divw", code(1, 0, 4, 'h3b), M_F7F3, OP_DIVW, "xxx-", IK_NONE);
    add("divuw", code(1, 0, 5, 'h3b), M_F7F3, OP_DIVUW, "xxx-", IK_NONE);
    add("remw", code(1, 0, 6, 'h3b), M_F7F3, OP_REMW, "xxx-", IK_NONE);
    add("remuw", code(1, 0, 7, 'h3b), M_F7F3, OP_REMUW, "xxx-", IK_NONE);

    // A, funct5 in bits 31:27 beside aq and rl
    w_names = '{
        "lr",
        "sc",
        "amoswap",
        "amoadd",
        "amoxor",
        "amoand",
        "amoor",
        "amomin",
        "amomax",
        "amominu",
        "amomaxu"
    };
    w_funct5 = '{'h02, 'h03, 'h01, 'h00, 'h04, 'h0c, 'h08, 'h10, 'h14, 'h18, 'h1c};
    w_ops = '{
        OP_LR_W,
        OP_SC_W,
        OP_AMOSWAP_W,
        OP_AMOADD_W,
        OP_AMOXOR_W,
        OP_AMOAND_W,
        OP_AMOOR_W,
        OP_AMOMIN_W,
        OP_AMOMAX_W,
        OP_AMOMINU_W,
        OP_AMOMAXU_W
    };
    d_ops = '{
        OP_LR_D,
        OP_SC_D,
        OP_AMOSWAP_D,
        OP_AMOADD_D,
        OP_AMOXOR_D,
        OP_AMOAND_D,
        OP_AMOOR_D,
        OP_AMOMIN_D,
        OP_AMOMAX_D,
        OP_AMOMINU_D,
        OP_AMOMAXU_D
    };
    for (int k = 0; k < 11; k++) begin
      add({w_names[k], ".w"}, code(w_funct5[k] << 2, 0, 2, 'h2f), k == 0 ? M_LR : M_F5F3, w_ops[k],
          k == 0 ? "xx--" : "xxx-", IK_NONE, 0, 1);
      add({w_names[k], ".d"}, code(w_funct5[k] << 2, 0, 3, 'h2f), k == 0 ? M_LR : M_F5F3, d_ops[k],
          k == 0 ? "xx--" : "xxx-", IK_NONE, 0, 1);
    end

    // F and D
    add("flw", code(0, 0, 2, 'h07), M_F3, OP_FLW, "fx--", IK_I);
    add("fld", code(0, 0, 3, 'h07), M_F3, OP_FLD, "fx--", IK_I);
    add("fsw", code(0, 0, 2, 'h27), M_F3, OP_FSW, "-xf-", IK_S);
    add("fsd", code(0, 0, 3, 'h27), M_F3, OP_FSD, "-xf-", IK_S);
    add("fmadd.s", code(0, 0, 0, 'h43), M_FMT, OP_FMADD_S, "ffff", IK_NONE, 1);
    add("fmsub.s", code(0, 0, 0, 'h47), M_FMT, OP_FMSUB_S, "ffff", IK_NONE, 1);
    add("fnmsub.s", code(0, 0, 0, 'h4b), M_FMT, OP_FNMSUB_S, "ffff", IK_NONE, 1);
    add("fnmadd.s", code(0, 0, 0, 'h4f), M_FMT, OP_FNMADD_S, "ffff", IK_NONE, 1);
    add("fmadd.d", code(1, 0, 0, 'h43), M_FMT, OP_FMADD_D, "ffff", IK_NONE, 1);
    add("fmsub.d", code(1, 0, 0, 'h47), M_FMT, OP_FMSUB_D, "ffff", IK_NONE, 1);
    add("fnmsub.d", code(1, 0, 0, 'h4b), M_FMT, OP_FNMSUB_D, "ffff", IK_NONE, 1);
    add("fnmadd.d", code(1, 0, 0, 'h4f), M_FMT, OP_FNMADD_D, "ffff", IK_NONE, 1);
    add("fadd.s", code('h00, 0, 0, 'h53), M_F7, OP_FADD_S, "fff-", IK_NONE, 1);
    add("fsub.s", code('h04, 0, 0, 'h53), M_F7, OP_FSUB_S, "fff-", IK_NONE, 1);
    add("fmul.s", code('h08, 0, 0, 'h53), M_F7, OP_FMUL_S, "fff-", IK_NONE, 1);
    add("fdiv.s", code('h0c, 0, 0, 'h53), M_F7, OP_FDIV_S, "fff-", IK_NONE, 1);
    add("fadd.d", code('h01, 0, 0, 'h53), M_F7, OP_FADD_D, "fff-", IK_NONE, 1);
    add("fsub.d", code('h05, 0, 0, 'h53), M_F7, OP_FSUB_D, "fff-", IK_NONE, 1);
    add("fmul.d", code('h09, 0, 0, 'h53), M_F7, OP_FMUL_D, "fff-", IK_NONE, 1);
    add("fdiv.d", code('h0d, 0, 0, 'h53), M_F7, OP_FDIV_D, "fff-", IK_NONE, 1);
    add("fsqrt.s", code('h2c, 0, 0, 'h53), M_F7RS2, OP_FSQRT_S, "ff--", IK_NONE, 1);
    add("fsqrt.d", code('h2d, 0, 0, 'h53), M_F7RS2, OP_FSQRT_D, "ff--", IK_NONE, 1);
    add("fsgnj.s", code('h10, 0, 0, 'h53), M_F7F3, OP_FSGNJ_S, "fff-", IK_NONE);
    add("fsgnjn.s", code('h10, 0, 1, 'h53), M_F7F3, OP_FSGNJN_S, "fff-", IK_NONE);
    add("fsgnjx.s", code('h10, 0, 2, 'h53), M_F7F3, OP_FSGNJX_S, "fff-", IK_NONE);
    add("fsgnj.d", code('h11, 0, 0, 'h53), M_F7F3, OP_FSGNJ_D, "fff-", IK_NONE);
    add("fsgnjn.d", code('h11, 0, 1, 'h53), M_F7F3, OP_FSGNJN_D, "fff-", IK_NONE);
    add("fsgnjx.d", code('h11, 0, 2, 'h53), M_F7F3, OP_FSGNJX_D, "fff-", IK_NONE);
    add("fmin.s", code('h14, 0, 0, 'h53), M_F7F3, OP_FMIN_S, "fff-", IK_NONE);
    add("fmax.s", code('h14, 0, 1, 'h53), M_F7F3, OP_FMAX_S, "fff-", IK_NONE);
    add("fmin.d", code('h15, 0, 0, 'h53), M_F7F3, OP_FMIN_D, "fff-", IK_NONE);
    add("fmax.d", code('h15, 0, 1, 'h53), M_F7F3, OP_FMAX_D, "fff-", IK_NONE);
    add("fcvt.s.d", code('h20, 1, 0, 'h53), M_F7RS2, OP_FCVT_S_D, "ff--", IK_NONE, 1);
    add("fcvt.d.s", code('h21, 0, 0, 'h53), M_F7RS2, OP_FCVT_D_S, "ff--", IK_NONE, 1);
    add("feq.s", code('h50, 0, 2, 'h53), M_F7F3, OP_FEQ_S, "xff-", IK_NONE);
    add("flt.s", code('h50, 0, 1, 'h53), M_F7F3, OP_FLT_S, "xff-", IK_NONE);
    add("fle.s", code('h50, 0, 0, 'h53), M_F7F3, OP_FLE_S, "xff-", IK_NONE);
    add("feq.d", code('h51, 0, 2, 'h53), M_F7F3, OP_FEQ_D, "xff-", IK_NONE);
    add("flt.d", code('h51, 0, 1, 'h53), M_F7F3, OP_FLT_D, "xff-", IK_NONE);
    add("fle.d", code('h51, 0, 0, 'h53), M_F7F3, OP_FLE_D, "xff-", IK_NONE);
    add("fcvt.w.s", code('h60, 0, 0, 'h53), M_F7RS2, OP_FCVT_W_S, "xf--", IK_NONE, 1);
    add("fcvt.wu.s", code('h60, 1, 0, 'h53), M_F7RS2, OP_FCVT_WU_S, "xf--", IK_NONE, 1);
    add("fcvt.l.s", code('h60, 2, 0, 'h53), M_F7RS2, OP_FCVT_L_S, "xf--", IK_NONE, 1);
    add("fcvt.lu.s", code('h60, 3, 0, 'h53), M_F7RS2, OP_FCVT_LU_S, "xf--", IK_NONE, 1);
    add("fcvt.w.d", code('h61, 0, 0, 'h53), M_F7RS2, OP_FCVT_W_D, "xf--", IK_NONE, 1);
    add("fcvt.wu.d", code('h61, 1, 0, 'h53), M_F7RS2, OP_FCVT_WU_D, "xf--", IK_NONE, 1);
    add("fcvt.l.d", code('h61, 2, 0, 'h53), M_F7RS2, OP_FCVT_L_D, "xf--", IK_NONE, 1);
    add("fcvt.lu.d", code('h61, 3, 0, 'h53), M_F7RS2, OP_FCVT_LU_D, "xf--", IK_NONE, 1);
    add("fcvt.s.w", code('h68, 0, 0, 'h53), M_F7RS2, OP_FCVT_S_W, "fx--", IK_NONE, 1);
    add("fcvt.s.wu", code('h68, 1, 0, 'h53), M_F7RS2, OP_FCVT_S_WU, "fx--", IK_NONE, 1);
    add("fcvt.s.l", code('h68, 2, 0, 'h53), M_F7RS2, OP_FCVT_S_L, "fx--", IK_NONE, 1);
    add("fcvt.s.lu", code('h68, 3, 0, 'h53), M_F7RS2, OP_FCVT_S_LU, "fx--", IK_NONE, 1);
    add("fcvt.d.w", code('h69, 0, 0, 'h53), M_F7RS2, OP_FCVT_D_W, "fx--", IK_NONE, 1);
    add("fcvt.d.wu", code('h69, 1, 0, 'h53), M_F7RS2, OP_FCVT_D_WU, "fx--", IK_NONE, 1);
    add("fcvt.d.l", code('h69, 2, 0, 'h53), M_F7RS2, OP_FCVT_D_L, "fx--", IK_NONE, 1);
    add("fcvt.d.lu", code('h69, 3, 0, 'h53), M_F7RS2, OP_FCVT_D_LU, "fx--", IK_NONE, 1);
    add("fmv.x.w", code('h70, 0, 0, 'h53), M_F7RS2F3, OP_FMV_X_W, "xf--", IK_NONE);
    add("fclass.s", code('h70, 0, 1, 'h53), M_F7RS2F3, OP_FCLASS_S, "xf--", IK_NONE);
    add("fmv.x.d", code('h71, 0, 0, 'h53), M_F7RS2F3, OP_FMV_X_D, "xf--", IK_NONE);
    add("fclass.d", code('h71, 0, 1, 'h53), M_F7RS2F3, OP_FCLASS_D, "xf--", IK_NONE);
    add("fmv.w.x", code('h78, 0, 0, 'h53), M_F7RS2F3, OP_FMV_W_X, "fx--", IK_NONE);
    add("fmv.d.x", code('h79, 0, 0, 'h53), M_F7RS2F3, OP_FMV_D_X, "fx--", IK_NONE);

    // RV64C, first match wins, so the narrower forms of a code point come first
    addc("c.addi4spn", 16'h0000, 16'he003, OP_ADDI, CR_PRIME_LOW, CR_SP, CR_NONE,
         "12:5=5:4|9:6|2|3", 0, CC_NONZERO_IMM);
    addc("c.fld", 16'h2000, 16'he003, OP_FLD, CR_PRIME_LOW, CR_PRIME_HIGH, CR_NONE,
         "12:10=5:3;6:5=7:6", 0, CC_NONE);
    addc("c.lw", 16'h4000, 16'he003, OP_LW, CR_PRIME_LOW, CR_PRIME_HIGH, CR_NONE,
         "12:10=5:3;6:5=2|6", 0, CC_NONE);
    addc("c.ld", 16'h6000, 16'he003, OP_LD, CR_PRIME_LOW, CR_PRIME_HIGH, CR_NONE,
         "12:10=5:3;6:5=7:6", 0, CC_NONE);
    addc("c.fsd", 16'ha000, 16'he003, OP_FSD, CR_NONE, CR_PRIME_HIGH, CR_PRIME_LOW,
         "12:10=5:3;6:5=7:6", 0, CC_NONE);
    addc("c.sw", 16'hc000, 16'he003, OP_SW, CR_NONE, CR_PRIME_HIGH, CR_PRIME_LOW,
         "12:10=5:3;6:5=2|6", 0, CC_NONE);
    addc("c.sd", 16'he000, 16'he003, OP_SD, CR_NONE, CR_PRIME_HIGH, CR_PRIME_LOW,
         "12:10=5:3;6:5=7:6", 0, CC_NONE);
    addc("c.addi", 16'h0001, 16'he003, OP_ADDI, CR_FULL_RD, CR_FULL_RD, CR_NONE, "12=5;6:2=4:0", 1,
         CC_NONE);
    addc("c.addiw", 16'h2001, 16'he003, OP_ADDIW, CR_FULL_RD, CR_FULL_RD, CR_NONE, "12=5;6:2=4:0",
         1, CC_NONZERO_RD);
    addc("c.li", 16'h4001, 16'he003, OP_ADDI, CR_FULL_RD, CR_X0, CR_NONE, "12=5;6:2=4:0", 1,
         CC_NONE);
    addc("c.addi16sp", 16'h6101, 16'hef83, OP_ADDI, CR_SP, CR_SP, CR_NONE, "12=9;6:2=4|6|8:7|5", 1,
         CC_NONZERO_IMM);
    addc("c.lui", 16'h6001, 16'he003, OP_LUI, CR_FULL_RD, CR_NONE, CR_NONE, "12=17;6:2=16:12", 1,
         CC_NONZERO_IMM);
    addc("c.srli", 16'h8001, 16'hec03, OP_SRLI, CR_PRIME_HIGH, CR_PRIME_HIGH, CR_NONE,
         "12=5;6:2=4:0", 0, CC_NONE);
    addc("c.srai", 16'h8401, 16'hec03, OP_SRAI, CR_PRIME_HIGH, CR_PRIME_HIGH, CR_NONE,
         "12=5;6:2=4:0", 0, CC_NONE);
    addc("c.andi", 16'h8801, 16'hec03, OP_ANDI, CR_PRIME_HIGH, CR_PRIME_HIGH, CR_NONE,
         "12=5;6:2=4:0", 1, CC_NONE);
    addc("c.sub", 16'h8c01, 16'hfc63, OP_SUB, CR_PRIME_HIGH, CR_PRIME_HIGH, CR_PRIME_LOW, "", 0,
         CC_NONE);
    addc("c.xor", 16'h8c21, 16'hfc63, OP_XOR, CR_PRIME_HIGH, CR_PRIME_HIGH, CR_PRIME_LOW, "", 0,
         CC_NONE);
    addc("c.or", 16'h8c41, 16'hfc63, OP_OR, CR_PRIME_HIGH, CR_PRIME_HIGH, CR_PRIME_LOW, "", 0,
         CC_NONE);
    addc("c.and", 16'h8c61, 16'hfc63, OP_AND, CR_PRIME_HIGH, CR_PRIME_HIGH, CR_PRIME_LOW, "", 0,
         CC_NONE);
    addc("c.subw", 16'h9c01, 16'hfc63, OP_SUBW, CR_PRIME_HIGH, CR_PRIME_HIGH, CR_PRIME_LOW, "", 0,
         CC_NONE);
    addc("c.addw", 16'h9c21, 16'hfc63, OP_ADDW, CR_PRIME_HIGH, CR_PRIME_HIGH, CR_PRIME_LOW, "", 0,
         CC_NONE);
    addc("c.j", 16'ha001, 16'he003, OP_JAL, CR_X0, CR_NONE, CR_NONE, "12:2=11|4|9:8|10|6|7|3:1|5",
         1, CC_NONE);
    addc("c.beqz", 16'hc001, 16'he003, OP_BEQ, CR_NONE, CR_PRIME_HIGH, CR_X0,
         "12:10=8|4:3;6:2=7:6|2:1|5", 1, CC_NONE);
    addc("c.bnez", 16'he001, 16'he003, OP_BNE, CR_NONE, CR_PRIME_HIGH, CR_X0,
         "12:10=8|4:3;6:2=7:6|2:1|5", 1, CC_NONE);
    addc("c.slli", 16'h0002, 16'he003, OP_SLLI, CR_FULL_RD, CR_FULL_RD, CR_NONE, "12=5;6:2=4:0", 0,
         CC_NONE);
    addc("c.fldsp", 16'h2002, 16'he003, OP_FLD, CR_FULL_RD, CR_SP, CR_NONE, "12=5;6:2=4:3|8:6", 0,
         CC_NONE);
    addc("c.lwsp", 16'h4002, 16'he003, OP_LW, CR_FULL_RD, CR_SP, CR_NONE, "12=5;6:2=4:2|7:6", 0,
         CC_NONZERO_RD);
    addc("c.ldsp", 16'h6002, 16'he003, OP_LD, CR_FULL_RD, CR_SP, CR_NONE, "12=5;6:2=4:3|8:6", 0,
         CC_NONZERO_RD);
    addc("c.jr", 16'h8002, 16'hf07f, OP_JALR, CR_X0, CR_FULL_RD, CR_NONE, "", 0, CC_NONZERO_RD);
    addc("c.mv", 16'h8002, 16'hf003, OP_ADD, CR_FULL_RD, CR_X0, CR_FULL_RS2, "", 0, CC_NONE);
    addc("c.ebreak", 16'h9002, 16'hffff, OP_EBREAK, CR_NONE, CR_NONE, CR_NONE, "", 0, CC_NONE);
    addc("c.jalr", 16'h9002, 16'hf07f, OP_JALR, CR_RA, CR_FULL_RD, CR_NONE, "", 0, CC_NONE);
    addc("c.add", 16'h9002, 16'hf003, OP_ADD, CR_FULL_RD, CR_FULL_RD, CR_FULL_RS2, "", 0, CC_NONE);
    addc("c.fsdsp", 16'ha002, 16'he003, OP_FSD, CR_NONE, CR_SP, CR_FULL_RS2, "12:7=5:3|8:6", 0,
         CC_NONE);
    addc("c.swsp", 16'hc002, 16'he003, OP_SW, CR_NONE, CR_SP, CR_FULL_RS2, "12:7=5:2|7:6", 0,
         CC_NONE);
    addc("c.sdsp", 16'he002, 16'he003, OP_SD, CR_NONE, CR_SP, CR_FULL_RS2, "12:7=5:3|8:6", 0,
         CC_NONE);
  endfunction

  // Two mnemonics of the map never claim the same word
  function automatic int table_overlaps();
    int n = 0;
    for (int a = 0; a < base_table.size(); a++) begin
      for (int b = a + 1; b < base_table.size(); b++) begin
        if (((base_table[a].match ^ base_table[b].match) & base_table[a].mask & base_table[b].mask)
            == 0) begin
          $display("reference map overlap: %s %s", base_table[a].name, base_table[b].name);
          n++;
        end
      end
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // 32-BIT LOOKUP
  // ---------------------------------------------------------------------------
  function automatic int find_base(logic [31:0] word);
    for (int k = 0; k < base_table.size(); k++) begin
      if ((word & base_table[k].mask) == base_table[k].match) begin
        return k;
      end
    end
    return -1;
  endfunction

  function automatic int find_op(wh_op_e op);
    for (int k = 0; k < base_table.size(); k++) begin
      if (base_table[k].op == op) return k;
    end
    return -1;
  endfunction

  // A mnemonic with a static rounding mode of 5 or 6 is reserved
  function automatic bit base_legal(logic [31:0] word, output int k);
    k = find_base(word);
    if (k < 0) return 0;
    if (base_table[k].rm && (word[14:12] == 3'd5 || word[14:12] == 3'd6)) return 0;
    return 1;
  endfunction

  function automatic logic [63:0] sext(logic [63:0] value, int bits);
    logic [63:0] m;
    m = 64'(1) << (bits - 1);
    return (value ^ m) - m;
  endfunction

  function automatic logic [63:0] imm_of(ref_imm_kind_e kind, logic [31:0] w);
    case (kind)
      IK_I: return sext(64'(w >> 20), 12);
      IK_S: return sext(64'({w[31:25], w[11:7]}), 12);
      IK_B: return sext(64'({w[31], w[7], w[30:25], w[11:8]}) << 1, 13);
      IK_U: return sext(64'(w & 32'hffff_f000), 32);
      IK_J: return sext(64'({w[31], w[19:12], w[20], w[30:21]}) << 1, 21);
      IK_SHAMT: return 64'(w[25:20]);
      IK_CSR, IK_FENCE: return 64'(w[31:20]);
      IK_CSRI: return 64'(w[31:20]) | (64'(w[19:15]) << 12);
      default: return 64'd0;
    endcase
  endfunction

  // Inverse of imm_of, for building expansions
  function automatic logic [31:0] place_imm(ref_imm_kind_e kind, logic [63:0] v);
    case (kind)
      IK_I: return 32'(v[11:0]) << 20;
      IK_S: return (32'(v[11:5]) << 25) | (32'(v[4:0]) << 7);
      IK_B:
      return (32'(v[12]) << 31) | (32'(v[10:5]) << 25) | (32'(v[4:1]) << 8) | (32'(v[11]) << 7);
      IK_U: return 32'(v[31:12]) << 12;
      IK_J:
      return (32'(v[20]) << 31) | (32'(v[10:1]) << 21) | (32'(v[11]) << 20) | (32'(v[19:12]) << 12);
      IK_SHAMT: return 32'(v[5:0]) << 20;
      default: return 32'd0;
    endcase
  endfunction

  function automatic logic [31:0] assemble(wh_op_e op, int rd, int rs1, int rs2, logic [63:0] imm);
    int k;
    logic [31:0] w;
    k = find_op(op);
    w = base_table[k].match;
    if (base_table[k].rd != RK_NONE) w |= 32'(rd) << 7;
    if (base_table[k].rs1 != RK_NONE) w |= 32'(rs1) << 15;
    if (base_table[k].rs2 != RK_NONE) w |= 32'(rs2) << 20;
    w |= place_imm(base_table[k].imm, imm);
    return w;
  endfunction

  // ---------------------------------------------------------------------------
  // COMPRESSED LOOKUP
  // ---------------------------------------------------------------------------
  // Scatters instruction bits hi downwards into the immediate bits a spec like
  // "5:4|9:6|2|3" lists, in the notation of the manual's format tables.
  function automatic logic [63:0] scatter(logic [15:0] p, string spec);
    logic [63:0] v = 0;
    int pos = 0;
    while (pos < spec.len()) begin
      int seg_end = pos;
      int eq;
      int bit_hi;
      string left;
      string right;
      int insn;
      while (seg_end < spec.len() && spec[seg_end] != ";") seg_end++;
      eq = pos;
      while (spec[eq] != "=") eq++;
      left   = spec.substr(pos, eq - 1);
      right  = spec.substr(eq + 1, seg_end - 1);
      bit_hi = left.atoi();
      insn   = bit_hi;
      begin
        int t = 0;
        while (t < right.len()) begin
          int tok_end = t;
          string tok;
          int colon = -1;
          int a;
          int b;
          while (tok_end < right.len() && right[tok_end] != "|") tok_end++;
          tok = right.substr(t, tok_end - 1);
          for (int c = 0; c < tok.len(); c++) if (tok[c] == ":") colon = c;
          if (colon < 0) begin
            a = tok.atoi();
            b = a;
          end else begin
            string high_part;
            string low_part;
            high_part = tok.substr(0, colon - 1);
            low_part = tok.substr(colon + 1, tok.len() - 1);
            a = high_part.atoi();
            b = low_part.atoi();
          end
          for (int i = a; i >= b; i--) begin
            v[i] = p[insn];
            insn--;
          end
          t = tok_end + 1;
        end
      end
      pos = seg_end + 1;
    end
    return v;
  endfunction

  // Width of the immediate a spec builds, from the highest bit it fills
  function automatic int imm_width(string spec);
    logic [63:0] filled;
    filled = scatter(16'hffff, spec);
    for (int i = 63; i >= 0; i--) begin
      if (filled[i]) return i + 1;
    end
    return 0;
  endfunction

  function automatic int creg(ref_creg_e sel, logic [15:0] p);
    case (sel)
      CR_RA: return 1;
      CR_SP: return 2;
      CR_FULL_RD: return int'(p[11:7]);
      CR_FULL_RS2: return int'(p[6:2]);
      CR_PRIME_HIGH: return 8 + int'(p[9:7]);
      CR_PRIME_LOW: return 8 + int'(p[4:2]);
      default: return 0;
    endcase
  endfunction

  function automatic int find_rvc(logic [15:0] p);
    for (int k = 0; k < rvc_table.size(); k++) begin
      if ((p & rvc_table[k].mask) == rvc_table[k].match) return k;
    end
    return -1;
  endfunction

  // Expansion of a parcel; 0 when it is reserved or undefined in RV64C
  function automatic bit expand(logic [15:0] p, output logic [31:0] word, output int k);
    logic [63:0] imm;
    word = 0;
    k = find_rvc(p);
    if (k < 0) return 0;
    imm = scatter(p, rvc_table[k].imm);
    if (rvc_table[k].imm_signed) imm = sext(imm, imm_width(rvc_table[k].imm));
    if (rvc_table[k].cond == CC_NONZERO_IMM && imm == 0) return 0;
    if (rvc_table[k].cond == CC_NONZERO_RD && p[11:7] == 0) return 0;
    word = assemble(
        rvc_table[k].base,
        creg(
            rvc_table[k].rd, p
        ),
        creg(
            rvc_table[k].rs1, p
        ),
        creg(
            rvc_table[k].rs2, p
        ),
        imm
    );
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // MICRO-OP OF ONE INSTRUCTION
  // ---------------------------------------------------------------------------
  function automatic wh_reg_t reg_field(ref_reg_kind_e kind, int idx, bit dest);
    wh_reg_t r = '0;
    if (kind == RK_NONE) return r;
    if (dest && kind == RK_X && idx == 0) return r;
    r.valid = 1;
    r.fp = kind == RK_F;
    r.idx = 5'(idx);
    return r;
  endfunction

  function automatic bit link(int idx);
    return idx == 1 || idx == 5;
  endfunction

  function automatic wh_uop_t expect_uop(wh_inst_t in);
    wh_uop_t u = '0;
    logic [31:0] raw;
    logic [31:0] word;
    bit legal;
    int k;
    int ck;
    int rd;
    int rs1;
    u.pc = in.pc;
    u.ftq_ptr = in.ptr;
    u.ftq_off = in.off;
    u.len = in.rvc ? 4'd2 : 4'd4;
    u.rvc = in.rvc;
    u.op = OP_ILLEGAL;
    u.op2 = OP_ILLEGAL;
    u.fuse = FUSE_NONE;
    u.exc_cause = EXC_NONE;
    u.pred_npc = in.pc + 48'(u.len);
    if (in.exc_valid) begin
      u.rvc = 0;
      u.exc_valid = 1;
      u.exc_cause = in.exc_cause;
      u.tval = in.tval;
      return u;
    end
    raw = in.rvc ? {16'h0, in.bits[15:0]} : in.bits;
    if (in.rvc) begin
      legal = expand(raw[15:0], word, ck);
      if (legal) legal = base_legal(word, k);
    end else begin
      word  = raw;
      legal = base_legal(word, k);
    end
    u.instr = raw;
    if (!legal) begin
      u.exc_valid = 1;
      u.exc_cause = EXC_ILLEGAL;
      u.tval = 64'(raw);
      return u;
    end
    rd = int'(word[11:7]);
    rs1 = int'(word[19:15]);
    u.op = base_table[k].op;
    u.rd = reg_field(base_table[k].rd, rd, 1);
    u.rs1 = reg_field(base_table[k].rs1, rs1, 0);
    u.rs2 = reg_field(base_table[k].rs2, int'(word[24:20]), 0);
    u.rs3 = reg_field(base_table[k].rs3, int'(word[31:27]), 0);
    u.imm = imm_of(base_table[k].imm, word);
    if (base_table[k].rm) u.rm = word[14:12];
    if (base_table[k].amo) begin
      u.aq = word[26];
      u.rl = word[25];
    end
    if (base_table[k].imm == IK_B) begin
      u.cfi = CFI_BRANCH;
      u.target = in.pc + u.imm[47:0];
    end else if (u.op == OP_JAL) begin
      u.cfi = link(rd) ? CFI_CALL : CFI_JUMP;
      u.target = in.pc + u.imm[47:0];
    end else if (u.op == OP_JALR) begin
      if (link(rd) && link(rs1) && rd != rs1) u.cfi = CFI_CORET;
      else if (link(rd)) u.cfi = CFI_ICALL;
      else if (link(rs1)) u.cfi = CFI_RET;
      else u.cfi = CFI_IND;
    end
    u.pred_taken = in.pred_taken;
    u.pred_npc   = in.pred_taken ? in.pred_npc : in.pc + 48'(u.len);
    return u;
  endfunction

  // Mnemonic of a word as the map names it, "" when undefined
  function automatic string mnemonic(logic [31:0] raw, bit rvc);
    logic [31:0] word;
    int k;
    int ck;
    if (rvc) begin
      if (!expand(raw[15:0], word, ck)) return "";
      if (!base_legal(word, k)) return "";
      return rvc_table[ck].name;
    end
    if (!base_legal(raw, k)) return "";
    return base_table[k].name;
  endfunction

  // ---------------------------------------------------------------------------
  // FUSION
  // ---------------------------------------------------------------------------
  function automatic bit is_x(wh_reg_t r, int idx);
    return r.valid && !r.fp && int'(r.idx) == idx;
  endfunction

  function automatic wh_fuse_e idiom(wh_uop_t a, wh_uop_t b);
    int d;
    if (a.exc_valid || b.exc_valid || a.ftq_ptr != b.ftq_ptr) return FUSE_NONE;
    if (!a.rd.valid || a.rd.fp) return FUSE_NONE;
    d = int'(a.rd.idx);
    if (b.op inside {OP_BEQ, OP_BNE} && a.op inside {OP_SLT, OP_SLTU, OP_SLTI, OP_SLTIU}) begin
      if ((is_x(b.rs1, d) && is_x(b.rs2, 0)) || (is_x(b.rs1, 0) && is_x(b.rs2, d))) begin
        return FUSE_SLT_BRANCH;
      end
      return FUSE_NONE;
    end
    if (!is_x(b.rd, d)) return FUSE_NONE;
    if (a.op == OP_SLLI && b.op == OP_ADD) begin
      if (is_x(b.rs1, d) && !is_x(b.rs2, d)) return FUSE_SLLI_ADD;
      if (is_x(b.rs2, d) && !is_x(b.rs1, d)) return FUSE_SLLI_ADD;
      return FUSE_NONE;
    end
    if (!is_x(b.rs1, d)) return FUSE_NONE;
    if (a.op == OP_LUI && b.op == OP_ADDI) return FUSE_LUI_ADDI;
    if (a.op == OP_AUIPC && b.op == OP_ADDI) return FUSE_AUIPC_ADDI;
    if (a.op == OP_AUIPC && b.op == OP_JALR) return FUSE_AUIPC_JALR;
    if (a.op == OP_AUIPC && b.op inside {OP_LB, OP_LH, OP_LW, OP_LD, OP_LBU, OP_LHU, OP_LWU}) begin
      return FUSE_AUIPC_LOAD;
    end
    return FUSE_NONE;
  endfunction

  function automatic wh_uop_t fuse_pair(wh_uop_t a, wh_uop_t b, wh_fuse_e kind);
    wh_uop_t f = a;
    f.fused = 1;
    f.fuse = kind;
    f.op2 = b.op;
    f.len = a.len + b.len;
    f.pred_taken = b.pred_taken;
    f.pred_npc = b.pred_taken ? b.pred_npc : a.pc + 48'(f.len);
    f.rs3 = '0;
    f.rm = 0;
    f.aq = 0;
    f.rl = 0;
    f.exc_valid = 0;
    f.tval = 0;
    f.cfi = CFI_NONE;
    f.target = 0;
    case (kind)
      FUSE_SLLI_ADD: f.rs2 = is_x(b.rs1, int'(a.rd.idx)) ? b.rs2 : b.rs1;
      FUSE_SLT_BRANCH: begin
        f.cfi = CFI_BRANCH;
        f.target = b.pc + b.imm[47:0];
      end
      default: begin
        f.rs1 = '0;
        f.rs2 = '0;
        f.imm = a.imm + b.imm;
        if (kind == FUSE_AUIPC_JALR) begin
          f.target = a.pc + f.imm[47:0];
          f.cfi = link(int'(a.rd.idx)) ? CFI_CALL : CFI_JUMP;
        end
      end
    endcase
    return f;
  endfunction

  // Greedy pairing from lane 0 of one decode group
  function automatic void fuse_group(wh_uop_t lanes[$], ref wh_uop_t out[$]);
    int i = 0;
    out.delete();
    while (i < lanes.size()) begin
      wh_fuse_e kind = FUSE_NONE;
      if (i + 1 < lanes.size()) kind = idiom(lanes[i], lanes[i+1]);
      if (kind != FUSE_NONE) begin
        out.push_back(fuse_pair(lanes[i], lanes[i+1], kind));
        i += 2;
      end else begin
        out.push_back(lanes[i]);
        i++;
      end
    end
  endfunction

endpackage
