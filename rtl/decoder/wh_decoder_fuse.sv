// Fuses adjacent micro-op pairs of a decode group and packs the survivors.
module wh_decoder_fuse
  import wh_pkg::*;
  import wh_decoder_pkg::*;
#(
    parameter int unsigned LANES = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] lane_valid,
    input wh_uop_t lane_uop[LANES],
    input logic [VA_W-1:0] lane_sum[LANES],
    output logic [LANES-1:0] out_valid,
    output wh_uop_t out_uop[LANES]
);

  localparam int unsigned PAIRS = LANES - 1;
  localparam int unsigned COUNT_W = $clog2(LANES + 1);

  // ---------------------------------------------------------------------------
  // IDIOM MATCH
  // ---------------------------------------------------------------------------
  function automatic logic is_int_load(wh_op_e op);
    return op inside {OP_LB, OP_LH, OP_LW, OP_LD, OP_LBU, OP_LHU, OP_LWU};
  endfunction

  function automatic logic is_compare(wh_op_e op);
    return op inside {OP_SLT, OP_SLTU, OP_SLTI, OP_SLTIU};
  endfunction

  function automatic logic reads(wh_reg_t src, logic [4:0] idx);
    return src.valid && !src.fp && src.idx == idx;
  endfunction

  function automatic wh_fuse_e match(wh_op_e first_op, logic [4:0] dest, wh_op_e second_op,
                                     wh_reg_t second_rd, wh_reg_t second_rs1, wh_reg_t second_rs2);
    logic writes_dest;
    logic same_base;
    writes_dest = second_rd.valid && !second_rd.fp && second_rd.idx == dest;
    same_base = writes_dest && reads(second_rs1, dest);
    match = FUSE_NONE;
    if (first_op == OP_LUI && second_op == OP_ADDI && same_base) begin
      match = FUSE_LUI_ADDI;
    end else if (first_op == OP_AUIPC && second_op == OP_ADDI && same_base) begin
      match = FUSE_AUIPC_ADDI;
    end else if (first_op == OP_AUIPC && second_op == OP_JALR && same_base) begin
      match = FUSE_AUIPC_JALR;
    end else if (first_op == OP_AUIPC && is_int_load(second_op) && same_base) begin
      match = FUSE_AUIPC_LOAD;
    end else if (first_op == OP_SLLI && second_op == OP_ADD && writes_dest && (reads(
            second_rs1, dest
        ) != reads(
            second_rs2, dest
        ))) begin
      match = FUSE_SLLI_ADD;
    end else if (is_compare(
            first_op
        ) && second_op inside {OP_BEQ, OP_BNE} && ((reads(
            second_rs1, dest
        ) && reads(
            second_rs2, REG_ZERO
        )) || (reads(
            second_rs1, REG_ZERO
        ) && reads(
            second_rs2, dest
        )))) begin
      match = FUSE_SLT_BRANCH;
    end
  endfunction

  // A predicted-taken first instruction ends its block, so it never pairs
  wh_fuse_e pair_kind[PAIRS];
  logic [PAIRS-1:0] pair_ok;

  always_comb begin
    for (int i = 0; i < PAIRS; i++) begin
      pair_kind[i] = match(
        lane_uop[i].op,
        lane_uop[i].rd.idx,
        lane_uop[i+1].op,
        lane_uop[i+1].rd,
        lane_uop[i+1].rs1,
        lane_uop[i+1].rs2
      );
      pair_ok[i] = lane_valid[i] && lane_valid[i+1] && pair_kind[i] != FUSE_NONE
                   && lane_uop[i].rd.valid && !lane_uop[i].rd.fp
                   && lane_uop[i].ftq_ptr == lane_uop[i+1].ftq_ptr
                   && !lane_uop[i].exc_valid && !lane_uop[i+1].exc_valid
                   && !lane_uop[i].pred_taken;
    end
  end

  // ---------------------------------------------------------------------------
  // GREEDY PAIRING
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] lead;  // lane starts a fused pair
  logic [LANES-1:0] absorbed;  // lane is the second of a pair
  logic [LANES-1:0] keep;

  always_comb begin
    lead = '0;
    absorbed = '0;
    for (int i = 0; i < PAIRS; i++) begin
      lead[i] = pair_ok[i] && !absorbed[i];
      absorbed[i+1] = lead[i];
    end
    keep = lane_valid & ~absorbed;
  end

  // ---------------------------------------------------------------------------
  // FUSED MICRO-OPS
  // ---------------------------------------------------------------------------
  localparam int unsigned LOW_W = 12;  // I immediate
  localparam int unsigned UPPER_W = XLEN - LOW_W;

  wh_uop_t merged[LANES];
  logic [UPPER_W-1:0] address_upper[PAIRS];
  logic [LOW_W:0] jump_low[PAIRS];
  logic [VA_W-1:LOW_W] jump_upper[PAIRS];
  logic [VA_W-1:0] jump_target[PAIRS];

  // The U immediate has a zero low part and the I immediate is a sign-extended
  // 12 bits, so their sum only decrements the upper part.
  always_comb begin
    for (int i = 0; i < PAIRS; i++) begin
      address_upper[i] = lane_uop[i].imm[XLEN-1:12] - UPPER_W'(lane_uop[i+1].imm[11]);
    end
  end

  // AUIPC-JALR target. The AUIPC sum's upper bits only move by one, so they
  // are stepped by the low carry instead of sitting behind a 48-bit adder.
  always_comb begin
    for (int i = 0; i < PAIRS; i++) begin
      jump_low[i] = {1'b0, lane_sum[i][LOW_W-1:0]} + {1'b0, lane_uop[i+1].imm[LOW_W-1:0]};
      jump_upper[i] = (VA_W - LOW_W)'(step_by_one(
        VA_W'(lane_sum[i][VA_W-1:LOW_W]),
        jump_low[i][LOW_W] && !lane_uop[i+1].imm[LOW_W-1],
        !jump_low[i][LOW_W] && lane_uop[i+1].imm[LOW_W-1]
      ));
      jump_target[i] = {jump_upper[i], jump_low[i][LOW_W-1:0]};
    end
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      merged[i] = lane_uop[i];
    end
    for (int i = 0; i < PAIRS; i++) begin
      if (lead[i]) begin
        merged[i].fused = 1'b1;
        merged[i].fuse = pair_kind[i];
        merged[i].op2 = lane_uop[i+1].op;
        merged[i].len = lane_uop[i].len + lane_uop[i+1].len;
        merged[i].pred_taken = lane_uop[i+1].pred_taken;
        merged[i].pred_npc = lane_uop[i+1].pred_npc;
        merged[i].rs3 = '0;
        merged[i].rm = 3'b000;
        merged[i].aq = 1'b0;
        merged[i].rl = 1'b0;
        merged[i].cfi = CFI_NONE;
        merged[i].target = '0;

        unique case (pair_kind[i])
          FUSE_SLLI_ADD: begin
            merged[i].rs2 = reads(lane_uop[i+1].rs1, lane_uop[i].rd.idx) ? lane_uop[i+1].rs2 :
                lane_uop[i+1].rs1;
          end
          FUSE_SLT_BRANCH: begin
            merged[i].cfi = CFI_BRANCH;
            merged[i].target = lane_uop[i+1].target;
          end
          default: begin
            merged[i].rs1 = '0;
            merged[i].rs2 = '0;
            merged[i].imm = {address_upper[i], lane_uop[i+1].imm[11:0]};
            if (pair_kind[i] == FUSE_AUIPC_JALR) begin
              merged[i].cfi = is_link(lane_uop[i].rd.idx) ? CFI_CALL : CFI_JUMP;
              merged[i].target = jump_target[i];
            end
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COMPACTION
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] slot[LANES];

  always_comb begin
    slot[0] = '0;
    for (int i = 1; i < LANES; i++) begin
      slot[i] = slot[i-1] + COUNT_W'(keep[i-1]);
    end
  end

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      out_valid[j] = 1'b0;
      out_uop[j]   = lane_uop[j];
      // Slot j draws from lanes j to 2j at the most
      for (int i = j; i < LANES && i <= 2 * j; i++) begin
        if (keep[i] && slot[i] == COUNT_W'(j)) begin
          out_valid[j] = 1'b1;
          out_uop[j]   = merged[i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Lanes arrive packed from lane 0 and leave packed from slot 0
  assert property (@(posedge clk) disable iff (!rst_n) (lane_valid & (lane_valid + 1'b1)) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid & (out_valid + 1'b1)) == '0);

  // One slot per kept lane, so nothing is lost in the packing
  assert property (@(posedge clk) disable iff (!rst_n) $countones(out_valid) == $countones(keep));

  // A pair never overlaps another pair
  assert property (@(posedge clk) disable iff (!rst_n) (lead & absorbed) == '0);

  for (genvar i = 0; i < PAIRS; i++) begin : g_pair_checks
    // A fused micro-op covers both instructions
    assert property (@(posedge clk) disable iff (!rst_n)
                     lead[i] |-> merged[i].len == lane_uop[i].len + lane_uop[i+1].len
                     && lane_uop[i+1].ftq_off == lane_uop[i].ftq_off + BLOCK_OFF_W'(lane_uop[i].len));

    // Address idioms pair a U immediate with an I immediate
    assert property (@(posedge clk) disable iff (!rst_n)
                     lead[i] && pair_kind[i] inside {FUSE_LUI_ADDI, FUSE_AUIPC_ADDI, FUSE_AUIPC_JALR,
                                                     FUSE_AUIPC_LOAD}
                     |-> lane_uop[i].imm[11:0] == '0
                     && lane_uop[i+1].imm[XLEN-1:11] == {(XLEN - 11) {lane_uop[i+1].imm[11]}});

    // The split AUIPC-JALR target agrees with a plain sum
    assert property (@(posedge clk) disable iff (!rst_n)
                     lead[i] && pair_kind[i] == FUSE_AUIPC_JALR
                     |-> jump_target[i] == lane_sum[i] + lane_uop[i+1].imm[VA_W-1:0]);

    // A fused micro-op never carries an exception
    assert property (@(posedge clk) disable iff (!rst_n) lead[i] |-> !merged[i].exc_valid);
  end
`endif

endmodule
