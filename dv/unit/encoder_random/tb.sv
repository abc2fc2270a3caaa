// kl_encoder: random codes, shortening, puncturing and repetition against a
// Gaussian-elimination encoder and the rate-matching rule written here
`timescale 1ns / 1ps
`include "kl_defs.vh"

module tb;
  parameter int GF_M_MAX = 4;
  parameter integer LANES = 16;
  parameter integer EDGES = 6144;
  parameter integer MSG_W = 5;
  parameter integer JOBS = 60;

  `include "kl_params.vh"
  `include "kl_profile_gen.svh"

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  reg                             job_valid = 1'b0;
  wire                            job_ready;
  reg  [           `KL_TAG_W-1:0] job_tag = '0;
  reg  [          `KL_RING_W-1:0] job_ring = '0;
  reg  [          `KL_SLOT_W-1:0] job_slot = '0;
  reg  [           `KL_LEN_W-1:0] job_e = '0;
  reg  [           `KL_LEN_W-1:0] job_k0 = '0;
  reg  [           `KL_LEN_W-1:0] job_s = '0;
  reg  [           `KL_LEN_W-1:0] job_p = '0;
  reg  [           `KL_LEN_W-1:0] job_t = '0;
  reg  [          `KL_ADDR_W-1:0] job_src = '0;
  reg  [          `KL_ADDR_W-1:0] job_dst = '0;
  wire                            done_valid;
  reg                             done_ready = 1'b0;
  wire [           `KL_TAG_W-1:0] done_tag;
  wire [        `KL_STATUS_W-1:0] done_status;
  reg  [           `KL_RINGS-1:0] abort_ring = '0;
  reg  [`KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m = '0;
  reg  [   `KL_SLOTS*`KL_Z_W-1:0] prof_z = '0;
  reg  [  `KL_SLOTS*`KL_MB_W-1:0] prof_mb = '0;
  reg  [  `KL_SLOTS*`KL_NB_W-1:0] prof_nb = '0;
  reg  [`KL_SLOTS*`KL_CIRC_W-1:0] prof_ncirc = '0;
  reg  [`KL_SLOTS*`KL_NB_MAX-1:0] prof_punct = '0;
  wire [          `KL_SLOT_W-1:0] list_b_slot;
  wire [          `KL_CIRC_W-1:0] list_b_index;
  wire [     `KL_ROW_ENTRY_W-1:0] list_b_row_entry;
  wire                            m_enci_rreq_valid;
  reg                             m_enci_rreq_ready = 1'b0;
  wire [          `KL_ADDR_W-1:0] m_enci_rreq_addr;
  wire [           `KL_LEN_W-1:0] m_enci_rreq_beats;
  reg                             m_enci_rdata_valid = 1'b0;
  wire                            m_enci_rdata_ready;
  reg  [          `KL_AXI_DW-1:0] m_enci_rdata = '0;
  reg                             m_enci_rdata_last = 1'b0;
  reg                             m_enci_rdata_err = 1'b0;
  wire                            m_enco_wreq_valid;
  reg                             m_enco_wreq_ready = 1'b0;
  wire [          `KL_ADDR_W-1:0] m_enco_wreq_addr;
  wire [           `KL_LEN_W-1:0] m_enco_wreq_beats;
  wire                            m_enco_wdata_valid;
  reg                             m_enco_wdata_ready = 1'b0;
  wire [          `KL_AXI_DW-1:0] m_enco_wdata;
  wire [          `KL_AXI_SW-1:0] m_enco_wstrb;
  reg                             m_enco_wdone_valid = 1'b0;
  reg                             m_enco_wdone_err = 1'b0;
  wire                            busy;

  kl_encoder #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) dut (
      .clk               (clk),
      .test_en           (1'b0),
      .rst_n             (rst_n),
      .s_job_valid       (job_valid),
      .s_job_ready       (job_ready),
      .s_job_tag         (job_tag),
      .s_job_ring        (job_ring),
      .s_job_slot        (job_slot),
      .s_job_e           (job_e),
      .s_job_k0          (job_k0),
      .s_job_s           (job_s),
      .s_job_p           (job_p),
      .s_job_t           (job_t),
      .s_job_src         (job_src),
      .s_job_dst         (job_dst),
      .m_done_valid      (done_valid),
      .m_done_ready      (done_ready),
      .m_done_tag        (done_tag),
      .m_done_status     (done_status),
      .abort_ring        (abort_ring),
      .prof_gf_m         (prof_gf_m),
      .prof_z            (prof_z),
      .prof_mb           (prof_mb),
      .prof_nb           (prof_nb),
      .prof_ncirc        (prof_ncirc),
      .prof_punct        (prof_punct),
      .list_b_slot       (list_b_slot),
      .list_b_index      (list_b_index),
      .list_b_row_entry  (list_b_row_entry),
      .m_enci_rreq_valid (m_enci_rreq_valid),
      .m_enci_rreq_ready (m_enci_rreq_ready),
      .m_enci_rreq_addr  (m_enci_rreq_addr),
      .m_enci_rreq_beats (m_enci_rreq_beats),
      .m_enci_rdata_valid(m_enci_rdata_valid),
      .m_enci_rdata_ready(m_enci_rdata_ready),
      .m_enci_rdata      (m_enci_rdata),
      .m_enci_rdata_last (m_enci_rdata_last),
      .m_enci_rdata_err  (m_enci_rdata_err),
      .m_enco_wreq_valid (m_enco_wreq_valid),
      .m_enco_wreq_ready (m_enco_wreq_ready),
      .m_enco_wreq_addr  (m_enco_wreq_addr),
      .m_enco_wreq_beats (m_enco_wreq_beats),
      .m_enco_wdata_valid(m_enco_wdata_valid),
      .m_enco_wdata_ready(m_enco_wdata_ready),
      .m_enco_wdata      (m_enco_wdata),
      .m_enco_wstrb      (m_enco_wstrb),
      .m_enco_wdone_valid(m_enco_wdone_valid),
      .m_enco_wdone_err  (m_enco_wdone_err),
      .busy              (busy)
  );

  int errors = 0;
  int checks = 0;

  task automatic expect_value(input string what, input longint got, input longint expected);
    checks++;
    if (got != expected) begin
      errors++;
      if (errors < 20) $error("%s: got %0d, expected %0d", what, got, expected);
    end
  endtask

  initial begin
    #20000000;
    $fatal(1, "watchdog: test did not finish");
  end

  // ---------------------------------------------------------------------------
  // GF(2^m) for every field of the build, from the polynomials

  function automatic int field_poly(int m);
    case (m)
      2: return 'b111;  // x^2 + x + 1
      3: return 'b1011;  // x^3 + x + 1
      4: return 'b10011;  // x^4 + x + 1
      5: return 'b100101;  // x^5 + x^2 + 1
      6: return 'b1000011;  // x^6 + x + 1
      default: $fatal(1, "no field of degree %0d", m);
    endcase
  endfunction

  function automatic int field_mul(int m, int a, int b);
    int product = 0;
    for (int i = 0; i < m; i++) begin
      if ((b >> i) & 1) product ^= a << i;
    end
    for (int i = 2 * m - 2; i >= m; i--) begin
      if ((product >> i) & 1) product ^= field_poly(m) << (i - m);
    end
    return product;
  endfunction

  function automatic int field_inv(int m, int a);
    for (int x = 1; x < (1 << m); x++) begin
      if (field_mul(m, a, x) == 1) return x;
    end
    $fatal(1, "no inverse of %0d in GF(2^%0d)", a, m);
  endfunction

  // Move a profile to GF(2^m) with new labels, keeping its parity part solvable
  function automatic void set_field(kl_profile p, int m);
    int lower;
    int diag;
    p.m = m;
    do begin
      lower = 1;
      diag = 1;
      for (int i = 0; i < p.c; i++) begin
        p.label[i] = $urandom_range(1, (1 << m) - 1);
        if (p.col[i] >= p.info_cols()) begin
          if (p.row[i] == p.col[i] - p.info_cols()) diag = field_mul(m, diag, p.label[i]);
          else lower = field_mul(m, lower, p.label[i]);
        end
      end
    end while (lower == diag);
  endfunction

  // A code of the given field and sizes. Each information column sits on two
  // or three distinct rows, and the parity part is the staircase.
  function automatic kl_profile sized_profile(int m, int z, int mb, int nb);
    kl_profile p = new();
    int ninfo = nb - mb;
    int entries = 0;
    int rows[$];
    p.z  = z;
    p.mb = mb;
    p.nb = nb;
    for (int r = 0; r < mb; r++) rows.push_back(r);
    rows.shuffle();
    foreach (rows[index]) begin
      automatic int r = rows[index];
      int cols[$];
      for (int j = 0; j < ninfo; j++) begin
        if (r == j % mb || r == (j + 1) % mb || (mb > 3 && r == (j + 3) % mb && j % 2 == 0))
          cols.push_back(j);
      end
      cols.push_back(ninfo + r);
      cols.push_back(ninfo + (r + mb - 1) % mb);
      cols.shuffle();
      foreach (cols[q]) begin
        p.row[entries]   = r;
        p.col[entries]   = cols[q];
        p.shift[entries] = (cols[q] >= ninfo) ? 0 : $urandom_range(0, z - 1);
        entries++;
      end
    end
    p.c = entries;
    set_field(p, m);
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // Profile records and list port B, served from the slot's profile

  bit [`KL_ROW_ENTRY_W-1:0] row_table[4][64];

  function automatic bit [`KL_ROW_ENTRY_W-1:0] row_entry_of(kl_profile p, int i);
    bit [`KL_ROW_ENTRY_W-1:0] entry = '0;
    entry[`KL_RE_ROW_LSB+:`KL_ROW_W] = p.row[i];
    entry[`KL_RE_COL_LSB+:`KL_COL_W] = p.col[i];
    entry[`KL_RE_SHIFT_LSB+:`KL_SHIFT_W] = p.shift[i];
    entry[`KL_RE_LABEL_LSB+:GF_M_MAX] = p.label[i];
    entry[`KL_RE_FIRST_BIT] = (i == 0) || (p.row[i] != p.row[i-1]);
    entry[`KL_RE_LAST_BIT] = (i == p.c - 1) || (p.row[i] != p.row[i+1]);
    entry[`KL_RE_DEG_LSB+:`KL_DEG_W] = p.row_degree(p.row[i]);
    return entry;
  endfunction

  assign list_b_row_entry = row_table[list_b_slot][list_b_index];

  function automatic void install(int slot, kl_profile p, int punct);
    for (int i = 0; i < 64; i++) begin
      // entries past the circulant count are junk, which the encoder must never use
      row_table[slot][i] = (i < p.c) ? row_entry_of(p, i) : `KL_ROW_ENTRY_W'({$urandom, $urandom});
    end
    prof_gf_m[3*slot+:3] = p.m;
    prof_z[8*slot+:8] = p.z;
    prof_mb[4*slot+:4] = p.mb;
    prof_nb[5*slot+:5] = p.nb;
    prof_ncirc[6*slot+:6] = p.c;
    prof_punct[16*slot+:16] = punct;
  endfunction

  // ---------------------------------------------------------------------------
  // Model encoder: partial syndromes, then Gaussian elimination per z

  int codeword[2048];

  function automatic void encode(kl_profile p, int info[2048], int k_info);
    int k = (p.nb - p.mb) * p.z;
    for (int v = 0; v < k; v++) codeword[v] = (v < k_info) ? info[v] : 0;
    for (int z = 0; z < p.z; z++) begin
      int a[8][9];
      // parity matrix and right-hand side of every row for this z
      for (int r = 0; r < p.mb; r++) for (int j = 0; j <= p.mb; j++) a[r][j] = 0;
      for (int i = 0; i < p.c; i++) begin
        int r = p.row[i];
        if (p.col[i] < p.nb - p.mb) begin
          a[r][p.mb] ^= field_mul(p.m, p.label[i], codeword[p.col[i]*p.z+(z+p.shift[i])%p.z]);
        end else begin
          a[r][p.col[i]-(p.nb-p.mb)] = p.label[i];
        end
      end
      // elimination
      for (int j = 0; j < p.mb; j++) begin
        int pivot = -1;
        int inverse;
        for (int r = j; r < p.mb; r++) if (pivot < 0 && a[r][j] != 0) pivot = r;
        if (pivot < 0) $fatal(1, "model: singular parity part");
        for (int q = 0; q <= p.mb; q++) begin
          int swap = a[j][q];
          a[j][q] = a[pivot][q];
          a[pivot][q] = swap;
        end
        inverse = field_inv(p.m, a[j][j]);
        for (int q = 0; q <= p.mb; q++) a[j][q] = field_mul(p.m, a[j][q], inverse);
        for (int r = 0; r < p.mb; r++) begin
          if (r != j && a[r][j] != 0) begin
            int factor = a[r][j];
            for (int q = 0; q <= p.mb; q++) a[r][q] ^= field_mul(p.m, factor, a[j][q]);
          end
        end
      end
      for (int j = 0; j < p.mb; j++) codeword[(p.nb-p.mb+j)*p.z+z] = a[j][p.mb];
    end
  endfunction

  // every check of H c sums to zero
  function automatic int syndrome_weight(kl_profile p, int word[2048]);
    int weight = 0;
    for (int r = 0; r < p.mb; r++) begin
      for (int z = 0; z < p.z; z++) begin
        int sum = 0;
        for (int i = 0; i < p.c; i++) begin
          if (p.row[i] == r)
            sum ^= field_mul(p.m, p.label[i], word[p.col[i]*p.z+(p.shift[i]+z)%p.z]);
        end
        if (sum != 0) weight++;
      end
    end
    return weight;
  endfunction

  // circular buffer of the rate matching
  int buffer_symbols[$];

  function automatic void make_buffer(kl_profile p, int s, int pt, int punct);
    int k = (p.nb - p.mb) * p.z;
    int n = p.nb * p.z;
    buffer_symbols.delete();
    for (int v = 0; v < n; v++) begin
      bit shortened = (v >= k - s) && (v < k);
      bit punctured = ((punct >> (v / p.z)) & 1) || (v >= n - pt);
      if (!shortened && !punctured) buffer_symbols.push_back(v);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Memory models

  bit [127:0] info_beats[$];
  int read_error_beat = -1;
  int stall_percent = 10;
  int read_sent = 0;
  int read_asked = 0;
  int request_left = 0;
  int request_beats[$];

  // Up to four requests queued, as in the DMA, each asking for the beats that
  // follow the last. A beat offered must be taken in that cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      m_enci_rreq_ready  <= 1'b0;
      m_enci_rdata_valid <= 1'b0;
      request_beats.delete();
      request_left = 0;
    end else begin
      if (job_valid && job_ready) begin
        read_asked = 0;
        read_sent  = 0;
      end
      m_enci_rreq_ready <= (request_beats.size() < 3) && ($urandom_range(0, 99) >= stall_percent);
      if (m_enci_rreq_valid && m_enci_rreq_ready) begin
        expect_value("read address", m_enci_rreq_addr, job_src + 16 * read_asked);
        if (m_enci_rreq_beats == 0 || m_enci_rreq_beats > 2 * `KL_BURST_MAX)
          $error("read request of %0d beats", m_enci_rreq_beats);
        if (read_asked + m_enci_rreq_beats > info_beats.size())
          $error("read of %0d beats past %0d information beats", read_asked + m_enci_rreq_beats,
                 info_beats.size());
        request_beats.push_back(m_enci_rreq_beats);
        read_asked += m_enci_rreq_beats;
      end
      if (m_enci_rdata_valid && !m_enci_rdata_ready) $error("information beat waits");
      if (m_enci_rdata_valid && m_enci_rdata_ready) begin
        read_sent++;
        request_left--;
      end
      if (request_left == 0 && request_beats.size() != 0) request_left = request_beats.pop_front();
      if (!m_enci_rdata_valid || m_enci_rdata_ready) begin
        if (request_left > 0 && $urandom_range(0, 99) >= stall_percent) begin
          m_enci_rdata_valid <= 1'b1;
          m_enci_rdata <= info_beats[read_sent];
          m_enci_rdata_last <= (request_left == 1);
          m_enci_rdata_err <= (read_sent == read_error_beat);
        end else begin
          m_enci_rdata_valid <= 1'b0;
          m_enci_rdata <= {$urandom, $urandom, $urandom, $urandom};
          m_enci_rdata_last <= $urandom_range(0, 1);
          m_enci_rdata_err <= $urandom_range(0, 1);
        end
      end
    end
  end

  // 8,192 symbols of up to 6 bits
  localparam int OUT_BYTES = 6160;

  bit [7:0] out_bytes[OUT_BYTES];
  bit out_written[OUT_BYTES];
  int write_beats = 0;
  int write_taken = 0;
  bit writing = 0;
  bit write_error = 0;
  int wdone_delay = -1;
  int write_requests = 0;
  int max_beat_gap = 0;
  int beat_gap = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_enco_wreq_ready  <= 1'b0;
      m_enco_wdata_ready <= 1'b0;
      m_enco_wdone_valid <= 1'b0;
      writing = 0;
      wdone_delay = -1;
    end else begin
      m_enco_wreq_ready  <= ($urandom_range(0, 99) >= stall_percent);
      m_enco_wdata_ready <= ($urandom_range(0, 99) >= stall_percent);
      m_enco_wdone_valid <= 1'b0;
      m_enco_wdone_err   <= $urandom_range(0, 1);
      if (m_enco_wreq_valid && m_enco_wreq_ready) begin
        if (writing) $error("second transmission write");
        expect_value("write address", m_enco_wreq_addr, job_dst);
        writing = 1;
        write_beats = m_enco_wreq_beats;
        write_taken = 0;
        write_requests++;
      end
      if (writing && m_enco_wdata_valid && m_enco_wdata_ready) begin
        for (int b = 0; b < 16; b++) begin
          if (m_enco_wstrb[b]) begin
            automatic int address = 16 * write_taken + b;
            if (address >= OUT_BYTES || out_written[address]) begin
              $error("byte %0d written twice or out of range", address);
              errors++;
            end else begin
              out_bytes[address]   = m_enco_wdata[8*b+:8];
              out_written[address] = 1;
            end
          end
        end
        write_taken++;
        if (write_taken == write_beats) begin
          writing = 0;
          wdone_delay = $urandom_range(0, 8);
        end
      end else if (!writing && m_enco_wdata_valid) begin
        $error("write beat without a request");
        errors++;
      end
      if (wdone_delay == 0) begin
        m_enco_wdone_valid <= 1'b1;
        m_enco_wdone_err   <= write_error;
      end
      if (wdone_delay >= 0) wdone_delay--;
    end
  end

  // ---------------------------------------------------------------------------
  // One job

  int abort_cycle = -1;
  int abort_after_request = -1;
  int abort_after_beat = -1;
  int aborts = 0;
  int reset_cycle = -1;
  bit reset_in_done = 0;
  bit after_reset = 0;
  int resets = 0;

  // A reset of the given number of edges, with the memory models reset
  // alongside, and the caller's next job in the first cycle after it
  task automatic pulse_reset(input int edges);
    rst_n <= 1'b0;
    repeat (edges) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    expect_value("not busy after reset", busy, 0);
    expect_value("no request after reset", m_enci_rreq_valid || m_enco_wreq_valid, 0);
    expect_value("no beat after reset", m_enco_wdata_valid, 0);
    expect_value("no done after reset", done_valid, 0);
    after_reset = 1;
    resets++;
  endtask

  task automatic run_job(input kl_profile p, input int slot, input int s, input int pt,
                         input int punct, input int k0, input int e, input int expected_status,
                         input bit check_parity);
    int k = (p.nb - p.mb) * p.z;
    int n = p.nb * p.z;
    int info[2048];
    int info_bits;
    int t;
    int out_len;
    int tag = $urandom_range(0, 3);
    int ring = $urandom_range(0, 3);
    int cycles = 0;
    int request_cycle = -1;
    int beats_taken = 0;
    bit beat_taken;
    int errors_before = errors;
    bit abort_check = 0;
    bit aborted = 0;

    install(slot, p, punct);
    make_buffer(p, s, pt, punct);
    t = buffer_symbols.size();

    // information and its packed stream, with garbage after the last bit
    info_bits = (k - s) * p.m;
    info_beats.delete();
    for (int b = 0; b < (info_bits + 127) / 128; b++) begin
      info_beats.push_back({$urandom, $urandom, $urandom, $urandom});
    end
    for (int v = 0; v < k - s; v++) begin
      info[v] = $urandom_range(0, (1 << p.m) - 1);
      for (int bit_index = 0; bit_index < p.m; bit_index++) begin
        int position = v * p.m + bit_index;
        info_beats[position/128][position%128] = (info[v] >> bit_index) & 1;
      end
    end
    for (int position = info_bits; position < 8 * ((info_bits + 7) / 8); position++) begin
      info_beats[position/128][position%128] = 1'b0;
    end
    encode(p, info, k - s);
    expect_value("model syndrome", syndrome_weight(p, codeword), 0);

    for (int i = 0; i < OUT_BYTES; i++) out_written[i] = 0;

    job_valid <= 1'b1;
    job_tag   <= tag;
    job_ring  <= ring;
    job_slot  <= slot;
    job_e     <= e;
    job_k0    <= k0;
    job_s     <= s;
    job_p     <= pt;
    job_t     <= t;
    job_src   <= {$urandom_range(0, 'hFFFF), 4'h0};
    job_dst   <= {$urandom_range(0, 'hFFFF), 4'h0};
    begin
      int waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!job_ready);
      if (after_reset) expect_value("job taken in the first cycle after reset", waited, 1);
      after_reset = 0;
    end
    job_valid <= 1'b0;

    // an abort counts when the job had not reached its done state by then
    while (!done_valid) begin
      @(posedge clk);
      cycles++;
      if (abort_check) begin
        aborted = !done_valid;
        abort_check = 0;
      end
      if (request_cycle < 0 && m_enci_rreq_valid && m_enci_rreq_ready) request_cycle = cycles;
      beat_taken = m_enci_rdata_valid && m_enci_rdata_ready;
      if (beat_taken) beats_taken++;
      if (cycles == abort_cycle ||
          (abort_after_request >= 0 && cycles == request_cycle + abort_after_request) ||
          (beat_taken && beats_taken == abort_after_beat + 1)) begin
        abort_ring[ring] <= 1'b1;
        abort_check = 1;
      end

      // a reset in mid-job
      if (cycles == reset_cycle) begin
        pulse_reset(3);
        return;
      end
    end

    // a reset of one edge while the done waits to be taken
    if (reset_in_done) begin
      @(posedge clk);
      pulse_reset(1);
      abort_ring <= '0;
      return;
    end

    if (aborted) begin
      expected_status = `KL_ST_ABORTED;
      aborts++;
    end
    repeat ($urandom_range(0, 3)) @(posedge clk);
    done_ready <= 1'b1;
    @(posedge clk);
    done_ready <= 1'b0;
    abort_ring <= '0;
    expect_value("done tag", done_tag, tag);
    expect_value("done status", done_status, expected_status);
    if (expected_status != `KL_ST_OK) return;

    // transmission bytes against the rate-matching rule
    out_len = (e * p.m + 7) / 8;
    for (int byte_index = 0; byte_index < out_len; byte_index++) begin
      bit [7:0] expected = 0;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        int position = 8 * byte_index + bit_index;
        int i = position / p.m;
        if (i < e) begin
          int symbol = codeword[buffer_symbols[(k0+i)%t]];
          expected[bit_index] = (symbol >> (position % p.m)) & 1;
        end
      end
      if (!out_written[byte_index]) begin
        errors++;
        if (errors < 20) $error("byte %0d not written", byte_index);
      end
      expect_value($sformatf("transmission byte %0d", byte_index), out_bytes[byte_index], expected);
    end
    for (int byte_index = out_len; byte_index < OUT_BYTES; byte_index++) begin
      if (out_written[byte_index]) begin
        errors++;
        if (errors < 20) $error("byte %0d written past the end", byte_index);
      end
    end

    if (errors != errors_before) begin
      $display("failed job: m %0d Z %0d Mb %0d Nb %0d C %0d S %0d P %0d mask %h K0 %0d E %0d T %0d",
               p.m, p.z, p.mb, p.nb, p.c, s, pt, punct, k0, e, t);
    end

    // the whole codeword from the transmission: H c = 0 and systematic
    if (check_parity) begin
      int received[2048];
      for (int v = 0; v < n; v++) received[v] = 0;
      for (int i = 0; i < e; i++) begin
        int symbol = 0;
        for (int bit_index = 0; bit_index < p.m; bit_index++) begin
          int position = i * p.m + bit_index;
          symbol |= out_bytes[position/8][position%8] << bit_index;
        end
        received[buffer_symbols[(k0+i)%t]] = symbol;
      end
      expect_value("syndrome of the transmitted codeword", syndrome_weight(p, received), 0);
      for (int v = 0; v < k - s; v++) expect_value("systematic symbol", received[v], info[v]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence

  function automatic int pick_shortening(int k);
    case ($urandom_range(
        0, 3
    ))
      0: return 0;
      1: return $urandom_range(0, k - 1);
      2: return k - 1 - $urandom_range(0, 3 < k - 1 ? 3 : k - 1);
      default: return $urandom_range(0, LANES + 1 < k - 1 ? LANES + 1 : k - 1);
    endcase
  endfunction

  initial begin
    kl_profile p;
    int jobs_done = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int job = 0; job < JOBS; job++) begin
      automatic int z_only = (job % 3 == 0) ? 16 : (job % 3 == 1) ? 128 : 0;
      int k;
      int n;
      int s;
      int pt;
      int punct;
      int t;
      int k0;
      int e;
      automatic int slot = $urandom_range(0, 3);
      if (z_only != 0 && z_only % LANES != 0) z_only = 0;
      p = new();
      p.make_random(LANES, EDGES, 128, z_only);
      // every other code of a wide build in GF(32) or GF(64)
      if (GF_M_MAX > 4 && job % 2 == 1) set_field(p, 5 + (job / 2) % 2);
      k = (p.nb - p.mb) * p.z;
      n = p.nb * p.z;
      stall_percent = (job % 4 == 0) ? 0 : $urandom_range(5, 50);

      // full codeword first, then a rate-matched transmission of the same code
      s = pick_shortening(k);
      run_job(p, slot, s, 0, 0, 0, k - s + n - k, `KL_ST_OK, 1);
      jobs_done++;

      do begin
        s = pick_shortening(k);
        pt = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(0, n - k);
        punct = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, (1 << p.nb) - 1);
        make_buffer(p, s, pt, punct);
        t = buffer_symbols.size();
      end while (t == 0);
      case ($urandom_range(
          0, 3
      ))
        0: k0 = 0;
        1: k0 = t - 1 - $urandom_range(0, t - 1 < 2 ? t - 1 : 2);
        default: k0 = $urandom_range(0, t - 1);
      endcase
      case ($urandom_range(
          0, 3
      ))
        0: e = t;
        1: e = $urandom_range(1, t);
        2: e = (3 * t + 7 > 8192) ? 8192 : 3 * t + 7;
        default: e = $urandom_range(1, 8192 < 2 * t ? 8192 : 2 * t);
      endcase
      run_job(p, slot, s, pt, punct, k0, e, `KL_ST_OK, 0);
      jobs_done++;
    end

    // tiny circular buffers repeated many times
    p = new();
    p.make_random(LANES, EDGES, 32);
    if (GF_M_MAX > 4) set_field(p, 5);
    begin
      automatic int k = (p.nb - p.mb) * p.z;
      automatic int n = p.nb * p.z;
      run_job(p, 0, k - 1, n - k, 0, 0, 37, `KL_ST_OK, 0);
      run_job(p, 1, k - 2, n - k, 0, 1, 200, `KL_ST_OK, 0);
      run_job(p, 2, k - 1, n - k - 3, 0, 3, 1000, `KL_ST_OK, 0);
    end

    // read error, write error and aborts in every phase (a job that is done
    // before its abort must finish normally)
    p = new();
    p.make_random(LANES, EDGES);
    if (GF_M_MAX > 4) set_field(p, GF_M_MAX);
    read_error_beat = 0;
    run_job(p, 0, 0, 0, 0, 0, 100, `KL_ST_DMA_READ_ERR, 0);
    read_error_beat = -1;
    write_error = 1;
    run_job(p, 0, 0, 0, 0, 0, 100, `KL_ST_DMA_WRITE_ERR, 0);
    write_error = 0;
    for (int cycle = 1; cycle < 1200; cycle = cycle + 1 + cycle / 2) begin
      abort_cycle = cycle;
      run_job(p, 1, 0, 0, 0, 0, 2000, `KL_ST_OK, 0);
    end
    abort_cycle = -1;
    run_job(p, 1, 0, 0, 0, 5, 2 * p.nb * p.z, `KL_ST_OK, 1);

    // resets in every phase, each followed by a whole job
    for (int cycle = 3; cycle < 1200; cycle = cycle * 3) begin
      reset_cycle = cycle;
      run_job(p, 2, 0, 0, 0, 0, 2000, `KL_ST_OK, 0);
      reset_cycle = -1;
      run_job(p, 2, 0, 0, 0, 0, p.nb * p.z, `KL_ST_OK, 1);
    end

    // Jobs that end during their information read, by an abort 4 to 20 cycles
    // after the read request, by an abort after a random beat before the last
    // or by a read error on the last beat, each followed by a code of a
    // smaller Z. K0 lies in column 0 at or past the next code's Z, so a
    // segment left over from the first job would cross the end of a column of
    // the second.
    begin
      automatic int z_next = (LANES > 16) ? LANES : 16;
      kl_profile first_code;
      kl_profile next_code;
      for (int round = 0; round < 10; round++) begin
        automatic int m = (round % 2 == 0) ? 2 : $urandom_range(2, GF_M_MAX);
        automatic int z = (round < 4) ? 2 * z_next : 4 * z_next;
        automatic int k;
        automatic int n;
        automatic int s;
        automatic int info_beat_count;
        automatic int k0 = $urandom_range(z_next, z - 1);
        automatic int status = `KL_ST_ABORTED;
        first_code = sized_profile(m, z, 2, 6);
        k = (first_code.nb - first_code.mb) * first_code.z;
        n = first_code.nb * first_code.z;
        stall_percent = $urandom_range(0, 30);
        info_beat_count = (k * first_code.m + 127) / 128;
        if (round < 4) begin
          abort_after_request = $urandom_range(4, 20);
        end else if (round < 8) begin
          abort_after_beat = $urandom_range(0, info_beat_count - 2);
        end else begin
          read_error_beat = info_beat_count - 1;
          status = `KL_ST_DMA_READ_ERR;
        end
        run_job(first_code, 0, 0, 0, 0, k0, n, status, 0);
        abort_after_request = -1;
        abort_after_beat = -1;
        read_error_beat = -1;

        next_code = sized_profile($urandom_range(2, GF_M_MAX), z_next, 6, 10);
        k = (next_code.nb - next_code.mb) * next_code.z;
        n = next_code.nb * next_code.z;
        s = pick_shortening(k);
        run_job(next_code, 1, s, 0, 0, $urandom_range(0, n - s - 1), n - s, `KL_ST_OK, 1);
        jobs_done += 2;
      end
    end

    // a reset while a done waits, then a whole job
    reset_in_done = 1;
    run_job(p, 2, 0, 0, 0, 0, 100, `KL_ST_OK, 0);
    reset_in_done = 0;
    run_job(p, 2, 0, 0, 0, 0, p.nb * p.z, `KL_ST_OK, 1);

    repeat (5) @(posedge clk);
    expect_value("idle at the end", busy, 0);
    $display("%0d jobs, %0d aborted, %0d resets, %0d checks, %0d errors", jobs_done, aborts,
             resets, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
