// Formal harness for kl_iter_ctl: success only with a zero syndrome, for
// flooding and layered jobs, and layers only after the layer before drained
`include "kl_defs.vh"

module kl_iter_ctl_fv #(
    parameter integer LANES   = 8,
    parameter integer EDGES   = 2048,
    parameter integer MSG_W   = 4,
    parameter integer EDGE_AW = $clog2(EDGES / LANES),
    parameter integer GF_M_MAX = 4,
    // largest Mb and Z of a job's profile, smaller than the build's only in
    // the layered cover search
    parameter integer MB_LIMIT = `KL_MB_MAX,
    parameter integer Z_LIMIT  = `KL_Z_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic                    fe_job_valid,
    input logic [   `KL_TAG_W-1:0] fe_job_tag,
    input logic [  `KL_RING_W-1:0] fe_job_ring,
    input logic [  `KL_SLOT_W-1:0] fe_job_slot,
    input logic [  `KL_ITER_W-1:0] fe_job_max_iter,
    input logic [   `KL_LEN_W-1:0] fe_job_s,
    input logic [  `KL_ADDR_W-1:0] fe_job_dst,
    input logic                    fe_job_half,
    input logic [`KL_STATUS_W-1:0] fe_job_status,
    input logic [   `KL_RINGS-1:0] abort_ring,

    input logic [             `KL_SLOTS-1:0] prof_valid,
    input logic [             `KL_SLOTS-1:0] prof_busy,
    input logic [   `KL_SLOTS*`KL_GEN_W-1:0] prof_gen,
    input logic [  `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input logic [     `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input logic [    `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input logic [    `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input logic [  `KL_SLOTS*`KL_CIRC_W-1:0] prof_ncirc,
    input logic [`KL_SLOTS*`KL_PHASES*8-1:0] prof_phase_start,
    input logic [             `KL_SLOTS-1:0] prof_layered,
    input logic [       `KL_ROW_ENTRY_W-1:0] list_a_row_entry,
    input logic [       `KL_COL_ENTRY_W-1:0] list_a_col_entry,

    input logic                     tbl_load_ready,
    input logic                     tbl_load_done,
    input logic [              3:0] tbl_tag_valid,
    input logic [ 4*`KL_SLOT_W-1:0] tbl_tag_slot,
    input logic [  4*`KL_GEN_W-1:0] tbl_tag_gen,
    input logic [4*`KL_PHASE_W-1:0] tbl_tag_phase,
    input logic [              3:0] tbl_loading,

    input logic             step_ready,
    input logic             mm_idle,
    input logic             cn_syn_valid,
    input logic [LANES-1:0] cn_syn_nonzero,
    input logic             cn_out_valid,
    input logic             cn_out_changed,
    input logic             out_job_ready,
    input logic             dec_release_valid
);

  localparam integer LANE_W = $clog2(LANES);
  localparam integer SYN_W = 10;
  localparam integer COUNT_W = 12;
  localparam integer FE_FIELDS_W = `KL_TAG_W + `KL_RING_W + `KL_SLOT_W + `KL_ITER_W + `KL_LEN_W +
      `KL_ADDR_W + 1 + `KL_STATUS_W;
  localparam [1:0] STEP_CN = 2'd0;
  localparam [1:0] STEP_VN = 2'd1;
  localparam [1:0] STEP_CHECK = 2'd2;
  localparam [1:0] STEP_LAYER = 2'd3;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_BUILD = 3'd1;
  localparam [2:0] ST_SETTLE = 3'd2;
  localparam [2:0] ST_SETUP = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_ABORT = 3'd5;
  localparam [2:0] ST_OUT = 3'd6;
  localparam [`KL_STATUS_W-1:0] STATUS_OK = `KL_ST_OK;
  localparam [`KL_STATUS_W-1:0] STATUS_NOT_CONVERGED = `KL_ST_NOT_CONVERGED;
  localparam [`KL_STATUS_W-1:0] STATUS_ABORTED = `KL_ST_ABORTED;
  localparam [`KL_ITER_W-1:0] ITER_ONE = 1;

  // unit under proof
  logic                    fe_job_ready;
  logic                    ch_release_valid;
  logic                    ch_release_half;
  logic [  `KL_SLOT_W-1:0] list_a_slot;
  logic [  `KL_CIRC_W-1:0] list_a_index;
  logic [             1:0] tbl_sel_bank;
  logic                    tbl_load_valid;
  logic                    tbl_load_set;
  logic                    tbl_load_bank;
  logic [  `KL_SLOT_W-1:0] tbl_load_slot;
  logic [   `KL_GEN_W-1:0] tbl_load_gen;
  logic [ `KL_PHASE_W-1:0] tbl_load_phase;
  logic                    tbl_load_cancel;
  logic                    step_valid;
  logic [             1:0] step_kind;
  logic                    step_first_pass;
  logic                    step_syn;
  logic                    step_half;
  logic [     EDGE_AW-1:0] step_base;
  logic [   `KL_COL_W-1:0] step_col;
  logic [ `KL_SHIFT_W-1:0] step_shift;
  logic [ GF_M_MAX-1:0] step_label;
  logic [     `KL_Z_W-1:0] step_z;
  logic [     `KL_Z_W-1:0] step_z0;
  logic                    step_node_start;
  logic                    step_node_end;
  logic [   `KL_DEG_W-1:0] step_edge;
  logic [   `KL_DEG_W-1:0] step_degree;
  logic [  `KL_GF_M_W-1:0] gf_m;
  logic                    out_job_valid;
  logic [   `KL_TAG_W-1:0] out_job_tag;
  logic [  `KL_RING_W-1:0] out_job_ring;
  logic [  `KL_SLOT_W-1:0] out_job_slot;
  logic [`KL_STATUS_W-1:0] out_job_status;
  logic [  `KL_ITER_W-1:0] out_job_iterations;
  logic [`KL_WEIGHT_W-1:0] out_job_weight;
  logic [   `KL_LEN_W-1:0] out_job_s;
  logic [  `KL_ADDR_W-1:0] out_job_dst;
  logic                    busy;

  kl_iter_ctl #(
      .LANES  (LANES),
      .EDGES  (EDGES),
      .MSG_W   (MSG_W),
      .EDGE_AW (EDGE_AW),
      .GF_M_MAX(GF_M_MAX)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_en             (1'b0),
      .s_fe_job_valid      (fe_job_valid),
      .s_fe_job_ready      (fe_job_ready),
      .s_fe_job_tag        (fe_job_tag),
      .s_fe_job_ring       (fe_job_ring),
      .s_fe_job_slot       (fe_job_slot),
      .s_fe_job_max_iter   (fe_job_max_iter),
      .s_fe_job_s          (fe_job_s),
      .s_fe_job_dst        (fe_job_dst),
      .s_fe_job_half       (fe_job_half),
      .s_fe_job_status     (fe_job_status),
      .ch_release_valid    (ch_release_valid),
      .ch_release_half     (ch_release_half),
      .abort_ring          (abort_ring),
      .prof_valid          (prof_valid),
      .prof_busy           (prof_busy),
      .prof_gen            (prof_gen),
      .prof_gf_m           (prof_gf_m),
      .prof_z              (prof_z),
      .prof_mb             (prof_mb),
      .prof_nb             (prof_nb),
      .prof_ncirc          (prof_ncirc),
      .prof_phase_start    (prof_phase_start),
      .prof_layered        (prof_layered),
      .list_a_slot         (list_a_slot),
      .list_a_index        (list_a_index),
      .list_a_row_entry    (list_a_row_entry),
      .list_a_col_entry    (list_a_col_entry),
      .tbl_sel_bank        (tbl_sel_bank),
      .m_tbl_load_valid    (tbl_load_valid),
      .m_tbl_load_ready    (tbl_load_ready),
      .m_tbl_load_set      (tbl_load_set),
      .m_tbl_load_bank     (tbl_load_bank),
      .m_tbl_load_slot     (tbl_load_slot),
      .m_tbl_load_gen      (tbl_load_gen),
      .m_tbl_load_phase    (tbl_load_phase),
      .m_tbl_load_cancel   (tbl_load_cancel),
      .m_tbl_load_done     (tbl_load_done),
      .tbl_tag_valid       (tbl_tag_valid),
      .tbl_tag_slot        (tbl_tag_slot),
      .tbl_tag_gen         (tbl_tag_gen),
      .tbl_tag_phase       (tbl_tag_phase),
      .tbl_loading         (tbl_loading),
      .m_step_valid        (step_valid),
      .m_step_ready        (step_ready),
      .m_step_kind         (step_kind),
      .m_step_first_pass   (step_first_pass),
      .m_step_syn          (step_syn),
      .m_step_half         (step_half),
      .m_step_base         (step_base),
      .m_step_col          (step_col),
      .m_step_shift        (step_shift),
      .m_step_label        (step_label),
      .m_step_z            (step_z),
      .m_step_z0           (step_z0),
      .m_step_node_start   (step_node_start),
      .m_step_node_end     (step_node_end),
      .m_step_edge         (step_edge),
      .m_step_degree       (step_degree),
      .mm_idle             (mm_idle),
      .gf_m                (gf_m),
      .cn_syn_valid        (cn_syn_valid),
      .cn_syn_nonzero      (cn_syn_nonzero),
      .cn_out_valid        (cn_out_valid),
      .cn_out_changed      (cn_out_changed),
      .m_out_job_valid     (out_job_valid),
      .m_out_job_ready     (out_job_ready),
      .m_out_job_tag       (out_job_tag),
      .m_out_job_ring      (out_job_ring),
      .m_out_job_slot      (out_job_slot),
      .m_out_job_status    (out_job_status),
      .m_out_job_iterations(out_job_iterations),
      .m_out_job_weight    (out_job_weight),
      .m_out_job_s         (out_job_s),
      .m_out_job_dst       (out_job_dst),
      .dec_release_valid   (dec_release_valid),
      .busy                (busy),
      .table_wait          ()
  );

  // reset in the first cycle
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  wire live = !init_reg && rst_n;

  a_reset_first :
  assume property (@(posedge clk) !init_reg || !rst_n);

  // frontend job handshake
  logic fe_wait_reg;
  logic [FE_FIELDS_W-1:0] fe_fields_reg;
  wire [FE_FIELDS_W-1:0] fe_fields = {
    fe_job_tag,
    fe_job_ring,
    fe_job_slot,
    fe_job_max_iter,
    fe_job_s,
    fe_job_dst,
    fe_job_half,
    fe_job_status
  };
  wire fe_take = fe_job_valid && fe_job_ready;

  always_ff @(posedge clk) begin
    fe_wait_reg   <= rst_n && fe_job_valid && !fe_job_ready;
    fe_fields_reg <= fe_fields;
  end

  a_fe_hold :
  assume property (@(posedge clk) !(live && fe_wait_reg) ||
                   (fe_job_valid && fe_fields == fe_fields_reg));

  // profile of a taken job is legal
  wire [`KL_Z_W-1:0] fe_z = prof_z[fe_job_slot*`KL_Z_W+:`KL_Z_W];
  wire [`KL_MB_W-1:0] fe_mb = prof_mb[fe_job_slot*`KL_MB_W+:`KL_MB_W];
  wire [`KL_NB_W-1:0] fe_nb = prof_nb[fe_job_slot*`KL_NB_W+:`KL_NB_W];
  wire [`KL_CIRC_W-1:0] fe_ncirc = prof_ncirc[fe_job_slot*`KL_CIRC_W+:`KL_CIRC_W];
  wire fe_profile_legal = (fe_z >= 16) && (fe_z <= Z_LIMIT) && (fe_z[LANE_W-1:0] == '0) &&
      (fe_z[3:0] == 4'd0) && (fe_mb >= 2) && (fe_mb <= MB_LIMIT) && (fe_nb > fe_mb) &&
      (fe_nb <= `KL_NB_MAX) && (fe_ncirc >= 1) && (fe_ncirc <= `KL_CIRC_MAX) &&
      (fe_ncirc * fe_z <= EDGES);

  a_fe_profile :
  assume property (@(posedge clk) !(live && fe_take) || fe_profile_legal);

  // ---------------------------------------------------------------------
  // Lane side: one syndrome result per row group issued with step_syn

  logic [SYN_W-1:0] syn_pending_reg;
  logic [COUNT_W-1:0] pass_results_reg;
  logic [`KL_WEIGHT_W-1:0] pass_weight_reg;
  logic [COUNT_W-1:0] job_groups_reg;
  logic job_decoding_reg;
  logic [`KL_STATUS_W-1:0] job_status_reg;

  wire step_take = step_valid && step_ready;
  wire syn_issue = step_take && step_node_end && step_syn;
  logic [`KL_WEIGHT_W-1:0] result_weight;

  always_comb begin
    result_weight = '0;
    for (int lane = 0; lane < LANES; lane++) result_weight += cn_syn_nonzero[lane];
  end

  a_syn_after_issue :
  assume property (@(posedge clk) !(live && cn_syn_valid) || syn_pending_reg != '0);

  // The results of a pass are counted from the unit's pass start. The count
  // must reach one per row group of the code, so a pass that started late or
  // skipped a group shows up as a short count.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      syn_pending_reg  <= '0;
      pass_results_reg <= '0;
      pass_weight_reg  <= '0;
    end else begin
      syn_pending_reg <= syn_pending_reg + syn_issue - cn_syn_valid;
      if (dut.pass_start) begin
        pass_results_reg <= '0;
        pass_weight_reg  <= '0;
      end else if (cn_syn_valid) begin
        pass_results_reg <= pass_results_reg + 1'b1;
        pass_weight_reg  <= pass_weight_reg + result_weight;
      end
    end
  end

  logic job_layered_reg;
  logic [`KL_MB_W-1:0] job_rows_reg;
  logic [COUNT_W-1:0] job_blocks_reg;

  always_ff @(posedge clk) begin
    if (fe_take) begin
      job_groups_reg   <= fe_mb * (fe_z >> LANE_W);
      job_decoding_reg <= (fe_job_status == STATUS_OK);
      job_status_reg   <= fe_job_status;
      job_layered_reg  <= prof_layered[fe_job_slot];
      job_rows_reg     <= fe_mb;
      job_blocks_reg   <= fe_z >> LANE_W;
    end
  end

  // ---------------------------------------------------------------------
  // Memory side: a step was taken and mm_idle has not been high since. A lane
  // output belongs to such a step, so no output of a layer comes after the
  // layer drained.

  logic mm_busy_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) mm_busy_reg <= 1'b0;
    else if (step_take) mm_busy_reg <= 1'b1;
    else if (mm_idle) mm_busy_reg <= 1'b0;
  end

  a_out_after_step :
  assume property (@(posedge clk) !(live && cn_out_valid) || mm_busy_reg);

  // ---------------------------------------------------------------------
  // Layer record: the row and iteration of every layer by our own count, and
  // clean layers in a row. A layer is clean when it runs in iteration 2 or
  // later, all of its row groups returned a zero syndrome and no lane output
  // changed a decision. It is closed by the next pass start or the output.

  logic [`KL_ROW_W-1:0] layer_row_reg;
  logic [`KL_ITER_W-1:0] layer_iter_reg;
  logic layer_any_reg;
  logic layer_open_reg;
  logic last_layer_reg;
  logic layer_first_reg;
  logic layer_changed_reg;
  logic [`KL_MB_W-1:0] clean_run_reg;

  wire layer_start = dut.pass_start && dut.kind_reg == STEP_LAYER;
  wire [`KL_MB_W-1:0] layer_row_next1 = {1'b0, layer_row_reg} + 1'b1;
  wire row_wraps = (layer_row_next1 == job_rows_reg);
  wire [`KL_ROW_W-1:0] next_row = !layer_any_reg || row_wraps ? '0 : layer_row_next1[`KL_ROW_W-1:0];
  wire [`KL_ITER_W-1:0] next_iter = !layer_any_reg ? ITER_ONE :
      row_wraps ? layer_iter_reg + 1'b1 : layer_iter_reg;
  wire layer_clean = (layer_iter_reg != ITER_ONE) && pass_results_reg == job_blocks_reg &&
      pass_weight_reg == '0 && !layer_changed_reg;
  wire [`KL_MB_W-1:0] window_now = layer_clean ? clean_run_reg + 1'b1 : '0;
  wire [`KL_MB_W-1:0] window_seen = layer_open_reg ? window_now : clean_run_reg;
  wire layer_close = layer_open_reg && (dut.pass_start || out_job_valid);

  always_ff @(posedge clk) begin
    if (!rst_n || fe_take) begin
      layer_any_reg   <= 1'b0;
      layer_open_reg  <= 1'b0;
      last_layer_reg  <= 1'b0;
      layer_first_reg <= 1'b0;
      clean_run_reg   <= '0;
    end else begin
      if (layer_close) clean_run_reg <= window_now;
      if (dut.pass_start) begin
        layer_open_reg <= layer_start;
        last_layer_reg <= layer_start;
      end else if (out_job_valid) begin
        layer_open_reg <= 1'b0;
      end
      if (layer_start) begin
        layer_any_reg   <= 1'b1;
        layer_first_reg <= 1'b1;
      end else if (step_take) begin
        layer_first_reg <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (layer_start) begin
      layer_row_reg     <= next_row;
      layer_iter_reg    <= next_iter;
      layer_changed_reg <= 1'b0;
    end else if (cn_out_valid && cn_out_changed) begin
      layer_changed_reg <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Properties

  wire decoded = out_job_valid && job_decoding_reg &&
      (out_job_status == STATUS_OK || out_job_status == STATUS_NOT_CONVERGED);

  wire ok_out = out_job_valid && out_job_status == STATUS_OK;
  wire layer_ended = job_layered_reg && last_layer_reg;

  // OK leaves only after a whole syndrome pass, or for a layered job a whole
  // layer, came back all zero
  p_ok_zero_syndrome :
  assert property (@(posedge clk) !(live && ok_out) ||
                   (job_decoding_reg && pass_weight_reg == '0 && syn_pending_reg == '0 &&
                    (pass_results_reg == job_groups_reg ||
                     (layer_ended && pass_results_reg == job_blocks_reg))));

  // a layered job that stops at a layer has had Mb clean layers in a row and
  // reports the iteration of the last one
  p_layered_ok_window :
  assert property (@(posedge clk) !(live && ok_out && layer_ended) || window_seen == job_rows_reg);

  p_layered_ok_iterations :
  assert property (@(posedge clk) !(live && ok_out && layer_ended) ||
                   out_job_iterations == layer_iter_reg);

  // layers run in row order, one round an iteration
  p_layer_order :
  assert property (@(posedge clk) !(live && layer_start) ||
                   (dut.layer == next_row && dut.iter_reg == next_iter));

  // the first step of a layer comes after mm_idle followed the last step
  p_layer_after_drain :
  assert property (@(posedge clk) !(live && layer_first_reg && step_take) || !mm_busy_reg);

  // a decoded job reports the weight of its last syndrome pass
  p_weight_matches :
  assert property (@(posedge clk) !(live && decoded) || out_job_weight == pass_weight_reg);

  p_not_converged_nonzero :
  assert property (@(posedge clk) !(live && decoded && out_job_status == STATUS_NOT_CONVERGED) ||
                   (pass_weight_reg != '0 && pass_results_reg == job_groups_reg));

  // a job that failed in the frontend keeps its status
  p_error_passes :
  assert property (@(posedge clk) !(live && out_job_valid && !job_decoding_reg) ||
                   out_job_status == job_status_reg);

  // ---------------------------------------------------------------------
  // Invariants that make the proof inductive, each proven like the above

  wire [2:0] state = dut.state_reg;
  wire in_run = (state == ST_RUN);
  wire pass_syn = dut.pass_syn;
  wire walk_active = dut.u_steps.walk_active_reg;
  wire walk_cn = (dut.u_steps.walk_kind_reg != STEP_VN);
  wire [`KL_NB_W-1:0] walk_node = dut.u_steps.walk_node_reg;
  wire [`KL_Z_W-1:0] walk_z0 = dut.u_steps.walk_z0_reg;
  wire [`KL_Z_W-1:0] job_z = dut.job_z_reg;
  wire [`KL_MB_W-1:0] job_mb = dut.job_mb_reg;
  wire [`KL_Z_W-1:0] job_blocks = job_z >> LANE_W;
  wire pipe_empty = !dut.u_steps.s1_valid_reg && !dut.u_steps.s2_valid_reg &&
      !dut.u_steps.s3_valid_reg;

  wire run_layer = (dut.kind_reg == STEP_LAYER);
  wire [COUNT_W-1:0] pass_groups = run_layer ? job_blocks_reg : job_groups_reg;

  // row groups the walker has still to end, of one row in a layer
  wire [COUNT_W-1:0] walk_left = !walk_active ? '0 :
      (run_layer ? '0 : (job_mb - 1'b1 - walk_node) * job_blocks) + job_blocks -
      (walk_z0 >> LANE_W);

  // syn row-group ends in the lookup pipeline
  wire [1:0] pipe_ends =
      (dut.u_steps.s1_valid_reg && dut.u_steps.s1_node_end_reg && dut.u_steps.s1_syn_reg) +
      (dut.u_steps.s2_valid_reg && dut.u_steps.s2_node_end_reg && dut.u_steps.s2_syn_reg) +
      (dut.u_steps.s3_valid_reg && dut.u_steps.s3_node_end_reg && dut.u_steps.s3_syn_reg);

  wire [`KL_WEIGHT_W-1:0] weight_seen = dut.weight_reg +
      (dut.syn_count_valid_reg ? dut.syn_count_reg : '0);

  i_encodings :
  assert property (@(posedge clk) !live || state <= ST_OUT);

  i_aborting_states :
  assert property (@(posedge clk) !(live && dut.aborting_reg) ||
                   state == ST_BUILD || state == ST_ABORT);

  i_decoding :
  assert property (@(posedge clk) !live || state == ST_IDLE || state == ST_OUT || job_decoding_reg);

  i_pending :
  assert property (@(posedge clk) !live || syn_pending_reg == dut.syn_outstanding_reg);

  i_quiet_between_passes :
  assert property (@(posedge clk) !live || state == ST_RUN || state == ST_ABORT ||
                   (syn_pending_reg == '0 && !dut.syn_count_valid_reg && !walk_active &&
                    pipe_empty));

  i_run_not_stopping :
  assert property (@(posedge clk) !(live && in_run) ||
                   (!dut.aborting_reg && !dut.u_steps.walk_stop_reg));

  i_job_profile :
  assert property (@(posedge clk) !(live && state != ST_IDLE) ||
                   (job_z >= 16 && job_z <= Z_LIMIT && job_z[3:0] == 4'd0 &&
                    job_mb >= 2 && job_mb <= MB_LIMIT &&
                    job_groups_reg == job_mb * job_blocks && job_blocks_reg == job_blocks &&
                    job_rows_reg == job_mb));

  i_walk_range :
  assert property (@(posedge clk) !(live && in_run && walk_active && walk_cn) ||
                   (walk_node < job_mb && walk_z0 < job_z && walk_z0[LANE_W-1:0] == '0));

  i_walk_pass :
  assert property (@(posedge clk) !(live && in_run) ||
                   (dut.u_steps.walk_kind_reg == dut.kind_reg &&
                    dut.u_steps.walk_syn_reg == pass_syn &&
                    (!dut.u_steps.s1_valid_reg || (dut.u_steps.s1_syn_reg == pass_syn &&
                                                   dut.u_steps.s1_kind_reg == dut.kind_reg)) &&
                    (!dut.u_steps.s2_valid_reg || (dut.u_steps.s2_syn_reg == pass_syn &&
                                                   dut.u_steps.s2_kind_reg == dut.kind_reg)) &&
                    (!dut.u_steps.s3_valid_reg || (dut.u_steps.s3_syn_reg == pass_syn &&
                                                   dut.u_steps.s3_kind_reg == dut.kind_reg))));

  i_table_pass_clean :
  assert property (@(posedge clk) !(live && in_run && !pass_syn) ||
                   (syn_pending_reg == '0 && !dut.syn_count_valid_reg &&
                    pass_results_reg == '0 && pass_weight_reg == '0));

  i_groups_accounted :
  assert property (@(posedge clk) !(live && in_run && pass_syn) ||
                   (pass_results_reg <= pass_groups && syn_pending_reg <= pass_groups &&
                    walk_left <= pass_groups &&
                    pass_results_reg + syn_pending_reg + pipe_ends + walk_left ==
                    pass_groups));

  // the weight of a layer in iteration 1 is not summed
  wire weight_masked = run_layer && dut.iter_reg == ITER_ONE;

  i_weight_accounted :
  assert property (@(posedge clk) !(live && in_run && pass_syn) ||
                   ((weight_masked ? dut.weight_reg == '0 : weight_seen == pass_weight_reg) &&
                    (!dut.syn_count_valid_reg || dut.syn_count_reg <= LANES) &&
                    pass_weight_reg <= pass_results_reg * LANES));

  wire [`KL_STATUS_W-1:0] out_status = dut.out_status_reg;
  wire between_passes = (state == ST_SETTLE || state == ST_SETUP);
  wire in_job = (state != ST_IDLE && state != ST_OUT);
  wire [`KL_ROW_W-1:0] unit_layer = dut.u_layer.layer_reg;
  wire [`KL_MB_W-1:0] unit_clean = dut.u_layer.clean_count_reg;
  wire unit_changed = dut.u_layer.changed_reg;

  i_job_kind :
  assert property (@(posedge clk) !(live && in_job && job_decoding_reg) ||
                   ((dut.kind_reg != STEP_LAYER || job_layered_reg) &&
                    (dut.kind_reg == STEP_LAYER || dut.kind_reg == STEP_CHECK ||
                     !job_layered_reg)));

  i_drained :
  assert property (@(posedge clk) !live || state == ST_RUN || state == ST_ABORT || !mm_busy_reg);

  i_first_step_drained :
  assert property (@(posedge clk) !(live && layer_first_reg) || !mm_busy_reg);

  i_layer_fresh :
  assert property (@(posedge clk) !(live && in_job && job_decoding_reg && !layer_any_reg) ||
                   (!layer_open_reg && !last_layer_reg && !layer_first_reg &&
                    clean_run_reg == '0 && (!run_layer || (unit_layer == '0 &&
                    dut.iter_reg == ITER_ONE && unit_clean == '0))));

  i_build_fresh :
  assert property (@(posedge clk) !(live && state == ST_BUILD) || !layer_any_reg);

  i_flooding_no_layer :
  assert property (@(posedge clk) !(live && in_job && job_decoding_reg && !job_layered_reg) ||
                   !layer_any_reg);

  i_layer_in_pass :
  assert property (@(posedge clk) !(live && in_run) ||
                   (last_layer_reg == run_layer && layer_open_reg == run_layer));

  i_layer_running :
  assert property (@(posedge clk) !(live && in_run && run_layer) ||
                   (layer_any_reg && unit_layer == layer_row_reg && layer_row_reg < job_mb &&
                    dut.iter_reg == layer_iter_reg && unit_clean == clean_run_reg &&
                    clean_run_reg < job_rows_reg &&
                    (layer_iter_reg == ITER_ONE ? !unit_changed :
                     unit_changed == layer_changed_reg)));

  i_layer_between :
  assert property (@(posedge clk) !(live && between_passes && run_layer) ||
                   (layer_any_reg ?
                    (layer_open_reg && last_layer_reg && layer_row_reg < job_mb &&
                     unit_layer == next_row && dut.iter_reg == next_iter &&
                     unit_clean == window_now && window_now < job_rows_reg) :
                    (!layer_open_reg && !last_layer_reg && unit_layer == '0 &&
                     dut.iter_reg == ITER_ONE && unit_clean == '0)));

  i_out_decoded :
  assert property (@(posedge clk) !(live && state == ST_OUT && job_decoding_reg) ||
                   ((out_status == STATUS_OK || out_status == STATUS_NOT_CONVERGED ||
                     out_status == STATUS_ABORTED) &&
                    (out_status == STATUS_ABORTED ||
                     (dut.out_weight_reg == pass_weight_reg && syn_pending_reg == '0 &&
                      pass_results_reg == (layer_ended ? job_blocks_reg : job_groups_reg) &&
                      ((dut.out_status_reg == STATUS_OK) == (pass_weight_reg == '0)) &&
                      (!layer_ended || (out_status == STATUS_OK &&
                                        window_seen == job_rows_reg &&
                                        dut.out_iter_reg == layer_iter_reg))))));

  i_out_error :
  assert property (@(posedge clk) !(live && state == ST_OUT && !job_decoding_reg) ||
                   (dut.out_status_reg == job_status_reg && job_status_reg != STATUS_OK));

  // The list copies sit behind clock gates, which the proof reads as
  // enables. A shadow of every entry, loaded on the write enable alone, shows
  // that the gated flops load on a write and hold otherwise.
  localparam integer ROWS = `KL_MB_MAX;
  localparam integer COLS = `KL_NB_MAX;

  logic [ROWS-1:0] row_written_reg = '0;
  logic [COLS-1:0] col_written_reg = '0;
  logic [`KL_CIRC_W+`KL_DEG_W-1:0] row_shadow_reg[ROWS];
  logic [`KL_CIRC_W+`KL_VDEG_W-1:0] col_shadow_reg[COLS];
  logic [ROWS-1:0] row_copy_ok;
  logic [COLS-1:0] col_copy_ok;

  wire build_active = dut.u_steps.build_active_reg;
  wire [`KL_CIRC_W-1:0] build_index = dut.u_steps.build_index_reg;
  wire [`KL_ROW_W-1:0] build_row = dut.u_steps.build_row_reg;
  wire [`KL_COL_W-1:0] build_col = dut.u_steps.build_col_reg;
  wire row_entry_last = list_a_row_entry[`KL_RE_LAST_BIT];
  wire col_entry_first = list_a_col_entry[`KL_CE_FIRST_BIT];

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) begin
      if (build_active && row_entry_last && build_row == row) begin
        row_written_reg[row] <= 1'b1;
        row_shadow_reg[row]  <= {build_index, list_a_row_entry[`KL_RE_DEG_LSB+:`KL_DEG_W]};
      end
    end
    for (int col = 0; col < COLS; col++) begin
      if (build_active && col_entry_first && build_col == col) begin
        col_written_reg[col] <= 1'b1;
        col_shadow_reg[col]  <= {build_index, list_a_col_entry[`KL_CE_DEG_LSB+:`KL_VDEG_W]};
      end
    end
  end

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      row_copy_ok[row] = !row_written_reg[row] ||
          row_shadow_reg[row] == {dut.u_steps.row_last_mem[row], dut.u_steps.row_degree_mem[row]};
    end
    for (int col = 0; col < COLS; col++) begin
      col_copy_ok[col] = !col_written_reg[col] ||
          col_shadow_reg[col] == {dut.u_steps.col_first_mem[col], dut.u_steps.col_degree_mem[col]};
    end
  end

  i_list_copies :
  assert property (@(posedge clk) &row_copy_ok && &col_copy_ok);

  // Reachability, in two searches that each stay short. The flooding one
  // keeps to flooding jobs. The layered one keeps to small profiles, with no
  // reset after the first cycle, no abort and a memory that takes every step.
`ifdef KL_FV_LAYERED_COVER
  a_cover_no_reset :
  assume property (@(posedge clk) init_reg || rst_n);

  a_cover_no_abort :
  assume property (@(posedge clk) abort_ring == '0);

  a_cover_step_ready :
  assume property (@(posedge clk) step_ready);

  c_layered_converged :
  cover property (@(posedge clk) live && ok_out && layer_ended);

  c_layered_window_across_iterations :
  cover property (@(posedge clk) live && ok_out && layer_ended &&
                  layer_row_next1 != job_rows_reg);

  c_layered_after_check :
  cover property (@(posedge clk) live && decoded && job_layered_reg && !last_layer_reg);

  c_layer_change_not_clean :
  cover property (@(posedge clk) live && layer_close && layer_iter_reg != ITER_ONE &&
                  clean_run_reg != '0 && pass_results_reg == job_blocks_reg &&
                  pass_weight_reg == '0 && layer_changed_reg);
`elsif KL_FV_FLOODING_COVER
  a_flooding_cover :
  assume property (@(posedge clk) !(live && fe_take) || !prof_layered[fe_job_slot]);

  c_row_copy_write :
  cover property (@(posedge clk) live && dut.u_steps.row_write && build_row == 3'd1);

  c_col_copy_write :
  cover property (@(posedge clk) live && dut.u_steps.col_write && build_col == 4'd2);

  c_converged :
  cover property (@(posedge clk) live && decoded && out_job_status == STATUS_OK);

  c_not_converged :
  cover property (@(posedge clk) live && decoded && out_job_status == STATUS_NOT_CONVERGED);
`endif

endmodule
