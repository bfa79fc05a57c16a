// Committed call stack, the front end's shadow stack, and return-prediction statistics.
class wh_ref_call_stack;

  typedef enum int {
    RETURN_NONE,        // the micro-op was not a return
    RETURN_MATCHED,     // went to the top shadow entry
    RETURN_MISMATCH,    // logged a SHADOW_MISMATCH record
    RETURN_RESYNC,      // found again at the unknown depth, no record
    RETURN_LOST,        // not found at the unknown depth, no record
    RETURN_UNCHECKED    // below the surviving window, or an empty stack
  } return_class_e;

  // IDEAL STACK
  logic        [VA_W-1:0] frames                                                             [$];
  int unsigned            calls;
  int unsigned            returns;
  int unsigned            returns_predicted;  // predicted taken to the address that followed
  int unsigned            returns_on_top;  // went to the top of the committed stack
  int unsigned            unwinds;  // went to a deeper frame
  int unsigned            strays;  // went to an address not on the stack
  int unsigned            max_depth;
  logic        [VA_W-1:0] last_top;  // ideal top before the last committed micro-op
  bit                     last_on_top;  // that micro-op was a return to it

  // SHADOW STACK
  int unsigned            shadow_entries;  // zero: not modelled
  int unsigned            shadow_scan;
  logic        [VA_W-1:0] shadow                                                             [$];
  int unsigned            unknown;  // entries from the bottom whose values are unknown
  logic        [VA_W-1:0] mismatch_pc                                                        [$];
  wh_ftq_ptr_t            mismatch_block                                                     [$];
  int unsigned            trained;  // mismatches whose block has gone on to training
  int unsigned            overwrites;
  int unsigned            resyncs;
  int unsigned            unchecked;
  int unsigned            window_returns;  // returns checked against the shadow stack
  int unsigned            window_predicted;
  return_class_e          last_class;

  function void reset();
    frames.delete();
    calls = 0;
    returns = 0;
    returns_predicted = 0;
    returns_on_top = 0;
    unwinds = 0;
    strays = 0;
    max_depth = 0;
    last_top = '0;
    last_on_top = 0;
    shadow.delete();
    unknown = 0;
    mismatch_pc.delete();
    mismatch_block.delete();
    trained = 0;
    overwrites = 0;
    resyncs = 0;
    unchecked = 0;
    window_returns = 0;
    window_predicted = 0;
    last_class = RETURN_NONE;
  endfunction

  function new(int unsigned entries = 0, int unsigned scan = 4);
    shadow_entries = entries;
    shadow_scan = scan;
    reset();
  endfunction

  function void configure(int unsigned entries, int unsigned scan);
    shadow_entries = entries;
    shadow_scan = scan;
  endfunction

  function int depth();
    return frames.size();
  endfunction

  // Address an ideal return stack predicts for the next return.
  function logic [VA_W-1:0] top();
    return frames.size() > 0 ? frames[$] : '0;
  endfunction

  function int unsigned mismatches();
    return mismatch_pc.size();
  endfunction

  // Position of target in the shadow stack, searched from the top over at
  // most limit entries; -1 when absent.
  function int shadow_find(logic [VA_W-1:0] target, int unsigned limit);
    for (int i = shadow.size() - 1; i >= 0 && shadow.size() - i <= limit; i--) begin
      if (shadow[i] == target) return i;
    end
    return -1;
  endfunction

  // A retired block goes on to training, and logs its mismatch, only once a
  // younger block retires, so a mismatch in the last block retired stays
  // unlogged at the end of a run.
  function void retire(wh_ftq_ptr_t block);
    while (trained < mismatch_block.size() && ftq_older(mismatch_block[trained], block)) begin
      trained++;
    end
  endfunction

  function bit known();
    return unknown == 0;
  endfunction

  // SHADOW STACK RULES
  // A return that pops at the unknown depth searches every entry left. A
  // mismatch, or a search, that leaves no entry leaves the stack empty and
  // known, and entries pushed after a resynchronization are known.
  function return_class_e shadow_return(logic [VA_W-1:0] pc, logic [VA_W-1:0] target,
                                        wh_ftq_ptr_t block = '0);
    int found;
    logic [VA_W-1:0] top_entry;
    if (shadow.size() == 0) return RETURN_UNCHECKED;
    if (shadow.size() <= unknown) begin
      found = shadow_find(target, shadow.size());
      if (found < 0) begin
        void'(shadow.pop_back());
        unknown = shadow.size();
        return RETURN_LOST;
      end
      while (shadow.size() > found) void'(shadow.pop_back());
      unknown = 0;
      resyncs++;
      return RETURN_RESYNC;
    end
    top_entry = shadow.pop_back();
    if (top_entry == target) return RETURN_MATCHED;

    // one record per unwind, then an unwind over the scanned entries or an
    // unknown stack from here down
    mismatch_pc.push_back(pc);
    mismatch_block.push_back(block);
    found = shadow_find(target, shadow_scan - 1);
    if (found >= 0) begin
      while (shadow.size() > found) void'(shadow.pop_back());
      if (unknown > shadow.size()) unknown = shadow.size();
    end else begin
      unknown = shadow.size();
    end
    return RETURN_MISMATCH;
  endfunction

  function void shadow_call(logic [VA_W-1:0] link);
    if (shadow_entries == 0) return;
    if (shadow.size() == shadow_entries) begin
      void'(shadow.pop_front());
      if (unknown != 0) unknown--;
      overwrites++;
    end
    shadow.push_back(link);
  endfunction

  // Commit one micro-op; next_pc is the address of the instruction after it
  // in the trace.
  function void commit(wh_uop_t uop, logic [VA_W-1:0] next_pc);
    int found;
    bit predicted;

    last_class = RETURN_NONE;
    last_top = top();
    last_on_top = 0;
    if (uop.exc_valid) return;
    if (uop.cfi == CFI_RET || uop.cfi == CFI_CORET) begin
      returns++;
      predicted = uop.pred_taken && uop.pred_npc == next_pc;
      if (predicted) returns_predicted++;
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
        if (found == frames.size() - 1) begin
          returns_on_top++;
          last_on_top = 1;
        end
        else unwinds++;
        while (frames.size() > found) void'(frames.pop_back());
      end
      if (shadow_entries != 0) begin
        last_class = shadow_return(uop.pc, next_pc, uop.ftq_ptr);
        if (last_class == RETURN_UNCHECKED) begin
          unchecked++;
        end else begin
          window_returns++;
          if (predicted) window_predicted++;
        end
      end
    end
    if (uop.cfi == CFI_CALL || uop.cfi == CFI_ICALL || uop.cfi == CFI_CORET) begin
      calls++;
      frames.push_back(uop.pc + VA_W'(uop.len));
      shadow_call(uop.pc + VA_W'(uop.len));
      if (frames.size() > max_depth) max_depth = frames.size();
    end
  endfunction

  // Share of returns the front end predicted, in percent.
  function real predicted_percent();
    return returns == 0 ? 100.0 : 100.0 * real'(returns_predicted) / real'(returns);
  endfunction

  function string summary();
    string text;
    text = $sformatf(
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
    if (shadow_entries != 0) begin
      text = {
        text,
        $sformatf(
            "; shadow %0d entries: mismatches %0d resyncs %0d overwritten %0d unchecked %0d",
            shadow_entries,
            mismatch_pc.size(),
            resyncs,
            overwrites,
            unchecked
        )
      };
    end
    return text;
  endfunction

endclass
