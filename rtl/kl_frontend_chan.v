`include "kl_defs.vh"

// Sample unpacking and channel index lookup, four symbols a cycle. Beats go
// into a 64-nibble buffer, a group of four symbols (4 m samples) leaves it each
// cycle, and the group then passes T1, T2 and T3 with one lookup per stage.
// T2 and T3 are bypassed for m = 2 and 3.
module kl_frontend_chan #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // job setup
    input wire                  start,
    input wire [`KL_GF_M_W-1:0] gf_m,
    input wire [ `KL_LEN_W-1:0] groups,

    // table load
    input wire                    load_en,
    input wire [`KL_FE_IDX_W-1:0] load_index,
    input wire [  `KL_TBL_DW-1:0] load_data,

    // sample beats
    input  wire                  s_beat_valid,
    output wire                  s_beat_ready,
    input  wire [`KL_AXI_DW-1:0] s_beat_data,
    input  wire                  s_beat_last,

    // channel indices of one group
    output wire                  m_valid,
    input  wire                  m_ready,
    output wire [4*`KL_CH_W-1:0] m_index,

    output wire busy
);

  `include "kl_params.vh"

  localparam integer SYMS = 4;
  localparam integer NIB_W = `KL_SAMPLE_W;
  localparam integer BUF_NIBS = 64;
  localparam integer BEAT_NIBS = `KL_AXI_DW / NIB_W;
  localparam integer COUNT_W = 7;
  localparam integer CH_W = `KL_CH_W;

  // sample buffer
  reg [BUF_NIBS*NIB_W-1:0] buffer_reg;
  reg [COUNT_W-1:0] count_reg;
  reg all_in_reg;
  reg [`KL_LEN_W-1:0] groups_left_reg;
  reg [`KL_GF_M_W-1:0] gf_m_reg;

  wire [COUNT_W-1:0] pop_nibs = {2'b00, gf_m_reg, 2'b00};
  wire stage0_ready;
  wire have_group = (count_reg >= pop_nibs) || (all_in_reg && count_reg != 0);
  wire pop = (groups_left_reg != 0) && have_group && stage0_ready;
  wire [       COUNT_W-1:0] count_after_pop = !pop ? count_reg :
      (count_reg >= pop_nibs) ? count_reg - pop_nibs : {COUNT_W{1'b0}};
  localparam integer ROOM_INT = BUF_NIBS - BEAT_NIBS;
  localparam [COUNT_W-1:0] ROOM_LIMIT = ROOM_INT[COUNT_W-1:0];
  wire room = (count_after_pop <= ROOM_LIMIT);
  wire push = s_beat_valid && !all_in_reg && room;

  assign s_beat_ready = !all_in_reg && room;

  wire [BUF_NIBS*NIB_W-1:0] shifted = !pop ? buffer_reg :
      (gf_m_reg == 3'd2) ? buffer_reg >> (8 * NIB_W) :
      (gf_m_reg == 3'd3) ? buffer_reg >> (12 * NIB_W) : buffer_reg >> (16 * NIB_W);
  wire [BUF_NIBS*NIB_W-1:0] beat_placed = {{(BUF_NIBS*NIB_W-`KL_AXI_DW){1'b0}}, s_beat_data} <<
      {count_after_pop, 2'b00};

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      all_in_reg <= 1'b0;
      groups_left_reg <= {`KL_LEN_W{1'b0}};
      gf_m_reg <= 3'd2;
    end else if (start) begin
      count_reg <= {COUNT_W{1'b0}};
      all_in_reg <= 1'b0;
      groups_left_reg <= groups;
      gf_m_reg <= gf_m;
    end else begin
      if (pop || push) count_reg <= count_after_pop + (push ? BEAT_NIBS[COUNT_W-1:0] : 7'd0);
      if (push && s_beat_last) all_in_reg <= 1'b1;
      if (pop) groups_left_reg <= groups_left_reg - 1'b1;
    end
  end

  // Bits above count_reg stay zero, so a beat is merged with an OR.
  always @(posedge clk) begin
    if (start) buffer_reg <= {(BUF_NIBS * NIB_W) {1'b0}};
    else if (pop || push)
      buffer_reg <= shifted | (push ? beat_placed : {(BUF_NIBS * NIB_W) {1'b0}});
  end

  // stage 0: samples of four symbols
  reg     [SYMS*4*NIB_W-1:0] samples_reg;
  reg                        stage0_valid_reg;
  reg     [SYMS*4*NIB_W-1:0] samples_next;
  wire                       stage1_ready;

  integer                    k;
  integer                    b;
  always @(*) begin
    samples_next = {(SYMS * 4 * NIB_W) {1'b0}};
    for (k = 0; k < SYMS; k = k + 1) begin
      for (b = 0; b < 4; b = b + 1) begin
        case (gf_m_reg)
          3'd2: if (b < 2) samples_next[(4*k+b)*NIB_W+:NIB_W] = buffer_reg[(2*k+b)*NIB_W+:NIB_W];
          3'd3: if (b < 3) samples_next[(4*k+b)*NIB_W+:NIB_W] = buffer_reg[(3*k+b)*NIB_W+:NIB_W];
          default: samples_next[(4*k+b)*NIB_W+:NIB_W] = buffer_reg[(4*k+b)*NIB_W+:NIB_W];
        endcase
      end
    end
  end

  assign stage0_ready = !stage0_valid_reg || stage1_ready;

  always @(posedge clk) begin
    if (!rst_n || start) stage0_valid_reg <= 1'b0;
    else if (stage0_ready) stage0_valid_reg <= pop;
  end

  always @(posedge clk) begin
    if (pop) samples_reg <= samples_next;
  end

  // table load decode
  localparam [`KL_FE_IDX_W-1:0] T2_BASE = FE_T2_BASE[`KL_FE_IDX_W-1:0];
  localparam [`KL_FE_IDX_W-1:0] T3_BASE = FE_T3_BASE[`KL_FE_IDX_W-1:0];
  localparam [`KL_FE_IDX_W-1:0] COMB_BASE = FE_COMB_BASE[`KL_FE_IDX_W-1:0];
  wire load_t1 = load_en && load_index < T2_BASE;
  wire load_t2 = load_en && load_index >= T2_BASE && load_index < T3_BASE;
  wire load_t3 = load_en && load_index >= T3_BASE && load_index < COMB_BASE;
  wire [4:0] t2_word = load_index[4:0] - T2_BASE[4:0];
  wire [4:0] t3_word = load_index[4:0] - T3_BASE[4:0];

  // lookup addresses and results, per symbol
  wire [SYMS*8-1:0] t1_addr;
  wire [SYMS*10-1:0] t2_addr;
  wire [SYMS*10-1:0] t3_addr;
  wire [SYMS*CH_W-1:0] t1_data;
  wire [SYMS*CH_W-1:0] t2_data;
  wire [SYMS*CH_W-1:0] t3_data;

  // stage 1: T1
  reg [SYMS*CH_W-1:0] index1_reg;
  reg [SYMS*2*NIB_W-1:0] rest1_reg;
  reg stage1_valid_reg;
  wire stage2_ready;
  wire stage1_load = stage0_valid_reg && stage1_ready;

  assign stage1_ready = !stage1_valid_reg || stage2_ready;

  always @(posedge clk) begin
    if (!rst_n || start) stage1_valid_reg <= 1'b0;
    else if (stage1_ready) stage1_valid_reg <= stage0_valid_reg;
  end

  // stage 2: T2
  reg [SYMS*CH_W-1:0] index2_reg;
  reg [SYMS*NIB_W-1:0] rest2_reg;
  reg stage2_valid_reg;
  wire stage3_ready;
  wire stage2_load = stage1_valid_reg && stage2_ready;

  assign stage2_ready = !stage2_valid_reg || stage3_ready;

  always @(posedge clk) begin
    if (!rst_n || start) stage2_valid_reg <= 1'b0;
    else if (stage2_ready) stage2_valid_reg <= stage1_valid_reg;
  end

  // stage 3: T3
  reg [SYMS*CH_W-1:0] index3_reg;
  reg stage3_valid_reg;
  wire stage3_load = stage2_valid_reg && stage3_ready;

  assign stage3_ready = !stage3_valid_reg || m_ready;

  always @(posedge clk) begin
    if (!rst_n || start) stage3_valid_reg <= 1'b0;
    else if (stage3_ready) stage3_valid_reg <= stage2_valid_reg;
  end

  genvar sym;
  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_sym
      wire [NIB_W-1:0] s0 = samples_reg[(4*sym+0)*NIB_W+:NIB_W];
      wire [NIB_W-1:0] s1 = samples_reg[(4*sym+1)*NIB_W+:NIB_W];

      assign t1_addr[sym*8+:8]   = {s0, s1};
      assign t2_addr[sym*10+:10] = {index1_reg[sym*CH_W+:CH_W], rest1_reg[sym*2*NIB_W+:NIB_W]};
      assign t3_addr[sym*10+:10] = {index2_reg[sym*CH_W+:CH_W], rest2_reg[sym*NIB_W+:NIB_W]};

      always @(posedge clk) begin
        if (stage1_load) begin
          index1_reg[sym*CH_W+:CH_W] <= t1_data[sym*CH_W+:CH_W];
          rest1_reg[sym*2*NIB_W+:2*NIB_W] <= samples_reg[(4*sym+2)*NIB_W+:2*NIB_W];
        end
      end

      always @(posedge clk) begin
        if (stage2_load) begin
          index2_reg[sym*CH_W+:CH_W] <= (gf_m_reg == 3'd2) ? index1_reg[sym*CH_W+:CH_W] :
              t2_data[sym*CH_W+:CH_W];
          rest2_reg[sym*NIB_W+:NIB_W] <= rest1_reg[(sym*2+1)*NIB_W+:NIB_W];
        end
      end

      always @(posedge clk) begin
        if (stage3_load) begin
          index3_reg[sym*CH_W+:CH_W] <= (gf_m_reg == 3'd4) ? t3_data[sym*CH_W+:CH_W] :
              index2_reg[sym*CH_W+:CH_W];
        end
      end
    end
  endgenerate

  // channel tables, one read port per symbol
  kl_frontend_table #(
      .ENTRY_W   (CH_W),
      .ENTRIES   (256),
      .READ_PORTS(SYMS)
  ) u_t1 (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (load_t1),
      .load_word(load_index[2:0]),
      .load_data(load_data),
      .rd_addr  (t1_addr),
      .rd_data  (t1_data)
  );

  kl_frontend_table #(
      .ENTRY_W   (CH_W),
      .ENTRIES   (1024),
      .READ_PORTS(SYMS)
  ) u_t2 (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (load_t2),
      .load_word(t2_word),
      .load_data(load_data),
      .rd_addr  (t2_addr),
      .rd_data  (t2_data)
  );

  kl_frontend_table #(
      .ENTRY_W   (CH_W),
      .ENTRIES   (1024),
      .READ_PORTS(SYMS)
  ) u_t3 (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (load_t3),
      .load_word(t3_word),
      .load_data(load_data),
      .rd_addr  (t3_addr),
      .rd_data  (t3_data)
  );

  assign m_valid = stage3_valid_reg;
  assign m_index = index3_reg;
  assign busy = stage0_valid_reg || stage1_valid_reg || stage2_valid_reg || stage3_valid_reg ||
      (groups_left_reg != 0);

endmodule
