// Transaction-level reference model of the front end's delivered micro-ops.
package wh_ref_pkg;
  import wh_pkg::*;

  `include "wh_ref_decoder.svh"
  `include "wh_ref_fusion.svh"
  `include "wh_ref_call_stack.svh"
  `include "wh_ref_faults.svh"
  `include "wh_ref_trace.svh"
  `include "wh_ref_checker.svh"

endpackage
