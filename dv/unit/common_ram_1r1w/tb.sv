// kl_ram_1r1w against an array model: independent ports, same-address
// read and write, read data held
module tb;

  parameter WIDTH = 32;
  parameter DEPTH = 256;
  parameter CYCLES = 20000;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg clk = 1'b0;
  reg rd_en = 1'b0;
  reg [AW-1:0] rd_addr = '0;
  wire [WIDTH-1:0] rd_data;
  reg wr_en = 1'b0;
  reg [AW-1:0] wr_addr = '0;
  reg [WIDTH-1:0] wr_data = '0;

  kl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .test_en(1'b0),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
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
  int collisions = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) word[i] = 1'($urandom);
    return word;
  endfunction

  // reference: a read beside a write of the same word sees the old word
  always @(posedge clk) begin
    if (rd_en) begin
      expected <= model[rd_addr];
      expected_known <= written[rd_addr];
      reads++;
      if (wr_en && wr_addr == rd_addr && written[rd_addr]) collisions++;
    end
    if (wr_en) begin
      model[wr_addr]   <= wr_data;
      written[wr_addr] <= 1'b1;
    end
  end

  always @(negedge clk) begin
    if (expected_known && rd_data !== expected) begin
      errors++;
      if (errors < 10) $error("rd_data %h, expected %h at %0t", rd_data, expected, $time);
    end
  end

  initial begin
    int cycle;
    int address;

    // fill every word once, reading behind the writes
    for (address = 0; address < DEPTH; address++) begin
      @(posedge clk);
      #1 wr_en = 1'b1;
      wr_addr = AW'(address);
      wr_data = random_word();
      rd_en   = (address > 0);
      rd_addr = AW'(address - 1);
    end

    // random traffic, with reads of the word being written
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1 wr_en = ($urandom_range(0, 2) != 0);
      wr_addr = AW'($urandom_range(0, DEPTH - 1));
      wr_data = random_word();
      rd_en   = ($urandom_range(0, 3) != 0);
      rd_addr = ($urandom_range(0, 3) == 0) ? wr_addr : AW'($urandom_range(0, DEPTH - 1));
    end
    @(posedge clk);
    #1 wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (2) @(posedge clk);

    if (reads < CYCLES / 2 || collisions < CYCLES / 20) begin
      errors++;
      $error("only %0d reads and %0d collisions", reads, collisions);
    end
    $display("reads %0d collisions %0d", reads, collisions);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
