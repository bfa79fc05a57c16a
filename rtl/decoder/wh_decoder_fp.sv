// Decodes the F and D instructions of one lane.
module wh_decoder_fp
  import wh_pkg::*;
  import wh_decoder_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic [OPCODE_W-1:0] opcode,
    input logic [2:0] funct3,
    input logic [4:0] rs2_idx,
    input logic [6:0] funct7,
    output wh_op_e op,
    output logic legal,
    output wh_reg_file_e rd_file,
    output wh_reg_file_e rs1_file,
    output wh_reg_file_e rs2_file,
    output wh_reg_file_e rs3_file,
    output wh_imm_sel_e imm_sel,
    output logic has_rm
);

  // ---------------------------------------------------------------------------
  // FIELDS
  // ---------------------------------------------------------------------------
  logic [1:0] fmt;

  assign fmt = funct7[1:0];

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  always_comb begin
    op = OP_ILLEGAL;
    legal = 1'b1;
    rd_file = RF_NONE;
    rs1_file = RF_NONE;
    rs2_file = RF_NONE;
    rs3_file = RF_NONE;
    imm_sel = IMM_NONE;
    has_rm = 1'b0;

    unique case (opcode)
      OPC_LOAD_FP: begin
        rd_file  = RF_FP;
        rs1_file = RF_INT;
        imm_sel  = IMM_I;
        unique case (funct3)
          3'b010:  op = OP_FLW;
          3'b011:  op = OP_FLD;
          default: legal = 1'b0;
        endcase
      end

      OPC_STORE_FP: begin
        rs1_file = RF_INT;
        rs2_file = RF_FP;
        imm_sel  = IMM_S;
        unique case (funct3)
          3'b010:  op = OP_FSW;
          3'b011:  op = OP_FSD;
          default: legal = 1'b0;
        endcase
      end

      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        rd_file  = RF_FP;
        rs1_file = RF_FP;
        rs2_file = RF_FP;
        rs3_file = RF_FP;
        has_rm   = 1'b1;
        unique case ({
          opcode[3:2], fmt
        })
          4'b0000: op = OP_FMADD_S;
          4'b0100: op = OP_FMSUB_S;
          4'b1000: op = OP_FNMSUB_S;
          4'b1100: op = OP_FNMADD_S;
          4'b0001: op = OP_FMADD_D;
          4'b0101: op = OP_FMSUB_D;
          4'b1001: op = OP_FNMSUB_D;
          4'b1101: op = OP_FNMADD_D;
          default: legal = 1'b0;
        endcase
      end

      OPC_OP_FP: begin
        rd_file  = RF_FP;
        rs1_file = RF_FP;
        rs2_file = RF_FP;
        unique case (funct7)
          7'b0000000: begin
            op = OP_FADD_S;
            has_rm = 1'b1;
          end
          7'b0000001: begin
            op = OP_FADD_D;
            has_rm = 1'b1;
          end
          7'b0000100: begin
            op = OP_FSUB_S;
            has_rm = 1'b1;
          end
          7'b0000101: begin
            op = OP_FSUB_D;
            has_rm = 1'b1;
          end
          7'b0001000: begin
            op = OP_FMUL_S;
            has_rm = 1'b1;
          end
          7'b0001001: begin
            op = OP_FMUL_D;
            has_rm = 1'b1;
          end
          7'b0001100: begin
            op = OP_FDIV_S;
            has_rm = 1'b1;
          end
          7'b0001101: begin
            op = OP_FDIV_D;
            has_rm = 1'b1;
          end
          7'b0101100, 7'b0101101: begin
            op = funct7[0] ? OP_FSQRT_D : OP_FSQRT_S;
            has_rm = 1'b1;
            rs2_file = RF_NONE;
            legal = rs2_idx == 5'd0;
          end
          7'b0010000, 7'b0010001: begin
            unique case ({
              funct7[0], funct3
            })
              4'b0000: op = OP_FSGNJ_S;
              4'b0001: op = OP_FSGNJN_S;
              4'b0010: op = OP_FSGNJX_S;
              4'b1000: op = OP_FSGNJ_D;
              4'b1001: op = OP_FSGNJN_D;
              4'b1010: op = OP_FSGNJX_D;
              default: legal = 1'b0;
            endcase
          end
          7'b0010100, 7'b0010101: begin
            unique case ({
              funct7[0], funct3
            })
              4'b0000: op = OP_FMIN_S;
              4'b0001: op = OP_FMAX_S;
              4'b1000: op = OP_FMIN_D;
              4'b1001: op = OP_FMAX_D;
              default: legal = 1'b0;
            endcase
          end
          7'b0100000: begin
            op = OP_FCVT_S_D;
            has_rm = 1'b1;
            rs2_file = RF_NONE;
            legal = rs2_idx == 5'd1;
          end
          7'b0100001: begin
            op = OP_FCVT_D_S;
            has_rm = 1'b1;
            rs2_file = RF_NONE;
            legal = rs2_idx == 5'd0;
          end
          7'b1010000, 7'b1010001: begin
            rd_file = RF_INT;
            unique case ({
              funct7[0], funct3
            })
              4'b0010: op = OP_FEQ_S;
              4'b0001: op = OP_FLT_S;
              4'b0000: op = OP_FLE_S;
              4'b1010: op = OP_FEQ_D;
              4'b1001: op = OP_FLT_D;
              4'b1000: op = OP_FLE_D;
              default: legal = 1'b0;
            endcase
          end
          7'b1100000, 7'b1100001: begin
            rd_file  = RF_INT;
            rs2_file = RF_NONE;
            has_rm   = 1'b1;
            unique case ({
              funct7[0], rs2_idx
            })
              6'b0_00000: op = OP_FCVT_W_S;
              6'b0_00001: op = OP_FCVT_WU_S;
              6'b0_00010: op = OP_FCVT_L_S;
              6'b0_00011: op = OP_FCVT_LU_S;
              6'b1_00000: op = OP_FCVT_W_D;
              6'b1_00001: op = OP_FCVT_WU_D;
              6'b1_00010: op = OP_FCVT_L_D;
              6'b1_00011: op = OP_FCVT_LU_D;
              default: legal = 1'b0;
            endcase
          end
          7'b1101000, 7'b1101001: begin
            rs1_file = RF_INT;
            rs2_file = RF_NONE;
            has_rm   = 1'b1;
            unique case ({
              funct7[0], rs2_idx
            })
              6'b0_00000: op = OP_FCVT_S_W;
              6'b0_00001: op = OP_FCVT_S_WU;
              6'b0_00010: op = OP_FCVT_S_L;
              6'b0_00011: op = OP_FCVT_S_LU;
              6'b1_00000: op = OP_FCVT_D_W;
              6'b1_00001: op = OP_FCVT_D_WU;
              6'b1_00010: op = OP_FCVT_D_L;
              6'b1_00011: op = OP_FCVT_D_LU;
              default: legal = 1'b0;
            endcase
          end
          7'b1110000, 7'b1110001: begin
            rd_file = RF_INT;
            rs2_file = RF_NONE;
            legal = rs2_idx == 5'd0;
            unique case ({
              funct7[0], funct3
            })
              4'b0000: op = OP_FMV_X_W;
              4'b0001: op = OP_FCLASS_S;
              4'b1000: op = OP_FMV_X_D;
              4'b1001: op = OP_FCLASS_D;
              default: legal = 1'b0;
            endcase
          end
          7'b1111000, 7'b1111001: begin
            rs1_file = RF_INT;
            rs2_file = RF_NONE;
            legal = rs2_idx == 5'd0 && funct3 == 3'b000;
            op = funct7[0] ? OP_FMV_D_X : OP_FMV_W_X;
          end
          default: legal = 1'b0;
        endcase
      end

      default: legal = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A decoded word names an operation
  assert property (@(posedge clk) disable iff (!rst_n) valid && legal |-> op != OP_ILLEGAL);

  // Fused multiply-adds read three FP sources, FP memory accesses an integer base
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid && legal && opcode inside {OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD}
                   |-> rs3_file == RF_FP && has_rm);
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid && legal && opcode inside {OPC_LOAD_FP, OPC_STORE_FP} |-> rs1_file == RF_INT);
`endif

endmodule
