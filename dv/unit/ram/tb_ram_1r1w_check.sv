// Random check of one register-file RAM wrapper shape against a shadow array.
module tb_ram_1r1w_check #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 4000
) (
    input logic clk,
    output int unsigned errors,
    output logic done
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic re;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic we;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;

  wh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk(clk),
      .re(re),
      .raddr(raddr),
      .rdata(rdata),
      .we(we),
      .waddr(waddr),
      .wdata(wdata)
  );

  logic [WIDTH-1:0] shadow[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expect_valid;
  logic [WIDTH-1:0] last_rdata;
  int unsigned idle_cycles;  // cycles that follow no read
  int unsigned idle_changes;  // of those, cycles whose data differs from the cycle before

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned i = 0; i < WIDTH; i += 32) word = WIDTH'({word, $urandom});
    return word;
  endfunction

  initial begin
    errors = 0;
    done = 1'b0;
    idle_cycles = 0;
    idle_changes = 0;
    last_rdata = '0;
    expect_valid = 1'b0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    for (int unsigned row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = ADDR_W'(row);
      wdata = random_word();
      shadow[row] = wdata;
    end
    repeat (CYCLES) begin
      @(negedge clk);
      if (expect_valid && (rdata !== expected)) begin
        errors++;
        $error("ERROR: %0dx%0d: rdata %h expected %h", DEPTH, WIDTH, rdata, expected);
      end
      // Read data is defined only in the cycle after a read. Every other
      // cycle must give new data, so that a unit that keeps using it fails.
      if (!expect_valid) begin
        idle_cycles++;
        if (rdata !== last_rdata) idle_changes++;
      end
      last_rdata   = rdata;
      expect_valid = 1'b0;
      if ($urandom_range(0, 49) == 0) begin
        int unsigned row;
        int unsigned bit_index;
        row = $urandom_range(0, DEPTH - 1);
        bit_index = $urandom_range(0, WIDTH - 1);
        dut.flip(row, bit_index);
        shadow[row][bit_index] = ~shadow[row][bit_index];
      end
      re = $urandom_range(0, 9) < 6;
      we = $urandom_range(0, 9) < 6;
      raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      // Often the row being read, to check that the old word is returned
      waddr = ($urandom_range(0, 3) == 0) ? raddr : ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
      if (re) begin
        expected = shadow[raddr];
        expect_valid = 1'b1;
      end
      if (we) shadow[waddr] = wdata;
    end
    if ((idle_cycles == 0) || (idle_changes * 10 < idle_cycles * 9)) begin
      errors++;
      $error("ERROR: %0dx%0d: data changed in %0d of %0d cycles after no read", DEPTH, WIDTH,
             idle_changes, idle_cycles);
    end
    @(negedge clk);
    re   = 1'b0;
    we   = 1'b0;
    done = 1'b1;
  end

endmodule
