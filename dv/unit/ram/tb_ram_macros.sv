// Checks the RAM wrappers over several shapes, built from platform macros or from flops.
module tb_ram_macros;

  localparam int unsigned CHECKS = 12;

  logic clk;
  int unsigned errors[CHECKS];
  logic [CHECKS-1:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // One-port shapes: exact fit, several rows, several columns, odd depth,
  // deep narrow, and one small enough for flops
  tb_ram_1rw_check #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_1rw_0 (
      .clk(clk),
      .errors(errors[0]),
      .done(done[0])
  );
  tb_ram_1rw_check #(
      .DEPTH(512),
      .WIDTH(64)
  ) u_1rw_1 (
      .clk(clk),
      .errors(errors[1]),
      .done(done[1])
  );
  tb_ram_1rw_check #(
      .DEPTH(128),
      .WIDTH(512)
  ) u_1rw_2 (
      .clk(clk),
      .errors(errors[2]),
      .done(done[2])
  );
  tb_ram_1rw_check #(
      .DEPTH(48),
      .WIDTH(100)
  ) u_1rw_3 (
      .clk(clk),
      .errors(errors[3]),
      .done(done[3])
  );
  tb_ram_1rw_check #(
      .DEPTH(4096),
      .WIDTH(39)
  ) u_1rw_4 (
      .clk(clk),
      .errors(errors[4]),
      .done(done[4])
  );
  tb_ram_1rw_check #(
      .DEPTH(32),
      .WIDTH(64)
  ) u_1rw_5 (
      .clk(clk),
      .errors(errors[5]),
      .done(done[5])
  );

  // Register-file shapes
  tb_ram_1r1w_check #(
      .DEPTH(128),
      .WIDTH(130)
  ) u_1r1w_0 (
      .clk(clk),
      .errors(errors[6]),
      .done(done[6])
  );
  tb_ram_1r1w_check #(
      .DEPTH(256),
      .WIDTH(64)
  ) u_1r1w_1 (
      .clk(clk),
      .errors(errors[7]),
      .done(done[7])
  );
  tb_ram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(92)
  ) u_1r1w_2 (
      .clk(clk),
      .errors(errors[8]),
      .done(done[8])
  );
  tb_ram_1r1w_check #(
      .DEPTH(100),
      .WIDTH(50)
  ) u_1r1w_3 (
      .clk(clk),
      .errors(errors[9]),
      .done(done[9])
  );
  tb_ram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(274)
  ) u_1r1w_4 (
      .clk(clk),
      .errors(errors[10]),
      .done(done[10])
  );
  tb_ram_1r1w_check #(
      .DEPTH(16),
      .WIDTH(32)
  ) u_1r1w_5 (
      .clk(clk),
      .errors(errors[11]),
      .done(done[11])
  );

  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    for (int unsigned i = 0; i < CHECKS; i++) total += errors[i];
    if (total == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed (%0d errors)", total);
    $finish;
  end

endmodule
