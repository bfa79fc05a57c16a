// Line format and helpers of the micro-op cache.
package wh_uop_cache_pkg;
  import wh_pkg::*;

  localparam int unsigned REL_W = 6;  // byte offset of a micro-op from the line's first instruction
  localparam int unsigned SLOT_CNT_W = 4;

  // One stored micro-op. The address fields are rebuilt at delivery from the
  // lookup address, so a line serves every virtual alias of its code.
  typedef struct packed {
    logic [REL_W-1:0] rel;
    logic [3:0] len;
    logic rvc;
    logic fused;
    wh_fuse_e fuse;
    wh_op_e op;
    wh_op_e op2;
    wh_reg_t rd;
    wh_reg_t rs1;
    wh_reg_t rs2;
    wh_reg_t rs3;
    logic [XLEN-1:0] imm;
    logic [2:0] rm;
    logic aq;
    logic rl;
    wh_cfi_e cfi;
    logic tgt_rel;               // target is cfi_pc + delta, else zero
    logic [VA_W-1:0] delta;      // target minus the address of the transfer
    logic [31:0] instr;
  } uc_uop_t;

  typedef struct packed {
    logic par;                   // even parity over the slot
    uc_uop_t uop;
  } uc_slot_t;

  typedef struct packed {
    logic cnt_par;
    logic [SLOT_CNT_W-1:0] cnt;
  } uc_head_t;

  // Offset of the transfer inside a micro-op: the second instruction of a
  // fused pair carries the control transfer.
  function automatic logic [3:0] cfi_pos(input logic fused, input logic rvc, input wh_cfi_e cfi);
    if (fused && cfi != CFI_NONE) begin
      return rvc ? 4'd2 : 4'd4;
    end
    return 4'd0;
  endfunction

  function automatic logic is_direct(input wh_cfi_e kind);
    return kind == CFI_BRANCH || kind == CFI_JUMP || kind == CFI_CALL;
  endfunction

endpackage
