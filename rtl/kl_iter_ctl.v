`include "kl_defs.vh"

// Decoder pass sequencer. A job runs check-node and variable-node passes until
// a check-node pass finds a zero syndrome, or up to its iteration limit and a
// final syndrome-only check, and then goes to kl_output. Before every pass the
// lane table bank holding the pass's set of its phase is selected. The idle
// bank of each set is loaded ahead with the set the job needs next or, once
// the job needs no other set of that kind, with that set of the first phase of
// the job waiting at the frontend. A layered job runs its rows as layers instead,
// each with both sets of its phase, and stops on a window of clean layers.
module kl_iter_ctl #(
    parameter integer LANES   = 16,
    parameter integer EDGES   = 6144,
    parameter integer MSG_W   = 5,
    parameter integer EDGE_AW  = $clog2(EDGES / LANES),
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // filled channel half from the frontend
    input  wire                    s_fe_job_valid,
    output wire                    s_fe_job_ready,
    input  wire [   `KL_TAG_W-1:0] s_fe_job_tag,
    input  wire [  `KL_RING_W-1:0] s_fe_job_ring,
    input  wire [  `KL_SLOT_W-1:0] s_fe_job_slot,
    input  wire [  `KL_ITER_W-1:0] s_fe_job_max_iter,
    input  wire [   `KL_LEN_W-1:0] s_fe_job_s,
    input  wire [  `KL_ADDR_W-1:0] s_fe_job_dst,
    input  wire                    s_fe_job_half,
    input  wire [`KL_STATUS_W-1:0] s_fe_job_status,
    output wire                    ch_release_valid,
    output wire                    ch_release_half,
    input  wire [   `KL_RINGS-1:0] abort_ring,

    // profile records and list port A
    input  wire [             `KL_SLOTS-1:0] prof_valid,
    input  wire [             `KL_SLOTS-1:0] prof_busy,
    input  wire [   `KL_SLOTS*`KL_GEN_W-1:0] prof_gen,
    input  wire [  `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input  wire [     `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input  wire [    `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input  wire [    `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input  wire [  `KL_SLOTS*`KL_CIRC_W-1:0] prof_ncirc,
    input  wire [`KL_SLOTS*`KL_PHASES*8-1:0] prof_phase_start,
    input  wire [             `KL_SLOTS-1:0] prof_layered,
    output wire [            `KL_SLOT_W-1:0] list_a_slot,
    output wire [            `KL_CIRC_W-1:0] list_a_index,
    input  wire [       `KL_ROW_ENTRY_W-1:0] list_a_row_entry,
    input  wire [       `KL_COL_ENTRY_W-1:0] list_a_col_entry,

    // lane table banks, tag and loading bits at set * 2 + bank
    output wire [              1:0] tbl_sel_bank,
    output wire                     m_tbl_load_valid,
    input  wire                     m_tbl_load_ready,
    output wire                     m_tbl_load_set,
    output wire                     m_tbl_load_bank,
    output wire [   `KL_SLOT_W-1:0] m_tbl_load_slot,
    output wire [    `KL_GEN_W-1:0] m_tbl_load_gen,
    output wire [  `KL_PHASE_W-1:0] m_tbl_load_phase,
    output wire                     m_tbl_load_cancel,
    input  wire                     m_tbl_load_done,
    input  wire [              3:0] tbl_tag_valid,
    input  wire [ 4*`KL_SLOT_W-1:0] tbl_tag_slot,
    input  wire [  4*`KL_GEN_W-1:0] tbl_tag_gen,
    input  wire [4*`KL_PHASE_W-1:0] tbl_tag_phase,
    input  wire [              3:0] tbl_loading,

    // step stream to kl_msgmem_perm, one circulant and one lane group a step
    output wire                   m_step_valid,
    input  wire                   m_step_ready,
    output wire [            1:0] m_step_kind,
    output wire                   m_step_first_pass,
    output wire                   m_step_syn,
    output wire                   m_step_half,
    output wire [    EDGE_AW-1:0] m_step_base,
    output wire                   m_step_read_a,
    output wire                   m_step_read_b,
    output wire [    EDGE_AW-1:0] m_step_base_a,
    output wire [    EDGE_AW-1:0] m_step_base_b,
    output wire [  `KL_COL_W-1:0] m_step_col,
    output wire [`KL_SHIFT_W-1:0] m_step_shift,
    output wire [GF_M_MAX-1:0] m_step_label,
    output wire [    `KL_Z_W-1:0] m_step_z,
    output wire [    `KL_Z_W-1:0] m_step_z0,
    output wire                   m_step_node_start,
    output wire                   m_step_node_end,
    output wire [  `KL_DEG_W-1:0] m_step_edge,
    output wire [  `KL_DEG_W-1:0] m_step_degree,
    input  wire                   mm_idle,

    // lanes
    output wire [`KL_GF_M_W-1:0] gf_m,
    input  wire                  cn_syn_valid,
    input  wire [     LANES-1:0] cn_syn_nonzero,
    input  wire                  cn_out_valid,
    input  wire                  cn_out_changed,

    // decoded job to kl_output
    output wire                    m_out_job_valid,
    input  wire                    m_out_job_ready,
    output wire [   `KL_TAG_W-1:0] m_out_job_tag,
    output wire [  `KL_RING_W-1:0] m_out_job_ring,
    output wire [  `KL_SLOT_W-1:0] m_out_job_slot,
    output wire [`KL_STATUS_W-1:0] m_out_job_status,
    output wire [  `KL_ITER_W-1:0] m_out_job_iterations,
    output wire [`KL_WEIGHT_W-1:0] m_out_job_weight,
    output wire [   `KL_LEN_W-1:0] m_out_job_s,
    output wire [  `KL_ADDR_W-1:0] m_out_job_dst,
    input  wire                    dec_release_valid,

    output wire busy,
    output wire table_wait
);

  `include "kl_params.vh"

  // step kinds, shared with kl_msgmem_perm
  localparam [1:0] STEP_CN = 2'd0;
  localparam [1:0] STEP_VN = 2'd1;
  localparam [1:0] STEP_CHECK = 2'd2;
  localparam [1:0] STEP_LAYER = 2'd3;

  // job states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_BUILD = 3'd1;
  localparam [2:0] ST_SETTLE = 3'd2;
  localparam [2:0] ST_SETUP = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_ABORT = 3'd5;
  localparam [2:0] ST_OUT = 3'd6;

  localparam integer LANE_CNT_W = $clog2(LANES + 1);
  localparam integer SYN_W = 10;
  localparam [`KL_STATUS_W-1:0] STATUS_OK = `KL_ST_OK;
  localparam [`KL_STATUS_W-1:0] STATUS_NOT_CONVERGED = `KL_ST_NOT_CONVERGED;
  localparam [`KL_STATUS_W-1:0] STATUS_ABORTED = `KL_ST_ABORTED;
  localparam [`KL_ITER_W-1:0] ITER_ONE = 1;

  // phase of iteration k, the largest p whose start is at most k
  // phase 0 always starts at iteration 1, so its byte is not compared
  function [`KL_PHASE_W-1:0] phase_of(input [`KL_PHASES*8-1:8] starts, input [7:0] k);
    if (starts[31:24] <= k) phase_of = 2'd3;
    else if (starts[23:16] <= k) phase_of = 2'd2;
    else if (starts[15:8] <= k) phase_of = 2'd1;
    else phase_of = 2'd0;
  endfunction

  reg  [             2:0] state_reg;
  reg                     ready_reg;

  // ---------------------------------------------------------------------
  // Job registers

  reg  [   `KL_TAG_W-1:0] job_tag_reg;
  reg  [  `KL_RING_W-1:0] job_ring_reg;
  reg  [  `KL_SLOT_W-1:0] job_slot_reg;
  reg  [  `KL_ITER_W-1:0] job_max_iter_reg;
  reg  [   `KL_LEN_W-1:0] job_s_reg;
  reg  [  `KL_ADDR_W-1:0] job_dst_reg;
  reg                     job_half_reg;
  reg  [   `KL_GEN_W-1:0] job_gen_reg;
  reg  [  `KL_GF_M_W-1:0] job_m_reg;
  reg  [     `KL_Z_W-1:0] job_z_reg;
  reg  [  `KL_CIRC_W-1:0] job_ncirc_reg;
  reg  [    `KL_MB_W-1:0] job_mb_reg;
  reg  [    `KL_NB_W-1:0] job_nb_reg;
  reg  [`KL_PHASES*8-1:0] job_starts_reg;

  // per-slot profile fields
  wire [   `KL_GEN_W-1:0] slot_gen         [0:`KL_SLOTS-1];
  wire [  `KL_GF_M_W-1:0] slot_m           [0:`KL_SLOTS-1];
  wire [     `KL_Z_W-1:0] slot_z           [0:`KL_SLOTS-1];
  wire [    `KL_MB_W-1:0] slot_mb          [0:`KL_SLOTS-1];
  wire [    `KL_NB_W-1:0] slot_nb          [0:`KL_SLOTS-1];
  wire [  `KL_CIRC_W-1:0] slot_ncirc       [0:`KL_SLOTS-1];
  wire [`KL_PHASES*8-1:0] slot_starts      [0:`KL_SLOTS-1];

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < `KL_SLOTS; slot_index = slot_index + 1) begin : g_slot
      assign slot_gen[slot_index]    = prof_gen[slot_index*`KL_GEN_W+:`KL_GEN_W];
      assign slot_m[slot_index]      = prof_gf_m[slot_index*`KL_GF_M_W+:`KL_GF_M_W];
      assign slot_z[slot_index]      = prof_z[slot_index*`KL_Z_W+:`KL_Z_W];
      assign slot_mb[slot_index]     = prof_mb[slot_index*`KL_MB_W+:`KL_MB_W];
      assign slot_nb[slot_index]     = prof_nb[slot_index*`KL_NB_W+:`KL_NB_W];
      assign slot_ncirc[slot_index]  = prof_ncirc[slot_index*`KL_CIRC_W+:`KL_CIRC_W];
      assign slot_starts[slot_index] = prof_phase_start[slot_index*`KL_PHASES*8+:`KL_PHASES*8];
    end
  endgenerate

  wire                    job_take = s_fe_job_valid && s_fe_job_ready;
  wire [   `KL_GEN_W-1:0] fe_gen = slot_gen[s_fe_job_slot];
  wire [`KL_PHASES*8-1:0] fe_starts = slot_starts[s_fe_job_slot];
  wire                    fe_layered = prof_layered[s_fe_job_slot];

  always @(posedge clk) begin
    if (job_take) begin
      job_tag_reg      <= s_fe_job_tag;
      job_ring_reg     <= s_fe_job_ring;
      job_slot_reg     <= s_fe_job_slot;
      job_max_iter_reg <= s_fe_job_max_iter;
      job_s_reg        <= s_fe_job_s;
      job_dst_reg      <= s_fe_job_dst;
      job_half_reg     <= s_fe_job_half;
      job_gen_reg      <= fe_gen;
      job_m_reg        <= slot_m[s_fe_job_slot];
      job_z_reg        <= slot_z[s_fe_job_slot];
      job_ncirc_reg    <= slot_ncirc[s_fe_job_slot];
      job_mb_reg       <= slot_mb[s_fe_job_slot];
      job_nb_reg       <= slot_nb[s_fe_job_slot];
      job_starts_reg   <= fe_starts;
    end
  end

  // ---------------------------------------------------------------------
  // Iteration, pass and phase

  reg [`KL_ITER_W-1:0] iter_reg;
  reg [1:0] kind_reg;
  reg [`KL_PHASE_W-1:0] phase_reg;
  reg [`KL_PHASE_W-1:0] next_phase_reg;
  reg [7:0] next_start_reg;
  reg need_next_reg;

  // the phase registers settle one cycle after the iteration changes
  wire [7:0] iter_byte = {{(8 - `KL_ITER_W) {1'b0}}, iter_reg};
  wire [`KL_PHASE_W-1:0] phase_now = phase_of(job_starts_reg[`KL_PHASES*8-1:8], iter_byte);
  wire [7:0] next_start_now = job_starts_reg[{phase_now+1'b1, 3'b000}+:8];
  wire                     has_next_now = (phase_now != 2'd3) &&
      (next_start_now <= {{(8 - `KL_ITER_W) {1'b0}}, job_max_iter_reg});

  always @(posedge clk) begin
    if (state_reg != ST_IDLE) begin
      phase_reg      <= phase_now;
      next_start_reg <= next_start_now;
      next_phase_reg <= phase_of(job_starts_reg[`KL_PHASES*8-1:8], next_start_now);
      need_next_reg  <= has_next_now;
    end
  end

  // ---------------------------------------------------------------------
  // Lane table banks

  localparam SET_CN = 1'b0;
  localparam SET_VN = 1'b1;

  reg  [             1:0] sel_bank_reg;
  reg  [             1:0] job_selected_reg;
  reg  [`KL_PHASE_W-1:0] sel_phase_reg     [0:1];
  reg                     load_valid_reg;
  reg                     load_busy_reg;
  reg                     load_next_reg;
  reg                     load_set_reg;
  reg                     load_bank_reg;
  reg  [  `KL_RING_W-1:0] load_ring_reg;
  reg  [  `KL_SLOT_W-1:0] load_slot_reg;
  reg  [   `KL_GEN_W-1:0] load_gen_reg;
  reg  [ `KL_PHASE_W-1:0] load_phase_reg;
  reg                     cancel_reg;

  // the bank tags packed as {phase, gen, slot, valid}, entry set * 2 + bank
  localparam integer TAG_W = 1 + `KL_SLOT_W + `KL_GEN_W + `KL_PHASE_W;

  function [1:0] banks_holding(input [2*TAG_W-1:0] tags, input [`KL_SLOT_W-1:0] slot,
                               input [`KL_GEN_W-1:0] gen, input [`KL_PHASE_W-1:0] phase);
    integer bank;
    begin
      banks_holding = 2'b00;
      for (bank = 0; bank < 2; bank = bank + 1) begin
        banks_holding[bank] = (tags[bank*TAG_W+:TAG_W] == {phase, gen, slot, 1'b1});
      end
    end
  endfunction

  function slot_usable(input [`KL_SLOTS-1:0] slot_valid, input [`KL_SLOTS-1:0] slot_busy,
                       input [`KL_SLOT_W-1:0] slot);
    slot_usable = slot_valid[slot] && !slot_busy[slot];
  endfunction

  wire [4*TAG_W-1:0] bank_tags;

  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < 4; tag_index = tag_index + 1) begin : g_tag
      assign bank_tags[tag_index*TAG_W+:TAG_W] = {
        tbl_tag_phase[tag_index*`KL_PHASE_W+:`KL_PHASE_W],
        tbl_tag_gen[tag_index*`KL_GEN_W+:`KL_GEN_W],
        tbl_tag_slot[tag_index*`KL_SLOT_W+:`KL_SLOT_W],
        tbl_tag_valid[tag_index]
      };
    end
  endgenerate

  wire [2*TAG_W-1:0] cn_tags = bank_tags[0+:2*TAG_W];
  wire [2*TAG_W-1:0] vn_tags = bank_tags[2*TAG_W+:2*TAG_W];

  // banks holding what the pass, the job and the next job need
  wire pass_set = (kind_reg == STEP_VN);
  wire [1:0] need_banks = banks_holding(
      pass_set ? vn_tags : cn_tags, job_slot_reg, job_gen_reg, phase_reg
  );
  wire [1:0] cn_now_banks = banks_holding(cn_tags, job_slot_reg, job_gen_reg, phase_reg);
  wire [1:0] vn_now_banks = banks_holding(vn_tags, job_slot_reg, job_gen_reg, phase_reg);
  wire [1:0] cn_next_banks = banks_holding(cn_tags, job_slot_reg, job_gen_reg, next_phase_reg);
  wire [1:0] vn_next_banks = banks_holding(vn_tags, job_slot_reg, job_gen_reg, next_phase_reg);
  wire [`KL_PHASE_W-1:0] fe_first_phase = phase_of(fe_starts[`KL_PHASES*8-1:8], 8'd1);
  wire [1:0] fe_cn_banks = banks_holding(cn_tags, s_fe_job_slot, fe_gen, fe_first_phase);
  wire [1:0] fe_vn_banks = banks_holding(vn_tags, s_fe_job_slot, fe_gen, fe_first_phase);

  // a bank that is loading or the target of a load cannot be selected
  wire load_open = load_valid_reg || load_busy_reg;
  wire [3:0] load_target = {4{load_open}} & (4'b0001 << {load_set_reg, load_bank_reg});
  wire [3:0] bank_busy = tbl_loading | load_target;
  wire [1:0] need_ready = need_banks & ~(pass_set ? bank_busy[3:2] : bank_busy[1:0]);
  wire pass_bank = sel_bank_reg[pass_set];
  wire pick_bank = need_ready[pass_bank] ? pass_bank : !pass_bank;

  // A layer needs both sets of its phase. Its pass set is the check-node set,
  // so pick_bank serves that one.
  wire layer_pass = (kind_reg == STEP_LAYER);
  wire [1:0] cn_ready = cn_now_banks & ~bank_busy[1:0];
  wire [1:0] vn_ready = vn_now_banks & ~bank_busy[3:2];
  wire pick_vn = vn_ready[sel_bank_reg[SET_VN]] ? sel_bank_reg[SET_VN] : !sel_bank_reg[SET_VN];
  wire sets_ready = layer_pass ? (cn_ready != 2'b00) && (vn_ready != 2'b00) : (need_ready != 2'b00);
  wire layer_missing_cn = (cn_now_banks == 2'b00);
  wire layer_missing = layer_missing_cn || (vn_now_banks == 2'b00);

  // ---------------------------------------------------------------------
  // Pass start

  wire table_pass = (kind_reg != STEP_CHECK);
  wire dec_wait;
  wire pass_done;
  wire abort_hit = abort_ring[job_ring_reg];
  reg aborting_reg;
  wire first_iter = (iter_reg == ITER_ONE);
  wire [`KL_ROW_W-1:0] layer;
  wire layer_last;
  wire window_closed;
  wire setup_wait = (state_reg == ST_SETUP) && !abort_hit && table_pass && !dec_wait;
  wire set_wait = setup_wait && !sets_ready;
  // Every pass ends on mm_idle, so a layer starts only after the last write of
  // the layer before (plain rule).
  wire setup_go = (state_reg == ST_SETUP) && !abort_hit &&
      (!table_pass || (!dec_wait && sets_ready));
  wire selecting = setup_go && table_pass;
  wire pass_start = setup_go;
  wire pass_syn = (kind_reg == STEP_CHECK) || (kind_reg == STEP_CN && !first_iter) || layer_pass;
  wire pass_first = (kind_reg == STEP_CN || layer_pass) && first_iter;

  // registered, since it only feeds the wait counter
  reg table_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) table_wait_reg <= 1'b0;
    else table_wait_reg <= set_wait;
  end

  assign table_wait = table_wait_reg;

  // ---------------------------------------------------------------------
  // Load requests

  wire job_slot_ok = slot_usable(prof_valid, prof_busy, job_slot_reg);
  wire job_in_pass = (state_reg == ST_RUN) || (state_reg == ST_SETTLE) || (state_reg == ST_SETUP);
  wire fe_ok = s_fe_job_valid && (s_fe_job_status == STATUS_OK) && !abort_ring[s_fe_job_ring] &&
      slot_usable(
      prof_valid, prof_busy, s_fe_job_slot
  );

  // the pass's own set, missing at its start, and for a layer the check-node set first
  wire want_need = (state_reg == ST_SETUP) && table_pass && !abort_hit &&
      (layer_pass ? layer_missing : (need_banks == 2'b00));
  wire need_set = layer_pass ? !layer_missing_cn : pass_set;

  // the variable-node set of the phase, during its check-node passes
  wire want_vn = (state_reg == ST_RUN) && (kind_reg == STEP_CN) && !aborting_reg && !pass_done &&
      (vn_now_banks == 2'b00);

  // the check-node set of the next phase, in the variable-node pass before it
  wire want_next = (state_reg == ST_RUN) && (kind_reg == STEP_VN) && !aborting_reg &&
      need_next_reg && (iter_byte + 8'd1 == next_start_reg) && (cn_next_banks == 2'b00);

  // Both sets of a layered job's next phase, once the job is sure to enter it:
  // from layer 0 of iteration 1, and later after the iteration's first layer
  // that was not clean. The sets of this phase must be selected first, so that
  // the idle banks are the ones the job is done with.
  wire layer_unclean_seen;
  wire layers_selected = (job_selected_reg == 2'b11) && (sel_phase_reg[SET_CN] == phase_reg) &&
      (sel_phase_reg[SET_VN] == phase_reg);
  wire next_missing_cn = (cn_next_banks == 2'b00);
  wire want_layer_next = job_in_pass && layer_pass && !aborting_reg && layers_selected &&
      need_next_reg && (iter_byte + 8'd1 == next_start_reg) &&
      (first_iter || layer_unclean_seen) && (next_missing_cn || (vn_next_banks == 2'b00));

  // A kind is done with once the selected bank holds its set of the job's last
  // phase, and the idle bank then belongs to the next job.
  wire cn_done = (state_reg == ST_OUT) || (job_in_pass && !need_next_reg &&
      job_selected_reg[SET_CN] && (sel_phase_reg[SET_CN] == phase_reg));
  wire vn_done = (state_reg == ST_OUT) || (job_in_pass && !need_next_reg &&
      job_selected_reg[SET_VN] && (sel_phase_reg[SET_VN] == phase_reg));
  wire want_fe_cn = cn_done && fe_ok && (fe_cn_banks == 2'b00);
  wire want_fe_vn = vn_done && fe_ok && (fe_vn_banks == 2'b00);

  wire load_idle = !load_open && !selecting;
  wire start_need = load_idle && want_need && job_slot_ok;
  wire start_vn = load_idle && !want_need && want_vn && job_slot_ok;
  wire start_next = load_idle && !want_need && want_next && job_slot_ok;
  wire start_layer_next = load_idle && !want_need && want_layer_next && job_slot_ok;
  wire start_next_phase = start_next || start_layer_next;
  wire start_current = start_need || start_vn || start_next_phase;
  wire start_fe_cn = load_idle && !start_current && want_fe_cn;
  wire start_fe_vn = load_idle && !start_current && !want_fe_cn && want_fe_vn;
  wire start_fe = start_fe_cn || start_fe_vn;
  wire load_start = start_current || start_fe;
  wire start_set = start_need ? need_set : start_layer_next ? !next_missing_cn :
      (start_vn || start_fe_vn);

  // A load is cancelled when its slot starts loading a new profile, and when
  // the job it serves is aborted or ends, unless the next job needs the same
  // set. An abort of the current job leaves a load made for the next job
  // running, since that job may belong to another ring.
  wire abort_release;
  wire fe_same = fe_ok && (load_slot_reg == s_fe_job_slot) && (load_gen_reg == fe_gen) &&
      (load_phase_reg == fe_first_phase);
  wire end_unneeded = (state_reg == ST_OUT || state_reg == ST_IDLE) && !load_next_reg && !fe_same;
  wire next_aborted = load_next_reg && abort_ring[load_ring_reg];
  wire cancel_now = load_busy_reg && !m_tbl_load_done &&
      ((abort_release && !load_next_reg && !fe_same) || next_aborted || end_unneeded ||
      prof_busy[load_slot_reg]);

  always @(posedge clk) begin
    if (!rst_n) begin
      load_valid_reg   <= 1'b0;
      load_busy_reg    <= 1'b0;
      load_next_reg    <= 1'b0;
      load_set_reg     <= 1'b0;
      load_bank_reg    <= 1'b0;
      cancel_reg       <= 1'b0;
      sel_bank_reg     <= 2'b00;
      job_selected_reg <= 2'b00;
    end else begin
      cancel_reg <= cancel_now;
      if (load_start) begin
        load_valid_reg <= 1'b1;
        load_next_reg  <= start_fe;
        load_set_reg   <= start_set;
        load_bank_reg  <= !sel_bank_reg[start_set];
      end else if (load_valid_reg && m_tbl_load_ready) begin
        load_valid_reg <= 1'b0;
        load_busy_reg  <= 1'b1;
      end else if (m_tbl_load_done || cancel_now) begin
        load_busy_reg <= 1'b0;
      end

      // a load made for the waiting job serves it once it is taken
      if (job_take) load_next_reg <= 1'b0;

      if (state_reg == ST_IDLE) job_selected_reg <= 2'b00;
      if (selecting) begin
        sel_bank_reg[pass_set]     <= pick_bank;
        job_selected_reg[pass_set] <= 1'b1;
      end
      if (selecting && layer_pass) begin
        sel_bank_reg[SET_VN]     <= pick_vn;
        job_selected_reg[SET_VN] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (selecting) sel_phase_reg[pass_set] <= phase_reg;
    if (selecting && layer_pass) sel_phase_reg[SET_VN] <= phase_reg;
  end

  always @(posedge clk) begin
    if (load_start) begin
      load_ring_reg  <= start_fe ? s_fe_job_ring : job_ring_reg;
      load_slot_reg  <= start_fe ? s_fe_job_slot : job_slot_reg;
      load_gen_reg   <= start_fe ? fe_gen : job_gen_reg;
      load_phase_reg <= start_fe ? fe_first_phase : start_next_phase ? next_phase_reg : phase_reg;
    end
  end

  assign tbl_sel_bank = sel_bank_reg;
  assign m_tbl_load_valid = load_valid_reg;
  assign m_tbl_load_set = load_set_reg;
  assign m_tbl_load_bank = load_bank_reg;
  assign m_tbl_load_slot = load_slot_reg;
  assign m_tbl_load_gen = load_gen_reg;
  assign m_tbl_load_phase = load_phase_reg;
  assign m_tbl_load_cancel = cancel_reg;

  // ---------------------------------------------------------------------
  // Steps

  reg  build_pending_reg;
  wire build_start = (state_reg == ST_BUILD) && build_pending_reg;
  wire build_done;
  wire pass_issued;

  kl_iter_ctl_steps #(
      .LANES   (LANES),
      .EDGE_AW (EDGE_AW),
      .GF_M_MAX(GF_M_MAX)
  ) u_steps (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_en          (test_en),
      .job_slot         (job_slot_reg),
      .job_ncirc        (job_ncirc_reg),
      .job_mb           (job_mb_reg),
      .job_nb           (job_nb_reg),
      .job_z            (job_z_reg),
      .job_half         (job_half_reg),
      .build_start      (build_start),
      .build_done       (build_done),
      .pass_start       (pass_start),
      .pass_kind        (kind_reg),
      .pass_layer       (layer),
      .pass_first       (pass_first),
      .pass_syn         (pass_syn),
      .pass_stop        (aborting_reg),
      .pass_issued      (pass_issued),
      .list_a_slot      (list_a_slot),
      .list_a_index     (list_a_index),
      .list_a_row_entry (list_a_row_entry),
      .list_a_col_entry (list_a_col_entry),
      .m_step_valid     (m_step_valid),
      .m_step_ready     (m_step_ready),
      .m_step_kind      (m_step_kind),
      .m_step_first_pass(m_step_first_pass),
      .m_step_syn       (m_step_syn),
      .m_step_half      (m_step_half),
      .m_step_base      (m_step_base),
      .m_step_read_a    (m_step_read_a),
      .m_step_read_b    (m_step_read_b),
      .m_step_base_a    (m_step_base_a),
      .m_step_base_b    (m_step_base_b),
      .m_step_col       (m_step_col),
      .m_step_shift     (m_step_shift),
      .m_step_label     (m_step_label),
      .m_step_z         (m_step_z),
      .m_step_z0        (m_step_z0),
      .m_step_node_start(m_step_node_start),
      .m_step_node_end  (m_step_node_end),
      .m_step_edge      (m_step_edge),
      .m_step_degree    (m_step_degree)
  );

  // ---------------------------------------------------------------------
  // Syndrome weight

  reg  [       SYN_W-1:0] syn_outstanding_reg;
  reg  [  LANE_CNT_W-1:0] syn_count_reg;
  reg                     syn_count_valid_reg;
  reg  [`KL_WEIGHT_W-1:0] weight_reg;
  wire [  LANE_CNT_W-1:0] syn_count;
  wire                    syn_issue = m_step_valid && m_step_ready && m_step_node_end && m_step_syn;
  wire                    syn_idle = (syn_outstanding_reg == {SYN_W{1'b0}}) && !syn_count_valid_reg;
  // the layers of iteration 1 may read unwritten decisions
  wire                    syn_counted = !(layer_pass && first_iter);

  kl_popcount #(
      .N(LANES)
  ) u_syn_count (
      .in   (cn_syn_nonzero),
      .count(syn_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      syn_outstanding_reg <= {SYN_W{1'b0}};
      syn_count_valid_reg <= 1'b0;
      weight_reg          <= {`KL_WEIGHT_W{1'b0}};
    end else begin
      if (syn_issue && !cn_syn_valid) syn_outstanding_reg <= syn_outstanding_reg + 1'b1;
      else if (!syn_issue && cn_syn_valid) syn_outstanding_reg <= syn_outstanding_reg - 1'b1;
      syn_count_valid_reg <= cn_syn_valid;
      if (pass_start && pass_syn) begin
        weight_reg <= {`KL_WEIGHT_W{1'b0}};
      end else if (syn_count_valid_reg && syn_counted) begin
        weight_reg <= weight_reg + {{(`KL_WEIGHT_W - LANE_CNT_W) {1'b0}}, syn_count_reg};
      end
    end
  end

  always @(posedge clk) begin
    if (cn_syn_valid) syn_count_reg <= syn_count;
  end

  // ---------------------------------------------------------------------
  // Job sequence

  reg  [`KL_STATUS_W-1:0] out_status_reg;
  reg  [  `KL_ITER_W-1:0] out_iter_reg;
  reg  [`KL_WEIGHT_W-1:0] out_weight_reg;
  reg                     ch_release_reg;
  reg                     dec_owned_reg;

  assign pass_done = pass_issued && mm_idle && syn_idle;
  wire                    out_take = m_out_job_valid && m_out_job_ready;
  wire                    converged = (weight_reg == {`KL_WEIGHT_W{1'b0}});
  wire                    last_iter = (iter_reg == job_max_iter_reg);
  wire                    list_hit;
  reg                     list_valid_reg;
  reg  [  `KL_SLOT_W-1:0] list_slot_reg;
  reg  [   `KL_GEN_W-1:0] list_gen_reg;

  assign list_hit = list_valid_reg && (list_slot_reg == s_fe_job_slot) && (list_gen_reg == fe_gen);
  assign dec_wait = ((kind_reg == STEP_VN && first_iter) || layer_pass) && !dec_owned_reg;
  assign abort_release = (state_reg == ST_ABORT) && pass_done && !load_valid_reg;

  // layer order and stop window
  wire layer_done = (state_reg == ST_RUN) && !abort_hit && pass_done && layer_pass;

  kl_iter_ctl_layer u_layer (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_take),
      .job_mb        (job_mb_reg),
      .first_iter    (first_iter),
      .layer_start   (pass_start && layer_pass),
      .layer_done    (layer_done),
      .syn_zero      (converged),
      .cn_out_valid  (cn_out_valid),
      .cn_out_changed(cn_out_changed),
      .layer         (layer),
      .layer_last    (layer_last),
      .window_closed (window_closed),
      .unclean_seen  (layer_unclean_seen)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= ST_IDLE;
      ready_reg         <= 1'b0;
      iter_reg          <= ITER_ONE;
      kind_reg          <= STEP_CN;
      aborting_reg      <= 1'b0;
      build_pending_reg <= 1'b0;
      list_valid_reg    <= 1'b0;
      ch_release_reg    <= 1'b0;
      dec_owned_reg     <= 1'b1;
      out_status_reg    <= STATUS_OK;
      out_iter_reg      <= {`KL_ITER_W{1'b0}};
      out_weight_reg    <= {`KL_WEIGHT_W{1'b0}};
    end else begin
      ready_reg      <= 1'b1;
      ch_release_reg <= 1'b0;

      // decision memory, free again once kl_output has read it
      if (out_take && (out_status_reg == STATUS_OK || out_status_reg == STATUS_NOT_CONVERGED))
        dec_owned_reg <= 1'b0;
      else if (dec_release_valid) dec_owned_reg <= 1'b1;

      // A load of the slot ends the copy. The generation alone cannot tell,
      // because it is four bits and comes back after sixteen loads.
      if (list_valid_reg && prof_busy[list_slot_reg]) list_valid_reg <= 1'b0;

      // a list walk always finishes, so the tables stay consistent
      if (build_start) begin
        build_pending_reg <= 1'b0;
        list_valid_reg    <= 1'b0;
      end
      if (build_done) begin
        list_valid_reg <= 1'b1;
        list_slot_reg  <= job_slot_reg;
        list_gen_reg   <= job_gen_reg;
      end

      if (abort_hit && state_reg != ST_IDLE && state_reg != ST_OUT) aborting_reg <= 1'b1;

      case (state_reg)
        ST_IDLE: begin
          iter_reg         <= ITER_ONE;
          kind_reg         <= STEP_CN;
          if (job_take) begin
            if (fe_layered) kind_reg <= STEP_LAYER;
            out_iter_reg   <= {`KL_ITER_W{1'b0}};
            out_weight_reg <= {`KL_WEIGHT_W{1'b0}};
            if (s_fe_job_status != STATUS_OK) begin
              out_status_reg <= s_fe_job_status;
              ch_release_reg <= 1'b1;
              state_reg      <= ST_OUT;
            end else if (list_hit) begin
              state_reg <= ST_SETTLE;
            end else begin
              build_pending_reg <= 1'b1;
              state_reg         <= ST_BUILD;
            end
          end
        end

        ST_BUILD: begin
          if (build_done) state_reg <= (aborting_reg || abort_hit) ? ST_ABORT : ST_SETTLE;
        end

        ST_SETTLE: begin
          state_reg <= abort_hit ? ST_ABORT : ST_SETUP;
        end

        ST_SETUP: begin
          if (abort_hit) state_reg <= ST_ABORT;
          else if (setup_go) state_reg <= ST_RUN;
        end

        ST_RUN: begin
          if (abort_hit) begin
            state_reg <= ST_ABORT;
          end else if (pass_done) begin
            case (kind_reg)
              STEP_CN: begin
                if (pass_syn && converged) begin
                  out_status_reg <= STATUS_OK;
                  out_iter_reg   <= iter_reg;
                  out_weight_reg <= weight_reg;
                  ch_release_reg <= 1'b1;
                  state_reg      <= ST_OUT;
                end else begin
                  kind_reg  <= STEP_VN;
                  state_reg <= ST_SETTLE;
                end
              end
              STEP_VN: begin
                if (last_iter) begin
                  kind_reg <= STEP_CHECK;
                end else begin
                  iter_reg <= iter_reg + 1'b1;
                  kind_reg <= STEP_CN;
                end
                state_reg <= ST_SETTLE;
              end
              STEP_LAYER: begin
                if (window_closed) begin
                  out_status_reg <= STATUS_OK;
                  out_iter_reg   <= iter_reg;
                  out_weight_reg <= {`KL_WEIGHT_W{1'b0}};
                  ch_release_reg <= 1'b1;
                  state_reg      <= ST_OUT;
                end else begin
                  if (layer_last && last_iter) kind_reg <= STEP_CHECK;
                  else if (layer_last) iter_reg <= iter_reg + 1'b1;
                  state_reg <= ST_SETTLE;
                end
              end
              default: begin
                out_status_reg <= converged ? STATUS_OK : STATUS_NOT_CONVERGED;
                out_iter_reg   <= job_max_iter_reg;
                out_weight_reg <= weight_reg;
                ch_release_reg <= 1'b1;
                state_reg      <= ST_OUT;
              end
            endcase
          end
        end

        ST_ABORT: begin
          if (abort_release) begin
            out_status_reg <= STATUS_ABORTED;
            out_iter_reg   <= {`KL_ITER_W{1'b0}};
            out_weight_reg <= {`KL_WEIGHT_W{1'b0}};
            ch_release_reg <= 1'b1;
            aborting_reg   <= 1'b0;
            state_reg      <= ST_OUT;
          end
        end

        ST_OUT: begin
          if (out_take) state_reg <= ST_IDLE;
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end


  // ---------------------------------------------------------------------
  // Outputs

  assign s_fe_job_ready = ready_reg && (state_reg == ST_IDLE);
  assign ch_release_valid = ch_release_reg;
  assign ch_release_half = job_half_reg;
  assign gf_m = job_m_reg;
  assign busy = (state_reg != ST_IDLE);

  assign m_out_job_valid = (state_reg == ST_OUT);
  assign m_out_job_tag = job_tag_reg;
  assign m_out_job_ring = job_ring_reg;
  assign m_out_job_slot = job_slot_reg;
  assign m_out_job_status = out_status_reg;
  assign m_out_job_iterations = out_iter_reg;
  assign m_out_job_weight = out_weight_reg;
  assign m_out_job_s = job_s_reg;
  assign m_out_job_dst = job_dst_reg;

endmodule
