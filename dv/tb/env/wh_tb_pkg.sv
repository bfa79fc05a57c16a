// Models and checks of the front-end testbench.
package wh_tb_pkg;
  import wh_pkg::*;
  import wh_ref_pkg::*;

  // failures of the port assertions, which end the test
  int unsigned port_failures;

  // RAM bit flips made so far, so that a checker can tell whether a line was
  // exposed to one
  longint unsigned ram_flips;

  `include "wh_tb_random.svh"
  `include "wh_tb_options.svh"
  `include "wh_tb_memory.svh"
  `include "wh_tb_stream.svh"
  `include "wh_tb_axi.svh"
  `include "wh_tb_walker.svh"
  `include "wh_tb_regs.svh"
  `include "wh_tb_reg_check.svh"
  `include "wh_tb_apb.svh"
  `include "wh_tb_check.svh"
  `include "wh_tb_backend.svh"
  `include "wh_tb_env.svh"

endpackage
