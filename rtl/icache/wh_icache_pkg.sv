// Types and helpers shared by the I-cache lookup stages.
package wh_icache_pkg;
  import wh_pkg::*;

  localparam int unsigned HALF_BYTES = LINE_BYTES / 2;
  localparam int unsigned END_W = LINE_OFF_W + 1;
  localparam int unsigned NLINE = 2;  // line A, and line B of a crossing block
  localparam int unsigned LA = 0;
  localparam int unsigned LB = 1;

  typedef enum logic [1:0] {
    XL_OK,     // PA known
    XL_FAULT,  // translation fault, no lookup needed
    XL_MISS,   // no entry, look up again
    XL_WAIT    // lookup sent, response in this cycle
  } xl_state_e;

  // Block geometry: which halves of which lines a block touches.
  typedef struct packed {
    logic use_a_lo;
    logic use_a_hi;
    logic use_b;
  } geom_t;

  function automatic geom_t block_geom(logic [LINE_OFF_W-1:0] off, logic [BLOCK_OFF_W-1:0] len);
    geom_t g;
    logic [END_W-1:0] last_end;
    last_end = END_W'(off) + END_W'(len);
    g.use_a_lo = !off[LINE_OFF_W-1];
    g.use_a_hi = off[LINE_OFF_W-1] || (last_end > END_W'(HALF_BYTES));
    g.use_b = last_end > END_W'(LINE_BYTES);
    return g;
  endfunction

  // Lookup result that does not depend on the block length, so that an
  // override can be judged against it.
  typedef struct packed {
    logic a_hit;
    logic b_hit;
    logic bad_lo;  // lower half read (line A, or line B for an upper start)
    logic bad_hi;  // upper half of line A
  } look_t;

  // True when every line the block needs hit without a parity error or has
  // already failed on the bus.
  function automatic logic block_ok(geom_t g, logic [1:0] fault, look_t s);
    logic a_ok;
    logic b_ok;
    a_ok = fault[0] || (s.a_hit && !(g.use_a_lo && s.bad_lo) && !(g.use_a_hi && s.bad_hi));
    b_ok = !g.use_b || fault[1] || (s.b_hit && !s.bad_lo);
    return a_ok && b_ok;
  endfunction

  function automatic logic flushed(logic all_now, logic valid_now, wh_ftq_ptr_t first,
                                   wh_ftq_ptr_t p);
    return all_now || (valid_now && !ftq_older(p, first));
  endfunction

endpackage
