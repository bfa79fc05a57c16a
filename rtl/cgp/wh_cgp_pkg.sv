// Types shared by the call-graph prefetcher's table, learning and walker.
package wh_cgp_pkg;
  import wh_pkg::*;

  localparam int unsigned VLINE_W = VA_W - LINE_OFF_W;
  localparam int unsigned FP_LINES = 8;  // footprint lines from the base line
  localparam int unsigned FP_OFF_W = 3;
  localparam int unsigned FUNC_W = VA_W - 1;  // entry address without bit 0
  localparam int unsigned CGP_TAG_W = 11;
  localparam int unsigned CGP_SLOTS = 3;  // calls in one part
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned CGP_PARTS = 4;  // parts of one function
  localparam int unsigned PART_W = 2;
  localparam int unsigned RET_OFF_W = 10;  // return offset in parcels from the entry
  localparam int unsigned CALLEE_LO_W = 20;  // callee VA[20:1]
  localparam int unsigned CALLEE_UP_LSB = CALLEE_LO_W + 1;
  localparam int unsigned KEY_SET_W = 9;  // widest table, small build uses the low bits
  localparam int unsigned LEARN_FRAMES = 16;  // commit-side open functions
  localparam int unsigned WALK_W = 2;  // walk number

  typedef logic [VLINE_W-1:0] vline_t;
  typedef logic [FP_LINES-1:0] footprint_t;
  typedef logic [FUNC_W-1:0] func_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [WALK_W-1:0] walk_t;
  typedef logic [RAS_FRAME_DEPTH_W-1:0] depth_t;

  // Upper callee bits relative to the upper bits of the calling function's
  // entry. A callee out of this reach is not learned.
  typedef enum logic [1:0] {
    CC_SAME  = 2'd0,
    CC_PLUS  = 2'd1,
    CC_MINUS = 2'd2,
    CC_FAR   = 2'd3
  } cgp_code_e;

  // One call of a function, in program order
  typedef struct packed {
    logic valid;
    logic [RET_OFF_W-1:0] ret_off;  // return address minus entry, in parcels
    cgp_code_e code;
    logic [CALLEE_LO_W-1:0] callee_lo;
    footprint_t callee_fp;  // from the callee's entry line, its own code only
    footprint_t ret_fp;  // from the return address's line, up to the next call or return
    logic calls;  // the callee made calls and has an entry of its own
  } cgp_slot_t;

  // One part of a calling function's call list
  typedef struct packed {
    logic valid;
    logic useful;
    logic [CGP_TAG_W-1:0] tag;
    logic cont;  // the function made more calls than this part holds
    cgp_slot_t [CGP_SLOTS-1:0] slot;
  } cgp_entry_t;

  // Table place of a function's part
  typedef struct packed {
    logic [KEY_SET_W-1:0] set;
    logic [CGP_TAG_W-1:0] tag;
  } cgp_key_t;

  // A complete part from learning, written to the table once
  typedef struct packed {
    func_t entry;
    part_t part;
    logic cont;
    cgp_slot_t [CGP_SLOTS-1:0] slot;
  } cgp_learn_t;

  // A call the walker has visited ahead of the BPU, or a subtree it skipped
  typedef struct packed {
    logic placeholder;
    func_t ret;  // return address, not used by a placeholder
    depth_t depth;  // return-stack depth of the call, or of the skipped call
  } cgp_trail_t;

  // Lines waiting for the I-cache port
  typedef struct packed {
    walk_t walk;
    vline_t base;
    footprint_t fp;
  } cgp_fp_req_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vline_t line_of(logic [VA_W-1:0] va);
    return va[VA_W-1:LINE_OFF_W];
  endfunction

  function automatic func_t func_of(logic [VA_W-1:0] va);
    return va[VA_W-1:1];
  endfunction

  // Set and tag of part p of the function entered at e, in a table of
  // 2**set_w rows. The set folds in the bits above it, and the part number
  // moves the parts of one function to other sets.
  function automatic cgp_key_t key_of(func_t e, part_t p, int unsigned set_w);
    cgp_key_t key;
    logic [KEY_SET_W-1:0] mask;
    mask = KEY_SET_W'((1 << set_w) - 1);
    key.set = (e[KEY_SET_W-1:0] ^ e[set_w+:KEY_SET_W] ^ (KEY_SET_W'(p) << (set_w - PART_W))) & mask;
    key.tag = e[set_w+:CGP_TAG_W] ^ e[FUNC_W-1-:CGP_TAG_W] ^ (CGP_TAG_W'(p) << (CGP_TAG_W - PART_W));
    return key;
  endfunction

  // Callee code and low bits against the calling function's entry
  function automatic cgp_code_e callee_code(func_t e, logic [VA_W-1:0] callee);
    logic [VA_W-CALLEE_UP_LSB-1:0] up_e;
    logic [VA_W-CALLEE_UP_LSB-1:0] up_c;
    up_e = e[FUNC_W-1:CALLEE_LO_W];
    up_c = callee[VA_W-1:CALLEE_UP_LSB];
    if (up_c == up_e) return CC_SAME;
    if (up_c == up_e + 1'b1) return CC_PLUS;
    if (up_c == up_e - 1'b1) return CC_MINUS;
    return CC_FAR;
  endfunction

  // Callee entry address of a slot of the function entered at e
  function automatic logic [VA_W-1:0] callee_of(func_t e, cgp_slot_t s);
    logic [VA_W-CALLEE_UP_LSB-1:0] up;
    up = e[FUNC_W-1:CALLEE_LO_W];
    case (s.code)
      CC_PLUS:  up = up + 1'b1;
      CC_MINUS: up = up - 1'b1;
      default:  ;
    endcase
    return {up, s.callee_lo, 1'b0};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Largest lookahead distance and trail of a build
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned lookahead_max(wh_cfg_t cfg);
    return (cfg.cgp_entries >= 2048) ? 16 : 8;
  endfunction

  // Lookahead stack of a build
  function automatic int unsigned lookahead_stack(wh_cfg_t cfg);
    return (cfg.cgp_entries >= 2048) ? 8 : 4;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
