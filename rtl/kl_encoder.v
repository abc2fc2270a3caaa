`include "kl_defs.vh"
`include "kl_sym_bits.vh"

// ENCODE jobs. The information symbols are unpacked into a banked codeword
// buffer, partial syndromes are summed LANES checks a cycle along the
// row-order list, and the parity staircase is solved LANES values of z at a
// time. The transmission is then read back through the same wrap-and-rotate
// port in rate-matched order and packed into beats.
module kl_encoder #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // ENCODE jobs
    input  wire                    s_job_valid,
    output wire                    s_job_ready,
    input  wire [   `KL_TAG_W-1:0] s_job_tag,
    input  wire [  `KL_RING_W-1:0] s_job_ring,
    input  wire [  `KL_SLOT_W-1:0] s_job_slot,
    input  wire [   `KL_LEN_W-1:0] s_job_e,
    input  wire [   `KL_LEN_W-1:0] s_job_k0,
    input  wire [   `KL_LEN_W-1:0] s_job_s,
    input  wire [   `KL_LEN_W-1:0] s_job_p,
    input  wire [   `KL_LEN_W-1:0] s_job_t,
    input  wire [  `KL_ADDR_W-1:0] s_job_src,
    input  wire [  `KL_ADDR_W-1:0] s_job_dst,
    output wire                    m_done_valid,
    input  wire                    m_done_ready,
    output wire [   `KL_TAG_W-1:0] m_done_tag,
    output wire [`KL_STATUS_W-1:0] m_done_status,
    input  wire [   `KL_RINGS-1:0] abort_ring,

    // profile records and list port B
    input  wire [`KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input  wire [   `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input  wire [  `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input  wire [  `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input  wire [`KL_SLOTS*`KL_CIRC_W-1:0] prof_ncirc,
    input  wire [`KL_SLOTS*`KL_NB_MAX-1:0] prof_punct,
    output wire [          `KL_SLOT_W-1:0] list_b_slot,
    output wire [          `KL_CIRC_W-1:0] list_b_index,
    input  wire [     `KL_ROW_ENTRY_W-1:0] list_b_row_entry,

    // information read
    output wire                  m_enci_rreq_valid,
    input  wire                  m_enci_rreq_ready,
    output wire [`KL_ADDR_W-1:0] m_enci_rreq_addr,
    output wire [ `KL_LEN_W-1:0] m_enci_rreq_beats,
    input  wire                  m_enci_rdata_valid,
    output wire                  m_enci_rdata_ready,
    input  wire [`KL_AXI_DW-1:0] m_enci_rdata,
    input  wire                  m_enci_rdata_last,
    input  wire                  m_enci_rdata_err,

    // transmission write
    output wire                  m_enco_wreq_valid,
    input  wire                  m_enco_wreq_ready,
    output wire [`KL_ADDR_W-1:0] m_enco_wreq_addr,
    output wire [ `KL_LEN_W-1:0] m_enco_wreq_beats,
    output wire                  m_enco_wdata_valid,
    input  wire                  m_enco_wdata_ready,
    output wire [`KL_AXI_DW-1:0] m_enco_wdata,
    output wire [`KL_AXI_SW-1:0] m_enco_wstrb,
    input  wire                  m_enco_wdone_valid,
    input  wire                  m_enco_wdone_err,

    output wire busy
);

  `include "kl_params.vh"

  localparam integer SYM_W = GF_M_MAX;
  localparam integer GROUP_BITS = LANES * SYM_W;
  localparam integer ZW_MAX = `KL_Z_MAX / LANES;
  localparam integer ZW_AW = $clog2(ZW_MAX);
  localparam integer BUF_AW = `KL_COL_W + ZW_AW;
  localparam integer BUF_DEPTH = 1 << BUF_AW;
  localparam integer PS_AW = `KL_ROW_W + ZW_AW;
  localparam integer LANE_CNT_W = $clog2(LANES + 1);
  localparam integer OUT_DEPTH = 8;
  localparam integer OUT_W = `KL_AXI_DW + `KL_AXI_SW;
  localparam integer IDX_W = `KL_SYM_IDX_W;
  localparam [$clog2(OUT_DEPTH):0] OUT_CREDIT = 3;
  localparam integer FETCH_ASK = 2 * `KL_BURST_MAX;

  // The information read is sized to fit its buffer whole, so no request
  // waits for room and the read covers any latency. With Mb >= 2 and Z >= 16
  // there are at most 2,048 - 32 information symbols, 63 beats at m = 4 and
  // 95 at m = 6.
  localparam integer INFO_BEATS_MAX = ((`KL_N_MAX - 32) * GF_M_MAX + `KL_AXI_DW - 1) / `KL_AXI_DW;
  localparam integer FETCH_DEPTH = (INFO_BEATS_MAX > 2 * FETCH_ASK) ? (1 << $clog2(INFO_BEATS_MAX)) :
      2 * FETCH_ASK;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SETUP_A = 4'd1;
  localparam [3:0] ST_SETUP_B = 4'd2;
  localparam [3:0] ST_SETUP_C = 4'd3;
  localparam [3:0] ST_SETUP_D = 4'd4;
  localparam [3:0] ST_REQ = 4'd5;
  localparam [3:0] ST_UNPACK = 4'd6;
  localparam [3:0] ST_SYND = 4'd7;
  localparam [3:0] ST_PARITY = 4'd8;
  localparam [3:0] ST_WREQ = 4'd9;
  localparam [3:0] ST_OUT = 4'd10;
  localparam [3:0] ST_WDONE = 4'd11;
  localparam [3:0] ST_DONE = 4'd12;

  // ---------------------------------------------------------------------------
  // Job

  reg [3:0] state_reg;
  reg [`KL_TAG_W-1:0] tag_reg;
  reg [`KL_RING_W-1:0] ring_reg;
  reg [`KL_SLOT_W-1:0] slot_reg;
  reg [`KL_LEN_W-1:0] e_reg;
  reg [`KL_LEN_W-1:0] k0_reg;
  reg [IDX_W-1:0] s_reg;
  reg [IDX_W-1:0] p_reg;
  reg [`KL_ADDR_W-1:0] src_reg;
  reg [`KL_ADDR_W-1:0] dst_reg;
  reg abort_reg;
  reg read_error_reg;
  reg write_error_reg;
  reg wdone_reg;
  reg [`KL_STATUS_W-1:0] status_reg;

  reg [`KL_GF_M_W-1:0] gf_m_reg;
  reg [`KL_Z_W-1:0] z_reg;
  reg [`KL_ROW_W-1:0] mb_last_reg;
  reg [`KL_NB_W-1:0] nb_reg;
  reg [`KL_CIRC_W-1:0] ncirc_reg;
  reg [`KL_NB_MAX-1:0] punct_reg;
  reg [`KL_NB_W-1:0] info_cols_reg;
  reg [ZW_AW:0] zw_count_reg;
  reg [IDX_W-1:0] k_reg;
  reg [IDX_W-1:0] n_reg;
  reg [IDX_W-1:0] info_end_reg;
  reg [IDX_W-1:0] parity_end_reg;
  reg setup_done_reg;

  wire job_accept = s_job_valid && s_job_ready;
  wire done_accept = m_done_valid && m_done_ready;
  wire info_error;
  wire info_idle;
  wire read_stop = abort_reg || read_error_reg;
  wire wreq_accept = m_enco_wreq_valid && m_enco_wreq_ready;

  wire unpack_done;
  wire synd_start = (state_reg == ST_UNPACK) && unpack_done && !abort_reg && !read_error_reg;
  wire synd_done;
  wire parity_done;
  wire out_done;

  // Every job leaves through ST_DONE, also one that an abort or a read error
  // ends before its output, so the walk and the parity solve are stopped
  // there. Otherwise the walk would still offer a segment of the old job
  // while the next one loads its sizes.
  wire job_end = (state_reg == ST_DONE);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: if (job_accept) state_reg <= ST_SETUP_A;
        ST_SETUP_A: state_reg <= ST_SETUP_B;
        ST_SETUP_B: state_reg <= ST_SETUP_C;
        ST_SETUP_C: state_reg <= ST_SETUP_D;
        ST_SETUP_D: state_reg <= ST_REQ;
        ST_REQ: state_reg <= ST_UNPACK;
        ST_UNPACK: begin
          if (synd_start) state_reg <= ST_SYND;
          else if (read_stop ? info_idle : unpack_done) state_reg <= ST_DONE;
        end
        ST_SYND: if (synd_done) state_reg <= abort_reg ? ST_DONE : ST_PARITY;
        ST_PARITY: if (parity_done) state_reg <= abort_reg ? ST_DONE : ST_WREQ;
        ST_WREQ: if (wreq_accept) state_reg <= ST_OUT;
        ST_OUT: if (out_done) state_reg <= ST_WDONE;
        ST_WDONE: if (wdone_reg) state_reg <= ST_DONE;
        ST_DONE: if (done_accept) state_reg <= ST_IDLE;
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (job_accept) begin
      tag_reg  <= s_job_tag;
      ring_reg <= s_job_ring;
      slot_reg <= s_job_slot;
      e_reg    <= s_job_e;
      k0_reg   <= s_job_k0;
      s_reg    <= s_job_s[IDX_W-1:0];
      p_reg    <= s_job_p[IDX_W-1:0];
      src_reg  <= s_job_src;
      dst_reg  <= s_job_dst;
    end
  end

  // outcome flags
  always @(posedge clk) begin
    if (!rst_n || job_accept) begin
      abort_reg <= 1'b0;
      read_error_reg <= 1'b0;
      write_error_reg <= 1'b0;
      wdone_reg <= 1'b0;
    end else begin
      if (state_reg != ST_IDLE && state_reg != ST_DONE && abort_ring[ring_reg]) abort_reg <= 1'b1;
      if (info_error) read_error_reg <= 1'b1;
      if (m_enco_wdone_valid && (state_reg == ST_OUT || state_reg == ST_WDONE)) begin
        wdone_reg <= 1'b1;
        if (m_enco_wdone_err) write_error_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg != ST_DONE) begin
      if (abort_reg) status_reg <= `KL_ST_ABORTED;
      else if (read_error_reg) status_reg <= `KL_ST_DMA_READ_ERR;
      else if (write_error_reg) status_reg <= `KL_ST_DMA_WRITE_ERR;
      else status_reg <= `KL_ST_OK;
    end
  end

  // code sizes of the job's profile
  wire [`KL_GF_M_W-1:0] gf_m_of[0:`KL_SLOTS-1];
  wire [`KL_Z_W-1:0] z_of[0:`KL_SLOTS-1];
  wire [`KL_MB_W-1:0] mb_of[0:`KL_SLOTS-1];
  wire [`KL_NB_W-1:0] nb_of[0:`KL_SLOTS-1];
  wire [`KL_CIRC_W-1:0] ncirc_of[0:`KL_SLOTS-1];
  wire [`KL_NB_MAX-1:0] punct_of[0:`KL_SLOTS-1];

  genvar slot;
  generate
    for (slot = 0; slot < `KL_SLOTS; slot = slot + 1) begin : g_slot
      assign gf_m_of[slot] = prof_gf_m[slot*`KL_GF_M_W+:`KL_GF_M_W];
      assign z_of[slot] = prof_z[slot*`KL_Z_W+:`KL_Z_W];
      assign mb_of[slot] = prof_mb[slot*`KL_MB_W+:`KL_MB_W];
      assign nb_of[slot] = prof_nb[slot*`KL_NB_W+:`KL_NB_W];
      assign ncirc_of[slot] = prof_ncirc[slot*`KL_CIRC_W+:`KL_CIRC_W];
      assign punct_of[slot] = prof_punct[slot*`KL_NB_MAX+:`KL_NB_MAX];
    end
  endgenerate

  // sizes, one step a cycle: slot fields, then N and the information
  // columns, then K, then the ends of the information and parity parts
  reg [`KL_MB_W-1:0] mb_reg;

  always @(posedge clk) begin
    if (state_reg == ST_SETUP_A) begin
      gf_m_reg <= gf_m_of[slot_reg];
      z_reg <= z_of[slot_reg];
      mb_reg <= mb_of[slot_reg];
      nb_reg <= nb_of[slot_reg];
      ncirc_reg <= ncirc_of[slot_reg];
      punct_reg <= punct_of[slot_reg];
    end
    if (state_reg == ST_SETUP_B) begin
      mb_last_reg <= mb_reg[`KL_ROW_W-1:0] - 1'b1;
      info_cols_reg <= nb_reg - {1'b0, mb_reg};
      zw_count_reg <= z_reg[`KL_Z_W-1:LANE_W];
      n_reg <= {{(IDX_W - `KL_NB_W) {1'b0}}, nb_reg} * {{(IDX_W - `KL_Z_W) {1'b0}}, z_reg};
    end
    if (state_reg == ST_SETUP_C) begin
      k_reg <= {{(IDX_W - `KL_NB_W) {1'b0}}, info_cols_reg} * {{(IDX_W - `KL_Z_W) {1'b0}}, z_reg};
    end
    if (state_reg == ST_SETUP_D) begin
      info_end_reg   <= k_reg - s_reg;
      parity_end_reg <= n_reg - p_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) setup_done_reg <= 1'b0;
    else setup_done_reg <= (state_reg == ST_SETUP_D);
  end

  // information read, ceil((K - S) m / 128) beats, 2,048 x 6 bits at most
  wire [IDX_W+1:0] info_end_wide = {2'b00, info_end_reg};
  wire [IDX_W+1:0] info_bits = `KL_SYM_BITS(gf_m_reg, info_end_wide);
  wire [IDX_W+1:0] info_beats = (info_bits + {{(IDX_W - 5) {1'b0}}, 7'd127}) >> 7;
  wire [`KL_LEN_W-1:0] info_beats_len = {{(`KL_LEN_W - IDX_W - 2) {1'b0}}, info_beats};

  // transmission write, ceil(E m / 128) beats, 8,192 x 6 bits at most
  wire [`KL_LEN_W+1:0] e_wide = {2'b00, e_reg};
  wire [`KL_LEN_W+1:0] out_bits = `KL_SYM_BITS(gf_m_reg, e_wide);
  wire [`KL_LEN_W+1:0] out_beats = (out_bits + {{(`KL_LEN_W - 5) {1'b0}}, 7'd127}) >> 7;

  // ---------------------------------------------------------------------------
  // Codeword buffer, symbol j Z + z of base column j in bank z mod LANES at
  // word {j, z / LANES}

  wire buf_wr_en;
  wire [BUF_AW-1:0] buf_wr_addr;
  wire [GROUP_BITS-1:0] buf_wr_data;
  reg buf_wr_en_reg;
  reg [BUF_AW-1:0] buf_wr_addr_reg;
  reg [GROUP_BITS-1:0] buf_wr_data_reg;
  wire buf_rd_en;
  wire [`KL_COL_W-1:0] buf_rd_col;
  wire [`KL_SHIFT_W-1:0] buf_rd_offset;
  wire [GROUP_BITS-1:0] buf_rd_data;

  // banks read word w or w + 1, wrapping at Z, so lane i gets offset + i
  wire [ZW_AW-1:0] rd_word = buf_rd_offset[`KL_SHIFT_W-1:LANE_W];
  wire [ZW_AW:0] rd_word_inc = {1'b0, rd_word} + 1'b1;
  wire [ZW_AW-1:0] rd_word_next = (rd_word_inc == zw_count_reg) ? {ZW_AW{1'b0}} :
      rd_word_inc[ZW_AW-1:0];
  wire [LANE_W-1:0] rd_rotate = buf_rd_offset[LANE_W-1:0];
  wire [LANES-1:0] rd_same_word = {LANES{1'b1}} << rd_rotate;
  reg [LANE_W-1:0] rotate_reg;

  always @(posedge clk) begin
    if (buf_rd_en) rotate_reg <= rd_rotate;
  end

  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      wire [ZW_AW-1:0] word = rd_same_word[bank] ? rd_word : rd_word_next;

      kl_ram_1r1w #(
          .WIDTH(SYM_W),
          .DEPTH(BUF_DEPTH)
      ) u_buffer (
          .clk    (clk),
          .test_en(test_en),
          .rd_en  (buf_rd_en),
          .rd_addr({buf_rd_col, word}),
          .rd_data(buf_rd_data[bank*SYM_W+:SYM_W]),
          .wr_en  (buf_wr_en_reg),
          .wr_addr(buf_wr_addr_reg),
          .wr_data(buf_wr_data_reg[bank*SYM_W+:SYM_W])
      );
    end
  endgenerate

  wire [GROUP_BITS-1:0] rotated;

  kl_rotate #(
      .LANES(LANES),
      .W    (SYM_W)
  ) u_rotate (
      .in    (buf_rd_data),
      .amount(rotate_reg),
      .out   (rotated)
  );

  // ---------------------------------------------------------------------------
  // Information unpack

  wire group_valid;
  wire [GROUP_BITS-1:0] group_data;
  wire info_valid;
  wire info_ready;
  wire info_last;
  wire [`KL_AXI_DW-1:0] info_data;

  // information read, two bursts a request at most
  kl_dma_fetch #(
      .DEPTH(FETCH_DEPTH),
      .ASK  (FETCH_ASK)
  ) u_info_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_en      (test_en),
      .start        (state_reg == ST_REQ),
      .start_addr   (src_reg),
      .start_beats  (info_beats_len),
      .stop         (read_stop),
      .m_rreq_valid (m_enci_rreq_valid),
      .m_rreq_ready (m_enci_rreq_ready),
      .m_rreq_addr  (m_enci_rreq_addr),
      .m_rreq_beats (m_enci_rreq_beats),
      .m_rdata_valid(m_enci_rdata_valid),
      .m_rdata_ready(m_enci_rdata_ready),
      .m_rdata      (m_enci_rdata),
      .m_rdata_err  (m_enci_rdata_err),
      .m_valid      (info_valid),
      .m_ready      (info_ready),
      .m_data       (info_data),
      .m_last       (info_last),
      .error        (info_error),
      .idle         (info_idle)
  );
  reg [`KL_COL_W-1:0] fill_col_reg;
  reg [ZW_AW-1:0] fill_word_reg;
  wire fill_last_word = ({1'b0, fill_word_reg} == zw_count_reg - 1'b1);
  wire fill_last = fill_last_word && ({1'b0, fill_col_reg} == info_cols_reg - 1'b1);
  wire unpack_active = (state_reg == ST_UNPACK) && !unpack_done;
  wire group_write = group_valid && unpack_active;

  kl_encoder_unpack #(
      .LANES   (LANES),
      .GF_M_MAX(GF_M_MAX)
  ) u_unpack (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (setup_done_reg),
      .active      (unpack_active),
      .gf_m        (gf_m_reg),
      .info_symbols(info_end_reg),
      .drain       (read_stop && (state_reg == ST_UNPACK)),
      .s_valid     (info_valid),
      .s_ready     (info_ready),
      .s_data      (info_data),
      .group_valid (group_valid),
      .group_data  (group_data)
  );

  reg unpack_done_reg;

  always @(posedge clk) begin
    if (setup_done_reg) begin
      fill_col_reg <= {`KL_COL_W{1'b0}};
      fill_word_reg <= {ZW_AW{1'b0}};
      unpack_done_reg <= 1'b0;
    end else if (group_write) begin
      fill_word_reg <= fill_last_word ? {ZW_AW{1'b0}} : fill_word_reg + 1'b1;
      if (fill_last_word) fill_col_reg <= fill_col_reg + 1'b1;
      if (fill_last) unpack_done_reg <= 1'b1;
    end
  end

  assign unpack_done = unpack_done_reg;

  // ---------------------------------------------------------------------------
  // Partial syndromes

  wire synd_read;
  wire [`KL_COL_W-1:0] synd_col;
  wire [`KL_SHIFT_W-1:0] synd_offset;
  wire synd_busy;
  wire ps_rd_en;
  wire [PS_AW-1:0] ps_rd_addr;
  wire [GROUP_BITS-1:0] ps_rd_data;
  wire [`KL_MB_MAX*GF_M_MAX-1:0] diag_labels;
  wire [`KL_MB_MAX*GF_M_MAX-1:0] lower_labels;

  kl_encoder_synd #(
      .LANES   (LANES),
      .GF_M_MAX(GF_M_MAX)
  ) u_synd (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_en     (test_en),
      .clear       (state_reg == ST_UNPACK),
      .start       (synd_start),
      .field_m     (gf_m_reg),
      .z           (z_reg),
      .zw_count    (zw_count_reg),
      .info_cols   (info_cols_reg),
      .ncirc       (ncirc_reg),
      .list_index  (list_b_index),
      .entry_row   (list_b_row_entry[`KL_RE_ROW_LSB+:`KL_ROW_W]),
      .entry_col   (list_b_row_entry[`KL_RE_COL_LSB+:`KL_COL_W]),
      .entry_shift (list_b_row_entry[`KL_RE_SHIFT_LSB+:`KL_SHIFT_W]),
      .entry_label (list_b_row_entry[`KL_RE_LABEL_LSB+:GF_M_MAX]),
      .entry_last  (list_b_row_entry[`KL_RE_LAST_BIT]),
      .rd_valid    (synd_read),
      .rd_col      (synd_col),
      .rd_offset   (synd_offset),
      .rotated     (rotated),
      .ps_rd_en    (ps_rd_en),
      .ps_rd_addr  (ps_rd_addr),
      .ps_rd_data  (ps_rd_data),
      .diag_labels (diag_labels),
      .lower_labels(lower_labels),
      .busy        (synd_busy)
  );

  assign synd_done = !synd_busy && (state_reg == ST_SYND);

  // ---------------------------------------------------------------------------
  // Parity

  wire parity_write;
  wire [`KL_ROW_W-1:0] parity_row;
  wire [ZW_AW-1:0] parity_word;
  wire [GROUP_BITS-1:0] parity_data;

  kl_encoder_solve #(
      .LANES   (LANES),
      .GF_M_MAX(GF_M_MAX)
  ) u_solve (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_en     (test_en),
      .clear       (state_reg == ST_SYND || job_end),
      .run         (state_reg == ST_PARITY),
      .field_m     (gf_m_reg),
      .mb_last     (mb_last_reg),
      .zw_count    (zw_count_reg),
      .diag_labels (diag_labels),
      .lower_labels(lower_labels),
      .ps_rd_en    (ps_rd_en),
      .ps_rd_addr  (ps_rd_addr),
      .ps_rd_data  (ps_rd_data),
      .write       (parity_write),
      .write_row   (parity_row),
      .write_word  (parity_word),
      .write_data  (parity_data),
      .done        (parity_done)
  );

  wire [`KL_COL_W-1:0] parity_col = info_cols_reg[`KL_COL_W-1:0]
      + {{(`KL_COL_W - `KL_ROW_W) {1'b0}}, parity_row};

  assign buf_wr_en   = group_write || parity_write;
  assign buf_wr_addr = parity_write ? {parity_col, parity_word} : {fill_col_reg, fill_word_reg};
  assign buf_wr_data = parity_write ? parity_data : group_data;

  // The buffer write is registered once more before the banks, because every
  // data bit fans out to every word of its bank and the solve's multiply sits
  // in front of it. The syndrome and transmission reads start at least
  // three cycles after the last write they need, so the extra cycle is never
  // seen.
  always @(posedge clk) begin
    if (!rst_n) buf_wr_en_reg <= 1'b0;
    else buf_wr_en_reg <= buf_wr_en;
  end

  always @(posedge clk) begin
    if (buf_wr_en) begin
      buf_wr_addr_reg <= buf_wr_addr;
      buf_wr_data_reg <= buf_wr_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Transmission

  wire seg_valid;
  wire seg_ready;
  wire [`KL_COL_W-1:0] seg_col;
  wire [`KL_SHIFT_W-1:0] seg_offset;
  wire [LANE_CNT_W-1:0] seg_count;
  wire seg_last;
  wire walk_done;
  wire walk_idle;

  kl_encoder_walk #(
      .LANES(LANES)
  ) u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (setup_done_reg),
      .stop      (job_end),
      .z         (z_reg),
      .nb        (nb_reg),
      .info_cols (info_cols_reg),
      .info_end  (info_end_reg),
      .parity_end(parity_end_reg),
      .punct     (punct_reg),
      .k0        (k0_reg),
      .e         (e_reg),
      .seg_valid (seg_valid),
      .seg_ready (seg_ready),
      .seg_col   (seg_col),
      .seg_offset(seg_offset),
      .seg_count (seg_count),
      .seg_last  (seg_last),
      .done      (walk_done),
      .idle      (walk_idle)
  );

  // A segment in the read stage, one in the pack stage, the pack output
  // register, the new segment and a final flush can all still put a beat into
  // the FIFO, so a segment goes out only while at most OUT_CREDIT entries are
  // taken.
  wire [$clog2(OUT_DEPTH):0] out_count;
  wire seg_accept = seg_valid && seg_ready;
  reg out_read_reg;
  reg [LANE_CNT_W-1:0] out_read_count_reg;
  reg out_read_last_reg;
  reg pack_valid_reg;
  reg [GROUP_BITS-1:0] pack_symbols_reg;
  reg [LANE_CNT_W-1:0] pack_count_reg;
  reg pack_last_reg;

  assign seg_ready = (state_reg == ST_OUT) && (out_count <= OUT_CREDIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_read_reg   <= 1'b0;
      pack_valid_reg <= 1'b0;
    end else begin
      out_read_reg   <= seg_accept;
      pack_valid_reg <= out_read_reg;
    end
  end

  always @(posedge clk) begin
    if (seg_accept) begin
      out_read_count_reg <= seg_count;
      out_read_last_reg  <= seg_last;
    end
  end

  always @(posedge clk) begin
    if (out_read_reg) begin
      pack_symbols_reg <= rotated;
      pack_count_reg   <= out_read_count_reg;
      pack_last_reg    <= out_read_last_reg;
    end
  end

  // the buffer read port serves the syndrome stage or the transmission
  assign buf_rd_en = synd_read || seg_accept;
  assign buf_rd_col = (state_reg == ST_OUT) ? seg_col : synd_col;
  assign buf_rd_offset = (state_reg == ST_OUT) ? seg_offset : synd_offset;

  wire pack_out_valid;
  wire [`KL_AXI_DW-1:0] pack_out_data;
  wire [`KL_AXI_SW-1:0] pack_out_strb;
  wire pack_flush;
  wire out_s_ready;
  wire out_m_valid;
  wire [OUT_W-1:0] out_m_data;

  kl_encoder_pack #(
      .LANES   (LANES),
      .GF_M_MAX(GF_M_MAX)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (setup_done_reg),
      .gf_m         (gf_m_reg),
      .in_valid     (pack_valid_reg),
      .in_symbols   (pack_symbols_reg),
      .in_count     (pack_count_reg),
      .in_last      (pack_last_reg),
      .out_valid    (pack_out_valid),
      .out_data     (pack_out_data),
      .out_strb     (pack_out_strb),
      .out_ready    (out_s_ready),
      .flush_pending(pack_flush)
  );

  kl_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pack_out_valid),
      .s_ready(out_s_ready),
      .s_data ({pack_out_strb, pack_out_data}),
      .m_valid(out_m_valid),
      .m_ready(m_enco_wdata_ready),
      .m_data (out_m_data),
      .count  (out_count)
  );

  reg [`KL_LEN_W+1:0] out_sent_reg;

  always @(posedge clk) begin
    if (setup_done_reg) out_sent_reg <= {(`KL_LEN_W + 2) {1'b0}};
    else if (m_enco_wdata_valid && m_enco_wdata_ready) out_sent_reg <= out_sent_reg + 1'b1;
  end

  assign out_done = walk_done && !out_read_reg && !pack_valid_reg && !pack_flush
      && (out_sent_reg == out_beats);

  // ---------------------------------------------------------------------------
  // Outputs

  assign s_job_ready = (state_reg == ST_IDLE);
  assign m_done_valid = (state_reg == ST_DONE);
  assign m_done_tag = tag_reg;
  assign m_done_status = status_reg;

  assign list_b_slot = slot_reg;

  assign m_enco_wreq_valid = (state_reg == ST_WREQ);
  assign m_enco_wreq_addr = dst_reg;
  assign m_enco_wreq_beats = out_beats[`KL_LEN_W-1:0];
  assign m_enco_wdata_valid = out_m_valid;
  assign m_enco_wdata = out_m_data[`KL_AXI_DW-1:0];
  assign m_enco_wstrb = out_m_data[OUT_W-1:`KL_AXI_DW];

  assign busy = (state_reg != ST_IDLE);

endmodule
