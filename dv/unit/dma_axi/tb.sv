// kl_dma against a randomized AXI memory: every client request is checked for
// its data, error flags, rdata_last and wdone, and the bus for burst shape,
// the 4 KB rule, write ordering and the outstanding limit.
`timescale 1ns / 1ps
`include "kl_defs.vh"

module tb;
  parameter int GF_M_MAX = 4;

  localparam int RD = `KL_RD_CLIENTS;
  localparam int WR = `KL_WR_CLIENTS;
  localparam int DW = `KL_AXI_DW;
  localparam int REQUESTS = 40;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int seed;

  // DUT ports
  logic [`KL_AXI_IDW-1:0] awid, arid, bid, rid;
  logic [`KL_ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awlock, arlock;
  logic [3:0] awcache, arcache;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [DW-1:0] wdata, rdata;
  logic [`KL_AXI_SW-1:0] wstrb;

  logic [RD-1:0] rreq_valid, rreq_ready, rdata_valid, rdata_ready;
  logic [RD*`KL_ADDR_W-1:0] rreq_addr;
  logic [RD*`KL_LEN_W-1:0] rreq_beats;
  logic [DW-1:0] c_rdata;
  logic c_rdata_last, c_rdata_err;
  logic [WR-1:0] wreq_valid, wreq_ready, wdata_valid, wdata_ready, wdone_valid;
  logic [WR*`KL_ADDR_W-1:0] wreq_addr;
  logic [WR*`KL_LEN_W-1:0] wreq_beats;
  logic [WR*DW-1:0] c_wdata;
  logic [WR*`KL_AXI_SW-1:0] c_wstrb;
  logic wdone_err;
  logic halt, idle;

  // the unit's reset is registered as in kl_top, and its bus flops take rst_n
  logic unit_rst_n;

  kl_reset_reg u_reset_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(unit_rst_n)
  );

  kl_dma #(.GF_M_MAX(GF_M_MAX)) dut (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .bus_rst_n    (rst_n),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock (arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .s_rreq_valid (rreq_valid),
      .s_rreq_ready (rreq_ready),
      .s_rreq_addr  (rreq_addr),
      .s_rreq_beats (rreq_beats),
      .s_rdata_valid(rdata_valid),
      .s_rdata_ready(rdata_ready),
      .s_rdata      (c_rdata),
      .s_rdata_last (c_rdata_last),
      .s_rdata_err  (c_rdata_err),
      .s_wreq_valid (wreq_valid),
      .s_wreq_ready (wreq_ready),
      .s_wreq_addr  (wreq_addr),
      .s_wreq_beats (wreq_beats),
      .s_wdata_valid(wdata_valid),
      .s_wdata_ready(wdata_ready),
      .s_wdata      (c_wdata),
      .s_wstrb      (c_wstrb),
      .s_wdone_valid(wdone_valid),
      .s_wdone_err  (wdone_err),
      .halt         (halt),
      .idle         (idle)
  );

  // Processes below act just after each rising edge and read DUT outputs as
  // they were before it, so no simulator sees a race at the edge.
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // DUT outputs as they were before the last rising edge, for the processes
  // below that wait on the clock and then look at a handshake
  logic rready_seen, bready_seen;
  logic [RD-1:0] rreq_ready_seen;
  logic [WR-1:0] wreq_ready_seen;
  always @(negedge clk) begin
    rready_seen <= rready;
    bready_seen <= bready;
    rreq_ready_seen <= rreq_ready;
    wreq_ready_seen <= wreq_ready;
  end

  // ---------------------------------------------------------------------------
  // Memory model

  // read data is a function of the line, errors sit on a fixed set of lines
  function automatic logic [DW-1:0] pattern(input logic [27:0] line);
    return {line ^ 28'h5A5A5A5, 4'h3, ~line, 4'hC, line * 28'd7, 4'h9, line, 4'h1};
  endfunction

  function automatic bit error_line(input logic [27:0] line);
    return line[6:0] == 7'h15;
  endfunction

  logic [DW-1:0] memory[logic [27:0]];

  typedef struct {
    logic [`KL_AXI_IDW-1:0] id;
    logic [27:0] line;
    int beats;
  } burst_t;

  burst_t r_pending[RD][$];
  burst_t aw_queue[$];
  burst_t b_pending[WR][$];
  int rd_outstanding = 0;
  int wr_outstanding = 0;
  int errors = 0;
  int max_rd_out = 0;
  int max_wr_out = 0;

  task automatic fail(input string text);
    $error("%0t %s", $time, text);
    errors++;
  endtask

  task automatic check_burst(input logic [`KL_ADDR_W-1:0] addr, input logic [7:0] len,
                             input string kind);
    if (len > 15) fail($sformatf("%s len %0d above 15", kind, len));
    if (addr[3:0] != 0) fail($sformatf("%s address %h unaligned", kind, addr));
    if (addr[11:0] + (len + 1) * 16 > 4096)
      fail($sformatf("%s %h len %0d crosses 4 KB", kind, addr, len));
  endtask

  // Write slave modes. By default the slave takes W beats only for an
  // accepted AW. With +aw_waits_w it raises AWREADY only while AWVALID and
  // WVALID are both high, and with +w_first it takes W beats at any time and
  // raises AWREADY only once the whole burst's data has arrived. AXI4 allows
  // both, so the master must not wait for AWREADY before it offers WVALID.
  bit aw_waits_w;
  bit w_first;
  initial begin
    aw_waits_w = $test$plusargs("aw_waits_w");
    w_first = $test$plusargs("w_first");
  end

  typedef struct {
    logic [DW-1:0] data;
    logic [`KL_AXI_SW-1:0] strb;
    logic last;
  } beat_t;

  beat_t w_beats[$];
  int w_credit = 0;  // beats of accepted AWs not yet received
  int w_bursts = 0;  // complete W bursts received and not yet matched to an AW
  int aw_with_w = 0;  // AW handshakes with WVALID high

  // address channels, with random ready
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
    end else begin
      automatic bit aw_taken = awvalid && awready;
      automatic bit chance = ($urandom_range(0, 3) != 0);
      arready <= ($urandom_range(0, 3) != 0);
      if (arvalid && arready) begin
        burst_t b;
        check_burst(araddr, arlen, "AR");
        b.id = arid;
        b.line = araddr[31:4];
        b.beats = arlen + 1;
        r_pending[arid].push_back(b);
        rd_outstanding++;
        if (rd_outstanding > 8) fail("more than eight reads outstanding");
        if (rd_outstanding > max_rd_out) max_rd_out = rd_outstanding;
      end
      if (wvalid && wready) begin
        beat_t w;
        w.data = wdata;
        w.strb = wstrb;
        w.last = wlast;
        w_beats.push_back(w);
        if (!w_first) w_credit--;
        if (w_first && wlast) w_bursts++;
      end
      if (aw_taken) begin
        burst_t b;
        check_burst(awaddr, awlen, "AW");
        if (aw_waits_w && !wvalid) fail("AW taken without WVALID");
        if (wvalid) aw_with_w++;
        b.id = awid;
        b.line = awaddr[31:4];
        b.beats = awlen + 1;
        aw_queue.push_back(b);
        if (!w_first) w_credit += b.beats;
        if (w_first) w_bursts--;
        wr_outstanding++;
        if (wr_outstanding > 8) fail("more than eight writes outstanding");
        if (wr_outstanding > max_wr_out) max_wr_out = wr_outstanding;
      end

      // ready for the next cycle. AWREADY drops after a handshake in the
      // waiting modes, so every AW is taken on a fresh look at the valids.
      // With +aw_waits_w the beat offered must be the first of this AW's
      // burst and must still be offered next cycle, so every earlier burst
      // has to be complete and the beat must not be taken at this edge.
      if (aw_waits_w) begin
        awready <= chance && awvalid && wvalid && !(wvalid && wready) && w_credit == 0 && !aw_taken;
      end else if (w_first) begin
        awready <= chance && awvalid && w_bursts > 0 && !aw_taken;
      end else begin
        awready <= chance;
      end
      if (w_first) wready <= ($urandom_range(0, 3) != 0) && w_beats.size() < 64;
      else wready <= ($urandom_range(0, 3) != 0) && w_credit > 0;
    end
  end

  // a write address that waits this long is a deadlock, not back-pressure
  int aw_wait = 0;
  always @(posedge clk) begin
    aw_wait <= (rst_n && awvalid && !awready) ? aw_wait + 1 : 0;
    if (aw_wait == 2000)
      $fatal(
          1, "AWVALID waited 2000 cycles (WVALID %b, %0d W beats buffered)", wvalid, w_beats.size()
      );
  end

  // a new address may not appear once halt is seen
  logic halt_seen, arvalid_seen, awvalid_seen;
  always @(posedge clk) begin
    halt_seen <= halt;
    arvalid_seen <= arvalid;
    awvalid_seen <= awvalid;
    if (rst_n && halt_seen && arvalid && !arvalid_seen) fail("AR issued while halted");
    if (rst_n && halt_seen && awvalid && !awvalid_seen) fail("AW issued while halted");
  end

  // read responses, interleaved between IDs at burst granularity
  initial begin
    rvalid = 1'b0;
    rlast = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    forever begin
      int ids[$];
      tick();
      if (!rst_n) continue;
      ids = {};
      for (int c = 0; c < RD; c++) if (r_pending[c].size() != 0) ids.push_back(c);
      if (ids.size() == 0 || $urandom_range(0, 2) == 0) continue;
      begin
        automatic burst_t b = r_pending[ids[$urandom_range(0, ids.size()-1)]].pop_front();
        for (int beat = 0; beat < b.beats; beat++) begin
          while ($urandom_range(0, 3) == 0) tick();
          rvalid = 1'b1;
          rid = b.id;
          rdata = pattern(b.line + beat);
          rresp = error_line(b.line + beat) ? 2'b10 : 2'b00;
          rlast = (beat == b.beats - 1);
          tick();
          while (!rready_seen) tick();
          rvalid = 1'b0;
        end
        rd_outstanding--;
      end
    end
  end

  // write data in AW order, then a response per burst
  always @(posedge clk) begin
    while (rst_n && aw_queue.size() != 0 && w_beats.size() >= aw_queue[0].beats) begin
      automatic burst_t b = aw_queue.pop_front();
      automatic bit bad = 1'b0;
      for (int beat = 0; beat < b.beats; beat++) begin
        automatic beat_t w = w_beats.pop_front();
        automatic logic [DW-1:0] old = memory.exists(b.line + beat) ? memory[b.line+beat] : '0;
        for (int k = 0; k < 16; k++) if (w.strb[k]) old[k*8+:8] = w.data[k*8+:8];
        memory[b.line+beat] = old;
        if (w.last != (beat == b.beats - 1)) fail($sformatf("WLAST wrong on beat %0d", beat));
        if (error_line(b.line + beat)) bad = 1'b1;
      end
      b.beats = bad;
      b_pending[b.id].push_back(b);
    end
  end

  initial begin
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    forever begin
      int ids[$];
      tick();
      if (!rst_n) continue;
      ids = {};
      for (int c = 0; c < WR; c++) if (b_pending[c].size() != 0) ids.push_back(c);
      if (ids.size() == 0 || $urandom_range(0, 2) == 0) continue;
      begin
        automatic burst_t b = b_pending[ids[$urandom_range(0, ids.size()-1)]].pop_front();
        bvalid = 1'b1;
        bid = b.id;
        bresp = b.beats ? 2'b11 : 2'b00;
        tick();
        while (!bready_seen) tick();
        bvalid = 1'b0;
        wr_outstanding--;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read clients

  typedef struct {
    logic [27:0] line;
    int beats;
  } request_t;

  int reads_done [RD];
  int writes_done[WR];

  function automatic logic [27:0] random_line(input int region);
    automatic logic [27:0] line = 28'(region) << 20;
    line[19:0] = $urandom_range(0, 20'hFFFFF);
    // pull some requests up against a 4 KB boundary
    if ($urandom_range(0, 2) == 0) line[7:0] = 8'hFF - 8'($urandom_range(0, 20));
    return line;
  endfunction

  for (genvar c = 0; c < RD; c++) begin : g_reader
    request_t expected[$];
    int beat_index = 0;

    initial begin
      rreq_valid[c] = 1'b0;
      rreq_addr[c*32+:32] = '0;
      rreq_beats[c*16+:16] = '0;
      wait (rst_n);
      repeat (5) tick();
      for (int n = 0; n < REQUESTS; n++) begin
        request_t q;
        q.line  = random_line(c + 1);
        q.beats = ($urandom_range(0, 4) == 0) ? $urandom_range(17, 90) : $urandom_range(1, 16);
        while ($urandom_range(0, 3) != 0) tick();
        rreq_valid[c] = 1'b1;
        rreq_addr[c*32+:32] = {q.line, 4'd0};
        rreq_beats[c*16+:16] = 16'(q.beats);
        tick();
        while (!rreq_ready_seen[c]) tick();
        expected.push_back(q);
        rreq_valid[c] = 1'b0;
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        rdata_ready[c] <= 1'b0;
      end else begin
        rdata_ready[c] <= ($urandom_range(0, 2) != 0);
        if (rdata_valid[c] && rdata_ready[c]) begin
          if (expected.size() == 0) begin
            fail($sformatf("client %0d got data with no request", c));
          end else begin
            automatic logic [27:0] line = expected[0].line + beat_index;
            automatic bit last = (beat_index == expected[0].beats - 1);
            if (c_rdata !== pattern(line))
              fail($sformatf("client %0d line %h data %h", c, line, c_rdata));
            if (c_rdata_err !== error_line(line))
              fail($sformatf("client %0d line %h err %b", c, line, c_rdata_err));
            if (c_rdata_last !== last)
              fail($sformatf("client %0d line %h last %b", c, line, c_rdata_last));
            if (last) begin
              void'(expected.pop_front());
              beat_index = 0;
              reads_done[c]++;
            end else begin
              beat_index++;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write clients

  for (genvar c = 0; c < WR; c++) begin : g_writer
    request_t issued[$];
    logic [DW-1:0] beat_data[$];
    logic [15:0] beat_strb[$];
    logic [DW-1:0] model[logic [27:0]];

    initial begin
      automatic logic [27:0] next_line = 28'(c + 8) << 20;
      wreq_valid[c] = 1'b0;
      wreq_addr[c*32+:32] = '0;
      wreq_beats[c*16+:16] = '0;
      wait (rst_n);
      repeat (5) tick();
      for (int n = 0; n < REQUESTS; n++) begin
        request_t q;
        next_line += $urandom_range(0, 300);
        q.line  = next_line;
        q.beats = ($urandom_range(0, 4) == 0) ? $urandom_range(17, 70) : $urandom_range(1, 16);
        next_line += q.beats;
        for (int beat = 0; beat < q.beats; beat++) begin
          automatic logic [DW-1:0] value = {$urandom, $urandom, $urandom, $urandom};
          automatic logic [  15:0] strobe = ($urandom_range(0, 3) == 0) ? 16'($urandom) : 16'hFFFF;
          automatic logic [DW-1:0] merged = '0;
          for (int k = 0; k < 16; k++) if (strobe[k]) merged[k*8+:8] = value[k*8+:8];
          beat_data.push_back(value);
          beat_strb.push_back(strobe);
          model[q.line+beat] = merged;
        end
        while ($urandom_range(0, 3) != 0) tick();
        wreq_valid[c] = 1'b1;
        wreq_addr[c*32+:32] = {q.line, 4'd0};
        wreq_beats[c*16+:16] = 16'(q.beats);
        tick();
        while (!wreq_ready_seen[c]) tick();
        issued.push_back(q);
        wreq_valid[c] = 1'b0;
      end
    end

    // beats in request order, with gaps
    logic [DW-1:0] current_data;
    logic [15:0] current_strb;
    logic current_valid;
    always @(posedge clk) begin
      if (!rst_n) begin
        current_valid <= 1'b0;
      end else if (!current_valid || wdata_ready[c]) begin
        if (beat_data.size() != 0 && $urandom_range(0, 3) != 0) begin
          current_valid <= 1'b1;
          current_data  <= beat_data.pop_front();
          current_strb  <= beat_strb.pop_front();
        end else begin
          current_valid <= 1'b0;
        end
      end
    end

    assign wdata_valid[c] = current_valid;
    assign c_wdata[c*DW+:DW] = current_data;
    assign c_wstrb[c*16+:16] = current_strb;

    // completion: data in memory and the error flag of the whole request
    always @(posedge clk) begin
      if (rst_n && wdone_valid[c]) begin
        if (issued.size() == 0) begin
          fail($sformatf("writer %0d wdone with no request", c));
        end else begin
          automatic request_t q = issued.pop_front();
          automatic bit bad = 1'b0;
          for (int beat = 0; beat < q.beats; beat++) begin
            automatic logic [27:0] line = q.line + beat;
            if (error_line(line)) bad = 1'b1;
            if (!memory.exists(line) || memory[line] !== model[line])
              fail($sformatf("writer %0d line %h wrong in memory", c, line));
          end
          if (wdone_err !== bad) fail($sformatf("writer %0d wdone_err %b", c, wdone_err));
          writes_done[c]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence

  initial begin
    automatic int cycles = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    halt = 1'b0;
    repeat (4) tick();
    rst_n = 1'b1;

    // halt in the middle of traffic, then drain to idle
    repeat (3000) tick();
    halt = 1'b1;
    while (!idle) begin
      tick();
      cycles++;
      if (cycles > 5000) $fatal(1, "no idle while halted");
    end
    repeat (3) tick();
    if (rd_outstanding != 0 || wr_outstanding != 0 || aw_queue.size() != 0 || w_beats.size() != 0)
      fail("idle with bursts outstanding");
    repeat (200) tick();
    halt = 1'b0;

    // run to the end
    forever begin
      automatic bit all_done = 1'b1;
      tick();
      for (int c = 0; c < RD; c++) if (reads_done[c] != REQUESTS) all_done = 1'b0;
      for (int c = 0; c < WR; c++) if (writes_done[c] != REQUESTS) all_done = 1'b0;
      if (all_done) break;
    end
    repeat (20) tick();
    if (!idle) fail("not idle at the end");
    $display("max outstanding: %0d reads, %0d writes; %0d AW taken with WVALID high", max_rd_out,
             max_wr_out, aw_with_w);
    // a slave that takes an address only after its data keeps one write outstanding
    if (max_rd_out < 4 || max_wr_out < (w_first ? 1 : 2)) fail("traffic never built up");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) tick();
    $fatal(1, "watchdog expired");
  end

endmodule
