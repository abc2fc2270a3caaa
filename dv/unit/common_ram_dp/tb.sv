// kl_ram_dp against an array model, both ports random, no write collisions
module tb;

  parameter WIDTH = 6;
  parameter DEPTH = 64;
  parameter CYCLES = 20000;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg clk = 1'b0;
  reg a_en = 1'b0;
  reg a_we = 1'b0;
  reg [AW-1:0] a_addr = '0;
  reg [WIDTH-1:0] a_wdata = '0;
  wire [WIDTH-1:0] a_rdata;
  reg b_en = 1'b0;
  reg b_we = 1'b0;
  reg [AW-1:0] b_addr = '0;
  reg [WIDTH-1:0] b_wdata = '0;
  wire [WIDTH-1:0] b_rdata;

  kl_ram_dp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .test_en(1'b0),
      .a_en   (a_en),
      .a_we   (a_we),
      .a_addr (a_addr),
      .a_wdata(a_wdata),
      .a_rdata(a_rdata),
      .b_en   (b_en),
      .b_we   (b_we),
      .b_addr (b_addr),
      .b_wdata(b_wdata),
      .b_rdata(b_rdata)
  );

  always #5 clk = ~clk;

  initial begin
    repeat (CYCLES + DEPTH + 100) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] a_expected;
  logic [WIDTH-1:0] b_expected;
  bit a_known = 1'b0;
  bit b_known = 1'b0;
  int errors = 0;
  int reads = 0;

  // reference: reads see the words before this edge's writes
  always @(posedge clk) begin
    if (a_en && !a_we) begin
      a_expected <= model[a_addr];
      a_known <= 1'b1;
      reads++;
    end
    if (b_en && !b_we) begin
      b_expected <= model[b_addr];
      b_known <= 1'b1;
      reads++;
    end
    if (a_en && a_we) model[a_addr] <= a_wdata;
    if (b_en && b_we) model[b_addr] <= b_wdata;
  end

  always @(negedge clk) begin
    if ((a_known && a_rdata !== a_expected) || (b_known && b_rdata !== b_expected)) begin
      errors++;
      if (errors < 10)
        $error(
            "a %h (expected %h), b %h (expected %h) at %0t",
            a_rdata,
            a_expected,
            b_rdata,
            b_expected,
            $time
        );
    end
  end

  initial begin
    int cycle;
    int address;

    for (address = 0; address < DEPTH; address++) begin
      @(posedge clk);
      #1 a_en = 1'b1;
      a_we = 1'b1;
      a_addr = AW'(address);
      a_wdata = WIDTH'($urandom);
    end

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1 a_en = ($urandom_range(0, 3) != 0);
      a_we = ($urandom_range(0, 2) == 0);
      a_addr = AW'($urandom_range(0, DEPTH - 1));
      a_wdata = WIDTH'($urandom);
      b_en = ($urandom_range(0, 3) != 0);
      b_we = ($urandom_range(0, 2) == 0);
      b_addr = ($urandom_range(0, 3) == 0) ? a_addr : AW'($urandom_range(0, DEPTH - 1));
      b_wdata = WIDTH'($urandom);
      if (a_en && a_we && b_en && b_we && a_addr == b_addr) b_we = 1'b0;
    end
    @(posedge clk);
    #1 a_en = 1'b0;
    b_en = 1'b0;
    repeat (2) @(posedge clk);

    if (reads < CYCLES) begin
      errors++;
      $error("only %0d reads", reads);
    end
    $display("reads %0d", reads);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
