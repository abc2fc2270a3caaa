`include "kl_defs.vh"
`include "kl_sym_bits.vh"

// Result stage of the decode pipeline. For each decoded job we read the
// information symbols from the decision memory one aligned word a cycle, pack
// them m bits each into 128-bit beats and write them to the result buffer.
// Every beat also steps a CRC 128 bits at once. The CRC runs over whole
// beats, the received field and the zero tail of the last beat included, and
// the field matches when the register ends at zero. The field itself is cut
// from the last beat for the completion.
// Jobs that arrive with an error status, or whose ring is being aborted,
// complete without a result write.
module kl_output #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer SYM_AW = $clog2(`KL_N_MAX / LANES),
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,

    // decoded job from kl_iter_ctl
    input  wire                    s_out_job_valid,
    output wire                    s_out_job_ready,
    input  wire [   `KL_TAG_W-1:0] s_out_job_tag,
    input  wire [  `KL_RING_W-1:0] s_out_job_ring,
    input  wire [  `KL_SLOT_W-1:0] s_out_job_slot,
    input  wire [`KL_STATUS_W-1:0] s_out_job_status,
    input  wire [  `KL_ITER_W-1:0] s_out_job_iterations,
    input  wire [`KL_WEIGHT_W-1:0] s_out_job_weight,
    input  wire [   `KL_LEN_W-1:0] s_out_job_s,
    input  wire [  `KL_ADDR_W-1:0] s_out_job_dst,
    input  wire [   `KL_RINGS-1:0] abort_ring,

    // decision memory, aligned words, data one cycle after enable
    output wire                      dec_rd_en,
    output wire [        SYM_AW-1:0] dec_rd_addr,
    input  wire [LANES*GF_M_MAX-1:0] dec_rd_data,
    output wire                      dec_release_valid,

    // profile records
    input wire [    `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input wire [       `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input wire [      `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input wire [      `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input wire [`KL_SLOTS*`KL_CRC_TYPE_W-1:0] prof_crc,

    // result write
    output wire                  m_res_wreq_valid,
    input  wire                  m_res_wreq_ready,
    output wire [`KL_ADDR_W-1:0] m_res_wreq_addr,
    output wire [ `KL_LEN_W-1:0] m_res_wreq_beats,
    output wire                  m_res_wdata_valid,
    input  wire                  m_res_wdata_ready,
    output wire [`KL_AXI_DW-1:0] m_res_wdata,
    output wire [`KL_AXI_SW-1:0] m_res_wstrb,
    input  wire                  m_res_wdone_valid,
    input  wire                  m_res_wdone_err,

    // completion to kl_regs_jobq
    output wire                    m_done_valid,
    input  wire                    m_done_ready,
    output wire [   `KL_TAG_W-1:0] m_done_tag,
    output wire [`KL_STATUS_W-1:0] m_done_status,
    output wire [  `KL_ITER_W-1:0] m_done_iterations,
    output wire [`KL_WEIGHT_W-1:0] m_done_weight,
    output wire [   `KL_CRC_W-1:0] m_done_crc,
    output wire                    m_done_crc_checked,
    output wire                    m_done_crc_ok,

    output wire busy
);

  `include "kl_params.vh"

  localparam integer PACK_MAX = GF_M_MAX * LANES;
  localparam integer ACC_W = 2 * `KL_AXI_DW;
  localparam integer BITS_W = 14;
  localparam integer WORDS_W = SYM_AW + 1;
  localparam integer BEATS_W = 8;
  localparam integer FILL_W = 8;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_CNT_W = $clog2(FIFO_DEPTH) + 1;
  localparam integer ROOM_MAX_INT = FIFO_DEPTH - 3;
  localparam integer LANES_M1_INT = LANES - 1;
  localparam [FIFO_CNT_W-1:0] ROOM_MAX = ROOM_MAX_INT[FIFO_CNT_W-1:0];
  localparam [BITS_W-1:0] LANES_M1 = LANES_M1_INT[BITS_W-1:0];
  localparam [7:0] LANE_COUNT = LANES[7:0];

  // GF(32) and GF(64) symbol widths, held at GF_M_MAX on a build without
  // those fields, so that the selects of their dead arms stay in range
  localparam integer SYM_W_5 = (GF_M_MAX < 5) ? GF_M_MAX : 5;
  localparam integer SYM_W_6 = (GF_M_MAX < 6) ? GF_M_MAX : 6;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_STREAM = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  localparam [`KL_CRC_TYPE_W-1:0] CRC_NONE = 2'd0;
  localparam [`KL_CRC_TYPE_W-1:0] CRC_16 = 2'd1;
  localparam [23:0] POLY_16 = 24'h001021;
  localparam [23:0] POLY_24 = 24'h864CFB;

  // Job registers
  reg  [               2:0] state_reg;
  reg  [               2:0] state_next;
  reg  [     `KL_TAG_W-1:0] tag_reg;
  reg  [  `KL_STATUS_W-1:0] status_reg;
  reg  [    `KL_ITER_W-1:0] iterations_reg;
  reg  [  `KL_WEIGHT_W-1:0] weight_reg;
  reg  [    `KL_ADDR_W-1:0] dst_reg;
  reg  [     `KL_LEN_W-1:0] s_reg;
  reg  [    `KL_GF_M_W-1:0] gf_m_reg;
  reg  [`KL_CRC_TYPE_W-1:0] crc_type_reg;
  reg  [        BITS_W-1:0] info_syms_reg;
  reg  [        BITS_W-1:0] total_bits_reg;
  reg  [       BEATS_W-1:0] beats_reg;
  reg  [       WORDS_W-1:0] words_reg;
  reg  [               4:0] last_bytes_reg;
  reg  [               7:0] field_shift_reg;
  reg                       wreq_sent_reg;
  reg                       wdone_seen_reg;
  reg                       werr_reg;
  wire                      job_aborted;
  reg  [      `KL_NB_W-1:0] job_nb_reg;
  reg  [      `KL_MB_W-1:0] job_mb_reg;
  reg  [       `KL_Z_W-1:0] job_z_reg;
  reg  [               1:0] setup_step_reg;

  wire                      accept_job;
  wire                      error_job;
  wire [    `KL_GF_M_W-1:0] job_gf_m;
  wire [       `KL_Z_W-1:0] job_z;
  wire [      `KL_MB_W-1:0] job_mb;
  wire [      `KL_NB_W-1:0] job_nb;
  wire [`KL_CRC_TYPE_W-1:0] job_crc;

  assign job_gf_m = prof_gf_m[s_out_job_slot*`KL_GF_M_W+:`KL_GF_M_W];
  assign job_z = prof_z[s_out_job_slot*`KL_Z_W+:`KL_Z_W];
  assign job_mb = prof_mb[s_out_job_slot*`KL_MB_W+:`KL_MB_W];
  assign job_nb = prof_nb[s_out_job_slot*`KL_NB_W+:`KL_NB_W];
  assign job_crc = prof_crc[s_out_job_slot*`KL_CRC_TYPE_W+:`KL_CRC_TYPE_W];

  assign s_out_job_ready = (state_reg == ST_IDLE);
  assign accept_job = s_out_job_valid & s_out_job_ready;
  assign job_aborted = abort_ring[s_out_job_ring];
  // statuses that end a job without a result write
  function error_status;
    input [`KL_STATUS_W-1:0] status;
    begin
      error_status = (status != `KL_ST_OK) && (status != `KL_ST_NOT_CONVERGED);
    end
  endfunction

  assign error_job = job_aborted || error_status(s_out_job_status);

  // Job sizes, one cycle after acceptance
  wire [  BITS_W-1:0] k_syms;
  wire [  BITS_W-1:0] sym_bits;
  wire [         6:0] last_bit;

  wire [`KL_NB_W-1:0] info_cols;

  assign info_cols = job_nb_reg - {1'b0, job_mb_reg};
  assign k_syms = {{(BITS_W - `KL_NB_W) {1'b0}}, info_cols} * {{(BITS_W - `KL_Z_W) {1'b0}}, job_z_reg};
  assign sym_bits = `KL_SYM_BITS(gf_m_reg, info_syms_reg);
  assign last_bit = total_bits_reg[6:0] - 7'd1;

  wire [BITS_W-1:0] beats_calc;
  wire [BITS_W-1:0] words_calc;
  wire [`KL_LEN_W-1:0] info_calc;

  assign beats_calc = (total_bits_reg + 14'd127) >> 7;
  assign words_calc = (info_syms_reg + LANES_M1) >> LANE_W;
  assign info_calc  = {{(`KL_LEN_W - BITS_W) {1'b0}}, k_syms} - s_reg;


  always @(posedge clk) begin
    if (accept_job) begin
      tag_reg        <= s_out_job_tag;
      status_reg     <= job_aborted ? `KL_ST_ABORTED : s_out_job_status;
      iterations_reg <= s_out_job_iterations;
      weight_reg     <= s_out_job_weight;
      dst_reg        <= s_out_job_dst;
      s_reg          <= s_out_job_s;
      gf_m_reg       <= job_gf_m;
      crc_type_reg   <= job_crc;
      job_nb_reg     <= job_nb;
      job_mb_reg     <= job_mb;
      job_z_reg      <= job_z;
    end
  end

  // Size pipeline: information symbols, then bits, then beats and pad
  always @(posedge clk) begin
    if (state_reg == ST_SETUP) begin
      case (setup_step_reg)
        2'd0: info_syms_reg <= info_calc[BITS_W-1:0];
        2'd1: total_bits_reg <= sym_bits;
        default: begin
          beats_reg       <= beats_calc[BEATS_W-1:0];
          words_reg       <= words_calc[WORDS_W-1:0];
          last_bytes_reg  <= {1'b0, last_bit[6:3]} + 5'd1;
          // start of the received field in the last beat, above the top 24 bits
          // of the beat before it
          field_shift_reg <= {1'b0, last_bit} + ((crc_type_reg == CRC_16) ? 8'd9 : 8'd1);
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_step_reg <= 2'd0;
    end else if (state_reg == ST_SETUP) begin
      setup_step_reg <= setup_step_reg + 2'd1;
    end else begin
      setup_step_reg <= 2'd0;
    end
  end

  // Decision reads
  reg  [   WORDS_W-1:0] read_word_reg;
  reg                   read_valid_reg;
  reg  [   WORDS_W-1:0] pack_word_reg;
  reg                   release_reg;
  wire                  reads_done;
  wire                  room;
  wire                  issue_read;
  wire [FIFO_CNT_W-1:0] beat_count;
  wire                  crc_on;

  assign crc_on = (crc_type_reg != CRC_NONE);
  assign reads_done = (read_word_reg == words_reg);

  // A word yields at most one beat, so two free entries cover the word in the
  // read stage and the one being packed. The CRC takes a beat every cycle and
  // never holds the reads back.
  assign room = (beat_count <= ROOM_MAX);
  assign issue_read = (state_reg == ST_STREAM) && !reads_done && room;

  assign dec_rd_en = issue_read;
  assign dec_rd_addr = read_word_reg[SYM_AW-1:0];
  assign dec_release_valid = release_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_word_reg  <= {WORDS_W{1'b0}};
      read_valid_reg <= 1'b0;
      pack_word_reg  <= {WORDS_W{1'b0}};
      release_reg    <= 1'b0;
    end else begin
      read_valid_reg <= issue_read;
      release_reg    <= 1'b0;
      if (state_reg == ST_SETUP) begin
        read_word_reg <= {WORDS_W{1'b0}};
        pack_word_reg <= {WORDS_W{1'b0}};
      end else if (issue_read) begin
        read_word_reg <= read_word_reg + 1'b1;
      end
      if (read_valid_reg) begin
        pack_word_reg <= pack_word_reg + 1'b1;
      end
      if (accept_job && error_job) begin
        release_reg <= 1'b1;
      end else if (read_valid_reg && (pack_word_reg + 1'b1 == words_reg)) begin
        release_reg <= 1'b1;
      end
    end
  end

  // The room check and the accumulator count on one beat at most from each
  // word, which holds while a word packs to 128 bits or fewer (96 for 16
  // lanes at m = 6). A build past that stops here.
  generate
    if (PACK_MAX > `KL_AXI_DW) begin : g_word_wider_than_beat
      kl_output_word_wider_than_beat u_stop ();
    end
  endgenerate

  // Symbol packing, m bits each, symbols past the end cleared. A decision
  // word carries GF_M_MAX bits a symbol, and only the low m are packed.
  reg     [PACK_MAX-1:0] packed_bits;
  reg     [         7:0] packed_width;
  wire    [  BITS_W-1:0] word_first_sym;
  integer                lane;

  assign word_first_sym = {{(BITS_W - WORDS_W - LANE_W) {1'b0}}, pack_word_reg, {LANE_W{1'b0}}};

  always @(*) begin
    packed_bits = {PACK_MAX{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (word_first_sym + lane[BITS_W-1:0] < info_syms_reg) begin
        if (gf_m_reg == 3'd2) packed_bits[lane*2+:2] = dec_rd_data[lane*GF_M_MAX+:2];
        else if (gf_m_reg == 3'd3) packed_bits[lane*3+:3] = dec_rd_data[lane*GF_M_MAX+:3];
        else if (GF_M_MAX >= 5 && gf_m_reg == 3'd5)
          packed_bits[lane*SYM_W_5+:SYM_W_5] = dec_rd_data[lane*GF_M_MAX+:SYM_W_5];
        else if (GF_M_MAX >= 6 && gf_m_reg == 3'd6)
          packed_bits[lane*SYM_W_6+:SYM_W_6] = dec_rd_data[lane*GF_M_MAX+:SYM_W_6];
        else packed_bits[lane*4+:4] = dec_rd_data[lane*GF_M_MAX+:4];
      end
    end
    packed_width = `KL_SYM_BITS(gf_m_reg, LANE_COUNT);
  end

  // Beat assembly
  reg  [     ACC_W-1:0] acc_reg;
  reg  [    FILL_W-1:0] fill_reg;
  reg  [   BEATS_W-1:0] beats_out_reg;
  wire [     ACC_W-1:0] acc_merged;
  wire [      FILL_W:0] fill_sum;
  wire [      FILL_W:0] fill_wrap;
  wire                  beat_full;
  wire                  flush;
  wire                  push_beat;
  wire [`KL_AXI_DW-1:0] push_data;
  wire                  beats_left;

  assign acc_merged = acc_reg | ({{(ACC_W - PACK_MAX) {1'b0}}, packed_bits} << fill_reg);
  assign fill_sum = fill_reg + packed_width;
  assign fill_wrap = fill_sum - 9'd128;
  assign beats_left = (beats_out_reg != beats_reg);
  assign beat_full = read_valid_reg && (fill_sum >= `KL_AXI_DW) && beats_left;
  assign flush = (state_reg == ST_STREAM) && reads_done && !read_valid_reg && beats_left &&
                 !beat_full;
  assign push_beat = beat_full || flush;
  assign push_data = beat_full ? acc_merged[`KL_AXI_DW-1:0] : acc_reg[`KL_AXI_DW-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg       <= {ACC_W{1'b0}};
      fill_reg      <= {FILL_W{1'b0}};
      beats_out_reg <= {BEATS_W{1'b0}};
    end else if (state_reg == ST_SETUP) begin
      acc_reg       <= {ACC_W{1'b0}};
      fill_reg      <= {FILL_W{1'b0}};
      beats_out_reg <= {BEATS_W{1'b0}};
    end else if (read_valid_reg) begin
      if (beat_full) begin
        acc_reg       <= acc_merged >> `KL_AXI_DW;
        fill_reg      <= fill_wrap[FILL_W-1:0];
        beats_out_reg <= beats_out_reg + 1'b1;
      end else begin
        acc_reg  <= acc_merged;
        fill_reg <= fill_sum[FILL_W-1:0];
      end
    end else if (flush) begin
      acc_reg       <= {ACC_W{1'b0}};
      fill_reg      <= {FILL_W{1'b0}};
      beats_out_reg <= beats_out_reg + 1'b1;
    end
  end

  // Beat FIFO to the DMA
  wire                  beat_fifo_ready;
  wire                  beat_out_valid;
  wire [`KL_AXI_DW-1:0] beat_out_data;
  reg  [   BEATS_W-1:0] beats_sent_reg;

  kl_fifo #(
      .WIDTH(`KL_AXI_DW),
      .DEPTH(FIFO_DEPTH)
  ) u_beat_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_beat),
      .s_ready(beat_fifo_ready),
      .s_data (push_data),
      .m_valid(beat_out_valid),
      .m_ready(m_res_wdata_ready),
      .m_data (beat_out_data),
      .count  (beat_count)
  );

  assign m_res_wdata_valid = beat_out_valid;
  assign m_res_wdata = beat_out_data;
  assign m_res_wstrb = (beats_sent_reg + 1'b1 == beats_reg) ?
      ({`KL_AXI_SW{1'b1}} >> (5'd16 - last_bytes_reg)) : {`KL_AXI_SW{1'b1}};

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_sent_reg <= {BEATS_W{1'b0}};
    end else if (state_reg == ST_SETUP) begin
      beats_sent_reg <= {BEATS_W{1'b0}};
    end else if (m_res_wdata_valid && m_res_wdata_ready) begin
      beats_sent_reg <= beats_sent_reg + 1'b1;
    end
  end

  // Result write request
  assign m_res_wreq_valid = (state_reg == ST_STREAM) && !wreq_sent_reg;
  assign m_res_wreq_addr  = dst_reg;
  assign m_res_wreq_beats = {{(`KL_LEN_W - BEATS_W) {1'b0}}, beats_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      wreq_sent_reg  <= 1'b0;
      wdone_seen_reg <= 1'b0;
      werr_reg       <= 1'b0;
    end else if (state_reg == ST_SETUP) begin
      wreq_sent_reg  <= 1'b0;
      wdone_seen_reg <= 1'b0;
      werr_reg       <= 1'b0;
    end else begin
      if (m_res_wreq_valid && m_res_wreq_ready) begin
        wreq_sent_reg <= 1'b1;
      end
      if (m_res_wdone_valid) begin
        wdone_seen_reg <= 1'b1;
        werr_reg       <= m_res_wdone_err;
      end
    end
  end

  // CRC over whole beats
  localparam integer MATRIX_W = 24 * `KL_AXI_DW;
  localparam integer WINDOW_W = 256 + 24;

  // Row r holds the block bits that feed bit r of the CRC of one beat taken
  // from a zero register, stream bit 0 first. Each CRC bit is a masked XOR
  // reduction rather than the bit-serial loop, so that synthesis builds
  // balanced trees of seven or eight levels.
  function [MATRIX_W-1:0] block_matrix;
    input [23:0] poly;
    input integer width;
    integer bit_index;
    integer row;
    reg [23:0] column;
    begin
      block_matrix = {MATRIX_W{1'b0}};
      column = poly;
      for (bit_index = `KL_AXI_DW - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        for (row = 0; row < 24; row = row + 1) begin
          block_matrix[row*`KL_AXI_DW+bit_index] = column[row];
        end
        column = {column[22:0], 1'b0} ^ (column[width-1] ? poly : 24'd0);
        if (width == 16) begin
          column[23:16] = 8'd0;
        end
      end
    end
  endfunction

  function [23:0] reverse24;
    input [23:0] data;
    integer bit_index;
    begin
      reverse24 = 24'd0;
      for (bit_index = 0; bit_index < 24; bit_index = bit_index + 1) begin
        reverse24[23-bit_index] = data[bit_index];
      end
    end
  endfunction

  localparam [MATRIX_W-1:0] MATRIX_16 = block_matrix(POLY_16, 16);
  localparam [MATRIX_W-1:0] MATRIX_24 = block_matrix(POLY_24, 24);

  reg                      crc_beat_valid_reg;
  reg                      crc_last_reg;
  reg     [`KL_AXI_DW-1:0] crc_beat_reg;
  reg     [          23:0] crc_tail_reg;
  reg     [          23:0] crc_reg;
  reg     [          23:0] rx_reg;
  reg     [          23:0] field_value;
  reg     [`KL_AXI_DW-1:0] block_16;
  reg     [`KL_AXI_DW-1:0] block_24;
  reg     [          23:0] step_16;
  reg     [          23:0] step_24;
  wire    [  WINDOW_W-1:0] field_window;
  wire    [          23:0] field_bits;
  integer                  step_row;

  // Beats enter the CRC a cycle after they are pushed, to keep the packer's
  // shift and the XOR network in separate cycles.
  always @(posedge clk) begin
    if (!rst_n || state_reg == ST_SETUP) begin
      crc_beat_valid_reg <= 1'b0;
      crc_last_reg       <= 1'b0;
    end else begin
      crc_beat_valid_reg <= push_beat && crc_on;
      crc_last_reg       <= push_beat && crc_on && (beats_out_reg + 1'b1 == beats_reg);
    end
  end

  always @(posedge clk) begin
    if (push_beat && crc_on) crc_beat_reg <= push_data;
  end

  // Received field window, padded so that no offset of field_shift_reg reads
  // past its end
  assign field_window = {{(WINDOW_W - `KL_AXI_DW - 24) {1'b0}}, crc_beat_reg, crc_tail_reg};
  assign field_bits   = field_window[{1'b0, field_shift_reg}+:24];

  // The register enters as the first bits of the block, most significant
  // first. Both widths have their own constant matrix and are selected after.
  // Every call of reverse24 sits in this one block, because the formal
  // frontend reports a function called from two processes as a net with two
  // drivers.
  always @(*) begin
    block_16 = crc_beat_reg ^ {{(`KL_AXI_DW - 24) {1'b0}}, reverse24({crc_reg[15:0], 8'd0})};
    block_24 = crc_beat_reg ^ {{(`KL_AXI_DW - 24) {1'b0}}, reverse24(crc_reg)};
    for (step_row = 0; step_row < 24; step_row = step_row + 1) begin
      step_16[step_row] = ^(block_16 & MATRIX_16[step_row*`KL_AXI_DW+:`KL_AXI_DW]);
      step_24[step_row] = ^(block_24 & MATRIX_24[step_row*`KL_AXI_DW+:`KL_AXI_DW]);
    end
    field_value = reverse24((crc_type_reg == CRC_16) ? {field_bits[15:0], 8'd0} : field_bits);
  end

  always @(posedge clk) begin
    if (!rst_n || state_reg == ST_SETUP) begin
      crc_reg <= 24'd0;
    end else if (crc_beat_valid_reg) begin
      crc_reg <= (crc_type_reg == CRC_16) ? step_16 : step_24;
    end
  end

  // Received field, from the last beat and the top of the one before
  always @(posedge clk) begin
    if (crc_beat_valid_reg) begin
      crc_tail_reg <= crc_beat_reg[`KL_AXI_DW-1:`KL_AXI_DW-24];
      if (crc_last_reg) begin
        rx_reg <= field_value;
      end
    end
  end

  wire crc_match;

  assign crc_match = (crc_reg == 24'd0);

  // Control
  wire stream_done;

  assign stream_done = wreq_sent_reg && reads_done && !read_valid_reg && !beats_left &&
                       (beats_sent_reg == beats_reg) && !crc_beat_valid_reg;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (accept_job) begin
          state_next = error_job ? ST_DONE : ST_SETUP;
        end
      end
      ST_SETUP: begin
        if (setup_step_reg == 2'd2) begin
          state_next = ST_STREAM;
        end
      end
      ST_STREAM: begin
        if (stream_done) begin
          state_next = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (wdone_seen_reg || m_res_wdone_valid) begin
          state_next = ST_DONE;
        end
      end
      ST_DONE: begin
        if (m_done_ready) begin
          state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Completion
  reg  [`KL_STATUS_W-1:0] final_status;
  wire                    result_written;

  assign result_written = !error_status(status_reg);

  always @(*) begin
    final_status = status_reg;
    if (result_written) begin
      if (werr_reg) begin
        final_status = `KL_ST_DMA_WRITE_ERR;
      end else if ((status_reg == `KL_ST_OK) && crc_on && !crc_match) begin
        final_status = `KL_ST_CRC_FAIL;
      end
    end
  end

  assign m_done_valid = (state_reg == ST_DONE);
  assign m_done_tag = tag_reg;
  assign m_done_status = final_status;
  assign m_done_iterations = iterations_reg;
  assign m_done_weight = weight_reg;
  assign m_done_crc = (result_written && crc_on && !werr_reg) ? rx_reg : {`KL_CRC_W{1'b0}};
  assign m_done_crc_checked = result_written && crc_on && !werr_reg;
  assign m_done_crc_ok = result_written && crc_on && !werr_reg && crc_match;

  assign busy = (state_reg != ST_IDLE);

endmodule
