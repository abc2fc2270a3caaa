`include "kl_defs.vh"

// Phase tables of the decoder lanes, with one copy of the banks for every lane
// pair (kl_lane_tbl_pair). A phase image is split into a check-node set and a
// variable-node set, and each set has two banks with a tag (slot, generation,
// phase), read through the set's bank select from kl_iter_ctl. One set is
// loaded at a time: its words are broadcast one 256-bit word a cycle,
// registered here and again in every copy, and written into the idle bank of
// that set in all copies in the same cycle. A tag is valid only after a
// complete load and is dropped as soon as its profile slot is being rewritten.
module kl_lane_tbl #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // bank control from kl_iter_ctl, select at bit set, tags and loading at set * 2 + bank
    input  wire [              1:0] sel_bank,
    input  wire                     s_load_valid,
    output wire                     s_load_ready,
    input  wire                     s_load_set,
    input  wire                     s_load_bank,
    input  wire [   `KL_SLOT_W-1:0] s_load_slot,
    input  wire [    `KL_GEN_W-1:0] s_load_gen,
    input  wire [  `KL_PHASE_W-1:0] s_load_phase,
    input  wire                     s_load_cancel,
    output wire                     s_load_done,
    output wire [              3:0] tag_valid,
    output wire [ 4*`KL_SLOT_W-1:0] tag_slot,
    output wire [  4*`KL_GEN_W-1:0] tag_gen,
    output wire [4*`KL_PHASE_W-1:0] tag_phase,
    output wire [              3:0] loading,
    input  wire [    `KL_SLOTS-1:0] prof_busy,
    output wire                     load_pulse,

    // phase image broadcast from kl_profile_tbl
    output wire                    m_tl_req_valid,
    input  wire                    m_tl_req_ready,
    output wire [  `KL_SLOT_W-1:0] m_tl_req_slot,
    output wire [ `KL_PHASE_W-1:0] m_tl_req_phase,
    output wire                    m_tl_req_set,
    output wire                    m_tl_cancel,
    input  wire                    m_tl_word_valid,
    input  wire [`KL_PH_IDX_W-1:0] m_tl_word_index,
    input  wire [  `KL_TBL_DW-1:0] m_tl_word_data,
    input  wire                    m_tl_done,

    // check-node lookups, lane i on port i, selected check-node bank
    input  wire [LANES*(GF_M_MAX+MSG_W)-1:0] cn_mul_addr,
    output wire [           LANES*MSG_W-1:0] cn_mul_data,
    input  wire [         LANES*6*MSG_W-1:0] cn_conv_addr,
    output wire [         LANES*3*MSG_W-1:0] cn_conv_data,
    input  wire [LANES*(GF_M_MAX+MSG_W)-1:0] cn_inv_addr,
    output wire [           LANES*MSG_W-1:0] cn_inv_data,
    input  wire [        LANES*`KL_CH_W-1:0] cn_ch2msg_addr,
    output wire [           LANES*MSG_W-1:0] cn_ch2msg_data,

    // variable-node lookups, selected variable-node bank
    input  wire [LANES*(`KL_CH_W+MSG_W)-1:0] vn_a_addr,
    output wire [           LANES*MSG_W-1:0] vn_a_data,
    input  wire [         LANES*2*MSG_W-1:0] vn_b_addr,
    output wire [           LANES*MSG_W-1:0] vn_b_data,
    input  wire [         LANES*2*MSG_W-1:0] vn_dec_addr,
    output wire [        LANES*GF_M_MAX-1:0] vn_dec_data
);

  `include "kl_params.vh"

  localparam integer PAIRS = LANES / 2;
  localparam integer MUL_AW = GF_M_MAX + MSG_W;
  localparam integer VNA_AW = `KL_CH_W + MSG_W;
  localparam [`KL_PH_IDX_W-1:0] CN_END = TBL_CN_WORDS[`KL_PH_IDX_W-1:0];
  localparam [`KL_PH_IDX_W-1:0] IMAGE_END = PH_WORDS[`KL_PH_IDX_W-1:0];

  // load states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_REQ = 2'd1;
  localparam [1:0] ST_RECV = 2'd2;
  localparam [1:0] ST_FINISH = 2'd3;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg current_set_reg;
  reg current_bank_reg;
  reg [`KL_SLOT_W-1:0] current_slot_reg;
  reg [`KL_GEN_W-1:0] current_gen_reg;
  reg [`KL_PHASE_W-1:0] current_phase_reg;
  reg stale_reg;
  reg load_done_reg;

  reg [3:0] tag_valid_reg;
  reg [`KL_SLOT_W-1:0] tag_slot_reg[0:3];
  reg [`KL_GEN_W-1:0] tag_gen_reg[0:3];
  reg [`KL_PHASE_W-1:0] tag_phase_reg[0:3];

  reg word_valid_reg;
  reg [`KL_PH_IDX_W-1:0] word_index_reg;
  reg [`KL_TBL_DW-1:0] word_data_reg;

  wire load_accept = s_load_valid && s_load_ready;
  wire active = (state_reg == ST_REQ) || (state_reg == ST_RECV);
  wire cancel = s_load_cancel && (state_reg != ST_IDLE);

  // Only words of the requested set are taken, so a word of the other set
  // can never reach a bank that the lanes read.
  wire word_in_cn = (m_tl_word_index < CN_END);
  wire word_in_set = current_set_reg ? (!word_in_cn && m_tl_word_index < IMAGE_END) : word_in_cn;
  wire word_accept = m_tl_word_valid && word_in_set && (state_reg == ST_RECV) && !s_load_cancel;

  // A load finishes once the shared word register is empty. The copies write
  // their last word on the same edge that raises s_load_done and the tag.
  wire finish = (state_reg == ST_FINISH) && !word_valid_reg && !s_load_cancel;

  // load sequence
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:   if (s_load_valid) state_next = ST_REQ;
      ST_REQ:    if (m_tl_req_ready) state_next = ST_RECV;
      ST_RECV:   if (m_tl_done) state_next = ST_FINISH;
      ST_FINISH: if (!word_valid_reg) state_next = ST_IDLE;
      default:   state_next = ST_IDLE;
    endcase
    if (cancel) state_next = ST_IDLE;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      stale_reg <= 1'b0;
      load_done_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      load_done_reg <= finish;
      if (load_accept) stale_reg <= 1'b0;
      else if (state_reg != ST_IDLE && prof_busy[current_slot_reg]) stale_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load_accept) begin
      current_set_reg   <= s_load_set;
      current_bank_reg  <= s_load_bank;
      current_slot_reg  <= s_load_slot;
      current_gen_reg   <= s_load_gen;
      current_phase_reg <= s_load_phase;
    end
  end

  // bank tags, entry set * 2 + bank
  genvar tag;
  generate
    for (tag = 0; tag < 4; tag = tag + 1) begin : g_tag
      localparam [1:0] TAG_ID = tag;
      wire target = ({current_set_reg, current_bank_reg} == TAG_ID);
      wire accept_here = load_accept && ({s_load_set, s_load_bank} == TAG_ID);
      wire finish_here = finish && target;

      always @(posedge clk) begin
        if (!rst_n) begin
          tag_valid_reg[tag] <= 1'b0;
        end else if (accept_here) begin
          tag_valid_reg[tag] <= 1'b0;
        end else if (finish_here) begin
          tag_valid_reg[tag] <= !stale_reg && !prof_busy[current_slot_reg];
        end else if (prof_busy[tag_slot_reg[tag]]) begin
          tag_valid_reg[tag] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (finish_here) begin
          tag_slot_reg[tag]  <= current_slot_reg;
          tag_gen_reg[tag]   <= current_gen_reg;
          tag_phase_reg[tag] <= current_phase_reg;
        end
      end

      assign tag_slot[tag*`KL_SLOT_W+:`KL_SLOT_W] = tag_slot_reg[tag];
      assign tag_gen[tag*`KL_GEN_W+:`KL_GEN_W] = tag_gen_reg[tag];
      assign tag_phase[tag*`KL_PHASE_W+:`KL_PHASE_W] = tag_phase_reg[tag];
      assign loading[tag] = (state_reg != ST_IDLE) && target;
    end
  endgenerate

  // broadcast word register
  always @(posedge clk) begin
    if (!rst_n) word_valid_reg <= 1'b0;
    else word_valid_reg <= word_accept;
  end

  always @(posedge clk) begin
    if (word_accept) begin
      word_index_reg <= m_tl_word_index;
      word_data_reg  <= m_tl_word_data;
    end
  end

  // One copy of the banks per lane pair, each loaded with the same word in
  // the same cycle. A cancel also drops the word on its way to the copies.
  wire word_load = word_valid_reg && !s_load_cancel;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      // The copies are identical, so synthesis would merge them into one and
      // bring back the wide read trees that the copies exist to avoid.
      (* keep_hierarchy *)
      kl_lane_tbl_pair #(
          .LANES(LANES),
          .EDGES(EDGES),
          .MSG_W(MSG_W),
          .GF_M_MAX(GF_M_MAX)
      ) u_pair (
          .clk           (clk),
          .rst_n         (rst_n),
          .test_en       (test_en),
          .word_load     (word_load),
          .word_set      (current_set_reg),
          .word_bank     (current_bank_reg),
          .word_index    (word_index_reg),
          .word_data     (word_data_reg),
          .read_bank     (sel_bank),
          .cn_mul_addr   (cn_mul_addr[pair*2*MUL_AW+:2*MUL_AW]),
          .cn_mul_data   (cn_mul_data[pair*2*MSG_W+:2*MSG_W]),
          .cn_conv_addr  (cn_conv_addr[pair*12*MSG_W+:12*MSG_W]),
          .cn_conv_data  (cn_conv_data[pair*6*MSG_W+:6*MSG_W]),
          .cn_inv_addr   (cn_inv_addr[pair*2*MUL_AW+:2*MUL_AW]),
          .cn_inv_data   (cn_inv_data[pair*2*MSG_W+:2*MSG_W]),
          .cn_ch2msg_addr(cn_ch2msg_addr[pair*2*`KL_CH_W+:2*`KL_CH_W]),
          .cn_ch2msg_data(cn_ch2msg_data[pair*2*MSG_W+:2*MSG_W]),
          .vn_a_addr     (vn_a_addr[pair*2*VNA_AW+:2*VNA_AW]),
          .vn_a_data     (vn_a_data[pair*2*MSG_W+:2*MSG_W]),
          .vn_b_addr     (vn_b_addr[pair*4*MSG_W+:4*MSG_W]),
          .vn_b_data     (vn_b_data[pair*2*MSG_W+:2*MSG_W]),
          .vn_dec_addr   (vn_dec_addr[pair*4*MSG_W+:4*MSG_W]),
          .vn_dec_data   (vn_dec_data[pair*2*GF_M_MAX+:2*GF_M_MAX])
      );
    end
  endgenerate

  // outputs
  assign s_load_ready = (state_reg == ST_IDLE);
  assign s_load_done = load_done_reg;
  assign load_pulse = load_done_reg;
  assign tag_valid = tag_valid_reg;
  assign m_tl_req_valid = (state_reg == ST_REQ) && !s_load_cancel;
  assign m_tl_req_slot = current_slot_reg;
  assign m_tl_req_phase = current_phase_reg;
  assign m_tl_req_set = current_set_reg;
  assign m_tl_cancel = s_load_cancel && active;

endmodule
