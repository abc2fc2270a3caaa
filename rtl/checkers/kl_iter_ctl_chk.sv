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
    input wire [  `KL_RING_W-1:0] s_fe_job_ring,
    input wire [  `KL_SLOT_W-1:0] s_fe_job_slot,
    input wire [  `KL_ITER_W-1:0] s_fe_job_max_iter,
    input wire                    s_fe_job_half,
    input wire [`KL_STATUS_W-1:0] s_fe_job_status,
    input wire                    ch_release_valid,

    // profiles and lane tables
    input wire [         `KL_SLOTS-1:0] prof_valid,
    input wire [         `KL_SLOTS-1:0] prof_busy,
    input wire [`KL_SLOTS*`KL_GEN_W-1:0] prof_gen,
    input wire [`KL_SLOTS*`KL_PHASES*8-1:0] prof_phase_start,
    input wire [ `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input wire [`KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input wire [         `KL_SLOTS-1:0] prof_layered,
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
    input wire                   m_step_read_a,
    input wire                   m_step_read_b,
    input wire [    EDGE_AW-1:0] m_step_base_a,
    input wire [    EDGE_AW-1:0] m_step_base_b,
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
    input wire                   cn_out_valid,
    input wire                   cn_out_changed,
    input wire                   mm_idle,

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
    input wire [           1:0] kind_reg,
    input wire [`KL_ITER_W-1:0] iter_reg,
    input wire [ `KL_ROW_W-1:0] layer,
    input wire                  dec_owned_reg,
    input wire                  load_busy_reg,
    input wire                  load_next_reg,
    input wire [`KL_RING_W-1:0] load_ring_reg,
    input wire [`KL_SLOT_W-1:0] load_slot_reg,
    input wire                  cancel_now,
    input wire                  selecting,
    input wire                  pass_set,
    input wire                  pick_bank,
    input wire                  pick_vn,
    input wire                  set_wait,
    input wire [`KL_SLOT_W-1:0] job_slot_reg,
    input wire [ `KL_GEN_W-1:0] job_gen_reg,
    input wire [`KL_PHASE_W-1:0] phase_reg,
    input wire [     SYN_W-1:0] syn_outstanding_reg,
    input wire                  list_valid_reg,
    input wire [`KL_SLOT_W-1:0] list_slot_reg,
    input wire                  build_done
);

  `include "kl_chk_start.svh"

  localparam [1:0] STEP_VN = 2'd1;
  localparam [1:0] STEP_CHECK = 2'd2;
  localparam [1:0] STEP_LAYER = 2'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_ABORT = 3'd5;
  localparam [`KL_STATUS_W-1:0] STATUS_OK = `KL_ST_OK;
  localparam [`KL_STATUS_W-1:0] STATUS_NOT_CONVERGED = `KL_ST_NOT_CONVERGED;
  localparam [`KL_ITER_W-1:0] ITER_ONE = 1;

  // handshakes
  a_fe_job_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (checked_rst_n && s_fe_job_valid && !s_fe_job_ready) |=> s_fe_job_valid &&
      $stable(
      {s_fe_job_tag, s_fe_job_slot, s_fe_job_max_iter, s_fe_job_half, s_fe_job_status}
  ))
  else $error("kl_iter_ctl: frontend job changed while waiting");

  a_out_job_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (checked_rst_n && m_out_job_valid && !m_out_job_ready) |=> m_out_job_valid &&
      $stable(
      {m_out_job_tag, m_out_job_status, m_out_job_iterations, m_out_job_weight}
  ))
  else $error("kl_iter_ctl: out_job changed while waiting");

  a_load_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (checked_rst_n && m_tbl_load_valid && !m_tbl_load_ready) |=> m_tbl_load_valid &&
      $stable(
      {m_tbl_load_set, m_tbl_load_bank, m_tbl_load_slot, m_tbl_load_gen, m_tbl_load_phase}
  ))
  else $error("kl_iter_ctl: load request changed while waiting");

  a_step_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (checked_rst_n && m_step_valid && !m_step_ready) |=> m_step_valid && $stable(
      {
    m_step_kind,
    m_step_first_pass,
    m_step_syn,
    m_step_half,
    m_step_base,
    m_step_read_a,
    m_step_read_b,
    m_step_base_a,
    m_step_base_b,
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
  wire step_layer = m_step_valid && m_step_kind == STEP_LAYER;
  wire [1:0] pick_entry = {pass_set, pick_bank};
  wire [1:0] pick_vn_entry = {1'b1, pick_vn};

  // Banks that hold the job's set of its phase, by set and bank. The
  // properties index this vector instead of calling a function of the tags,
  // because a function reads the signals it names itself at their current
  // values, and at a reset edge those are already the reset ones.
  logic [3:0] job_banks;

  always_comb begin
    for (int entry = 0; entry < 4; entry++) begin
      job_banks[entry] = tbl_tag_valid[entry] && !tbl_loading[entry] &&
          tbl_tag_slot[entry*`KL_SLOT_W+:`KL_SLOT_W] == job_slot_reg &&
          tbl_tag_gen[entry*`KL_GEN_W+:`KL_GEN_W] == job_gen_reg &&
          tbl_tag_phase[entry*`KL_PHASE_W+:`KL_PHASE_W] == phase_reg;
    end
  end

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

  // a layer selects the banks of both sets, which stay valid through its steps
  a_layer_selects_both :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      selecting && kind_reg == STEP_LAYER |-> job_banks[pick_entry] && job_banks[pick_vn_entry])
  else $error("kl_iter_ctl: layer started without both sets of phase %0d", phase_reg);

  a_layer_sets_valid :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      step_layer |-> job_banks[{1'b0, tbl_sel_bank[0]}] && job_banks[{1'b1, tbl_sel_bank[1]}])
  else $error("kl_iter_ctl: layered step without both selected sets of phase %0d", phase_reg);

  a_load_slot_usable :
  assert property (@(posedge clk) disable iff (!checked_rst_n) $rose(
      m_tbl_load_valid
  ) |-> prof_valid[m_tbl_load_slot] && !prof_busy[m_tbl_load_slot])
  else $error("kl_iter_ctl: load requested from slot %0d while invalid or busy", m_tbl_load_slot);

  a_one_load :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !(m_tbl_load_valid && load_busy_reg))
  else $error("kl_iter_ctl: second load while one runs");

  a_cancel_running :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_tbl_load_cancel |-> $past(load_busy_reg))
  else $error("kl_iter_ctl: cancel with no load running");

  a_bank_stable_in_pass :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      checked_rst_n && state_reg == ST_RUN |=> $stable(tbl_sel_bank))
  else $error("kl_iter_ctl: bank select changed during a pass");

  // A load made for the waiting job stops only for its own ring's abort or
  // a load of its slot.
  a_next_load_kept :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cancel_now && load_next_reg |-> abort_ring[load_ring_reg] || prof_busy[load_slot_reg])
  else $error("kl_iter_ctl: load for the next job cancelled without its ring's abort");

  // A set load that no job in the decoder needs any longer must be over four
  // cycles on. The current job needs every set of its slot from its present
  // phase to the phase of its iteration limit until it goes to kl_output, also
  // while it is being aborted. The waiting job needs both sets of its first
  // phase unless it carries an error status or its ring is being aborted. We
  // give the cancel two of the four cycles to reach the lane tables.
  localparam logic [2:0] CANCEL_SEND = 3'd2;
  localparam logic [2:0] CANCEL_CYCLES = 3'd4;

  function automatic logic [`KL_PHASE_W-1:0] phase_at(input logic [`KL_PHASES*8-1:0] starts,
                                                      input logic [7:0] iteration);
    phase_at = '0;
    for (int p = 1; p < `KL_PHASES; p++)
      if (starts[p*8+:8] <= iteration) phase_at = `KL_PHASE_W'(unsigned'(p));
  endfunction

  logic load_open_reg;
  logic [1:0] load_entry_reg;
  logic [`KL_SLOT_W-1:0] load_slot_seen_reg;
  logic [`KL_GEN_W-1:0] load_gen_seen_reg;
  logic [`KL_PHASE_W-1:0] load_phase_seen_reg;

  logic job_live_reg;
  logic [`KL_SLOT_W-1:0] live_slot_reg;
  logic [`KL_GEN_W-1:0] live_gen_reg;
  logic [`KL_ITER_W-1:0] live_max_iter_reg;
  logic [`KL_PHASES*8-1:0] live_starts_reg;

  wire load_accept = m_tbl_load_valid && m_tbl_load_ready;
  wire [`KL_GEN_W-1:0] fe_gen = prof_gen[s_fe_job_slot*`KL_GEN_W+:`KL_GEN_W];
  wire [`KL_PHASES*8-1:0] fe_starts = prof_phase_start[s_fe_job_slot*`KL_PHASES*8+:`KL_PHASES*8];

  always @(posedge clk) begin
    if (!checked_rst_n) begin
      load_open_reg <= 1'b0;
      job_live_reg  <= 1'b0;
    end else begin
      if (load_accept) load_open_reg <= 1'b1;
      else if (m_tbl_load_done || m_tbl_load_cancel) load_open_reg <= 1'b0;
      if (s_fe_job_valid && s_fe_job_ready) job_live_reg <= (s_fe_job_status == STATUS_OK);
      else if (m_out_job_valid) job_live_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_accept) begin
      load_entry_reg      <= {m_tbl_load_set, m_tbl_load_bank};
      load_slot_seen_reg  <= m_tbl_load_slot;
      load_gen_seen_reg   <= m_tbl_load_gen;
      load_phase_seen_reg <= m_tbl_load_phase;
    end
    if (s_fe_job_valid && s_fe_job_ready) begin
      live_slot_reg     <= s_fe_job_slot;
      live_gen_reg      <= fe_gen;
      live_max_iter_reg <= s_fe_job_max_iter;
      live_starts_reg   <= fe_starts;
    end
  end

  wire [`KL_PHASE_W-1:0] live_phase_now = phase_at(live_starts_reg, 8'(iter_reg));
  wire [`KL_PHASE_W-1:0] live_phase_last = phase_at(live_starts_reg, 8'(live_max_iter_reg));
  wire current_needs = job_live_reg && !m_out_job_valid &&
      load_slot_seen_reg == live_slot_reg && load_gen_seen_reg == live_gen_reg &&
      load_phase_seen_reg >= live_phase_now && load_phase_seen_reg <= live_phase_last;
  wire waiting_needs = s_fe_job_valid && s_fe_job_status == STATUS_OK &&
      !abort_ring[s_fe_job_ring] && load_slot_seen_reg == s_fe_job_slot &&
      load_gen_seen_reg == fe_gen && load_phase_seen_reg == phase_at(fe_starts, 8'd1);
  wire unneeded = load_open_reg && !m_tbl_load_done && !current_needs && !waiting_needs;

  // Cycles since the condition arose, saturating. A done in the next cycle is
  // a load that finished as the condition arose, and it stands.
  logic cancel_due_reg;
  logic [2:0] unneeded_age_reg;
  logic cancel_sent_reg;
  logic finished_reg;
  logic [1:0] cancelled_entry_reg;

  always @(posedge clk) begin
    if (!checked_rst_n || load_accept) begin
      cancel_due_reg   <= 1'b0;
      unneeded_age_reg <= '0;
      cancel_sent_reg  <= 1'b0;
      finished_reg     <= 1'b0;
    end else if (cancel_due_reg) begin
      if (unneeded_age_reg != 3'd7) unneeded_age_reg <= unneeded_age_reg + 3'd1;
      if (m_tbl_load_cancel) cancel_sent_reg <= 1'b1;
      if (m_tbl_load_done && unneeded_age_reg == 3'd1) finished_reg <= 1'b1;
    end else if (unneeded) begin
      cancel_due_reg      <= 1'b1;
      unneeded_age_reg    <= 3'd1;
      cancel_sent_reg     <= m_tbl_load_cancel;
      cancelled_entry_reg <= load_entry_reg;
    end
  end

  wire cancelling = cancel_due_reg && !finished_reg &&
      !(m_tbl_load_done && unneeded_age_reg == 3'd1);

  // read by the top-level checker
  wire cancel_overdue = cancelling && unneeded_age_reg >= CANCEL_CYCLES;

  a_unneeded_cancel_sent :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cancelling && unneeded_age_reg > CANCEL_SEND |-> cancel_sent_reg)
  else $error("kl_iter_ctl: no cancel %0d cycles after no job needed the loading set", CANCEL_SEND);

  a_unneeded_not_counted :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cancelling && unneeded_age_reg >= 3'd1 |-> !m_tbl_load_done)
  else $error("kl_iter_ctl: a load that no job needed completed %0d cycles later", unneeded_age_reg);

  a_unneeded_tag_cleared :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cancel_overdue |-> !tbl_tag_valid[cancelled_entry_reg] && !tbl_loading[cancelled_entry_reg])
  else $error("kl_iter_ctl: set %0d bank %0d still tagged or loading %0d cycles after its cancel",
              cancelled_entry_reg[1], cancelled_entry_reg[0], CANCEL_CYCLES);

  // the condition arising at a job's end, at an abort and for an aborted waiting job
  wire unneeded_first = unneeded && !cancel_due_reg;
  wire waiting_match = s_fe_job_valid && load_slot_seen_reg == s_fe_job_slot &&
      load_gen_seen_reg == fe_gen && load_phase_seen_reg == phase_at(fe_starts, 8'd1);

  c_unneeded_at_job_end :
  cover property (@(posedge clk) disable iff (!checked_rst_n)
      unneeded_first && m_out_job_valid && m_out_job_status != `KL_ST_ABORTED);
  c_unneeded_at_abort :
  cover property (@(posedge clk) disable iff (!checked_rst_n)
      unneeded_first && m_out_job_valid && m_out_job_status == `KL_ST_ABORTED);
  c_unneeded_waiting_aborted :
  cover property (@(posedge clk) disable iff (!checked_rst_n)
      unneeded_first && waiting_match && abort_ring[s_fe_job_ring]);

  // A layer that waits for a set has that set's load running or queued. With
  // the broadcast free and the slot usable, a load of a missing set, the
  // check-node set first, must be asked for in the next cycle.
  wire job_slot_usable = prof_valid[job_slot_reg] && !prof_busy[job_slot_reg];
  wire broadcast_busy = m_tbl_load_valid || load_open_reg;
  wire layer_set_wait = set_wait && kind_reg == STEP_LAYER;
  wire cn_missing = !job_banks[0] && !job_banks[1];
  wire vn_missing = !job_banks[2] && !job_banks[3];
  wire layer_load_due = layer_set_wait && (cn_missing || vn_missing) && !broadcast_busy &&
      job_slot_usable;
  wire load_for_layer = m_tbl_load_valid && m_tbl_load_slot == job_slot_reg &&
      m_tbl_load_gen == job_gen_reg && m_tbl_load_phase == phase_reg;

  a_layer_wait_loads :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      layer_load_due |=> !layer_set_wait || !job_slot_usable ||
      (load_for_layer && m_tbl_load_set == !$past(cn_missing)))
  else $error("kl_iter_ctl: layer waits for a set of phase %0d with no load of it", phase_reg);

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
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_step_valid |-> m_step_edge < m_step_degree)
  else $error("kl_iter_ctl: step edge outside its degree");

  a_decisions_owned :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (m_step_valid && m_step_kind == STEP_VN && iter_reg == ITER_ONE) |-> dec_owned_reg)
  else $error("kl_iter_ctl: first variable-node pass before dec_release");

  a_layer_decisions_owned :
  assert property (@(posedge clk) disable iff (!checked_rst_n) step_layer |-> dec_owned_reg)
  else $error("kl_iter_ctl: layered step before dec_release");

  // other edges of a layered step, all of them read after iteration 1
  a_layer_reads :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      step_layer |-> m_step_syn && m_step_first_pass == !(m_step_read_a || m_step_read_b) &&
      (iter_reg == ITER_ONE || m_step_read_a))
  else $error("kl_iter_ctl: layered step reads a %0d b %0d first_pass %0d in iteration %0d",
              m_step_read_a, m_step_read_b, m_step_first_pass, iter_reg);

  a_flooding_reads_none :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_step_valid && m_step_kind != STEP_LAYER |-> !m_step_read_a && !m_step_read_b)
  else $error("kl_iter_ctl: flooding step reads an other edge");

  // Plain rule: the memory must have been idle between the last step of a
  // layer and the first step of the next.
  wire step_take = m_step_valid && m_step_ready;
  wire layer_first_step = step_layer && m_step_node_start && m_step_z0 == '0;
  logic idle_since_step_reg;

  always @(posedge clk) begin
    if (!checked_rst_n) idle_since_step_reg <= 1'b1;
    else if (step_take) idle_since_step_reg <= 1'b0;
    else if (mm_idle) idle_since_step_reg <= 1'b1;
  end

  a_layer_after_drain :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      layer_first_step |-> idle_since_step_reg)
  else $error("kl_iter_ctl: layer started before the writes of the layer before were done");

  a_syn_expected :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cn_syn_valid |-> syn_outstanding_reg != '0 ||
      (m_step_valid && m_step_ready && m_step_node_end && m_step_syn))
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

  // Clean layers in a row, counted here from the lanes' results. The count
  // stays 0 through iteration 1 and a layer is closed by the next pass or by
  // the job's output.
  logic job_layered_reg;
  logic [`KL_MB_W-1:0] job_mb_reg;
  logic [GROUPS_W-1:0] layer_groups_reg;
  logic check_ran_reg;
  logic layer_open_reg;
  logic layer_iter1_reg;
  logic layer_syn_dirty_reg;
  logic layer_changed_reg;
  logic [`KL_MB_W-1:0] window_reg;
  logic out_seen_reg;

  wire out_first = m_out_job_valid && !out_seen_reg;
  wire syn_dirty_now = cn_syn_valid && cn_syn_nonzero != '0;
  wire changed_now = cn_out_valid && cn_out_changed;
  wire layer_syn_dirty = layer_syn_dirty_reg || (!layer_iter1_reg && syn_dirty_now);
  wire layer_changed = layer_changed_reg || (!layer_iter1_reg && changed_now);
  wire layer_close = layer_open_reg && (pass_start || out_first);
  wire [`KL_MB_W-1:0] window_now = (layer_iter1_reg || layer_syn_dirty || layer_changed) ? '0 :
      window_reg + 1'b1;

  always @(posedge clk) begin
    if (!checked_rst_n) begin
      check_ran_reg  <= 1'b0;
      layer_open_reg <= 1'b0;
      window_reg     <= '0;
      out_seen_reg   <= 1'b0;
    end else begin
      out_seen_reg <= m_out_job_valid;
      if (fe_take) begin
        check_ran_reg  <= 1'b0;
        layer_open_reg <= 1'b0;
        window_reg     <= '0;
      end else begin
        if (pass_start && kind_reg == STEP_CHECK) check_ran_reg <= 1'b1;
        if (layer_close) window_reg <= window_now;
        if (pass_start) layer_open_reg <= (kind_reg == STEP_LAYER);
        else if (out_first) layer_open_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (fe_take) begin
      job_layered_reg  <= prof_layered[s_fe_job_slot];
      job_mb_reg       <= fe_mb;
      layer_groups_reg <= GROUPS_W'(fe_z >> LANE_W);
    end
    if (pass_start) begin
      layer_iter1_reg     <= (iter_reg == ITER_ONE);
      layer_syn_dirty_reg <= 1'b0;
      layer_changed_reg   <= 1'b0;
    end else begin
      if (syn_dirty_now && !layer_iter1_reg) layer_syn_dirty_reg <= 1'b1;
      if (changed_now && !layer_iter1_reg) layer_changed_reg <= 1'b1;
    end
  end

  wire layered_stop = out_first && m_out_job_status == STATUS_OK && job_decoding_reg &&
      job_layered_reg && !check_ran_reg;

  // row and iteration of every layer by our own count
  wire layer_pass_start = pass_start && kind_reg == STEP_LAYER;
  logic layer_any_reg;
  logic [`KL_ROW_W-1:0] layer_row_reg;
  logic [`KL_ITER_W-1:0] layer_iter_reg;

  wire [`KL_MB_W-1:0] layer_row_next = `KL_MB_W'(layer_row_reg) + 1'b1;
  wire row_wraps = (layer_row_next == job_mb_reg);
  wire [`KL_ROW_W-1:0] expected_row = (!layer_any_reg || row_wraps) ? '0 :
      layer_row_next[`KL_ROW_W-1:0];
  wire [`KL_ITER_W-1:0] expected_iter = !layer_any_reg ? ITER_ONE :
      row_wraps ? layer_iter_reg + 1'b1 : layer_iter_reg;

  always @(posedge clk) begin
    if (!checked_rst_n || fe_take) layer_any_reg <= 1'b0;
    else if (layer_pass_start) layer_any_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (layer_pass_start) begin
      layer_row_reg  <= expected_row;
      layer_iter_reg <= expected_iter;
    end
  end

  a_layer_order :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      layer_pass_start |-> layer == expected_row && iter_reg == expected_iter)
  else
    $error("kl_iter_ctl: layer %0d of iteration %0d started, expected layer %0d of %0d",
           $sampled(layer), $sampled(iter_reg), $sampled(expected_row), $sampled(expected_iter));

  a_layered_ok_iterations :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      layered_stop |-> m_out_job_iterations == layer_iter_reg)
  else
    $error("kl_iter_ctl: layered OK reports iteration %0d, last layer ran in %0d",
           $sampled(m_out_job_iterations), $sampled(layer_iter_reg));

  a_layered_ok_window :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      layered_stop |-> layer_close && window_now == job_mb_reg)
  else $error("kl_iter_ctl: layered OK after %0d clean layers in a row, Mb %0d", window_now,
              job_mb_reg);

  // success ends at a layer or after a whole pass with a zero syndrome
  a_ok_whole_pass :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (m_out_job_valid && m_out_job_status == STATUS_OK) |->
      job_decoding_reg && pass_weight_reg == '0 && syn_pending_reg == '0 &&
      pass_results_reg == ((job_layered_reg && !check_ran_reg) ? layer_groups_reg : job_groups_reg))
  else $error("kl_iter_ctl: OK before a whole pass or layer with a zero syndrome");

  a_weight_of_pass :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      decoded |-> m_out_job_weight == pass_weight_reg)
  else
    $error("kl_iter_ctl: weight %0d, last pass summed to %0d", m_out_job_weight, pass_weight_reg);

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

  // layered cases
  wire layer_take_iter1 = step_layer && m_step_ready && iter_reg == ITER_ONE;

  c_layer_reads_neither :
  cover property (@(posedge clk) disable iff (!checked_rst_n)
      layer_take_iter1 && !m_step_read_a && !m_step_read_b);
  c_layer_reads_a :
  cover property (@(posedge clk) disable iff (!checked_rst_n)
      layer_take_iter1 && m_step_read_a && !m_step_read_b);
  c_layer_reads_b :
  cover property (@(posedge clk) disable iff (!checked_rst_n)
      layer_take_iter1 && !m_step_read_a && m_step_read_b);
  c_layer_reads_both :
  cover property (@(posedge clk) disable iff (!checked_rst_n)
      layer_take_iter1 && m_step_read_a && m_step_read_b);
  c_window_across_iterations :
  cover property (@(posedge clk) disable iff (!checked_rst_n)
      layered_stop && {1'b0, layer} + 1'b1 != job_mb_reg);
  c_window_reset_by_change :
  cover property (@(posedge clk) disable iff (!checked_rst_n)
      layer_close && !layer_iter1_reg && window_reg != '0 && !layer_syn_dirty && layer_changed);
  c_layer_set_wait :
  cover property (@(posedge clk) disable iff (!checked_rst_n) layer_set_wait);
  c_layer_next_phase_at_layer_0 :
  cover property (@(posedge clk) disable iff (!checked_rst_n)
      $rose(m_tbl_load_valid) && kind_reg == STEP_LAYER && iter_reg == ITER_ONE && layer == '0 &&
      m_tbl_load_slot == job_slot_reg && m_tbl_load_phase != phase_reg);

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
    .s_fe_job_ring       (s_fe_job_ring),
    .s_fe_job_slot       (s_fe_job_slot),
    .s_fe_job_max_iter   (s_fe_job_max_iter),
    .s_fe_job_half       (s_fe_job_half),
    .s_fe_job_status     (s_fe_job_status),
    .ch_release_valid    (ch_release_valid),
    .prof_valid          (prof_valid),
    .prof_busy           (prof_busy),
    .prof_gen            (prof_gen),
    .prof_phase_start    (prof_phase_start),
    .prof_z              (prof_z),
    .prof_mb             (prof_mb),
    .prof_layered        (prof_layered),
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
    .m_step_read_a       (m_step_read_a),
    .m_step_read_b       (m_step_read_b),
    .m_step_base_a       (m_step_base_a),
    .m_step_base_b       (m_step_base_b),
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
    .cn_out_valid        (cn_out_valid),
    .cn_out_changed      (cn_out_changed),
    .mm_idle             (mm_idle),
    .m_out_job_valid     (m_out_job_valid),
    .m_out_job_ready     (m_out_job_ready),
    .m_out_job_tag       (m_out_job_tag),
    .m_out_job_status    (m_out_job_status),
    .m_out_job_iterations(m_out_job_iterations),
    .m_out_job_weight    (m_out_job_weight),
    .pass_start          (pass_start),
    .state_reg           (state_reg),
    .kind_reg            (kind_reg),
    .iter_reg            (iter_reg),
    .layer               (layer),
    .dec_owned_reg       (dec_owned_reg),
    .load_busy_reg       (load_busy_reg),
    .load_next_reg       (load_next_reg),
    .load_ring_reg       (load_ring_reg),
    .load_slot_reg       (load_slot_reg),
    .cancel_now          (cancel_now),
    .selecting           (selecting),
    .pass_set            (pass_set),
    .pick_bank           (pick_bank),
    .pick_vn             (pick_vn),
    .set_wait            (set_wait),
    .job_slot_reg        (job_slot_reg),
    .job_gen_reg         (job_gen_reg),
    .phase_reg           (phase_reg),
    .syn_outstanding_reg (syn_outstanding_reg),
    .list_valid_reg      (list_valid_reg),
    .list_slot_reg       (list_slot_reg),
    .build_done          (build_done)
);
