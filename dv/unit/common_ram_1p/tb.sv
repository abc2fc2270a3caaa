// kl_ram_1p against an array model: random reads and writes, read data held
module tb;

  parameter WIDTH = 32;
  parameter DEPTH = 256;
  parameter CYCLES = 20000;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg clk = 1'b0;
  reg en = 1'b0;
  reg we = 1'b0;
  reg [AW-1:0] addr = '0;
  reg [WIDTH-1:0] wdata = '0;
  wire [WIDTH-1:0] rdata;

  kl_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk  (clk),
      .test_en(1'b0),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  always #5 clk = ~clk;

  initial begin
    repeat (CYCLES + DEPTH + 100) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known = 1'b0;
  int errors = 0;
  int reads = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) word[i] = 1'($urandom);
    return word;
  endfunction

  // reference: data appears after a read and holds until the next one
  always @(posedge clk) begin
    if (en && !we) begin
      expected <= model[addr];
      expected_known <= written[addr];
      reads++;
    end
    if (en && we) begin
      model[addr]   <= wdata;
      written[addr] <= 1'b1;
    end
  end

  always @(negedge clk) begin
    if (expected_known && rdata !== expected) begin
      errors++;
      if (errors < 10) $error("rdata %h, expected %h at %0t", rdata, expected, $time);
    end
  end

  initial begin
    int cycle;
    int address;

    // fill every word once
    for (address = 0; address < DEPTH; address++) begin
      @(posedge clk);
      #1 en = 1'b1;
      we = 1'b1;
      addr = AW'(address);
      wdata = random_word();
    end

    // random traffic with idle cycles
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1 en = ($urandom_range(0, 3) != 0);
      we = ($urandom_range(0, 2) == 0);
      addr = AW'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
    end
    @(posedge clk);
    #1 en = 1'b0;
    repeat (2) @(posedge clk);

    if (reads < CYCLES / 3) begin
      errors++;
      $error("only %0d reads", reads);
    end
    $display("reads %0d", reads);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
