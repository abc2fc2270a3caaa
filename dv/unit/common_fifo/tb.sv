// kl_fifo against a queue model, random valid and ready, reset in mid-traffic
module tb;

  parameter WIDTH = 8;
  parameter DEPTH = 4;
  parameter CYCLES = 20000;

  localparam CW = $clog2(DEPTH) + 1;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg s_valid = 1'b0;
  reg [WIDTH-1:0] s_data = '0;
  reg m_ready = 1'b0;
  wire s_ready;
  wire m_valid;
  wire [WIDTH-1:0] m_data;
  wire [CW-1:0] count;

  kl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  always #5 clk = ~clk;

  // watchdog
  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  // whether the word on the input was taken at the last edge
  reg s_ready_taken = 1'b0;
  always @(posedge clk) s_ready_taken <= s_valid && s_ready;

  logic [WIDTH-1:0] model[$];
  int errors = 0;
  int pushes = 0;
  int pops = 0;
  int full_pass = 0;
  int push_rate;
  int pop_rate;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors < 10) $error("%s at %0t", message, $time);
    end
  endtask

  // compare outputs with the model just before each edge
  always @(negedge clk) begin
    if (rst_n) begin
      check(count == CW'(model.size()), $sformatf("count %0d, model %0d", count, model.size()));
      check(m_valid == (model.size() != 0), "m_valid");
      check(s_ready == (model.size() < DEPTH || m_ready), "s_ready");
      if (m_valid && model.size() != 0)
        check(m_data == model[0], $sformatf("m_data %h, expected %h", m_data, model[0]));
    end
  end

  // model update on the edge
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      automatic bit pop = m_valid && m_ready;
      automatic bit push = s_valid && s_ready;
      if (push && pop && model.size() == DEPTH) full_pass++;
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(s_data);
        pushes++;
      end
    end
  end

  // stimulus: the sender holds its word until it is taken
  initial begin
    int cycle;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 2000 == 0) begin
        push_rate = $urandom_range(20, 100);
        pop_rate  = $urandom_range(20, 100);
      end
      @(posedge clk);
      #1;
      if (!s_valid || s_ready_taken) begin
        s_valid = ($urandom_range(1, 100) <= push_rate);
        s_data  = $urandom;
      end
      m_ready = ($urandom_range(1, 100) <= pop_rate);
      if (cycle == CYCLES / 2) begin
        rst_n   = 1'b0;
        s_valid = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
      end
    end
    m_ready = 1'b1;
    @(posedge clk);
    #1 s_valid = 1'b0;
    repeat (DEPTH + 2) @(posedge clk);
    #1;
    check(count == 0 && !m_valid, "FIFO did not drain");
    check(pushes > CYCLES / 4 && pops > CYCLES / 4, "too little traffic");
    check(full_pass > 0, "no push and pop while full");
    $display("pushes %0d pops %0d full passes %0d", pushes, pops, full_pass);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
