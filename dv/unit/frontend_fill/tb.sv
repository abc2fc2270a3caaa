// Frontend unit test: fills of the channel half checked against a model of
// the channel index, rate matching and combining rules, at every m of the build
`timescale 1ns / 1ps
`include "kl_defs.vh"

module tb;
  parameter int GF_M_MAX = 4;

  parameter integer LANES = 16;
  parameter integer MSG_W = 5;
  localparam integer EDGES = 6144;
  localparam integer SYM_AW = $clog2(`KL_N_MAX / LANES);
  localparam integer SYM_DEPTH = `KL_N_MAX / LANES;

  // frontend image: T1, T2 to T(GF_M_MAX - 1), COMB
  localparam integer T1_WORDS = 6;
  localparam integer TK_WORDS = 24;
  localparam integer COMB_BASE = T1_WORDS + (GF_M_MAX - 2) * TK_WORDS;
  localparam integer FE_WORDS = COMB_BASE + 96;
  localparam integer MAX_JOBS = 128;
  localparam integer WATCHDOG = 3000000;
  localparam integer ERR_BASE = 32'h0F00_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT ports
  logic job_valid = 1'b0;
  logic job_ready;
  logic [`KL_TAG_W-1:0] job_tag;
  logic [`KL_RING_W-1:0] job_ring;
  logic [`KL_SLOT_W-1:0] job_slot;
  logic job_harq_in;
  logic job_harq_out;
  logic [`KL_ITER_W-1:0] job_max_iter;
  logic [`KL_LEN_W-1:0] job_e, job_k0, job_s, job_p, job_t;
  logic [`KL_ADDR_W-1:0] job_src, job_dst, job_harq_addr;
  logic [`KL_RINGS-1:0] abort_ring = '0;

  logic [`KL_SLOTS-1:0] prof_valid = '1;
  logic [`KL_SLOTS-1:0] prof_busy = '0;
  logic [`KL_SLOTS*`KL_GEN_W-1:0] prof_gen = '0;
  logic [`KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m;
  logic [`KL_SLOTS*`KL_Z_W-1:0] prof_z;
  logic [`KL_SLOTS*`KL_MB_W-1:0] prof_mb;
  logic [`KL_SLOTS*`KL_NB_W-1:0] prof_nb;
  logic [`KL_SLOTS*`KL_NB_MAX-1:0] prof_punct;
  logic [`KL_SLOTS*`KL_CH_W-1:0] prof_erase_idx;
  logic [`KL_SLOTS*`KL_CH_W-1:0] prof_zero_idx;

  logic ft_req_valid;
  logic ft_req_ready = 1'b0;
  logic [`KL_SLOT_W-1:0] ft_req_slot;
  logic ft_word_valid = 1'b0;
  logic [`KL_FE_IDX_W-1:0] ft_word_index = '0;
  logic [`KL_TBL_DW-1:0] ft_word_data = '0;
  logic ft_done = 1'b0;

  logic m_smp_rreq_valid, m_smp_rreq_ready = 1'b0;
  logic [`KL_ADDR_W-1:0] m_smp_rreq_addr;
  logic [ `KL_LEN_W-1:0] m_smp_rreq_beats;
  logic m_smp_rdata_valid = 1'b0, m_smp_rdata_ready;
  logic [`KL_AXI_DW-1:0] m_smp_rdata = '0;
  logic m_smp_rdata_last = 1'b0, m_smp_rdata_err = 1'b0;

  logic m_hrd_rreq_valid, m_hrd_rreq_ready = 1'b0;
  logic [`KL_ADDR_W-1:0] m_hrd_rreq_addr;
  logic [ `KL_LEN_W-1:0] m_hrd_rreq_beats;
  logic m_hrd_rdata_valid = 1'b0, m_hrd_rdata_ready;
  logic [`KL_AXI_DW-1:0] m_hrd_rdata = '0;
  logic m_hrd_rdata_last = 1'b0, m_hrd_rdata_err = 1'b0;

  logic m_hwr_wreq_valid, m_hwr_wreq_ready = 1'b0;
  logic [`KL_ADDR_W-1:0] m_hwr_wreq_addr;
  logic [ `KL_LEN_W-1:0] m_hwr_wreq_beats;
  logic m_hwr_wdata_valid, m_hwr_wdata_ready = 1'b0;
  logic [`KL_AXI_DW-1:0] m_hwr_wdata;
  logic [`KL_AXI_SW-1:0] m_hwr_wstrb;
  logic m_hwr_wdone_valid = 1'b0, m_hwr_wdone_err = 1'b0;

  logic [LANES-1:0] ch_rd_en = '0;
  logic ch_rd_half = 1'b0;
  logic [LANES*SYM_AW-1:0] ch_rd_addr = '0;
  logic [LANES*`KL_CH_W-1:0] ch_rd_data;

  logic fe_job_valid, fe_job_ready = 1'b0;
  logic [`KL_TAG_W-1:0] fe_job_tag;
  logic [`KL_RING_W-1:0] fe_job_ring;
  logic [`KL_SLOT_W-1:0] fe_job_slot;
  logic [`KL_ITER_W-1:0] fe_job_max_iter;
  logic [`KL_LEN_W-1:0] fe_job_s;
  logic [`KL_ADDR_W-1:0] fe_job_dst;
  logic fe_job_half;
  logic [`KL_STATUS_W-1:0] fe_job_status;
  logic ch_release_valid = 1'b0, ch_release_half = 1'b0;
  logic busy;

  kl_frontend #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) dut (
      .clk              (clk),
      .test_en          (1'b0),
      .rst_n            (rst_n),
      .s_job_valid      (job_valid),
      .s_job_ready      (job_ready),
      .s_job_tag        (job_tag),
      .s_job_ring       (job_ring),
      .s_job_slot       (job_slot),
      .s_job_harq_in    (job_harq_in),
      .s_job_harq_out   (job_harq_out),
      .s_job_max_iter   (job_max_iter),
      .s_job_e          (job_e),
      .s_job_k0         (job_k0),
      .s_job_s          (job_s),
      .s_job_p          (job_p),
      .s_job_t          (job_t),
      .s_job_src        (job_src),
      .s_job_dst        (job_dst),
      .s_job_harq_addr  (job_harq_addr),
      .abort_ring       (abort_ring),
      .prof_valid       (prof_valid),
      .prof_busy        (prof_busy),
      .prof_gen         (prof_gen),
      .prof_gf_m        (prof_gf_m),
      .prof_z           (prof_z),
      .prof_mb          (prof_mb),
      .prof_nb          (prof_nb),
      .prof_punct       (prof_punct),
      .prof_erase_idx   (prof_erase_idx),
      .prof_zero_idx    (prof_zero_idx),
      .m_ft_req_valid   (ft_req_valid),
      .m_ft_req_ready   (ft_req_ready),
      .m_ft_req_slot    (ft_req_slot),
      .m_ft_word_valid  (ft_word_valid),
      .m_ft_word_index  (ft_word_index),
      .m_ft_word_data   (ft_word_data),
      .m_ft_done        (ft_done),
      .m_smp_rreq_valid (m_smp_rreq_valid),
      .m_smp_rreq_ready (m_smp_rreq_ready),
      .m_smp_rreq_addr  (m_smp_rreq_addr),
      .m_smp_rreq_beats (m_smp_rreq_beats),
      .m_smp_rdata_valid(m_smp_rdata_valid),
      .m_smp_rdata_ready(m_smp_rdata_ready),
      .m_smp_rdata      (m_smp_rdata),
      .m_smp_rdata_last (m_smp_rdata_last),
      .m_smp_rdata_err  (m_smp_rdata_err),
      .m_hrd_rreq_valid (m_hrd_rreq_valid),
      .m_hrd_rreq_ready (m_hrd_rreq_ready),
      .m_hrd_rreq_addr  (m_hrd_rreq_addr),
      .m_hrd_rreq_beats (m_hrd_rreq_beats),
      .m_hrd_rdata_valid(m_hrd_rdata_valid),
      .m_hrd_rdata_ready(m_hrd_rdata_ready),
      .m_hrd_rdata      (m_hrd_rdata),
      .m_hrd_rdata_last (m_hrd_rdata_last),
      .m_hrd_rdata_err  (m_hrd_rdata_err),
      .m_hwr_wreq_valid (m_hwr_wreq_valid),
      .m_hwr_wreq_ready (m_hwr_wreq_ready),
      .m_hwr_wreq_addr  (m_hwr_wreq_addr),
      .m_hwr_wreq_beats (m_hwr_wreq_beats),
      .m_hwr_wdata_valid(m_hwr_wdata_valid),
      .m_hwr_wdata_ready(m_hwr_wdata_ready),
      .m_hwr_wdata      (m_hwr_wdata),
      .m_hwr_wstrb      (m_hwr_wstrb),
      .m_hwr_wdone_valid(m_hwr_wdone_valid),
      .m_hwr_wdone_err  (m_hwr_wdone_err),
      .ch_rd_en         (ch_rd_en),
      .ch_rd_half       (ch_rd_half),
      .ch_rd_addr       (ch_rd_addr),
      .ch_rd_data       (ch_rd_data),
      .m_fe_job_valid   (fe_job_valid),
      .m_fe_job_ready   (fe_job_ready),
      .m_fe_job_tag     (fe_job_tag),
      .m_fe_job_ring    (fe_job_ring),
      .m_fe_job_slot    (fe_job_slot),
      .m_fe_job_max_iter(fe_job_max_iter),
      .m_fe_job_s       (fe_job_s),
      .m_fe_job_dst     (fe_job_dst),
      .m_fe_job_half    (fe_job_half),
      .m_fe_job_status  (fe_job_status),
      .ch_release_valid (ch_release_valid),
      .ch_release_half  (ch_release_half),
      .busy             (busy)
  );

  // random delays, off for the throughput measurement, and read data beats
  // back to back (a beat a cycle) or every other cycle at most
  bit delays_on = 1'b0;
  bit full_rate = 1'b0;

  function automatic int delay(int max);
    if (!delays_on) return 0;
    if ($urandom_range(0, 7) == 0) return $urandom_range(0, max * 4);
    return $urandom_range(0, max);
  endfunction

  // profiles: m, Z, Mb, Nb, puncture mask, erasure and known-zero indices
  int slot_m[4] = '{2, 3, 4, 2};
  int slot_z[4] = '{128, 32, 32, 64};
  int slot_mb[4] = '{8, 4, 2, 4};
  int slot_nb[4] = '{16, 12, 6, 8};
  int slot_mask[4] = '{16'h0000, 16'h0402, 16'h0000, 16'h0080};
  int slot_erase[4];
  int slot_zero[4];
  bit [`KL_TBL_DW-1:0] fe_image[4][FE_WORDS];

  function automatic void new_image(int slot);
    for (int w = 0; w < FE_WORDS; w++) begin
      for (int b = 0; b < `KL_TBL_DW; b += 32) fe_image[slot][w][b+:32] = $urandom();
    end
  endfunction

  function automatic int table_entry(int slot, int base, int entry);
    int bit_index = base * `KL_TBL_DW + entry * 6;
    int value = 0;
    for (int b = 0; b < 6; b++)
    value[b] = fe_image[slot][(bit_index+b)/`KL_TBL_DW][(bit_index+b)%`KL_TBL_DW];
    return value;
  endfunction

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      prof_gf_m[s*`KL_GF_M_W+:`KL_GF_M_W] = slot_m[s];
      prof_z[s*`KL_Z_W+:`KL_Z_W] = slot_z[s];
      prof_mb[s*`KL_MB_W+:`KL_MB_W] = slot_mb[s];
      prof_nb[s*`KL_NB_W+:`KL_NB_W] = slot_nb[s];
      prof_punct[s*`KL_NB_MAX+:`KL_NB_MAX] = slot_mask[s];
      prof_erase_idx[s*`KL_CH_W+:`KL_CH_W] = slot_erase[s];
      prof_zero_idx[s*`KL_CH_W+:`KL_CH_W] = slot_zero[s];
    end
  end

  // memory of the DMA model
  bit [7:0] memory[int];

  function automatic bit [7:0] mem_byte(int addr);
    if (!memory.exists(addr)) memory[addr] = $urandom();
    return memory[addr];
  endfunction

  function automatic bit [`KL_AXI_DW-1:0] mem_beat(int addr);
    bit [`KL_AXI_DW-1:0] beat;
    for (int b = 0; b < 16; b++) beat[b*8+:8] = mem_byte(addr + b);
    return beat;
  endfunction

  // jobs and their expected results
  int job_count = 0;
  int j_slot[MAX_JOBS], j_e[MAX_JOBS], j_k0[MAX_JOBS], j_s[MAX_JOBS], j_p[MAX_JOBS];
  int j_t[MAX_JOBS], j_n[MAX_JOBS], j_src[MAX_JOBS], j_harq[MAX_JOBS], j_status[MAX_JOBS];
  bit j_hin[MAX_JOBS], j_hout[MAX_JOBS], j_abort[MAX_JOBS];
  bit [5:0] j_expect  [MAX_JOBS][`KL_N_MAX];
  bit [7:0] model_harq[int];

  function automatic int model_harq_byte(int addr);
    if (!model_harq.exists(addr)) model_harq[addr] = mem_byte(addr);
    return model_harq[addr];
  endfunction

  function automatic int sample (int src, int n);
    bit [7:0] b = mem_byte(src + n / 2);
    return (n % 2) ? b[7:4] : b[3:0];
  endfunction

  // the decode rules of the interface specification
  function automatic void model_job(int j);
    int slot = j_slot[j];
    int m = slot_m[slot], z = slot_z[slot];
    int n = slot_nb[slot] * z, k = (slot_nb[slot] - slot_mb[slot]) * z;
    int buffer[$];
    bit seen[`KL_N_MAX];
    int value[`KL_N_MAX];
    for (int v = 0; v < n; v++) begin
      bit shortened = (v >= k - j_s[j]) && (v < k);
      bit punctured = slot_mask[slot][v/z] || (v >= n - j_p[j]);
      if (!shortened && !punctured) buffer.push_back(v);
      value[v] = j_hin[j] ? (model_harq_byte(j_harq[j] + v) & 63) : slot_erase[slot];
      if (shortened) value[v] = slot_zero[slot];
      seen[v] = 1'b0;
    end
    j_n[j] = n;
    j_t[j] = buffer.size();
    for (int i = 0; i < j_e[j]; i++) begin
      int v = buffer[(j_k0[j]+i)%j_t[j]];
      int x = table_entry(slot, 0, sample (j_src[j], i * m) * 16 + sample (j_src[j], i * m + 1));
      for (int t = 2; t < m; t++) begin
        x = table_entry(slot, T1_WORDS + (t - 2) * TK_WORDS, x * 16 + sample (j_src[j], i * m + t));
      end
      if (!j_hin[j] && !seen[v]) value[v] = x;
      else value[v] = table_entry(slot, COMB_BASE, value[v] * 64 + x);
      seen[v] = 1'b1;
    end
    for (int v = 0; v < n; v++) j_expect[j][v] = value[v];
    if (j_hout[j] && j_status[j] == `KL_ST_OK) begin
      for (int v = 0; v < n; v++) model_harq[j_harq[j]+v] = value[v];
    end
  endfunction

  int next_src = 32'h0100_0000;

  // T from the fields, as the dispatcher computes it
  function automatic int buffer_length(int slot, int s, int p);
    int z = slot_z[slot], n = slot_nb[slot] * z, k = (slot_nb[slot] - slot_mb[slot]) * z;
    int t = 0;
    for (int v = 0; v < n; v++)
    if (!((v >= k - s) && (v < k)) && !slot_mask[slot][v/z] && !(v >= n - p)) t++;
    return t;
  endfunction

  function automatic void add_job(int slot, int e, int k0, int s, int p, bit hin, bit hout,
                                  int harq, int status = `KL_ST_OK, bit abort_it = 1'b0);
    int j = job_count++;
    int m = slot_m[slot];
    j_slot[j] = slot;
    j_e[j] = e;
    j_k0[j] = k0;
    j_s[j] = s;
    j_p[j] = p;
    j_hin[j] = hin;
    j_hout[j] = hout;
    j_harq[j] = harq;
    j_status[j] = status;
    j_abort[j] = abort_it;
    // a read error comes from the samples unless the HARQ buffer lies in the
    // error region
    j_src[j] = (status == `KL_ST_DMA_READ_ERR && !(hin && harq >= ERR_BASE)) ? ERR_BASE : next_src;
    next_src += ((e * m + 31) / 32 + 1) * 16;
    j_t[j] = buffer_length(slot, s, p);
    if (k0 >= j_t[j]) $fatal(1, "job %0d: K0 %0d not below T %0d", j, k0, j_t[j]);
    model_job(j);
  endfunction

  // job driver
  int issued = 0;
  int job_gap = 0;
  int accept_cycle[MAX_JOBS];
  int cycle = 0;
  int sample_start;
  int offer_cycle;
  bit offered = 1'b0;

  // the fill ends when the half is offered, whatever the decoder model's wait
  always @(posedge clk) begin
    if (fe_job_valid && !offered) begin
      offer_cycle <= cycle;
      offered <= 1'b1;
    end
    if (fe_job_valid && fe_job_ready) offered <= 1'b0;
  end
  bit sample_asked = 1'b0;
  bit start_jobs = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (m_smp_rreq_valid && m_smp_rreq_ready && !sample_asked) begin
      sample_start <= cycle;
      sample_asked <= 1'b1;
    end
    if (fe_job_valid && fe_job_ready) sample_asked <= 1'b0;
  end

  always @(posedge clk) begin
    if (job_valid && job_ready) begin
      accept_cycle[issued] <= cycle;
      issued <= issued + 1;
      job_valid <= 1'b0;
      job_gap <= delay(40);
    end else if (!job_valid && start_jobs && issued < job_count) begin
      if (job_gap > 0) job_gap <= job_gap - 1;
      else begin
        job_valid <= 1'b1;
        job_tag <= issued % 4;
        job_ring <= issued % 4;
        job_slot <= j_slot[issued];
        job_harq_in <= j_hin[issued];
        job_harq_out <= j_hout[issued];
        job_max_iter <= 1 + issued % 32;
        job_e <= j_e[issued];
        job_k0 <= j_k0[issued];
        job_s <= j_s[issued];
        job_p <= j_p[issued];
        job_t <= j_t[issued];
        job_src <= j_src[issued];
        job_dst <= 32'h2000_0000 + issued * 256;
        job_harq_addr <= j_harq[issued];
      end
    end
  end

  // abort of a job's ring shortly after it is accepted
  int abort_count = 0;

  always @(posedge clk) begin
    if (job_valid && job_ready && j_abort[issued]) begin
      abort_ring[issued%4] <= 1'b1;
      abort_count <= 12;
    end else if (abort_count > 0) begin
      abort_count <= abort_count - 1;
      if (abort_count == 1) abort_ring <= '0;
    end
  end

  // frontend image port of the profile store
  int ft_state = 0;
  int ft_word = 0;
  int ft_wait = 0;
  int ft_slot = 0;

  always @(posedge clk) begin
    ft_req_ready <= 1'b0;
    ft_word_valid <= 1'b0;
    ft_done <= 1'b0;
    case (ft_state)
      0: begin
        if (ft_req_valid && !ft_req_ready) begin
          if (ft_wait > 0) ft_wait <= ft_wait - 1;
          else begin
            ft_req_ready <= 1'b1;
            ft_slot <= ft_req_slot;
            ft_word <= 0;
            ft_state <= 1;
          end
        end else ft_wait <= delay(10);
      end
      default: begin
        if (delay(2) == 0) begin
          ft_word_valid <= 1'b1;
          ft_word_index <= ft_word;
          ft_word_data <= fe_image[ft_slot][ft_word];
          ft_word <= ft_word + 1;
          if (ft_word == FE_WORDS - 1) begin
            ft_state <= 0;
            ft_done  <= 1'b1;
          end
        end
      end
    endcase
  end

  // Read clients of the DMA model: up to four requests queued a client, as in
  // the DMA, with beats streamed from the oldest.
  localparam int READ_QUEUE = 4;

  int smp_addr, smp_left, smp_gap;
  int hrd_addr, hrd_left, hrd_gap;
  int smp_req_addr[$], smp_req_beats[$];
  int hrd_req_addr[$], hrd_req_beats[$];

  always @(posedge clk) begin
    m_smp_rreq_ready <= 1'b0;
    if (m_smp_rreq_valid && !m_smp_rreq_ready && smp_req_addr.size() < READ_QUEUE - 1 &&
        delay(3) == 0) begin
      m_smp_rreq_ready <= 1'b1;
      smp_req_addr.push_back(m_smp_rreq_addr);
      smp_req_beats.push_back(m_smp_rreq_beats);
    end
    if (smp_left == 0 && smp_req_addr.size() != 0 && !(m_smp_rdata_valid && !m_smp_rdata_ready))
        begin
      smp_addr = smp_req_addr.pop_front();
      smp_left = smp_req_beats.pop_front();
      smp_gap  = delay(8);
    end
    if (m_smp_rdata_valid && m_smp_rdata_ready && full_rate && smp_left > 0) begin
      m_smp_rdata <= mem_beat(smp_addr);
      m_smp_rdata_last <= (smp_left == 1);
      m_smp_rdata_err <= (smp_addr >= ERR_BASE && smp_addr < ERR_BASE + 'h10_0000);
      smp_addr <= smp_addr + 16;
      smp_left <= smp_left - 1;
    end else if (m_smp_rdata_valid && m_smp_rdata_ready) begin
      m_smp_rdata_valid <= 1'b0;
      smp_gap <= delay(3);
    end else if (!m_smp_rdata_valid && smp_left > 0) begin
      if (smp_gap > 0) smp_gap <= smp_gap - 1;
      else begin
        m_smp_rdata_valid <= 1'b1;
        m_smp_rdata <= mem_beat(smp_addr);
        m_smp_rdata_last <= (smp_left == 1);
        m_smp_rdata_err <= (smp_addr >= ERR_BASE && smp_addr < ERR_BASE + 'h10_0000);
        smp_addr <= smp_addr + 16;
        smp_left <= smp_left - 1;
      end
    end
  end

  always @(posedge clk) begin
    m_hrd_rreq_ready <= 1'b0;
    if (m_hrd_rreq_valid && !m_hrd_rreq_ready && hrd_req_addr.size() < READ_QUEUE - 1 &&
        delay(3) == 0) begin
      m_hrd_rreq_ready <= 1'b1;
      hrd_req_addr.push_back(m_hrd_rreq_addr);
      hrd_req_beats.push_back(m_hrd_rreq_beats);
    end
    if (hrd_left == 0 && hrd_req_addr.size() != 0 && !(m_hrd_rdata_valid && !m_hrd_rdata_ready))
        begin
      hrd_addr = hrd_req_addr.pop_front();
      hrd_left = hrd_req_beats.pop_front();
      hrd_gap  = delay(8);
    end
    if (m_hrd_rdata_valid && m_hrd_rdata_ready && full_rate && hrd_left > 0) begin
      m_hrd_rdata <= mem_beat(hrd_addr);
      m_hrd_rdata_last <= (hrd_left == 1);
      m_hrd_rdata_err <= (hrd_addr >= ERR_BASE && hrd_addr < ERR_BASE + 'h10_0000);
      hrd_addr <= hrd_addr + 16;
      hrd_left <= hrd_left - 1;
    end else if (m_hrd_rdata_valid && m_hrd_rdata_ready) begin
      m_hrd_rdata_valid <= 1'b0;
      hrd_gap <= delay(3);
    end else if (!m_hrd_rdata_valid && hrd_left > 0) begin
      if (hrd_gap > 0) hrd_gap <= hrd_gap - 1;
      else begin
        m_hrd_rdata_valid <= 1'b1;
        m_hrd_rdata <= mem_beat(hrd_addr);
        m_hrd_rdata_last <= (hrd_left == 1);
        m_hrd_rdata_err <= (hrd_addr >= ERR_BASE && hrd_addr < ERR_BASE + 'h10_0000);
        hrd_addr <= hrd_addr + 16;
        hrd_left <= hrd_left - 1;
      end
    end
  end

  // write client: beats into memory, one wdone per request
  int hwr_addr, hwr_left, hwr_wait;
  bit hwr_active = 1'b0, hwr_err;
  int reads_in_flight_at_write;

  always @(posedge clk) begin
    m_hwr_wreq_ready  <= 1'b0;
    m_hwr_wdone_valid <= 1'b0;
    if (m_hwr_wreq_valid && !m_hwr_wreq_ready && !hwr_active && delay(3) == 0) begin
      m_hwr_wreq_ready <= 1'b1;
      hwr_active <= 1'b1;
      hwr_addr <= m_hwr_wreq_addr;
      hwr_left <= m_hwr_wreq_beats;
      hwr_err <= (m_hwr_wreq_addr >= ERR_BASE && m_hwr_wreq_addr < ERR_BASE + 'h10_0000);
      hwr_wait <= 4 + delay(20);
    end
    m_hwr_wdata_ready <= hwr_active && hwr_left > 0 && (delay(2) == 0);
    if (m_hwr_wdata_valid && m_hwr_wdata_ready) begin
      if (m_hwr_wstrb !== 16'hFFFF) $fatal(1, "HARQ write strobes %h", m_hwr_wstrb);
      for (int b = 0; b < 16; b++) memory[hwr_addr+b] = m_hwr_wdata[b*8+:8];
      hwr_addr <= hwr_addr + 16;
      hwr_left <= hwr_left - 1;
      if (hwr_left == 1) m_hwr_wdata_ready <= 1'b0;
    end
    if (hwr_active && hwr_left == 0) begin
      if (hwr_wait > 0) hwr_wait <= hwr_wait - 1;
      else begin
        m_hwr_wdone_valid <= 1'b1;
        m_hwr_wdone_err <= hwr_err;
        hwr_active <= 1'b0;
      end
    end
  end

  // decoder: take the half, read it back, release it later
  int done_count = 0;
  int errors = 0;

  // every read beat is taken in the cycle it is offered
  always @(posedge clk) begin
    if (rst_n && ((m_smp_rdata_valid && !m_smp_rdata_ready) ||
                  (m_hrd_rdata_valid && !m_hrd_rdata_ready))) begin
      $error("read beat waits: samples %0b HARQ %0b", m_smp_rdata_valid && !m_smp_rdata_ready,
             m_hrd_rdata_valid && !m_hrd_rdata_ready);
      errors++;
    end
  end

  int dec_state = 0;
  int dec_word = 0;
  int dec_wait = 0;
  int dec_job;
  bit dec_half;
  bit dec_check;
  bit read_pending = 1'b0;
  bit read_valid = 1'b0;
  int read_word;
  int data_word;
  int sample_cycles[MAX_JOBS];
  int fill_cycles[MAX_JOBS];

  always @(posedge clk) begin
    fe_job_ready <= 1'b0;
    ch_release_valid <= 1'b0;
    ch_rd_en <= '0;
    read_pending <= 1'b0;
    read_valid <= read_pending;
    data_word <= read_word;

    // data of the read two edges back
    if (read_valid) begin
      for (int b = 0; b < LANES; b++) begin
        automatic int v = data_word * LANES + b;
        if (v < j_n[dec_job]) begin
          automatic int got = ch_rd_data[b*`KL_CH_W+:`KL_CH_W];
          if (got != j_expect[dec_job][v]) begin
            if (errors < 20)
              $error(
                  "job %0d symbol %0d: got %0d expected %0d", dec_job, v, got, j_expect[dec_job][v]
              );
            errors++;
          end
        end
      end
    end

    case (dec_state)
      0: begin
        if (fe_job_valid && !fe_job_ready) begin
          if (dec_wait > 0) dec_wait <= dec_wait - 1;
          else fe_job_ready <= 1'b1;
        end
        if (fe_job_valid && fe_job_ready) begin
          dec_job <= done_count;
          dec_half <= fe_job_half;
          fill_cycles[done_count] <= (offered ? offer_cycle : cycle) - accept_cycle[done_count];
          sample_cycles[done_count] <= (offered ? offer_cycle : cycle) - sample_start;
          if (fe_job_tag != done_count % 4) begin
            $error("job %0d handed over with tag %0d", done_count, fe_job_tag);
            errors++;
          end
          if (fe_job_status != j_status[done_count]) begin
            $error("job %0d status %0d expected %0d", done_count, fe_job_status,
                   j_status[done_count]);
            errors++;
          end
          check_harq(done_count);
          dec_check <= (j_status[done_count] == `KL_ST_OK);
          dec_word  <= 0;
          dec_state <= 1;
        end
      end
      1: begin
        if (!dec_check || dec_word * LANES >= j_n[dec_job]) begin
          dec_state <= 2;
          dec_wait  <= delay(400);
        end else begin
          ch_rd_en   <= '1;
          ch_rd_half <= dec_half;
          for (int b = 0; b < LANES; b++) ch_rd_addr[b*SYM_AW+:SYM_AW] <= dec_word;
          read_pending <= 1'b1;
          read_word <= dec_word;
          dec_word <= dec_word + 1;
        end
      end
      default: begin
        if (dec_wait > 0) dec_wait <= dec_wait - 1;
        else begin
          ch_release_valid <= 1'b1;
          ch_release_half <= dec_half;
          done_count <= done_count + 1;
          dec_state <= 0;
          dec_wait <= delay(10);
        end
      end
    endcase
  end

  // HARQ buffer after a job that wrote it
  function automatic void check_harq(int j);
    if (!j_hout[j] || j_status[j] != `KL_ST_OK) return;
    for (int v = 0; v < j_n[j]; v++) begin
      if (memory[j_harq[j]+v] != {2'b00, j_expect[j][v]}) begin
        if (errors < 20)
          $error(
              "job %0d HARQ byte %0d: got %0h expected %0h",
              j,
              v,
              memory[j_harq[j]+v],
              j_expect[j][v]
          );
        errors++;
      end
    end
  endfunction

  // combine table copies: slots 0 and 1 read the low copy, 2 and 3 the high
  // one, and every combine read must return the model's entry
  int loaded_slot = -1;
  int copy_reads[2] = '{0, 0};
  int four_slot_combines = 0;

  always @(posedge clk) begin
    if (ft_done) loaded_slot <= ft_slot;
  end

  always @(posedge clk) begin
    automatic int combining = 0;
    for (int k = 0; k < 4; k++) begin
      if (dut.u_combine.c_valid_reg[k] && !dut.u_combine.c_first_reg[k]) begin
        automatic int port = k % 2;
        automatic int addr;
        automatic int got;
        automatic int expected;
        if (k < 2) begin
          addr = dut.u_combine.u_comb_low.rd_addr[port*12+:12];
          got  = dut.u_combine.u_comb_low.rd_data[port*6+:6];
        end else begin
          addr = dut.u_combine.u_comb_high.rd_addr[port*12+:12];
          got  = dut.u_combine.u_comb_high.rd_data[port*6+:6];
        end
        expected = table_entry(loaded_slot, COMB_BASE, addr);
        if (got != expected) begin
          if (errors < 20)
            $error("combine slot %0d entry %0d: got %0d expected %0d", k, addr, got, expected);
          errors++;
        end
        copy_reads[k/2]++;
        combining++;
      end
    end
    if (combining == 4) four_slot_combines++;
  end

  // profile reload between jobs: new image and generation
  task automatic reload_slot(int slot);
    wait (issued == job_count && done_count == job_count && !busy);
    @(posedge clk);
    prof_busy[slot] <= 1'b1;
    repeat (5) @(posedge clk);
    new_image(slot);
    prof_gen[slot*`KL_GEN_W+:`KL_GEN_W] <= prof_gen[slot*`KL_GEN_W+:`KL_GEN_W] + 1;
    prof_busy[slot] <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_jobs();
    wait (issued == job_count && done_count == job_count);
  endtask

  // a new profile in a slot, loaded while the frontend is idle
  task automatic reprofile_slot(int slot, int m, int z, int mb, int nb, int mask);
    wait (issued == job_count && done_count == job_count && !busy);
    @(posedge clk);
    prof_busy[slot] <= 1'b1;
    repeat (5) @(posedge clk);
    slot_m[slot] = m;
    slot_z[slot] = z;
    slot_mb[slot] = mb;
    slot_nb[slot] = nb;
    slot_mask[slot] = mask;
    new_image(slot);
    prof_gen[slot*`KL_GEN_W+:`KL_GEN_W] <= prof_gen[slot*`KL_GEN_W+:`KL_GEN_W] + 1;
    prof_busy[slot] <= 1'b0;
    @(posedge clk);
  endtask

  // a fill with no DMA delays, its sample cycles against a bound
  task automatic timed_fill(int slot, int e, bit hin, int harq, int bound);
    int j = job_count;
    bit delays = delays_on;
    wait_jobs();
    delays_on = 1'b0;
    full_rate = 1'b1;
    repeat (50) @(posedge clk);
    add_job(slot, e, 0, 0, 0, hin, 0, harq);
    wait_jobs();
    delays_on = delays;
    full_rate = 1'b0;
    $display("fill of %0d symbols at m = %0d%s: %0d cycles, %0d from the sample request", e,
             slot_m[slot], hin ? " with HARQ input" : "", fill_cycles[j], sample_cycles[j]);
    if (sample_cycles[j] > bound) begin
      $error("samples took %0d cycles, bound %0d", sample_cycles[j], bound);
      errors++;
    end
  endtask

  int default_k;
  int harq_a = 32'h0300_0000;
  int harq_b = 32'h0300_1000;
  int harq_c = 32'h0300_2000;

  initial begin
    int t;
    for (int s = 0; s < 4; s++) begin
      new_image(s);
      slot_erase[s] = $urandom_range(0, 63);
      slot_zero[s]  = $urandom_range(0, 63);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // throughput: no rate matching at m = 2 with no DMA delays
    add_job(0, 2048, 0, 0, 0, 0, 0, 0);
    start_jobs = 1'b1;
    wait_jobs();
    $display("fill of 2048 symbols at m = 2: %0d cycles, %0d from the sample request",
             fill_cycles[0], sample_cycles[0]);
    if (sample_cycles[0] > 512 + 24) begin
      $error("samples took %0d cycles", sample_cycles[0]);
      errors++;
    end
    delays_on = 1'b1;

    // shortening and tail puncturing, S and P mod 16 of 13, 14 and 15
    t = buffer_length(0, 93, 62);
    add_job(0, t + 100, t - 2, 93, 62, 0, 0, 0);
    t = buffer_length(0, 15, 13);
    add_job(0, 500, t - 1, 15, 13, 0, 0, 0);
    add_job(0, 777, 3, 14, 15, 0, 0, 0);
    // the S = 1007, P = 1023 case, T = 18
    add_job(0, 200, 16, 1007, 1023, 0, 0, 0);
    // T = 1 and T = 3 with E = 12
    add_job(0, 12, 0, 1023, 1024, 0, 0, 0);
    add_job(0, 12, 2, 1021, 1024, 0, 0, 0);
    // a symbol recurring one, two and three cycles after itself
    add_job(0, 200, 1, 1020, 1024, 0, 0, 0);
    add_job(0, 200, 5, 1016, 1024, 0, 0, 0);
    add_job(0, 200, 11, 1012, 1024, 0, 0, 0);
    add_job(0, 203, 6, 1017, 1024, 0, 0, 0);
    add_job(2, 100, 2, 121, 64, 0, 0, 0);
    // m = 3 with masked columns, repetition
    t = buffer_length(1, 14, 31);
    add_job(1, 8000, 5, 14, 31, 0, 0, 0);
    // m = 4, K0 near the end
    t = buffer_length(2, 13, 30);
    add_job(2, 333, t - 3, 13, 30, 0, 0, 0);
    add_job(2, 12, 0, 127, 64, 0, 0, 0);
    // HARQ over three transmissions, back to back
    add_job(3, 300, 0, 10, 20, 0, 1, harq_a);
    add_job(3, 400, 100, 10, 20, 1, 1, harq_a);
    add_job(3, 350, 250, 10, 20, 1, 1, harq_a);
    // HARQ in from a buffer written elsewhere, m = 3 and m = 4
    add_job(1, 600, 7, 13, 46, 1, 1, harq_b);
    add_job(2, 150, 0, 29, 14, 0, 1, harq_c);
    add_job(2, 190, 40, 29, 14, 1, 1, harq_c);
    add_job(0, 2000, 1000, 0, 0, 1, 1, harq_a + 'h800);
    wait_jobs();

    // a reloaded profile must be fetched again
    reload_slot(0);
    add_job(0, 1500, 3, 45, 77, 0, 0, 0);
    add_job(1, 100, 0, 0, 0, 0, 0, 0);
    add_job(0, 100, 0, 0, 0, 0, 0, 0);
    wait_jobs();

    // errors and abort keep the order and hand the half over
    add_job(0, 700, 0, 0, 0, 0, 0, 0, `KL_ST_DMA_READ_ERR);
    add_job(3, 300, 0, 10, 20, 0, 1, ERR_BASE + 'h1000, `KL_ST_DMA_WRITE_ERR);
    add_job(1, 900, 0, 0, 0, 0, 0, 0, `KL_ST_ABORTED, 1'b1);
    add_job(3, 300, 0, 10, 20, 0, 1, harq_b + 'h1000);
    add_job(2, 64, 5, 0, 0, 0, 0, 0);
    wait_jobs();

    // a HARQ read error, and an abort that arrives before the HARQ read
    // starts; neither job writes its HARQ buffer
    add_job(2, 200, 0, 29, 14, 1, 1, ERR_BASE + 'h2000, `KL_ST_DMA_READ_ERR);
    add_job(3, 300, 0, 10, 20, 1, 1, harq_c + 'h1000, `KL_ST_ABORTED, 1'b1);
    add_job(0, 100, 0, 0, 0, 1, 0, harq_a);
    wait_jobs();
    for (int j = job_count - 3; j < job_count - 1; j++) begin
      for (int v = 0; v < j_n[j]; v++) begin
        if (memory[j_harq[j]+v] != model_harq[j_harq[j]+v]) begin
          $error("job %0d wrote HARQ byte %0d", j, v);
          errors++;
          break;
        end
      end
    end

    // m = 3 with E = 9 and 41: fewer nibbles than a group are left in the
    // last beat once the earlier groups are taken
    add_job(1, 9, 0, 0, 0, 0, 0, 0);
    add_job(1, 41, 3, 0, 0, 0, 0, 0);
    wait_jobs();

    // GF(32) and GF(64): chains of five and six samples, symbols straddling
    // sample beats, four symbols a cycle, HARQ over transmissions
    if (GF_M_MAX >= 6) begin
      reprofile_slot(1, 5, 128, 8, 16, 16'h0003);
      reprofile_slot(2, 6, 128, 8, 16, 16'h0000);
      reprofile_slot(3, 6, 32, 3, 9, 16'h0100);
      timed_fill(2, 2048, 0, 0, 512 + 32);
      timed_fill(1, 2048, 0, 0, 512 + 32);
      timed_fill(2, 2048, 1, harq_a + 'h4000, 512 + 32);
      timed_fill(1, 2040, 1, harq_a + 'h5000, 512 + 32);
      for (int e = 1; e <= 12; e++) add_job(2, e, e, 0, 0, 0, 0, 0);
      for (int e = 1; e <= 12; e++) add_job(1, e, 3 * e, 0, 0, 0, 0, 0);
      t = buffer_length(1, 100, 37);
      add_job(1, 3000, t - 7, 100, 37, 0, 1, harq_b + 'h4000);
      add_job(1, 2500, 17, 100, 37, 1, 1, harq_b + 'h4000);
      add_job(1, 1111, 500, 100, 37, 1, 1, harq_b + 'h4000);
      t = buffer_length(2, 33, 129);
      add_job(2, 4097, t - 1, 33, 129, 0, 1, harq_c + 'h4000);
      add_job(2, 2999, 1234, 33, 129, 1, 1, harq_c + 'h4000);
      add_job(3, 500, 11, 5, 6, 0, 1, harq_c + 'h5000);
      add_job(3, 700, 200, 5, 6, 1, 1, harq_c + 'h5000);
      add_job(3, 64, 0, 5, 6, 1, 0, harq_c + 'h5000);
      add_job(2, 8000, 77, 0, 0, 1, 0, harq_a);
      add_job(1, 900, 0, 0, 0, 0, 0, 0, `KL_ST_DMA_READ_ERR);
      add_job(2, 900, 0, 0, 0, 0, 0, 0, `KL_ST_ABORTED, 1'b1);
      add_job(2, 100, 9, 0, 0, 0, 0, 0);
      wait_jobs();
      $display("GF(32) and GF(64) jobs done");
    end

    $display("combine reads: %0d on the low copy, %0d on the high copy, %0d cycles with four",
             copy_reads[0], copy_reads[1], four_slot_combines);
    if (copy_reads[0] == 0 || copy_reads[1] == 0 || four_slot_combines == 0) begin
      $error("a combine table copy was not read, or no cycle combined four symbols");
      errors++;
    end

    repeat (20) @(posedge clk);
    if (busy) begin
      $error("busy after the last job");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d jobs checked", job_count);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d of %0d jobs done", done_count, job_count);
  end

endmodule
