// Fetch-fault predicate supplied by the environment, and the expected fault micro-ops.
typedef enum int {
  FAULT_NEVER,
  FAULT_MAY,    // depends on timing, such as a bus error on a line that may also be cached
  FAULT_MUST    // every fetch faults, such as an invalid page
} wh_ref_fault_e;

// The environment extends this class with its memory and page-table models.
class wh_ref_fault_oracle;

  // Translation in force (Sv39/Sv48 outside M-mode); it sets how fault
  // addresses extend to 64 bits.
  bit translated;

  // Whether fetching the parcel at va can fault, and with which cause.
  virtual function wh_ref_fault_e parcel_fault(logic [VA_W-1:0] va, output wh_exc_e cause);
    cause = EXC_NONE;
    return FAULT_NEVER;
  endfunction

endclass

class wh_ref_faults;

  // A fault address is sign-extended from bit 47 under translation and
  // zero-extended in bare translation.
  static function logic [XLEN-1:0] extend_address(logic [VA_W-1:0] va, bit translated);
    return translated ? {{(XLEN - VA_W) {va[VA_W-1]}}, va} : XLEN'(va);
  endfunction

  // Fault micro-op for the instruction at pc. second_parcel marks a 32-bit
  // instruction whose first parcel was fetched and whose second faulted.
  static function wh_uop_t fetch_fault(logic [VA_W-1:0] pc, bit second_parcel, wh_exc_e cause,
                                       bit translated);
    wh_uop_t uop;
    uop = '0;
    uop.pc = pc;
    uop.len = second_parcel ? 4'd4 : 4'd2;
    uop.op = OP_ILLEGAL;
    uop.op2 = OP_ILLEGAL;
    uop.pred_npc = pc + VA_W'(uop.len);
    uop.exc_valid = 1'b1;
    uop.exc_cause = cause;
    uop.tval = extend_address(second_parcel ? pc + VA_W'(2) : pc, translated);
    return uop;
  endfunction

  // Fault micro-op at a redirect target whose bits above VA_W do not fit the
  // mode: an access fault in bare translation, a page fault under Sv39/Sv48.
  static function wh_uop_t target_fault(logic [XLEN-1:0] target, bit translated);
    wh_uop_t uop;
    uop = fetch_fault(target[VA_W-1:0], 1'b0, translated ? EXC_INSTR_PAGE : EXC_INSTR_ACCESS,
                      translated);
    uop.tval = target;
    return uop;
  endfunction

  // Every fault micro-op the instruction at pc (len bytes) may legally
  // produce under the oracle. must is set when one of them is required.
  static function void candidates(wh_ref_fault_oracle oracle, logic [VA_W-1:0] pc, logic [3:0] len,
                                  ref wh_uop_t list[$], output bit must);
    wh_ref_fault_e first;
    wh_ref_fault_e second;
    wh_exc_e first_cause;
    wh_exc_e second_cause;

    list.delete();
    must  = 1'b0;
    first = oracle.parcel_fault(pc, first_cause);
    if (first != FAULT_NEVER) begin
      list.push_back(fetch_fault(pc, 1'b0, first_cause, oracle.translated));
      if (first == FAULT_MUST) begin
        must = 1'b1;
        return;
      end
    end
    if (len == 4'd4) begin
      second = oracle.parcel_fault(pc + VA_W'(2), second_cause);
      if (second != FAULT_NEVER) begin
        list.push_back(fetch_fault(pc, 1'b1, second_cause, oracle.translated));
        if (second == FAULT_MUST && first == FAULT_NEVER) must = 1'b1;
      end
    end
  endfunction

endclass
