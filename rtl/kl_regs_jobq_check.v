`include "kl_defs.vh"
`include "kl_sym_bits.vh"

// Field checks of a DECODE or ENCODE job against its slot's profile, and the
// circular buffer length T. T is counted one base column a cycle through a
// short pipeline: each column keeps Z symbols less its overlaps with the
// shortened range [K-S, K) and the punctured tail [N-P, N), or none when the
// puncture mask covers it. One job is checked at a time, in about 24 cycles.
module kl_regs_jobq_check #(
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                    start,
    input wire [   `KL_TAG_W-1:0] start_tag,
    input wire [`KL_OPCODE_W-1:0] opcode,
    input wire [  `KL_SLOT_W-1:0] slot,
    input wire [  `KL_ITER_W-1:0] max_iter,
    input wire [   `KL_LEN_W-1:0] e,
    input wire [   `KL_LEN_W-1:0] k0,
    input wire [   `KL_LEN_W-1:0] s,
    input wire [   `KL_LEN_W-1:0] p,

    input wire [               `KL_SLOTS-1:0] prof_valid,
    input wire [    `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input wire [       `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input wire [      `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input wire [      `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input wire [`KL_SLOTS*`KL_CRC_TYPE_W-1:0] prof_crc,
    input wire [    `KL_SLOTS*`KL_NB_MAX-1:0] prof_punct,

    output wire                    busy,
    output wire                    done,
    output wire [   `KL_TAG_W-1:0] done_tag,
    output wire [`KL_STATUS_W-1:0] done_status,
    output wire [   `KL_LEN_W-1:0] done_t
);

  localparam integer LW = `KL_LEN_W;
  localparam integer WALK_DEPTH = 3;
  localparam [4:0] WALK_STEPS = 5'd19;
  localparam [LW-1:0] CRC16_BITS = 16;
  localparam [LW-1:0] CRC24_BITS = 24;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PROFILE = 3'd1;
  localparam [2:0] ST_SIZE = 3'd2;
  localparam [2:0] ST_RANGE = 3'd3;
  localparam [2:0] ST_WALK = 3'd4;
  localparam [2:0] ST_FINAL = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;

  reg  [               2:0] state_reg;
  reg  [               4:0] step_reg;

  // job fields
  reg  [     `KL_TAG_W-1:0] tag_reg;
  reg  [  `KL_OPCODE_W-1:0] opcode_reg;
  reg  [    `KL_SLOT_W-1:0] slot_reg;
  reg  [    `KL_ITER_W-1:0] max_iter_reg;
  reg  [            LW-1:0] e_reg;
  reg  [            LW-1:0] k0_reg;
  reg  [            LW-1:0] s_reg;
  reg  [            LW-1:0] p_reg;

  // profile of the slot
  reg                       valid_reg;
  reg  [    `KL_GF_M_W-1:0] m_reg;
  reg  [       `KL_Z_W-1:0] z_reg;
  reg  [      `KL_MB_W-1:0] mb_reg;
  reg  [      `KL_NB_W-1:0] nb_reg;
  reg  [`KL_CRC_TYPE_W-1:0] crc_reg;
  reg  [    `KL_NB_MAX-1:0] punct_reg;

  // code sizes and ranges
  reg  [            LW-1:0] n_reg;
  reg  [            LW-1:0] k_reg;
  reg  [            LW-1:0] parity_reg;
  reg  [            LW-1:0] short_lo_reg;
  reg  [            LW-1:0] tail_lo_reg;
  reg  [            LW-1:0] info_reg;
  reg  [            LW-1:0] info_bits_reg;
  reg                       fields_ok_reg;
  reg                       decode_reg;

  wire                      is_decode = (opcode_reg == `KL_OP_DECODE);
  wire [            LW-1:0] z_wide = {{(LW - `KL_Z_W) {1'b0}}, z_reg};
  assign busy = (state_reg != ST_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      step_reg  <= 5'd0;
    end else begin
      case (state_reg)
        ST_IDLE:    if (start) state_reg <= ST_PROFILE;
        ST_PROFILE: state_reg <= ST_SIZE;
        ST_SIZE:    state_reg <= ST_RANGE;
        ST_RANGE: begin
          state_reg <= ST_WALK;
          step_reg  <= 5'd0;
        end
        ST_WALK: begin
          step_reg <= step_reg + 5'd1;
          if (step_reg == WALK_STEPS - 5'd1) state_reg <= ST_FINAL;
        end
        ST_FINAL:   state_reg <= ST_DONE;
        default:    state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_IDLE && start) begin
      tag_reg      <= start_tag;
      opcode_reg   <= opcode;
      slot_reg     <= slot;
      max_iter_reg <= max_iter;
      e_reg        <= e;
      k0_reg       <= k0;
      s_reg        <= s;
      p_reg        <= p;
    end
  end

  wire [    `KL_GF_M_W-1:0] slot_m    [0:`KL_SLOTS-1];
  wire [       `KL_Z_W-1:0] slot_z    [0:`KL_SLOTS-1];
  wire [      `KL_MB_W-1:0] slot_mb   [0:`KL_SLOTS-1];
  wire [      `KL_NB_W-1:0] slot_nb   [0:`KL_SLOTS-1];
  wire [`KL_CRC_TYPE_W-1:0] slot_crc  [0:`KL_SLOTS-1];
  wire [    `KL_NB_MAX-1:0] slot_punct[0:`KL_SLOTS-1];

  genvar g;
  generate
    for (g = 0; g < `KL_SLOTS; g = g + 1) begin : g_slot
      assign slot_m[g]     = prof_gf_m[g*`KL_GF_M_W+:`KL_GF_M_W];
      assign slot_z[g]     = prof_z[g*`KL_Z_W+:`KL_Z_W];
      assign slot_mb[g]    = prof_mb[g*`KL_MB_W+:`KL_MB_W];
      assign slot_nb[g]    = prof_nb[g*`KL_NB_W+:`KL_NB_W];
      assign slot_crc[g]   = prof_crc[g*`KL_CRC_TYPE_W+:`KL_CRC_TYPE_W];
      assign slot_punct[g] = prof_punct[g*`KL_NB_MAX+:`KL_NB_MAX];
    end
  endgenerate

  always @(posedge clk) begin
    if (state_reg == ST_PROFILE) begin
      valid_reg <= prof_valid[slot_reg];
      m_reg     <= slot_m[slot_reg];
      z_reg     <= slot_z[slot_reg];
      mb_reg    <= slot_mb[slot_reg];
      nb_reg    <= slot_nb[slot_reg];
      crc_reg   <= slot_crc[slot_reg];
      punct_reg <= slot_punct[slot_reg];
    end
  end

  // N, K and N - K, and the checks that need no code size
  wire [`KL_NB_W-1:0] info_columns = nb_reg - {1'b0, mb_reg};
  always @(posedge clk) begin
    if (state_reg == ST_SIZE) begin
      n_reg      <= {{(LW - `KL_NB_W) {1'b0}}, nb_reg} * z_wide;
      k_reg      <= {{(LW - `KL_NB_W) {1'b0}}, info_columns} * z_wide;
      parity_reg <= {{(LW - `KL_MB_W) {1'b0}}, mb_reg} * z_wide;
      decode_reg <= is_decode;
    end
  end

  // shortened and punctured ranges
  always @(posedge clk) begin
    if (state_reg == ST_RANGE) begin
      short_lo_reg <= k_reg - s_reg;
      tail_lo_reg  <= n_reg - p_reg;
      info_reg     <= k_reg - s_reg;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_SIZE) begin
      fields_ok_reg <= (e_reg != {LW{1'b0}}) && (e_reg <= `KL_E_MAX) &&
          (!is_decode || ((max_iter_reg != {`KL_ITER_W{1'b0}}) && (max_iter_reg <= `KL_ITER_MAX)));
    end else if (state_reg == ST_RANGE) begin
      fields_ok_reg <= fields_ok_reg && (s_reg < k_reg) && (p_reg <= parity_reg);
    end
  end

  // information bits, m times (K - S)
  always @(posedge clk) begin
    if (state_reg == ST_WALK && step_reg == 5'd0) begin
      info_bits_reg <= `KL_SYM_BITS(m_reg, info_reg);
    end
  end

  // ---------------------------------------------------------------------------
  // Column walk

  reg  [        LW-1:0] col_lo_reg;
  reg  [        LW-1:0] col_hi_reg;
  reg  [WALK_DEPTH-1:0] walk_valid_reg;
  reg  [  WALK_DEPTH:1] walk_keep_reg;
  reg  [        LW-1:0] short_lo_max_reg;
  reg  [        LW-1:0] short_hi_min_reg;
  reg  [        LW-1:0] tail_lo_max_reg;
  reg  [        LW-1:0] tail_hi_min_reg;
  reg  [        LW-1:0] short_overlap_reg;
  reg  [        LW-1:0] tail_overlap_reg;
  reg  [        LW-1:0] overlap_reg;
  reg  [        LW-1:0] t_reg;

  wire [           3:0] column = step_reg[3:0];
  wire                  walk_issue = (state_reg == ST_WALK) && !step_reg[4];
  wire                  column_kept = ({1'b0, column} < nb_reg) && !punct_reg[column];

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_reg <= {WALK_DEPTH{1'b0}};
    end else begin
      walk_valid_reg <= {walk_valid_reg[WALK_DEPTH-2:0], walk_issue};
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_RANGE) begin
      col_lo_reg <= {LW{1'b0}};
      col_hi_reg <= z_wide;
    end else if (walk_issue) begin
      col_lo_reg <= col_lo_reg + z_wide;
      col_hi_reg <= col_hi_reg + z_wide;
    end
  end

  // stage 1, range ends clipped to the column
  always @(posedge clk) begin
    if (walk_issue) begin
      short_lo_max_reg <= (col_lo_reg > short_lo_reg) ? col_lo_reg : short_lo_reg;
      short_hi_min_reg <= (col_hi_reg < k_reg) ? col_hi_reg : k_reg;
      tail_lo_max_reg  <= (col_lo_reg > tail_lo_reg) ? col_lo_reg : tail_lo_reg;
      tail_hi_min_reg  <= (col_hi_reg < n_reg) ? col_hi_reg : n_reg;
      walk_keep_reg[1] <= column_kept;
    end
  end

  // stage 2, overlaps
  always @(posedge clk) begin
    if (walk_valid_reg[0]) begin
      short_overlap_reg <= (short_hi_min_reg > short_lo_max_reg) ?
          short_hi_min_reg - short_lo_max_reg : {LW{1'b0}};
      tail_overlap_reg <= (tail_hi_min_reg > tail_lo_max_reg) ?
          tail_hi_min_reg - tail_lo_max_reg : {LW{1'b0}};
      walk_keep_reg[2] <= walk_keep_reg[1];
    end
  end

  // stage 3, symbols removed from the column
  always @(posedge clk) begin
    if (walk_valid_reg[1]) begin
      overlap_reg <= short_overlap_reg + tail_overlap_reg;
      walk_keep_reg[3] <= walk_keep_reg[2];
    end
  end

  // stage 4, symbols kept
  always @(posedge clk) begin
    if (state_reg == ST_RANGE) begin
      t_reg <= {LW{1'b0}};
    end else if (walk_valid_reg[2] && walk_keep_reg[3]) begin
      t_reg <= t_reg + (z_wide - overlap_reg);
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict

  reg [`KL_STATUS_W-1:0] status_reg;
  wire crc_short = decode_reg && (crc_reg != 2'd0) &&
      (info_bits_reg <= ((crc_reg == 2'd1) ? CRC16_BITS : CRC24_BITS));

  always @(posedge clk) begin
    if (state_reg == ST_FINAL) begin
      if (!valid_reg) status_reg <= `KL_ST_PROFILE_INVALID;
      else if (!fields_ok_reg || (t_reg == {LW{1'b0}}) || (k0_reg >= t_reg) || crc_short)
        status_reg <= `KL_ST_DESC_INVALID;
      else status_reg <= `KL_ST_OK;
    end
  end

  assign done        = (state_reg == ST_DONE);
  assign done_tag    = tag_reg;
  assign done_status = status_reg;
  assign done_t      = t_reg;

endmodule
