// kl_flop_table against two bit-vector banks: word loads into either bank
// while every read port looks up random entries of a random bank
module tb;

  parameter ENTRY_W = 5;
  parameter ENTRIES = 1024;
  parameter READ_PORTS = 2;
  parameter LOAD_W = 256;
  parameter CYCLES = 5000;

  localparam WORDS = (ENTRY_W * ENTRIES + LOAD_W - 1) / LOAD_W;
  localparam WORD_AW = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam ENTRY_AW = $clog2(ENTRIES);
  localparam BITS = WORDS * LOAD_W;

  reg clk = 1'b0;
  reg load_en = 1'b0;
  reg load_bank = 1'b0;
  reg [WORD_AW-1:0] load_word = '0;
  reg [LOAD_W-1:0] load_data = '0;
  reg read_bank = 1'b0;
  reg [READ_PORTS*ENTRY_AW-1:0] rd_addr = '0;
  wire [READ_PORTS*ENTRY_W-1:0] rd_data;

  kl_flop_table #(
      .ENTRY_W   (ENTRY_W),
      .ENTRIES   (ENTRIES),
      .READ_PORTS(READ_PORTS),
      .LOAD_W    (LOAD_W)
  ) dut (
      .clk      (clk),
      .test_en  (1'b0),
      .load_en  (load_en),
      .load_bank(load_bank),
      .load_word(load_word),
      .load_data(load_data),
      .read_bank(read_bank),
      .rd_addr  (rd_addr),
      .rd_data  (rd_data)
  );

  always #5 clk = ~clk;

  initial begin
    repeat (CYCLES + 2 * WORDS + 100) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  logic [BITS-1:0] bank[2];
  int errors = 0;
  int checks = 0;

  function automatic logic [LOAD_W-1:0] random_word();
    logic [LOAD_W-1:0] word;
    for (int i = 0; i < LOAD_W; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  always @(posedge clk) begin
    if (load_en) bank[load_bank][load_word*LOAD_W+:LOAD_W] <= load_data;
  end

  // reads are combinational: check every port just before the edge
  always @(negedge clk) begin
    for (int port = 0; port < READ_PORTS; port++) begin
      automatic int entry = rd_addr[port*ENTRY_AW+:ENTRY_AW];
      automatic logic [ENTRY_W-1:0] expected = bank[read_bank][entry*ENTRY_W+:ENTRY_W];
      if (entry < ENTRIES) begin
        checks++;
        if (rd_data[port*ENTRY_W+:ENTRY_W] !== expected) begin
          errors++;
          if (errors < 10)
            $error(
                "port %0d bank %0d entry %0d: %h, expected %h",
                port,
                read_bank,
                entry,
                rd_data[port*ENTRY_W+:ENTRY_W],
                expected
            );
        end
      end
    end
  end

  task automatic random_reads();
    read_bank = $urandom_range(0, 1);
    for (int port = 0; port < READ_PORTS; port++)
      rd_addr[port*ENTRY_AW+:ENTRY_AW] = ENTRY_AW'($urandom_range(0, ENTRIES - 1));
  endtask

  initial begin
    int cycle;
    int word;

    // fill both banks
    for (word = 0; word < 2 * WORDS; word++) begin
      @(posedge clk);
      #1 load_en = 1'b1;
      load_bank = (word >= WORDS);
      load_word = WORD_AW'(word % WORDS);
      load_data = random_word();
    end
    @(posedge clk);
    #1 load_en = 1'b0;

    // reloads of one bank while the other is read, and idle cycles
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1 load_en = ($urandom_range(0, 2) == 0);
      load_bank = $urandom_range(0, 1);
      load_word = WORD_AW'($urandom_range(0, WORDS - 1));
      load_data = random_word();
      random_reads();
    end
    @(posedge clk);
    #1 load_en = 1'b0;
    @(posedge clk);

    if (checks < CYCLES * READ_PORTS) begin
      errors++;
      $error("only %0d checks", checks);
    end
    $display("checks %0d", checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
