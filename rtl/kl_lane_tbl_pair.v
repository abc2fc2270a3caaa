`include "kl_defs.vh"

// One copy of the table banks, two of the check-node set and two of the
// variable-node set, serving the lookups of two neighbouring lanes. The
// broadcast word from kl_lane_tbl is registered here once more behind a gate
// of its own, one cycle after the shared word register, and then written into
// the table that its index selects, within the set being loaded. Lane 0 of the
// pair is on the low ports of every bus.
module kl_lane_tbl_pair #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // broadcast word from kl_lane_tbl
    input wire                    word_load,
    input wire                    word_set,
    input wire                    word_bank,
    input wire [`KL_PH_IDX_W-1:0] word_index,
    input wire [  `KL_TBL_DW-1:0] word_data,
    input wire [             1:0] read_bank,

    // check-node lookups of the two lanes
    input  wire [2*(GF_M_MAX+MSG_W)-1:0] cn_mul_addr,
    output wire [           2*MSG_W-1:0] cn_mul_data,
    input  wire [          12*MSG_W-1:0] cn_conv_addr,
    output wire [           6*MSG_W-1:0] cn_conv_data,
    input  wire [2*(GF_M_MAX+MSG_W)-1:0] cn_inv_addr,
    output wire [           2*MSG_W-1:0] cn_inv_data,
    input  wire [        2*`KL_CH_W-1:0] cn_ch2msg_addr,
    output wire [           2*MSG_W-1:0] cn_ch2msg_data,

    // variable-node lookups of the two lanes
    input  wire [2*(`KL_CH_W+MSG_W)-1:0] vn_a_addr,
    output wire [           2*MSG_W-1:0] vn_a_data,
    input  wire [           4*MSG_W-1:0] vn_b_addr,
    output wire [           2*MSG_W-1:0] vn_b_data,
    input  wire [           4*MSG_W-1:0] vn_dec_addr,
    output wire [        2*GF_M_MAX-1:0] vn_dec_data
);

  `include "kl_params.vh"

  // Word address widths of each table, as the flop table computes them. These
  // stay plain expressions, because line coverage counts a function's body.
  localparam integer MUL_WORD_W = (TBL_MUL_WORDS > 1) ? $clog2(TBL_MUL_WORDS) : 1;
  localparam integer CONV_WORD_W = (TBL_CONV_WORDS > 1) ? $clog2(TBL_CONV_WORDS) : 1;
  localparam integer INV_WORD_W = (TBL_INV_WORDS > 1) ? $clog2(TBL_INV_WORDS) : 1;
  localparam integer CH2MSG_WORD_W = (TBL_CH2MSG_WORDS > 1) ? $clog2(TBL_CH2MSG_WORDS) : 1;
  localparam integer VNA_WORD_W = (TBL_VNA_WORDS > 1) ? $clog2(TBL_VNA_WORDS) : 1;
  localparam integer VNB_WORD_W = (TBL_VNB_WORDS > 1) ? $clog2(TBL_VNB_WORDS) : 1;
  localparam integer DEC_WORD_W = (TBL_DEC_WORDS > 1) ? $clog2(TBL_DEC_WORDS) : 1;

  localparam integer IDX_W = `KL_PH_IDX_W;

  // word register of this copy
  reg stage_valid_reg;
  reg stage_set_reg;
  reg stage_bank_reg;
  reg [IDX_W-1:0] stage_index_reg;
  reg [`KL_TBL_DW-1:0] stage_data_reg;
  wire stage_clk;

  kl_clock_gate u_stage_gate (
      .clk    (clk),
      .en     (word_load),
      .test_en(test_en),
      .gclk   (stage_clk)
  );

  always @(posedge clk) begin
    if (!rst_n) stage_valid_reg <= 1'b0;
    else stage_valid_reg <= word_load;
  end

  // The set and bank bits stay on the ungated clock, so the proofs of the
  // bank rule hold whatever model of the clock gate they read.
  always @(posedge clk) begin
    if (word_load) begin
      stage_set_reg  <= word_set;
      stage_bank_reg <= word_bank;
    end
  end

  always @(posedge stage_clk) begin
    stage_index_reg <= word_index;
    stage_data_reg  <= word_data;
  end

  // table selected by the word index
  localparam [IDX_W-1:0] MUL_BASE = TBL_MUL_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] CONV_BASE = TBL_CONV_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] INV_BASE = TBL_INV_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] CH2MSG_BASE = TBL_CH2MSG_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] VNA_BASE = TBL_VNA_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] VNB_BASE = TBL_VNB_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] DEC_BASE = TBL_DEC_BASE[IDX_W-1:0];
  localparam [IDX_W-1:0] IMAGE_END = PH_WORDS[IDX_W-1:0];

  wire [MUL_WORD_W-1:0] mul_word = stage_index_reg[MUL_WORD_W-1:0] - MUL_BASE[MUL_WORD_W-1:0];
  wire [CONV_WORD_W-1:0] conv_word = stage_index_reg[CONV_WORD_W-1:0] - CONV_BASE[CONV_WORD_W-1:0];
  wire [INV_WORD_W-1:0] inv_word = stage_index_reg[INV_WORD_W-1:0] - INV_BASE[INV_WORD_W-1:0];
  wire [CH2MSG_WORD_W-1:0] ch2msg_word = stage_index_reg[CH2MSG_WORD_W-1:0]
      - CH2MSG_BASE[CH2MSG_WORD_W-1:0];
  wire [VNA_WORD_W-1:0] vna_word = stage_index_reg[VNA_WORD_W-1:0] - VNA_BASE[VNA_WORD_W-1:0];
  wire [VNB_WORD_W-1:0] vnb_word = stage_index_reg[VNB_WORD_W-1:0] - VNB_BASE[VNB_WORD_W-1:0];
  wire [DEC_WORD_W-1:0] dec_word = stage_index_reg[DEC_WORD_W-1:0] - DEC_BASE[DEC_WORD_W-1:0];

  // A table takes a word only while its own set loads.
  wire cn_write = stage_valid_reg && !stage_set_reg;
  wire vn_write = stage_valid_reg && stage_set_reg;
  wire mul_load = cn_write && stage_index_reg < CONV_BASE;
  wire conv_load = cn_write && stage_index_reg >= CONV_BASE && stage_index_reg < INV_BASE;
  wire inv_load = cn_write && stage_index_reg >= INV_BASE && stage_index_reg < CH2MSG_BASE;
  wire ch2msg_load = cn_write && stage_index_reg >= CH2MSG_BASE && stage_index_reg < VNA_BASE;
  wire vna_load = vn_write && stage_index_reg >= VNA_BASE && stage_index_reg < VNB_BASE;
  wire vnb_load = vn_write && stage_index_reg >= VNB_BASE && stage_index_reg < DEC_BASE;
  wire dec_load = vn_write && stage_index_reg >= DEC_BASE && stage_index_reg < IMAGE_END;

  // bank selects, bit 0 check-node set and bit 1 variable-node set
  wire cn_read_bank = read_bank[0];
  wire vn_read_bank = read_bank[1];

  // check-node set
  kl_flop_table #(
      .ENTRY_W   (MSG_W),
      .ENTRIES   (LABEL_ROWS * MSG_N),
      .READ_PORTS(2)
  ) u_mul (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (mul_load),
      .load_bank(stage_bank_reg),
      .load_word(mul_word),
      .load_data(stage_data_reg),
      .read_bank(cn_read_bank),
      .rd_addr  (cn_mul_addr),
      .rd_data  (cn_mul_data)
  );

  kl_flop_table #(
      .ENTRY_W   (MSG_W),
      .ENTRIES   (MSG_N * MSG_N),
      .READ_PORTS(6)
  ) u_conv (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (conv_load),
      .load_bank(stage_bank_reg),
      .load_word(conv_word),
      .load_data(stage_data_reg),
      .read_bank(cn_read_bank),
      .rd_addr  (cn_conv_addr),
      .rd_data  (cn_conv_data)
  );

  kl_flop_table #(
      .ENTRY_W   (MSG_W),
      .ENTRIES   (LABEL_ROWS * MSG_N),
      .READ_PORTS(2)
  ) u_inv (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (inv_load),
      .load_bank(stage_bank_reg),
      .load_word(inv_word),
      .load_data(stage_data_reg),
      .read_bank(cn_read_bank),
      .rd_addr  (cn_inv_addr),
      .rd_data  (cn_inv_data)
  );

  kl_flop_table #(
      .ENTRY_W   (MSG_W),
      .ENTRIES   (CH_N),
      .READ_PORTS(2)
  ) u_ch2msg (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (ch2msg_load),
      .load_bank(stage_bank_reg),
      .load_word(ch2msg_word),
      .load_data(stage_data_reg),
      .read_bank(cn_read_bank),
      .rd_addr  (cn_ch2msg_addr),
      .rd_data  (cn_ch2msg_data)
  );

  // variable-node set
  kl_flop_table #(
      .ENTRY_W   (MSG_W),
      .ENTRIES   (CH_N * MSG_N),
      .READ_PORTS(2)
  ) u_vn_a (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (vna_load),
      .load_bank(stage_bank_reg),
      .load_word(vna_word),
      .load_data(stage_data_reg),
      .read_bank(vn_read_bank),
      .rd_addr  (vn_a_addr),
      .rd_data  (vn_a_data)
  );

  kl_flop_table #(
      .ENTRY_W   (MSG_W),
      .ENTRIES   (MSG_N * MSG_N),
      .READ_PORTS(2)
  ) u_vn_b (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (vnb_load),
      .load_bank(stage_bank_reg),
      .load_word(vnb_word),
      .load_data(stage_data_reg),
      .read_bank(vn_read_bank),
      .rd_addr  (vn_b_addr),
      .rd_data  (vn_b_data)
  );

  kl_flop_table #(
      .ENTRY_W   (GF_M_MAX),
      .ENTRIES   (MSG_N * MSG_N),
      .READ_PORTS(2)
  ) u_vn_dec (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (dec_load),
      .load_bank(stage_bank_reg),
      .load_word(dec_word),
      .load_data(stage_data_reg),
      .read_bank(vn_read_bank),
      .rd_addr  (vn_dec_addr),
      .rd_data  (vn_dec_data)
  );

endmodule
