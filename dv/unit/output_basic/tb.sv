// kl_output: packing, result write, CRC check and completion against a model
`timescale 1ns / 1ps
`include "kl_defs.vh"

module tb;
  parameter int GF_M_MAX = 4;
  parameter integer LANES = 16;
  parameter integer EDGES = 6144;
  parameter integer MSG_W = 5;
  parameter integer JOBS = 60;
  localparam integer SYM_AW = $clog2(`KL_N_MAX / LANES);

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  reg                                 out_job_valid;
  wire                                out_job_ready;
  reg  [               `KL_TAG_W-1:0] out_job_tag;
  reg  [              `KL_RING_W-1:0] out_job_ring;
  reg  [              `KL_SLOT_W-1:0] out_job_slot;
  reg  [            `KL_STATUS_W-1:0] out_job_status;
  reg  [              `KL_ITER_W-1:0] out_job_iterations;
  reg  [            `KL_WEIGHT_W-1:0] out_job_weight;
  reg  [               `KL_LEN_W-1:0] out_job_s;
  reg  [              `KL_ADDR_W-1:0] out_job_dst;
  wire                                dec_rd_en;
  wire [                  SYM_AW-1:0] dec_rd_addr;
  reg  [         LANES*GF_M_MAX-1:0] dec_rd_data;
  wire                                dec_release_valid;
  reg  [    `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m;
  reg  [       `KL_SLOTS*`KL_Z_W-1:0] prof_z;
  reg  [      `KL_SLOTS*`KL_MB_W-1:0] prof_mb;
  reg  [      `KL_SLOTS*`KL_NB_W-1:0] prof_nb;
  reg  [`KL_SLOTS*`KL_CRC_TYPE_W-1:0] prof_crc;
  wire                                m_res_wreq_valid;
  reg                                 m_res_wreq_ready;
  wire [              `KL_ADDR_W-1:0] m_res_wreq_addr;
  wire [               `KL_LEN_W-1:0] m_res_wreq_beats;
  wire                                m_res_wdata_valid;
  reg                                 m_res_wdata_ready;
  wire [              `KL_AXI_DW-1:0] m_res_wdata;
  wire [              `KL_AXI_SW-1:0] m_res_wstrb;
  reg                                 m_res_wdone_valid;
  reg                                 m_res_wdone_err;
  wire                                done_valid;
  reg                                 done_ready;
  wire [               `KL_TAG_W-1:0] done_tag;
  wire [            `KL_STATUS_W-1:0] done_status;
  wire [              `KL_ITER_W-1:0] done_iterations;
  wire [            `KL_WEIGHT_W-1:0] done_weight;
  wire [               `KL_CRC_W-1:0] done_crc;
  wire                                done_crc_checked;
  wire                                done_crc_ok;
  wire                                busy;
  reg  [               `KL_RINGS-1:0] abort_mask;

  kl_output #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_out_job_valid     (out_job_valid),
      .s_out_job_ready     (out_job_ready),
      .s_out_job_tag       (out_job_tag),
      .s_out_job_ring      (out_job_ring),
      .s_out_job_slot      (out_job_slot),
      .s_out_job_status    (out_job_status),
      .s_out_job_iterations(out_job_iterations),
      .s_out_job_weight    (out_job_weight),
      .s_out_job_s         (out_job_s),
      .s_out_job_dst       (out_job_dst),
      .abort_ring          (abort_mask),
      .dec_rd_en           (dec_rd_en),
      .dec_rd_addr         (dec_rd_addr),
      .dec_rd_data         (dec_rd_data),
      .dec_release_valid   (dec_release_valid),
      .prof_gf_m           (prof_gf_m),
      .prof_z              (prof_z),
      .prof_mb             (prof_mb),
      .prof_nb             (prof_nb),
      .prof_crc            (prof_crc),
      .m_res_wreq_valid    (m_res_wreq_valid),
      .m_res_wreq_ready    (m_res_wreq_ready),
      .m_res_wreq_addr     (m_res_wreq_addr),
      .m_res_wreq_beats    (m_res_wreq_beats),
      .m_res_wdata_valid   (m_res_wdata_valid),
      .m_res_wdata_ready   (m_res_wdata_ready),
      .m_res_wdata         (m_res_wdata),
      .m_res_wstrb         (m_res_wstrb),
      .m_res_wdone_valid   (m_res_wdone_valid),
      .m_res_wdone_err     (m_res_wdone_err),
      .m_done_valid        (done_valid),
      .m_done_ready        (done_ready),
      .m_done_tag          (done_tag),
      .m_done_status       (done_status),
      .m_done_iterations   (done_iterations),
      .m_done_weight       (done_weight),
      .m_done_crc          (done_crc),
      .m_done_crc_checked  (done_crc_checked),
      .m_done_crc_ok       (done_crc_ok),
      .busy                (busy)
  );

  // Decision memory model
  reg [GF_M_MAX-1:0] decisions[0:`KL_N_MAX-1];
  integer lane;
  always @(posedge clk) begin
    if (dec_rd_en) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        dec_rd_data[lane*GF_M_MAX+:GF_M_MAX] <= decisions[dec_rd_addr*LANES+lane];
      end
    end
  end

  // Expected stream
  reg [7:0] expected_bytes[0:2047];
  reg [7:0] seen_bytes[0:2047];
  integer expected_len;
  integer seen_len;
  integer cycle;
  integer errors;
  integer releases;
  integer wreqs;
  integer expected_beats;
  reg inject_werr;
  reg full_rate;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle = cycle + 1;
      if (cycle > 2000000) $fatal(1, "watchdog: no progress");
    end
  end

  always @(posedge clk) if (dec_release_valid) releases = releases + 1;

  // DMA write model with random ready and a delayed done
  integer beats_left;
  integer done_delay;
  integer byte_index;
  always @(posedge clk) begin
    m_res_wreq_ready  <= full_rate || (($random & 3) != 0);
    m_res_wdone_valid <= 1'b0;
    m_res_wdone_err   <= 1'b0;
    if (m_res_wreq_valid && m_res_wreq_ready) begin
      wreqs = wreqs + 1;
      beats_left = m_res_wreq_beats;
      if (m_res_wreq_beats != expected_beats) begin
        $error("request of %0d beats, expected %0d", m_res_wreq_beats, expected_beats);
        errors = errors + 1;
      end
      if (m_res_wreq_addr != out_job_dst) begin
        $error("request address %h", m_res_wreq_addr);
        errors = errors + 1;
      end
    end
    if (m_res_wdata_valid && m_res_wdata_ready) begin
      for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1) begin
        if (m_res_wstrb[byte_index]) begin
          seen_bytes[seen_len] = m_res_wdata[byte_index*8+:8];
          seen_len = seen_len + 1;
        end
      end
      beats_left = beats_left - 1;
      if (beats_left == 0) done_delay = full_rate ? 1 : 1 + ($random & 7);
    end
    // as in the DMA, beats are taken only for a request already taken
    m_res_wdata_ready <= (beats_left > 0) && (full_rate || (($random & 3) != 0));
    if (done_delay > 0) begin
      done_delay = done_delay - 1;
      if (done_delay == 0) begin
        m_res_wdone_valid <= 1'b1;
        m_res_wdone_err   <= inject_werr;
      end
    end
  end

  // Job timing: cycles from acceptance to the decision release and to the
  // completion
  integer clock_count;
  integer accept_cycle;
  integer release_cycle;
  integer done_cycle;
  initial clock_count = 0;
  always @(posedge clk) begin
    clock_count = clock_count + 1;
    if (out_job_valid && out_job_ready) begin
      accept_cycle = clock_count;
      done_cycle   = 0;
    end
    if (dec_release_valid) release_cycle = clock_count;
    if (done_valid && done_cycle == 0) done_cycle = clock_count;
  end

  // Model helpers
  function [23:0] crc_model;
    input integer nbits;
    input integer width;
    integer i;
    reg [23:0] crc;
    reg bit_value;
    reg feedback;
    begin
      crc = 24'd0;
      for (i = 0; i < nbits; i = i + 1) begin
        bit_value = expected_bytes[i/8][i%8];
        feedback = (width == 24 ? crc[23] : crc[15]) ^ bit_value;
        crc = {crc[22:0], 1'b0};
        if (feedback) crc = crc ^ (width == 24 ? 24'h864CFB : 24'h001021);
        if (width == 16) crc[23:16] = 8'd0;
      end
      crc_model = crc;
    end
  endfunction

  // A negative measure_crc draws a random job. Otherwise the job has 1,536
  // symbols of the widest field, the given CRC type, status OK and a DMA at
  // full rate.
  task automatic run_job(input integer job, input integer measure_crc);
    integer m, z, mb, nb, k, s, l, total_bits, crc_type, crc_len, i, b;
    integer status_kind;
    reg [23:0] crc_value;
    reg [23:0] rx_value;
    reg [7:0] expect_status;
    reg corrupt;
    begin
      m = 2 + ($urandom % (GF_M_MAX - 1));
      z = 16 * (1 + ($urandom % 8));
      if (z % LANES != 0) z = LANES * (1 + ($urandom % (128 / LANES)));
      mb = 2 + ($urandom % 7);
      nb = mb + 1 + ($urandom % (16 - mb));
      k = (nb - mb) * z;
      crc_type = $urandom % 3;
      crc_len = (crc_type == 1) ? 16 : 24;
      s = $urandom % k;
      if (crc_type != 0 && (k - s) * m <= crc_len) s = 0;

      // the first jobs walk every bit offset of the CRC field with m = 3
      if (job < 16) begin
        m = 3;
        k = (nb - mb) * z;
        crc_type = 1 + (job % 2);
        crc_len = (crc_type == 1) ? 16 : 24;
        s = $urandom % (k / 2);
        while (((crc_len - (k - s) * m) & 7) != job / 2) s = s + 1;
      end

      // then, on a wide build, every offset with m = 5 and the even ones with m = 6
      if (GF_M_MAX > 4 && job >= 16 && job < 32) begin
        m = (job < 24) ? 5 : 6;
        k = (nb - mb) * z;
        crc_type = 1 + (job % 2);
        crc_len = (crc_type == 1) ? 16 : 24;
        s = $urandom % (k / 2);
        while (((crc_len - (k - s) * m) & 7) != ((m == 5) ? job - 16 : (job - 24) & 6)) s = s + 1;
      end
      if (measure_crc >= 0) begin
        m = (GF_M_MAX >= 6) ? 6 : 4;
        z = 128;
        mb = 4;
        nb = 16;
        k = 1536;
        s = 0;
        crc_type = measure_crc;
        crc_len = (crc_type == 1) ? 16 : 24;
      end
      l = k - s;
      total_bits = l * m;
      status_kind = $urandom % 8;
      corrupt = ($urandom % 3) == 0;
      inject_werr = ($urandom % 10) == 0;
      if (job < 16 || (GF_M_MAX > 4 && job < 32)) begin
        status_kind = 2 + (job % 6);
        inject_werr = 1'b0;
      end
      full_rate = (measure_crc >= 0);
      if (full_rate) begin
        status_kind = 4;
        corrupt = 1'b0;
        inject_werr = 1'b0;
      end

      // information bits with a valid CRC unless corrupted
      for (i = 0; i < (total_bits + 7) / 8; i = i + 1) expected_bytes[i] = $urandom;
      if (total_bits % 8 != 0)
        expected_bytes[total_bits/8] = expected_bytes[total_bits/8] & ((8'd1 << (total_bits % 8)) - 1);
      if (crc_type != 0) begin
        crc_value = crc_model(total_bits - crc_len, crc_len);
        for (i = 0; i < crc_len; i = i + 1) begin
          b = total_bits - crc_len + i;
          expected_bytes[b/8][b%8] = crc_value[crc_len-1-i];
        end
        if (corrupt) begin
          b = $urandom % total_bits;
          expected_bytes[b/8][b%8] = ~expected_bytes[b/8][b%8];
        end
        crc_value = crc_model(total_bits - crc_len, crc_len);
        rx_value  = 24'd0;
        for (i = 0; i < crc_len; i = i + 1) begin
          b = total_bits - crc_len + i;
          rx_value[crc_len-1-i] = expected_bytes[b/8][b%8];
        end
      end
      for (i = 0; i < `KL_N_MAX; i = i + 1) decisions[i] = $urandom;
      for (i = 0; i < l; i = i + 1) begin
        // bits at m and above are random and must not reach the stream
        decisions[i] = $urandom;
        for (b = 0; b < m; b = b + 1) decisions[i][b] = expected_bytes[(i*m+b)/8][(i*m+b)%8];
      end
      expected_len = (total_bits + 7) / 8;
      expected_beats = (total_bits + 127) / 128;

      prof_gf_m[3*1+:3] = m;
      prof_z[8*1+:8] = z;
      prof_mb[4*1+:4] = mb;
      prof_nb[5*1+:5] = nb;
      prof_crc[2*1+:2] = crc_type;

      if (status_kind == 0) expect_status = `KL_ST_DMA_READ_ERR;
      else if (status_kind == 1) expect_status = `KL_ST_OK;
      else if (status_kind < 4) expect_status = `KL_ST_NOT_CONVERGED;
      else expect_status = `KL_ST_OK;

      seen_len = 0;
      wreqs = 0;
      releases = 0;
      @(posedge clk);
      out_job_valid <= 1'b1;
      out_job_tag <= job;
      out_job_ring <= job >> 2;
      abort_mask <= (status_kind == 1) ? (4'b0001 << ((job >> 2) & 3)) : 4'b0000;
      out_job_slot <= 2'd1;
      out_job_status <= expect_status;
      out_job_iterations <= $urandom % 33;
      out_job_weight <= $urandom;
      out_job_s <= s;
      out_job_dst <= {$urandom, 4'h0};
      @(posedge clk);
      while (!out_job_ready) @(posedge clk);
      out_job_valid <= 1'b0;
      abort_mask <= 4'b0000;
      done_ready <= 1'b0;
      if (status_kind == 1) expect_status = `KL_ST_ABORTED;
      while (!done_valid) @(posedge clk);
      repeat ($urandom % 4) @(posedge clk);
      done_ready <= 1'b1;
      @(posedge clk);
      done_ready <= 1'b0;

      // check the completion
      if (done_tag != job[1:0] || done_iterations != out_job_iterations || done_weight != out_job_weight) begin
        $error("job %0d: tag/iterations/weight mismatch", job);
        errors = errors + 1;
      end
      if (expect_status == `KL_ST_DMA_READ_ERR || expect_status == `KL_ST_ABORTED) begin
        if (done_status != expect_status || wreqs != 0 || releases != 1 || done_crc_checked) begin
          $error("job %0d: error job status %0d seen %0d, wreqs %0d, releases %0d", job,
                 expect_status, done_status, wreqs, releases);
          errors = errors + 1;
        end
      end else begin
        if (inject_werr) expect_status = `KL_ST_DMA_WRITE_ERR;
        else if (expect_status == `KL_ST_OK && crc_type != 0 && corrupt && crc_value != rx_value)
          expect_status = `KL_ST_CRC_FAIL;
        if (done_status != expect_status) begin
          $error("job %0d: status expected %0d seen %0d (m=%0d l=%0d crc=%0d)", job, expect_status,
                 done_status, m, l, crc_type);
          errors = errors + 1;
        end
        if (seen_len != expected_len || wreqs != 1 || releases != 1) begin
          $error("job %0d: %0d bytes expected %0d, wreqs %0d, releases %0d", job, seen_len,
                 expected_len, wreqs, releases);
          errors = errors + 1;
        end
        for (i = 0; i < expected_len; i = i + 1) begin
          if (seen_bytes[i] !== expected_bytes[i]) begin
            $error("job %0d: byte %0d expected %h seen %h (m=%0d l=%0d)", job, i,
                   expected_bytes[i], seen_bytes[i], m, l);
            errors = errors + 1;
            i = expected_len;
          end
        end
        if (!inject_werr && crc_type != 0) begin
          if (!done_crc_checked || done_crc_ok != (crc_value == rx_value) ||
              done_crc != rx_value) begin
            $error("job %0d: crc checked %0d ok %0d value %h expected ok %0d value %h", job,
                   done_crc_checked, done_crc_ok, done_crc, crc_value == rx_value, rx_value);
            errors = errors + 1;
          end
        end else if (crc_type == 0 && (done_crc_checked || done_crc_ok)) begin
          $error("job %0d: crc flags without a CRC", job);
          errors = errors + 1;
        end
      end
      @(posedge clk);
    end
  endtask

  // A CRC job must take exactly as long as the same job without a CRC.
  integer plain_release;
  integer plain_done;
  integer crc_type_index;
  task automatic measure_jobs(input integer job);
    begin
      run_job(job, 0);
      plain_release = release_cycle - accept_cycle;
      plain_done = done_cycle - accept_cycle;
      $display("no CRC: %0d bytes, release after %0d cycles, completion after %0d", expected_len,
               plain_release, plain_done);
      for (crc_type_index = 1; crc_type_index <= 2; crc_type_index = crc_type_index + 1) begin
        run_job(job + crc_type_index, crc_type_index);
        $display("CRC-%0d: %0d bytes, release after %0d cycles, completion after %0d",
                 (crc_type_index == 1) ? 16 : 24, expected_len, release_cycle - accept_cycle,
                 done_cycle - accept_cycle);
        if (release_cycle - accept_cycle != plain_release || done_cycle - accept_cycle != plain_done) begin
          $error("CRC-%0d job slower than the same job without a CRC",
                 (crc_type_index == 1) ? 16 : 24);
          errors = errors + 1;
        end
      end
    end
  endtask

  integer job;
  initial begin
    errors = 0;
    full_rate = 1'b0;
    out_job_valid = 1'b0;
    abort_mask = 4'b0000;
    done_ready = 1'b0;
    done_delay = 0;
    beats_left = 0;
    prof_gf_m = 0;
    prof_z = 0;
    prof_mb = 0;
    prof_nb = 0;
    prof_crc = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (job = 0; job < JOBS; job = job + 1) run_job(job, -1);
    measure_jobs(JOBS);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end
endmodule
