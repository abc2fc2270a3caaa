`include "kl_defs.vh"
`include "kl_sym_bits.vh"

// Frontend of the decode pipeline: fills one half of the ping-pong channel
// memory per DECODE job while the decoder reads the other half. A job loads the
// working tables when their tag is stale, initialises the half (erasure or
// HARQ bytes, known zero for shortened symbols), then streams the samples
// through the channel tables and combines them into the half in transmission
// order. With HARQ_OUT the half is written back before it is handed over.
module kl_frontend #(
    parameter integer LANES  = 16,
    parameter integer EDGES  = 6144,
    parameter integer MSG_W  = 5,
    parameter integer SYM_AW = $clog2(`KL_N_MAX / LANES),
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // DECODE jobs
    input  wire                  s_job_valid,
    output wire                  s_job_ready,
    input  wire [ `KL_TAG_W-1:0] s_job_tag,
    input  wire [`KL_RING_W-1:0] s_job_ring,
    input  wire [`KL_SLOT_W-1:0] s_job_slot,
    input  wire                  s_job_harq_in,
    input  wire                  s_job_harq_out,
    input  wire [`KL_ITER_W-1:0] s_job_max_iter,
    input  wire [ `KL_LEN_W-1:0] s_job_e,
    input  wire [ `KL_LEN_W-1:0] s_job_k0,
    input  wire [ `KL_LEN_W-1:0] s_job_s,
    input  wire [ `KL_LEN_W-1:0] s_job_p,
    input  wire [ `KL_LEN_W-1:0] s_job_t,
    input  wire [`KL_ADDR_W-1:0] s_job_src,
    input  wire [`KL_ADDR_W-1:0] s_job_dst,
    input  wire [`KL_ADDR_W-1:0] s_job_harq_addr,
    input  wire [ `KL_RINGS-1:0] abort_ring,

    // profile records
    input wire [           `KL_SLOTS-1:0] prof_valid,
    input wire [           `KL_SLOTS-1:0] prof_busy,
    input wire [ `KL_SLOTS*`KL_GEN_W-1:0] prof_gen,
    input wire [`KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input wire [   `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input wire [  `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input wire [  `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input wire [`KL_SLOTS*`KL_NB_MAX-1:0] prof_punct,
    input wire [  `KL_SLOTS*`KL_CH_W-1:0] prof_erase_idx,
    input wire [  `KL_SLOTS*`KL_CH_W-1:0] prof_zero_idx,

    // frontend image load
    output wire                    m_ft_req_valid,
    input  wire                    m_ft_req_ready,
    output wire [  `KL_SLOT_W-1:0] m_ft_req_slot,
    input  wire                    m_ft_word_valid,
    input  wire [`KL_FE_IDX_W-1:0] m_ft_word_index,
    input  wire [  `KL_TBL_DW-1:0] m_ft_word_data,
    input  wire                    m_ft_done,

    // sample read
    output wire                  m_smp_rreq_valid,
    input  wire                  m_smp_rreq_ready,
    output wire [`KL_ADDR_W-1:0] m_smp_rreq_addr,
    output wire [ `KL_LEN_W-1:0] m_smp_rreq_beats,
    input  wire                  m_smp_rdata_valid,
    output wire                  m_smp_rdata_ready,
    input  wire [`KL_AXI_DW-1:0] m_smp_rdata,
    input  wire                  m_smp_rdata_last,
    input  wire                  m_smp_rdata_err,

    // HARQ read
    output wire                  m_hrd_rreq_valid,
    input  wire                  m_hrd_rreq_ready,
    output wire [`KL_ADDR_W-1:0] m_hrd_rreq_addr,
    output wire [ `KL_LEN_W-1:0] m_hrd_rreq_beats,
    input  wire                  m_hrd_rdata_valid,
    output wire                  m_hrd_rdata_ready,
    input  wire [`KL_AXI_DW-1:0] m_hrd_rdata,
    input  wire                  m_hrd_rdata_last,
    input  wire                  m_hrd_rdata_err,

    // HARQ write
    output wire                  m_hwr_wreq_valid,
    input  wire                  m_hwr_wreq_ready,
    output wire [`KL_ADDR_W-1:0] m_hwr_wreq_addr,
    output wire [ `KL_LEN_W-1:0] m_hwr_wreq_beats,
    output wire                  m_hwr_wdata_valid,
    input  wire                  m_hwr_wdata_ready,
    output wire [`KL_AXI_DW-1:0] m_hwr_wdata,
    output wire [`KL_AXI_SW-1:0] m_hwr_wstrb,
    input  wire                  m_hwr_wdone_valid,
    input  wire                  m_hwr_wdone_err,

    // channel memory read port of the decoder, data one cycle after enable
    input  wire [         LANES-1:0] ch_rd_en,
    input  wire                      ch_rd_half,
    input  wire [  LANES*SYM_AW-1:0] ch_rd_addr,
    output wire [LANES*`KL_CH_W-1:0] ch_rd_data,

    // filled channel half to the decoder
    output wire                    m_fe_job_valid,
    input  wire                    m_fe_job_ready,
    output wire [   `KL_TAG_W-1:0] m_fe_job_tag,
    output wire [  `KL_RING_W-1:0] m_fe_job_ring,
    output wire [  `KL_SLOT_W-1:0] m_fe_job_slot,
    output wire [  `KL_ITER_W-1:0] m_fe_job_max_iter,
    output wire [   `KL_LEN_W-1:0] m_fe_job_s,
    output wire [  `KL_ADDR_W-1:0] m_fe_job_dst,
    output wire                    m_fe_job_half,
    output wire [`KL_STATUS_W-1:0] m_fe_job_status,
    input  wire                    ch_release_valid,
    input  wire                    ch_release_half,

    output wire busy
);

  `include "kl_params.vh"

  localparam integer SYM_W = $clog2(`KL_N_MAX);
  localparam integer IDX_W = `KL_SYM_IDX_W;
  localparam integer CH_W = `KL_CH_W;
  localparam integer BEAT_SYMS = `KL_AXI_DW / 8;
  localparam integer CHUNK = (LANES < BEAT_SYMS) ? LANES : BEAT_SYMS;
  localparam integer CHUNK_SHIFT = $clog2(CHUNK);
  localparam integer CHUNKS_PER_BEAT = BEAT_SYMS / CHUNK;
  localparam integer BANK_GROUPS = LANES / CHUNK;
  localparam integer CHUNK_W = IDX_W - CHUNK_SHIFT;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FETCH_ASK = 2 * `KL_BURST_MAX;

  // Read windows. Each covers the 128 cycles of read latency that the DMA's
  // eight bursts cover, plus one request: the samples come at up to 3/4 of a
  // beat a cycle (32 + 96 places). The HARQ reader takes a beat every
  // CHUNKS_PER_BEAT cycles, so at one a cycle it needs no buffer.
  localparam integer SAMPLE_DEPTH = 128;
  localparam integer HARQ_DEPTH = 128;
  localparam integer HARQ_BUFFER = (CHUNKS_PER_BEAT > 1) ? 1 : 0;
  localparam integer FIFO_LIMIT_INT = FIFO_DEPTH - 2;
  localparam [$clog2(FIFO_DEPTH):0] FIFO_LIMIT = FIFO_LIMIT_INT[$clog2(FIFO_DEPTH):0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_PREP = 3'd2;
  localparam [2:0] ST_SAMPLE = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;
  localparam [2:0] ST_HWR = 3'd5;
  localparam [2:0] ST_WDONE = 3'd6;
  localparam [2:0] ST_HANDOFF = 3'd7;

  localparam [`KL_STATUS_W-1:0] STATUS_OK = `KL_ST_OK;
  localparam [`KL_STATUS_W-1:0] STATUS_READ_ERR = `KL_ST_DMA_READ_ERR;
  localparam [`KL_STATUS_W-1:0] STATUS_WRITE_ERR = `KL_ST_DMA_WRITE_ERR;
  localparam [`KL_STATUS_W-1:0] STATUS_ABORTED = `KL_ST_ABORTED;

  localparam [1:0] TL_IDLE = 2'd0;
  localparam [1:0] TL_REQ = 2'd1;
  localparam [1:0] TL_LOAD = 2'd2;

  reg  [            2:0] state_reg;
  reg                    setup_step_reg;
  reg                    prep_start_reg;
  reg  [            1:0] half_free_reg;
  reg                    next_half_reg;
  reg                    fill_half_reg;

  // job fields
  reg  [  `KL_TAG_W-1:0] tag_reg;
  reg  [ `KL_RING_W-1:0] ring_reg;
  reg  [ `KL_SLOT_W-1:0] slot_reg;
  reg                    harq_in_reg;
  reg                    harq_out_reg;
  reg  [ `KL_ITER_W-1:0] max_iter_reg;
  reg  [  `KL_LEN_W-1:0] e_reg;
  reg  [  `KL_LEN_W-1:0] k0_reg;
  reg  [  `KL_LEN_W-1:0] s_reg;
  reg  [  `KL_LEN_W-1:0] p_reg;
  reg  [  `KL_LEN_W-1:0] t_reg;
  reg  [ `KL_ADDR_W-1:0] src_reg;
  reg  [ `KL_ADDR_W-1:0] dst_reg;
  reg  [ `KL_ADDR_W-1:0] harq_addr_reg;

  // profile fields of the job's slot
  reg  [ `KL_GF_M_W-1:0] gf_m_reg;
  reg  [    `KL_Z_W-1:0] z_reg;
  reg  [   `KL_MB_W-1:0] mb_reg;
  reg  [   `KL_NB_W-1:0] nb_reg;
  reg  [ `KL_NB_MAX-1:0] punct_reg;
  reg  [       CH_W-1:0] erase_idx_reg;
  reg  [       CH_W-1:0] zero_idx_reg;

  // derived sizes
  reg  [      IDX_W-1:0] n_reg;
  reg  [      IDX_W-1:0] k_reg;
  reg  [  `KL_LEN_W-1:0] short_start_reg;
  reg  [  `KL_LEN_W-1:0] punct_start_reg;
  reg  [`KL_LEN_W+2-1:0] sample_nibs_reg;
  reg  [  `KL_LEN_W-1:0] sample_beats_reg;
  reg  [  `KL_LEN_W-1:0] groups_reg;
  reg  [    CHUNK_W-1:0] chunks_reg;

  // job outcome
  reg                    aborted_reg;
  reg                    read_err_reg;
  reg                    write_err_reg;
  reg                    hwr_pending_reg;
  wire                   stop = aborted_reg || read_err_reg;

  wire                   accept = s_job_valid && s_job_ready;
  wire                   tables_ready;
  wire                   init_done;
  wire                   walk_ready;
  wire                   fill_done;
  wire                   reads_idle;
  wire                   harq_write_sent;
  wire                   hrd_error;
  wire                   smp_error;

  assign s_job_ready = (state_reg == ST_IDLE) && half_free_reg[next_half_reg];

  // job sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      setup_step_reg <= 1'b0;
      prep_start_reg <= 1'b0;
    end else begin
      prep_start_reg <= 1'b0;
      case (state_reg)
        ST_IDLE:  if (accept) state_reg <= ST_SETUP;
        ST_SETUP: begin
          setup_step_reg <= !setup_step_reg;
          if (setup_step_reg) begin
            state_reg <= ST_PREP;
            prep_start_reg <= 1'b1;
          end
        end
        ST_PREP: begin
          if (!prep_start_reg && stop) state_reg <= ST_DRAIN;
          else if (!prep_start_reg && tables_ready && init_done && walk_ready)
            state_reg <= ST_SAMPLE;
        end
        ST_SAMPLE: begin
          if (stop) state_reg <= ST_DRAIN;
          else if (fill_done) state_reg <= (harq_out_reg && !aborted_reg) ? ST_HWR : ST_HANDOFF;
        end
        ST_DRAIN: if (reads_idle && tables_ready) state_reg <= ST_HANDOFF;
        ST_HWR:   if (harq_write_sent) state_reg <= ST_WDONE;
        ST_WDONE: if (!hwr_pending_reg) state_reg <= ST_HANDOFF;
        default:  if (m_fe_job_ready) state_reg <= ST_IDLE;
      endcase
    end
  end

  // channel halves
  always @(posedge clk) begin
    if (!rst_n) begin
      half_free_reg <= 2'b11;
      next_half_reg <= 1'b0;
      fill_half_reg <= 1'b0;
    end else begin
      if (accept) begin
        half_free_reg[next_half_reg] <= 1'b0;
        fill_half_reg <= next_half_reg;
      end
      if (ch_release_valid) half_free_reg[ch_release_half] <= 1'b1;
      if (m_fe_job_valid && m_fe_job_ready) next_half_reg <= !fill_half_reg;
    end
  end

  // profile fields of a slot
  reg [`KL_GF_M_W-1:0] job_gf_m;
  reg [`KL_Z_W-1:0] job_z;
  reg [`KL_MB_W-1:0] job_mb;
  reg [`KL_NB_W-1:0] job_nb;
  reg [`KL_NB_MAX-1:0] job_punct;
  reg [CH_W-1:0] job_erase_idx;
  reg [CH_W-1:0] job_zero_idx;
  reg [`KL_GEN_W-1:0] slot_gen;
  integer slot;

  always @(*) begin
    job_gf_m = {`KL_GF_M_W{1'b0}};
    job_z = {`KL_Z_W{1'b0}};
    job_mb = {`KL_MB_W{1'b0}};
    job_nb = {`KL_NB_W{1'b0}};
    job_punct = {`KL_NB_MAX{1'b0}};
    job_erase_idx = {CH_W{1'b0}};
    job_zero_idx = {CH_W{1'b0}};
    slot_gen = {`KL_GEN_W{1'b0}};
    for (slot = 0; slot < `KL_SLOTS; slot = slot + 1) begin
      if (s_job_slot == slot[`KL_SLOT_W-1:0]) begin
        job_gf_m = prof_gf_m[slot*`KL_GF_M_W+:`KL_GF_M_W];
        job_z = prof_z[slot*`KL_Z_W+:`KL_Z_W];
        job_mb = prof_mb[slot*`KL_MB_W+:`KL_MB_W];
        job_nb = prof_nb[slot*`KL_NB_W+:`KL_NB_W];
        job_punct = prof_punct[slot*`KL_NB_MAX+:`KL_NB_MAX];
        job_erase_idx = prof_erase_idx[slot*CH_W+:CH_W];
        job_zero_idx = prof_zero_idx[slot*CH_W+:CH_W];
      end
      if (slot_reg == slot[`KL_SLOT_W-1:0]) slot_gen = prof_gen[slot*`KL_GEN_W+:`KL_GEN_W];
    end
  end

  // job and profile fields
  always @(posedge clk) begin
    if (accept) begin
      tag_reg <= s_job_tag;
      ring_reg <= s_job_ring;
      slot_reg <= s_job_slot;
      harq_in_reg <= s_job_harq_in;
      harq_out_reg <= s_job_harq_out;
      max_iter_reg <= s_job_max_iter;
      e_reg <= s_job_e;
      k0_reg <= s_job_k0;
      s_reg <= s_job_s;
      p_reg <= s_job_p;
      t_reg <= s_job_t;
      src_reg <= s_job_src;
      dst_reg <= s_job_dst;
      harq_addr_reg <= s_job_harq_addr;
      gf_m_reg <= job_gf_m;
      z_reg <= job_z;
      mb_reg <= job_mb;
      nb_reg <= job_nb;
      punct_reg <= job_punct;
      erase_idx_reg <= job_erase_idx;
      zero_idx_reg <= job_zero_idx;
    end
  end

  // sizes, two setup cycles
  wire [`KL_NB_W-1:0] info_cols = nb_reg - {1'b0, mb_reg};
  wire [`KL_LEN_W+2-1:0] e_wide = {2'b00, e_reg};

  always @(posedge clk) begin
    if (state_reg == ST_SETUP && !setup_step_reg) begin
      n_reg <= {{(IDX_W - `KL_NB_W) {1'b0}}, nb_reg} * {{(IDX_W - `KL_Z_W) {1'b0}}, z_reg};
      k_reg <= {{(IDX_W - `KL_NB_W) {1'b0}}, info_cols} * {{(IDX_W - `KL_Z_W) {1'b0}}, z_reg};
      sample_nibs_reg <= `KL_SYM_BITS(gf_m_reg, e_wide);
      groups_reg <= (e_reg >> 2) + {{(`KL_LEN_W - 1) {1'b0}}, (e_reg[1:0] != 2'b00)};
    end
    if (state_reg == ST_SETUP && setup_step_reg) begin
      short_start_reg <= {{(`KL_LEN_W - IDX_W) {1'b0}}, k_reg} - s_reg;
      punct_start_reg <= {{(`KL_LEN_W - IDX_W) {1'b0}}, n_reg} - p_reg;
      sample_beats_reg <= {3'b000, sample_nibs_reg[`KL_LEN_W+2-1:5]} +
          {{(`KL_LEN_W - 1) {1'b0}}, (sample_nibs_reg[4:0] != 5'd0)};
      chunks_reg <= n_reg[IDX_W-1:CHUNK_SHIFT];
    end
  end

  // outcome
  always @(posedge clk) begin
    if (!rst_n || accept) begin
      aborted_reg   <= 1'b0;
      read_err_reg  <= 1'b0;
      write_err_reg <= 1'b0;
    end else begin
      if (state_reg != ST_IDLE && state_reg != ST_HANDOFF && abort_ring[ring_reg])
        aborted_reg <= 1'b1;
      if (hrd_error || smp_error) read_err_reg <= 1'b1;
      if (hwr_pending_reg && m_hwr_wdone_valid && m_hwr_wdone_err) write_err_reg <= 1'b1;
    end
  end

  // working tables: tag and load
  reg [1:0] table_state_reg;
  reg tag_valid_reg;
  reg [`KL_SLOT_W-1:0] tag_slot_reg;
  reg [`KL_GEN_W-1:0] tag_gen_reg;
  reg tables_ready_reg;
  wire tag_hit = tag_valid_reg && tag_slot_reg == slot_reg && tag_gen_reg == slot_gen;
  wire table_load = (table_state_reg == TL_LOAD) && m_ft_word_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_state_reg <= TL_IDLE;
      tag_valid_reg <= 1'b0;
      tables_ready_reg <= 1'b0;
    end else begin
      case (table_state_reg)
        TL_IDLE: begin
          if (prep_start_reg && !tag_hit) begin
            table_state_reg <= TL_REQ;
            tag_valid_reg <= 1'b0;
            tag_slot_reg <= slot_reg;
            tag_gen_reg <= slot_gen;
          end else if (tag_valid_reg && (prof_busy[tag_slot_reg] || !prof_valid[tag_slot_reg])) begin
            tag_valid_reg <= 1'b0;
          end
        end
        TL_REQ: if (m_ft_req_ready) table_state_reg <= TL_LOAD;
        default: begin
          if (m_ft_done) begin
            table_state_reg <= TL_IDLE;
            tag_valid_reg   <= !prof_busy[tag_slot_reg] && tag_gen_reg == slot_gen;
          end
        end
      endcase
      if (accept) tables_ready_reg <= 1'b0;
      else if (prep_start_reg && tag_hit && table_state_reg == TL_IDLE) tables_ready_reg <= 1'b1;
      else if (table_state_reg == TL_LOAD && m_ft_done) tables_ready_reg <= 1'b1;
    end
  end

  assign tables_ready   = tables_ready_reg;
  assign m_ft_req_valid = (table_state_reg == TL_REQ);
  assign m_ft_req_slot  = tag_slot_reg;

  // half initialisation, one chunk of CHUNK symbols a cycle
  reg [CHUNK_W-1:0] init_chunk_reg;
  reg init_fill_reg;
  reg init_done_reg;
  reg [LANES-1:0] init_wr_en_reg;
  reg [SYM_AW-1:0] init_wr_addr_reg;
  reg [LANES*CH_W-1:0] init_wr_data_reg;

  localparam integer BEAT_PART_INT = CHUNKS_PER_BEAT - 1;
  localparam integer BANK_GROUP_INT = BANK_GROUPS - 1;
  localparam [CHUNK_W-1:0] BEAT_PART_MASK = BEAT_PART_INT[CHUNK_W-1:0];
  localparam [CHUNK_W-1:0] BANK_GROUP_MASK = BANK_GROUP_INT[CHUNK_W-1:0];
  localparam integer BANK_GROUP_W = $clog2(BANK_GROUPS);
  localparam integer PART_SHIFT = (CHUNKS_PER_BEAT > 1) ? `KL_AXI_DW / CHUNKS_PER_BEAT : 0;
  wire [CHUNK_W-1:0] hrd_part = init_chunk_reg & BEAT_PART_MASK;
  wire hrd_part_last = (hrd_part == BEAT_PART_MASK);
  wire hrd_valid;
  wire hrd_idle;
  wire hrd_last;
  wire [`KL_AXI_DW-1:0] hrd_data;
  wire [LANES-1:0] init_banks;
  wire [LANES-1:0] rb_banks;
  wire init_write = (init_fill_reg && !stop) || hrd_valid;
  wire init_last = (init_chunk_reg == chunks_reg - 1'b1);

  // HARQ input, one beat every CHUNKS_PER_BEAT chunks
  wire [`KL_LEN_W-1:0] harq_beats = {{(`KL_LEN_W - IDX_W + 4) {1'b0}}, n_reg[IDX_W-1:4]};

  kl_dma_fetch #(
      .DEPTH (HARQ_DEPTH),
      .ASK   (FETCH_ASK),
      .BUFFER(HARQ_BUFFER)
  ) u_hrd_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_en      (test_en),
      .start        (prep_start_reg && harq_in_reg && !stop),
      .start_addr   (harq_addr_reg),
      .start_beats  (harq_beats),
      .stop         (stop),
      .m_rreq_valid (m_hrd_rreq_valid),
      .m_rreq_ready (m_hrd_rreq_ready),
      .m_rreq_addr  (m_hrd_rreq_addr),
      .m_rreq_beats (m_hrd_rreq_beats),
      .m_rdata_valid(m_hrd_rdata_valid),
      .m_rdata_ready(m_hrd_rdata_ready),
      .m_rdata      (m_hrd_rdata),
      .m_rdata_err  (m_hrd_rdata_err),
      .m_valid      (hrd_valid),
      .m_ready      (hrd_part_last),
      .m_data       (hrd_data),
      .m_last       (hrd_last),
      .error        (hrd_error),
      .idle         (hrd_idle)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      init_fill_reg <= 1'b0;
      init_done_reg <= 1'b0;
      init_wr_en_reg <= {LANES{1'b0}};
    end else begin
      if (accept) init_done_reg <= 1'b0;
      if (prep_start_reg) begin
        init_chunk_reg <= {CHUNK_W{1'b0}};
        if (!harq_in_reg) init_fill_reg <= 1'b1;
      end
      if (init_write) begin
        init_chunk_reg <= init_chunk_reg + 1'b1;
        if (init_fill_reg && init_last) init_fill_reg <= 1'b0;
      end
      if (init_write && init_last) init_done_reg <= 1'b1;
      if (stop) init_fill_reg <= 1'b0;
      init_wr_en_reg <= {LANES{1'b0}};
      if (init_write) init_wr_en_reg <= init_banks;
    end
  end


  // chunk contents: erasure or HARQ byte, known zero for shortened symbols
  wire [IDX_W-1:0] init_base = {init_chunk_reg, {CHUNK_SHIFT{1'b0}}};
  wire [LANES*CH_W-1:0] init_data;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_init_lane
      localparam integer LANE_INT = lane % CHUNK;
      localparam [IDX_W-1:0] LANE_OFFSET = LANE_INT[IDX_W-1:0];
      wire [IDX_W-1:0] sym = init_base | LANE_OFFSET;
      wire shortened = ({{(`KL_LEN_W - IDX_W) {1'b0}}, sym} >= short_start_reg) && (sym < k_reg);
      localparam integer HIGH_BYTE = (CHUNKS_PER_BEAT > 1) ? LANE_INT + CHUNK : LANE_INT;
      wire [CH_W-1:0] harq_value = (hrd_part != {CHUNK_W{1'b0}}) ? hrd_data[HIGH_BYTE*8+:CH_W] :
          hrd_data[LANE_INT*8+:CH_W];

      assign init_data[lane*CH_W+:CH_W] = shortened ? zero_idx_reg :
          harq_in_reg ? harq_value : erase_idx_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (init_write) begin
      init_wr_addr_reg <= init_chunk_reg[BANK_GROUP_W+:SYM_AW];
      init_wr_data_reg <= init_data;
    end
  end

  assign init_done = init_done_reg && (init_wr_en_reg == {LANES{1'b0}});

  // rate matching, sample lookup and combine
  wire rmatch_done;
  wire pos_valid;
  wire pos_ready;
  wire [4*SYM_W-1:0] pos_sym;
  wire [3:0] pos_first;
  wire [3:0] pos_slot_valid;
  wire [7:0] pos_rank;
  wire [1:0] pos_last_rank;
  wire [`KL_LEN_W-1:0] pos_index;
  wire index_valid;
  wire index_ready;
  wire [4*CH_W-1:0] index_group;
  wire chan_busy;
  wire combine_busy;
  wire chan_beat_ready;
  wire [LANES-1:0] comb_rd_en;
  wire [LANES*SYM_AW-1:0] comb_rd_addr;
  wire [LANES-1:0] comb_wr_en;
  wire [LANES*SYM_AW-1:0] comb_wr_addr;
  wire [LANES*CH_W-1:0] comb_wr_data;
  wire [LANES*CH_W-1:0] fe_rd_data;
  wire [3:0] obs_wr_valid;
  wire [4*SYM_W-1:0] obs_wr_sym;
  wire [4*`KL_LEN_W-1:0] obs_wr_index;
  wire flush = (state_reg == ST_DRAIN) && reads_idle && tables_ready;
  wire smp_valid;
  wire smp_ready;
  wire smp_last;
  wire smp_idle;
  wire [`KL_AXI_DW-1:0] smp_data;
  wire sampling = (state_reg == ST_SAMPLE);

  kl_frontend_rmatch #(
      .LANES   (LANES),
      .EDGES   (EDGES),
      .MSG_W   (MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_rmatch (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (prep_start_reg),
      .z           (z_reg),
      .nb          (nb_reg),
      .info_cols   (info_cols),
      .punct       (punct_reg),
      .short_start (short_start_reg),
      .punct_start (punct_start_reg),
      .k0          (k0_reg),
      .e           (e_reg),
      .t           (t_reg),
      .harq_in     (harq_in_reg),
      .ready       (walk_ready),
      .run         (state_reg == ST_SAMPLE),
      .m_valid     (pos_valid),
      .m_ready     (pos_ready),
      .m_sym       (pos_sym),
      .m_first     (pos_first),
      .m_slot_valid(pos_slot_valid),
      .m_rank      (pos_rank),
      .m_last_rank (pos_last_rank),
      .m_index     (pos_index),
      .done        (rmatch_done)
  );

  kl_frontend_chan #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_chan (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_en     (test_en),
      .start       (prep_start_reg || flush),
      .gf_m        (gf_m_reg),
      .groups      (flush ? {`KL_LEN_W{1'b0}} : groups_reg),
      .load_en     (table_load),
      .load_index  (m_ft_word_index),
      .load_data   (m_ft_word_data),
      .s_beat_valid(smp_valid && sampling),
      .s_beat_ready(chan_beat_ready),
      .s_beat_data (smp_data),
      .s_beat_last (smp_last),
      .m_valid     (index_valid),
      .m_ready     (index_ready),
      .m_index     (index_group),
      .busy        (chan_busy)
  );

  kl_frontend_combine #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_combine (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .flush           (flush),
      .load_en         (table_load),
      .load_index      (m_ft_word_index),
      .load_data       (m_ft_word_data),
      .s_pos_valid     (pos_valid),
      .s_pos_ready     (pos_ready),
      .s_pos_sym       (pos_sym),
      .s_pos_first     (pos_first),
      .s_pos_slot_valid(pos_slot_valid),
      .s_pos_rank      (pos_rank),
      .s_pos_last_rank (pos_last_rank),
      .s_pos_index     (pos_index),
      .s_ch_valid      (index_valid),
      .s_ch_ready      (index_ready),
      .s_ch_index      (index_group),
      .rd_en           (comb_rd_en),
      .rd_addr         (comb_rd_addr),
      .rd_data         (fe_rd_data),
      .wr_en           (comb_wr_en),
      .wr_addr         (comb_wr_addr),
      .wr_data         (comb_wr_data),
      .obs_wr_valid    (obs_wr_valid),
      .obs_wr_sym      (obs_wr_sym),
      .obs_wr_index    (obs_wr_index),
      .busy            (combine_busy)
  );

  // Sample read, issued once the half is initialised. The first request goes
  // out in the cycle after the frontend enters ST_SAMPLE.
  wire sample_start = (state_reg == ST_PREP) && !prep_start_reg && !stop && tables_ready &&
      init_done && walk_ready;

  assign smp_ready = chan_beat_ready && sampling;

  kl_dma_fetch #(
      .DEPTH(SAMPLE_DEPTH),
      .ASK  (FETCH_ASK)
  ) u_smp_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_en      (test_en),
      .start        (sample_start),
      .start_addr   (src_reg),
      .start_beats  (sample_beats_reg),
      .stop         (stop),
      .m_rreq_valid (m_smp_rreq_valid),
      .m_rreq_ready (m_smp_rreq_ready),
      .m_rreq_addr  (m_smp_rreq_addr),
      .m_rreq_beats (m_smp_rreq_beats),
      .m_rdata_valid(m_smp_rdata_valid),
      .m_rdata_ready(m_smp_rdata_ready),
      .m_rdata      (m_smp_rdata),
      .m_rdata_err  (m_smp_rdata_err),
      .m_valid      (smp_valid),
      .m_ready      (smp_ready),
      .m_data       (smp_data),
      .m_last       (smp_last),
      .error        (smp_error),
      .idle         (smp_idle)
  );

  assign fill_done = rmatch_done && !chan_busy && !combine_busy && smp_idle;
  assign reads_idle = hrd_idle && smp_idle && (table_state_reg == TL_IDLE);

  // HARQ write: read back the half, one chunk a cycle, through a beat FIFO
  reg hwr_req_reg;
  reg hwr_granted_reg;
  reg [CHUNK_W-1:0] rb_chunk_reg;
  reg rb_read_reg;
  reg [CHUNK_W-1:0] rb_read_chunk_reg;
  reg [`KL_AXI_DW-1:0] rb_beat_reg;
  reg [`KL_LEN_W-1:0] hwr_sent_reg;
  wire [$clog2(FIFO_DEPTH):0] fifo_count;
  wire fifo_valid;
  wire [`KL_AXI_DW-1:0] fifo_data;
  wire rb_issue = (state_reg == ST_HWR) && (rb_chunk_reg != chunks_reg) &&
      (fifo_count <= FIFO_LIMIT);
  wire [LANES-1:0] rb_rd_en = rb_issue ? rb_banks : {LANES{1'b0}};
  wire [CHUNK_W-1:0] rb_part = rb_read_chunk_reg & BEAT_PART_MASK;
  wire [CHUNK_W-1:0] rb_group = rb_read_chunk_reg & BANK_GROUP_MASK;
  wire rb_push = rb_read_reg && (rb_part == BEAT_PART_MASK);
  wire fifo_ready;
  reg [`KL_AXI_DW-1:0] rb_beat;
  reg [`KL_AXI_DW-1:0] rb_chunk_bytes;
  integer rb_byte;
  integer group;

  always @(*) begin
    rb_chunk_bytes = {`KL_AXI_DW{1'b0}};
    for (group = 0; group < BANK_GROUPS; group = group + 1) begin
      if (rb_group == group[CHUNK_W-1:0]) begin
        for (rb_byte = 0; rb_byte < CHUNK; rb_byte = rb_byte + 1)
        rb_chunk_bytes[rb_byte*8+:8] = {2'b00, fe_rd_data[(group*CHUNK+rb_byte)*CH_W+:CH_W]};
      end
    end
    rb_beat = rb_beat_reg | ((rb_part == {CHUNK_W{1'b0}}) ? rb_chunk_bytes :
        rb_chunk_bytes << PART_SHIFT);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hwr_req_reg <= 1'b0;
      hwr_granted_reg <= 1'b0;
      hwr_pending_reg <= 1'b0;
      rb_read_reg <= 1'b0;
    end else begin
      if (state_reg == ST_SAMPLE && fill_done && !stop && harq_out_reg && !aborted_reg)
        hwr_req_reg <= 1'b1;
      else if (m_hwr_wreq_ready) hwr_req_reg <= 1'b0;
      if (accept) hwr_granted_reg <= 1'b0;
      else if (hwr_req_reg && m_hwr_wreq_ready) hwr_granted_reg <= 1'b1;
      rb_read_reg <= rb_issue;
      if (hwr_req_reg && m_hwr_wreq_ready) hwr_pending_reg <= 1'b1;
      else if (m_hwr_wdone_valid) hwr_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (prep_start_reg) begin
      rb_chunk_reg <= {CHUNK_W{1'b0}};
      hwr_sent_reg <= {`KL_LEN_W{1'b0}};
      rb_beat_reg  <= {`KL_AXI_DW{1'b0}};
    end else begin
      if (rb_issue) begin
        rb_chunk_reg <= rb_chunk_reg + 1'b1;
        rb_read_chunk_reg <= rb_chunk_reg;
      end
      if (rb_read_reg) rb_beat_reg <= rb_push ? {`KL_AXI_DW{1'b0}} : rb_beat;
      if (m_hwr_wdata_valid && m_hwr_wdata_ready) hwr_sent_reg <= hwr_sent_reg + 1'b1;
    end
  end


  kl_fifo #(
      .WIDTH(`KL_AXI_DW),
      .DEPTH(FIFO_DEPTH)
  ) u_hwr_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rb_push),
      .s_ready(fifo_ready),
      .s_data (rb_beat),
      .m_valid(fifo_valid),
      .m_ready(m_hwr_wdata_ready && hwr_granted_reg),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  assign m_hwr_wreq_valid = hwr_req_reg;
  assign m_hwr_wreq_addr = harq_addr_reg;
  assign m_hwr_wreq_beats = harq_beats;
  assign m_hwr_wdata_valid = fifo_valid && hwr_granted_reg;
  assign m_hwr_wdata = fifo_data;
  assign m_hwr_wstrb = {`KL_AXI_SW{1'b1}};
  assign harq_write_sent = (hwr_sent_reg == m_hwr_wreq_beats) && hwr_granted_reg;

  // channel memory
  wire fe_rd_select = (state_reg == ST_HWR);
  wire init_wr_select = (init_wr_en_reg != {LANES{1'b0}});
  wire [LANES*SYM_AW-1:0] init_wr_addr;
  wire [LANES*SYM_AW-1:0] rb_rd_addr;

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < LANES; bank_index = bank_index + 1) begin : g_addr
      localparam integer GROUP_INT = bank_index / CHUNK;
      localparam [CHUNK_W-1:0] GROUP = GROUP_INT[CHUNK_W-1:0];

      assign init_banks[bank_index] = ((init_chunk_reg & BANK_GROUP_MASK) == GROUP);
      assign rb_banks[bank_index] = ((rb_chunk_reg & BANK_GROUP_MASK) == GROUP);
      assign init_wr_addr[bank_index*SYM_AW+:SYM_AW] = init_wr_addr_reg;
      assign rb_rd_addr[bank_index*SYM_AW+:SYM_AW] = rb_chunk_reg[BANK_GROUP_W+:SYM_AW];
    end
  endgenerate

  kl_frontend_chmem #(
      .LANES (LANES),
      .SYM_AW(SYM_AW)
  ) u_chmem (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .fill_active(state_reg != ST_IDLE),
      .fill_half  (fill_half_reg),
      .fe_rd_en   (fe_rd_select ? rb_rd_en : comb_rd_en),
      .fe_rd_addr (fe_rd_select ? rb_rd_addr : comb_rd_addr),
      .fe_rd_data (fe_rd_data),
      .fe_wr_en   (init_wr_en_reg | comb_wr_en),
      .fe_wr_addr (init_wr_select ? init_wr_addr : comb_wr_addr),
      .fe_wr_data (init_wr_select ? init_wr_data_reg : comb_wr_data),
      .ch_rd_en   (ch_rd_en),
      .ch_rd_half (ch_rd_half),
      .ch_rd_addr (ch_rd_addr),
      .ch_rd_data (ch_rd_data)
  );

  // filled half to the decoder
  assign m_fe_job_valid = (state_reg == ST_HANDOFF);
  assign m_fe_job_tag = tag_reg;
  assign m_fe_job_ring = ring_reg;
  assign m_fe_job_slot = slot_reg;
  assign m_fe_job_max_iter = max_iter_reg;
  assign m_fe_job_s = s_reg;
  assign m_fe_job_dst = dst_reg;
  assign m_fe_job_half = fill_half_reg;
  assign m_fe_job_status = aborted_reg ? STATUS_ABORTED : read_err_reg ? STATUS_READ_ERR :
      write_err_reg ? STATUS_WRITE_ERR : STATUS_OK;

  assign busy = (state_reg != ST_IDLE) || (table_state_reg != TL_IDLE);

endmodule
