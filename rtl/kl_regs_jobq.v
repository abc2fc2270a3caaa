`include "kl_defs.vh"

// Register file, descriptor rings and job queue. Descriptors are fetched from
// four rings by strict priority into four entries for the active jobs, whose
// index is the job tag. Each job is checked against its profile slot and
// dispatched to its unit in acceptance order. Once its outcome is known, its
// record waits in its ring's record store until it is written in ring order.
// Profile loads hold later jobs of their slot until they end.
module kl_regs_jobq #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer LANE_CNT_W = $clog2(LANES + 1),
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    // rst_n before its register, for the register port's ready and valid flops
    input wire bus_rst_n,
    input wire test_en,

    // register port
    input  wire [  `KL_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [              2:0] s_axil_awprot,
    input  wire                     s_axil_awvalid,
    output wire                     s_axil_awready,
    input  wire [  `KL_AXIL_DW-1:0] s_axil_wdata,
    input  wire [`KL_AXIL_DW/8-1:0] s_axil_wstrb,
    input  wire                     s_axil_wvalid,
    output wire                     s_axil_wready,
    output wire [              1:0] s_axil_bresp,
    output wire                     s_axil_bvalid,
    input  wire                     s_axil_bready,
    input  wire [  `KL_AXIL_AW-1:0] s_axil_araddr,
    input  wire [              2:0] s_axil_arprot,
    input  wire                     s_axil_arvalid,
    output wire                     s_axil_arready,
    output wire [  `KL_AXIL_DW-1:0] s_axil_rdata,
    output wire [              1:0] s_axil_rresp,
    output wire                     s_axil_rvalid,
    input  wire                     s_axil_rready,
    output wire                     irq,

    // descriptor fetch
    output wire                  m_desc_rreq_valid,
    input  wire                  m_desc_rreq_ready,
    output wire [`KL_ADDR_W-1:0] m_desc_rreq_addr,
    output wire [ `KL_LEN_W-1:0] m_desc_rreq_beats,
    input  wire                  m_desc_rdata_valid,
    output wire                  m_desc_rdata_ready,
    input  wire [`KL_AXI_DW-1:0] m_desc_rdata,
    input  wire                  m_desc_rdata_last,
    input  wire                  m_desc_rdata_err,

    // completion record write
    output wire                  m_cpl_wreq_valid,
    input  wire                  m_cpl_wreq_ready,
    output wire [`KL_ADDR_W-1:0] m_cpl_wreq_addr,
    output wire [ `KL_LEN_W-1:0] m_cpl_wreq_beats,
    output wire                  m_cpl_wdata_valid,
    input  wire                  m_cpl_wdata_ready,
    output wire [`KL_AXI_DW-1:0] m_cpl_wdata,
    output wire [`KL_AXI_SW-1:0] m_cpl_wstrb,
    input  wire                  m_cpl_wdone_valid,
    input  wire                  m_cpl_wdone_err,

    // dispatch, the fields are shared by the three job ports
    output wire                  m_job_load_valid,
    input  wire                  m_job_load_ready,
    output wire                  m_job_enc_valid,
    input  wire                  m_job_enc_ready,
    output wire                  m_job_dec_valid,
    input  wire                  m_job_dec_ready,
    output wire [ `KL_TAG_W-1:0] m_job_tag,
    output wire [`KL_RING_W-1:0] m_job_ring,
    output wire [`KL_SLOT_W-1:0] m_job_slot,
    output wire                  m_job_harq_in,
    output wire                  m_job_harq_out,
    output wire [`KL_ITER_W-1:0] m_job_max_iter,
    output wire [ `KL_LEN_W-1:0] m_job_e,
    output wire [ `KL_LEN_W-1:0] m_job_k0,
    output wire [ `KL_LEN_W-1:0] m_job_s,
    output wire [ `KL_LEN_W-1:0] m_job_p,
    output wire [ `KL_LEN_W-1:0] m_job_t,
    output wire [`KL_ADDR_W-1:0] m_job_src,
    output wire [`KL_ADDR_W-1:0] m_job_dst,
    output wire [`KL_ADDR_W-1:0] m_job_harq_addr,

    // completions from the units
    input  wire                    s_load_done_valid,
    output wire                    s_load_done_ready,
    input  wire [   `KL_TAG_W-1:0] s_load_done_tag,
    input  wire [`KL_STATUS_W-1:0] s_load_done_status,
    input  wire                    s_enc_done_valid,
    output wire                    s_enc_done_ready,
    input  wire [   `KL_TAG_W-1:0] s_enc_done_tag,
    input  wire [`KL_STATUS_W-1:0] s_enc_done_status,
    input  wire                    s_dec_done_valid,
    output wire                    s_dec_done_ready,
    input  wire [   `KL_TAG_W-1:0] s_dec_done_tag,
    input  wire [`KL_STATUS_W-1:0] s_dec_done_status,
    input  wire [  `KL_ITER_W-1:0] s_dec_done_iterations,
    input  wire [`KL_WEIGHT_W-1:0] s_dec_done_weight,
    input  wire [   `KL_CRC_W-1:0] s_dec_done_crc,
    input  wire                    s_dec_done_crc_checked,
    input  wire                    s_dec_done_crc_ok,

    // profile slots
    input wire [               `KL_SLOTS-1:0] prof_valid,
    input wire [     `KL_SLOTS*`KL_GEN_W-1:0] prof_gen,
    input wire [    `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input wire [       `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input wire [      `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input wire [      `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input wire [`KL_SLOTS*`KL_CRC_TYPE_W-1:0] prof_crc,
    input wire [    `KL_SLOTS*`KL_NB_MAX-1:0] prof_punct,

    // control and status
    output wire [`KL_RINGS-1:0] abort_ring,
    output wire                 halt,
    input  wire                 dma_idle,
    input  wire                 core_quiet,

    // activity
    input wire [LANE_CNT_W-1:0] cn_active_count,
    input wire [LANE_CNT_W-1:0] vn_active_count,
    input wire [LANE_CNT_W-1:0] syn_active_count,
    input wire                  table_load_pulse,
    input wire                  table_wait_pulse
);

  `include "kl_params.vh"

  localparam integer JOBS = `KL_JOBS_MAX;
  localparam integer RINGS = `KL_RINGS;
  localparam integer SLOTS = `KL_SLOTS;
  localparam integer LW = `KL_LEN_W;
  localparam integer AW = `KL_ADDR_W;
  localparam integer DW = `KL_AXIL_DW;
  localparam integer CNT_W = 32;
  localparam [31:0] BLOCK_ID = 32'h4B4C4450;
  localparam [3:0] VERSION = 4'd1;

  // units
  localparam [1:0] U_LOAD = 2'd1;
  localparam [1:0] U_ENC = 2'd2;
  localparam [1:0] U_DEC = 2'd3;

  // global register words
  localparam [5:0] G_ID = 6'h00;
  localparam [5:0] G_BUILD = 6'h01;
  localparam [5:0] G_CTRL = 6'h02;
  localparam [5:0] G_STATUS = 6'h03;
  localparam [5:0] G_IRQ_STATUS = 6'h04;
  localparam [5:0] G_IRQ_ENABLE = 6'h05;
  localparam [5:0] G_PROFILE_STATUS = 6'h06;
  localparam [5:0] G_BUILD_GF = 6'h07;
  localparam [5:0] G_CN_ACTIVE = 6'h08;
  localparam [5:0] G_VN_ACTIVE = 6'h09;
  localparam [5:0] G_SYN_ACTIVE = 6'h0A;
  localparam [5:0] G_TABLE_LOADS = 6'h0B;
  localparam [5:0] G_COUNTER_CLEAR = 6'h0C;
  localparam [5:0] G_TABLE_WAIT = 6'h0D;
  localparam [3:0] PAGE_GLOBAL = 4'h0;
  localparam [3:0] PAGE_RINGS = 4'h1;

  localparam integer IRQ_W = 9;
  localparam integer IRQ_IDLE = 8;

  genvar g;
  integer i;
  integer j;

  // completion ports are always open once out of reset
  reg run_reg;
  always @(posedge clk) begin
    if (!rst_n) run_reg <= 1'b0;
    else run_reg <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Register port

  wire                   reg_write;
  wire [`KL_AXIL_AW-1:2] reg_write_addr;
  wire [         DW-1:0] reg_write_data;
  wire [       DW/8-1:0] reg_write_strb;
  wire [`KL_AXIL_AW-1:2] reg_read_addr;
  reg  [         DW-1:0] reg_read_data;

  kl_regs_jobq_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .bus_rst_n     (bus_rst_n),
      .s_axil_awaddr (s_axil_awaddr[`KL_AXIL_AW-1:2]),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr[`KL_AXIL_AW-1:2]),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .reg_write     (reg_write),
      .reg_write_addr(reg_write_addr),
      .reg_write_data(reg_write_data),
      .reg_write_strb(reg_write_strb),
      .reg_read_addr (reg_read_addr),
      .reg_read_data (reg_read_data)
  );

  wire [                  3:0] write_page = reg_write_addr[11:8];
  wire [                  5:0] write_word = reg_write_addr[7:2];
  wire                         global_write = reg_write && (write_page == PAGE_GLOBAL);

  // ---------------------------------------------------------------------------
  // Entry fields, one array or bus per field

  wire [                  1:0] e_unit                                                  [0:JOBS-1];
  wire [       `KL_RING_W-1:0] e_ring                                                  [0:JOBS-1];
  wire [       `KL_SLOT_W-1:0] e_slot                                                  [0:JOBS-1];
  wire [     `KL_OPCODE_W-1:0] e_opcode                                                [0:JOBS-1];
  wire [             JOBS-1:0] e_harq_in;
  wire [             JOBS-1:0] e_harq_out;
  wire [       `KL_ITER_W-1:0] e_max_iter                                              [0:JOBS-1];
  wire [          JOBS*32-1:0] e_cookie;
  wire [               LW-1:0] e_e                                                     [0:JOBS-1];
  wire [               LW-1:0] e_k0                                                    [0:JOBS-1];
  wire [               LW-1:0] e_s                                                     [0:JOBS-1];
  wire [               LW-1:0] e_p                                                     [0:JOBS-1];
  wire [               LW-1:0] e_t                                                     [0:JOBS-1];
  wire [          JOBS*LW-1:0] e_index;
  wire [               AW-1:0] e_src                                                   [0:JOBS-1];
  wire [               AW-1:0] e_dst                                                   [0:JOBS-1];
  wire [               AW-1:0] e_harq                                                  [0:JOBS-1];
  wire [JOBS*`KL_STATUS_W-1:0] e_status;
  wire [  JOBS*`KL_ITER_W-1:0] e_iterations;
  wire [JOBS*`KL_WEIGHT_W-1:0] e_weight;
  wire [   JOBS*`KL_CRC_W-1:0] e_crc;
  wire [             JOBS-1:0] e_crc_checked;
  wire [             JOBS-1:0] e_crc_ok;
  wire [             JOBS-1:0] e_aborted;
  wire [             JOBS-1:0] e_drop;
  wire [        JOBS*JOBS-1:0] e_older;

  // per-entry flags
  wire [             JOBS-1:0] busy;
  wire [             JOBS-1:0] in_held;
  wire [             JOBS-1:0] in_check;
  wire [             JOBS-1:0] in_ready;
  wire [             JOBS-1:0] in_run;
  wire [             JOBS-1:0] in_done;
  reg  [             JOBS-1:0] is_load;
  reg  [             JOBS-1:0] is_coded;
  always @(*) begin
    for (i = 0; i < JOBS; i = i + 1) begin
      is_load[i]  = (e_unit[i] == U_LOAD);
      is_coded[i] = (e_unit[i] == U_ENC) || (e_unit[i] == U_DEC);
    end
  end

  // oldest entry of a set, from the age matrix
  function [JOBS-1:0] oldest;
    input [JOBS-1:0] members;
    input [JOBS*JOBS-1:0] older;
    integer entry;
    begin
      oldest = {JOBS{1'b0}};
      for (entry = 0; entry < JOBS; entry = entry + 1) begin
        oldest[entry] = members[entry] && ((older[entry*JOBS+:JOBS] & members) == {JOBS{1'b0}});
      end
    end
  endfunction

  function [`KL_TAG_W-1:0] index_of;
    input [JOBS-1:0] one_hot;
    integer entry;
    begin
      index_of = {`KL_TAG_W{1'b0}};
      for (entry = 0; entry < JOBS; entry = entry + 1) begin
        if (one_hot[entry]) index_of = entry[`KL_TAG_W-1:0];
      end
    end
  endfunction

  // slot state: a load is pending from its acceptance until it is done
  wire [SLOTS-1:0] load_pending;
  wire [SLOTS-1:0] held_job;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      localparam [`KL_SLOT_W-1:0] SLOT = g;
      reg [JOBS-1:0] on_slot;
      always @(*) begin
        for (i = 0; i < JOBS; i = i + 1) on_slot[i] = (e_slot[i] == SLOT);
      end
      assign load_pending[g] = ((on_slot & is_load & (in_ready | in_run)) != {JOBS{1'b0}});
      assign held_job[g] = ((on_slot & in_held) != {JOBS{1'b0}});
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Rings

  reg                 ctrl_halt_reg;
  wire [   RINGS-1:0] ring_enable;
  wire [   RINGS-1:0] ring_aborting;
  wire [   RINGS-1:0] ring_halted;
  wire [   RINGS-1:0] ring_abort_start;
  wire [   RINGS-1:0] ring_halt_event;
  wire [   RINGS-1:0] ring_fetch_ok;
  wire [RINGS*AW-1:0] ring_desc_addr;
  wire [RINGS*AW-1:0] ring_cpl_addr;
  wire [RINGS*LW-1:0] ring_desc_index;
  wire [ RINGS*3-1:0] ring_jobs;
  wire [      DW-1:0] ring_read_data   [0:RINGS-1];
  wire [   RINGS-1:0] ring_fetching;
  wire [   RINGS-1:0] ring_cpl_written;
  wire [   RINGS-1:0] ring_drop;
  wire [      DW-1:0] ring_drop_cookie;
  reg  [   RINGS-1:0] ring_desc_accept;
  reg  [   RINGS-1:0] ring_halt_set;
  reg  [   RINGS-1:0] ring_fetch_halt;

  generate
    for (g = 0; g < RINGS; g = g + 1) begin : g_ring
      localparam [`KL_RING_W-1:0] RING = g;
      kl_regs_jobq_ring u_ring (
          .clk        (clk),
          .rst_n      (rst_n),
          .test_en    (test_en),
          .write      (reg_write && (write_page == PAGE_RINGS) && (reg_write_addr[7:6] == RING)),
          .write_word (reg_write_addr[5:2]),
          .write_data (reg_write_data),
          .write_strb (reg_write_strb),
          .read_word  (reg_read_addr[5:2]),
          .read_data  (ring_read_data[g]),
          .jobs       (ring_jobs[g*3+:3]),
          .fetching   (ring_fetching[g]),
          .desc_accept(ring_desc_accept[g]),
          .cpl_written(ring_cpl_written[g]),
          .halt_set   (ring_halt_set[g]),
          .halt_cause (ring_fetch_halt[g] ? `KL_ST_DESC_FETCH_ERR : `KL_ST_DMA_WRITE_ERR),
          .drop       (ring_drop[g]),
          .drop_cookie(ring_drop_cookie),
          .enable     (ring_enable[g]),
          .aborting   (ring_aborting[g]),
          .halted     (ring_halted[g]),
          .abort_start(ring_abort_start[g]),
          .halt_event (ring_halt_event[g]),
          .fetch_ok   (ring_fetch_ok[g]),
          .desc_addr  (ring_desc_addr[g*AW+:AW]),
          .cpl_addr   (ring_cpl_addr[g*AW+:AW]),
          .desc_index (ring_desc_index[g*LW+:LW])
      );
    end
  endgenerate

  assign abort_ring = ring_aborting;
  assign halt = ctrl_halt_reg;

  // ---------------------------------------------------------------------------
  // Descriptor fetch and acceptance

  wire                    accept;
  wire [        JOBS-1:0] free_pick;
  wire                    accept_held;
  wire                    accept_check;
  wire                    accept_ready;
  wire                    accept_aborting;
  wire                    accept_drop;
  wire [             1:0] accept_unit;
  wire [`KL_STATUS_W-1:0] accept_status;
  wire [  `KL_RING_W-1:0] fetch_ring;
  wire [          LW-1:0] fetch_index;
  wire                    fetch_err;
  wire                    fetch_active;
  wire [`KL_OPCODE_W-1:0] d_opcode;
  wire [  `KL_SLOT_W-1:0] d_slot;
  wire                    d_harq_in;
  wire                    d_harq_out;
  wire [  `KL_ITER_W-1:0] d_max_iter;
  wire [            31:0] d_cookie;
  wire [          LW-1:0] d_e;
  wire [          LW-1:0] d_k0;
  wire [          LW-1:0] d_s;
  wire [          LW-1:0] d_p;
  wire [          AW-1:0] d_src;
  wire [          AW-1:0] d_dst;
  wire [          AW-1:0] d_harq;
  wire                    write_fail;
  wire [  `KL_RING_W-1:0] fail_ring;

  kl_regs_jobq_fetch u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_en           (test_en),
      .m_desc_rreq_valid (m_desc_rreq_valid),
      .m_desc_rreq_ready (m_desc_rreq_ready),
      .m_desc_rreq_addr  (m_desc_rreq_addr),
      .m_desc_rreq_beats (m_desc_rreq_beats),
      .m_desc_rdata_valid(m_desc_rdata_valid),
      .m_desc_rdata_ready(m_desc_rdata_ready),
      .m_desc_rdata      (m_desc_rdata),
      .m_desc_rdata_last (m_desc_rdata_last),
      .m_desc_rdata_err  (m_desc_rdata_err),
      .halt              (ctrl_halt_reg),
      .ring_enable       (ring_enable),
      .ring_halted       (ring_halted),
      .ring_aborting     (ring_aborting),
      .ring_fetch_ok     (ring_fetch_ok),
      .ring_desc_addr    (ring_desc_addr),
      .ring_desc_index   (ring_desc_index),
      .ring_jobs         (ring_jobs),
      .write_fail        (write_fail),
      .fail_ring         (fail_ring),
      .busy              (busy),
      .load_pending      (load_pending),
      .held_job          (held_job),
      .accept            (accept),
      .free_pick         (free_pick),
      .accept_held       (accept_held),
      .accept_check      (accept_check),
      .accept_ready      (accept_ready),
      .accept_aborting   (accept_aborting),
      .accept_drop       (accept_drop),
      .accept_unit       (accept_unit),
      .accept_status     (accept_status),
      .fetch_ring        (fetch_ring),
      .fetch_index       (fetch_index),
      .fetch_err         (fetch_err),
      .ring_fetching     (ring_fetching),
      .fetch_active      (fetch_active),
      .d_opcode          (d_opcode),
      .d_slot            (d_slot),
      .d_harq_in         (d_harq_in),
      .d_harq_out        (d_harq_out),
      .d_max_iter        (d_max_iter),
      .d_cookie          (d_cookie),
      .d_e               (d_e),
      .d_k0              (d_k0),
      .d_s               (d_s),
      .d_p               (d_p),
      .d_src             (d_src),
      .d_dst             (d_dst),
      .d_harq            (d_harq)
  );

  // ---------------------------------------------------------------------------
  // Field checks

  wire [JOBS-1:0] check_pick = oldest(in_check & ~e_aborted, e_older);
  wire [`KL_TAG_W-1:0] check_tag = index_of(check_pick);
  wire check_busy;
  wire check_start = !check_busy && (check_pick != {JOBS{1'b0}});
  wire check_done;
  wire [`KL_TAG_W-1:0] check_done_tag;
  wire [`KL_STATUS_W-1:0] check_status;
  wire [LW-1:0] check_t;

  kl_regs_jobq_check #(
      .GF_M_MAX(GF_M_MAX)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (check_start),
      .start_tag  (check_tag),
      .opcode     (e_opcode[check_tag]),
      .slot       (e_slot[check_tag]),
      .max_iter   (e_max_iter[check_tag]),
      .e          (e_e[check_tag]),
      .k0         (e_k0[check_tag]),
      .s          (e_s[check_tag]),
      .p          (e_p[check_tag]),
      .prof_valid (prof_valid),
      .prof_gf_m  (prof_gf_m),
      .prof_z     (prof_z),
      .prof_mb    (prof_mb),
      .prof_nb    (prof_nb),
      .prof_crc   (prof_crc),
      .prof_punct (prof_punct),
      .busy       (check_busy),
      .done       (check_done),
      .done_tag   (check_done_tag),
      .done_status(check_status),
      .done_t     (check_t)
  );

  // ---------------------------------------------------------------------------
  // Dispatch, the oldest job of each unit first

  // a load waits for every earlier job on its slot
  reg [JOBS-1:0] slot_users_before;
  always @(*) begin
    for (i = 0; i < JOBS; i = i + 1) begin
      slot_users_before[i] = 1'b0;
      for (j = 0; j < JOBS; j = j + 1) begin
        if (e_older[i*JOBS+j] && busy[j] && is_coded[j] && (e_slot[j] == e_slot[i]))
          slot_users_before[i] = 1'b1;
      end
    end
  end

  reg [JOBS-1:0] load_waiting;
  reg [JOBS-1:0] enc_waiting;
  reg [JOBS-1:0] dec_waiting;
  always @(*) begin
    for (i = 0; i < JOBS; i = i + 1) begin
      load_waiting[i] = (in_check[i] || in_ready[i]) && !e_aborted[i] && (e_unit[i] == U_LOAD);
      enc_waiting[i]  = (in_check[i] || in_ready[i]) && !e_aborted[i] && (e_unit[i] == U_ENC);
      dec_waiting[i]  = (in_check[i] || in_ready[i]) && !e_aborted[i] && (e_unit[i] == U_DEC);
    end
  end

  wire [JOBS-1:0] load_head = oldest(load_waiting, e_older);
  wire [JOBS-1:0] enc_head = oldest(enc_waiting, e_older);
  wire [JOBS-1:0] dec_head = oldest(dec_waiting, e_older);

  // Later jobs pass a held job, but a decode with HARQ_IN does not pass a
  // held decode with HARQ_OUT, whose HARQ write it must read after. Held jobs
  // are not waiting, so the decode waits at the head and the decodes behind
  // it wait too. An aborted held job is done one cycle after its abort.
  reg  [JOBS-1:0] harq_write_held;
  reg  [JOBS-1:0] harq_read_blocked;
  always @(*) begin
    for (i = 0; i < JOBS; i = i + 1) begin
      harq_write_held[i] = in_held[i] && e_harq_out[i] && (e_unit[i] == U_DEC);
    end
    for (i = 0; i < JOBS; i = i + 1) begin
      harq_read_blocked[i] = e_harq_in[i] &&
          ((e_older[i*JOBS+:JOBS] & harq_write_held) != {JOBS{1'b0}});
    end
  end

  // dispatchable per unit: bit 0 load, 1 encoder, 2 decoder
  wire [2:0] unit_go = {
    (dec_head & in_ready & ~harq_read_blocked) != {JOBS{1'b0}},
    (enc_head & in_ready) != {JOBS{1'b0}},
    (load_head & in_ready & ~slot_users_before) != {JOBS{1'b0}}
  };
  wire [2:0] unit_ready_now = {m_job_dec_ready, m_job_enc_ready, m_job_load_ready};

  reg disp_valid_reg;
  reg [2:0] disp_unit_reg;
  wire disp_take = disp_valid_reg && ((disp_unit_reg & unit_ready_now) != 3'd0);
  wire [2:0] unit_taking = disp_take ? disp_unit_reg : 3'd0;

  // Launch only to a unit that is ready now and is not taking a job in this
  // cycle. Units hold ready until they take a job, so the shared fields are
  // free again one cycle after every launch and a busy unit blocks no other.
  wire [2:0] unit_open = unit_go & unit_ready_now & ~unit_taking;
  wire disp_free = !disp_valid_reg || disp_take;
  wire disp_launch = disp_free && !ctrl_halt_reg && (unit_open != 3'd0);
  wire [2:0] unit_choice = {
    unit_open[2], unit_open[1] && !unit_open[2], unit_open[1:0] == 2'b01 && !unit_open[2]
  };
  wire [JOBS-1:0] launch_entry = unit_choice[2] ? dec_head : unit_choice[1] ? enc_head : load_head;
  wire [`KL_TAG_W-1:0] launch_tag = index_of(launch_entry);

  reg [`KL_TAG_W-1:0] job_tag_reg;
  reg [`KL_RING_W-1:0] job_ring_reg;
  reg [`KL_SLOT_W-1:0] job_slot_reg;
  reg job_harq_in_reg;
  reg job_harq_out_reg;
  reg [`KL_ITER_W-1:0] job_max_iter_reg;
  reg [LW-1:0] job_e_reg;
  reg [LW-1:0] job_k0_reg;
  reg [LW-1:0] job_s_reg;
  reg [LW-1:0] job_p_reg;
  reg [LW-1:0] job_t_reg;
  reg [AW-1:0] job_src_reg;
  reg [AW-1:0] job_dst_reg;
  reg [AW-1:0] job_harq_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      disp_valid_reg <= 1'b0;
      disp_unit_reg  <= 3'd0;
    end else if (disp_launch) begin
      disp_valid_reg <= 1'b1;
      disp_unit_reg  <= unit_choice;
    end else if (disp_take) begin
      disp_valid_reg <= 1'b0;
    end
  end

  wire job_clk;
  kl_clock_gate u_job_gate (
      .clk    (clk),
      .en     (disp_launch),
      .test_en(test_en),
      .gclk   (job_clk)
  );

  always @(posedge job_clk) begin
    job_tag_reg       <= launch_tag;
    job_ring_reg      <= e_ring[launch_tag];
    job_slot_reg      <= e_slot[launch_tag];
    job_harq_in_reg   <= e_harq_in[launch_tag];
    job_harq_out_reg  <= e_harq_out[launch_tag];
    job_max_iter_reg  <= e_max_iter[launch_tag];
    job_e_reg         <= e_e[launch_tag];
    job_k0_reg        <= e_k0[launch_tag];
    job_s_reg         <= e_s[launch_tag];
    job_p_reg         <= e_p[launch_tag];
    job_t_reg         <= e_t[launch_tag];
    job_src_reg       <= e_src[launch_tag];
    job_dst_reg       <= e_dst[launch_tag];
    job_harq_addr_reg <= e_harq[launch_tag];
  end

  assign m_job_load_valid  = disp_valid_reg && disp_unit_reg[0];
  assign m_job_enc_valid   = disp_valid_reg && disp_unit_reg[1];
  assign m_job_dec_valid   = disp_valid_reg && disp_unit_reg[2];
  assign m_job_tag         = job_tag_reg;
  assign m_job_ring        = job_ring_reg;
  assign m_job_slot        = job_slot_reg;
  assign m_job_harq_in     = job_harq_in_reg;
  assign m_job_harq_out    = job_harq_out_reg;
  assign m_job_max_iter    = job_max_iter_reg;
  assign m_job_e           = job_e_reg;
  assign m_job_k0          = job_k0_reg;
  assign m_job_s           = job_s_reg;
  assign m_job_p           = job_p_reg;
  assign m_job_t           = job_t_reg;
  assign m_job_src         = job_src_reg;
  assign m_job_dst         = job_dst_reg;
  assign m_job_harq_addr   = job_harq_addr_reg;

  // unit completions
  assign s_load_done_ready = run_reg;
  assign s_enc_done_ready  = run_reg;
  assign s_dec_done_ready  = run_reg;
  wire                         load_done = s_load_done_valid && s_load_done_ready;
  wire                         enc_done = s_enc_done_valid && s_enc_done_ready;
  wire                         dec_done = s_dec_done_valid && s_dec_done_ready;

  // ---------------------------------------------------------------------------
  // Record stores and completion records, in acceptance order within each ring

  wire [  JOBS*`KL_RING_W-1:0] entry_ring;
  wire [JOBS*`KL_OPCODE_W-1:0] entry_opcode;
  wire [   JOBS*`KL_TAG_W-1:0] e_store_slot;
  wire [        `KL_TAG_W-1:0] accept_store_slot;
  wire                         in_flight;

  kl_regs_jobq_record u_record (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_en          (test_en),
      .m_cpl_wreq_valid (m_cpl_wreq_valid),
      .m_cpl_wreq_ready (m_cpl_wreq_ready),
      .m_cpl_wreq_addr  (m_cpl_wreq_addr),
      .m_cpl_wreq_beats (m_cpl_wreq_beats),
      .m_cpl_wdata_valid(m_cpl_wdata_valid),
      .m_cpl_wdata_ready(m_cpl_wdata_ready),
      .m_cpl_wdata      (m_cpl_wdata),
      .m_cpl_wstrb      (m_cpl_wstrb),
      .m_cpl_wdone_valid(m_cpl_wdone_valid),
      .m_cpl_wdone_err  (m_cpl_wdone_err),
      .accept           (accept),
      .accept_ring      (fetch_ring),
      .accept_store_slot(accept_store_slot),
      .entry_done       (in_done),
      .entry_ring       (entry_ring),
      .entry_store_slot (e_store_slot),
      .entry_drop       (e_drop),
      .entry_cookie     (e_cookie),
      .entry_opcode     (entry_opcode),
      .entry_index      (e_index),
      .entry_status     (e_status),
      .entry_iterations (e_iterations),
      .entry_weight     (e_weight),
      .entry_crc        (e_crc),
      .entry_crc_checked(e_crc_checked),
      .entry_crc_ok     (e_crc_ok),
      .ring_aborting    (ring_aborting),
      .ring_cpl_addr    (ring_cpl_addr),
      .ring_jobs        (ring_jobs),
      .in_flight        (in_flight),
      .ring_cpl_written (ring_cpl_written),
      .ring_drop        (ring_drop),
      .drop_cookie      (ring_drop_cookie),
      .write_fail       (write_fail),
      .fail_ring        (fail_ring)
  );

  // ring events
  always @(*) begin
    ring_desc_accept = {RINGS{1'b0}};
    ring_halt_set    = {RINGS{1'b0}};
    ring_fetch_halt  = {RINGS{1'b0}};
    if (accept) ring_desc_accept[fetch_ring] = 1'b1;
    if (accept && fetch_err) begin
      ring_halt_set[fetch_ring]   = 1'b1;
      ring_fetch_halt[fetch_ring] = 1'b1;
    end
    if (write_fail) ring_halt_set[fail_ring] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Entries

  generate
    for (g = 0; g < JOBS; g = g + 1) begin : g_entry
      kl_regs_jobq_entry #(
          .TAG(g)
      ) u_entry (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .test_en               (test_en),
          .allocate              (accept && free_pick[g]),
          .accept                (accept),
          .free_pick             (free_pick),
          .busy_now              (busy),
          .start_held            (accept_held),
          .start_check           (accept_check),
          .start_ready           (accept_ready),
          .start_aborted         (accept_aborting),
          .start_drop            (accept_drop),
          .start_unit            (accept_unit),
          .start_status          (accept_status),
          .d_ring                (fetch_ring),
          .d_opcode              (d_opcode),
          .d_slot                (d_slot),
          .d_harq_in             (d_harq_in),
          .d_harq_out            (d_harq_out),
          .d_max_iter            (d_max_iter),
          .d_cookie              (d_cookie),
          .d_e                   (d_e),
          .d_k0                  (d_k0),
          .d_s                   (d_s),
          .d_p                   (d_p),
          .d_src                 (d_src),
          .d_dst                 (d_dst),
          .d_harq                (d_harq),
          .d_index               (fetch_index),
          .d_store_slot          (accept_store_slot),
          .check_start           (check_start),
          .check_start_tag       (check_tag),
          .check_done            (check_done),
          .check_tag             (check_done_tag),
          .check_status          (check_status),
          .check_t               (check_t),
          .launch                (disp_launch),
          .launch_tag            (launch_tag),
          .load_done             (load_done),
          .s_load_done_tag       (s_load_done_tag),
          .s_load_done_status    (s_load_done_status),
          .enc_done              (enc_done),
          .s_enc_done_tag        (s_enc_done_tag),
          .s_enc_done_status     (s_enc_done_status),
          .dec_done              (dec_done),
          .s_dec_done_tag        (s_dec_done_tag),
          .s_dec_done_status     (s_dec_done_status),
          .s_dec_done_iterations (s_dec_done_iterations),
          .s_dec_done_weight     (s_dec_done_weight),
          .s_dec_done_crc        (s_dec_done_crc),
          .s_dec_done_crc_checked(s_dec_done_crc_checked),
          .s_dec_done_crc_ok     (s_dec_done_crc_ok),
          .record_fail           (write_fail),
          .record_ring           (fail_ring),
          .ring_abort_start      (ring_abort_start),
          .load_pending          (load_pending),
          .busy                  (busy[g]),
          .held                  (in_held[g]),
          .checking              (in_check[g]),
          .ready                 (in_ready[g]),
          .running               (in_run[g]),
          .done                  (in_done[g]),
          .aborted               (e_aborted[g]),
          .drop                  (e_drop[g]),
          .older                 (e_older[g*JOBS+:JOBS]),
          .unit                  (e_unit[g]),
          .ring                  (e_ring[g]),
          .slot                  (e_slot[g]),
          .opcode                (e_opcode[g]),
          .harq_in               (e_harq_in[g]),
          .harq_out              (e_harq_out[g]),
          .max_iter              (e_max_iter[g]),
          .cookie                (e_cookie[g*32+:32]),
          .e                     (e_e[g]),
          .k0                    (e_k0[g]),
          .s                     (e_s[g]),
          .p                     (e_p[g]),
          .t                     (e_t[g]),
          .index                 (e_index[g*LW+:LW]),
          .store_slot            (e_store_slot[g*`KL_TAG_W+:`KL_TAG_W]),
          .src                   (e_src[g]),
          .dst                   (e_dst[g]),
          .harq                  (e_harq[g]),
          .status                (e_status[g*`KL_STATUS_W+:`KL_STATUS_W]),
          .iterations            (e_iterations[g*`KL_ITER_W+:`KL_ITER_W]),
          .weight                (e_weight[g*`KL_WEIGHT_W+:`KL_WEIGHT_W]),
          .crc                   (e_crc[g*`KL_CRC_W+:`KL_CRC_W]),
          .crc_checked           (e_crc_checked[g]),
          .crc_ok                (e_crc_ok[g])
      );

      assign entry_ring[g*`KL_RING_W+:`KL_RING_W] = e_ring[g];
      assign entry_opcode[g*`KL_OPCODE_W+:`KL_OPCODE_W] = e_opcode[g];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Global control, status and interrupts

  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg halt_idle_reg;
  reg irq_reg;

  wire status_idle = dma_idle && (ctrl_halt_reg || (!in_flight && !fetch_active));
  wire status_busy = in_flight;
  wire status_quiet = !in_flight && core_quiet;
  wire halt_idle = ctrl_halt_reg && status_idle;

  // Bit 8 is set when IDLE rises under HALT, and by every write of HALT = 1
  // that finds the block idle, even with HALT already set.
  wire halt_write = global_write && write_word == G_CTRL && reg_write_strb[0] && reg_write_data[0];
  wire idle_event = (halt_idle && !halt_idle_reg) || (halt_write && status_idle);

  wire [IRQ_W-1:0] irq_set = {idle_event, ring_halt_event, ring_cpl_written};
  wire [IRQ_W-1:0] irq_clear = (global_write && write_word == G_IRQ_STATUS) ?
      (reg_write_data[IRQ_W-1:0] & {reg_write_strb[1], {8{reg_write_strb[0]}}}) : {IRQ_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_halt_reg  <= 1'b0;
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      halt_idle_reg  <= 1'b0;
      irq_reg        <= 1'b0;
    end else begin
      if (global_write && write_word == G_CTRL && reg_write_strb[0])
        ctrl_halt_reg <= reg_write_data[0];
      if (global_write && write_word == G_IRQ_ENABLE) begin
        if (reg_write_strb[0]) irq_enable_reg[7:0] <= reg_write_data[7:0];
        if (reg_write_strb[1]) irq_enable_reg[IRQ_IDLE] <= reg_write_data[IRQ_IDLE];
      end
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      halt_idle_reg  <= halt_idle;
      irq_reg        <= ((irq_status_reg & irq_enable_reg) != {IRQ_W{1'b0}});
    end
  end

  assign irq = irq_reg;

  // ---------------------------------------------------------------------------
  // Activity counters, with the inputs registered first

  reg [LANE_CNT_W-1:0] cn_count_reg;
  reg [LANE_CNT_W-1:0] vn_count_reg;
  reg [LANE_CNT_W-1:0] syn_count_reg;
  reg table_load_reg;
  reg table_wait_reg;
  reg [CNT_W-1:0] cn_active_reg;
  reg [CNT_W-1:0] vn_active_reg;
  reg [CNT_W-1:0] syn_active_reg;
  reg [CNT_W-1:0] table_loads_reg;
  reg [CNT_W-1:0] table_waits_reg;

  wire counter_clear = global_write && write_word == G_COUNTER_CLEAR && reg_write_strb[0] &&
      reg_write_data[0];

  always @(posedge clk) begin
    if (!rst_n || counter_clear) begin
      cn_count_reg    <= {LANE_CNT_W{1'b0}};
      vn_count_reg    <= {LANE_CNT_W{1'b0}};
      syn_count_reg   <= {LANE_CNT_W{1'b0}};
      table_load_reg  <= 1'b0;
      cn_active_reg   <= {CNT_W{1'b0}};
      vn_active_reg   <= {CNT_W{1'b0}};
      syn_active_reg  <= {CNT_W{1'b0}};
      table_loads_reg <= {CNT_W{1'b0}};
    end else begin
      cn_count_reg    <= cn_active_count;
      vn_count_reg    <= vn_active_count;
      syn_count_reg   <= syn_active_count;
      table_load_reg  <= table_load_pulse;
      cn_active_reg   <= cn_active_reg + {{(CNT_W - LANE_CNT_W) {1'b0}}, cn_count_reg};
      vn_active_reg   <= vn_active_reg + {{(CNT_W - LANE_CNT_W) {1'b0}}, vn_count_reg};
      syn_active_reg  <= syn_active_reg + {{(CNT_W - LANE_CNT_W) {1'b0}}, syn_count_reg};
      table_loads_reg <= table_loads_reg + {{(CNT_W - 1) {1'b0}}, table_load_reg};
    end
  end

  // cycles waiting for a table set
  always @(posedge clk) begin
    if (!rst_n || counter_clear) begin
      table_wait_reg  <= 1'b0;
      table_waits_reg <= {CNT_W{1'b0}};
    end else begin
      table_wait_reg <= table_wait_pulse;
      if (table_wait_reg) table_waits_reg <= table_waits_reg + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read mux

  wire [3:0] read_page = reg_read_addr[11:8];
  wire [5:0] read_word = reg_read_addr[7:2];
  wire [`KL_RING_W-1:0] read_ring = reg_read_addr[7:6];
  wire [DW-1:0] profile_status;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_profile_status
      assign profile_status[g*8+:8] = {
        prof_gen[g*`KL_GEN_W+:`KL_GEN_W], 1'b0, held_job[g], load_pending[g], prof_valid[g]
      };
    end
  endgenerate

  always @(*) begin
    reg_read_data = {DW{1'b0}};
    if (read_page == PAGE_RINGS) begin
      reg_read_data = ring_read_data[read_ring];
    end else if (read_page == PAGE_GLOBAL) begin
      case (read_word)
        G_ID: reg_read_data = BLOCK_ID;
        G_BUILD: reg_read_data = {VERSION, MSG_W[3:0], LANES[7:0], EDGES[15:0]};
        G_CTRL: reg_read_data = {31'd0, ctrl_halt_reg};
        G_STATUS: reg_read_data = {29'd0, status_quiet, status_busy, status_idle};
        G_IRQ_STATUS: reg_read_data = {{(DW - IRQ_W) {1'b0}}, irq_status_reg};
        G_IRQ_ENABLE: reg_read_data = {{(DW - IRQ_W) {1'b0}}, irq_enable_reg};
        G_PROFILE_STATUS: reg_read_data = profile_status;
        G_BUILD_GF: reg_read_data = {28'd0, GF_M_MAX[3:0]};
        G_CN_ACTIVE: reg_read_data = cn_active_reg;
        G_VN_ACTIVE: reg_read_data = vn_active_reg;
        G_SYN_ACTIVE: reg_read_data = syn_active_reg;
        G_TABLE_LOADS: reg_read_data = table_loads_reg;
        G_TABLE_WAIT: reg_read_data = table_waits_reg;
        default: reg_read_data = {DW{1'b0}};
      endcase
    end
  end

endmodule
