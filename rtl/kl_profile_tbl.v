`include "kl_defs.vh"

// Profile slots and their table stores. A LOAD_PROFILE job reads its image
// as the header and then requests of at most 32 beats. Header beats are
// range-checked and stored as they arrive, then three passes over the lists
// check the list rules one entry a cycle and fill in the precomputed flags,
// column links and degrees, while the table words stream into the phase and
// frontend stores. Broadcasts read a store one word a cycle and win its port
// over the load, whose words wait in a 64-word buffer. A table request is
// issued only when the buffer has room for all of its words, so the unit takes
// every image beat in the cycle it arrives and never holds the shared read
// channel.
module kl_profile_tbl #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // LOAD_PROFILE jobs
    input  wire                    s_job_valid,
    output wire                    s_job_ready,
    input  wire [   `KL_TAG_W-1:0] s_job_tag,
    input  wire [  `KL_RING_W-1:0] s_job_ring,
    input  wire [  `KL_SLOT_W-1:0] s_job_slot,
    input  wire [  `KL_ADDR_W-1:0] s_job_src,
    output wire                    m_done_valid,
    input  wire                    m_done_ready,
    output wire [   `KL_TAG_W-1:0] m_done_tag,
    output wire [`KL_STATUS_W-1:0] m_done_status,
    input  wire [   `KL_RINGS-1:0] abort_ring,

    // profile image read
    output wire                  m_prof_rreq_valid,
    input  wire                  m_prof_rreq_ready,
    output wire [`KL_ADDR_W-1:0] m_prof_rreq_addr,
    output wire [ `KL_LEN_W-1:0] m_prof_rreq_beats,
    input  wire                  m_prof_rdata_valid,
    output wire                  m_prof_rdata_ready,
    input  wire [`KL_AXI_DW-1:0] m_prof_rdata,
    input  wire                  m_prof_rdata_last,
    input  wire                  m_prof_rdata_err,

    // profile records, slot s in field s
    output wire [               `KL_SLOTS-1:0] prof_valid,
    output wire [               `KL_SLOTS-1:0] prof_busy,
    output wire [     `KL_SLOTS*`KL_GEN_W-1:0] prof_gen,
    output wire [    `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    output wire [       `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    output wire [      `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    output wire [      `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    output wire [    `KL_SLOTS*`KL_CIRC_W-1:0] prof_ncirc,
    output wire [`KL_SLOTS*`KL_CRC_TYPE_W-1:0] prof_crc,
    output wire [    `KL_SLOTS*`KL_NB_MAX-1:0] prof_punct,
    output wire [      `KL_SLOTS*`KL_CH_W-1:0] prof_erase_idx,
    output wire [      `KL_SLOTS*`KL_CH_W-1:0] prof_zero_idx,
    output wire [  `KL_SLOTS*`KL_PHASES*8-1:0] prof_phase_start,
    output wire [               `KL_SLOTS-1:0] prof_layered,

    // list port A (decoder), combinational
    input  wire [     `KL_SLOT_W-1:0] list_a_slot,
    input  wire [     `KL_CIRC_W-1:0] list_a_index,
    output wire [`KL_ROW_ENTRY_W-1:0] list_a_row_entry,
    output wire [`KL_COL_ENTRY_W-1:0] list_a_col_entry,

    // list port B (encoder), combinational
    input  wire [     `KL_SLOT_W-1:0] list_b_slot,
    input  wire [     `KL_CIRC_W-1:0] list_b_index,
    output wire [`KL_ROW_ENTRY_W-1:0] list_b_row_entry,

    // phase image broadcast to the lane tables
    input  wire                    s_tl_req_valid,
    output wire                    s_tl_req_ready,
    input  wire [  `KL_SLOT_W-1:0] s_tl_req_slot,
    input  wire [ `KL_PHASE_W-1:0] s_tl_req_phase,
    input  wire                    s_tl_req_set,
    input  wire                    s_tl_cancel,
    output wire                    s_tl_word_valid,
    output wire [`KL_PH_IDX_W-1:0] s_tl_word_index,
    output wire [  `KL_TBL_DW-1:0] s_tl_word_data,
    output wire                    s_tl_done,

    // frontend image to the frontend working tables
    input  wire                    s_ft_req_valid,
    output wire                    s_ft_req_ready,
    input  wire [  `KL_SLOT_W-1:0] s_ft_req_slot,
    output wire                    s_ft_word_valid,
    output wire [`KL_FE_IDX_W-1:0] s_ft_word_index,
    output wire [  `KL_TBL_DW-1:0] s_ft_word_data,
    output wire                    s_ft_done,

    output wire busy
);

  `include "kl_params.vh"

  localparam integer SLOTS = `KL_SLOTS;
  localparam integer CIRC = `KL_CIRC_MAX;
  localparam integer PH_AW = $clog2(PH_SLOT_WORDS);
  localparam integer PH_SLOT_POW2 = (PH_SLOT_WORDS == (1 << PH_AW)) ? 1 : 0;
  localparam integer PH_STORE_DEPTH = SLOTS * `KL_PHASES * PH_SLOT_WORDS;
  localparam integer PH_STORE_AW = $clog2(PH_STORE_DEPTH);
  localparam integer FE_STORE_DEPTH = SLOTS * FE_WORDS;
  localparam integer FE_STORE_AW = $clog2(FE_STORE_DEPTH);
  localparam integer STORE_AW = (PH_STORE_AW > FE_STORE_AW) ? PH_STORE_AW : FE_STORE_AW;
  localparam integer LOAD_W = 1 + STORE_AW + `KL_TBL_DW;
  localparam integer ROW_FIELD_W = `KL_ROW_W + `KL_COL_W + `KL_SHIFT_W + GF_M_MAX;
  localparam integer BEAT_BYTES = `KL_AXI_DW / 8;
  localparam integer ORDER_SPAN = 1 << `KL_CIRC_W;

  localparam integer PH_LAST = PH_WORDS - 1;
  localparam integer EDGE_GROUPS_I = EDGES / 16;
  localparam integer PHASE_LAST_I = `KL_PHASES - 1;
  localparam [PH_AW-1:0] PH_LAST_WORD = PH_LAST[PH_AW-1:0];
  localparam [PH_STORE_AW-1:0] PH_SLOT_STRIDE = PH_SLOT_WORDS[PH_STORE_AW-1:0];
  localparam integer TBL_CN_LAST = TBL_CN_WORDS - 1;
  localparam integer FE_LAST = FE_WORDS - 1;
  localparam [`KL_PH_IDX_W-1:0] VN_FIRST_INDEX = TBL_VNA_BASE[`KL_PH_IDX_W-1:0];
  localparam [`KL_PH_IDX_W-1:0] CN_LAST_INDEX = TBL_CN_LAST[`KL_PH_IDX_W-1:0];
  localparam [`KL_PH_IDX_W-1:0] VN_LAST_INDEX = PH_LAST[`KL_PH_IDX_W-1:0];
  localparam [`KL_FE_IDX_W-1:0] FE_LAST_INDEX = FE_LAST[`KL_FE_IDX_W-1:0];
  localparam [7:0] LAYOUT_MSG_W = MSG_W[7:0];
  localparam [7:0] LAYOUT_GF_M_MAX = GF_M_MAX[7:0];
  localparam [9:0] EDGE_GROUPS = EDGE_GROUPS_I[9:0];
  localparam [`KL_PHASE_W-1:0] PHASE_LAST = PHASE_LAST_I[`KL_PHASE_W-1:0];

  // load states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DATA = 2'd1;
  localparam [1:0] ST_FINISH = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  // Image reads and the load buffer, with room counted in table words. Four
  // requests of two bursts each fill the buffer, so the loader keeps as many
  // beats in flight as the DMA's eight bursts.
  localparam integer LOAD_DEPTH = 64;
  localparam integer CREDIT_W = $clog2(LOAD_DEPTH) + 1;
  localparam integer CHUNK_BEATS = 2 * `KL_BURST_MAX;
  localparam integer ASK_MAX = (CHUNK_BEATS > `KL_PROF_HDR_BEATS) ? CHUNK_BEATS :
      `KL_PROF_HDR_BEATS;
  localparam integer ASK_W = $clog2(ASK_MAX + 1);
  localparam integer BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam integer DUE_W = $clog2(`KL_PROF_HDR_BEATS + 2 * LOAD_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDIT_FULL = LOAD_DEPTH[CREDIT_W-1:0];
  localparam [`KL_LEN_W-1:0] IMAGE_BEATS = PROF_BEATS[`KL_LEN_W-1:0];
  localparam [`KL_LEN_W-1:0] CHUNK_LEN = CHUNK_BEATS[`KL_LEN_W-1:0];

  // header beat layout: scalars, row-order list, column-order list, layout
  localparam integer HDR_BEATS = `KL_PROF_HDR_BEATS;
  localparam integer HDR_LAST_I = HDR_BEATS - 1;
  localparam integer HDR_W = $clog2(HDR_BEATS + 1);
  localparam integer ROW_ENTRY_BYTES = 4;
  localparam integer HDR_ROW_FIRST_I = 1;
  localparam integer HDR_ROW_LAST_I = HDR_ROW_FIRST_I + CIRC * ROW_ENTRY_BYTES / BEAT_BYTES - 1;
  localparam integer HDR_COL_FIRST_I = HDR_ROW_LAST_I + 1;
  localparam integer HDR_COL_LAST_I = HDR_COL_FIRST_I + CIRC / BEAT_BYTES - 1;
  localparam integer HDR_LAYOUT_I = HDR_COL_LAST_I + 1;
  localparam [HDR_W-1:0] HDR_SCALARS = {HDR_W{1'b0}};
  localparam [HDR_W-1:0] HDR_ROW_FIRST = HDR_ROW_FIRST_I[HDR_W-1:0];
  localparam [HDR_W-1:0] HDR_ROW_LAST = HDR_ROW_LAST_I[HDR_W-1:0];
  localparam [HDR_W-1:0] HDR_COL_FIRST = HDR_COL_FIRST_I[HDR_W-1:0];
  localparam [HDR_W-1:0] HDR_COL_LAST = HDR_COL_LAST_I[HDR_W-1:0];
  localparam [HDR_W-1:0] HDR_LAYOUT = HDR_LAYOUT_I[HDR_W-1:0];
  localparam [HDR_W-1:0] HDR_LAST = HDR_LAST_I[HDR_W-1:0];
  localparam [HDR_W-1:0] HDR_BEATS_ID = HDR_BEATS[HDR_W-1:0];
  localparam [ASK_W-1:0] HDR_LEN = HDR_BEATS[ASK_W-1:0];

  // frontend store base of a slot
  localparam integer FE_BASE_1_I = FE_WORDS;
  localparam integer FE_BASE_2_I = 2 * FE_WORDS;
  localparam integer FE_BASE_3_I = 3 * FE_WORDS;
  localparam [FE_STORE_AW-1:0] FE_BASE_1 = FE_BASE_1_I[FE_STORE_AW-1:0];
  localparam [FE_STORE_AW-1:0] FE_BASE_2 = FE_BASE_2_I[FE_STORE_AW-1:0];
  localparam [FE_STORE_AW-1:0] FE_BASE_3 = FE_BASE_3_I[FE_STORE_AW-1:0];

  // Phase store address of a word. With a power-of-two slot this is a
  // concatenation. The packed 576-word slot of the wide-field build has two
  // bits set, so the product is a shift and one add.
  function [PH_STORE_AW-1:0] ph_addr(input [`KL_SLOT_W-1:0] slot, input [`KL_PHASE_W-1:0] phase,
                                     input [PH_AW-1:0] word);
    reg [PH_STORE_AW-1:0] slot_phase;
    reg [PH_STORE_AW-1:0] word_wide;
    begin
      slot_phase = {{(PH_STORE_AW - `KL_SLOT_W - `KL_PHASE_W) {1'b0}}, slot, phase};
      word_wide  = {{(PH_STORE_AW - PH_AW) {1'b0}}, word};
      if (PH_SLOT_POW2 != 0) ph_addr = (slot_phase << PH_AW) | word_wide;
      else ph_addr = slot_phase * PH_SLOT_STRIDE + word_wide;
    end
  endfunction

  function [FE_STORE_AW-1:0] fe_base(input [`KL_SLOT_W-1:0] slot);
    case (slot)
      2'd0: fe_base = {FE_STORE_AW{1'b0}};
      2'd1: fe_base = FE_BASE_1;
      2'd2: fe_base = FE_BASE_2;
      default: fe_base = FE_BASE_3;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Load job

  reg [1:0] state_reg;
  reg [`KL_TAG_W-1:0] tag_reg;
  reg [`KL_RING_W-1:0] ring_reg;
  reg [`KL_SLOT_W-1:0] slot_reg;
  reg abort_reg;
  reg error_reg;
  reg refuse_reg;
  reg [`KL_STATUS_W-1:0] status_reg;

  reg [HDR_W-1:0] header_count_reg;
  reg header_valid_reg;
  reg [HDR_W-1:0] header_index_reg;
  reg [`KL_AXI_DW-1:0] header_data_reg;

  reg half_reg;
  reg [`KL_AXI_DW-1:0] low_beat_reg;
  reg [`KL_PHASE_W-1:0] load_phase_reg;
  reg [PH_AW-1:0] load_word_reg;
  reg load_fe_reg;
  reg [FE_STORE_AW-1:0] load_fe_addr_reg;

  // header fields of the image being loaded, as full bytes for the range checks
  reg [7:0] image_m_reg;
  reg image_scheduled_reg;
  reg [7:0] image_z_reg;
  reg [7:0] image_mb_reg;
  reg [7:0] image_nb_reg;
  reg [7:0] image_c_reg;
  reg [`KL_COL_W:0] info_cols_reg;

  // slot records
  reg [SLOTS-1:0] valid_reg;
  reg [SLOTS-1:0] busy_reg;
  reg [SLOTS-1:0] layered_reg;
  reg [`KL_GEN_W-1:0] gen_reg[0:SLOTS-1];
  wire [`KL_GF_M_W-1:0] gf_m_slot[0:SLOTS-1];
  wire [`KL_Z_W-1:0] z_slot[0:SLOTS-1];
  wire [`KL_MB_W-1:0] mb_slot[0:SLOTS-1];
  wire [`KL_NB_W-1:0] nb_slot[0:SLOTS-1];
  wire [`KL_CIRC_W-1:0] ncirc_slot[0:SLOTS-1];
  wire [`KL_CRC_TYPE_W-1:0] crc_slot[0:SLOTS-1];
  wire [`KL_NB_MAX-1:0] punct_slot[0:SLOTS-1];
  wire [`KL_CH_W-1:0] erase_slot[0:SLOTS-1];
  wire [`KL_CH_W-1:0] zero_slot[0:SLOTS-1];
  wire [`KL_PHASES*8-1:0] phase_start_slot[0:SLOTS-1];

  wire [7:0] col_order[0:ORDER_SPAN-1];
  wire [ROW_FIELD_W-1:0] check_row_fields;
  wire [ROW_FIELD_W-1:0] check_circ_fields;
  wire [`KL_COL_W-1:0] check_col;

  wire job_accept = s_job_valid && s_job_ready;
  wire done_accept = m_done_valid && m_done_ready;
  wire rreq_accept = m_prof_rreq_valid && m_prof_rreq_ready;
  wire beat_accept = m_prof_rdata_valid && m_prof_rdata_ready;
  wire in_header = (header_count_reg < HDR_BEATS_ID);
  wire header_beat = beat_accept && in_header;
  wire table_beat = beat_accept && !in_header;
  wire drop = error_reg || abort_reg || refuse_reg;

  wire check_done;
  wire load_pop;
  wire [CREDIT_W-1:0] load_count;

  // image requests
  reg rreq_valid_reg;
  reg [`KL_ADDR_W-1:0] read_addr_reg;
  reg [ASK_W-1:0] rreq_beats_reg;
  reg [`KL_LEN_W-1:0] unasked_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg [DUE_W-1:0] due_reg;

  // After an error, an abort or a refusal no further request is issued, and
  // the load ends once the beats already asked for have arrived.
  wire read_end = (due_reg == {DUE_W{1'b0}}) && ((unasked_reg == {`KL_LEN_W{1'b0}}) || drop);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: if (job_accept) state_reg <= ST_DATA;
        ST_DATA: if (read_end) state_reg <= ST_FINISH;
        ST_FINISH: begin
          if ((check_done || in_header) && load_count == {CREDIT_W{1'b0}} && !half_reg)
            state_reg <= ST_DONE;
        end
        default: if (done_accept) state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (job_accept) begin
      tag_reg  <= s_job_tag;
      ring_reg <= s_job_ring;
      slot_reg <= s_job_slot;
    end
  end

  // The header comes first and needs no room, because its beats are taken
  // into registers. Each later request is charged its words at issue.
  wire ask_header = (unasked_reg == IMAGE_BEATS);
  wire [ASK_W-1:0] ask_beats = ask_header ? HDR_LEN :
      (unasked_reg < CHUNK_LEN) ? unasked_reg[ASK_W-1:0] : CHUNK_LEN[ASK_W-1:0];
  wire [CREDIT_W-1:0] ask_words = ask_header ? {CREDIT_W{1'b0}} :
      {{(CREDIT_W - ASK_W + 1) {1'b0}}, ask_beats[ASK_W-1:1]};
  wire ask = (state_reg == ST_DATA) && !drop && !rreq_valid_reg &&
      (unasked_reg != {`KL_LEN_W{1'b0}}) && (credit_reg >= ask_words);

  always @(posedge clk) begin
    if (!rst_n) rreq_valid_reg <= 1'b0;
    else if (ask) rreq_valid_reg <= 1'b1;
    else if (m_prof_rreq_ready) rreq_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (ask) rreq_beats_reg <= ask_beats;
  end

  always @(posedge clk) begin
    if (job_accept) begin
      read_addr_reg <= s_job_src;
      unasked_reg   <= IMAGE_BEATS;
    end else if (rreq_accept) begin
      read_addr_reg <= read_addr_reg +
          {{(`KL_ADDR_W - ASK_W - BEAT_SHIFT) {1'b0}}, rreq_beats_reg, {BEAT_SHIFT{1'b0}}};
      unasked_reg   <= unasked_reg - {{(`KL_LEN_W - ASK_W) {1'b0}}, rreq_beats_reg};
    end
  end

  // beats asked for and not yet arrived
  always @(posedge clk) begin
    if (!rst_n) due_reg <= {DUE_W{1'b0}};
    else if (ask)
      due_reg <= due_reg + {{(DUE_W - ASK_W) {1'b0}}, ask_beats} -
          {{(DUE_W - 1) {1'b0}}, beat_accept};
    else if (beat_accept) due_reg <= due_reg - 1'b1;
  end

  // Credit is the buffer room not yet promised to a request. A word gives its
  // place back when it leaves for a store, or when it is dropped.
  wire word_dropped = table_beat && half_reg && drop;
  wire [CREDIT_W-1:0] credit_back = {{(CREDIT_W - 1) {1'b0}}, load_pop} +
      {{(CREDIT_W - 1) {1'b0}}, word_dropped};

  always @(posedge clk) begin
    if (!rst_n) credit_reg <= CREDIT_FULL;
    else if (ask) credit_reg <= credit_reg - ask_words + credit_back;
    else credit_reg <= credit_reg + credit_back;
  end

  // outcome flags
  wire refuse_set;

  always @(posedge clk) begin
    if (!rst_n || job_accept) begin
      abort_reg  <= 1'b0;
      error_reg  <= 1'b0;
      refuse_reg <= 1'b0;
    end else begin
      if (state_reg != ST_IDLE && abort_ring[ring_reg]) abort_reg <= 1'b1;
      if (beat_accept && m_prof_rdata_err) error_reg <= 1'b1;
      if (refuse_set) refuse_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_FINISH) begin
      if (abort_reg) status_reg <= `KL_ST_ABORTED;
      else if (error_reg) status_reg <= `KL_ST_DMA_READ_ERR;
      else if (refuse_reg) status_reg <= `KL_ST_PROFILE_REFUSED;
      else status_reg <= `KL_ST_OK;
    end
  end

  // slot state. An abort that comes while the done waits still leaves the
  // slot invalid, because the completion will then say ABORTED.
  wire load_ok = (status_reg == `KL_ST_OK) && !abort_reg && !abort_ring[ring_reg];

  integer slot_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {SLOTS{1'b0}};
      busy_reg  <= {SLOTS{1'b0}};
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        gen_reg[slot_index] <= {`KL_GEN_W{1'b0}};
      end
    end else if (job_accept) begin
      valid_reg[s_job_slot] <= 1'b0;
      busy_reg[s_job_slot]  <= 1'b1;
    end else if (done_accept) begin
      valid_reg[slot_reg] <= load_ok;
      busy_reg[slot_reg]  <= 1'b0;
      if (load_ok) gen_reg[slot_reg] <= gen_reg[slot_reg] + 1'b1;
    end
  end

  // header beats, registered before they are checked and stored
  always @(posedge clk) begin
    if (!rst_n || job_accept) begin
      header_count_reg <= {HDR_W{1'b0}};
      header_valid_reg <= 1'b0;
    end else begin
      header_valid_reg <= header_beat;
      if (header_beat) header_count_reg <= header_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (header_beat) begin
      header_index_reg <= header_count_reg;
      header_data_reg  <= m_prof_rdata;
    end
  end

  // header bytes
  wire [7:0] header_byte[0:BEAT_BYTES-1];

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < BEAT_BYTES; byte_index = byte_index + 1) begin : g_byte
      assign header_byte[byte_index] = header_data_reg[byte_index*8+:8];
    end
  endgenerate

  // scalar rules
  wire [7:0] head_m = header_byte[2];
  wire [7:0] head_z = header_byte[3];
  wire [7:0] head_mb = header_byte[4];
  wire [7:0] head_nb = header_byte[5];
  wire [7:0] head_c = header_byte[6];
  wire [15:0] head_punct = {header_byte[15], header_byte[14]};
  wire [15:0] punct_allowed = ~(16'hFFFF << head_nb[4:0]);
  wire [9:0] head_c_wide = {4'd0, head_c[5:0]};
  wire [9:0] head_z_groups = {6'd0, head_z[7:4]};
  wire [9:0] head_edge_groups = head_c_wide * head_z_groups;
  wire lanes_aligned = (head_z & (LANES[7:0] - 8'd1)) == 8'd0;

  // a version 2 image has no schedule byte and is flooding
  wire version_scheduled = (header_byte[1] == `KL_PROF_VERSION);
  wire scalar_bad = (header_byte[0] != `KL_PROF_MAGIC)
      || (!version_scheduled && (header_byte[1] != `KL_PROF_VERSION_FLOODING))
      || (head_m < 8'd2) || (head_m > LAYOUT_GF_M_MAX)
      || (head_z < 8'd16) || (head_z > 8'd128) || (head_z[3:0] != 4'd0) || !lanes_aligned
      || (head_mb < 8'd2) || (head_mb > 8'd8)
      || (head_nb <= head_mb) || (head_nb > 8'd16)
      || (head_c < 8'd1) || (head_c > 8'd48) || (head_edge_groups > EDGE_GROUPS)
      || (header_byte[7] > 8'd2)
      || (header_byte[8] != 8'd1) || (header_byte[9] < header_byte[8])
      || (header_byte[10] < header_byte[9]) || (header_byte[11] < header_byte[10])
      || (header_byte[12] > 8'd63) || (header_byte[13] > 8'd63)
      || ((head_punct & ~punct_allowed) != 16'd0);

  wire scalar_beat = header_valid_reg && (header_index_reg == HDR_SCALARS);
  wire row_beat = header_valid_reg && (header_index_reg >= HDR_ROW_FIRST)
      && (header_index_reg <= HDR_ROW_LAST);
  wire col_beat = header_valid_reg && (header_index_reg >= HDR_COL_FIRST)
      && (header_index_reg <= HDR_COL_LAST);
  wire header_done = header_valid_reg && (header_index_reg == HDR_LAST);

  // table layout of the image, which must be the build's, and the schedule
  wire layout_beat = header_valid_reg && (header_index_reg == HDR_LAYOUT);
  wire layout_bad = (header_byte[0] != LAYOUT_MSG_W) || (header_byte[1] != LAYOUT_GF_M_MAX);
  wire schedule_bad = image_scheduled_reg && (header_byte[2] != `KL_SCHED_FLOODING)
      && (header_byte[2] != `KL_SCHED_LAYERED);

  always @(posedge clk) begin
    if (!rst_n) layered_reg <= {SLOTS{1'b0}};
    else if (layout_beat)
      layered_reg[slot_reg] <= image_scheduled_reg && (header_byte[2] == `KL_SCHED_LAYERED);
  end

  always @(posedge clk) begin
    if (scalar_beat) begin
      image_m_reg   <= head_m;
      image_scheduled_reg <= version_scheduled;
      image_z_reg   <= head_z;
      image_mb_reg  <= head_mb;
      image_nb_reg  <= head_nb;
      image_c_reg   <= head_c;
      info_cols_reg <= head_nb[`KL_COL_W:0] - head_mb[`KL_COL_W:0];
    end
  end

  // slot record fields, stored behind one gate per slot
  localparam integer RECORD_W = `KL_GF_M_W + `KL_Z_W + `KL_MB_W + `KL_NB_W + `KL_CIRC_W +
      `KL_CRC_TYPE_W + `KL_NB_MAX + 2 * `KL_CH_W + `KL_PHASES * 8;
  wire [RECORD_W-1:0] record_next = {
    head_m[`KL_GF_M_W-1:0],
    head_z[`KL_Z_W-1:0],
    head_mb[`KL_MB_W-1:0],
    head_nb[`KL_NB_W-1:0],
    head_c[`KL_CIRC_W-1:0],
    header_byte[7][`KL_CRC_TYPE_W-1:0],
    head_punct,
    header_byte[12][`KL_CH_W-1:0],
    header_byte[13][`KL_CH_W-1:0],
    header_byte[11],
    header_byte[10],
    header_byte[9],
    header_byte[8]
  };

  // row-order entries, four a beat, with their range rules
  wire [3:0] row_beat_number = header_index_reg[3:0] - 4'd1;
  wire [`KL_CIRC_W-1:0] row_beat_base = {row_beat_number, 2'b00};
  wire [8:0] label_limit = 9'd1 << image_m_reg[2:0];
  wire [3:0] entry_bad;
  wire [4*ROW_FIELD_W-1:0] beat_fields;

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_row_entry
      wire [7:0] entry_row = header_byte[4*lane];
      wire [7:0] entry_col = header_byte[4*lane+1];
      wire [7:0] entry_shift = header_byte[4*lane+2];
      wire [7:0] entry_label = header_byte[4*lane+3];
      wire [`KL_CIRC_W-1:0] entry_index = row_beat_base + lane;
      wire entry_used = {2'b00, entry_index} < image_c_reg;

      assign entry_bad[lane] = row_beat && entry_used && ((entry_row >= image_mb_reg)
          || (entry_col >= image_nb_reg) || (entry_shift >= image_z_reg)
          || (entry_label == 8'd0) || ({1'b0, entry_label} >= label_limit));

      assign beat_fields[lane*ROW_FIELD_W+:ROW_FIELD_W] = {
        entry_label[GF_M_MAX-1:0],
        entry_shift[`KL_SHIFT_W-1:0],
        entry_col[`KL_COL_W-1:0],
        entry_row[`KL_ROW_W-1:0]
      };
    end

    // column-order list, sixteen entries a beat
    for (lane = 0; lane < ORDER_SPAN; lane = lane + 1) begin : g_col_order
      localparam integer BEAT_I = HDR_COL_FIRST_I + lane / BEAT_BYTES;
      localparam [HDR_W-1:0] BEAT_ID = BEAT_I[HDR_W-1:0];

      if (lane < CIRC) begin : g_used
        reg [7:0] entry_reg;

        always @(posedge clk) begin
          if (col_beat && header_index_reg == BEAT_ID) entry_reg <= header_byte[lane%BEAT_BYTES];
        end

        assign col_order[lane] = entry_reg;
      end else begin : g_unused
        assign col_order[lane] = 8'd0;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // List checks and the list store

  wire check_bad;
  wire [`KL_CIRC_W-1:0] order_index;
  wire [`KL_CIRC_W-1:0] check_row_index;
  wire [`KL_CIRC_W-1:0] check_circ_index;
  wire [`KL_CIRC_W-1:0] check_col_index;
  wire row_flags_we;
  wire [`KL_CIRC_W-1:0] row_flags_index;
  wire row_first;
  wire row_last;
  wire col_we;
  wire [`KL_CIRC_W-1:0] col_write_index;
  wire [ROW_FIELD_W+`KL_CIRC_W-1:0] col_data;
  wire col_first;
  wire col_last;
  wire degree_we;
  wire [`KL_CIRC_W-1:0] degree_index;
  wire [`KL_DEG_W-1:0] row_degree;
  wire [`KL_VDEG_W-1:0] col_degree;
  wire link_we;
  wire [`KL_CIRC_W-1:0] link_index;
  wire [`KL_ROW_ENTRY_W-`KL_RE_OTHER_A_LSB-1:0] link_data;

  kl_profile_tbl_check #(
      .GF_M_MAX(GF_M_MAX)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (job_accept),
      .start          (header_done),
      .skip           (drop),
      .image_m        (image_m_reg[`KL_GF_M_W-1:0]),
      .image_mb       (image_mb_reg),
      .image_nb       (image_nb_reg),
      .image_c        (image_c_reg),
      .info_cols      (info_cols_reg),
      .order_index    (order_index),
      .order_entry    (col_order[order_index]),
      .row_index      (check_row_index),
      .row_fields     (check_row_fields),
      .circ_index     (check_circ_index),
      .circ_fields    (check_circ_fields),
      .col_index      (check_col_index),
      .col_column     (check_col),
      .row_flags_we   (row_flags_we),
      .row_flags_index(row_flags_index),
      .row_first      (row_first),
      .row_last       (row_last),
      .col_we         (col_we),
      .col_write_index(col_write_index),
      .col_data       (col_data),
      .col_first      (col_first),
      .col_last       (col_last),
      .degree_we      (degree_we),
      .degree_index   (degree_index),
      .row_degree     (row_degree),
      .col_degree     (col_degree),
      .link_we        (link_we),
      .link_index     (link_index),
      .link_data      (link_data),
      .bad            (check_bad),
      .done           (check_done)
  );

  assign refuse_set = (scalar_beat && scalar_bad) || (layout_beat && (layout_bad || schedule_bad))
      || (entry_bad != 4'd0) || check_bad;

  // list store

  kl_profile_tbl_lists #(
      .GF_M_MAX(GF_M_MAX)
  ) u_lists (
      .clk              (clk),
      .test_en          (test_en),
      .load_slot        (slot_reg),
      .fields_we        (row_beat),
      .fields_base      (row_beat_base),
      .fields_data      (beat_fields),
      .row_flags_we     (row_flags_we),
      .row_flags_index  (row_flags_index),
      .row_first        (row_first),
      .row_last         (row_last),
      .row_prev_last    (row_first),
      .col_we           (col_we),
      .col_index        (col_write_index),
      .col_data         (col_data),
      .col_first        (col_first),
      .col_last         (col_last),
      .col_prev_last    (col_first),
      .degree_we        (degree_we),
      .degree_index     (degree_index),
      .row_degree       (row_degree),
      .col_degree       (col_degree),
      .link_we          (link_we),
      .link_index       (link_index),
      .link_data        (link_data),
      .check_row_index  (check_row_index),
      .check_row_fields (check_row_fields),
      .check_circ_index (check_circ_index),
      .check_circ_fields(check_circ_fields),
      .check_col_index  (check_col_index),
      .check_col        (check_col),
      .a_slot           (list_a_slot),
      .a_index          (list_a_index),
      .a_row_entry      (list_a_row_entry),
      .a_col_entry      (list_a_col_entry),
      .b_slot           (list_b_slot),
      .b_index          (list_b_index),
      .b_row_entry      (list_b_row_entry)
  );

  // ---------------------------------------------------------------------------
  // Table words into the stores

  wire load_push = table_beat && half_reg && !drop;
  wire [STORE_AW-1:0] load_ph_addr = {
    {(STORE_AW - PH_STORE_AW) {1'b0}}, ph_addr(slot_reg, load_phase_reg, load_word_reg)
  };
  wire [STORE_AW-1:0] load_fe_addr = {{(STORE_AW - FE_STORE_AW) {1'b0}}, load_fe_addr_reg};
  wire [LOAD_W-1:0] load_entry = {
    load_fe_reg, load_fe_reg ? load_fe_addr : load_ph_addr, m_prof_rdata, low_beat_reg
  };

  always @(posedge clk) begin
    if (!rst_n || job_accept) begin
      half_reg <= 1'b0;
      load_phase_reg <= {`KL_PHASE_W{1'b0}};
      load_word_reg <= {PH_AW{1'b0}};
      load_fe_reg <= 1'b0;
    end else if (table_beat) begin
      half_reg <= !half_reg;
      if (half_reg && !load_fe_reg) begin
        if (load_word_reg == PH_LAST_WORD) begin
          load_word_reg  <= {PH_AW{1'b0}};
          load_phase_reg <= load_phase_reg + 1'b1;
          if (load_phase_reg == PHASE_LAST) load_fe_reg <= 1'b1;
        end else begin
          load_word_reg <= load_word_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (job_accept) load_fe_addr_reg <= fe_base(s_job_slot);
    else if (table_beat && half_reg && load_fe_reg) load_fe_addr_reg <= load_fe_addr_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (table_beat && !half_reg) low_beat_reg <= m_prof_rdata;
  end

  wire load_valid;
  wire [LOAD_W-1:0] load_data;

  kl_dma_read_buffer #(
      .WIDTH(LOAD_W),
      .DEPTH(LOAD_DEPTH),
      .PASS (0)
  ) u_load_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .test_en(test_en),
      .s_valid(load_push),
      .s_data (load_entry),
      .m_valid(load_valid),
      .m_ready(load_pop),
      .m_data (load_data),
      .count  (load_count)
  );

  wire head_fe = load_data[LOAD_W-1];
  wire [STORE_AW-1:0] head_addr = load_data[`KL_TBL_DW+:STORE_AW];
  wire [`KL_TBL_DW-1:0] head_data = load_data[`KL_TBL_DW-1:0];

  // broadcasts win the store port, and a blocked word waits in the buffer
  wire tl_rd_en;
  wire [PH_STORE_AW-1:0] tl_rd_addr;
  wire ft_rd_en;
  wire [FE_STORE_AW-1:0] ft_rd_addr;
  wire ph_write = load_valid && !head_fe && !tl_rd_en;
  wire fe_write = load_valid && head_fe && !ft_rd_en;
  assign load_pop = ph_write || fe_write;

  wire [`KL_TBL_DW-1:0] ph_rdata;
  wire [`KL_TBL_DW-1:0] fe_rdata;

  kl_ram_1p #(
      .WIDTH(`KL_TBL_DW),
      .DEPTH(PH_STORE_DEPTH)
  ) u_phase_store (
      .clk  (clk),
      .test_en(test_en),
      .en   (tl_rd_en || ph_write),
      .we   (ph_write),
      .addr (tl_rd_en ? tl_rd_addr : head_addr[PH_STORE_AW-1:0]),
      .wdata(head_data),
      .rdata(ph_rdata)
  );

  kl_ram_1p #(
      .WIDTH(`KL_TBL_DW),
      .DEPTH(FE_STORE_DEPTH)
  ) u_frontend_store (
      .clk  (clk),
      .test_en(test_en),
      .en   (ft_rd_en || fe_write),
      .we   (fe_write),
      .addr (ft_rd_en ? ft_rd_addr : head_addr[FE_STORE_AW-1:0]),
      .wdata(head_data),
      .rdata(fe_rdata)
  );

  // ---------------------------------------------------------------------------
  // Broadcasts

  wire tl_active;
  wire ft_active;
  wire tl_start = s_tl_req_valid && s_tl_req_ready;
  wire ft_start = s_ft_req_valid && s_ft_req_ready;

  assign s_tl_req_ready = !tl_active && !s_tl_cancel;
  assign s_ft_req_ready = !ft_active;

  // a set request broadcasts its words only, with their phase image indices
  wire [PH_AW-1:0] tl_first_word = s_tl_req_set ? TBL_VNA_BASE[PH_AW-1:0] : {PH_AW{1'b0}};

  kl_profile_tbl_bcast #(
      .AW   (PH_STORE_AW),
      .IDX_W(`KL_PH_IDX_W),
      .DW   (`KL_TBL_DW)
  ) u_phase_bcast (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (tl_start),
      .base_addr  (ph_addr(s_tl_req_slot, s_tl_req_phase, tl_first_word)),
      .first_index(s_tl_req_set ? VN_FIRST_INDEX : {`KL_PH_IDX_W{1'b0}}),
      .last_index (s_tl_req_set ? VN_LAST_INDEX : CN_LAST_INDEX),
      .cancel     (s_tl_cancel),
      .active     (tl_active),
      .rd_en      (tl_rd_en),
      .rd_addr    (tl_rd_addr),
      .rd_data    (ph_rdata),
      .word_valid (s_tl_word_valid),
      .word_index (s_tl_word_index),
      .word_data  (s_tl_word_data),
      .done       (s_tl_done)
  );

  kl_profile_tbl_bcast #(
      .AW   (FE_STORE_AW),
      .IDX_W(`KL_FE_IDX_W),
      .DW   (`KL_TBL_DW)
  ) u_frontend_bcast (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (ft_start),
      .base_addr  (fe_base(s_ft_req_slot)),
      .first_index({`KL_FE_IDX_W{1'b0}}),
      .last_index (FE_LAST_INDEX),
      .cancel     (1'b0),
      .active     (ft_active),
      .rd_en      (ft_rd_en),
      .rd_addr    (ft_rd_addr),
      .rd_data    (fe_rdata),
      .word_valid (s_ft_word_valid),
      .word_index (s_ft_word_index),
      .word_data  (s_ft_word_data),
      .done       (s_ft_done)
  );

  // ---------------------------------------------------------------------------
  // Outputs

  assign s_job_ready = (state_reg == ST_IDLE);
  assign m_done_valid = (state_reg == ST_DONE);
  assign m_done_tag = tag_reg;
  assign m_done_status = status_reg;

  assign m_prof_rreq_valid = rreq_valid_reg;
  assign m_prof_rreq_addr = read_addr_reg;
  assign m_prof_rreq_beats = {{(`KL_LEN_W - ASK_W) {1'b0}}, rreq_beats_reg};
  assign m_prof_rdata_ready = (state_reg == ST_DATA);

  assign prof_valid = valid_reg;
  assign prof_busy = busy_reg;
  assign prof_layered = layered_reg;

  genvar slot_id;
  generate
    for (slot_id = 0; slot_id < SLOTS; slot_id = slot_id + 1) begin : g_slot
      localparam [`KL_SLOT_W-1:0] SLOT_ID = slot_id;
      reg [RECORD_W-1:0] record_reg;
      wire record_clk;

      kl_clock_gate u_record_gate (
          .clk    (clk),
          .en     (scalar_beat && slot_reg == SLOT_ID),
          .test_en(test_en),
          .gclk   (record_clk)
      );

      always @(posedge record_clk) begin
        record_reg <= record_next;
      end

      assign {
        gf_m_slot[slot_id],
        z_slot[slot_id],
        mb_slot[slot_id],
        nb_slot[slot_id],
        ncirc_slot[slot_id],
        crc_slot[slot_id],
        punct_slot[slot_id],
        erase_slot[slot_id],
        zero_slot[slot_id],
        phase_start_slot[slot_id]
      } = record_reg;

      assign prof_gen[slot_id*`KL_GEN_W+:`KL_GEN_W] = gen_reg[slot_id];
      assign prof_gf_m[slot_id*`KL_GF_M_W+:`KL_GF_M_W] = gf_m_slot[slot_id];
      assign prof_z[slot_id*`KL_Z_W+:`KL_Z_W] = z_slot[slot_id];
      assign prof_mb[slot_id*`KL_MB_W+:`KL_MB_W] = mb_slot[slot_id];
      assign prof_nb[slot_id*`KL_NB_W+:`KL_NB_W] = nb_slot[slot_id];
      assign prof_ncirc[slot_id*`KL_CIRC_W+:`KL_CIRC_W] = ncirc_slot[slot_id];
      assign prof_crc[slot_id*`KL_CRC_TYPE_W+:`KL_CRC_TYPE_W] = crc_slot[slot_id];
      assign prof_punct[slot_id*`KL_NB_MAX+:`KL_NB_MAX] = punct_slot[slot_id];
      assign prof_erase_idx[slot_id*`KL_CH_W+:`KL_CH_W] = erase_slot[slot_id];
      assign prof_zero_idx[slot_id*`KL_CH_W+:`KL_CH_W] = zero_slot[slot_id];
      assign prof_phase_start[slot_id*`KL_PHASES*8+:`KL_PHASES*8] = phase_start_slot[slot_id];
    end
  endgenerate

  assign busy = (state_reg != ST_IDLE) || tl_active || ft_active ||
      (load_count != {CREDIT_W{1'b0}});

endmodule
