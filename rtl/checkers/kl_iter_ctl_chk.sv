// Assertions for kl_iter_ctl
`include "kl_defs.vh"

module kl_iter_ctl_chk #(
    parameter integer LANES   = 16,
    parameter integer EDGE_AW = 9,
    parameter integer SYN_W   = 10,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,

    // frontend job and channel half
    input wire                    s_fe_job_valid,
    input wire                    s_fe_job_ready,
    input wire [   `KL_TAG_W-1:0] s_fe_job_tag,
    input wire [  `KL_SLOT_W-1:0] s_fe_job_slot,
    input wire [  `KL_ITER_W-1:0] s_fe_job_max_iter,
    input wire                    s_fe_job_half,
    input wire [`KL_STATUS_W-1:0] s_fe_job_status,
    input wire                    ch_release_valid,

    // profiles and lane tables
    input wire [         `KL_SLOTS-1:0] prof_valid,
    input wire [         `KL_SLOTS-1:0] prof_busy,
    input wire [ `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input wire [`KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input wire [                   1:0] tbl_sel_bank,
    input wire                          m_tbl_load_valid,
    input wire                          m_tbl_load_ready,
    input wire                          m_tbl_load_set,
    input wire                          m_tbl_load_bank,
    input wire [        `KL_SLOT_W-1:0] m_tbl_load_slot,
    input wire [         `KL_GEN_W-1:0] m_tbl_load_gen,
    input wire [       `KL_PHASE_W-1:0] m_tbl_load_phase,
    input wire                          m_tbl_load_cancel,
    input wire                          m_tbl_load_done,
    input wire [                   3:0] tbl_tag_valid,
    input wire [      4*`KL_SLOT_W-1:0] tbl_tag_slot,
    input wire [       4*`KL_GEN_W-1:0] tbl_tag_gen,
    input wire [     4*`KL_PHASE_W-1:0] tbl_tag_phase,
    input wire [                   3:0] tbl_loading,
    input wire [         `KL_RINGS-1:0] abort_ring,

    // steps
    input wire                   m_step_valid,
    input wire                   m_step_ready,
    input wire [            1:0] m_step_kind,
    input wire                   m_step_first_pass,
    input wire                   m_step_syn,
    input wire                   m_step_half,
    input wire [    EDGE_AW-1:0] m_step_base,
    input wire [  `KL_COL_W-1:0] m_step_col,
    input wire [`KL_SHIFT_W-1:0] m_step_shift,
    input wire [GF_M_MAX-1:0] m_step_label,
    input wire [    `KL_Z_W-1:0] m_step_z0,
    input wire                   m_step_node_start,
    input wire                   m_step_node_end,
    input wire [  `KL_DEG_W-1:0] m_step_edge,
    input wire [  `KL_DEG_W-1:0] m_step_degree,
    input wire                   cn_syn_valid,
    input wire [      LANES-1:0] cn_syn_nonzero,

    // decoded job
    input wire                    m_out_job_valid,
    input wire                    m_out_job_ready,
    input wire [   `KL_TAG_W-1:0] m_out_job_tag,
    input wire [`KL_STATUS_W-1:0] m_out_job_status,
    input wire [  `KL_ITER_W-1:0] m_out_job_iterations,
    input wire [`KL_WEIGHT_W-1:0] m_out_job_weight,

    // internal
    input wire                  pass_start,
    input wire [           2:0] state_reg,
    input wire [`KL_ITER_W-1:0] iter_reg,
    input wire                  dec_owned_reg,
    input wire                  load_busy_reg,
    input wire                  load_next_reg,
    input wire [`KL_RING_W-1:0] load_ring_reg,
    input wire [`KL_SLOT_W-1:0] load_slot_reg,
    input wire                  cancel_now,
    input wire                  fe_same,
    input wire                  selecting,
    input wire                  pass_set,
    input wire                  pick_bank,
    input wire [`KL_SLOT_W-1:0] job_slot_reg,
    input wire [ `KL_GEN_W-1:0] job_gen_reg,
    input wire [`KL_PHASE_W-1:0] phase_reg,
    input wire [     SYN_W-1:0] syn_outstanding_reg,
    input wire                  list_valid_reg,
    input wire [`KL_SLOT_W-1:0] list_slot_reg,
    input wire                  build_done
);

  // checks begin at the first reset edge
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  wire checked_rst_n = rst_n && reset_seen;

  localparam [1:0] STEP_VN = 2'd1;
  localparam [1:0] STEP_CHECK = 2'd2;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_ABORT = 3'd5;
  localparam [2:0] ST_OUT = 3'd6;
  localparam [`KL_STATUS_W-1:0] STATUS_OK = `KL_ST_OK;
  localparam [`KL_STATUS_W-1:0] STATUS_NOT_CONVERGED = `KL_ST_NOT_CONVERGED;
  localparam [`KL_ITER_W-1:0] ITER_ONE = 1;

  // handshakes
  a_fe_job_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (s_fe_job_valid && !s_fe_job_ready) |=> s_fe_job_valid &&
      $stable(
      {s_fe_job_tag, s_fe_job_slot, s_fe_job_max_iter, s_fe_job_half, s_fe_job_status}
  ))
  else $error("kl_iter_ctl: frontend job changed while waiting");

  a_out_job_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (m_out_job_valid && !m_out_job_ready) |=> m_out_job_valid &&
      $stable(
      {m_out_job_tag, m_out_job_status, m_out_job_iterations, m_out_job_weight}
  ))
  else $error("kl_iter_ctl: out_job changed while waiting");

  a_load_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (m_tbl_load_valid && !m_tbl_load_ready) |=> m_tbl_load_valid &&
      $stable(
      {m_tbl_load_set, m_tbl_load_bank, m_tbl_load_slot, m_tbl_load_gen, m_tbl_load_phase}
  ))
  else $error("kl_iter_ctl: load request changed while waiting");

  a_step_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (m_step_valid && !m_step_ready) |=> m_step_valid && $stable(
      {
    m_step_kind,
    m_step_first_pass,
    m_step_syn,
    m_step_half,
    m_step_base,
    m_step_col,
    m_step_shift,
    m_step_label,
    m_step_z0,
    m_step_node_start,
    m_step_node_end,
    m_step_edge,
    m_step_degree
  }
  ))
  else $error("kl_iter_ctl: step changed while stalled");

  // lane tables, both sets
  wire step_table = m_step_valid && m_step_kind != STEP_CHECK;
  wire step_set = (m_step_kind == STEP_VN);
  wire [1:0] pick_entry = {pass_set, pick_bank};

  a_load_not_selected :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_tbl_load_valid |-> m_tbl_load_bank != tbl_sel_bank[m_tbl_load_set])
  else $error("kl_iter_ctl: load aimed at the selected bank of set %0d", m_tbl_load_set);

  a_read_not_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      step_table |-> !tbl_loading[{step_set, tbl_sel_bank[step_set]}])
  else $error("kl_iter_ctl: steps issued while the selected bank of set %0d loads", step_set);

  // the bank picked for a pass holds the pass's set of its phase
  a_selected_tag_matches :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      selecting |-> tbl_tag_valid[pick_entry] && !tbl_loading[pick_entry] &&
      tbl_tag_slot[pick_entry*`KL_SLOT_W+:`KL_SLOT_W] == job_slot_reg &&
      tbl_tag_gen[pick_entry*`KL_GEN_W+:`KL_GEN_W] == job_gen_reg &&
      tbl_tag_phase[pick_entry*`KL_PHASE_W+:`KL_PHASE_W] == phase_reg)
  else $error("kl_iter_ctl: pass of set %0d started on a bank without its tables", pass_set);

  a_load_slot_usable :
  assert property (@(posedge clk) disable iff (!checked_rst_n) $rose(
      m_tbl_load_valid
  ) |-> prof_valid[m_tbl_load_slot] && !prof_busy[m_tbl_load_slot])
  else $error("kl_iter_ctl: load requested from slot %0d while invalid or busy", m_tbl_load_slot);

  a_one_load :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !(m_tbl_load_valid && load_busy_reg))
  else $error("kl_iter_ctl: second load while one runs");

  a_cancel_running :
  assert property (@(posedge clk) disable iff (!checked_rst_n) m_tbl_load_cancel |-> $past(load_busy_reg))
  else $error("kl_iter_ctl: cancel with no load running");

  a_bank_stable_in_pass :
  assert property (@(posedge clk) disable iff (!checked_rst_n) state_reg == ST_RUN |=> $stable(
      tbl_sel_bank
  ))
  else $error("kl_iter_ctl: bank select changed during a pass");

  // A load made for the waiting job stops only for its own ring's abort or
  // a load of its slot.
  a_next_load_kept :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cancel_now && load_next_reg |-> abort_ring[load_ring_reg] || prof_busy[load_slot_reg])
  else $error("kl_iter_ctl: load for the next job cancelled without its ring's abort");

  // a load that no job needs any longer stops within a few cycles
  localparam integer UNNEEDED_LIMIT = 4;
  int unneeded_cycles;

  always @(posedge clk) begin
    if (!checked_rst_n) begin
      unneeded_cycles <= 0;
    end else if ((state_reg == ST_OUT || state_reg == ST_IDLE) && load_busy_reg &&
                 !load_next_reg && !fe_same && !m_tbl_load_done) begin
      unneeded_cycles <= unneeded_cycles + 1;
    end else begin
      unneeded_cycles <= 0;
    end
  end

  a_unneeded_load_cancelled :
  assert property (@(posedge clk) disable iff (!checked_rst_n) unneeded_cycles < UNNEEDED_LIMIT)
  else $error("kl_iter_ctl: a load no job needs ran on for %0d cycles", unneeded_cycles);

  // the list copy does not outlive a load of its slot
  a_list_copy_dropped :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      list_valid_reg && prof_busy[list_slot_reg] && !build_done |=> !list_valid_reg)
  else $error("kl_iter_ctl: list copy of slot %0d kept across a load", list_slot_reg);

  // steps
  a_steps_in_pass :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_step_valid |-> state_reg == ST_RUN || state_reg == ST_ABORT)
  else $error("kl_iter_ctl: step outside a pass");

  a_step_edge :
  assert property (@(posedge clk) disable iff (!checked_rst_n) m_step_valid |-> m_step_edge < m_step_degree)
  else $error("kl_iter_ctl: step edge outside its degree");

  a_decisions_owned :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (m_step_valid && m_step_kind == STEP_VN && iter_reg == ITER_ONE) |-> dec_owned_reg)
  else $error("kl_iter_ctl: first variable-node pass before dec_release");

  a_syn_expected :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_syn_valid |-> syn_outstanding_reg != '0 || (m_step_valid && m_step_ready && m_step_node_end && m_step_syn))
  else $error("kl_iter_ctl: syndrome result with no row group outstanding");

  // success only with a zero syndrome
  a_ok_zero_weight :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (m_out_job_valid && m_out_job_status == STATUS_OK) |-> m_out_job_weight == '0)
  else $error("kl_iter_ctl: OK with syndrome weight %0d", m_out_job_weight);

  // syndrome passes as the lanes return them
  localparam integer LANE_W = $clog2(LANES);
  localparam integer GROUPS_W = 12;

  wire fe_take = s_fe_job_valid && s_fe_job_ready;
  wire syn_issue = m_step_valid && m_step_ready && m_step_node_end && m_step_syn;
  wire [`KL_Z_W-1:0] fe_z = prof_z[s_fe_job_slot*`KL_Z_W+:`KL_Z_W];
  wire [`KL_MB_W-1:0] fe_mb = prof_mb[s_fe_job_slot*`KL_MB_W+:`KL_MB_W];

  logic [SYN_W-1:0] syn_pending_reg;
  logic [GROUPS_W-1:0] pass_results_reg;
  logic [`KL_WEIGHT_W-1:0] pass_weight_reg;
  logic [GROUPS_W-1:0] job_groups_reg;
  logic job_decoding_reg;
  logic [`KL_STATUS_W-1:0] job_status_reg;

  // The count restarts at the unit's own pass start, so a pass that starts
  // late or skips a row group ends short of the job's row groups.
  always @(posedge clk) begin
    if (!checked_rst_n) begin
      syn_pending_reg  <= '0;
      pass_results_reg <= '0;
      pass_weight_reg  <= '0;
      job_decoding_reg <= 1'b0;
    end else begin
      syn_pending_reg <= syn_pending_reg + SYN_W'(syn_issue) - SYN_W'(cn_syn_valid);
      if (pass_start) begin
        pass_results_reg <= '0;
        pass_weight_reg  <= '0;
      end else if (cn_syn_valid) begin
        pass_results_reg <= pass_results_reg + 1'b1;
        pass_weight_reg  <= pass_weight_reg + `KL_WEIGHT_W'(unsigned'($countones(cn_syn_nonzero)));
      end
      if (fe_take) job_decoding_reg <= (s_fe_job_status == STATUS_OK);
    end
  end

  always @(posedge clk) begin
    if (fe_take) begin
      job_groups_reg <= GROUPS_W'(fe_mb) * GROUPS_W'(fe_z >> LANE_W);
      job_status_reg <= s_fe_job_status;
    end
  end

  wire decoded = m_out_job_valid && job_decoding_reg &&
      (m_out_job_status == STATUS_OK || m_out_job_status == STATUS_NOT_CONVERGED);

  a_ok_whole_pass :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (m_out_job_valid && m_out_job_status == STATUS_OK) |->
      job_decoding_reg && pass_weight_reg == '0 && syn_pending_reg == '0 &&
      pass_results_reg == job_groups_reg)
  else $error("kl_iter_ctl: OK before a whole pass with a zero syndrome");

  a_weight_of_pass :
  assert property (@(posedge clk) disable iff (!checked_rst_n) decoded |-> m_out_job_weight == pass_weight_reg)
  else $error("kl_iter_ctl: weight %0d, last pass summed to %0d", m_out_job_weight, pass_weight_reg);

  a_not_converged_nonzero :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (decoded && m_out_job_status == STATUS_NOT_CONVERGED) |->
      pass_weight_reg != '0 && pass_results_reg == job_groups_reg)
  else $error("kl_iter_ctl: NOT_CONVERGED without a whole pass of nonzero weight");

  a_error_kept :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (m_out_job_valid && !job_decoding_reg) |-> m_out_job_status == job_status_reg)
  else $error("kl_iter_ctl: frontend status %0d left as %0d", job_status_reg, m_out_job_status);

  // one channel release per job, before the job leaves
  bit released;

  always @(posedge clk) begin
    if (!checked_rst_n) begin
      released <= 1'b0;
    end else begin
      if (ch_release_valid && released) $error("kl_iter_ctl: channel half released twice");
      if (m_out_job_valid && m_out_job_ready && !released && !ch_release_valid)
        $error("kl_iter_ctl: job left without releasing its channel half");
      if (s_fe_job_valid && s_fe_job_ready) released <= 1'b0;
      else if (ch_release_valid) released <= 1'b1;
    end
  end

