// Clock, reset sequence and unknown-value checks shared by the gate-level benches.
// Included inside a bench module that sets GATE_NAME before the include.

  localparam int RESET_CYCLES = 4;
  localparam int RUN_CYCLES = 32;
  localparam int WATCHDOG_NS = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  int errors = 0;
  bit checking = 1'b0;

  task automatic check_known(input string what, input logic unknown);
    if (unknown) begin
      errors++;
      $error("%s is unknown at %0t", what, $time);
    end
  endtask

  task automatic check_true(input string what, input bit holds);
    if (!holds) begin
      errors++;
      $error("%s at %0t", what, $time);
    end
  endtask

  // RESET FROM X
  // Checks start before reset is asserted, so every control output is
  // watched from the reset edge on.
  task automatic gate_reset();
    #2 rst_n = 1'b0;
    #1 checking = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
  endtask

  task automatic gate_finish(input string summary);
    @(negedge clk);
    if (errors == 0) $display("PASS %s: control outputs known, %s", GATE_NAME, summary);
    else $error("FAIL %s: %0d unknown or wrong outputs", GATE_NAME, errors);
    $finish;
  endtask

  initial begin
    #WATCHDOG_NS;
    $error("FAIL %s: watchdog expired", GATE_NAME);
    $finish;
  end
