// Types shared by the call-graph prefetcher's table, learning and queues.
package wh_cgp_pkg;
  import wh_pkg::*;

  localparam int unsigned VLINE_W = VA_W - LINE_OFF_W;
  localparam int unsigned FP_LINES = 8;  // footprint lines from the base line
  localparam int unsigned FP_OFF_W = 3;
  localparam int unsigned CGP_TAG_W = 14;

  typedef logic [VLINE_W-1:0] vline_t;
  typedef logic [FP_LINES-1:0] footprint_t;

  // One table entry per call site
  typedef struct packed {
    logic valid;
    logic [CGP_TAG_W-1:0] tag;
    vline_t callee;       // line of the callee entry
    footprint_t callee_fp;  // from the callee's first line
    footprint_t ret_fp;     // from the return site's line
  } cgp_entry_t;

  // A footprint learned at commit, for one call site
  typedef struct packed {
    logic ret_site;       // return-site footprint, else callee footprint
    logic [VA_W-2:0] site;  // call instruction address, bits VA_W-1:1
    vline_t callee;
    footprint_t fp;
  } cgp_learn_t;

  // Lines waiting for the I-cache port
  typedef struct packed {
    vline_t base;
    footprint_t fp;
  } cgp_fp_req_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vline_t line_of(logic [VA_W-1:0] va);
    return va[VA_W-1:LINE_OFF_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
