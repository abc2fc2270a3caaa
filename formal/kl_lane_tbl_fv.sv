// Formal harness for the lane table banks under kl_iter_ctl: no lane of any
// lane pair reads a bank of either table set while it is loaded, in flooding
// passes and in layers, which read both sets
`include "kl_defs.vh"

module kl_lane_tbl_fv #(
    parameter integer LANES   = 8,
    parameter integer EDGES   = 2048,
    parameter integer MSG_W   = 4,
    parameter integer EDGE_AW  = $clog2(EDGES / LANES),
    parameter integer GF_M_MAX = 4
) (
    input logic clk,
    input logic rst_n,

    // frontend, profiles and lanes, all free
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

    input logic                    tl_req_ready,
    input logic                    tl_word_valid,
    input logic [`KL_PH_IDX_W-1:0] tl_word_index,
    input logic [  `KL_TBL_DW-1:0] tl_word_data,
    input logic                    tl_done,

    input logic             step_ready,
    input logic             mm_idle,
    input logic             cn_syn_valid,
    input logic [LANES-1:0] cn_syn_nonzero,
    input logic             cn_out_valid,
    input logic             cn_out_changed,
    input logic             out_job_ready,
    input logic             dec_release_valid,

    input logic [LANES*(GF_M_MAX+MSG_W)-1:0] cn_mul_addr,
    input logic [            LANES*6*MSG_W-1:0] cn_conv_addr,
    input logic [LANES*(GF_M_MAX+MSG_W)-1:0] cn_inv_addr,
    input logic [           LANES*`KL_CH_W-1:0] cn_ch2msg_addr,
    input logic [   LANES*(`KL_CH_W+MSG_W)-1:0] vn_a_addr,
    input logic [            LANES*2*MSG_W-1:0] vn_b_addr,
    input logic [            LANES*2*MSG_W-1:0] vn_dec_addr
);

  // bank control between the two units
  logic [                1:0] sel_bank;
  logic                       load_valid;
  logic                       load_ready;
  logic                       load_set;
  logic                       load_bank;
  logic [     `KL_SLOT_W-1:0] load_slot;
  logic [      `KL_GEN_W-1:0] load_gen;
  logic [    `KL_PHASE_W-1:0] load_phase;
  logic                       load_cancel;
  logic                       load_done;
  logic [                3:0] tag_valid;
  logic [   4*`KL_SLOT_W-1:0] tag_slot;
  logic [    4*`KL_GEN_W-1:0] tag_gen;
  logic [  4*`KL_PHASE_W-1:0] tag_phase;
  logic [                3:0] loading;

  // outputs left open
  logic                       fe_job_ready;
  logic                       ch_release_valid;
  logic                       ch_release_half;
  logic [     `KL_SLOT_W-1:0] list_a_slot;
  logic [     `KL_CIRC_W-1:0] list_a_index;
  logic                       step_valid;
  logic [                1:0] step_kind;
  logic                       step_first_pass;
  logic                       step_syn;
  logic                       step_half;
  logic [        EDGE_AW-1:0] step_base;
  logic [      `KL_COL_W-1:0] step_col;
  logic [    `KL_SHIFT_W-1:0] step_shift;
  logic [    GF_M_MAX-1:0] step_label;
  logic [        `KL_Z_W-1:0] step_z;
  logic [        `KL_Z_W-1:0] step_z0;
  logic                       step_node_start;
  logic                       step_node_end;
  logic [      `KL_DEG_W-1:0] step_edge;
  logic [      `KL_DEG_W-1:0] step_degree;
  logic [     `KL_GF_M_W-1:0] gf_m;
  logic                       out_job_valid;
  logic [      `KL_TAG_W-1:0] out_job_tag;
  logic [     `KL_RING_W-1:0] out_job_ring;
  logic [     `KL_SLOT_W-1:0] out_job_slot;
  logic [   `KL_STATUS_W-1:0] out_job_status;
  logic [     `KL_ITER_W-1:0] out_job_iterations;
  logic [   `KL_WEIGHT_W-1:0] out_job_weight;
  logic [      `KL_LEN_W-1:0] out_job_s;
  logic [     `KL_ADDR_W-1:0] out_job_dst;
  logic                       busy;
  logic                       load_pulse;
  logic                       tl_req_valid;
  logic [     `KL_SLOT_W-1:0] tl_req_slot;
  logic [    `KL_PHASE_W-1:0] tl_req_phase;
  logic                       tl_req_set;
  logic                       tl_cancel;
  logic [    LANES*MSG_W-1:0] cn_mul_data;
  logic [  LANES*3*MSG_W-1:0] cn_conv_data;
  logic [    LANES*MSG_W-1:0] cn_inv_data;
  logic [    LANES*MSG_W-1:0] cn_ch2msg_data;
  logic [    LANES*MSG_W-1:0] vn_a_data;
  logic [    LANES*MSG_W-1:0] vn_b_data;
  logic [LANES*GF_M_MAX-1:0] vn_dec_data;

  kl_iter_ctl #(
      .LANES  (LANES),
      .EDGES  (EDGES),
      .MSG_W   (MSG_W),
      .EDGE_AW (EDGE_AW),
      .GF_M_MAX(GF_M_MAX)
  ) u_iter_ctl (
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
      .tbl_sel_bank        (sel_bank),
      .m_tbl_load_valid    (load_valid),
      .m_tbl_load_ready    (load_ready),
      .m_tbl_load_set      (load_set),
      .m_tbl_load_bank     (load_bank),
      .m_tbl_load_slot     (load_slot),
      .m_tbl_load_gen      (load_gen),
      .m_tbl_load_phase    (load_phase),
      .m_tbl_load_cancel   (load_cancel),
      .m_tbl_load_done     (load_done),
      .tbl_tag_valid       (tag_valid),
      .tbl_tag_slot        (tag_slot),
      .tbl_tag_gen         (tag_gen),
      .tbl_tag_phase       (tag_phase),
      .tbl_loading         (loading),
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

  kl_lane_tbl #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_lane_tbl (
      .clk            (clk),
      .test_en        (1'b0),
      .rst_n          (rst_n),
      .sel_bank       (sel_bank),
      .s_load_valid   (load_valid),
      .s_load_ready   (load_ready),
      .s_load_set     (load_set),
      .s_load_bank    (load_bank),
      .s_load_slot    (load_slot),
      .s_load_gen     (load_gen),
      .s_load_phase   (load_phase),
      .s_load_cancel  (load_cancel),
      .s_load_done    (load_done),
      .tag_valid      (tag_valid),
      .tag_slot       (tag_slot),
      .tag_gen        (tag_gen),
      .tag_phase      (tag_phase),
      .loading        (loading),
      .prof_busy      (prof_busy),
      .load_pulse     (load_pulse),
      .m_tl_req_valid (tl_req_valid),
      .m_tl_req_ready (tl_req_ready),
      .m_tl_req_slot  (tl_req_slot),
      .m_tl_req_phase (tl_req_phase),
      .m_tl_req_set   (tl_req_set),
      .m_tl_cancel    (tl_cancel),
      .m_tl_word_valid(tl_word_valid),
      .m_tl_word_index(tl_word_index),
      .m_tl_word_data (tl_word_data),
      .m_tl_done      (tl_done),
      .cn_mul_addr    (cn_mul_addr),
      .cn_mul_data    (cn_mul_data),
      .cn_conv_addr   (cn_conv_addr),
      .cn_conv_data   (cn_conv_data),
      .cn_inv_addr    (cn_inv_addr),
      .cn_inv_data    (cn_inv_data),
      .cn_ch2msg_addr (cn_ch2msg_addr),
      .cn_ch2msg_data (cn_ch2msg_data),
      .vn_a_addr      (vn_a_addr),
      .vn_a_data      (vn_a_data),
      .vn_b_addr      (vn_b_addr),
      .vn_b_data      (vn_b_data),
      .vn_dec_addr    (vn_dec_addr),
      .vn_dec_data    (vn_dec_data)
  );

  // reset in the first cycle
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  wire live = !init_reg && rst_n;

  a_reset_first :
  assume property (@(posedge clk) !init_reg || !rst_n);

  // Properties

  // the bank the lanes read is never the one being loaded, in either set
  p_selected_cn_not_loading :
  assert property (@(posedge clk) !live || !loading[{1'b0, sel_bank[0]}]);

  p_selected_vn_not_loading :
  assert property (@(posedge clk) !live || !loading[{1'b1, sel_bank[1]}]);

  p_load_not_selected :
  assert property (@(posedge clk) !(live && load_valid) || load_bank != sel_bank[load_set]);

  // a broadcast word is written into the idle bank of its set only
  p_write_not_selected :
  assert property (@(posedge clk) !(live && u_lane_tbl.word_valid_reg) ||
                   u_lane_tbl.current_bank_reg != sel_bank[u_lane_tbl.current_set_reg]);

  // the bank picked for a pass holds the pass's set of its phase
  wire [1:0] pick_entry = {u_iter_ctl.pass_set, u_iter_ctl.pick_bank};

  p_selected_tag_matches :
  assert property (@(posedge clk) !(live && u_iter_ctl.selecting) ||
                   (tag_valid[pick_entry] && !loading[pick_entry] &&
                    tag_slot[pick_entry*`KL_SLOT_W+:`KL_SLOT_W] == u_iter_ctl.job_slot_reg &&
                    tag_gen[pick_entry*`KL_GEN_W+:`KL_GEN_W] == u_iter_ctl.job_gen_reg &&
                    tag_phase[pick_entry*`KL_PHASE_W+:`KL_PHASE_W] == u_iter_ctl.phase_reg));

  // a layer selects a bank of each set holding that set of its phase, and
  // both stay loaded and tagged while its steps run
  localparam [1:0] STEP_LAYER = 2'd3;

  function automatic logic holds_job_phase(input logic [1:0] entry);
    holds_job_phase = tag_valid[entry] && !loading[entry] &&
        tag_slot[entry*`KL_SLOT_W+:`KL_SLOT_W] == u_iter_ctl.job_slot_reg &&
        tag_gen[entry*`KL_GEN_W+:`KL_GEN_W] == u_iter_ctl.job_gen_reg &&
        tag_phase[entry*`KL_PHASE_W+:`KL_PHASE_W] == u_iter_ctl.phase_reg;
  endfunction

  wire layer_selecting = u_iter_ctl.selecting && u_iter_ctl.layer_pass;
  wire layer_step = step_valid && step_kind == STEP_LAYER;

  // The jobs queue starts a load of a slot only once no job on it is active,
  // and a load clears the tags of its slot. We note a load of the job's own
  // slot rather than rule it out, so that the other properties keep a free
  // prof_busy.
  logic slot_rewritten_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || (fe_job_valid && u_iter_ctl.s_fe_job_ready)) slot_rewritten_reg <= 1'b0;
    else if (prof_busy[u_iter_ctl.job_slot_reg]) slot_rewritten_reg <= 1'b1;
  end

  // A layer's banks, from its selection until the pass or its abort ends
  wire in_pass = (u_iter_ctl.state_reg == 3'd4 || u_iter_ctl.state_reg == 3'd5);
  logic layer_armed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) layer_armed_reg <= 1'b0;
    else if (layer_selecting) layer_armed_reg <= 1'b1;
    else if (!in_pass) layer_armed_reg <= 1'b0;
  end

  p_layer_selects_both :
  assert property (@(posedge clk) !(live && layer_selecting) ||
                   (holds_job_phase({1'b0, u_iter_ctl.pick_bank}) &&
                    holds_job_phase({1'b1, u_iter_ctl.pick_vn})));

  p_layer_sets_kept :
  assert property (@(posedge clk) !(live && layer_armed_reg && !slot_rewritten_reg) ||
                   (holds_job_phase({1'b0, sel_bank[0]}) && holds_job_phase({1'b1, sel_bank[1]})));

  p_layer_steps_armed :
  assert property (@(posedge clk) !(live && layer_step) || layer_armed_reg);

  // a cancelled load leaves its bank untagged
  logic [3:0] cancelled_reg = 4'b0000;
  always_ff @(posedge clk) begin
    cancelled_reg <= (load_cancel && rst_n) ? loading : 4'b0000;
  end

  p_cancel_untagged :
  assert property (@(posedge clk) !(live && cancelled_reg != 4'b0000) ||
                   (tag_valid & cancelled_reg) == 4'b0000);

  // every copy writes only into the loading bank of its set, and has written
  // the last word when load_done rises
  genvar pair;
  generate
    for (pair = 0; pair < LANES / 2; pair = pair + 1) begin : g_pair
      wire write_valid = u_lane_tbl.g_pair[pair].u_pair.stage_valid_reg;
      wire write_set = u_lane_tbl.g_pair[pair].u_pair.stage_set_reg;
      wire write_bank = u_lane_tbl.g_pair[pair].u_pair.stage_bank_reg;

      p_copy_write_not_selected :
      assert property (@(posedge clk) !(live && write_valid) || write_bank != sel_bank[write_set]);

      p_copy_write_loading :
      assert property (@(posedge clk) !(live && write_valid) || loading[{write_set, write_bank}]);

      p_copy_written_at_done :
      assert property (@(posedge clk) !(live && load_done) ||
                       !(write_valid || u_lane_tbl.word_valid_reg));
    end
  endgenerate

  // reachability
  c_load_done_cn :
  cover property (@(posedge clk) live && load_done && !u_lane_tbl.current_set_reg);

  c_load_done_vn :
  cover property (@(posedge clk) live && load_done && u_lane_tbl.current_set_reg);

  c_cancel :
  cover property (@(posedge clk) live && load_cancel && loading != 4'b0000);

  c_cancel_job_end :
  cover property (@(posedge clk) live && u_iter_ctl.cancel_now && u_iter_ctl.end_unneeded);

  c_load_during_pass :
  cover property (@(posedge clk) live && u_lane_tbl.word_valid_reg && step_valid);

  c_vn_load_during_cn_pass :
  cover property (@(posedge clk) live && u_lane_tbl.word_valid_reg && u_lane_tbl.current_set_reg &&
                  step_valid && step_kind == 2'd0);

  c_copy_write_during_pass :
  cover property (@(posedge clk) live && g_pair[LANES/2-1].write_valid && step_valid);

  c_load_during_layer :
  cover property (@(posedge clk) live && u_lane_tbl.word_valid_reg && layer_step &&
                  !slot_rewritten_reg);

  c_layer_next_phase_load :
  cover property (@(posedge clk) live && load_valid && u_iter_ctl.layer_pass &&
                  u_iter_ctl.job_in_pass && load_slot == u_iter_ctl.job_slot_reg &&
                  load_phase != u_iter_ctl.phase_reg);

  c_done_with_last_word :
  cover property (@(posedge clk) live && u_lane_tbl.state_reg == 2'd3 && u_lane_tbl.word_valid_reg);

endmodule
