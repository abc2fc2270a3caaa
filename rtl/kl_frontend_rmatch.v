`include "kl_defs.vh"

// Rate de-matching: codeword symbols of the transmission, four a cycle. At
// start we walk the base columns one a cycle and list the runs of buffer
// symbols (the unshortened, unpunctured head of each column) and the run and
// offset of K0. The generator then steps through the runs, wrapping at the
// last one, and fills a group from the current and the next run each cycle. A
// group takes another cycle for each run end it crosses beyond the first. The
// output stage ranks each symbol among the earlier ones of its group in the
// same bank.
module kl_frontend_rmatch #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer SYM_W = $clog2(`KL_N_MAX),
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,

    // job setup
    input  wire                  start,
    input  wire [   `KL_Z_W-1:0] z,
    input  wire [  `KL_NB_W-1:0] nb,
    input  wire [  `KL_NB_W-1:0] info_cols,
    input  wire [`KL_NB_MAX-1:0] punct,
    input  wire [ `KL_LEN_W-1:0] short_start,
    input  wire [ `KL_LEN_W-1:0] punct_start,
    input  wire [ `KL_LEN_W-1:0] k0,
    input  wire [ `KL_LEN_W-1:0] e,
    input  wire [ `KL_LEN_W-1:0] t,
    input  wire                  harq_in,
    output wire                  ready,

    // symbol groups
    input  wire                 run,
    output wire                 m_valid,
    input  wire                 m_ready,
    output wire [  4*SYM_W-1:0] m_sym,
    output wire [        4-1:0] m_first,
    output wire [        4-1:0] m_slot_valid,
    output wire [      4*2-1:0] m_rank,
    output wire [        2-1:0] m_last_rank,
    output wire [`KL_LEN_W-1:0] m_index,

    output wire done
);

  `include "kl_params.vh"

  localparam integer SLOTS = 4;
  localparam integer RUNS = `KL_NB_MAX;
  localparam integer RUN_W = $clog2(RUNS);
  localparam integer LEN_W = `KL_Z_W;
  localparam integer IDX_W = `KL_LEN_W;
  localparam integer PAIR_SLOTS = 2 * SLOTS;
  localparam [LEN_W:0] ONE_GROUP = SLOTS[LEN_W:0];
  localparam [LEN_W:0] TWO_GROUPS = PAIR_SLOTS[LEN_W:0];
  localparam [SYM_W-1:0] SYM_GROUP = SLOTS[SYM_W-1:0];
  localparam [IDX_W-1:0] INDEX_GROUP = SLOTS[IDX_W-1:0];

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WALK = 2'd1;
  localparam [1:0] ST_LOAD = 2'd2;
  localparam [1:0] ST_READY = 2'd3;

  reg [           1:0] state_reg;
  reg [           1:0] load_step_reg;

  // job fields
  reg [   `KL_Z_W-1:0] z_reg;
  reg [  `KL_NB_W-1:0] nb_reg;
  reg [  `KL_NB_W-1:0] info_cols_reg;
  reg [`KL_NB_MAX-1:0] punct_reg;
  reg [     IDX_W-1:0] short_start_reg;
  reg [     IDX_W-1:0] punct_start_reg;

  always @(posedge clk) begin
    if (start) begin
      z_reg <= z;
      nb_reg <= nb;
      info_cols_reg <= info_cols;
      punct_reg <= punct;
      short_start_reg <= short_start;
      punct_start_reg <= punct_start;
    end
  end

  // walk, stage A: buffer symbols of column col
  reg [`KL_NB_W-1:0] col_reg;
  reg [IDX_W-1:0] col_start_reg;
  wire walking = (state_reg == ST_WALK) && (col_reg != nb_reg);
  wire [IDX_W-1:0] limit = (col_reg < info_cols_reg) ? short_start_reg : punct_start_reg;
  wire [IDX_W:0] head = {1'b0, limit} - {1'b0, col_start_reg};
  wire col_masked = punct_reg[col_reg[`KL_COL_W-1:0]];
  wire [   LEN_W-1:0] col_len = (col_masked || head[IDX_W]) ? {LEN_W{1'b0}} :
      (head >= {{(IDX_W + 1 - LEN_W) {1'b0}}, z_reg}) ? z_reg : head[LEN_W-1:0];

  reg col_valid_reg;
  reg col_last_reg;
  reg [SYM_W-1:0] col_sym_reg;
  reg [LEN_W-1:0] col_len_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      col_valid_reg <= 1'b0;
      col_last_reg  <= 1'b0;
    end else begin
      col_valid_reg <= walking;
      col_last_reg  <= walking && (col_reg == nb_reg - 1'b1);
    end
  end

  always @(posedge clk) begin
    if (start) begin
      col_reg <= {`KL_NB_W{1'b0}};
      col_start_reg <= {IDX_W{1'b0}};
    end else if (walking) begin
      col_reg <= col_reg + 1'b1;
      col_start_reg <= col_start_reg + {{(IDX_W - LEN_W) {1'b0}}, z_reg};
      col_sym_reg <= col_start_reg[SYM_W-1:0];
      col_len_reg <= col_len;
    end
  end

  // walk, stage B: run list and the run holding K0
  reg [SYM_W-1:0] run_sym_reg[0:RUNS-1];
  reg [LEN_W-1:0] run_len_reg[0:RUNS-1];
  reg [RUN_W:0] run_count_reg;
  reg [IDX_W-1:0] k0_left_reg;
  reg start_found_reg;
  reg [RUN_W-1:0] start_run_reg;
  reg [LEN_W-1:0] start_offset_reg;
  wire col_kept = col_valid_reg && (col_len_reg != {LEN_W{1'b0}});
  wire k0_here = !start_found_reg && (k0_left_reg < {{(IDX_W - LEN_W) {1'b0}}, col_len_reg});

  genvar run_index;
  generate
    for (run_index = 0; run_index < RUNS; run_index = run_index + 1) begin : g_run
      always @(posedge clk) begin
        if (col_kept && run_count_reg == run_index) begin
          run_sym_reg[run_index] <= col_sym_reg;
          run_len_reg[run_index] <= col_len_reg;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (start) begin
      run_count_reg <= {(RUN_W + 1) {1'b0}};
      k0_left_reg <= k0;
      start_found_reg <= 1'b0;
    end else if (col_kept) begin
      run_count_reg <= run_count_reg + 1'b1;
      if (k0_here) begin
        start_found_reg <= 1'b1;
        start_run_reg <= run_count_reg[RUN_W-1:0];
        start_offset_reg <= k0_left_reg[LEN_W-1:0];
      end else if (!start_found_reg) begin
        k0_left_reg <= k0_left_reg - {{(IDX_W - LEN_W) {1'b0}}, col_len_reg};
      end
    end
  end

  // generator state
  reg [SYM_W-1:0] cur_base_reg;
  reg [LEN_W-1:0] cur_end_reg;
  reg cur_ends_reg;
  reg [SYM_W-1:0] next_sym_reg;
  reg [LEN_W-1:0] next_len_reg;
  reg [RUN_W-1:0] fetch_run_reg;
  wire [RUN_W-1:0] fetch_run_next = ({1'b0, fetch_run_reg} + 1'b1 == run_count_reg) ?
      {RUN_W{1'b0}} : fetch_run_reg + 1'b1;

  reg [`KL_LEN_W-1:0] left_reg;
  reg [2:0] limit_reg;
  reg [`KL_LEN_W-1:0] first_end_reg;
  reg [`KL_LEN_W-1:0] group_start_reg;
  reg [2:0] fill_reg;
  reg group_full_reg;
  reg [SLOTS*SYM_W-1:0] group_sym_reg;
  reg [SLOTS-1:0] group_first_reg;
  reg [SLOTS-1:0] group_valid_reg;
  reg [`KL_LEN_W-1:0] group_index_reg;

  wire rank_ready;
  wire rank_take = group_full_reg && rank_ready;
  wire gen_go = (state_reg == ST_READY) && run && (limit_reg != 3'd0) &&
      (!group_full_reg || rank_take);

  // The cursor, the run end and the counts are all kept from the group's
  // first slot, so a group that fills moves them by a constant. Only the end
  // of the next run depends on the cycle's own step, and it is one short add,
  // because the current run's end is at most four slots away whenever the
  // next run is reached (cur_ends_reg, decided a cycle ahead).
  wire [LEN_W:0] next_end = {{(LEN_W - 2) {1'b0}}, cur_end_reg[2:0]} + {1'b0, next_len_reg};
  wire group_done = !cur_ends_reg || (next_end >= {{(LEN_W - 2) {1'b0}}, limit_reg});
  wire [SYM_W-1:0] next_base = next_sym_reg - {{(SYM_W - 3) {1'b0}}, cur_end_reg[2:0]};
  wire [LEN_W-1:0] next_left = next_end[LEN_W-1:0] - ONE_GROUP[LEN_W-1:0];

  // setup sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      load_step_reg <= 2'd0;
    end else if (start) begin
      state_reg <= ST_WALK;
      load_step_reg <= 2'd0;
    end else begin
      case (state_reg)
        ST_WALK: if (col_last_reg) state_reg <= ST_LOAD;
        ST_LOAD: begin
          load_step_reg <= load_step_reg + 1'b1;
          if (load_step_reg == 2'd1) state_reg <= ST_READY;
        end
        default: ;
      endcase
    end
  end

  assign ready = (state_reg == ST_READY);

  // run cursor
  always @(posedge clk) begin
    if (state_reg == ST_LOAD && load_step_reg == 2'd0) begin
      cur_base_reg <= run_sym_reg[start_run_reg] + {{(SYM_W - LEN_W) {1'b0}}, start_offset_reg};
      cur_end_reg <= run_len_reg[start_run_reg] - start_offset_reg;
      fetch_run_reg <= ({1'b0, start_run_reg} + 1'b1 == run_count_reg) ? {RUN_W{1'b0}} :
          start_run_reg + 1'b1;
    end else if (state_reg == ST_LOAD || (gen_go && cur_ends_reg)) begin
      if (state_reg == ST_LOAD) begin
        cur_ends_reg <= ({1'b0, cur_end_reg} <= ONE_GROUP);
      end else if (group_done) begin
        cur_base_reg <= next_base + SYM_GROUP;
        cur_end_reg  <= next_left;
        cur_ends_reg <= (next_end <= TWO_GROUPS);
      end else begin
        cur_base_reg <= next_base;
        cur_end_reg  <= next_end[LEN_W-1:0];
        cur_ends_reg <= 1'b1;
      end
      next_sym_reg  <= run_sym_reg[fetch_run_reg];
      next_len_reg  <= run_len_reg[fetch_run_reg];
      fetch_run_reg <= fetch_run_next;
    end else if (gen_go) begin
      cur_base_reg <= cur_base_reg + SYM_GROUP;
      cur_end_reg  <= cur_end_reg - ONE_GROUP[LEN_W-1:0];
      cur_ends_reg <= ({1'b0, cur_end_reg} <= TWO_GROUPS);
    end
  end

  // counts, all from the group's first slot
  always @(posedge clk) begin
    if (!rst_n) begin
      left_reg <= {`KL_LEN_W{1'b0}};
      limit_reg <= 3'd0;
      group_full_reg <= 1'b0;
    end else if (start) begin
      left_reg <= e;
      limit_reg <= (e[`KL_LEN_W-1:2] != 0) ? 3'd4 : {1'b0, e[1:0]};
      group_full_reg <= 1'b0;
    end else if (gen_go) begin
      if (group_done) begin
        left_reg <= limit_reg[2] ? left_reg - INDEX_GROUP : {`KL_LEN_W{1'b0}};
        limit_reg <= (left_reg[`KL_LEN_W-1:3] != 0) ? 3'd4 :
            left_reg[2] ? {1'b0, left_reg[1:0]} : 3'd0;
      end
      group_full_reg <= group_done;
    end else if (rank_take) begin
      group_full_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      first_end_reg <= harq_in ? {`KL_LEN_W{1'b0}} : t;
      group_start_reg <= {`KL_LEN_W{1'b0}};
      fill_reg <= 3'd0;
    end else if (gen_go) begin
      if (group_done) group_start_reg <= group_start_reg + INDEX_GROUP;
      fill_reg <= group_done ? 3'd0 : next_end[2:0];
    end
  end

  // group slots
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [2:0] SLOT_ID = slot;
      wire in_cur = !cur_ends_reg || (SLOT_ID < cur_end_reg[2:0]);
      wire write = (SLOT_ID >= fill_reg) && (SLOT_ID < limit_reg) &&
          (in_cur || (next_end > {{(LEN_W - 2) {1'b0}}, SLOT_ID}));
      wire [SYM_W-1:0] offset = {{(SYM_W - 3) {1'b0}}, SLOT_ID};
      wire [SYM_W-1:0] sym = in_cur ? cur_base_reg + offset : next_base + offset;

      // The slot's index in the transmission, one bit wider so that it cannot
      // wrap, is compared with the end of the first symbols.
      wire [`KL_LEN_W:0] index = {1'b0, group_start_reg} + {{(`KL_LEN_W - 2) {1'b0}}, SLOT_ID};

      always @(posedge clk) begin
        if (!rst_n) begin
          group_valid_reg[slot] <= 1'b0;
        end else if (start) begin
          group_valid_reg[slot] <= 1'b0;
        end else if (gen_go) begin
          if (write) group_valid_reg[slot] <= 1'b1;
          else if (fill_reg == 3'd0) group_valid_reg[slot] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (gen_go && write) begin
          group_sym_reg[slot*SYM_W+:SYM_W] <= sym;
          group_first_reg[slot] <= (index < {1'b0, first_end_reg});
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (gen_go && fill_reg == 3'd0) group_index_reg <= group_start_reg;
  end

  // output stage: bank ranks
  reg rank_valid_reg;
  reg [SLOTS*SYM_W-1:0] out_sym_reg;
  reg [SLOTS-1:0] out_first_reg;
  reg [SLOTS-1:0] out_valid_reg;
  reg [SLOTS*2-1:0] out_rank_reg;
  reg [1:0] out_last_rank_reg;
  reg [`KL_LEN_W-1:0] out_index_reg;
  reg [SLOTS*2-1:0] rank_next;
  reg [1:0] last_rank_next;

  integer i;
  integer j;
  always @(*) begin
    rank_next = {(SLOTS * 2) {1'b0}};
    last_rank_next = 2'd0;
    for (i = 1; i < SLOTS; i = i + 1) begin
      for (j = 0; j < i; j = j + 1) begin
        if (group_valid_reg[j] && group_sym_reg[j*SYM_W+:LANE_W] == group_sym_reg[i*SYM_W+:LANE_W])
          rank_next[i*2+:2] = rank_next[i*2+:2] + 1'b1;
      end
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (group_valid_reg[i] && rank_next[i*2+:2] > last_rank_next)
        last_rank_next = rank_next[i*2+:2];
    end
  end

  assign rank_ready = !rank_valid_reg || m_ready;

  always @(posedge clk) begin
    if (!rst_n || start) rank_valid_reg <= 1'b0;
    else if (rank_ready) rank_valid_reg <= group_full_reg;
  end

  always @(posedge clk) begin
    if (rank_take) begin
      out_sym_reg <= group_sym_reg;
      out_first_reg <= group_first_reg;
      out_valid_reg <= group_valid_reg;
      out_rank_reg <= rank_next;
      out_last_rank_reg <= last_rank_next;
      out_index_reg <= group_index_reg;
    end
  end

  assign m_valid = rank_valid_reg;
  assign m_sym = out_sym_reg;
  assign m_first = out_first_reg;
  assign m_slot_valid = out_valid_reg;
  assign m_rank = out_rank_reg;
  assign m_last_rank = out_last_rank_reg;
  assign m_index = out_index_reg;
  assign done = (state_reg == ST_READY) && (limit_reg == 3'd0) && !group_full_reg && !rank_valid_reg;

endmodule
