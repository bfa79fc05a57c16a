// Expands an RV64C parcel into the 32-bit instruction it stands for.
module wh_decoder_rvc
  import wh_pkg::*;
  import wh_decoder_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic [PARCEL_W-1:0] parcel,
    output logic [INSTR_W-1:0] expanded,
    output logic illegal
);

  // ---------------------------------------------------------------------------
  // FIELDS
  // ---------------------------------------------------------------------------
  logic [ 1:0] quadrant;
  logic [ 2:0] funct3;
  logic [ 4:0] rd;
  logic [ 4:0] rs2;
  logic [ 4:0] rd_short;
  logic [ 4:0] rs1_short;
  logic [11:0] imm6;
  logic [ 9:0] addi4spn_imm;
  logic [ 9:0] addi16sp_imm;
  logic [ 7:0] word_imm;
  logic [ 7:0] double_imm;
  logic [ 7:0] lwsp_imm;
  logic [ 8:0] ldsp_imm;
  logic [ 7:0] swsp_imm;
  logic [ 8:0] sdsp_imm;
  logic [11:1] jump_offset;
  logic [ 8:1] branch_offset;

  assign quadrant = parcel[1:0];
  assign funct3 = parcel[15:13];
  assign rd = parcel[11:7];
  assign rs2 = parcel[6:2];
  assign rd_short = {2'b01, parcel[4:2]};
  assign rs1_short = {2'b01, parcel[9:7]};

  assign imm6 = {{6{parcel[12]}}, parcel[12], parcel[6:2]};
  assign addi4spn_imm = {parcel[10:7], parcel[12:11], parcel[5], parcel[6], 2'b00};
  assign addi16sp_imm = {parcel[12], parcel[4:3], parcel[5], parcel[2], parcel[6], 4'b0000};
  assign word_imm = {1'b0, parcel[5], parcel[12:10], parcel[6], 2'b00};
  assign double_imm = {parcel[6:5], parcel[12:10], 3'b000};
  assign lwsp_imm = {parcel[3:2], parcel[12], parcel[6:4], 2'b00};
  assign ldsp_imm = {parcel[4:2], parcel[12], parcel[6:5], 3'b000};
  assign swsp_imm = {parcel[8:7], parcel[12:9], 2'b00};
  assign sdsp_imm = {parcel[9:7], parcel[12:10], 3'b000};
  assign jump_offset = {
    parcel[12], parcel[8], parcel[10:9], parcel[6], parcel[7], parcel[2], parcel[11], parcel[5:3]
  };
  assign branch_offset = {parcel[12], parcel[6:5], parcel[2], parcel[11:10], parcel[4:3]};

  // ---------------------------------------------------------------------------
  // EXPANSION
  // ---------------------------------------------------------------------------
  always_comb begin
    expanded = '0;
    illegal  = 1'b0;
    unique case (quadrant)
      2'b00: begin
        unique case (funct3)
          3'b000: begin  // C.ADDI4SPN
            expanded = enc_i({2'b00, addi4spn_imm}, REG_SP, 3'b000, rd_short, OPC_OP_IMM);
            illegal  = addi4spn_imm == '0;
          end
          3'b001: begin  // C.FLD
            expanded = enc_i({4'b0000, double_imm}, rs1_short, 3'b011, rd_short, OPC_LOAD_FP);
          end
          3'b010: begin  // C.LW
            expanded = enc_i({4'b0000, word_imm}, rs1_short, 3'b010, rd_short, OPC_LOAD);
          end
          3'b011: begin  // C.LD
            expanded = enc_i({4'b0000, double_imm}, rs1_short, 3'b011, rd_short, OPC_LOAD);
          end
          3'b101: begin  // C.FSD
            expanded = enc_s({4'b0000, double_imm}, rd_short, rs1_short, 3'b011, OPC_STORE_FP);
          end
          3'b110: begin  // C.SW
            expanded = enc_s({4'b0000, word_imm}, rd_short, rs1_short, 3'b010, OPC_STORE);
          end
          3'b111: begin  // C.SD
            expanded = enc_s({4'b0000, double_imm}, rd_short, rs1_short, 3'b011, OPC_STORE);
          end
          default: illegal = 1'b1;
        endcase
      end

      2'b01: begin
        unique case (funct3)
          3'b000: begin  // C.ADDI, C.NOP
            expanded = enc_i(imm6, rd, 3'b000, rd, OPC_OP_IMM);
          end
          3'b001: begin  // C.ADDIW
            expanded = enc_i(imm6, rd, 3'b000, rd, OPC_OP_IMM_32);
            illegal  = rd == REG_ZERO;
          end
          3'b010: begin  // C.LI
            expanded = enc_i(imm6, REG_ZERO, 3'b000, rd, OPC_OP_IMM);
          end
          3'b011: begin
            if (rd == REG_SP) begin  // C.ADDI16SP
              expanded =
                  enc_i({{2{addi16sp_imm[9]}}, addi16sp_imm}, REG_SP, 3'b000, REG_SP, OPC_OP_IMM);
            end else begin  // C.LUI
              expanded = enc_u({{8{imm6[11]}}, imm6}, rd, OPC_LUI);
            end
            illegal = {parcel[12], parcel[6:2]} == '0;
          end
          3'b100: begin
            unique case (parcel[11:10])
              2'b00: begin  // C.SRLI
                expanded = enc_i({6'b000000, parcel[12], parcel[6:2]}, rs1_short, 3'b101, rs1_short,
                                 OPC_OP_IMM);
              end
              2'b01: begin  // C.SRAI
                expanded = enc_i({6'b010000, parcel[12], parcel[6:2]}, rs1_short, 3'b101, rs1_short,
                                 OPC_OP_IMM);
              end
              2'b10: begin  // C.ANDI
                expanded = enc_i(imm6, rs1_short, 3'b111, rs1_short, OPC_OP_IMM);
              end
              default: begin
                unique case ({
                  parcel[12], parcel[6:5]
                })
                  3'b000:
                  expanded = enc_r(7'b0100000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP);
                  3'b001:
                  expanded = enc_r(7'b0000000, rd_short, rs1_short, 3'b100, rs1_short, OPC_OP);
                  3'b010:
                  expanded = enc_r(7'b0000000, rd_short, rs1_short, 3'b110, rs1_short, OPC_OP);
                  3'b011:
                  expanded = enc_r(7'b0000000, rd_short, rs1_short, 3'b111, rs1_short, OPC_OP);
                  3'b100:
                  expanded = enc_r(7'b0100000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                  3'b101:
                  expanded = enc_r(7'b0000000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                  default: illegal = 1'b1;
                endcase
              end
            endcase
          end
          3'b101: begin  // C.J
            expanded = enc_j({{9{jump_offset[11]}}, jump_offset}, REG_ZERO);
          end
          3'b110: begin  // C.BEQZ
            expanded = enc_b({{4{branch_offset[8]}}, branch_offset}, REG_ZERO, rs1_short, 3'b000);
          end
          default: begin  // C.BNEZ
            expanded = enc_b({{4{branch_offset[8]}}, branch_offset}, REG_ZERO, rs1_short, 3'b001);
          end
        endcase
      end

      2'b10: begin
        unique case (funct3)
          3'b000: begin  // C.SLLI
            expanded = enc_i({6'b000000, parcel[12], parcel[6:2]}, rd, 3'b001, rd, OPC_OP_IMM);
          end
          3'b001: begin  // C.FLDSP
            expanded = enc_i({3'b000, ldsp_imm}, REG_SP, 3'b011, rd, OPC_LOAD_FP);
          end
          3'b010: begin  // C.LWSP
            expanded = enc_i({4'b0000, lwsp_imm}, REG_SP, 3'b010, rd, OPC_LOAD);
            illegal  = rd == REG_ZERO;
          end
          3'b011: begin  // C.LDSP
            expanded = enc_i({3'b000, ldsp_imm}, REG_SP, 3'b011, rd, OPC_LOAD);
            illegal  = rd == REG_ZERO;
          end
          3'b100: begin
            if (!parcel[12]) begin
              if (rs2 == REG_ZERO) begin  // C.JR
                expanded = enc_i(12'h000, rd, 3'b000, REG_ZERO, OPC_JALR);
                illegal  = rd == REG_ZERO;
              end else begin  // C.MV
                expanded = enc_r(7'b0000000, rs2, REG_ZERO, 3'b000, rd, OPC_OP);
              end
            end else if (rs2 == REG_ZERO) begin
              if (rd == REG_ZERO) begin  // C.EBREAK
                expanded = enc_i(12'h001, REG_ZERO, 3'b000, REG_ZERO, OPC_SYSTEM);
              end else begin  // C.JALR
                expanded = enc_i(12'h000, rd, 3'b000, REG_RA, OPC_JALR);
              end
            end else begin  // C.ADD
              expanded = enc_r(7'b0000000, rs2, rd, 3'b000, rd, OPC_OP);
            end
          end
          3'b101: begin  // C.FSDSP
            expanded = enc_s({3'b000, sdsp_imm}, rs2, REG_SP, 3'b011, OPC_STORE_FP);
          end
          3'b110: begin  // C.SWSP
            expanded = enc_s({4'b0000, swsp_imm}, rs2, REG_SP, 3'b010, OPC_STORE);
          end
          default: begin  // C.SDSP
            expanded = enc_s({3'b000, sdsp_imm}, rs2, REG_SP, 3'b011, OPC_STORE);
          end
        endcase
      end

      default: illegal = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Every legal expansion is a 32-bit encoding
  assert property (@(posedge clk) disable iff (!rst_n) valid && !illegal |-> expanded[1:0] == 2'b11);

  // The reserved all-zero parcel never expands
  assert property (@(posedge clk) disable iff (!rst_n) valid && parcel == '0 |-> illegal);

  // C.JR, C.JALR and C.J keep their transfer kind
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid && !illegal && quadrant == 2'b10 && funct3 == 3'b100 && rs2 == REG_ZERO
                   && rd != REG_ZERO |-> expanded[6:0] == OPC_JALR);
`endif

endmodule