endmodule

bind kl_iter_ctl kl_iter_ctl_chk #(
    .LANES  (LANES),
    .EDGE_AW(EDGE_AW),
    .SYN_W  (SYN_W),
    .GF_M_MAX(GF_M_MAX)
) u_kl_iter_ctl_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_fe_job_valid      (s_fe_job_valid),
    .s_fe_job_ready      (s_fe_job_ready),
    .s_fe_job_tag        (s_fe_job_tag),
    .s_fe_job_slot       (s_fe_job_slot),
    .s_fe_job_max_iter   (s_fe_job_max_iter),
    .s_fe_job_half       (s_fe_job_half),
    .s_fe_job_status     (s_fe_job_status),
    .ch_release_valid    (ch_release_valid),
    .prof_valid          (prof_valid),
    .prof_busy           (prof_busy),
    .prof_z              (prof_z),
    .prof_mb             (prof_mb),
    .tbl_sel_bank        (tbl_sel_bank),
    .m_tbl_load_valid    (m_tbl_load_valid),
    .m_tbl_load_ready    (m_tbl_load_ready),
    .m_tbl_load_set      (m_tbl_load_set),
    .m_tbl_load_bank     (m_tbl_load_bank),
    .m_tbl_load_slot     (m_tbl_load_slot),
    .m_tbl_load_gen      (m_tbl_load_gen),
    .m_tbl_load_phase    (m_tbl_load_phase),
    .m_tbl_load_cancel   (m_tbl_load_cancel),
    .m_tbl_load_done     (m_tbl_load_done),
    .tbl_tag_valid       (tbl_tag_valid),
    .tbl_tag_slot        (tbl_tag_slot),
    .tbl_tag_gen         (tbl_tag_gen),
    .tbl_tag_phase       (tbl_tag_phase),
    .tbl_loading         (tbl_loading),
    .abort_ring          (abort_ring),
    .m_step_valid        (m_step_valid),
    .m_step_ready        (m_step_ready),
    .m_step_kind         (m_step_kind),
    .m_step_first_pass   (m_step_first_pass),
    .m_step_syn          (m_step_syn),
    .m_step_half         (m_step_half),
    .m_step_base         (m_step_base),
    .m_step_col          (m_step_col),
    .m_step_shift        (m_step_shift),
    .m_step_label        (m_step_label),
    .m_step_z0           (m_step_z0),
    .m_step_node_start   (m_step_node_start),
    .m_step_node_end     (m_step_node_end),
    .m_step_edge         (m_step_edge),
    .m_step_degree       (m_step_degree),
    .cn_syn_valid        (cn_syn_valid),
    .cn_syn_nonzero      (cn_syn_nonzero),
    .m_out_job_valid     (m_out_job_valid),
    .m_out_job_ready     (m_out_job_ready),
    .m_out_job_tag       (m_out_job_tag),
    .m_out_job_status    (m_out_job_status),
    .m_out_job_iterations(m_out_job_iterations),
    .m_out_job_weight    (m_out_job_weight),
    .pass_start          (pass_start),
    .state_reg           (state_reg),
    .iter_reg            (iter_reg),
    .dec_owned_reg       (dec_owned_reg),
    .load_busy_reg       (load_busy_reg),
    .load_next_reg       (load_next_reg),
    .load_ring_reg       (load_ring_reg),
    .load_slot_reg       (load_slot_reg),
    .cancel_now          (cancel_now),
    .fe_same             (fe_same),
    .selecting           (selecting),
    .pass_set            (pass_set),
    .pick_bank           (pick_bank),
    .job_slot_reg        (job_slot_reg),
    .job_gen_reg         (job_gen_reg),
    .phase_reg           (phase_reg),
    .syn_outstanding_reg (syn_outstanding_reg),
    .list_valid_reg      (list_valid_reg),
    .list_slot_reg       (list_slot_reg),
    .build_done          (build_done)
);
