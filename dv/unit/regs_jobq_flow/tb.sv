// kl_regs_jobq with a memory behind its two DMA clients and three fake units
// that finish jobs after random delays. Expected completion records come from
// a model of the job rules written in this file.
`timescale 1ns / 1ps
`include "kl_defs.vh"

module tb;
  parameter int GF_M_MAX = 4;

  localparam int WATCHDOG_CYCLES = 600000;
  localparam int LANE_CNT_W = 5;

  // register offsets
  localparam int R_ID = 'h000;
  localparam int R_BUILD = 'h004;
  localparam int R_CTRL = 'h008;
  localparam int R_STATUS = 'h00C;
  localparam int R_IRQ_STATUS = 'h010;
  localparam int R_IRQ_ENABLE = 'h014;
  localparam int R_PROFILE_STATUS = 'h018;
  localparam int R_CN_ACTIVE = 'h020;
  localparam int R_VN_ACTIVE = 'h024;
  localparam int R_SYN_ACTIVE = 'h028;
  localparam int R_TABLE_LOADS = 'h02C;
  localparam int R_COUNTER_CLEAR = 'h030;
  localparam int R_TABLE_WAIT = 'h034;
  localparam int RING_CTRL = 'h00;
  localparam int RING_STATUS = 'h04;
  localparam int DESC_BASE = 'h08;
  localparam int DESC_SIZE = 'h0C;
  localparam int DESC_PROD = 'h10;
  localparam int DESC_CONS = 'h14;
  localparam int CPL_BASE = 'h18;
  localparam int CPL_SIZE = 'h1C;
  localparam int CPL_PROD = 'h20;
  localparam int CPL_CONS = 'h24;
  localparam int DROP_COUNT = 'h28;
  localparam int DROP_COOKIE = 'h2C;

  localparam int OP_DECODE = 1;
  localparam int OP_ENCODE = 2;
  localparam int OP_LOAD = 3;

  function automatic int ring_reg(input int ring, input int offset);
    return 'h100 + 'h40 * ring + offset;
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int seed;
  int errors = 0;

  task automatic fail(input string text);
    $error("%0t %s", $time, text);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // DUT

  logic [11:0] awaddr, araddr;
  logic [2:0] awprot, arprot;
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;
  logic irq;

  logic desc_rreq_valid, desc_rreq_ready, desc_rdata_valid, desc_rdata_ready;
  logic desc_rdata_last, desc_rdata_err;
  logic [ 31:0] desc_rreq_addr;
  logic [ 15:0] desc_rreq_beats;
  logic [127:0] desc_rdata;
  logic cpl_wreq_valid, cpl_wreq_ready, cpl_wdata_valid, cpl_wdata_ready;
  logic cpl_wdone_valid, cpl_wdone_err;
  logic [ 31:0] cpl_wreq_addr;
  logic [ 15:0] cpl_wreq_beats;
  logic [127:0] cpl_wdata;
  logic [ 15:0] cpl_wstrb;

  logic job_load_valid, job_load_ready, job_enc_valid, job_enc_ready;
  logic job_dec_valid, job_dec_ready;
  logic [1:0] job_tag, job_ring, job_slot;
  logic job_harq_in, job_harq_out;
  logic [5:0] job_max_iter;
  logic [15:0] job_e, job_k0, job_s, job_p, job_t;
  logic [31:0] job_src, job_dst, job_harq_addr;

  logic load_done_valid, load_done_ready, enc_done_valid, enc_done_ready;
  logic dec_done_valid, dec_done_ready;
  logic [1:0] load_done_tag, enc_done_tag, dec_done_tag;
  logic [7:0] load_done_status, enc_done_status, dec_done_status;
  logic [ 5:0] dec_done_iterations;
  logic [15:0] dec_done_weight;
  logic [23:0] dec_done_crc;
  logic dec_done_crc_checked, dec_done_crc_ok;

  logic [ 3:0] prof_valid;
  logic [15:0] prof_gen;
  logic [11:0] prof_gf_m;
  logic [31:0] prof_z;
  logic [15:0] prof_mb;
  logic [19:0] prof_nb;
  logic [ 7:0] prof_crc;
  logic [63:0] prof_punct;

  logic [ 3:0] abort_ring;
  logic halt, dma_idle, core_quiet;
  logic [LANE_CNT_W-1:0] cn_count, vn_count, syn_count;
  logic table_pulse;
  logic wait_pulse;

  // the unit's reset is registered as in kl_top, and its port flops take rst_n
  logic unit_rst_n;

  kl_reset_reg u_reset_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(unit_rst_n)
  );

  kl_regs_jobq #(.GF_M_MAX(GF_M_MAX)) dut (
      .clk                   (clk),
      .rst_n                 (unit_rst_n),
      .bus_rst_n             (rst_n),
      .test_en               (1'b0),
      .s_axil_awaddr         (awaddr),
      .s_axil_awprot         (awprot),
      .s_axil_awvalid        (awvalid),
      .s_axil_awready        (awready),
      .s_axil_wdata          (wdata),
      .s_axil_wstrb          (wstrb),
      .s_axil_wvalid         (wvalid),
      .s_axil_wready         (wready),
      .s_axil_bresp          (bresp),
      .s_axil_bvalid         (bvalid),
      .s_axil_bready         (bready),
      .s_axil_araddr         (araddr),
      .s_axil_arprot         (arprot),
      .s_axil_arvalid        (arvalid),
      .s_axil_arready        (arready),
      .s_axil_rdata          (rdata),
      .s_axil_rresp          (rresp),
      .s_axil_rvalid         (rvalid),
      .s_axil_rready         (rready),
      .irq                   (irq),
      .m_desc_rreq_valid     (desc_rreq_valid),
      .m_desc_rreq_ready     (desc_rreq_ready),
      .m_desc_rreq_addr      (desc_rreq_addr),
      .m_desc_rreq_beats     (desc_rreq_beats),
      .m_desc_rdata_valid    (desc_rdata_valid),
      .m_desc_rdata_ready    (desc_rdata_ready),
      .m_desc_rdata          (desc_rdata),
      .m_desc_rdata_last     (desc_rdata_last),
      .m_desc_rdata_err      (desc_rdata_err),
      .m_cpl_wreq_valid      (cpl_wreq_valid),
      .m_cpl_wreq_ready      (cpl_wreq_ready),
      .m_cpl_wreq_addr       (cpl_wreq_addr),
      .m_cpl_wreq_beats      (cpl_wreq_beats),
      .m_cpl_wdata_valid     (cpl_wdata_valid),
      .m_cpl_wdata_ready     (cpl_wdata_ready),
      .m_cpl_wdata           (cpl_wdata),
      .m_cpl_wstrb           (cpl_wstrb),
      .m_cpl_wdone_valid     (cpl_wdone_valid),
      .m_cpl_wdone_err       (cpl_wdone_err),
      .m_job_load_valid      (job_load_valid),
      .m_job_load_ready      (job_load_ready),
      .m_job_enc_valid       (job_enc_valid),
      .m_job_enc_ready       (job_enc_ready),
      .m_job_dec_valid       (job_dec_valid),
      .m_job_dec_ready       (job_dec_ready),
      .m_job_tag             (job_tag),
      .m_job_ring            (job_ring),
      .m_job_slot            (job_slot),
      .m_job_harq_in         (job_harq_in),
      .m_job_harq_out        (job_harq_out),
      .m_job_max_iter        (job_max_iter),
      .m_job_e               (job_e),
      .m_job_k0              (job_k0),
      .m_job_s               (job_s),
      .m_job_p               (job_p),
      .m_job_t               (job_t),
      .m_job_src             (job_src),
      .m_job_dst             (job_dst),
      .m_job_harq_addr       (job_harq_addr),
      .s_load_done_valid     (load_done_valid),
      .s_load_done_ready     (load_done_ready),
      .s_load_done_tag       (load_done_tag),
      .s_load_done_status    (load_done_status),
      .s_enc_done_valid      (enc_done_valid),
      .s_enc_done_ready      (enc_done_ready),
      .s_enc_done_tag        (enc_done_tag),
      .s_enc_done_status     (enc_done_status),
      .s_dec_done_valid      (dec_done_valid),
      .s_dec_done_ready      (dec_done_ready),
      .s_dec_done_tag        (dec_done_tag),
      .s_dec_done_status     (dec_done_status),
      .s_dec_done_iterations (dec_done_iterations),
      .s_dec_done_weight     (dec_done_weight),
      .s_dec_done_crc        (dec_done_crc),
      .s_dec_done_crc_checked(dec_done_crc_checked),
      .s_dec_done_crc_ok     (dec_done_crc_ok),
      .prof_valid            (prof_valid),
      .prof_gen              (prof_gen),
      .prof_gf_m             (prof_gf_m),
      .prof_z                (prof_z),
      .prof_mb               (prof_mb),
      .prof_nb               (prof_nb),
      .prof_crc              (prof_crc),
      .prof_punct            (prof_punct),
      .abort_ring            (abort_ring),
      .halt                  (halt),
      .dma_idle              (dma_idle),
      .core_quiet            (core_quiet),
      .cn_active_count       (cn_count),
      .vn_active_count       (vn_count),
      .syn_active_count      (syn_count),
      .table_load_pulse      (table_pulse),
      .table_wait_pulse      (wait_pulse)
  );

  // Processes below act just after each rising edge and read DUT outputs as
  // they were before it, so no simulator sees a race at the edge.
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  logic awready_seen, wready_seen, bvalid_seen, arready_seen, rvalid_seen;
  logic [1:0] bresp_seen, rresp_seen;
  logic [31:0] rdata_seen;
  logic desc_rdata_ready_seen, cpl_wreq_valid_seen, cpl_wdata_valid_seen;
  logic [31:0] cpl_wreq_addr_seen;
  logic [15:0] cpl_wreq_beats_seen, cpl_wstrb_seen;
  logic [127:0] cpl_wdata_seen;
  logic load_done_ready_seen, enc_done_ready_seen, dec_done_ready_seen;
  always @(negedge clk) awready_seen <= awready;
  always @(negedge clk) wready_seen <= wready;
  always @(negedge clk) bvalid_seen <= bvalid;
  always @(negedge clk) bresp_seen <= bresp;
  always @(negedge clk) arready_seen <= arready;
  always @(negedge clk) rvalid_seen <= rvalid;
  always @(negedge clk) rdata_seen <= rdata;
  always @(negedge clk) rresp_seen <= rresp;
  always @(negedge clk) desc_rdata_ready_seen <= desc_rdata_ready;
  always @(negedge clk) cpl_wreq_valid_seen <= cpl_wreq_valid;
  always @(negedge clk) cpl_wreq_addr_seen <= cpl_wreq_addr;
  always @(negedge clk) cpl_wreq_beats_seen <= cpl_wreq_beats;
  always @(negedge clk) cpl_wdata_valid_seen <= cpl_wdata_valid;
  always @(negedge clk) cpl_wdata_seen <= cpl_wdata;
  always @(negedge clk) cpl_wstrb_seen <= cpl_wstrb;
  always @(negedge clk) load_done_ready_seen <= load_done_ready;
  always @(negedge clk) enc_done_ready_seen <= enc_done_ready;
  always @(negedge clk) dec_done_ready_seen <= dec_done_ready;

  // ---------------------------------------------------------------------------
  // Profiles: fixed shapes, validity and generation change with loads

  int p_m[4] = '{2, 3, 4, 2};
  int p_z[4] = '{16, 32, 64, 128};
  int p_mb[4] = '{4, 2, 8, 8};
  int p_nb[4] = '{12, 6, 16, 16};
  int p_crc[4] = '{0, 1, 2, 0};
  int p_punct[4] = '{'h0003, 'h0000, 'h0001, 'h0003};
  bit slot_valid[4];
  int slot_gen[4];

  always @(*) begin
    for (int s = 0; s < 4; s++) begin
      prof_valid[s] = slot_valid[s];
      prof_gen[s*4+:4] = 4'(slot_gen[s]);
      prof_gf_m[s*3+:3] = 3'(p_m[s]);
      prof_z[s*8+:8] = 8'(p_z[s]);
      prof_mb[s*4+:4] = 4'(p_mb[s]);
      prof_nb[s*5+:5] = 5'(p_nb[s]);
      prof_crc[s*2+:2] = 2'(p_crc[s]);
      prof_punct[s*16+:16] = 16'(p_punct[s]);
    end
  end

  // ---------------------------------------------------------------------------
  // Job model

  typedef struct {
    int opcode;
    int slot;
    bit harq_in;
    bit harq_out;
    int max_iter;
    logic [31:0] cookie;
    int e;
    int k0;
    int s;
    int p;
    logic [31:0] dst;
    logic [31:0] harq;
    int ring;
    int seq;
    // unit outcome
    int status;
    int delay;
    int iterations;
    int weight;
    int crc;
    bit crc_checked;
    bit crc_ok;
  } job_desc_t;

  typedef struct {
    logic [31:0] cookie;
    int status;
    int opcode;
    int iterations;
    int weight;
    int index;
    int crc;
    bit checked;
    bit ok;
  } record_t;

  job_desc_t jobs[logic [31:0]];
  record_t expected[4][$];
  int posted[4];
  int consumed[4];
  int ring_seq[4];
  logic [31:0] next_cookie = 32'h1000;

  // circular buffer length, counted symbol by symbol
  function automatic int model_t(input int slot, input int s, input int p);
    int n = p_nb[slot] * p_z[slot];
    int k = (p_nb[slot] - p_mb[slot]) * p_z[slot];
    int t = 0;
    for (int v = 0; v < n; v++) begin
      bit shortened = (v >= k - s) && (v < k);
      bit punctured = p_punct[slot][v/p_z[slot]] || (v >= n - p);
      if (!shortened && !punctured) t++;
    end
    return t;
  endfunction

  function automatic int model_check(input job_desc_t j);
    int n = p_nb[j.slot] * p_z[j.slot];
    int k = (p_nb[j.slot] - p_mb[j.slot]) * p_z[j.slot];
    int t;
    if (j.opcode == OP_DECODE && (j.max_iter < 1 || j.max_iter > 32)) return `KL_ST_DESC_INVALID;
    if (j.e < 1 || j.e > 8192) return `KL_ST_DESC_INVALID;
    if (j.s >= k || j.p > n - k) return `KL_ST_DESC_INVALID;
    t = model_t(j.slot, j.s, j.p);
    if (t == 0 || j.k0 >= t) return `KL_ST_DESC_INVALID;
    if (j.opcode == OP_DECODE && p_crc[j.slot] != 0 &&
        (k - j.s) * p_m[j.slot] <= (p_crc[j.slot] == 1 ? 16 : 24))
      return `KL_ST_DESC_INVALID;
    return `KL_ST_OK;
  endfunction

  // a well-formed job on a slot
  function automatic job_desc_t make_job(input int ring, input int opcode, input int slot);
    job_desc_t j;
    int n = p_nb[slot] * p_z[slot];
    int k = (p_nb[slot] - p_mb[slot]) * p_z[slot];
    j.opcode = opcode;
    j.slot = slot;
    j.harq_in = $urandom_range(0, 1);
    j.harq_out = $urandom_range(0, 1);
    j.max_iter = $urandom_range(1, 32);
    j.cookie = next_cookie;
    next_cookie += 32'h11;
    j.s = $urandom_range(0, k / 2);
    j.p = $urandom_range(0, (n - k) / 2);
    j.e = $urandom_range(1, 8192);
    j.k0 = $urandom_range(0, model_t(slot, j.s, j.p) - 1);
    j.dst = {$urandom, 4'd0};
    j.harq = {$urandom, 4'd0};
    j.ring = ring;
    j.status = (opcode == OP_DECODE) ? $urandom_range(0, 2) : `KL_ST_OK;
    if ($urandom_range(0, 7) == 0) j.status = `KL_ST_DMA_READ_ERR;
    j.delay = $urandom_range(5, 120);
    j.iterations = $urandom_range(1, 32);
    j.weight = $urandom_range(0, 600);
    j.crc = $urandom_range(0, 24'hFFFFFF);
    j.crc_checked = $urandom_range(0, 1);
    j.crc_ok = $urandom_range(0, 1);
    return j;
  endfunction

  // the record a job should produce
  function automatic record_t model_record(input job_desc_t j, input int index, input bit slot_ok,
                                           input int override);
    record_t r;
    r.cookie = j.cookie;
    r.opcode = j.opcode;
    r.index = index;
    r.iterations = 0;
    r.weight = 0;
    r.crc = 0;
    r.checked = 0;
    r.ok = 0;
    if (j.opcode == OP_LOAD) begin
      r.status = j.status;
    end else if (j.opcode == OP_DECODE || j.opcode == OP_ENCODE) begin
      if (!slot_ok) r.status = `KL_ST_PROFILE_INVALID;
      else r.status = model_check(j);
      if (r.status == `KL_ST_OK) begin
        r.status = j.status;
        if (j.opcode == OP_DECODE) begin
          r.iterations = j.iterations;
          r.weight = j.weight;
          r.crc = j.crc;
          r.checked = j.crc_checked;
          r.ok = j.crc_ok;
        end
      end
    end else begin
      r.status = `KL_ST_DESC_INVALID;
    end
    if (override >= 0) begin
      r.status = override;
      r.iterations = 0;
      r.weight = 0;
      r.crc = 0;
      r.checked = 0;
      r.ok = 0;
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory behind the DMA clients

  logic [127:0] memory[logic [27:0]];
  bit desc_error_line[logic [27:0]];
  bit cpl_error_line[logic [27:0]];
  int desc_base[4];
  int desc_size[4];
  int cpl_base[4];
  int cpl_size[4];
  logic [31:0] fetch_log[$];
  int cpl_attempts = 0;

  function automatic void put_descriptor(input int ring, input int index, input job_desc_t j);
    logic [ 27:0] line = 28'((desc_base[ring] + 32 * index) >> 4);
    logic [127:0] low;
    logic [127:0] high;
    low[31:0] = {
      2'b00, 6'(j.max_iter), 6'd0, j.harq_out, j.harq_in, 6'd0, 2'(j.slot), 8'(j.opcode)
    };
    low[63:32] = j.cookie;
    low[95:64] = {16'(j.k0), 16'(j.e)};
    low[127:96] = {16'(j.p), 16'(j.s)};
    high = {32'hDEAD_BEEF, j.harq | 32'h7, j.dst | 32'h3, {j.cookie[27:0], 4'h5}};
    memory[line] = low;
    memory[line+1] = high;
  endfunction

  // descriptor reads: two beats after a random delay
  typedef struct {
    logic [27:0] line;
    int beats;
  } read_t;
  read_t desc_reads[$];
  int desc_busy = 0;
  int desc_delay = 0;
  bit stall_desc = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_rreq_ready <= 1'b0;
      desc_reads.delete();
    end else begin
      desc_rreq_ready <= !stall_desc && ($urandom_range(0, 2) != 0);
      if (desc_rreq_valid && desc_rreq_ready) begin
        read_t q;
        q.line  = desc_rreq_addr[31:4];
        q.beats = desc_rreq_beats;
        desc_reads.push_back(q);
        fetch_log.push_back(desc_rreq_addr);
        if (desc_rreq_addr[3:0] != 0) fail("descriptor address unaligned");
      end
    end
  end

  initial begin
    desc_rdata_valid = 1'b0;
    desc_rdata_last = 1'b0;
    desc_rdata_err = 1'b0;
    desc_rdata = '0;
    forever begin
      tick();
      if (!rst_n || desc_reads.size() == 0) continue;
      desc_busy = 1;
      repeat ($urandom_range(0, 10) + desc_delay) tick();
      begin
        automatic read_t q = desc_reads[0];
        for (int beat = 0; beat < q.beats; beat++) begin
          desc_rdata_valid = 1'b1;
          desc_rdata = memory.exists(q.line + beat) ? memory[q.line+beat] : '0;
          desc_rdata_err = desc_error_line.exists(q.line + beat);
          desc_rdata_last = (beat == q.beats - 1);
          tick();
          while (!desc_rdata_ready_seen && rst_n) tick();
          desc_rdata_valid = 1'b0;
          while ($urandom_range(0, 2) == 0) tick();
        end
      end
      if (desc_reads.size() != 0) void'(desc_reads.pop_front());
      desc_busy = 0;
    end
  end

  // record writes: the record lands in memory unless its line is an error line
  logic [ 31:0] cpl_addr_taken;
  logic [127:0] cpl_data_taken;
  bit cpl_have_req, cpl_have_data;
  int cpl_busy = 0;
  bit stall_record = 0;

  initial begin
    cpl_wreq_ready  = 1'b0;
    cpl_wdata_ready = 1'b0;
    cpl_wdone_valid = 1'b0;
    cpl_wdone_err   = 1'b0;
    forever begin
      tick();
      cpl_wdone_valid = 1'b0;
      if (!rst_n) begin
        cpl_have_req = 0;
        cpl_have_data = 0;
        cpl_wreq_ready = 1'b0;
        cpl_wdata_ready = 1'b0;
        continue;
      end
      if (cpl_wreq_valid_seen && cpl_wreq_ready) begin
        cpl_have_req   = 1;
        cpl_addr_taken = cpl_wreq_addr_seen;
        if (cpl_wreq_beats_seen != 1) fail("record write of more than one beat");
      end
      if (cpl_wdata_valid_seen && cpl_wdata_ready) begin
        cpl_have_data  = 1;
        cpl_data_taken = cpl_wdata_seen;
        if (cpl_wstrb_seen != 16'hFFFF) fail("record write with partial strobes");
      end
      cpl_wreq_ready = !stall_record && !cpl_have_req && ($urandom_range(0, 2) != 0);
      cpl_wdata_ready = !cpl_have_data && ($urandom_range(0, 2) != 0);
      cpl_busy = cpl_have_req || cpl_have_data;
      if (cpl_have_req && cpl_have_data) begin
        cpl_wreq_ready  = 1'b0;
        cpl_wdata_ready = 1'b0;
        repeat ($urandom_range(2, 12)) tick();
        cpl_attempts++;
        if (!cpl_error_line.exists(cpl_addr_taken[31:4]))
          memory[cpl_addr_taken[31:4]] = cpl_data_taken;
        cpl_wdone_valid = 1'b1;
        cpl_wdone_err   = cpl_error_line.exists(cpl_addr_taken[31:4]);
        // an error hits one write only, so a retried record would land
        cpl_error_line.delete(cpl_addr_taken[31:4]);
        cpl_have_req = 0;
        cpl_have_data = 0;
        cpl_busy = 0;
      end
    end
  end

  assign dma_idle   = (desc_reads.size() == 0) && !desc_busy && !cpl_busy && !desc_rreq_valid;
  assign core_quiet = 1'b1;

  // ---------------------------------------------------------------------------
  // Fake units

  typedef struct {
    int tag;
    logic [31:0] cookie;
    longint finish;
  } run_t;

  run_t load_runs[$];
  run_t enc_runs[$];
  run_t dec_runs[$];
  longint cycle = 0;
  int load_running[4];
  int coded_running[4];
  int last_seq[3][4];
  bit order_exempt[logic [31:0]];
  int dispatched = 0;
  int unit_capacity = 4;
  longint dispatch_cycle[logic [31:0]];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic take_job(input int unit, ref run_t runs[$]);
    logic [31:0] cookie = {4'd0, job_src[31:4]};
    run_t r;
    if (!jobs.exists(cookie)) begin
      fail($sformatf("dispatch of unknown job %h", cookie));
      return;
    end
    begin
      job_desc_t j = jobs[cookie];
      int want = (j.opcode == OP_LOAD) ? 0 : (j.opcode == OP_ENCODE) ? 1 : 2;
      if (unit != want) fail($sformatf("job %h went to unit %0d", cookie, unit));
      if (job_ring != j.ring || job_slot != j.slot) fail($sformatf("job %h ring or slot", cookie));
      if (j.opcode != OP_LOAD) begin
        if (job_e != j.e || job_k0 != j.k0 || job_s != j.s || job_p != j.p)
          fail($sformatf("job %h rate matching fields", cookie));
        if (job_dst != j.dst || job_harq_addr != j.harq || job_harq_in != j.harq_in ||
            job_harq_out != j.harq_out || job_max_iter != j.max_iter)
          fail($sformatf("job %h buffer fields", cookie));
        if (job_t != model_t(j.slot, j.s, j.p))
          fail($sformatf("job %h T %0d, model %0d", cookie, job_t, model_t(j.slot, j.s, j.p)));
        if (!slot_valid[j.slot]) fail($sformatf("job %h dispatched on an invalid slot", cookie));
        if (load_running[j.slot] != 0) fail($sformatf("job %h runs beside a load", cookie));
        coded_running[j.slot]++;
      end else begin
        if (coded_running[j.slot] != 0) fail($sformatf("load %h runs beside a job", cookie));
        if (load_running[j.slot] != 0) fail($sformatf("load %h beside a load", cookie));
        load_running[j.slot]++;
      end
      if (!order_exempt.exists(cookie)) begin
        if (j.seq < last_seq[unit][j.ring]) fail($sformatf("job %h out of order", cookie));
        last_seq[unit][j.ring] = j.seq;
      end
      dispatch_cycle[cookie] = cycle;
      r.tag = job_tag;
      r.cookie = cookie;
      r.finish = cycle + j.delay;
      runs.push_back(r);
      dispatched++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      job_load_ready <= 1'b0;
      job_enc_ready  <= 1'b0;
      job_dec_ready  <= 1'b0;
    end else begin
      // ready stays up until a job is taken, as in the real units, and
      // rises again at random while the unit has room
      if (job_load_valid && job_load_ready) begin
        take_job(0, load_runs);
        job_load_ready <= 1'b0;
      end else if (!job_load_ready) begin
        job_load_ready <= (load_runs.size() < unit_capacity) && ($urandom_range(0, 2) != 0);
      end
      if (job_enc_valid && job_enc_ready) begin
        take_job(1, enc_runs);
        job_enc_ready <= 1'b0;
      end else if (!job_enc_ready) begin
        job_enc_ready <= (enc_runs.size() < unit_capacity) && ($urandom_range(0, 2) != 0);
      end
      if (job_dec_valid && job_dec_ready) begin
        take_job(2, dec_runs);
        job_dec_ready <= 1'b0;
      end else if (!job_dec_ready) begin
        job_dec_ready <= (dec_runs.size() < unit_capacity) && ($urandom_range(0, 2) != 0);
      end
    end
  end

  // a job ends at its finish time, or soon after its ring starts aborting
  function automatic int ready_run(ref run_t runs[$]);
    for (int n = 0; n < runs.size(); n++) begin
      if (cycle >= runs[n].finish || (abort_ring[jobs[runs[n].cookie].ring] && $urandom_range(
              0, 49
          ) == 0))
        return n;
    end
    return -1;
  endfunction

  initial begin
    load_done_valid = 1'b0;
    enc_done_valid  = 1'b0;
    dec_done_valid  = 1'b0;
    forever begin
      int n;
      tick();
      if (!rst_n) begin
        load_done_valid = 1'b0;
        enc_done_valid  = 1'b0;
        dec_done_valid  = 1'b0;
        load_runs.delete();
        enc_runs.delete();
        dec_runs.delete();
        continue;
      end

      // loads change the slot in the handshake cycle
      if (load_done_valid && load_done_ready_seen) begin
        automatic job_desc_t j = jobs[load_runs[0].cookie];
        load_running[j.slot]--;
        slot_valid[j.slot] = (j.status == `KL_ST_OK) && !abort_ring[j.ring];
        if (slot_valid[j.slot]) slot_gen[j.slot] = (slot_gen[j.slot] + 1) % 16;
        void'(load_runs.pop_front());
        load_done_valid = 1'b0;
      end
      if (enc_done_valid && enc_done_ready_seen) begin
        coded_running[jobs[enc_runs[0].cookie].slot]--;
        void'(enc_runs.pop_front());
        enc_done_valid = 1'b0;
      end
      if (dec_done_valid && dec_done_ready_seen) begin
        coded_running[jobs[dec_runs[0].cookie].slot]--;
        void'(dec_runs.pop_front());
        dec_done_valid = 1'b0;
      end

      // pick a finished run and move it to the front
      if (!load_done_valid || load_done_ready_seen) begin
        n = ready_run(load_runs);
        if (n >= 0) begin
          automatic run_t r = load_runs[n];
          load_runs.delete(n);
          load_runs.push_front(r);
          load_done_valid = 1'b1;
          load_done_tag = 2'(r.tag);
          load_done_status = 8'(jobs[r.cookie].status);
        end
      end
      if (!enc_done_valid || enc_done_ready_seen) begin
        n = ready_run(enc_runs);
        if (n >= 0) begin
          automatic run_t r = enc_runs[n];
          enc_runs.delete(n);
          enc_runs.push_front(r);
          enc_done_valid = 1'b1;
          enc_done_tag = 2'(r.tag);
          enc_done_status = 8'(jobs[r.cookie].status);
        end
      end
      if (!dec_done_valid || dec_done_ready_seen) begin
        n = ready_run(dec_runs);
        if (n >= 0) begin
          automatic run_t r = dec_runs[n];
          automatic job_desc_t j = jobs[r.cookie];
          dec_runs.delete(n);
          dec_runs.push_front(r);
          dec_done_valid = 1'b1;
          dec_done_tag = 2'(r.tag);
          dec_done_status = 8'(j.status);
          dec_done_iterations = 6'(j.iterations);
          dec_done_weight = 16'(j.weight);
          dec_done_crc = 24'(j.crc);
          dec_done_crc_checked = j.crc_checked;
          dec_done_crc_ok = j.crc_ok;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register port

  task automatic reg_write(input int addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    int order = $urandom_range(0, 2);
    awaddr = 12'(addr);
    wdata  = data;
    wstrb  = strb;
    if (order == 0) begin
      automatic bit aw_done = 1'b0;
      automatic bit w_done = 1'b0;
      awvalid = 1'b1;
      wvalid  = 1'b1;
      while (!(aw_done && w_done)) begin
        tick();
        if (!aw_done && awready_seen) begin
          aw_done = 1'b1;
          awvalid = 1'b0;
        end
        if (!w_done && wready_seen) begin
          w_done = 1'b1;
          wvalid = 1'b0;
        end
      end
    end else if (order == 1) begin
      awvalid = 1'b1;
      tick();
      while (!awready_seen) tick();
      awvalid = 1'b0;
      repeat ($urandom_range(0, 3)) tick();
      wvalid = 1'b1;
      tick();
      while (!wready_seen) tick();
      wvalid = 1'b0;
    end else begin
      wvalid = 1'b1;
      tick();
      while (!wready_seen) tick();
      wvalid = 1'b0;
      repeat ($urandom_range(0, 3)) tick();
      awvalid = 1'b1;
      tick();
      while (!awready_seen) tick();
      awvalid = 1'b0;
    end
    bready = ($urandom_range(0, 1) == 0);
    tick();
    while (!(bvalid_seen && bready)) begin
      bready = 1'b1;
      tick();
    end
    if (bresp_seen != 2'b00) fail("write response not OKAY");
    bready = 1'b0;
  endtask

  task automatic reg_read(input int addr, output logic [31:0] data);
    araddr  = 12'(addr);
    arvalid = 1'b1;
    tick();
    while (!arready_seen) tick();
    arvalid = 1'b0;
    rready  = ($urandom_range(0, 1) == 0);
    tick();
    while (!(rvalid_seen && rready)) begin
      rready = 1'b1;
      tick();
    end
    data = rdata_seen;
    if (rresp_seen != 2'b00) fail("read response not OKAY");
    rready = 1'b0;
  endtask

  task automatic expect_reg(input int addr, input logic [31:0] mask, input logic [31:0] value,
                            input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== value)
      fail($sformatf(
           "%s: register %h reads %h, expected %h under mask %h", what, addr, data, value, mask));
  endtask

  // ---------------------------------------------------------------------------
  // Scenario helpers

  task automatic reset_block();
    rst_n   = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awprot  = '0;
    arprot  = '0;

    // The port flops clear at the first edge with rst_n low, so the port is
    // quiet from the second edge on.
    tick();
    repeat (4) begin
      tick();
      if (awready_seen || wready_seen || arready_seen || bvalid_seen || rvalid_seen)
        fail("register port ready or valid at an edge in reset");
    end

    jobs.delete();
    memory.delete();
    desc_error_line.delete();
    cpl_error_line.delete();
    fetch_log.delete();
    order_exempt.delete();
    dispatch_cycle.delete();
    unit_capacity = 4;
    for (int r = 0; r < 4; r++) begin
      expected[r].delete();
      posted[r]   = 0;
      consumed[r] = 0;
      ring_seq[r] = 0;
      for (int u = 0; u < 3; u++) last_seq[u][r] = -1;
    end
    for (int s = 0; s < 4; s++) begin
      load_running[s] = 0;
      coded_running[s] = 0;
      slot_gen[s] = 0;
    end
    slot_valid = '{1, 0, 1, 1};
    // The first edge with rst_n high still resets the logic, so a read
    // presented in the cycle after rst_n rises is taken at the second edge.
    rst_n = 1'b1;
    araddr = 12'(R_ID);
    arvalid = 1'b1;
    tick();
    if (awready_seen || wready_seen || arready_seen || bvalid_seen || rvalid_seen)
      fail("register port ready or valid at the first edge with rst_n high");
    tick();
    if (!arready_seen) fail("no read taken at the second edge with rst_n high");
    if (!awready_seen || !wready_seen) fail("write channels not ready out of reset");
    arvalid = 1'b0;
    rready  = 1'b1;
    tick();
    while (!rvalid_seen) tick();
    if (rdata_seen != 32'h4B4C4450) fail($sformatf("ID reads %h", rdata_seen));
    rready = 1'b0;
    tick();
  endtask

  task automatic setup_ring(input int ring, input int dsize, input int csize);
    desc_base[ring] = 'h10000 + 'h4000 * ring;
    desc_size[ring] = dsize;
    cpl_base[ring]  = 'h40000 + 'h2000 * ring;
    cpl_size[ring]  = csize;
    reg_write(ring_reg(ring, DESC_BASE), desc_base[ring]);
    reg_write(ring_reg(ring, DESC_SIZE), dsize);
    reg_write(ring_reg(ring, CPL_BASE), cpl_base[ring]);
    reg_write(ring_reg(ring, CPL_SIZE), csize);
  endtask

  task automatic enable_ring(input int ring);
    reg_write(ring_reg(ring, RING_CTRL), 32'h1);
  endtask

  // put a job on a ring and note the record it should produce
  task automatic post(input job_desc_t j, input bit slot_ok = 1, input int override = -1,
                      input bit publish = 1);
    int index = posted[j.ring] % desc_size[j.ring];
    j.seq = ring_seq[j.ring]++;
    jobs[j.cookie] = j;
    put_descriptor(j.ring, index, j);
    expected[j.ring].push_back(model_record(j, index, slot_ok, override));
    posted[j.ring]++;
    if (publish) reg_write(ring_reg(j.ring, DESC_PROD), posted[j.ring] % desc_size[j.ring]);
  endtask

  task automatic publish(input int ring);
    reg_write(ring_reg(ring, DESC_PROD), posted[ring] % desc_size[ring]);
  endtask

  // wait until a ring has written a number of records
  task automatic wait_records(input int ring, input int count, input int limit = 60000);
    logic [31:0] data;
    int waited = 0;
    forever begin
      reg_read(ring_reg(ring, CPL_PROD), data);
      if (data == count % cpl_size[ring]) break;
      repeat (20) tick();
      waited += 20;
      if (waited > limit) begin
        fail($sformatf("ring %0d: CPL_PROD %0d, waiting for %0d", ring, data, count));
        break;
      end
    end
  endtask

  // compare the written records with the model, and let software consume them
  task automatic check_records(input int ring, input int count);
    int first = consumed[ring];
    for (int n = 0; n < count; n++) begin
      int slot = (first + n) % cpl_size[ring];
      logic [127:0] got = memory.exists(
          28'((cpl_base[ring] + 16 * slot) >> 4)
      ) ? memory[28'((cpl_base[ring]+16*slot)>>4)] : 'x;
      record_t want;
      logic [127:0] value;
      if (expected[ring].size() == 0) begin
        fail($sformatf("ring %0d: record beyond the model", ring));
        return;
      end
      want = expected[ring].pop_front();
      value = {
        6'd0,
        want.ok,
        want.checked,
        24'(want.crc),
        16'(want.index),
        16'(want.weight),
        8'd0,
        8'(want.opcode),
        8'(want.iterations),
        8'(want.status),
        want.cookie
      };
      if (got !== value)
        fail($sformatf("ring %0d record %0d: got %h, expected %h", ring, first + n, got, value));
    end
    consumed[ring] += count;
    reg_write(ring_reg(ring, CPL_CONS), consumed[ring] % cpl_size[ring]);
  endtask

  task automatic run_ring(input int ring);
    int count = expected[ring].size();
    wait_records(ring, consumed[ring] + count);
    check_records(ring, count);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios

  // two rings of mixed jobs, some with bad fields or opcodes
  task automatic scenario_mixed();
    reset_block();
    setup_ring(0, 8, 4);
    setup_ring(1, 16, 16);
    enable_ring(0);
    enable_ring(1);
    for (int n = 0; n < 24; n++) begin
      automatic int ring = n % 2;
      automatic int kind = $urandom_range(0, 9);
      automatic int slot = (kind < 5) ? 0 : (kind < 8) ? 2 : 3;
      automatic
      job_desc_t
      j = make_job(
          ring, ($urandom_range(0, 1) == 0) ? OP_DECODE : OP_ENCODE, slot
      );
      if ($urandom_range(0, 5) == 0) j.k0 = model_t(slot, j.s, j.p) + $urandom_range(0, 3);
      if ($urandom_range(0, 9) == 0) j.opcode = $urandom_range(4, 255);
      post(j);
      // ring 0 keeps at most three records before software takes them
      if (ring == 0 && posted[0] - consumed[0] == 3) begin
        wait_records(0, posted[0]);
        check_records(0, 3);
      end
    end
    run_ring(1);
  endtask

  // a full completion ring stops its own fetches, other rings go on
  task automatic scenario_full();
    reset_block();
    setup_ring(0, 16, 4);
    setup_ring(1, 16, 16);
    enable_ring(0);
    enable_ring(1);
    for (int n = 0; n < 8; n++) begin
      automatic job_desc_t j = make_job(0, OP_ENCODE, 0);
      j.delay = 10;
      post(j, 1, -1, 0);
    end
    publish(0);
    for (int n = 0; n < 6; n++) post(make_job(1, OP_DECODE, 2), 1, -1, 0);
    publish(1);
    repeat (800) tick();
    expect_reg(ring_reg(0, DESC_CONS), 32'hFFFF, 3, "fetches stop at a full completion ring");
    expect_reg(ring_reg(0, CPL_PROD), 32'hFFFF, 3, "three records fit a ring of four");
    run_ring(1);
    while (expected[0].size() != 0) begin
      automatic int batch = (expected[0].size() < 3) ? expected[0].size() : 3;
      wait_records(0, consumed[0] + batch);
      check_records(0, batch);
    end
  endtask

  // Strict priority: ring 0 is drained before ring 2 starts. Ring 0 posts
  // four jobs, so it never reaches its own limit of four in flight.
  task automatic scenario_priority();
    int ring0 = 0;
    reset_block();
    reg_write(R_CTRL, 32'h1);
    setup_ring(0, 8, 8);
    setup_ring(2, 8, 8);
    enable_ring(2);
    enable_ring(0);
    for (int n = 0; n < 6; n++) post(make_job(2, OP_ENCODE, 0));
    for (int n = 0; n < 4; n++) post(make_job(0, OP_DECODE, 3));
    repeat (50) tick();
    if (fetch_log.size() != 0) fail("descriptor fetched while HALT");
    reg_write(R_CTRL, 32'h0);
    run_ring(0);
    run_ring(2);
    for (int n = 0; n < fetch_log.size(); n++) begin
      if (fetch_log[n] >= desc_base[0] && fetch_log[n] < desc_base[0] + 'h1000) ring0++;
      else if (ring0 != 4) fail("ring 2 fetched while ring 0 had work");
    end
  endtask

  // loads on a slot and the jobs around them
  task automatic scenario_profiles();
    job_desc_t j;
    logic [31:0] data;
    reset_block();
    setup_ring(0, 16, 16);
    setup_ring(1, 16, 16);
    setup_ring(2, 16, 16);
    enable_ring(0);

    // load then decode and encode on an invalid slot
    j = make_job(0, OP_LOAD, 1);
    j.status = `KL_ST_OK;
    j.delay = 300;
    post(j);
    post(make_job(0, OP_DECODE, 1));
    post(make_job(0, OP_ENCODE, 1));
    repeat (100) tick();
    expect_reg(R_PROFILE_STATUS, 32'h0000_0F00, 32'h0000_0600, "slot 1 pending with a held job");
    run_ring(0);
    expect_reg(R_PROFILE_STATUS, 32'h0000_FF00, 32'h0000_1100, "slot 1 valid, generation 1");

    // decode, refused load, decode on a valid slot
    j = make_job(0, OP_DECODE, 2);
    j.delay = 400;
    post(j);
    j = make_job(0, OP_LOAD, 2);
    j.status = `KL_ST_PROFILE_REFUSED;
    post(j);
    post(make_job(0, OP_DECODE, 2), 0);
    run_ring(0);
    if (slot_valid[2]) fail("slot 2 valid after a refused load");

    // two rings: ring 1 loads slot 3 slowly, ring 0 holds a decode behind it
    // and waits at a second load, ring 2 goes on meanwhile
    enable_ring(1);
    enable_ring(2);
    j = make_job(1, OP_LOAD, 3);
    j.status = `KL_ST_OK;
    j.delay = 1500;
    post(j);
    do reg_read(ring_reg(1, DESC_CONS), data); while (data != 1);
    j = make_job(0, OP_DECODE, 3);
    order_exempt[j.cookie] = 1;
    post(j);
    j = make_job(0, OP_LOAD, 3);
    j.status = `KL_ST_OK;
    post(j);
    post(make_job(0, OP_ENCODE, 3));
    for (int n = 0; n < 4; n++) post(make_job(2, OP_ENCODE, 0));
    wait_records(2, 4);
    check_records(2, 4);
    reg_read(ring_reg(0, CPL_PROD), data);
    if (data != 6) fail("ring 0 went past a held job before the load ended");
    expect_reg(R_PROFILE_STATUS, 32'hFF00_0000, 32'h0700_0000, "slot 3 pending and held");
    reg_read(ring_reg(0, DESC_CONS), data);
    if (data != 7) fail($sformatf("ring 0 accepted %0d descriptors, expected to wait at 7", data));
    wait_records(1, 1);
    check_records(1, 1);
    wait_records(0, 9);
    check_records(0, 3);
  endtask

  // A long decode holds the decoder, and the next decode waits for it at
  // dispatch. Another ring's encodes and a load on another slot must pass it
  // and complete while the first decode still runs.
  task automatic scenario_no_blocking();
    job_desc_t first;
    job_desc_t second;
    job_desc_t j;
    logic [31:0] data;
    reset_block();
    unit_capacity = 1;
    setup_ring(0, 16, 16);
    setup_ring(1, 16, 16);
    enable_ring(0);
    enable_ring(1);

    first = make_job(0, OP_DECODE, 0);
    first.delay = 4000;
    second = make_job(0, OP_DECODE, 0);
    post(first);
    post(second);
    do reg_read(ring_reg(0, DESC_CONS), data); while (data != 2);
    repeat (60) tick();
    if (!dispatch_cycle.exists(first.cookie)) fail("first decode not dispatched");

    post(make_job(1, OP_ENCODE, 2));
    j = make_job(1, OP_LOAD, 3);
    j.status = `KL_ST_OK;
    j.delay = 200;
    post(j);
    post(make_job(1, OP_ENCODE, 3));
    post(make_job(1, OP_ENCODE, 2));
    wait_records(1, 4, 3000);
    if (dispatch_cycle.exists(second.cookie))
      fail("second decode dispatched while the decoder was busy");
    if (cycle >= dispatch_cycle[first.cookie] + first.delay)
      fail("encodes and load completed only after the first decode");
    reg_read(ring_reg(0, CPL_PROD), data);
    if (data != 0) fail("ring 0 wrote a record before its first decode ended");
    check_records(1, 4);
    run_ring(0);
    if (dispatch_cycle[second.cookie] < dispatch_cycle[first.cookie] + first.delay)
      fail("second decode dispatched before the first one ended");
  endtask

  // field checks and invalid slots
  task automatic scenario_invalid();
    job_desc_t j;
    reset_block();
    setup_ring(3, 32, 32);
    enable_ring(3);
    j = make_job(3, OP_DECODE, 0);
    j.max_iter = 0;
    post(j);
    j = make_job(3, OP_DECODE, 0);
    j.max_iter = 33;
    post(j);
    j = make_job(3, OP_ENCODE, 0);
    j.max_iter = 0;
    post(j);
    j   = make_job(3, OP_ENCODE, 2);
    j.e = 0;
    post(j);
    j   = make_job(3, OP_DECODE, 2);
    j.e = 8193;
    post(j);
    j   = make_job(3, OP_DECODE, 2);
    j.e = 8192;
    post(j);
    j   = make_job(3, OP_DECODE, 0);
    j.s = 128;
    post(j);
    j = make_job(3, OP_DECODE, 0);
    j.s = 127;
    j.k0 = 0;
    post(j);
    j   = make_job(3, OP_ENCODE, 3);
    j.p = 1025;
    post(j);
    j = make_job(3, OP_ENCODE, 3);
    j.p = 1024;
    j.s = 0;
    j.k0 = model_t(3, 0, 1024) - 1;
    post(j);
    j = make_job(3, OP_DECODE, 3);
    j.s = 0;
    j.p = 0;
    j.k0 = model_t(3, 0, 0);
    post(j);
    // slot 0 punctures columns 0 and 1, so S = K - 32 and P = N - K leave T = 0
    j = make_job(3, OP_ENCODE, 0);
    j.s = 96;
    j.p = 64;
    j.k0 = 0;
    post(j);
    // CRC-24 with K - S = 6 symbols of 4 bits fits no CRC, 7 symbols do
    j = make_job(3, OP_DECODE, 2);
    j.s = 506;
    j.p = 0;
    j.k0 = 0;
    post(j);
    j = make_job(3, OP_DECODE, 2);
    j.s = 505;
    j.p = 0;
    j.k0 = 0;
    post(j);
    j = make_job(3, OP_ENCODE, 2);
    j.s = 506;
    j.p = 0;
    j.k0 = 0;
    post(j);
    post(make_job(3, OP_DECODE, 1), 0);
    post(make_job(3, OP_ENCODE, 1), 0);
    j = make_job(3, 0, 0);
    post(j);
    j = make_job(3, 200, 0);
    post(j);
    run_ring(3);
  endtask

  // abort with jobs in flight on one ring, the other ring unaffected
  task automatic scenario_abort();
    logic [31:0] data;
    int fetched;
    job_desc_t j;
    reset_block();
    reg_write(R_IRQ_ENABLE, 32'h0FF);
    setup_ring(0, 8, 8);
    setup_ring(1, 8, 8);
    enable_ring(1);
    enable_ring(0);
    for (int n = 0; n < 3; n++) begin
      j = make_job(0, (n == 1) ? OP_ENCODE : OP_DECODE, 0);
      j.delay = 5000;
      post(j, 1, `KL_ST_ABORTED);
    end
    for (int n = 0; n < 3; n++) post(make_job(1, OP_DECODE, 2));
    repeat (300) tick();
    reg_write(ring_reg(0, RING_CTRL), 32'h2);
    reg_read(ring_reg(0, RING_CTRL), data);
    if (data[1:0] != 2'b10) fail($sformatf("RING_CTRL reads %h during abort", data));
    if (abort_ring != 4'b0001) fail("abort_ring not raised");
    post(make_job(0, OP_DECODE, 0), 1, -1, 1);
    void'(expected[0].pop_back());
    run_ring(1);
    wait_records(0, 3);
    check_records(0, 3);
    repeat (10) tick();
    reg_read(ring_reg(0, RING_CTRL), data);
    if (data[1:0] != 2'b00) fail($sformatf("RING_CTRL reads %h after abort", data));
    reg_read(ring_reg(0, DESC_CONS), data);
    if (data != 3) fail("ring 0 fetched after abort");
    if (!irq) fail("no completion interrupt");

    // an abort while a descriptor is being fetched still completes that job
    desc_delay = 300;
    fetched = fetch_log.size();
    post(make_job(1, OP_DECODE, 2), 1, `KL_ST_ABORTED);
    while (fetch_log.size() == fetched) tick();
    reg_write(ring_reg(1, RING_CTRL), 32'h2);
    reg_read(ring_reg(1, RING_CTRL), data);
    if (data[1:0] != 2'b10) fail($sformatf("RING_CTRL reads %h with a fetch in flight", data));
    run_ring(1);
    desc_delay = 0;
    expect_reg(ring_reg(1, RING_CTRL), 32'h3, 0, "abort ends after the fetched job");
  endtask

  // a record write error halts the ring and drops later records
  task automatic scenario_cpl_error();
    logic [31:0] data;
    job_desc_t j;
    logic [31:0] dropped;
    reset_block();
    reg_write(R_IRQ_ENABLE, 32'h010);
    setup_ring(0, 8, 8);
    setup_ring(1, 8, 8);
    cpl_error_line[28'((cpl_base[0]+16)>>4)] = 1;
    enable_ring(0);
    enable_ring(1);
    j = make_job(0, OP_DECODE, 0);
    j.delay = 400;
    post(j);
    for (int n = 0; n < 3; n++) begin
      j = make_job(0, OP_ENCODE, 2);
      j.delay = 20;
      post(j);
      if (n == 0) dropped = j.cookie;
    end
    for (int n = 0; n < 5; n++) post(make_job(1, OP_DECODE, 3));
    run_ring(1);
    wait_records(0, 1);
    repeat (600) tick();
    check_records(0, 1);
    expected[0].delete();
    expect_reg(ring_reg(0, RING_STATUS), 32'h00FF_FF03, 32'h0000_0701,
               "ring 0 halted on a record write");
    expect_reg(ring_reg(0, DROP_COUNT), 32'hFFFF_FFFF, 3, "three records dropped");
    expect_reg(ring_reg(0, DROP_COOKIE), 32'hFFFF_FFFF, dropped, "first dropped cookie");
    expect_reg(ring_reg(0, CPL_PROD), 32'hFFFF_FFFF, 1, "CPL_PROD stays at the failed record");
    expect_reg(ring_reg(0, RING_CTRL), 32'h3, 0, "ring 0 disabled");
    expect_reg(R_IRQ_STATUS, 32'h010, 32'h010, "ring 0 error interrupt");
    if (!irq) fail("no error interrupt");
    reg_write(R_IRQ_STATUS, 32'h010);
    expect_reg(R_IRQ_STATUS, 32'h010, 32'h000, "error interrupt cleared");

    // enabling again clears the halt and the drop registers
    enable_ring(0);
    expect_reg(ring_reg(0, DROP_COUNT), 32'hFFFF_FFFF, 0, "drop count cleared");
    expect_reg(ring_reg(0, RING_STATUS), 32'hFF03, 0, "halt cleared");
  endtask

  // HALT stops fetch and dispatch and reports IDLE
  task automatic scenario_halt();
    logic [31:0] data;
    int fetched;
    int taken;
    job_desc_t j;
    reset_block();
    reg_write(R_IRQ_ENABLE, 32'h100);
    setup_ring(0, 16, 16);
    enable_ring(0);
    for (int n = 0; n < 8; n++) begin
      j = make_job(0, OP_DECODE, 0);
      j.delay = 150;
      post(j);
    end
    repeat (60) tick();
    reg_write(R_CTRL, 32'h1);
    repeat (20) tick();
    fetched = fetch_log.size();
    taken   = dispatched;
    do reg_read(R_STATUS, data); while (data[0] != 1'b1);
    if (data[1] != 1'b1) fail("STATUS.BUSY low with jobs in flight");
    expect_reg(R_IRQ_STATUS, 32'h100, 32'h100, "idle interrupt");
    if (!irq) fail("no idle interrupt");
    repeat (400) tick();
    if (fetch_log.size() != fetched) fail("fetch during HALT");
    if (dispatched != taken) fail("dispatch during HALT");
    reg_write(R_IRQ_STATUS, 32'h100);
    reg_write(R_CTRL, 32'h0);
    run_ring(0);
    repeat (10) tick();
    expect_reg(R_STATUS, 32'h7, 32'h5, "idle and quiet at the end");
  endtask

  // descriptor fetch error and a bad ring size
  task automatic scenario_fetch_error();
    job_desc_t j;
    reset_block();
    reg_write(R_IRQ_ENABLE, 32'h0F0);
    setup_ring(1, 8, 8);
    enable_ring(1);
    desc_error_line[28'((desc_base[1]+64+16)>>4)] = 1;
    post(make_job(1, OP_DECODE, 0));
    post(make_job(1, OP_ENCODE, 0));
    j = make_job(1, OP_DECODE, 0);
    j.cookie = 0;
    j.opcode = 0;
    post(j, 1, `KL_ST_DESC_FETCH_ERR);
    jobs.delete(32'd0);
    post(make_job(1, OP_DECODE, 0), 1, -1, 1);
    void'(expected[1].pop_back());
    wait_records(1, 3);
    check_records(1, 3);
    expect_reg(ring_reg(1, RING_STATUS), 32'hFF03, 32'h0801, "fetch error halt");
    expect_reg(ring_reg(1, DESC_CONS), 32'hFFFF, 3, "DESC_CONS past the failed descriptor");
    expect_reg(R_IRQ_STATUS, 32'h0F0, 32'h020, "ring 1 error interrupt");

    // a size out of range halts the ring at once
    setup_ring(2, 1, 8);
    enable_ring(2);
    expect_reg(ring_reg(2, RING_STATUS), 32'hFF03, 32'h0301, "size halt");
    expect_reg(ring_reg(2, RING_CTRL), 32'h1, 0, "size halt disables");

    // protected registers ignore writes while enabled, bytes merge on partial strobes
    setup_ring(3, 8, 8);
    enable_ring(3);
    reg_write(ring_reg(3, DESC_BASE), 32'h1234_5670);
    expect_reg(ring_reg(3, DESC_BASE), 32'hFFFF_FFFF, desc_base[3], "protected while enabled");
    reg_write(ring_reg(3, RING_CTRL), 32'h0);
    reg_write(ring_reg(3, DESC_BASE), 32'hAABB_CCDF, 4'b0101);
    expect_reg(ring_reg(3, DESC_BASE), 32'hFFFF_FFFF,
               (desc_base[3] & 32'hFF00_FF00) | 32'h00BB_00D0, "partial strobes");
    expect_reg('h0FC, 32'hFFFF_FFFF, 0, "unmapped reads 0");
    expect_reg(R_BUILD, 32'hFFFF_FFFF, {4'd1, 4'd5, 8'd16, 16'd6144}, "build word");
  endtask

  // activity counters add their inputs every cycle
  task automatic scenario_counters();
    longint cn = 0, vn = 0, syn = 0, loads = 0, waits = 0;
    reset_block();
    for (int n = 0; n < 500; n++) begin
      cn_count = 5'($urandom_range(0, 16));
      vn_count = 5'($urandom_range(0, 16));
      syn_count = 5'($urandom_range(0, 16));
      table_pulse = ($urandom_range(0, 9) == 0);
      wait_pulse = (n % 100 < 40) && ($urandom_range(0, 3) != 0);
      tick();
      cn += cn_count;
      vn += vn_count;
      syn += syn_count;
      loads += table_pulse;
      waits += wait_pulse;
    end
    cn_count = '0;
    vn_count = '0;
    syn_count = '0;
    table_pulse = 1'b0;
    wait_pulse = 1'b0;
    repeat (4) tick();
    expect_reg(R_CN_ACTIVE, 32'hFFFF_FFFF, 32'(cn), "CN_ACTIVE");
    expect_reg(R_VN_ACTIVE, 32'hFFFF_FFFF, 32'(vn), "VN_ACTIVE");
    expect_reg(R_SYN_ACTIVE, 32'hFFFF_FFFF, 32'(syn), "SYN_ACTIVE");
    expect_reg(R_TABLE_LOADS, 32'hFFFF_FFFF, 32'(loads), "TABLE_LOADS");
    expect_reg(R_TABLE_WAIT, 32'hFFFF_FFFF, 32'(waits), "TABLE_WAIT");
    reg_write(R_TABLE_WAIT, 32'hFFFF_FFFF);
    expect_reg(R_TABLE_WAIT, 32'hFFFF_FFFF, 32'(waits), "TABLE_WAIT read-only");
    reg_write(R_COUNTER_CLEAR, 32'h0);
    expect_reg(R_TABLE_WAIT, 32'hFFFF_FFFF, 32'(waits), "TABLE_WAIT kept by COUNTER_CLEAR 0");
    reg_write(R_COUNTER_CLEAR, 32'h1);
    expect_reg(R_CN_ACTIVE, 32'hFFFF_FFFF, 0, "CN_ACTIVE cleared");
    expect_reg(R_TABLE_LOADS, 32'hFFFF_FFFF, 0, "TABLE_LOADS cleared");
    expect_reg(R_TABLE_WAIT, 32'hFFFF_FFFF, 0, "TABLE_WAIT cleared");
    expect_reg(R_COUNTER_CLEAR, 32'hFFFF_FFFF, 0, "COUNTER_CLEAR reads 0");
  endtask

  // every register after reset, byte strobes, and a ring that starts mid-way
  task automatic scenario_registers();
    logic [31:0] base;
    reset_block();
    expect_reg(R_CTRL, 32'hFFFF_FFFF, 0, "CTRL reset");
    expect_reg(R_STATUS, 32'h7, 32'h5, "STATUS reset");
    expect_reg(R_IRQ_STATUS, 32'hFFFF_FFFF, 0, "IRQ_STATUS reset");
    expect_reg(R_IRQ_ENABLE, 32'hFFFF_FFFF, 0, "IRQ_ENABLE reset");
    expect_reg(R_TABLE_WAIT, 32'hFFFF_FFFF, 0, "TABLE_WAIT reset");
    expect_reg('h038, 32'hFFFF_FFFF, 0, "word after TABLE_WAIT unmapped");
    for (int ring = 0; ring < 4; ring++) begin
      for (int offset = RING_CTRL; offset <= DROP_COOKIE; offset += 4) begin
        expect_reg(ring_reg(ring, offset), 32'hFFFF_FFFF, 0, "ring register reset");
      end
    end

    // IRQ_ENABLE bit 8 sits in byte 1, the ring bits in byte 0
    reg_write(R_IRQ_ENABLE, 32'h1FF, 4'b0010);
    expect_reg(R_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h100, "IRQ_ENABLE byte 1 only");
    reg_write(R_IRQ_ENABLE, 32'h0A5, 4'b0001);
    expect_reg(R_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h1A5, "IRQ_ENABLE byte 0 only");
    reg_write(R_IRQ_ENABLE, 32'h0);
    reg_write(R_CTRL, 32'h1);
    expect_reg(R_CTRL, 32'hFFFF_FFFF, 1, "HALT set");
    reg_write(R_CTRL, 32'h0, 4'b1110);
    expect_reg(R_CTRL, 32'hFFFF_FFFF, 1, "HALT kept without byte 0");
    reg_write(R_CTRL, 32'h0);
    expect_reg(R_CTRL, 32'hFFFF_FFFF, 0, "HALT cleared");

    // pages above the rings are unmapped
    reg_write('h200, 32'hFFFF_FFFF);
    reg_write('hF08, 32'h1);
    expect_reg('h200, 32'hFFFF_FFFF, 0, "unmapped page reads 0");
    expect_reg('hF08, 32'hFFFF_FFFF, 0, "unmapped page reads 0");
    expect_reg(R_CTRL, 32'hFFFF_FFFF, 0, "unmapped write leaves CTRL");

    // byte strobes on the index and base registers of an idle ring
    reg_write(ring_reg(2, DESC_SIZE), 32'h1234, 4'b0010);
    expect_reg(ring_reg(2, DESC_SIZE), 32'hFFFF_FFFF, 32'h1200, "DESC_SIZE byte 1");
    reg_write(ring_reg(2, DESC_SIZE), 32'h0008, 4'b0001);
    expect_reg(ring_reg(2, DESC_SIZE), 32'hFFFF_FFFF, 32'h1208, "DESC_SIZE byte 0");
    reg_write(ring_reg(2, CPL_CONS), 32'hABCD, 4'b0001);
    reg_write(ring_reg(2, CPL_CONS), 32'h3300, 4'b0010);
    expect_reg(ring_reg(2, CPL_CONS), 32'hFFFF_FFFF, 32'h33CD, "CPL_CONS by bytes");
    base = 32'h0003_5670;
    reg_write(ring_reg(2, CPL_BASE), base);
    reg_write(ring_reg(2, CPL_BASE), 32'hAABB_CCDD, 4'b1010);
    expect_reg(ring_reg(2, CPL_BASE), 32'hFFFF_FFFF, (base & 32'h00FF_00F0) | 32'hAA00_CC00,
               "CPL_BASE bytes 1 and 3");

    // set-up and both index pairs written while the ring is off, so its first
    // descriptor is entry 5 and its first record entry 6
    setup_ring(2, 8, 8);
    reg_write(ring_reg(2, DESC_CONS), 32'h5);
    reg_write(ring_reg(2, DESC_PROD), 32'h5);
    reg_write(ring_reg(2, CPL_PROD), 32'h6);
    reg_write(ring_reg(2, CPL_CONS), 32'h6);
    expect_reg(ring_reg(2, DESC_BASE), 32'hFFFF_FFFF, desc_base[2], "DESC_BASE");
    expect_reg(ring_reg(2, DESC_SIZE), 32'hFFFF_FFFF, 8, "DESC_SIZE");
    expect_reg(ring_reg(2, CPL_BASE), 32'hFFFF_FFFF, cpl_base[2], "CPL_BASE");
    expect_reg(ring_reg(2, CPL_SIZE), 32'hFFFF_FFFF, 8, "CPL_SIZE");
    expect_reg(ring_reg(2, DESC_CONS), 32'hFFFF_FFFF, 5, "DESC_CONS written while off");
    expect_reg(ring_reg(2, DESC_PROD), 32'hFFFF_FFFF, 5, "DESC_PROD");
    expect_reg(ring_reg(2, CPL_PROD), 32'hFFFF_FFFF, 6, "CPL_PROD written while off");
    expect_reg(ring_reg(2, CPL_CONS), 32'hFFFF_FFFF, 6, "CPL_CONS");
    posted[2]   = 5;
    consumed[2] = 6;
    enable_ring(2);
    expect_reg(ring_reg(2, RING_CTRL), 32'hFFFF_FFFF, 1, "RING_CTRL enabled");
    for (int n = 0; n < 5; n++) post(make_job(2, (n % 2 == 0) ? OP_DECODE : OP_ENCODE, 3));
    run_ring(2);
    expect_reg(ring_reg(2, DESC_CONS), 32'hFFFF_FFFF, 2, "DESC_CONS wrapped");
  endtask

  // A descriptor fetch error halts the ring, and the write of its record then
  // fails too. The second error finds the ring halted and keeps the first cause.
  task automatic scenario_double_halt();
    job_desc_t j;
    int attempts;
    reset_block();
    attempts = cpl_attempts;
    reg_write(R_IRQ_ENABLE, 32'h0F0);
    setup_ring(0, 8, 8);
    enable_ring(0);
    desc_error_line[28'((desc_base[0]+16)>>4)] = 1;
    cpl_error_line[28'(cpl_base[0]>>4)] = 1;
    j = make_job(0, OP_DECODE, 0);
    post(j, 1, `KL_ST_DESC_FETCH_ERR);
    jobs.delete(j.cookie);
    expected[0].delete();
    while (cpl_attempts == attempts) tick();
    repeat (20) tick();
    expect_reg(ring_reg(0, RING_STATUS), 32'h00FF_FF03, 32'h0000_0801,
               "halted by the fetch error, no job left");
    expect_reg(ring_reg(0, DESC_CONS), 32'hFFFF, 1, "DESC_CONS past the failed descriptor");
    expect_reg(ring_reg(0, CPL_PROD), 32'hFFFF, 0, "CPL_PROD stays at the failed record");
    expect_reg(ring_reg(0, DROP_COUNT), 32'hFFFF, 1, "failed record counted");
    expect_reg(ring_reg(0, DROP_COOKIE), 32'hFFFF_FFFF, 0, "dropped cookie is 0");
    expect_reg(ring_reg(0, RING_CTRL), 32'h3, 0, "ring disabled");
    expect_reg(R_IRQ_STATUS, 32'h1FF, 32'h010, "ring 0 error interrupt");
    if (memory.exists(28'(cpl_base[0] >> 4))) fail("failed record landed");
  endtask

  // Unit outcomes and limits that random jobs rarely give: a decode with a
  // limit of one iteration and data write errors from both coding units.
  task automatic scenario_unit_outcomes();
    job_desc_t j;
    reset_block();
    setup_ring(1, 8, 8);
    enable_ring(1);
    j = make_job(1, OP_DECODE, 0);
    j.max_iter = 1;
    j.status = `KL_ST_OK;
    post(j);
    j = make_job(1, OP_DECODE, 2);
    j.status = `KL_ST_DMA_WRITE_ERR;
    post(j);
    j = make_job(1, OP_ENCODE, 3);
    j.status = `KL_ST_DMA_WRITE_ERR;
    post(j);
    run_ring(1);
  endtask

  // Jobs that wait for dispatch or behind a load leave at once when their
  // ring aborts: one decode runs, the next waits for the busy decoder, and a
  // third is held behind another ring's load of its slot.
  task automatic scenario_abort_waiting();
    job_desc_t j;
    job_desc_t waiting;
    job_desc_t held;
    logic [31:0] data;
    reset_block();
    unit_capacity = 1;
    setup_ring(0, 8, 8);
    setup_ring(1, 8, 8);
    enable_ring(0);
    enable_ring(1);
    j = make_job(1, OP_LOAD, 1);
    j.status = `KL_ST_OK;
    j.delay = 1500;
    post(j);
    do reg_read(ring_reg(1, DESC_CONS), data); while (data != 1);
    j = make_job(0, OP_DECODE, 0);
    j.delay = 3000;
    post(j, 1, `KL_ST_ABORTED);
    waiting = make_job(0, OP_DECODE, 0);
    post(waiting, 1, `KL_ST_ABORTED);
    held = make_job(0, OP_DECODE, 1);
    post(held, 1, `KL_ST_ABORTED);
    do reg_read(ring_reg(0, DESC_CONS), data); while (data != 3);
    repeat (60) tick();
    expect_reg(R_PROFILE_STATUS, 32'h0000_0F00, 32'h0000_0600, "slot 1 pending with a held job");
    expect_reg(ring_reg(0, RING_STATUS), 32'h00FF_0000, 32'h0003_0000, "three jobs in flight");
    reg_write(ring_reg(0, RING_CTRL), 32'h2);
    run_ring(0);
    if (dispatch_cycle.exists(waiting.cookie) || dispatch_cycle.exists(held.cookie))
      fail("a waiting decode was dispatched after the abort");
    run_ring(1);
    expect_reg(R_PROFILE_STATUS, 32'h0000_FF00, 32'h0000_1100, "slot 1 loaded, generation 1");
  endtask

  // Set-up writes while the ring is off but still has jobs are ignored, and
  // a reset then drops those jobs and returns every register to its reset
  // value. A job after the reset completes alone.
  task automatic scenario_reset_in_flight();
    logic [31:0] data;
    job_desc_t j;
    int attempts;
    reset_block();
    setup_ring(3, 8, 8);
    enable_ring(3);
    for (int n = 0; n < 2; n++) begin
      j = make_job(3, OP_ENCODE, 0);
      j.delay = 2000;
      post(j);
    end
    do reg_read(ring_reg(3, DESC_CONS), data); while (data != 2);
    reg_write(ring_reg(3, RING_CTRL), 32'h0);
    reg_write(ring_reg(3, DESC_BASE), 32'h7777_0000);
    reg_write(ring_reg(3, DESC_SIZE), 32'h40);
    reg_write(ring_reg(3, DESC_CONS), 32'h6);
    reg_write(ring_reg(3, CPL_BASE), 32'h6666_0000);
    reg_write(ring_reg(3, CPL_SIZE), 32'h40);
    reg_write(ring_reg(3, CPL_PROD), 32'h6);
    expect_reg(ring_reg(3, RING_STATUS), 32'h00FF_0003, 32'h0002_0000, "off with two jobs");
    expect_reg(ring_reg(3, DESC_BASE), 32'hFFFF_FFFF, desc_base[3], "DESC_BASE kept");
    expect_reg(ring_reg(3, DESC_SIZE), 32'hFFFF_FFFF, 8, "DESC_SIZE kept");
    expect_reg(ring_reg(3, DESC_CONS), 32'hFFFF_FFFF, 2, "DESC_CONS kept");
    expect_reg(ring_reg(3, CPL_BASE), 32'hFFFF_FFFF, cpl_base[3], "CPL_BASE kept");
    expect_reg(ring_reg(3, CPL_SIZE), 32'hFFFF_FFFF, 8, "CPL_SIZE kept");
    expect_reg(ring_reg(3, CPL_PROD), 32'hFFFF_FFFF, 0, "CPL_PROD kept");
    expect_reg(R_STATUS, 32'h2, 32'h2, "BUSY with jobs in flight");

    reset_block();
    attempts = cpl_attempts;
    expect_reg(R_STATUS, 32'h7, 32'h5, "idle and quiet after reset");
    expect_reg(R_PROFILE_STATUS, 32'h0606_0606, 0, "no load pending or held job after reset");
    for (int offset = RING_CTRL; offset <= DROP_COOKIE; offset += 4)
      expect_reg(ring_reg(3, offset), 32'hFFFF_FFFF, 0, "ring register after reset");
    repeat (2500) tick();
    if (cpl_attempts != attempts) fail("record written for a job dropped by reset");
    setup_ring(3, 8, 8);
    enable_ring(3);
    post(make_job(3, OP_DECODE, 2));
    run_ring(3);
  endtask

  // Ring 3 posts a long decode and then four encodes. The first three encodes
  // finish and their records wait for the decode, so ring 3 has four jobs in
  // flight and is not fetched again, while only the decode holds an entry.
  // Ring 0 then gets its jobs fetched and completed while the decode runs.
  task automatic scenario_ring_priority();
    job_desc_t decode;
    job_desc_t j;
    logic [31:0] data;
    reset_block();
    setup_ring(0, 8, 8);
    setup_ring(3, 8, 8);
    enable_ring(0);
    enable_ring(3);
    decode = make_job(3, OP_DECODE, 0);
    decode.delay = 4000;
    post(decode);
    for (int n = 0; n < 4; n++) begin
      j = make_job(3, OP_ENCODE, 2);
      j.delay = 10;
      post(j);
    end
    do reg_read(ring_reg(3, DESC_CONS), data); while (data != 4);
    repeat (300) tick();
    expect_reg(ring_reg(3, DESC_CONS), 32'hFFFF, 4, "ring 3 stops at four jobs in flight");
    expect_reg(ring_reg(3, RING_STATUS), 32'h00FF_0000, 32'h0004_0000, "four jobs in flight");
    expect_reg(ring_reg(3, CPL_PROD), 32'hFFFF, 0, "ring 3 records wait for the decode");
    expect_reg(R_STATUS, 32'h2, 32'h2, "BUSY while records wait");

    for (int n = 0; n < 3; n++) begin
      j = make_job(0, (n == 1) ? OP_DECODE : OP_ENCODE, 3);
      j.delay = 30;
      post(j);
    end
    wait_records(0, 3, 2500);
    if (cycle >= dispatch_cycle[decode.cookie] + decode.delay)
      fail("ring 0 completed only after ring 3's decode");
    expect_reg(ring_reg(3, CPL_PROD), 32'hFFFF, 0, "ring 3 still waits for its decode");
    check_records(0, 3);

    // the decode ends, ring 3 writes its records in order and fetches the last encode
    wait_records(3, 5, 8000);
    check_records(3, 5);
    expect_reg(ring_reg(3, RING_STATUS), 32'h00FF_0000, 0, "no job left in flight");
  endtask

  // A record write error on a ring's oldest record while later records wait
  // in its store: all of them are dropped and counted.
  task automatic scenario_cpl_error_stored();
    job_desc_t decode;
    job_desc_t j;
    logic [31:0] data;
    reset_block();
    setup_ring(1, 8, 8);
    cpl_error_line[28'(cpl_base[1]>>4)] = 1;
    enable_ring(1);
    decode = make_job(1, OP_DECODE, 0);
    decode.delay = 1500;
    post(decode);
    for (int n = 0; n < 3; n++) begin
      j = make_job(1, OP_ENCODE, 2);
      j.delay = 10;
      post(j);
    end
    do reg_read(ring_reg(1, DESC_CONS), data); while (data != 4);
    repeat (200) tick();
    expect_reg(ring_reg(1, RING_STATUS), 32'h00FF_0000, 32'h0004_0000, "records wait");
    while (cycle < dispatch_cycle[decode.cookie] + decode.delay + 200) tick();
    expect_reg(ring_reg(1, RING_STATUS), 32'h00FF_FF03, 32'h0000_0701,
               "halted on the record write, nothing left in flight");
    expect_reg(ring_reg(1, DROP_COUNT), 32'hFFFF, 4, "failed record and three waiting dropped");
    expect_reg(ring_reg(1, DROP_COOKIE), 32'hFFFF_FFFF, decode.cookie, "first dropped cookie");
    expect_reg(ring_reg(1, CPL_PROD), 32'hFFFF, 0, "CPL_PROD stays");
    for (int n = 1; n < 4; n++)
      if (memory.exists(28'((cpl_base[1] + 16 * n) >> 4))) fail("a dropped record landed");
    expected[1].delete();

    // the failed record is the ring's first, and its second job still runs
    reset_block();
    setup_ring(2, 8, 8);
    cpl_error_line[28'(cpl_base[2]>>4)] = 1;
    enable_ring(2);
    j = make_job(2, OP_ENCODE, 3);
    j.delay = 10;
    post(j);
    decode = make_job(2, OP_DECODE, 0);
    decode.delay = 1500;
    post(decode);
    do reg_read(ring_reg(2, DROP_COUNT), data); while (data != 1);
    expect_reg(ring_reg(2, RING_STATUS), 32'h00FF_FF03, 32'h0001_0701,
               "halted with the decode still in flight");
    while (cycle < dispatch_cycle[decode.cookie] + decode.delay + 200) tick();
    expect_reg(ring_reg(2, DROP_COUNT), 32'hFFFF, 2, "the decode's record dropped too");
    expect_reg(ring_reg(2, DROP_COOKIE), 32'hFFFF_FFFF, j.cookie, "first dropped cookie");
    expect_reg(ring_reg(2, RING_STATUS), 32'h00FF_0000, 0, "nothing left in flight");
    if (memory.exists(28'((cpl_base[2] + 16) >> 4))) fail("the decode's record landed");
    expected[2].delete();
  endtask

  // An abort while records wait in the store: they are written as ABORTED,
  // and so is the decode that the unit then stops.
  task automatic scenario_abort_stored();
    job_desc_t j;
    logic [31:0] data;
    reset_block();
    setup_ring(2, 8, 8);
    enable_ring(2);
    j = make_job(2, OP_DECODE, 0);
    j.delay = 20000;
    post(j, 1, `KL_ST_ABORTED);
    for (int n = 0; n < 2; n++) begin
      j = make_job(2, OP_ENCODE, 3);
      j.delay = 10;
      post(j, 1, `KL_ST_ABORTED);
    end
    do reg_read(ring_reg(2, DESC_CONS), data); while (data != 3);
    repeat (200) tick();
    expect_reg(ring_reg(2, RING_STATUS), 32'h00FF_0000, 32'h0003_0000, "records wait");
    reg_write(ring_reg(2, RING_CTRL), 32'h2);
    run_ring(2);
    repeat (10) tick();
    expect_reg(ring_reg(2, RING_CTRL), 32'h3, 0, "abort over after the last record");
  endtask

  // A LOAD_PROFILE whose slot has a load pending from another ring, with its
  // ring aborted while its descriptor is being fetched: it is accepted, ends
  // with ABORTED and leaves the slot alone.
  task automatic scenario_abort_blocked_load();
    job_desc_t j;
    job_desc_t blocked;
    logic [31:0] data;
    int fetched;
    reset_block();
    setup_ring(0, 8, 8);
    setup_ring(1, 8, 8);
    enable_ring(1);
    j = make_job(1, OP_LOAD, 1);
    j.status = `KL_ST_OK;
    j.delay = 3000;
    post(j);
    do reg_read(ring_reg(1, DESC_CONS), data); while (data != 1);
    expect_reg(R_PROFILE_STATUS, 32'h0000_0F00, 32'h0000_0200, "slot 1 load pending");

    desc_delay = 300;
    enable_ring(0);
    fetched = fetch_log.size();
    blocked = make_job(0, OP_LOAD, 1);
    blocked.status = `KL_ST_OK;
    post(blocked, 1, `KL_ST_ABORTED);
    while (fetch_log.size() == fetched) tick();
    reg_write(ring_reg(0, RING_CTRL), 32'h2);
    run_ring(0);
    desc_delay = 0;
    expect_reg(ring_reg(0, DESC_CONS), 32'hFFFF, 1, "the aborted load is accepted");
    expect_reg(ring_reg(0, RING_CTRL), 32'h3, 0, "abort over");
    expect_reg(R_PROFILE_STATUS, 32'h0000_FF00, 32'h0000_0200, "slot 1 as it was");
    if (dispatch_cycle.exists(blocked.cookie)) fail("aborted load dispatched");
    run_ring(1);
    expect_reg(R_PROFILE_STATUS, 32'h0000_FF00, 32'h0000_1100, "slot 1 loaded by ring 1");
  endtask

  // Every write of HALT = 1 that finds the block idle sets IRQ_STATUS bit 8:
  // from HALT 0, again after HALT was cleared, and with HALT already 1.
  task automatic scenario_halt_while_idle();
    reset_block();
    reg_write(R_IRQ_ENABLE, 32'h100);
    expect_reg(R_STATUS, 32'h1, 32'h1, "idle before HALT");
    expect_reg(R_IRQ_STATUS, 32'h1FF, 0, "no interrupt before HALT");
    reg_write(R_CTRL, 32'h1);
    expect_reg(R_IRQ_STATUS, 32'h1FF, 32'h100, "idle interrupt on HALT while idle");
    if (!irq) fail("no idle interrupt on HALT while idle");
    reg_write(R_IRQ_STATUS, 32'h100);
    reg_write(R_CTRL, 32'h0);
    expect_reg(R_IRQ_STATUS, 32'h1FF, 0, "idle interrupt cleared");
    reg_write(R_CTRL, 32'h1);
    expect_reg(R_IRQ_STATUS, 32'h1FF, 32'h100, "idle interrupt on the second HALT");
    reg_write(R_IRQ_STATUS, 32'h100);
    repeat (20) tick();
    expect_reg(R_IRQ_STATUS, 32'h1FF, 0, "no interrupt while HALT stays");
    reg_write(R_CTRL, 32'h1);
    expect_reg(R_IRQ_STATUS, 32'h1FF, 32'h100, "idle interrupt on HALT written again");
    reg_write(R_CTRL, 32'h0, 4'b1110);
    expect_reg(R_IRQ_STATUS, 32'h1FF, 32'h100, "a write without byte 0 leaves HALT");
    reg_write(R_IRQ_STATUS, 32'h100);
    reg_write(R_CTRL, 32'h0);
    reg_write(R_CTRL, 32'h0);
    expect_reg(R_IRQ_STATUS, 32'h1FF, 0, "writing HALT = 0 sets nothing");
  endtask

  // Every ring enabled, and a load of slot 1 that runs for the given cycles
  // accepted on ring 1
  task automatic post_slow_load(input int delay, output job_desc_t load);
    logic [31:0] data;
    reset_block();
    for (int ring = 0; ring < 4; ring++) begin
      setup_ring(ring, 8, 8);
      enable_ring(ring);
    end
    load = make_job(1, OP_LOAD, 1);
    load.status = `KL_ST_OK;
    load.delay = delay;
    post(load);
    do reg_read(ring_reg(1, DESC_CONS), data); while (data != 1);
  endtask

  // HARQ reads wait for HARQ writes. Ring 0's decode A with HARQ_OUT is held
  // behind ring 1's slow load. A decode and an encode of ring 0 accepted after
  // A pass it. Ring 2's decode B with HARQ_IN does not pass A, and ring 3's
  // decode C without HARQ_IN, accepted after B, does not pass B, which is not
  // held. Once the load ends, the decoder takes A, B and C in that order.
  task automatic scenario_harq_held();
    job_desc_t load;
    job_desc_t a;
    job_desc_t b;
    job_desc_t c;
    job_desc_t d;
    job_desc_t e;
    logic [31:0] data;
    longint load_end;
    post_slow_load(2000, load);
    a = make_job(0, OP_DECODE, 1);
    a.harq_in = 0;
    a.harq_out = 1;
    order_exempt[a.cookie] = 1;
    post(a);
    d = make_job(0, OP_DECODE, 0);
    d.harq_in = 0;
    d.delay = 20;
    post(d);
    e = make_job(0, OP_ENCODE, 2);
    e.harq_in = 1;
    e.delay = 20;
    post(e);
    do reg_read(ring_reg(0, DESC_CONS), data); while (data != 3);
    b = make_job(2, OP_DECODE, 0);
    b.harq_in = 1;
    post(b);
    do reg_read(ring_reg(2, DESC_CONS), data); while (data != 1);
    c = make_job(3, OP_DECODE, 3);
    c.harq_in = 0;
    post(c);
    do reg_read(ring_reg(3, DESC_CONS), data); while (data != 1);
    repeat (300) tick();
    expect_reg(R_PROFILE_STATUS, 32'h0000_0F00, 32'h0000_0600, "slot 1 pending with a held job");
    if (!dispatch_cycle.exists(load.cookie)) fail("load not dispatched");
    else if (cycle >= dispatch_cycle[load.cookie] + load.delay) fail("load ended too early");
    if (!dispatch_cycle.exists(d.cookie)) fail("decode without HARQ_IN did not pass the held one");
    if (!dispatch_cycle.exists(e.cookie)) fail("encode did not pass the held decode");
    if (dispatch_cycle.exists(a.cookie)) fail("held decode dispatched during the load");
    if (dispatch_cycle.exists(b.cookie))
      fail("decode with HARQ_IN passed a held decode with HARQ_OUT");
    if (dispatch_cycle.exists(c.cookie)) fail("decode passed a waiting decode with HARQ_IN");
    run_ring(1);
    run_ring(0);
    run_ring(2);
    run_ring(3);
    load_end = dispatch_cycle[load.cookie] + load.delay;
    if (dispatch_cycle[a.cookie] < load_end) fail("held decode dispatched before the load ended");
    if (dispatch_cycle[b.cookie] <= dispatch_cycle[a.cookie])
      fail("decode with HARQ_IN dispatched before the held decode with HARQ_OUT");
    if (dispatch_cycle[c.cookie] <= dispatch_cycle[b.cookie])
      fail("decode dispatched before the earlier decode with HARQ_IN");
  endtask

  // Aborts around a decode with HARQ_IN that waits for a held decode with
  // HARQ_OUT. Aborting the waiting decode lets the decode behind it go, and
  // aborting the held one lets a second waiting decode go, both while the
  // load still runs.
  task automatic scenario_harq_abort();
    job_desc_t load;
    job_desc_t a;
    job_desc_t b1;
    job_desc_t b2;
    job_desc_t c;
    logic [31:0] data;
    longint load_end;
    post_slow_load(4000, load);
    a = make_job(0, OP_DECODE, 1);
    a.harq_out = 1;
    post(a, 1, `KL_ST_ABORTED);
    do reg_read(ring_reg(0, DESC_CONS), data); while (data != 1);
    b1 = make_job(3, OP_DECODE, 0);
    b1.harq_in = 1;
    post(b1, 1, `KL_ST_ABORTED);
    do reg_read(ring_reg(3, DESC_CONS), data); while (data != 1);
    c = make_job(2, OP_DECODE, 2);
    c.harq_in = 0;
    c.delay = 20;
    post(c);
    do reg_read(ring_reg(2, DESC_CONS), data); while (data != 1);
    repeat (200) tick();
    expect_reg(R_PROFILE_STATUS, 32'h0000_0F00, 32'h0000_0600, "slot 1 pending with a held job");
    if (dispatch_cycle.exists(b1.cookie))
      fail("decode with HARQ_IN passed a held decode with HARQ_OUT");
    if (dispatch_cycle.exists(c.cookie)) fail("decode passed a waiting decode with HARQ_IN");

    // abort the waiting decode, the one behind it goes
    reg_write(ring_reg(3, RING_CTRL), 32'h2);
    run_ring(3);
    wait_records(2, 1);
    check_records(2, 1);
    if (dispatch_cycle.exists(b1.cookie)) fail("aborted decode dispatched");

    // a second decode with HARQ_IN waits until the held decode is aborted
    b2 = make_job(2, OP_DECODE, 0);
    b2.harq_in = 1;
    b2.delay = 20;
    post(b2);
    do reg_read(ring_reg(2, DESC_CONS), data); while (data != 2);
    repeat (200) tick();
    if (dispatch_cycle.exists(b2.cookie))
      fail("decode with HARQ_IN passed a held decode with HARQ_OUT");
    reg_write(ring_reg(0, RING_CTRL), 32'h2);
    run_ring(0);
    wait_records(2, 2);
    check_records(2, 1);
    if (dispatch_cycle.exists(a.cookie)) fail("aborted held decode dispatched");
    load_end = dispatch_cycle[load.cookie] + load.delay;
    if (dispatch_cycle[c.cookie] >= load_end || dispatch_cycle[b2.cookie] >= load_end)
      fail("a decode waited for the load after the blocking decode was aborted");
    expect_reg(R_PROFILE_STATUS, 32'h0000_0F00, 32'h0000_0200, "slot 1 pending, nothing held");
    run_ring(1);
    expect_reg(R_PROFILE_STATUS, 32'h0000_FF00, 32'h0000_1100, "slot 1 loaded, generation 1");
  endtask

  // A reset at one edge while an enabled interrupt is pending. irq is low
  // from the logic's reset edge, one edge after rst_n's, and the interrupt
  // and control registers read their reset values.
  task automatic scenario_reset_irq();
    reset_block();
    reg_write(R_IRQ_ENABLE, 32'h100);
    reg_write(R_CTRL, 32'h1);
    expect_reg(R_IRQ_STATUS, 32'h1FF, 32'h100, "idle interrupt pending");
    if (!irq) fail("no idle interrupt before the reset");
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    tick();
    repeat (20) begin
      if (irq) fail("irq high after the logic's reset edge");
      tick();
    end
    expect_reg(R_IRQ_STATUS, 32'hFFFF_FFFF, 0, "IRQ_STATUS after a reset");
    expect_reg(R_IRQ_ENABLE, 32'hFFFF_FFFF, 0, "IRQ_ENABLE after a reset");
    expect_reg(R_CTRL, 32'hFFFF_FFFF, 0, "CTRL after a reset");
    if (irq) fail("irq high after a reset");
  endtask

  // A reset at one edge while the descriptor fetch or the record write waits
  // for the memory's ready. The reset drops the request, and the checker's
  // hold rules must not see that as a broken handshake.
  task automatic reset_while_waiting(input bit record);
    int waited = 0;
    reset_block();
    setup_ring(0, 8, 8);
    enable_ring(0);
    stall_desc = !record;
    stall_record = record;
    post(make_job(0, OP_ENCODE, 0));
    while (waited < 20000 && !(record ? cpl_wreq_valid : desc_rreq_valid)) begin
      tick();
      waited++;
    end
    if (waited >= 20000) fail(record ? "no record write waited" : "no descriptor fetch waited");
    repeat (2) tick();
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    stall_desc = 0;
    stall_record = 0;
    repeat (5) tick();
    if (desc_rreq_valid || cpl_wreq_valid) fail("a request is left after the reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cn_count = '0;
    vn_count = '0;
    syn_count = '0;
    table_pulse = 1'b0;
    wait_pulse = 1'b0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;

    reset_while_waiting(1'b0);
    reset_while_waiting(1'b1);
    $display("resets with a fetch or a record write waiting done");
    scenario_mixed();
    $display("mixed rings done");
    scenario_full();
    $display("full completion ring done");
    scenario_priority();
    $display("priority done");
    scenario_profiles();
    $display("profile loads done");
    scenario_no_blocking();
    $display("dispatch past a busy decoder done");
    scenario_invalid();
    $display("field checks done");
    scenario_abort();
    $display("abort done");
    scenario_cpl_error();
    $display("record write error done");
    scenario_halt();
    $display("halt done");
    scenario_fetch_error();
    $display("fetch error done");
    scenario_counters();
    $display("counters done");
    scenario_registers();
    $display("registers done");
    scenario_double_halt();
    $display("second halt done");
    scenario_unit_outcomes();
    $display("unit outcomes done");
    scenario_abort_waiting();
    $display("abort of waiting jobs done");
    scenario_reset_in_flight();
    $display("reset in flight done");
    scenario_ring_priority();
    $display("ring priority past waiting records done");
    scenario_cpl_error_stored();
    $display("record write error with waiting records done");
    scenario_abort_stored();
    $display("abort with waiting records done");
    scenario_abort_blocked_load();
    $display("abort of a blocked profile load done");
    scenario_halt_while_idle();
    $display("halt while idle done");
    scenario_harq_held();
    $display("HARQ_IN behind a held HARQ_OUT done");
    scenario_harq_abort();
    $display("aborts around a waiting HARQ_IN done");
    scenario_reset_irq();
    $display("reset with an interrupt pending done");

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) tick();
    $fatal(1, "watchdog expired");
  end

endmodule
