// Committed call stack and return-prediction statistics.
class wh_ref_call_stack;

  logic        [VA_W-1:0] frames                                                             [$];
  int unsigned            calls;
  int unsigned            returns;
  int unsigned            returns_predicted;  // predicted taken to the address that followed
  int unsigned            returns_on_top;  // went to the top of the committed stack
  int unsigned            unwinds;  // went to a deeper frame
  int unsigned            strays;  // went to an address not on the stack
  int unsigned            max_depth;

  function void reset();
    frames.delete();
    calls = 0;
    returns = 0;
    returns_predicted = 0;
    returns_on_top = 0;
    unwinds = 0;
    strays = 0;
    max_depth = 0;
  endfunction

  function new();
    reset();
  endfunction

  function int depth();
    return frames.size();
  endfunction

  // Address an ideal return stack predicts for the next return.
  function logic [VA_W-1:0] top();
    return frames.size() > 0 ? frames[$] : '0;
  endfunction

  // Commit one micro-op; next_pc is the address of the instruction after it
  // in the trace.
  function void commit(wh_uop_t uop, logic [VA_W-1:0] next_pc);
    int found;

    if (uop.exc_valid) return;
    if (uop.cfi == CFI_RET || uop.cfi == CFI_CORET) begin
      returns++;
      if (uop.pred_taken && uop.pred_npc == next_pc) returns_predicted++;
      found = -1;
      for (int i = frames.size() - 1; i >= 0; i--) begin
        if (frames[i] == next_pc) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        strays++;
      end else begin
        if (found == frames.size() - 1) returns_on_top++;
        else unwinds++;
        while (frames.size() > found) void'(frames.pop_back());
      end
    end
    if (uop.cfi == CFI_CALL || uop.cfi == CFI_ICALL || uop.cfi == CFI_CORET) begin
      calls++;
      frames.push_back(uop.pc + VA_W'(uop.len));
      if (frames.size() > max_depth) max_depth = frames.size();
    end
  endfunction

  // Share of returns the front end predicted, in percent.
  function real predicted_percent();
    return returns == 0 ? 100.0 : 100.0 * real'(returns_predicted) / real'(returns);
  endfunction

  function string summary();
    return $sformatf(
        "calls %0d returns %0d predicted %0d (%.2f%%) on top %0d unwinds %0d strays %0d depth %0d",
        calls,
        returns,
        returns_predicted,
        predicted_percent(),
        returns_on_top,
        unwinds,
        strays,
        max_depth
    );
  endfunction

endclass
