`include "kl_defs.vh"

// Sample unpacking and channel index lookup, four symbols a cycle. Beats go
// into a 64-nibble buffer, so a symbol's samples may come from two beats, and
// a group of four symbols (4 m samples) leaves it in a cycle in which it holds
// them. The group then passes T1 to T(GF_M_MAX - 1) with one lookup a stage,
// and stages past T(m - 1) pass the index on.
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
  localparam integer STAGES = FE_CHAIN;
  localparam integer REST_NIBS = GF_M_MAX - 2;
  localparam [`KL_FE_IDX_W-1:0] T2_BASE = FE_T2_BASE[`KL_FE_IDX_W-1:0];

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

  reg [BUF_NIBS*NIB_W-1:0] group_shifted;
  integer shift_field;
  always @(*) begin
    group_shifted = buffer_reg >> (4 * GF_M_MAX * NIB_W);
    for (shift_field = 2; shift_field < GF_M_MAX; shift_field = shift_field + 1) begin
      if (gf_m_reg == shift_field[`KL_GF_M_W-1:0])
        group_shifted = buffer_reg >> (4 * shift_field * NIB_W);
    end
  end

  wire [BUF_NIBS*NIB_W-1:0] shifted = !pop ? buffer_reg : group_shifted;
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
  reg [SYMS*GF_M_MAX*NIB_W-1:0] samples_reg;
  reg [SYMS*GF_M_MAX*NIB_W-1:0] samples_next;

  integer k;
  integer b;
  integer field;
  always @(*) begin
    samples_next = {(SYMS * GF_M_MAX * NIB_W) {1'b0}};
    for (k = 0; k < SYMS; k = k + 1) begin
      for (b = 0; b < GF_M_MAX; b = b + 1) begin
        samples_next[(GF_M_MAX*k+b)*NIB_W+:NIB_W] = buffer_reg[(GF_M_MAX*k+b)*NIB_W+:NIB_W];
        for (field = 2; field < GF_M_MAX; field = field + 1) begin
          if (gf_m_reg == field[`KL_GF_M_W-1:0]) begin
            samples_next[(GF_M_MAX*k+b)*NIB_W+:NIB_W] = (b < field) ?
                buffer_reg[(field*k+b)*NIB_W+:NIB_W] : {NIB_W{1'b0}};
          end
        end
      end
    end
  end

  // stage handshakes, stage 0 the samples and stage s the result of table Ts
  reg  [  STAGES:0] stage_valid_reg;
  wire [STAGES+1:0] stage_ready;

  assign stage_ready[STAGES+1] = m_ready;
  assign stage0_ready = stage_ready[0];

  genvar stage;
  generate
    for (stage = 0; stage <= STAGES; stage = stage + 1) begin : g_handshake
      assign stage_ready[stage] = !stage_valid_reg[stage] || stage_ready[stage+1];

      if (stage == 0) begin : g_first
        always @(posedge clk) begin
          if (!rst_n || start) stage_valid_reg[stage] <= 1'b0;
          else if (stage_ready[stage]) stage_valid_reg[stage] <= pop;
        end
      end else begin : g_next
        always @(posedge clk) begin
          if (!rst_n || start) stage_valid_reg[stage] <= 1'b0;
          else if (stage_ready[stage]) stage_valid_reg[stage] <= stage_valid_reg[stage-1];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (pop) samples_reg <= samples_next;
  end

  // Channel index and the samples still to come of every stage, with
  // REST_NIBS nibbles a symbol in the wires and only the live ones in flops
  wire [SYMS*CH_W-1:0] stage_index[1:STAGES];
  wire [SYMS*REST_NIBS*NIB_W-1:0] stage_rest[1:STAGES];

  // stage 1: T1 of (s0, s1)
  wire [SYMS*8-1:0] t1_addr;
  wire [SYMS*CH_W-1:0] t1_data;
  reg [SYMS*CH_W-1:0] index1_reg;
  reg [SYMS*REST_NIBS*NIB_W-1:0] rest1_reg;
  wire stage1_load = stage_valid_reg[0] && stage_ready[1];
  wire load_t1 = load_en && load_index < T2_BASE;

  genvar sym;
  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_t1_sym
      wire [NIB_W-1:0] s0 = samples_reg[(GF_M_MAX*sym+0)*NIB_W+:NIB_W];
      wire [NIB_W-1:0] s1 = samples_reg[(GF_M_MAX*sym+1)*NIB_W+:NIB_W];

      assign t1_addr[sym*8+:8] = {s0, s1};

      always @(posedge clk) begin
        if (stage1_load) begin
          index1_reg[sym*CH_W+:CH_W] <= t1_data[sym*CH_W+:CH_W];
          rest1_reg[sym*REST_NIBS*NIB_W+:REST_NIBS*NIB_W] <=
              samples_reg[(GF_M_MAX*sym+2)*NIB_W+:REST_NIBS*NIB_W];
        end
      end
    end
  endgenerate

  assign stage_index[1] = index1_reg;
  assign stage_rest[1]  = rest1_reg;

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

  // Stages 2 to STAGES: Tk of (index, s_k), or the index passed on when m is
  // at most k. m is 2 to GF_M_MAX here, so the first and the last of these
  // stages compare m for equality.
  generate
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin : g_stage
      localparam integer BASE_I = FE_T2_BASE + (stage - 2) * FE_TK_WORDS;
      localparam integer END_I = BASE_I + FE_TK_WORDS;
      localparam [`KL_FE_IDX_W-1:0] BASE = BASE_I[`KL_FE_IDX_W-1:0];
      localparam [`KL_FE_IDX_W-1:0] END = END_I[`KL_FE_IDX_W-1:0];
      localparam integer FIELD_I = stage;
      localparam [`KL_GF_M_W-1:0] FIELD = FIELD_I[`KL_GF_M_W-1:0];
      localparam [`KL_GF_M_W-1:0] FIELD_LAST = GF_M_MAX[`KL_GF_M_W-1:0];
      localparam integer REST_OUT = GF_M_MAX - 1 - stage;

      wire table_load = load_en && load_index >= BASE && load_index < END;
      wire [4:0] table_word = load_index[4:0] - BASE[4:0];
      wire [SYMS*10-1:0] table_addr;
      wire [SYMS*CH_W-1:0] table_data;
      wire used = (stage == 2) ? (gf_m_reg != FIELD) : (stage == STAGES) ?
          (gf_m_reg == FIELD_LAST) : (gf_m_reg > FIELD);
      wire stage_load = stage_valid_reg[stage-1] && stage_ready[stage];
      reg [SYMS*CH_W-1:0] index_reg;

      for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_sym
        wire [ CH_W-1:0] index_in = stage_index[stage-1][sym*CH_W+:CH_W];
        wire [NIB_W-1:0] sample = stage_rest[stage-1][sym*REST_NIBS*NIB_W+:NIB_W];

        assign table_addr[sym*10+:10] = {index_in, sample};

        always @(posedge clk) begin
          if (stage_load) begin
            index_reg[sym*CH_W+:CH_W] <= used ? table_data[sym*CH_W+:CH_W] : index_in;
          end
        end
      end

      assign stage_index[stage] = index_reg;

      if (REST_OUT > 0) begin : g_rest
        reg [SYMS*REST_OUT*NIB_W-1:0] rest_reg;

        for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_rest_sym
          always @(posedge clk) begin
            if (stage_load) begin
              rest_reg[sym*REST_OUT*NIB_W+:REST_OUT*NIB_W] <=
                  stage_rest[stage-1][(sym*REST_NIBS+1)*NIB_W+:REST_OUT*NIB_W];
            end
          end

          assign stage_rest[stage][sym*REST_NIBS*NIB_W+:REST_NIBS*NIB_W] = {
            {((REST_NIBS - REST_OUT) * NIB_W) {1'b0}}, rest_reg[sym*REST_OUT*NIB_W+:REST_OUT*NIB_W]
          };
        end
      end else begin : g_no_rest
        assign stage_rest[stage] = {(SYMS * REST_NIBS * NIB_W) {1'b0}};
      end

      kl_frontend_table #(
          .ENTRY_W   (CH_W),
          .ENTRIES   (1024),
          .READ_PORTS(SYMS)
      ) u_table (
          .clk      (clk),
          .test_en  (test_en),
          .load_en  (table_load),
          .load_word(table_word),
          .load_data(load_data),
          .rd_addr  (table_addr),
          .rd_data  (table_data)
      );
    end
  endgenerate

  assign m_valid = stage_valid_reg[STAGES];
  assign m_index = stage_index[STAGES];
  assign busy = (stage_valid_reg != {(STAGES + 1) {1'b0}}) || (groups_left_reg != 0);

endmodule
