`include "kl_defs.vh"

// Read-modify-write of the channel half, up to four symbols a cycle. A group
// is issued over last_rank + 1 cycles, each cycle taking the symbols of one
// rank, so no bank sees two accesses in a cycle and a bank's symbols go in
// transmission order. After issue the pipeline never stalls: read (D),
// combine (C), write (W). The RAM returns old data when it is written in the
// cycle of the read, so a symbol read within three cycles of an earlier
// combine of itself takes the value from the C, W or shadow stage instead.
// The combine table is held twice, loaded together: slots 0 and 1 read one
// copy and slots 2 and 3 the other.
module kl_frontend_combine #(
    parameter integer LANES  = 16,
    parameter integer EDGES  = 6144,
    parameter integer MSG_W  = 5,
    parameter integer SYM_W  = $clog2(`KL_N_MAX),
    parameter integer SYM_AW = $clog2(`KL_N_MAX / LANES),
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,
    input wire flush,

    // table load
    input wire                    load_en,
    input wire [`KL_FE_IDX_W-1:0] load_index,
    input wire [  `KL_TBL_DW-1:0] load_data,

    // symbol groups
    input  wire                 s_pos_valid,
    output wire                 s_pos_ready,
    input  wire [  4*SYM_W-1:0] s_pos_sym,
    input  wire [        4-1:0] s_pos_first,
    input  wire [        4-1:0] s_pos_slot_valid,
    input  wire [      4*2-1:0] s_pos_rank,
    input  wire [        2-1:0] s_pos_last_rank,
    input  wire [`KL_LEN_W-1:0] s_pos_index,

    // channel indices of the group
    input  wire                  s_ch_valid,
    output wire                  s_ch_ready,
    input  wire [4*`KL_CH_W-1:0] s_ch_index,

    // channel half
    output reg  [         LANES-1:0] rd_en,
    output reg  [  LANES*SYM_AW-1:0] rd_addr,
    input  wire [LANES*`KL_CH_W-1:0] rd_data,
    output reg  [         LANES-1:0] wr_en,
    output reg  [  LANES*SYM_AW-1:0] wr_addr,
    output reg  [LANES*`KL_CH_W-1:0] wr_data,

    // write stage, observed by the checker
    output wire [          4-1:0] obs_wr_valid,
    output wire [    4*SYM_W-1:0] obs_wr_sym,
    output wire [4*`KL_LEN_W-1:0] obs_wr_index,

    output wire busy
);

  `include "kl_params.vh"

  localparam integer SLOTS = 4;
  localparam integer CH_W = `KL_CH_W;
  localparam integer IDX_W = `KL_LEN_W;

  // issue stage
  reg                    group_valid_reg;
  reg  [SLOTS*SYM_W-1:0] group_sym_reg;
  reg  [      SLOTS-1:0] group_first_reg;
  reg  [      SLOTS-1:0] group_slot_valid_reg;
  reg  [    SLOTS*2-1:0] group_rank_reg;
  reg  [            1:0] group_last_rank_reg;
  reg  [      IDX_W-1:0] group_index_reg;
  reg  [ SLOTS*CH_W-1:0] group_x_reg;
  reg  [            1:0] cycle_reg;

  wire                   issue_last = group_valid_reg && (cycle_reg == group_last_rank_reg);
  wire                   can_take = !group_valid_reg || issue_last;
  wire                   take = can_take && s_pos_valid && s_ch_valid && !flush;

  assign s_pos_ready = can_take && s_ch_valid && !flush;
  assign s_ch_ready  = can_take && s_pos_valid && !flush;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      group_valid_reg <= 1'b0;
      cycle_reg <= 2'd0;
    end else if (take) begin
      group_valid_reg <= 1'b1;
      cycle_reg <= 2'd0;
    end else if (issue_last) begin
      group_valid_reg <= 1'b0;
    end else if (group_valid_reg) begin
      cycle_reg <= cycle_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      group_sym_reg <= s_pos_sym;
      group_first_reg <= s_pos_first;
      group_slot_valid_reg <= s_pos_slot_valid;
      group_rank_reg <= s_pos_rank;
      group_last_rank_reg <= s_pos_last_rank;
      group_index_reg <= s_pos_index;
      group_x_reg <= s_ch_index;
    end
  end

  // pipeline registers, per slot
  reg [SLOTS-1:0] d_valid_reg;
  reg [SLOTS*SYM_W-1:0] d_sym_reg;
  reg [SLOTS-1:0] d_first_reg;
  reg [SLOTS*CH_W-1:0] d_x_reg;
  reg [SLOTS*IDX_W-1:0] d_index_reg;

  reg [SLOTS-1:0] c_valid_reg;
  reg [SLOTS*SYM_W-1:0] c_sym_reg;
  reg [SLOTS-1:0] c_first_reg;
  reg [SLOTS*CH_W-1:0] c_x_reg;
  reg [SLOTS*CH_W-1:0] c_y_reg;
  reg [SLOTS-1:0] c_bypass_reg;
  reg [SLOTS*2-1:0] c_bypass_slot_reg;
  reg [SLOTS*IDX_W-1:0] c_index_reg;

  reg [SLOTS-1:0] w_valid_reg;
  reg [SLOTS*SYM_W-1:0] w_sym_reg;
  reg [SLOTS*CH_W-1:0] w_z_reg;
  reg [SLOTS*IDX_W-1:0] w_index_reg;

  reg [SLOTS-1:0] s_valid_reg;
  reg [SLOTS*SYM_W-1:0] s_sym_reg;
  reg [SLOTS*CH_W-1:0] s_z_reg;

  wire [SLOTS-1:0] issue;
  wire [SLOTS*2*CH_W-1:0] comb_addr;
  wire [SLOTS*CH_W-1:0] comb_data;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      d_valid_reg <= {SLOTS{1'b0}};
      c_valid_reg <= {SLOTS{1'b0}};
      w_valid_reg <= {SLOTS{1'b0}};
      s_valid_reg <= {SLOTS{1'b0}};
    end else begin
      d_valid_reg <= issue;
      c_valid_reg <= d_valid_reg;
      w_valid_reg <= c_valid_reg;
      s_valid_reg <= w_valid_reg;
    end
  end

  // table load decode
  localparam [`KL_FE_IDX_W-1:0] COMB_BASE = FE_COMB_BASE[`KL_FE_IDX_W-1:0];
  wire load_comb = load_en && load_index >= COMB_BASE;
  wire [6:0] comb_word = load_index[6:0] - COMB_BASE[6:0];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [IDX_W-1:0] SLOT_ID = slot;

      assign issue[slot] = group_valid_reg && group_slot_valid_reg[slot] &&
          (group_rank_reg[slot*2+:2] == cycle_reg);

      // D: read data and forwarding from W and shadow
      wire [SYM_W-1:0] d_sym = d_sym_reg[slot*SYM_W+:SYM_W];
      wire [LANE_W-1:0] d_bank = d_sym[LANE_W-1:0];
      reg [CH_W-1:0] d_y;
      reg d_bypass;
      reg [1:0] d_bypass_slot;
      integer j;

      always @(*) begin
        d_y = {CH_W{1'b0}};
        for (j = 0; j < LANES; j = j + 1) begin
          if (d_bank == j[LANE_W-1:0]) d_y = rd_data[j*CH_W+:CH_W];
        end
        for (j = 0; j < SLOTS; j = j + 1) begin
          if (s_valid_reg[j] && s_sym_reg[j*SYM_W+:SYM_W] == d_sym) d_y = s_z_reg[j*CH_W+:CH_W];
        end
        for (j = 0; j < SLOTS; j = j + 1) begin
          if (w_valid_reg[j] && w_sym_reg[j*SYM_W+:SYM_W] == d_sym) d_y = w_z_reg[j*CH_W+:CH_W];
        end
        d_bypass = 1'b0;
        d_bypass_slot = 2'd0;
        for (j = 0; j < SLOTS; j = j + 1) begin
          if (c_valid_reg[j] && c_sym_reg[j*SYM_W+:SYM_W] == d_sym) begin
            d_bypass = 1'b1;
            d_bypass_slot = j[1:0];
          end
        end
      end

      // C: combine, the previous combine of the symbol bypassed from W
      wire [1:0] c_bypass_slot = c_bypass_slot_reg[slot*2+:2];
      wire [CH_W-1:0] c_bypass_value = (c_bypass_slot == 2'd0) ? w_z_reg[0*CH_W+:CH_W] :
          (c_bypass_slot == 2'd1) ? w_z_reg[1*CH_W+:CH_W] :
          (c_bypass_slot == 2'd2) ? w_z_reg[2*CH_W+:CH_W] : w_z_reg[3*CH_W+:CH_W];
      wire [CH_W-1:0] c_y = c_bypass_reg[slot] ? c_bypass_value : c_y_reg[slot*CH_W+:CH_W];

      assign comb_addr[slot*2*CH_W+:2*CH_W] = {c_y, c_x_reg[slot*CH_W+:CH_W]};

      always @(posedge clk) begin
        if (issue[slot]) begin
          d_sym_reg[slot*SYM_W+:SYM_W] <= group_sym_reg[slot*SYM_W+:SYM_W];
          d_first_reg[slot] <= group_first_reg[slot];
          d_x_reg[slot*CH_W+:CH_W] <= group_x_reg[slot*CH_W+:CH_W];
          d_index_reg[slot*IDX_W+:IDX_W] <= group_index_reg + SLOT_ID;
        end
      end

      always @(posedge clk) begin
        if (d_valid_reg[slot]) begin
          c_sym_reg[slot*SYM_W+:SYM_W] <= d_sym;
          c_first_reg[slot] <= d_first_reg[slot];
          c_x_reg[slot*CH_W+:CH_W] <= d_x_reg[slot*CH_W+:CH_W];
          c_y_reg[slot*CH_W+:CH_W] <= d_y;
          c_bypass_reg[slot] <= d_bypass;
          c_bypass_slot_reg[slot*2+:2] <= d_bypass_slot;
          c_index_reg[slot*IDX_W+:IDX_W] <= d_index_reg[slot*IDX_W+:IDX_W];
        end
      end

      always @(posedge clk) begin
        if (c_valid_reg[slot]) begin
          w_sym_reg[slot*SYM_W+:SYM_W] <= c_sym_reg[slot*SYM_W+:SYM_W];
          w_z_reg[slot*CH_W+:CH_W] <= c_first_reg[slot] ? c_x_reg[slot*CH_W+:CH_W] :
              comb_data[slot*CH_W+:CH_W];
          w_index_reg[slot*IDX_W+:IDX_W] <= c_index_reg[slot*IDX_W+:IDX_W];
        end
      end

      always @(posedge clk) begin
        if (w_valid_reg[slot]) begin
          s_sym_reg[slot*SYM_W+:SYM_W] <= w_sym_reg[slot*SYM_W+:SYM_W];
          s_z_reg[slot*CH_W+:CH_W] <= w_z_reg[slot*CH_W+:CH_W];
        end
      end
    end
  endgenerate

  // combine table, two copies of two read ports
  localparam integer COMB_ENTRIES = 4096;
  localparam integer COPY_SLOTS = 2;
  localparam integer COPY_ADDR_W = COPY_SLOTS * 2 * CH_W;
  localparam integer COPY_DATA_W = COPY_SLOTS * CH_W;

  kl_frontend_table #(
      .ENTRY_W   (CH_W),
      .ENTRIES   (COMB_ENTRIES),
      .READ_PORTS(COPY_SLOTS)
  ) u_comb_low (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (load_comb),
      .load_word(comb_word),
      .load_data(load_data),
      .rd_addr  (comb_addr[0+:COPY_ADDR_W]),
      .rd_data  (comb_data[0+:COPY_DATA_W])
  );

  kl_frontend_table #(
      .ENTRY_W   (CH_W),
      .ENTRIES   (COMB_ENTRIES),
      .READ_PORTS(COPY_SLOTS)
  ) u_comb_high (
      .clk      (clk),
      .test_en  (test_en),
      .load_en  (load_comb),
      .load_word(comb_word),
      .load_data(load_data),
      .rd_addr  (comb_addr[COPY_ADDR_W+:COPY_ADDR_W]),
      .rd_data  (comb_data[COPY_DATA_W+:COPY_DATA_W])
  );

  // bank crossbars, at most one slot per bank and cycle
  integer bank;
  integer k;
  always @(*) begin
    rd_en   = {LANES{1'b0}};
    rd_addr = {(LANES * SYM_AW) {1'b0}};
    wr_en   = {LANES{1'b0}};
    wr_addr = {(LANES * SYM_AW) {1'b0}};
    wr_data = {(LANES * CH_W) {1'b0}};
    for (bank = 0; bank < LANES; bank = bank + 1) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (issue[k] && group_sym_reg[k*SYM_W+:LANE_W] == bank[LANE_W-1:0]) begin
          rd_en[bank] = 1'b1;
          rd_addr[bank*SYM_AW+:SYM_AW] = rd_addr[bank*SYM_AW+:SYM_AW] |
              group_sym_reg[k*SYM_W+LANE_W+:SYM_AW];
        end
        if (w_valid_reg[k] && w_sym_reg[k*SYM_W+:LANE_W] == bank[LANE_W-1:0]) begin
          wr_en[bank] = 1'b1;
          wr_addr[bank*SYM_AW+:SYM_AW] = wr_addr[bank*SYM_AW+:SYM_AW] |
              w_sym_reg[k*SYM_W+LANE_W+:SYM_AW];
          wr_data[bank*CH_W+:CH_W] = wr_data[bank*CH_W+:CH_W] | w_z_reg[k*CH_W+:CH_W];
        end
      end
    end
  end

  assign obs_wr_valid = w_valid_reg;
  assign obs_wr_sym = w_sym_reg;
  assign obs_wr_index = w_index_reg;
  assign busy = group_valid_reg || (|d_valid_reg) || (|c_valid_reg) || (|w_valid_reg);

endmodule
