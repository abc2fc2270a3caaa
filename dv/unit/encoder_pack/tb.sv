// kl_encoder_pack against a bit-stream model, with a sink that stalls
module tb;
  parameter int GF_M_MAX = 4;

  parameter LANES = 16;
  parameter TRANSMISSIONS = 400;
  parameter CYCLE_LIMIT = 200000;
  parameter DEBUG = 0;

  localparam SYM_W = GF_M_MAX;
  localparam CNT_W = $clog2(LANES + 1);
  localparam BEAT_W = 128;
  localparam STRB_W = BEAT_W / 8;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg start = 1'b0;
  reg [2:0] gf_m = 3'd2;
  reg in_valid = 1'b0;
  reg [LANES*SYM_W-1:0] in_symbols = '0;
  reg [CNT_W-1:0] in_count = '0;
  reg in_last = 1'b0;
  reg out_ready = 1'b0;
  wire out_valid;
  wire [BEAT_W-1:0] out_data;
  wire [STRB_W-1:0] out_strb;
  wire flush_pending;

  kl_encoder_pack #(
      .LANES   (LANES),
      .GF_M_MAX(GF_M_MAX)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .gf_m         (gf_m),
      .in_valid     (in_valid),
      .in_symbols   (in_symbols),
      .in_count     (in_count),
      .in_last      (in_last),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .out_strb     (out_strb),
      .out_ready    (out_ready),
      .flush_pending(flush_pending)
  );

  always #5 clk = ~clk;

  // watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
  end

  int errors = 0;
  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors < 10) $error("%s at %0t", message, $time);
    end
  endtask

  // model: the bits of the transmission so far, and the beats they give
  bit stream[$];
  logic [BEAT_W-1:0] expected_data[$];
  logic [STRB_W-1:0] expected_strb[$];

  task automatic cut_beats(input bit last);
    logic [BEAT_W-1:0] data;
    int bytes;
    while (stream.size() >= BEAT_W) begin
      for (int b = 0; b < BEAT_W; b++) data[b] = stream.pop_front();
      expected_data.push_back(data);
      expected_strb.push_back('1);
    end
    if (last && stream.size() != 0) begin
      data  = '0;
      bytes = (stream.size() + 7) / 8;
      for (int b = 0; stream.size() != 0; b++) data[b] = stream.pop_front();
      expected_data.push_back(data);
      expected_strb.push_back(STRB_W'((1 << bytes) - 1));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && in_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane < in_count) begin
          for (int b = 0; b < gf_m; b++) stream.push_back(in_symbols[lane*SYM_W+b]);
        end
      end
      if (DEBUG) $display("%0t seg m=%0d count=%0d last=%0d bits=%0d", $time, gf_m, in_count, in_last, stream.size());
      cut_beats(in_last);
    end
  end

  // sink: compare every beat taken
  int beats = 0;
  int short_beats = 0;
  int flush_waits = 0;
  int held_beats = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (flush_pending && !out_ready) flush_waits++;
      if (out_valid && !out_ready) held_beats++;
      if (out_valid && out_ready) begin
        beats++;
        if (DEBUG) $display("%0t beat strb=%h", $time, out_strb);
        if (expected_data.size() == 0) begin
          check(1'b0, "beat with none expected");
        end else begin
          automatic logic [BEAT_W-1:0] data = expected_data.pop_front();
          automatic logic [STRB_W-1:0] strb = expected_strb.pop_front();
          if (strb != '1) short_beats++;
          check(out_strb == strb, $sformatf("strobes %h, expected %h", out_strb, strb));
          for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
            if (strb[byte_index])
              check(out_data[byte_index*8+:8] == data[byte_index*8+:8],
                    $sformatf("beat %0d byte %0d: %h, expected %h", beats, byte_index,
                              out_data[byte_index*8+:8], data[byte_index*8+:8]));
          end
        end
      end
    end
  end

  // Segments go in only in cycles where the sink is ready, as the encoder's
  // credit check guarantees. The sink stalls in the other cycles. Inputs change
  // one step after the edge, so the loops below read settled outputs.
  task automatic idle_cycle(input bit stall);
    in_valid  <= 1'b0;
    out_ready <= !stall;
    @(posedge clk);
    #1;
  endtask

  task automatic send(input int count, input bit last);
    while ($urandom_range(0, 99) < 30) idle_cycle($urandom_range(0, 1));
    in_valid <= 1'b1;
    out_ready <= 1'b1;
    for (int i = 0; i < LANES * SYM_W; i += 32) in_symbols[i+:32] <= $urandom;
    in_count <= CNT_W'(count);
    in_last  <= last;
    @(posedge clk);
    #1;
    in_valid <= 1'b0;
  endtask

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    for (int job = 0; job < TRANSMISSIONS; job++) begin
      automatic int segments = $urandom_range(1, 14);
      gf_m  <= 3'($urandom_range(2, GF_M_MAX));
      start <= 1'b1;
      @(posedge clk);
      #1;
      start <= 1'b0;
      stream.delete();
      for (int segment = 0; segment < segments; segment++) begin
        automatic bit last = (segment == segments - 1);
        automatic int count = ($urandom_range(0, 3) == 0 || last) ? $urandom_range(1, LANES) : LANES;
        send(count, last);
      end
      // drain with a stalling sink before the next start, which drops a held beat
      while (out_valid || flush_pending || expected_data.size() != 0)
        idle_cycle($urandom_range(0, 99) < 40);
    end
    repeat (4) idle_cycle(1'b0);

    check(expected_data.size() == 0, "beats missing at the end");
    check(short_beats > 0, "no short beat");
    check(flush_waits > 0, "no flush waited on the sink");
    check(held_beats > 0, "no beat held by the sink");
    $display("%0d transmissions, %0d beats, %0d short, %0d flush waits, %0d held beats",
             TRANSMISSIONS, beats, short_beats, flush_waits, held_beats);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
