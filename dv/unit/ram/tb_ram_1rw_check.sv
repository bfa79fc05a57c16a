// Random check of one one-port RAM wrapper shape against a shadow array.
module tb_ram_1rw_check #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 4000
) (
    input logic clk,
    output int unsigned errors,
    output logic done
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic req;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  wh_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk(clk),
      .req(req),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] shadow[DEPTH];
  logic [DEPTH-1:0] written;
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
    written = '0;
    expect_valid = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    // Fill every row first so that most reads have a known answer.
    for (int unsigned row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      req = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(row);
      wdata = random_word();
      shadow[row] = wdata;
      written[row] = 1'b1;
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
      req = $urandom_range(0, 9) < 8;
      we = $urandom_range(0, 9) < 4;
      addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
      if (req && we) begin
        shadow[addr] = wdata;
      end else if (req) begin
        expected = shadow[addr];
        expect_valid = 1'b1;
      end
    end
    if ((idle_cycles == 0) || (idle_changes * 10 < idle_cycles * 9)) begin
      errors++;
      $error("ERROR: %0dx%0d: data changed in %0d of %0d cycles after no read", DEPTH, WIDTH,
             idle_changes, idle_cycles);
    end
    @(negedge clk);
    req  = 1'b0;
    done = 1'b1;
  end

endmodule
