// Opcodes, encoders and decode controls shared by the decoder's submodules.
package wh_decoder_pkg;
  import wh_pkg::VA_W;

  // ---------------------------------------------------------------------------
  // WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned INSTR_W = 32;
  localparam int unsigned PARCEL_W = 16;
  localparam int unsigned OPCODE_W = 7;
  localparam int unsigned REG_IDX_W = 5;

  // ---------------------------------------------------------------------------
  // MAJOR OPCODES
  // ---------------------------------------------------------------------------
  localparam logic [OPCODE_W-1:0] OPC_LOAD = 7'b0000011;
  localparam logic [OPCODE_W-1:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [OPCODE_W-1:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [OPCODE_W-1:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [OPCODE_W-1:0] OPC_AUIPC = 7'b0010111;
  localparam logic [OPCODE_W-1:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [OPCODE_W-1:0] OPC_STORE = 7'b0100011;
  localparam logic [OPCODE_W-1:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [OPCODE_W-1:0] OPC_AMO = 7'b0101111;
  localparam logic [OPCODE_W-1:0] OPC_OP = 7'b0110011;
  localparam logic [OPCODE_W-1:0] OPC_LUI = 7'b0110111;
  localparam logic [OPCODE_W-1:0] OPC_OP_32 = 7'b0111011;
  localparam logic [OPCODE_W-1:0] OPC_MADD = 7'b1000011;
  localparam logic [OPCODE_W-1:0] OPC_MSUB = 7'b1000111;
  localparam logic [OPCODE_W-1:0] OPC_NMSUB = 7'b1001011;
  localparam logic [OPCODE_W-1:0] OPC_NMADD = 7'b1001111;
  localparam logic [OPCODE_W-1:0] OPC_OP_FP = 7'b1010011;
  localparam logic [OPCODE_W-1:0] OPC_BRANCH = 7'b1100011;
  localparam logic [OPCODE_W-1:0] OPC_JALR = 7'b1100111;
  localparam logic [OPCODE_W-1:0] OPC_JAL = 7'b1101111;
  localparam logic [OPCODE_W-1:0] OPC_SYSTEM = 7'b1110011;

  localparam logic [REG_IDX_W-1:0] REG_ZERO = 5'd0;
  localparam logic [REG_IDX_W-1:0] REG_RA = 5'd1;
  localparam logic [REG_IDX_W-1:0] REG_SP = 5'd2;
  localparam logic [REG_IDX_W-1:0] REG_T0 = 5'd5;

  // ---------------------------------------------------------------------------
  // DECODE CONTROLS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RF_NONE,
    RF_INT,
    RF_FP
  } wh_reg_file_e;

  typedef enum logic [3:0] {
    IMM_NONE,
    IMM_I,
    IMM_S,
    IMM_B,
    IMM_U,
    IMM_J,
    IMM_SHAMT,
    IMM_CSR,
    IMM_CSRI,
    IMM_FENCE
  } wh_imm_sel_e;

  // ---------------------------------------------------------------------------
  // ENCODERS
  // ---------------------------------------------------------------------------
  function automatic logic [INSTR_W-1:0] enc_r(logic [6:0] funct7, logic [4:0] rs2, logic [4:0] rs1,
                                               logic [2:0] funct3, logic [4:0] rd,
                                               logic [OPCODE_W-1:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [INSTR_W-1:0] enc_i(logic [11:0] imm, logic [4:0] rs1,
                                               logic [2:0] funct3, logic [4:0] rd,
                                               logic [OPCODE_W-1:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [INSTR_W-1:0] enc_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                               logic [2:0] funct3, logic [OPCODE_W-1:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic logic [INSTR_W-1:0] enc_b(logic [12:1] offset, logic [4:0] rs2,
                                               logic [4:0] rs1, logic [2:0] funct3);
    return {offset[12], offset[10:5], rs2, rs1, funct3, offset[4:1], offset[11], OPC_BRANCH};
  endfunction

  function automatic logic [INSTR_W-1:0] enc_u(logic [19:0] imm, logic [4:0] rd,
                                               logic [OPCODE_W-1:0] opcode);
    return {imm, rd, opcode};
  endfunction

  function automatic logic [INSTR_W-1:0] enc_j(logic [20:1] offset, logic [4:0] rd);
    return {offset[20], offset[10:1], offset[11], offset[19:12], rd, OPC_JAL};
  endfunction

  // ---------------------------------------------------------------------------
  // CARRY SELECT
  // ---------------------------------------------------------------------------
  // Adds one (up) or subtracts one (down) by flipping the trailing ones or
  // zeros. It is written as masks rather than with + and - so that synthesis
  // does not fold the step back into the carry chain of the low adder. Up
  // and down must not both be set, and a narrower value is zero-extended.
  function automatic logic [VA_W-1:0] step_by_one(logic [VA_W-1:0] value, logic up, logic down);
    logic [VA_W-1:0] flip;
    logic ones;
    logic zeros;
    ones  = 1'b1;
    zeros = 1'b1;
    for (int i = 0; i < VA_W; i++) begin
      flip[i] = (up && ones) || (down && zeros);
      ones = ones && value[i];
      zeros = zeros && !value[i];
    end
    return value ^ flip;
  endfunction

  // Return-address-stack link registers
  function automatic logic is_link(logic [4:0] idx);
    return (idx == REG_RA) || (idx == REG_T0);
  endfunction

endpackage
