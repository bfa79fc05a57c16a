// Types shared by the call-graph prefetcher's table, learning and walker.
package wh_cgp_pkg;
  import wh_pkg::*;

  localparam int unsigned VLINE_W = VA_W - LINE_OFF_W;
  localparam int unsigned FP_LINES = 8;  // footprint lines from the base line
  localparam int unsigned FP_OFF_W = 3;
  localparam int unsigned CGP_TAG_W = 14;
  localparam int unsigned LINK_SET_W = 9;  // widest table, small build uses the low bits
  localparam int unsigned SITE_W = VA_W - 1;  // return address without bit 0
  localparam int unsigned PH_LIMIT = 2;  // calls a trail placeholder absorbs
  localparam int unsigned LEARN_FRAMES = 16;  // commit-side call frames
  localparam int unsigned WALK_W = 2;  // walk number

  typedef logic [VLINE_W-1:0] vline_t;
  typedef logic [FP_LINES-1:0] footprint_t;
  typedef logic [SITE_W-1:0] site_t;
  typedef logic [WALK_W-1:0] walk_t;

  // A call site named by its table set and tag
  typedef struct packed {
    logic valid;
    logic [LINK_SET_W-1:0] set;
    logic [CGP_TAG_W-1:0] tag;
  } cgp_link_t;

  // One table entry per call site
  typedef struct packed {
    logic                 valid;
    logic                 useful;
    logic [CGP_TAG_W-1:0] tag;
    vline_t               callee;     // line of the callee entry
    vline_t               ret_line;   // line of the return address
    footprint_t           callee_fp;  // from the callee's first line
    footprint_t           ret_fp;     // from the return line
    cgp_link_t            child;
    cgp_link_t            sibling;
  } cgp_entry_t;

  // A call site completed at commit, written to the table once
  typedef struct packed {
    site_t ret_addr;
    vline_t callee;
    vline_t ret_line;
    footprint_t callee_fp;
    footprint_t ret_fp;
    cgp_link_t child;
    cgp_link_t sibling;
  } cgp_learn_t;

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

  // Set and tag of a call site, from its return address, in a table of
  // 2**set_w rows. The set folds in the bits above it, because the call sites
  // of one function lie a few parcels apart and would otherwise share a
  // quarter of the sets.
  function automatic cgp_link_t link_of(site_t site, int unsigned set_w);
    cgp_link_t link;
    link.valid = 1'b1;
    link.set   = (site[LINK_SET_W-1:0] ^ site[set_w+:LINK_SET_W]) & LINK_SET_W'((1 << set_w) - 1);
    link.tag   = site[set_w+:CGP_TAG_W] ^ site[SITE_W-1-:CGP_TAG_W];
    return link;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Largest lookahead distance, trail and lookahead stack of a build
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned lookahead_max(wh_cfg_t cfg);
    return (cfg.cgp_entries >= 2048) ? 8 : 4;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
