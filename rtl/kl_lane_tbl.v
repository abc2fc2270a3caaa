`include "kl_defs.vh"

// Phase tables of the decoder lanes, one copy with two banks and a read port per
// lookup. A phase image is broadcast one 256-bit word a cycle into the idle bank
// while the lanes read the active bank through combinational ports. Each bank
// carries a tag (slot, generation, phase) that is valid only after a complete load
// and is dropped as soon as its profile slot is being rewritten.
module kl_lane_tbl #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // bank control from kl_iter_ctl
    input  wire                     sel_bank,
    input  wire                     load_valid,
    output wire                     load_ready,
    input  wire                     load_bank,
    input  wire [   `KL_SLOT_W-1:0] load_slot,
    input  wire [    `KL_GEN_W-1:0] load_gen,
    input  wire [  `KL_PHASE_W-1:0] load_phase,
    input  wire                     load_cancel,
    output wire                     load_done,
    output wire [              1:0] tag_valid,
    output wire [ 2*`KL_SLOT_W-1:0] tag_slot,
    output wire [  2*`KL_GEN_W-1:0] tag_gen,
    output wire [2*`KL_PHASE_W-1:0] tag_phase,
    output wire [              1:0] loading,
    input  wire [    `KL_SLOTS-1:0] prof_busy,
    output wire                     load_pulse,

    // phase image broadcast from kl_profile_tbl
    output wire                    tl_req_valid,
    input  wire                    tl_req_ready,
    output wire [  `KL_SLOT_W-1:0] tl_req_slot,
    output wire [ `KL_PHASE_W-1:0] tl_req_phase,
    output wire                    tl_cancel,
    input  wire                    tl_word_valid,
    input  wire [`KL_PH_IDX_W-1:0] tl_word_index,
    input  wire [  `KL_TBL_DW-1:0] tl_word_data,
    input  wire                    tl_done,

    // check-node lookups, lane i on port i, active bank
    input  wire [LANES*(`KL_LABEL_W+MSG_W)-1:0] cn_mul_addr,
    output wire [              LANES*MSG_W-1:0] cn_mul_data,
    input  wire [            LANES*6*MSG_W-1:0] cn_conv_addr,
    output wire [            LANES*3*MSG_W-1:0] cn_conv_data,
    input  wire [LANES*(`KL_LABEL_W+MSG_W)-1:0] cn_inv_addr,
    output wire [              LANES*MSG_W-1:0] cn_inv_data,
    input  wire [           LANES*`KL_CH_W-1:0] cn_ch2msg_addr,
    output wire [              LANES*MSG_W-1:0] cn_ch2msg_data,

    // variable-node lookups
    input  wire [LANES*(`KL_CH_W+MSG_W)-1:0] vn_a_addr,
    output wire [           LANES*MSG_W-1:0] vn_a_data,
    input  wire [         LANES*2*MSG_W-1:0] vn_b_addr,
    output wire [           LANES*MSG_W-1:0] vn_b_data,
    input  wire [         LANES*2*MSG_W-1:0] vn_dec_addr,
    output wire [       LANES*`KL_SYM_W-1:0] vn_dec_data
);

  `include "kl_params.vh"

  // word address widths of each table, as the flop table computes them
  localparam integer MUL_WORD_W = (TBL_MUL_WORDS > 1) ? $clog2(TBL_MUL_WORDS) : 1;
  localparam integer CONV_WORD_W = (TBL_CONV_WORDS > 1) ? $clog2(TBL_CONV_WORDS) : 1;
  localparam integer INV_WORD_W = (TBL_INV_WORDS > 1) ? $clog2(TBL_INV_WORDS) : 1;
  localparam integer CH2MSG_WORD_W = (TBL_CH2MSG_WORDS > 1) ? $clog2(TBL_CH2MSG_WORDS) : 1;
  localparam integer VNA_WORD_W = (TBL_VNA_WORDS > 1) ? $clog2(TBL_VNA_WORDS) : 1;
  localparam integer VNB_WORD_W = (TBL_VNB_WORDS > 1) ? $clog2(TBL_VNB_WORDS) : 1;
  localparam integer DEC_WORD_W = (TBL_DEC_WORDS > 1) ? $clog2(TBL_DEC_WORDS) : 1;

  // load states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_REQ = 2'd1;
  localparam [1:0] ST_RECV = 2'd2;
  localparam [1:0] ST_FINISH = 2'd3;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg current_bank_reg;
  reg [`KL_SLOT_W-1:0] current_slot_reg;
  reg [`KL_GEN_W-1:0] current_gen_reg;
  reg [`KL_PHASE_W-1:0] current_phase_reg;
  reg stale_reg;
  reg load_done_reg;

  reg [1:0] tag_valid_reg;
  reg [`KL_SLOT_W-1:0] tag_slot_reg[0:1];
  reg [`KL_GEN_W-1:0] tag_gen_reg[0:1];
  reg [`KL_PHASE_W-1:0] tag_phase_reg[0:1];

  reg word_valid_reg;
  reg [`KL_PH_IDX_W-1:0] word_index_reg;
  reg [`KL_TBL_DW-1:0] word_data_reg;

  wire load_accept = load_valid && load_ready;
  wire active = (state_reg == ST_REQ) || (state_reg == ST_RECV);
  wire cancel = load_cancel && (state_reg != ST_IDLE);
  wire word_accept = tl_word_valid && (state_reg == ST_RECV) && !load_cancel;

  // load sequence
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:   if (load_valid) state_next = ST_REQ;
      ST_REQ:    if (tl_req_ready) state_next = ST_RECV;
      ST_RECV:   if (tl_done) state_next = ST_FINISH;
      ST_FINISH: state_next = ST_IDLE;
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
      load_done_reg <= (state_reg == ST_FINISH) && !load_cancel;
      if (load_accept) stale_reg <= 1'b0;
      else if (state_reg != ST_IDLE && prof_busy[current_slot_reg]) stale_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load_accept) begin
      current_bank_reg  <= load_bank;
      current_slot_reg  <= load_slot;
      current_gen_reg   <= load_gen;
      current_phase_reg <= load_phase;
    end
  end

  // bank tags
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_tag
      wire finish_here = (state_reg == ST_FINISH) && !load_cancel && (current_bank_reg == bank);

      always @(posedge clk) begin
        if (!rst_n) begin
          tag_valid_reg[bank] <= 1'b0;
        end else if (load_accept && load_bank == bank) begin
          tag_valid_reg[bank] <= 1'b0;
        end else if (finish_here) begin
          tag_valid_reg[bank] <= !stale_reg && !prof_busy[current_slot_reg];
        end else if (prof_busy[tag_slot_reg[bank]]) begin
          tag_valid_reg[bank] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (finish_here) begin
          tag_slot_reg[bank]  <= current_slot_reg;
          tag_gen_reg[bank]   <= current_gen_reg;
          tag_phase_reg[bank] <= current_phase_reg;
        end
      end

      assign tag_slot[bank*`KL_SLOT_W+:`KL_SLOT_W] = tag_slot_reg[bank];
      assign tag_gen[bank*`KL_GEN_W+:`KL_GEN_W] = tag_gen_reg[bank];
      assign tag_phase[bank*`KL_PHASE_W+:`KL_PHASE_W] = tag_phase_reg[bank];
      assign loading[bank] = (state_reg != ST_IDLE) && (current_bank_reg == bank);
    end
  endgenerate

  // broadcast word register
  always @(posedge clk) begin
    if (!rst_n) word_valid_reg <= 1'b0;
    else word_valid_reg <= word_accept;
  end

  always @(posedge clk) begin
    if (word_accept) begin
      word_index_reg <= tl_word_index;
      word_data_reg  <= tl_word_data;
    end
  end

  // table selected by the word index
  localparam integer IDX_W = `KL_PH_IDX_W;
  localparam [IDX_W-1:0] MUL_BASE = TBL_MUL_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] CONV_BASE = TBL_CONV_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] INV_BASE = TBL_INV_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] CH2MSG_BASE = TBL_CH2MSG_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] VNA_BASE = TBL_VNA_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] VNB_BASE = TBL_VNB_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] DEC_BASE = TBL_DEC_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] IMAGE_END = PH_WORDS[IDX_W-1:0];

  wire [MUL_WORD_W-1:0] mul_word = word_index_reg[MUL_WORD_W-1:0] - MUL_BASE[MUL_WORD_W-1:0];
  wire [CONV_WORD_W-1:0] conv_word = word_index_reg[CONV_WORD_W-1:0] - CONV_BASE[CONV_WORD_W-1:0];
  wire [INV_WORD_W-1:0] inv_word = word_index_reg[INV_WORD_W-1:0] - INV_BASE[INV_WORD_W-1:0];
  wire [CH2MSG_WORD_W-1:0] ch2msg_word = word_index_reg[CH2MSG_WORD_W-1:0]
      - CH2MSG_BASE[CH2MSG_WORD_W-1:0];
  wire [VNA_WORD_W-1:0] vna_word = word_index_reg[VNA_WORD_W-1:0] - VNA_BASE[VNA_WORD_W-1:0];
  wire [VNB_WORD_W-1:0] vnb_word = word_index_reg[VNB_WORD_W-1:0] - VNB_BASE[VNB_WORD_W-1:0];
  wire [DEC_WORD_W-1:0] dec_word = word_index_reg[DEC_WORD_W-1:0] - DEC_BASE[DEC_WORD_W-1:0];

  wire mul_load = word_valid_reg && word_index_reg < CONV_BASE;
  wire conv_load = word_valid_reg && word_index_reg >= CONV_BASE && word_index_reg < INV_BASE;
  wire inv_load = word_valid_reg && word_index_reg >= INV_BASE && word_index_reg < CH2MSG_BASE;
  wire ch2msg_load = word_valid_reg && word_index_reg >= CH2MSG_BASE && word_index_reg < VNA_BASE;
  wire vna_load = word_valid_reg && word_index_reg >= VNA_BASE && word_index_reg < VNB_BASE;
  wire vnb_load = word_valid_reg && word_index_reg >= VNB_BASE && word_index_reg < DEC_BASE;
  wire dec_load = word_valid_reg && word_index_reg >= DEC_BASE && word_index_reg < IMAGE_END;

  // One table of each kind, shared by all lanes. Every lane loads the same
  // broadcast, so one set of stored bits and clock gates feeds all read trees.
  kl_flop_table #(
      .ENTRY_W   (MSG_W),
      .ENTRIES   (LABEL_N * MSG_N),
      .READ_PORTS(LANES)
  ) u_mul (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (mul_load),
      .load_bank(current_bank_reg),
      .load_word(mul_word),
      .load_data(word_data_reg),
      .read_bank(sel_bank),
      .rd_addr  (cn_mul_addr),
      .rd_data  (cn_mul_data)
  );

  kl_flop_table #(
      .ENTRY_W   (MSG_W),
      .ENTRIES   (MSG_N * MSG_N),
      .READ_PORTS(3 * LANES)
  ) u_conv (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (conv_load),
      .load_bank(current_bank_reg),
      .load_word(conv_word),
      .load_data(word_data_reg),
      .read_bank(sel_bank),
      .rd_addr  (cn_conv_addr),
      .rd_data  (cn_conv_data)
  );

  kl_flop_table #(
      .ENTRY_W   (MSG_W),
      .ENTRIES   (LABEL_N * MSG_N),
      .READ_PORTS(LANES)
  ) u_inv (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (inv_load),
      .load_bank(current_bank_reg),
      .load_word(inv_word),
      .load_data(word_data_reg),
      .read_bank(sel_bank),
      .rd_addr  (cn_inv_addr),
      .rd_data  (cn_inv_data)
  );

  kl_flop_table #(
      .ENTRY_W   (MSG_W),
      .ENTRIES   (CH_N),
      .READ_PORTS(LANES)
  ) u_ch2msg (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (ch2msg_load),
      .load_bank(current_bank_reg),
      .load_word(ch2msg_word),
      .load_data(word_data_reg),
      .read_bank(sel_bank),
      .rd_addr  (cn_ch2msg_addr),
      .rd_data  (cn_ch2msg_data)
  );

  kl_flop_table #(
      .ENTRY_W   (MSG_W),
      .ENTRIES   (CH_N * MSG_N),
      .READ_PORTS(LANES)
  ) u_vn_a (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (vna_load),
      .load_bank(current_bank_reg),
      .load_word(vna_word),
      .load_data(word_data_reg),
      .read_bank(sel_bank),
      .rd_addr  (vn_a_addr),
      .rd_data  (vn_a_data)
  );

  kl_flop_table #(
      .ENTRY_W   (MSG_W),
      .ENTRIES   (MSG_N * MSG_N),
      .READ_PORTS(LANES)
  ) u_vn_b (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (vnb_load),
      .load_bank(current_bank_reg),
      .load_word(vnb_word),
      .load_data(word_data_reg),
      .read_bank(sel_bank),
      .rd_addr  (vn_b_addr),
      .rd_data  (vn_b_data)
  );

  kl_flop_table #(
      .ENTRY_W   (`KL_SYM_W),
      .ENTRIES   (MSG_N * MSG_N),
      .READ_PORTS(LANES)
  ) u_vn_dec (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (dec_load),
      .load_bank(current_bank_reg),
      .load_word(dec_word),
      .load_data(word_data_reg),
      .read_bank(sel_bank),
      .rd_addr  (vn_dec_addr),
      .rd_data  (vn_dec_data)
  );

  // outputs
  assign load_ready = (state_reg == ST_IDLE);
  assign load_done = load_done_reg;
  assign load_pulse = load_done_reg;
  assign tag_valid = tag_valid_reg;
  assign tl_req_valid = (state_reg == ST_REQ) && !load_cancel;
  assign tl_req_slot = current_slot_reg;
  assign tl_req_phase = current_phase_reg;
  assign tl_cancel = load_cancel && active;

endmodule
