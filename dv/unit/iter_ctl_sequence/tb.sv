// kl_iter_ctl against a model of the pass and layer sequence, with fake memories, lanes and lane tables
`include "kl_defs.vh"

module tb;
  parameter int GF_M_MAX = 4;

  parameter integer LANES = 16;
  parameter integer EDGES = 6144;
  parameter integer MSG_W = 5;
  parameter integer CYCLES = 3000000;

  localparam integer EDGE_AW = $clog2(EDGES / LANES);
  localparam [1:0] STEP_CN = 2'd0;
  localparam [1:0] STEP_VN = 2'd1;
  localparam [1:0] STEP_CHECK = 2'd2;
  localparam [1:0] STEP_LAYER = 2'd3;
  localparam integer ST_OK = `KL_ST_OK;
  localparam integer ST_NOT_CONVERGED = `KL_ST_NOT_CONVERGED;
  localparam integer ST_ABORTED = `KL_ST_ABORTED;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------
  // DUT ports

  reg                               fe_job_valid = 0;
  wire                              fe_job_ready;
  reg  [             `KL_TAG_W-1:0] fe_job_tag = 0;
  reg  [            `KL_RING_W-1:0] fe_job_ring = 0;
  reg  [            `KL_SLOT_W-1:0] fe_job_slot = 0;
  reg  [            `KL_ITER_W-1:0] fe_job_max_iter = 0;
  reg  [             `KL_LEN_W-1:0] fe_job_s = 0;
  reg  [            `KL_ADDR_W-1:0] fe_job_dst = 0;
  reg                               fe_job_half = 0;
  reg  [          `KL_STATUS_W-1:0] fe_job_status = 0;
  wire                              ch_release_valid;
  wire                              ch_release_half;
  reg  [             `KL_RINGS-1:0] abort_ring = 0;
  reg  [             `KL_SLOTS-1:0] prof_valid = 0;
  reg  [             `KL_SLOTS-1:0] prof_busy = 0;
  reg  [   `KL_SLOTS*`KL_GEN_W-1:0] prof_gen = 0;
  reg  [  `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m = 0;
  reg  [     `KL_SLOTS*`KL_Z_W-1:0] prof_z = 0;
  reg  [    `KL_SLOTS*`KL_MB_W-1:0] prof_mb = 0;
  reg  [    `KL_SLOTS*`KL_NB_W-1:0] prof_nb = 0;
  reg  [  `KL_SLOTS*`KL_CIRC_W-1:0] prof_ncirc = 0;
  reg  [`KL_SLOTS*`KL_PHASES*8-1:0] prof_phase_start = 0;
  reg  [             `KL_SLOTS-1:0] prof_layered = 0;
  wire [            `KL_SLOT_W-1:0] list_a_slot;
  wire [            `KL_CIRC_W-1:0] list_a_index;
  reg  [       `KL_ROW_ENTRY_W-1:0] list_a_row_entry;
  reg  [       `KL_COL_ENTRY_W-1:0] list_a_col_entry;
  wire [                       1:0] tbl_sel_bank;
  wire                              tbl_load_valid;
  reg                               tbl_load_ready = 0;
  wire                              tbl_load_set;
  wire                              tbl_load_bank;
  wire [            `KL_SLOT_W-1:0] tbl_load_slot;
  wire [             `KL_GEN_W-1:0] tbl_load_gen;
  wire [           `KL_PHASE_W-1:0] tbl_load_phase;
  wire                              tbl_load_cancel;
  reg                               tbl_load_done = 0;
  reg  [                       3:0] tbl_tag_valid = 0;
  reg  [          4*`KL_SLOT_W-1:0] tbl_tag_slot = 0;
  reg  [           4*`KL_GEN_W-1:0] tbl_tag_gen = 0;
  reg  [         4*`KL_PHASE_W-1:0] tbl_tag_phase = 0;
  reg  [                       3:0] tbl_loading = 0;
  wire                              step_valid;
  reg                               step_ready = 0;
  wire [                       1:0] step_kind;
  wire                              step_first_pass;
  wire                              step_syn;
  wire                              step_half;
  wire [               EDGE_AW-1:0] step_base;
  wire                              step_read_a;
  wire                              step_read_b;
  wire [               EDGE_AW-1:0] step_base_a;
  wire [               EDGE_AW-1:0] step_base_b;
  wire [             `KL_COL_W-1:0] step_col;
  wire [           `KL_SHIFT_W-1:0] step_shift;
  wire [           GF_M_MAX-1:0] step_label;
  wire [               `KL_Z_W-1:0] step_z;
  wire [               `KL_Z_W-1:0] step_z0;
  wire                              step_node_start;
  wire                              step_node_end;
  wire [             `KL_DEG_W-1:0] step_edge;
  wire [             `KL_DEG_W-1:0] step_degree;
  reg                               mm_idle = 1;
  wire [            `KL_GF_M_W-1:0] gf_m;
  reg                               cn_syn_valid = 0;
  reg  [                 LANES-1:0] cn_syn_nonzero = 0;
  reg                               cn_out_valid = 0;
  reg                               cn_out_changed = 0;
  wire                              out_job_valid;
  reg                               out_job_ready = 0;
  wire [             `KL_TAG_W-1:0] out_job_tag;
  wire [            `KL_RING_W-1:0] out_job_ring;
  wire [            `KL_SLOT_W-1:0] out_job_slot;
  wire [          `KL_STATUS_W-1:0] out_job_status;
  wire [            `KL_ITER_W-1:0] out_job_iterations;
  wire [          `KL_WEIGHT_W-1:0] out_job_weight;
  wire [             `KL_LEN_W-1:0] out_job_s;
  wire [            `KL_ADDR_W-1:0] out_job_dst;
  reg                               dec_release_valid = 0;
  wire                              busy;
  wire                              table_wait;

  kl_iter_ctl #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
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
      .m_step_read_a       (step_read_a),
      .m_step_read_b       (step_read_b),
      .m_step_base_a       (step_base_a),
      .m_step_base_b       (step_base_b),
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
      .table_wait          (table_wait)
  );

  initial begin
    repeat (CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  int errors = 0;
  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors < 20) $error("%s at %0t", message, $time);
    end
  endtask

  // ---------------------------------------------------------------------
  // Profile model

  int p_z[4], p_m[4], p_gen[4], p_c[4], p_rows[4], p_cols[4];
  int p_start[4][4];
  int re_row[4][48], re_col[4][48], re_shift[4][48], re_label[4][48], re_deg[4][48];
  bit re_first[4][48], re_last[4][48];
  int ce_index[4][48], ce_deg[4][48];
  bit ce_first[4][48], ce_last[4][48];
  // other circulants a and b of each entry's column, in column-order list order
  int re_other_a[4][48], re_other_b[4][48];
  bit re_avail_a[4][48], re_avail_b[4][48], re_vdeg3[4][48];
  int row_start[4][8], row_degree[4][8];
  bit p_layered[4];

  // row_cols[r] lists the columns of row r in edge order; rows and columns
  // appear in the lists in the order given
  task automatic make_profile(input int slot, input int z, input int starts[4], input int rows[$],
                              input int row_cols[8][$], input int col_order[$]);
    int count;
    int col_count[16];
    p_z[slot] = z;
    // fields up to GF(16), and up to GF(64) at a wide field limit
    p_m[slot] = (GF_M_MAX > 4) ? 3 + slot : 2 + slot % 3;
    for (int p = 0; p < 4; p++) p_start[slot][p] = starts[p];
    count = 0;
    foreach (col_count[j]) col_count[j] = 0;
    foreach (rows[k]) begin
      int r, d;
      r = rows[k];
      d = row_cols[r].size();
      for (int e = 0; e < d; e++) begin
        re_row[slot][count]   = r;
        re_col[slot][count]   = row_cols[r][e];
        re_shift[slot][count] = $urandom_range(z - 1);
        re_label[slot][count] = $urandom_range((1 << p_m[slot]) - 1, 1);
        re_deg[slot][count]   = d;
        re_first[slot][count] = (e == 0);
        re_last[slot][count]  = (e == d - 1);
        col_count[row_cols[r][e]]++;
        count++;
      end
    end
    p_c[slot] = count;
    p_rows[slot] = rows.size();
    p_cols[slot] = col_order.size();
    begin
      int position;
      position = 0;
      foreach (col_order[k]) begin
        int j, seen;
        int members[$];
        j = col_order[k];
        members.delete();
        for (int c = 0; c < count; c++) if (re_col[slot][c] == j) members.push_back(c);
        members.shuffle();
        foreach (members[e]) begin
          ce_index[slot][position] = members[e];
          ce_deg[slot][position]   = members.size();
          ce_first[slot][position] = (e == 0);
          ce_last[slot][position]  = (e == members.size() - 1);
          position++;
        end
        foreach (members[e]) begin
          int others[$];
          int c;
          c = members[e];
          others.delete();
          foreach (members[o]) if (o != e) others.push_back(members[o]);
          re_other_a[slot][c] = others[0];
          re_other_b[slot][c] = (others.size() > 1) ? others[1] : 0;
          re_avail_a[slot][c] = (others[0] < c);
          re_avail_b[slot][c] = (others.size() > 1) && (others[1] < c);
          re_vdeg3[slot][c]   = (members.size() == 3);
        end
      end
    end
    begin
      int c;
      c = 0;
      foreach (rows[k]) begin
        row_start[slot][k] = c;
        row_degree[slot][k] = row_cols[rows[k]].size();
        c += row_degree[slot][k];
      end
    end
    p_layered[slot] = 0;
    prof_layered[slot] = 1'b0;
    prof_valid[slot] = 1'b1;
    prof_gf_m[slot*`KL_GF_M_W+:`KL_GF_M_W] = `KL_GF_M_W'(p_m[slot]);
    prof_z[slot*`KL_Z_W+:`KL_Z_W] = `KL_Z_W'(z);
    prof_mb[slot*`KL_MB_W+:`KL_MB_W] = `KL_MB_W'(rows.size());
    prof_nb[slot*`KL_NB_W+:`KL_NB_W] = `KL_NB_W'(col_order.size());
    prof_ncirc[slot*`KL_CIRC_W+:`KL_CIRC_W] = `KL_CIRC_W'(count);
    for (int p = 0; p < 4; p++) prof_phase_start[(slot*4+p)*8+:8] = 8'(starts[p]);
  endtask

  task automatic new_generation(input int slot);
    p_gen[slot] = (p_gen[slot] + 1) % 16;
    prof_gen[slot*`KL_GEN_W+:`KL_GEN_W] = `KL_GEN_W'(p_gen[slot]);
  endtask

  // list port A
  always @* begin
    int s, i, c;
    s = list_a_slot;
    i = list_a_index;
    list_a_row_entry = '0;
    list_a_col_entry = '0;
    list_a_row_entry[`KL_RE_ROW_LSB+:`KL_ROW_W] = `KL_ROW_W'(re_row[s][i]);
    list_a_row_entry[`KL_RE_COL_LSB+:`KL_COL_W] = `KL_COL_W'(re_col[s][i]);
    list_a_row_entry[`KL_RE_SHIFT_LSB+:`KL_SHIFT_W] = `KL_SHIFT_W'(re_shift[s][i]);
    list_a_row_entry[`KL_RE_LABEL_LSB+:GF_M_MAX] = GF_M_MAX'(re_label[s][i]);
    list_a_row_entry[`KL_RE_FIRST_BIT] = re_first[s][i];
    list_a_row_entry[`KL_RE_LAST_BIT] = re_last[s][i];
    list_a_row_entry[`KL_RE_DEG_LSB+:`KL_DEG_W] = `KL_DEG_W'(re_deg[s][i]);
    list_a_row_entry[`KL_RE_OTHER_A_LSB+:`KL_CIRC_W] = `KL_CIRC_W'(re_other_a[s][i]);
    list_a_row_entry[`KL_RE_OTHER_B_LSB+:`KL_CIRC_W] = `KL_CIRC_W'(re_other_b[s][i]);
    list_a_row_entry[`KL_RE_AVAIL_A_BIT] = re_avail_a[s][i];
    list_a_row_entry[`KL_RE_AVAIL_B_BIT] = re_avail_b[s][i];
    list_a_row_entry[`KL_RE_VDEG3_BIT] = re_vdeg3[s][i];
    c = ce_index[s][i];
    list_a_col_entry[`KL_CE_ROW_LSB+:`KL_ROW_W] = `KL_ROW_W'(re_row[s][c]);
    list_a_col_entry[`KL_CE_COL_LSB+:`KL_COL_W] = `KL_COL_W'(re_col[s][c]);
    list_a_col_entry[`KL_CE_SHIFT_LSB+:`KL_SHIFT_W] = `KL_SHIFT_W'(re_shift[s][c]);
    list_a_col_entry[`KL_CE_LABEL_LSB+:GF_M_MAX] = GF_M_MAX'(re_label[s][c]);
    list_a_col_entry[`KL_CE_CIRC_LSB+:`KL_CIRC_W] = `KL_CIRC_W'(c);
    list_a_col_entry[`KL_CE_FIRST_BIT] = ce_first[s][i];
    list_a_col_entry[`KL_CE_LAST_BIT] = ce_last[s][i];
    list_a_col_entry[`KL_CE_DEG_LSB+:`KL_VDEG_W] = `KL_VDEG_W'(ce_deg[s][i]);
  end

  function automatic int phase_of(input int slot, input int k);
    int p;
    p = 0;
    for (int q = 1; q < 4; q++) if (p_start[slot][q] <= k) p = q;
    return p;
  endfunction

  // ---------------------------------------------------------------------
  // Fake lane tables, tag and loading bits at set * 2 + bank

  localparam int SET_CN = 0;
  localparam int SET_VN = 1;

  longint now = 0;
  always @(posedge clk) now++;

  int current_job = -1;
  int model_iter = 0;
  int model_kind = 0;
  int load_time = 0;  // 0: random
  int load_left = 0;
  int loads_accepted = 0;
  int cancels = 0;
  longint cancel_time = 0;
  longint job_end_time = 0;
  int load_log_slot[$], load_log_phase[$], load_log_set[$], load_log_job[$], load_log_kind[$],
      load_log_iter[$];
  int model_layer = 0;
  int model_window = 0;
  bit model_unclean_seen = 0;
  int load_log_layer[$];
  bit load_log_unclean[$];

  always @(posedge clk) begin
    tbl_load_done <= 1'b0;
    if (!rst_n) begin
      tbl_tag_valid  <= 4'b0000;
      tbl_loading    <= 4'b0000;
      tbl_load_ready <= 1'b0;
    end else begin
      tbl_load_ready <= (tbl_loading == 4'b0000);
      for (int b = 0; b < 4; b++) begin
        if (tbl_tag_valid[b] && prof_busy[tbl_tag_slot[b*`KL_SLOT_W+:`KL_SLOT_W]])
          tbl_tag_valid[b] <= 1'b0;
      end
      // A cancel can cross the done of its load, and the lane table then
      // ignores it. The load stands.
      if (tbl_load_cancel && tbl_loading == 4'b0000) begin
        check(tbl_load_done, "cancel without a load");
      end else if (tbl_load_cancel) begin
        tbl_loading <= 4'b0000;
        cancels++;
        cancel_time = now;
      end else if (tbl_loading != 4'b0000) begin
        load_left--;
        if (load_left == 0) begin
          int b;
          for (int i = 0; i < 4; i++) if (tbl_loading[i]) b = i;
          tbl_loading <= 4'b0000;
          tbl_tag_valid[b] <= 1'b1;
          tbl_load_done <= 1'b1;
        end
      end
      if (tbl_load_valid && tbl_load_ready) begin
        int b;
        b = tbl_load_set * 2 + tbl_load_bank;
        check(tbl_load_bank != tbl_sel_bank[tbl_load_set], "load into the selected bank");
        check(prof_valid[tbl_load_slot] && !prof_busy[tbl_load_slot], "load from an unusable slot");
        tbl_loading[b] <= 1'b1;
        tbl_tag_valid[b] <= 1'b0;
        tbl_tag_slot[b*`KL_SLOT_W+:`KL_SLOT_W] <= tbl_load_slot;
        tbl_tag_gen[b*`KL_GEN_W+:`KL_GEN_W] <= tbl_load_gen;
        tbl_tag_phase[b*`KL_PHASE_W+:`KL_PHASE_W] <= tbl_load_phase;
        tbl_load_ready <= 1'b0;
        load_left = (load_time != 0) ? load_time : $urandom_range(150, 20);
        loads_accepted++;
        load_log_slot.push_back(tbl_load_slot);
        load_log_phase.push_back(tbl_load_phase);
        load_log_set.push_back(tbl_load_set);
        load_log_job.push_back(current_job);
        load_log_kind.push_back(model_kind);
        load_log_iter.push_back(model_iter);
        load_log_layer.push_back(model_layer);
        load_log_unclean.push_back(model_unclean_seen);
      end
    end
  end

  // passes waiting for their set, from the unit's own pass setup
  int cn_waits = 0;
  int vn_waits = 0;

  always @(posedge clk) begin
    if (rst_n && dut.state_reg == 3'd3 && dut.kind_reg != STEP_CHECK && dut.need_ready == 2'b00 &&
        !dut.abort_hit) begin
      if (dut.kind_reg == STEP_CN && dut.iter_reg != 1) cn_waits++;
      if (dut.kind_reg == STEP_VN) vn_waits++;
    end
  end

  // ---------------------------------------------------------------------
  // Jobs

  typedef struct {
    int tag;
    int ring;
    int slot;
    int max_iter;
    int s;
    int dst;
    bit half;
    int status;
    int converge_at;  // first check-node pass with zero syndrome, 0 for never
    bit final_zero;
    int abort_after;  // steps of the job before the abort, -1 for none
    // layered jobs: layer g of the job (iteration g / Mb + 1) is not clean when
    // dirty[g] is set, by its syndrome (reason bit 0) or a changed decision (bit 1)
    bit dirty[256];
    bit [1:0] reason[256];
  } job_t;

  job_t job_queue[$];
  job_t active_jobs[$];  // accepted by the DUT, in order
  int jobs_sent = 0;
  int jobs_done = 0;
  int fe_rate = 100;

  always @(posedge clk) begin
    if (!rst_n) begin
      fe_job_valid <= 1'b0;
    end else begin
      if (fe_job_valid && fe_job_ready) begin
        active_jobs.push_back(job_queue.pop_front());
        job_taken(active_jobs[active_jobs.size()-1]);
        fe_job_valid <= 1'b0;
      end else if (!fe_job_valid && job_queue.size() != 0 && $urandom_range(99) < fe_rate) begin
        job_t j;
        j = job_queue[0];
        fe_job_valid    <= 1'b1;
        fe_job_tag      <= `KL_TAG_W'(j.tag);
        fe_job_ring     <= `KL_RING_W'(j.ring);
        fe_job_slot     <= `KL_SLOT_W'(j.slot);
        fe_job_max_iter <= `KL_ITER_W'(j.max_iter);
        fe_job_s        <= `KL_LEN_W'(j.s);
        fe_job_dst      <= j.dst;
        fe_job_half     <= j.half;
        fe_job_status   <= `KL_STATUS_W'(j.status);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Pass model: the steps each pass must issue, in order

  typedef struct {
    bit [1:0] kind;
    int c;
    int col;
    int z0;
    int edge_number;
    int degree;
    bit node_start;
    bit node_end;
    int gap;  // empty cycles expected before this step
    bit read_a;
    bit read_b;
    bit layer_first;
    bit layer_last;
  } step_t;

  step_t expected[$];
  int model_job_index = 0;  // index in active_jobs of the job being decoded
  int model_weight = 0;
  int model_steps_of_job = 0;
  bit model_active = 0;
  bit dec_owned = 1;
  bit ch_released = 0;
  bit last_node_end = 1;
  bit aborting = 0;
  int status_count[16];
  int bubbles_seen[16];
  int reads_seen[4];

  task automatic build_pass(input int slot, input bit [1:0] kind);
    step_t s;
    int previous_degree;
    int z;
    z = p_z[slot];
    previous_degree = 0;
    expected.delete();
    s.kind = kind;
    if (kind == STEP_VN) begin
      int i;
      i = 0;
      while (i < p_c[slot]) begin
        int d;
        d = ce_deg[slot][i];
        for (int z0 = 0; z0 < z; z0 += LANES) begin
          for (int e = 0; e < d; e++) begin
            s.c = ce_index[slot][i+e];
            s.col = re_col[slot][s.c];
            s.z0 = z0;
            s.edge_number = e;
            s.degree = d;
            s.node_start = (e == 0);
            s.node_end = (e == d - 1);
            s.gap = (e == 0 && previous_degree > d) ? previous_degree - d : 0;
            expected.push_back(s);
          end
          previous_degree = d;
        end
        i += d;
      end
    end else begin
      int i;
      i = 0;
      while (i < p_c[slot]) begin
        int d;
        d = re_deg[slot][i];
        for (int z0 = 0; z0 < z; z0 += LANES) begin
          for (int e = d - 1; e >= 0; e--) begin
            s.c = i + e;
            s.col = re_col[slot][s.c];
            s.z0 = z0;
            s.edge_number = e;
            s.degree = d;
            s.node_start = (e == d - 1);
            s.node_end = (e == 0);
            s.gap = (e == d - 1 && previous_degree > d) ? previous_degree - d : 0;
            expected.push_back(s);
          end
          previous_degree = d;
        end
        i += d;
      end
    end
  endtask

  // one layer: the row groups of row-order position r, as in a check-node pass
  task automatic build_layer(input int slot, input int r, input int iteration);
    step_t s;
    int d, z;
    z = p_z[slot];
    d = row_degree[slot][r];
    expected.delete();
    s.kind = STEP_LAYER;
    s.gap  = 0;
    for (int z0 = 0; z0 < z; z0 += LANES) begin
      for (int e = d - 1; e >= 0; e--) begin
        s.c = row_start[slot][r] + e;
        s.col = re_col[slot][s.c];
        s.z0 = z0;
        s.edge_number = e;
        s.degree = d;
        s.node_start = (e == d - 1);
        s.node_end = (e == 0);
        s.read_a = (iteration == 1) ? re_avail_a[slot][s.c] : 1'b1;
        s.read_b = (iteration == 1) ? re_avail_b[slot][s.c] : re_vdeg3[slot][s.c];
        s.layer_first = (z0 == 0 && e == d - 1);
        s.layer_last = (z0 + LANES == z && e == 0);
        expected.push_back(s);
      end
    end
  endtask

  function automatic bit layer_clean(input job_t j, input int iteration, input int r);
    int g;
    g = (iteration - 1) * p_rows[j.slot] + r;
    return iteration >= 2 && !j.dirty[g];
  endfunction

  function automatic job_t model_job();
    return active_jobs[model_job_index];
  endfunction

  // what the checks of pass k report: zero on the converging pass
  function automatic bit pass_zero(input job_t j, input int k, input bit [1:0] kind);
    if (kind == STEP_CHECK) return j.final_zero;
    return (j.converge_at != 0 && k == j.converge_at);
  endfunction

  // ---------------------------------------------------------------------
  // Fake memory and lanes

  typedef struct {
    longint due;
    bit syn;
    bit zero;
    bit out;      // a layered step's output
    bit changed;
    bit unknown;  // lane results of iteration 1, read from unwritten decisions
  } flight_t;

  flight_t flight[$];
  int ready_rate = 100;
  int gap_count = 0;
  bit gap_counting = 0;
  int steps_total = 0;

  // mm_idle and syndrome results as the issued steps drain
  always @(posedge clk) begin
    cn_syn_valid <= 1'b0;
    cn_out_valid <= 1'b0;
    cn_out_changed <= 1'b0;
    if (flight.size() != 0 && flight[0].due <= now) begin
      flight_t f;
      f = flight.pop_front();
      if (f.syn) begin
        logic [LANES-1:0] flags;
        flags = f.zero ? '0 : LANES'($urandom);
        if (!f.zero && flags == '0) flags[0] = 1'b1;
        if (f.unknown) flags = 'x;
        cn_syn_valid   <= 1'b1;
        cn_syn_nonzero <= flags;
        model_weight += $countones(flags);
      end
      if (f.out) begin
        cn_out_valid   <= 1'b1;
        cn_out_changed <= f.unknown ? 1'bx : f.changed;
      end
    end
    // a step taken at this edge is in flight from the next cycle on, as in
    // the message memory
    mm_idle <= (flight.size() == 0) && !(step_valid && step_ready);
    step_ready <= rst_n && ($urandom_range(99) < ready_rate);
  end

  // step checks
  always @(posedge clk) begin
    if (rst_n && step_valid && step_ready) begin
      job_t j;
      step_t s;
      flight_t f;
      longint due;
      j = model_job();
      check(model_active, "step with no job in the decoder");
      check(expected.size() != 0, "step beyond the end of the pass");
      if (expected.size() != 0) s = expected.pop_front();
      steps_total++;
      model_steps_of_job++;

      check(step_kind == s.kind, $sformatf("kind %0d, model %0d", step_kind, s.kind));
      if (s.kind == STEP_LAYER) begin
        int block;
        block = p_z[j.slot] / LANES;
        check(step_first_pass == !(s.read_a || s.read_b) && step_syn, "layer first_pass or syn");
        check(step_read_a == s.read_a && step_read_b == s.read_b, $sformatf(
              "layer reads a %0d b %0d, model %0d %0d in iteration %0d", step_read_a, step_read_b,
              s.read_a, s.read_b, model_iter));
        check(step_base_a == EDGE_AW'(re_other_a[j.slot][s.c] * block) &&
                  step_base_b == EDGE_AW'(re_other_b[j.slot][s.c] * block), $sformatf(
              "other edge bases %0d %0d, model %0d %0d", step_base_a, step_base_b,
              re_other_a[j.slot][s.c] * block, re_other_b[j.slot][s.c] * block));
        if (model_iter == 1) reads_seen[{s.read_a, s.read_b}]++;
        // plain rule: the layer before has drained
        if (s.layer_first) check(flight.size() == 0, "layer started before the last one drained");
        check(dec_owned, "layered step while kl_output owns the decisions");
      end else begin
        check(step_first_pass == (model_kind == STEP_CN && model_iter == 1), "first_pass");
        check(step_syn == (model_kind == STEP_CHECK || (model_kind == STEP_CN && model_iter >= 2)),
              "syn");
        check(!step_read_a && !step_read_b, "flooding step reads an other edge");
        // The other edge bases are zero outside layered steps, which keeps the
        // sequencer's base multipliers still in flooding jobs.
        check(step_base_a == '0 && step_base_b == '0, $sformatf(
              "other edge bases %0d %0d on a flooding step", step_base_a, step_base_b));
      end
      check(step_half == j.half, "half");
      check(step_base == EDGE_AW'(s.c * (p_z[j.slot] / LANES)), $sformatf(
            "base %0d, model %0d", step_base, s.c * (p_z[j.slot] / LANES)));
      check(step_col == s.col, "col");
      check(step_shift == re_shift[j.slot][s.c], "shift");
      check(step_label == re_label[j.slot][s.c], "label");
      check(step_z == p_z[j.slot] && step_z0 == s.z0, "z or z0");
      check(step_node_start == s.node_start && step_node_end == s.node_end, "node flags");
      check(step_edge == s.edge_number && step_degree == s.degree, $sformatf(
            "edge %0d degree %0d, model %0d %0d", step_edge, step_degree, s.edge_number, s.degree));
      check(gf_m == p_m[j.slot], "gf_m");
      check(!gap_counting || gap_count == s.gap, $sformatf(
            "%0d empty cycles before a degree-%0d node, model %0d", gap_count, s.degree, s.gap));
      if (s.gap != 0 && gap_counting) bubbles_seen[s.gap]++;
      gap_counting = 1;
      gap_count = 0;
      last_node_end = step_node_end;

      // tables of the pass, both sets for a layer
      if (s.kind == STEP_LAYER) begin
        for (int set = 0; set < 2; set++) begin
          int b;
          b = set * 2 + tbl_sel_bank[set];
          check(
              tbl_tag_valid[b] && !tbl_loading[b] &&
                    tbl_tag_slot[b*`KL_SLOT_W+:`KL_SLOT_W] == j.slot &&
                    tbl_tag_gen[b*`KL_GEN_W+:`KL_GEN_W] == p_gen[j.slot] &&
                    tbl_tag_phase[b*`KL_PHASE_W+:`KL_PHASE_W] == phase_of(
              j.slot, model_iter), $sformatf(
              "layer: selected bank of set %0d does not hold slot %0d phase %0d", set, j.slot,
              phase_of(j.slot, model_iter)));
        end
      end else if (s.kind != STEP_CHECK) begin
        int b;
        b = (s.kind == STEP_VN) * 2 + tbl_sel_bank[s.kind == STEP_VN];
        check(
            tbl_tag_valid[b] && !tbl_loading[b] &&
                  tbl_tag_slot[b*`KL_SLOT_W+:`KL_SLOT_W] == j.slot &&
                  tbl_tag_gen[b*`KL_GEN_W+:`KL_GEN_W] == p_gen[j.slot] &&
                  tbl_tag_phase[b*`KL_PHASE_W+:`KL_PHASE_W] == phase_of(
            j.slot, model_iter), $sformatf(
            "selected bank of set %0d does not hold slot %0d phase %0d", s.kind == STEP_VN, j.slot,
            phase_of(j.slot, model_iter)
            ));
      end
      if (s.kind == STEP_VN && model_iter == 1)
        check(dec_owned, "decisions still owned by kl_output");
      if (s.kind == STEP_VN || s.kind == STEP_LAYER || (s.kind == STEP_CN && model_iter == 1))
        check(!ch_released, "channel read after ch_release");

      // the memory drains in order with a random latency
      due = now + $urandom_range(12, 3);
      if (flight.size() != 0 && flight[$].due > due) due = flight[$].due;
      f.due  = due;
      f.syn  = step_node_end && step_syn;
      f.zero = pass_zero(j, model_iter, s.kind);
      f.out = 0;
      f.changed = 0;
      f.unknown = 0;
      if (s.kind == STEP_LAYER) begin
        int g;
        g = (model_iter - 1) * p_rows[j.slot] + model_layer;
        // a dirty layer shows in the first group's syndrome and in its last output
        f.zero = !(j.dirty[g] && j.reason[g][0] && s.z0 == 0);
        f.out = 1;
        f.changed = j.dirty[g] && j.reason[g][1] && s.layer_last;
        f.unknown = (model_iter == 1);
      end
      flight.push_back(f);

      // abort of the running job
      if (j.abort_after >= 0 && model_steps_of_job == j.abort_after) abort_ring[j.ring] <= 1'b1;
    end else if (rst_n && !step_valid && gap_counting) begin
      gap_count++;
    end
  end

  // the next pass of the model once a pass has been issued and drained
  always @(posedge clk) begin
    if (rst_n && model_active && expected.size() == 0 && flight.size() == 0 && !aborting) begin
      job_t j;
      j = model_job();
      if (model_kind == STEP_LAYER) begin
        bit clean;
        clean = layer_clean(j, model_iter, model_layer);
        if (model_iter >= 2 && !clean) model_unclean_seen = 1;
        model_window = clean ? model_window + 1 : 0;
        if (model_window == p_rows[j.slot]) begin
          finish_model(ST_OK, model_iter, 0);
        end else if (model_layer == p_rows[j.slot] - 1 && model_iter == j.max_iter) begin
          model_kind   = STEP_CHECK;
          model_weight = 0;
          build_pass(j.slot, STEP_CN);
          foreach (expected[i]) expected[i].kind = STEP_CHECK;
        end else begin
          if (model_layer == p_rows[j.slot] - 1) begin
            model_iter++;
            model_layer = 0;
            model_unclean_seen = 0;
          end else begin
            model_layer++;
          end
          build_layer(j.slot, model_layer, model_iter);
        end
      end else if (model_kind == STEP_CN) begin
        if (model_iter >= 2 && j.converge_at == model_iter) begin
          finish_model(ST_OK, model_iter, 0);
        end else begin
          model_kind = STEP_VN;
          build_pass(j.slot, STEP_VN);
        end
      end else if (model_kind == STEP_VN) begin
        if (model_iter == j.max_iter) begin
          model_kind   = STEP_CHECK;
          model_weight = 0;
          build_pass(j.slot, STEP_CN);
          foreach (expected[i]) expected[i].kind = STEP_CHECK;
        end else begin
          model_iter++;
          model_kind   = STEP_CN;
          model_weight = 0;
          build_pass(j.slot, STEP_CN);
        end
      end else begin
        finish_model(j.final_zero ? ST_OK : ST_NOT_CONVERGED, j.max_iter, model_weight);
      end
      gap_counting = 0;
    end
  end

  // A table wait is only seen while the model's pass or layer lacks a set of
  // its phase in a bank that is valid and not loading. The unit registers
  // table_wait, so it is held against the state of the cycle before.
  int layer_wait_cycles = 0;
  int table_wait_cycles = 0;
  bit wait_allowed = 0;
  bit wait_in_layer = 0;
  string wait_problem = "";

  function automatic bit set_ready(input int set, input int slot, input int phase);
    for (int b = 0; b < 2; b++) begin
      int e;
      e = set * 2 + b;
      if (tbl_tag_valid[e] && !tbl_loading[e] && tbl_tag_slot[e*`KL_SLOT_W+:`KL_SLOT_W] == slot &&
          tbl_tag_gen[e*`KL_GEN_W+:`KL_GEN_W] == p_gen[slot] &&
          tbl_tag_phase[e*`KL_PHASE_W+:`KL_PHASE_W] == phase)
        return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && table_wait) begin
      table_wait_cycles++;
      if (wait_in_layer) layer_wait_cycles++;
      check(wait_allowed, wait_problem);
    end
    wait_in_layer = 0;
    if (!model_active || model_kind == STEP_CHECK) begin
      wait_allowed = 0;
      wait_problem = "table wait outside a pass that uses tables";
    end else begin
      int slot, phase;
      bit ready;
      slot  = active_jobs[model_job_index].slot;
      phase = phase_of(slot, model_iter);
      if (model_kind == STEP_LAYER) begin
        wait_in_layer = 1;
        ready = set_ready(SET_CN, slot, phase) && set_ready(SET_VN, slot, phase);
      end else begin
        ready = set_ready(model_kind == STEP_VN, slot, phase);
      end
      // the unit sees a load's done a cycle after the bank shows its tag
      wait_allowed = !ready || tbl_load_done;
      wait_problem = $sformatf("table wait with the sets of phase %0d in banks", phase);
    end
  end

  // results expected from kl_iter_ctl, in order
  int exp_status[$], exp_iter[$], exp_weight[$];

  task automatic finish_model(input int status, input int iterations, input int weight);
    exp_status.push_back(status);
    exp_iter.push_back(iterations);
    exp_weight.push_back(weight);
    model_active = 0;
    expected.delete();
  endtask

  // a job entering the decoder
  task automatic job_taken(input job_t j);
    check(!model_active, "job taken while another is decoding");
    model_job_index = active_jobs.size() - 1;
    current_job = j.tag;
    model_steps_of_job = 0;
    ch_released = 0;
    last_node_end = 1;
    if (j.status != ST_OK) begin
      exp_status.push_back(j.status);
      exp_iter.push_back(0);
      exp_weight.push_back(0);
    end else if (j.abort_after == 0) begin
      abort_ring[j.ring] <= 1'b1;
      aborting = 1;
      exp_status.push_back(ST_ABORTED);
      exp_iter.push_back(0);
      exp_weight.push_back(0);
    end else begin
      model_active = 1;
      model_iter   = 1;
      model_kind   = STEP_CN;
      model_weight = 0;
      gap_counting = 0;
      model_layer  = 0;
      model_window = 0;
      model_unclean_seen = 0;
      if (p_layered[j.slot]) begin
        model_kind = STEP_LAYER;
        build_layer(j.slot, 0, 1);
      end else begin
        build_pass(j.slot, STEP_CN);
      end
    end
  endtask

  // abort of the decoding job's ring: the model stops expecting steps
  always @(posedge clk) begin
    if (rst_n && model_active && abort_ring[model_job().ring] && !aborting) begin
      aborting = 1;
      exp_status.push_back(ST_ABORTED);
      exp_iter.push_back(0);
      exp_weight.push_back(0);
    end
  end

  // ---------------------------------------------------------------------
  // Fake output stage

  int out_rate = 100;
  int release_delay = 0;
  int release_extra = 0;
  int channel_releases = 0;

  always @(posedge clk) begin
    dec_release_valid <= 1'b0;
    out_job_ready <= rst_n && ($urandom_range(99) < out_rate);
    if (release_delay > 0) begin
      release_delay--;
      if (release_delay == 0) begin
        dec_release_valid <= 1'b1;
        dec_owned = 1;
      end
    end
    if (rst_n && ch_release_valid) begin
      job_t j;
      j = active_jobs[active_jobs.size()-1];
      check(!ch_released, "second ch_release for a job");
      check(ch_release_half == j.half, "ch_release half");
      ch_released = 1;
      channel_releases++;
      job_end_time = now;
    end
    if (rst_n && out_job_valid && out_job_ready) begin
      job_t j;
      check(exp_status.size() != 0, "out_job with nothing expected");
      j = active_jobs[jobs_done];
      if (exp_status.size() != 0) begin
        int status, iterations, weight;
        status = exp_status.pop_front();
        iterations = exp_iter.pop_front();
        weight = exp_weight.pop_front();
        check(out_job_tag == j.tag && out_job_ring == j.ring && out_job_slot == j.slot,
              "out_job identity");
        check(out_job_s == j.s && out_job_dst == j.dst, "out_job s or dst");
        check(out_job_status == status, $sformatf(
              "job %0d status %0d, model %0d", j.tag, out_job_status, status));
        if (status != ST_ABORTED) begin
          check(out_job_iterations == iterations, $sformatf(
                "job %0d iterations %0d, model %0d", j.tag, out_job_iterations, iterations));
          check(out_job_weight == weight, $sformatf(
                "job %0d weight %0d, model %0d", j.tag, out_job_weight, weight));
        end
      end
      check(ch_released, "job left without ch_release");
      if (out_job_status == ST_OK || out_job_status == ST_NOT_CONVERGED) begin
        dec_owned = 0;
        release_delay = $urandom_range(200, 5) + release_extra;
      end
      if (aborting) begin
        check(last_node_end, "aborted job left a node unfinished");
        abort_ring <= '0;
        aborting = 0;
        model_active = 0;
        expected.delete();
      end
      status_count[out_job_status]++;
      jobs_done++;
    end
  end

  // ---------------------------------------------------------------------
  // Scenarios

  int next_tag = 0;

  function automatic job_t make_job(input int slot, input int max_iter, input int converge_at);
    job_t j;
    j.tag  = next_tag % 4;
    j.ring = next_tag % 3;
    next_tag++;
    j.slot = slot;
    j.max_iter = max_iter;
    j.s = $urandom_range(100);
    j.dst = $urandom;
    j.half = next_tag[0];
    j.status = ST_OK;
    j.converge_at = converge_at;
    j.final_zero = $urandom_range(1);
    j.abort_after = -1;
    return j;
  endfunction

  task automatic run_jobs(input job_t jobs[$]);
    int target;
    target = jobs_done + jobs.size();
    foreach (jobs[i]) job_queue.push_back(jobs[i]);
    while (jobs_done != target) @(posedge clk);
    while (release_delay != 0) @(posedge clk);
    repeat (5) @(posedge clk);
  endtask

  // loads logged since a given index whose job is `tag'
  function automatic int loads_since(input int first);
    return load_log_slot.size() - first;
  endfunction

  task automatic degree_drop_profile(input int slot, input int starts[4]);
    int rows[$];
    int row_cols[8][$];
    int col_order[$];
    // rows of degree 12, 4, 8, 4 in list order; columns 0, 1, 4, 5 of degree 3
    for (int c = 0; c < 12; c++) row_cols[0].push_back(c);
    for (int c = 0; c < 4; c++) row_cols[1].push_back(c);
    for (int c = 4; c < 12; c++) row_cols[2].push_back(c);
    row_cols[3] = '{0, 1, 4, 5};
    rows = '{0, 1, 2, 3};
    col_order = '{0, 2, 1, 3, 4, 6, 5, 7, 8, 9, 10, 11};
    make_profile(slot, 32, starts, rows, row_cols, col_order);
  endtask

  task automatic random_profile(input int slot, input int z, input int starts[4]);
    int rows[$];
    int row_cols[8][$];
    int col_order[$];
    int mb, nb;
    mb = $urandom_range(4, 3);
    nb = $urandom_range(10, mb + 2);
    for (int j = 0; j < nb; j++) begin
      int picks  [$];
      int degree;
      for (int r = 0; r < mb; r++) picks.push_back(r);
      picks.shuffle();
      degree = $urandom_range(3, 2);
      for (int e = 0; e < degree; e++) row_cols[picks[e]].push_back(j);
    end
    for (int r = 0; r < mb; r++) begin
      rows.push_back(r);
      row_cols[r].shuffle();
    end
    rows.shuffle();
    for (int j = 0; j < nb; j++) col_order.push_back(j);
    col_order.shuffle();
    make_profile(slot, z, starts, rows, row_cols, col_order);
  endtask

  // a layered profile of mb rows, every row with two columns or more
  task automatic layered_profile(input int slot, input int z, input int mb, input int starts[4]);
    int rows[$];
    int row_cols[8][$];
    int col_order[$];
    int nb;
    nb = $urandom_range(16, mb + 2);
    for (int j = 0; j < nb; j++) begin
      int picks[$];
      int degree;
      for (int r = 0; r < mb; r++) if (r != j % mb) picks.push_back(r);
      picks.shuffle();
      picks.push_front(j % mb);
      degree = $urandom_range(3, 2);
      for (int e = 0; e < degree; e++) row_cols[picks[e]].push_back(j);
    end
    for (int r = 0; r < mb; r++) begin
      rows.push_back(r);
      row_cols[r].shuffle();
    end
    rows.shuffle();
    for (int j = 0; j < nb; j++) col_order.push_back(j);
    col_order.shuffle();
    make_profile(slot, z, starts, rows, row_cols, col_order);
    p_layered[slot] = 1;
    prof_layered[slot] = 1'b1;
  endtask

  // layers from clean_from on are clean, the ones before it are not
  function automatic job_t layered_job(input int slot, input int max_iter, input int clean_from);
    job_t j;
    j = make_job(slot, max_iter, 0);
    for (int g = 0; g < 256; g++) begin
      j.dirty[g]  = (g < clean_from);
      j.reason[g] = 2'(g % 3 + 1);
    end
    return j;
  endfunction

  // the phase loads logged since first for a slot and phase, as {set, iteration, layer, unclean}
  function automatic int phase_loads(input int first, input int slot, input int phase,
                                     input int set);
    int count;
    count = 0;
    for (int i = first; i < load_log_slot.size(); i++)
      if (load_log_slot[i] == slot && load_log_phase[i] == phase && load_log_set[i] == set) count++;
    return count;
  endfunction

  initial begin
    int seed;
    job_t jobs[$];
    int first_load;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (p_gen[s]) p_gen[s] = 0;

    random_profile(0, 64, '{1, 3, 255, 255});
    random_profile(1, 32, '{1, 1, 2, 4});
    random_profile(2, 16, '{1, 2, 3, 5});
    degree_drop_profile(3, '{1, 2, 255, 255});
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // degree drops of 12 to 4 and 3 to 2
    $display("degree drops");
    jobs.delete();
    jobs.push_back(make_job(3, 3, 0));
    jobs.push_back(make_job(3, 4, 3));
    run_jobs(jobs);
    check(bubbles_seen[8] != 0 && bubbles_seen[4] != 0 && bubbles_seen[1] != 0,
          "degree drops 12 to 4, 8 to 4 and 3 to 2 not seen");

    // back-to-back jobs of one profile need no load in steady state
    $display("steady state");
    jobs.delete();
    for (int n = 0; n < 3; n++) jobs.push_back(make_job(0, 20, 4));
    run_jobs(jobs);
    first_load = load_log_slot.size();
    jobs.delete();
    for (int n = 0; n < 5; n++) jobs.push_back(make_job(0, 20, 4));
    run_jobs(jobs);
    check(loads_since(first_load) == 0, $sformatf(
          "%0d loads in steady state", loads_since(first_load)));

    // phase switch on the last iteration while the next job's first phase is wanted
    $display("switch on the last iteration");
    begin
      job_t a, b;
      int first;
      int found[2][2];
      a = make_job(0, 3, 0);
      b = make_job(2, 2, 2);
      jobs.delete();
      jobs.push_back(make_job(2, 1, 0));
      run_jobs(jobs);
      new_generation(0);
      first   = load_log_slot.size();
      fe_rate = 100;
      jobs.delete();
      jobs.push_back(a);
      jobs.push_back(b);
      run_jobs(jobs);
      // Job a loads the check-node set of phase 1 in its second
      // variable-node pass and the variable-node set in the check-node pass
      // of iteration 3. The idle banks then take slot 2 phase 0, each set
      // once job a has selected its own set of phase 1.
      foreach (found[i, k]) found[i][k] = 0;
      for (int i = first; i < load_log_slot.size(); i++) begin
        $display("  load slot %0d phase %0d set %0d during job %0d kind %0d iteration %0d",
                 load_log_slot[i], load_log_phase[i], load_log_set[i], load_log_job[i],
                 load_log_kind[i], load_log_iter[i]);
        if (load_log_slot[i] == 0 && load_log_phase[i] == 1) begin
          found[0][load_log_set[i]]++;
          if (load_log_set[i] == SET_CN)
            check(load_log_kind[i] == STEP_VN && load_log_iter[i] == 2,
                  "check-node set of phase 1 not loaded in the variable-node pass before the switch");
          else
            check(load_log_kind[i] == STEP_CN && load_log_iter[i] == 3,
                  "variable-node set of phase 1 not loaded in the first check-node pass of phase 1");
        end
        if (load_log_slot[i] == 2 && load_log_phase[i] == 0) begin
          found[1][load_log_set[i]]++;
          check(load_log_job[i] == a.tag && load_log_iter[i] == 3,
                "next job's first phase not loaded during the last iteration");
          if (load_log_set[i] == SET_VN)
            check(load_log_kind[i] != STEP_CN,
                  "next job's variable-node set loaded before the job's own was selected");
        end
      end
      check(found[0][0] == 1 && found[0][1] == 1 && found[1][0] == 1 && found[1][1] == 1,
            "each set of phase 1 and of the next job's phase not loaded exactly once");
    end

    // a profile load accepted for the job's slot stays pending: the next
    // phase must still load, one set at a time
    $display("pending profile load");
    begin
      job_t d;
      int   first;
      int   starts[4];
      starts = '{1, 5, 255, 255};
      random_profile(1, 32, starts);
      new_generation(1);
      first = load_log_slot.size();
      d = make_job(1, 8, 0);
      jobs.delete();
      jobs.push_back(d);
      run_jobs(jobs);
      check(load_log_slot.size() - first == 4, $sformatf(
            "%0d set loads for the pending-load case", load_log_slot.size() - first));
      for (int i = first; i < load_log_slot.size(); i++) begin
        if (load_log_phase[i] == 0 && load_log_set[i] == SET_VN)
          check(load_log_kind[i] == STEP_CN && load_log_iter[i] == 1,
                "variable-node set of phase 0 not loaded in the first check-node pass");
        if (load_log_phase[i] == 1 && load_log_set[i] == SET_CN)
          check(load_log_kind[i] == STEP_VN && load_log_iter[i] == 4,
                "check-node set of phase 1 not loaded in iteration 4");
        if (load_log_phase[i] == 1 && load_log_set[i] == SET_VN)
          check(load_log_kind[i] == STEP_CN && load_log_iter[i] == 5,
                "variable-node set of phase 1 not loaded in iteration 5");
      end
    end

    // Slow set loads: the check-node pass after a phase switch and the
    // variable-node passes wait for their sets.
    $display("passes waiting for their sets");
    begin
      int cn_before;
      int vn_before;
      cn_before = cn_waits;
      vn_before = vn_waits;
      new_generation(1);
      load_time = 2000;
      jobs.delete();
      jobs.push_back(make_job(1, 6, 0));
      run_jobs(jobs);
      load_time = 0;
      check(cn_waits > cn_before, "no check-node pass waited for its set after a phase switch");
      check(vn_waits > vn_before, "no variable-node pass waited for its set");
    end

    // A job that converges in the first check-node pass of a new phase ends
    // while the variable-node set of that phase loads. No job needs it, so it
    // is cancelled within a few cycles of the job's end.
    $display("cancel at the end of a job");
    begin
      int cancels_before;
      cancels_before = cancels;
      new_generation(1);
      jobs.delete();
      jobs.push_back(make_job(1, 8, 5));
      fork
        run_jobs(jobs);
        begin
          wait (model_iter == 5 && model_kind == STEP_CN);
          load_time = 3000;
        end
      join
      load_time = 0;
      check(cancels == cancels_before + 1, "load of an ended job not cancelled");
      check(cancel_time >= job_end_time && cancel_time - job_end_time <= 4, $sformatf(
            "load cancelled %0d cycles after the job's end", cancel_time - job_end_time));
      check(load_log_phase[$] == 1 && load_log_set[$] == SET_VN,
            "the cancelled load was not the variable-node set of phase 1");
    end

    // An abort of one ring's job leaves running the load made for the next
    // job, of another ring, and that job then uses it.
    $display("abort with another ring's load in flight");
    begin
      job_t x, y;
      int cancels_before;
      int first;
      int next_loads;
      cancels_before = cancels;
      new_generation(2);
      x = make_job(0, 2, 0);
      y = make_job(2, 2, 0);
      check(x.ring != y.ring, "jobs of one ring");
      first = load_log_slot.size();
      load_time = 400;
      jobs.delete();
      jobs.push_back(x);
      jobs.push_back(y);
      fork
        run_jobs(jobs);
        begin
          wait (load_log_slot.size() > first && load_log_slot[$] == 2 && tbl_loading != 4'b0000);
          check(current_job == x.tag, "next job's load not made during the job before it");
          repeat (20) @(posedge clk);
          abort_ring[x.ring] <= 1'b1;
        end
      join
      load_time = 0;
      check(cancels == cancels_before, "abort of one ring cancelled another ring's load");
      next_loads = 0;
      for (int i = first; i < load_log_slot.size(); i++)
      if (load_log_slot[i] == 2 && load_log_phase[i] == 0 && load_log_set[i] == SET_CN)
        next_loads++;
      check(next_loads == 1, $sformatf("%0d check-node set loads for the next job", next_loads));
    end

    // An abort of the next job's ring cancels the load made for it, while the
    // job before it, of another ring, runs on.
    $display("abort of the next job during its load");
    begin
      job_t x, y;
      int cancels_before;
      int aborted_before;
      int first;
      cancels_before = cancels;
      aborted_before = status_count[ST_ABORTED];
      new_generation(2);
      x = make_job(0, 2, 0);
      y = make_job(2, 2, 0);
      check(x.ring != y.ring, "jobs of one ring");
      first = load_log_slot.size();
      load_time = 400;
      jobs.delete();
      jobs.push_back(x);
      jobs.push_back(y);
      fork
        run_jobs(jobs);
        begin
          wait (load_log_slot.size() > first && load_log_slot[$] == 2 && tbl_loading != 4'b0000);
          check(current_job == x.tag, "next job's load not made during the job before it");
          repeat (20) @(posedge clk);
          check(current_job == x.tag && tbl_loading != 4'b0000,
                "the job before it ended or the load finished before the abort");
          abort_ring[y.ring] <= 1'b1;
        end
      join
      load_time = 0;
      check(cancels == cancels_before + 1, "load for an aborted next job not cancelled");
      check(status_count[ST_ABORTED] == aborted_before + 1, "next job not aborted alone");
    end

    // abort during a table load
    $display("abort during a load");
    begin
      job_t e;
      int   cancels_before;
      cancels_before = cancels;
      new_generation(2);
      load_time = 400;
      e = make_job(2, 4, 0);
      jobs.delete();
      jobs.push_back(e);
      fork
        run_jobs(jobs);
        begin
          // abort once the load has started
          wait (tbl_loading != 4'b0000);
          repeat (20) @(posedge clk);
          abort_ring[e.ring] <= 1'b1;
        end
      join
      load_time = 0;
      check(cancels == cancels_before + 1, "load of an aborted job not cancelled");
    end

    // the longest iteration limit, then an abort as the next job of the same
    // slot starts, while its list is still valid
    $display("limit of 32 and an abort at the start");
    begin
      job_t f;
      int   not_converged_before;
      int   aborted_before;
      not_converged_before = status_count[ST_NOT_CONVERGED];
      aborted_before = status_count[ST_ABORTED];
      jobs.delete();
      f = make_job(2, 32, 0);
      f.final_zero = 0;
      jobs.push_back(f);
      f = make_job(2, 3, 0);
      f.abort_after = 0;
      jobs.push_back(f);
      run_jobs(jobs);
      check(
          status_count[ST_NOT_CONVERGED] == not_converged_before + 1 &&
                status_count[ST_ABORTED] == aborted_before + 1,
          "outcomes of the 32-iteration job and the aborted job");
    end

    // A profile load of the job's slot starts while the tables are being
    // copied from it. The copy is cancelled and made again once the slot is
    // usable, here with the same profile and generation.
    $display("profile load during a table load");
    begin
      job_t g;
      int   cancels_before;
      int   first;
      cancels_before = cancels;
      new_generation(2);
      load_time = 300;
      g = make_job(2, 3, 2);
      first = load_log_slot.size();
      jobs.delete();
      jobs.push_back(g);
      fork
        run_jobs(jobs);
        begin
          wait (tbl_loading != 4'b0000);
          repeat (20) @(posedge clk);
          prof_busy[2] <= 1'b1;
          repeat (30) @(posedge clk);
          prof_busy[2] <= 1'b0;
        end
      join
      load_time = 0;
      for (int i = first; i < load_log_slot.size(); i++)
        $display("  load slot %0d phase %0d set %0d during job %0d kind %0d iteration %0d",
                 load_log_slot[i], load_log_phase[i], load_log_set[i], load_log_job[i],
                 load_log_kind[i], load_log_iter[i]);
      // The job converges in the first check-node pass of phase 1, so the
      // variable-node set of phase 1 is cancelled at its end as well.
      check(cancels == cancels_before + 2, $sformatf(
            "%0d table loads cancelled, expected the profile load's and the job end's",
            cancels - cancels_before));
      check(load_log_phase[$] == 1 && load_log_set[$] == SET_VN,
            "last load not the variable-node set of phase 1");
      check(load_log_slot.size() - first >= 2, "cancelled table load not made again");
    end

    // random jobs with errors, aborts and back-pressure
    $display("random jobs");
    for (int round = 0; round < 3; round++) begin
      ready_rate = (round == 1) ? 60 : 100;
      out_rate = (round == 2) ? 30 : 100;
      fe_rate = 50;
      jobs.delete();
      for (int n = 0; n < 15; n++) begin
        job_t j;
        int   slot;
        slot = $urandom_range(3);
        j = make_job(slot, $urandom_range(6, 1), 0);
        if ($urandom_range(2) == 0) j.converge_at = $urandom_range(j.max_iter + 1, 2);
        if ($urandom_range(9) == 0) j.status = `KL_ST_DMA_READ_ERR;
        if ($urandom_range(7) == 0) j.abort_after = $urandom_range(300, 1);
        if (round == 0 && n == 0) j.status = `KL_ST_DMA_READ_ERR;
        if (round == 0 && n == 1) j.abort_after = 0;
        jobs.push_back(j);
      end
      run_jobs(jobs);

      // a new profile in one slot between rounds: its tables drop while it loads
      begin
        int slot;
        slot = $urandom_range(2);
        prof_busy[slot] = 1'b1;
        repeat (3) @(posedge clk);
        random_profile(slot, (slot == 0) ? 64 : 32, '{1, 2, 4, 255});
        new_generation(slot);
        prof_busy[slot] = 1'b0;
      end
    end

    // Layered jobs: the window of clean layers, the final check at the limits
    // of 1, 2 and 32, and the reads of iteration 1.
    $display("layered stop window");
    begin
      job_t l;
      int mb;
      int starts[4];
      starts = '{1, 2, 255, 255};
      fe_rate = 100;
      ready_rate = 100;
      out_rate = 100;
      layered_profile(1, 32, 4, starts);
      new_generation(1);
      layered_profile(3, 16, 8, '{1, 255, 255, 255});
      new_generation(3);
      mb = p_rows[1];
      jobs.delete();
      // all of iteration 2 clean: success after its last layer
      jobs.push_back(layered_job(1, 5, mb));
      // a window from layer 2 of iteration 3 closes in iteration 4
      jobs.push_back(layered_job(1, 6, 2 * mb + 2));
      // a changed decision alone sets the window back
      l = layered_job(1, 6, mb + 1);
      l.dirty[mb+3]  = 1;
      l.reason[mb+3] = 2'b10;
      jobs.push_back(l);
      // a zero syndrome alone does not make a layer clean, and no window closes
      l = layered_job(1, 3, 1000);
      for (int g = 0; g < 256; g++) l.reason[g] = 2'b10;
      jobs.push_back(l);
      // limits 1, 2 and 32
      jobs.push_back(layered_job(1, 1, 0));
      jobs.push_back(layered_job(1, 2, mb));
      jobs.push_back(layered_job(1, 2, 1000));
      l = layered_job(3, 32, 1000);
      l.final_zero = 1;
      jobs.push_back(l);
      // eight layers, a window across the iteration boundary
      jobs.push_back(layered_job(3, 4, p_rows[3] + 5));
      run_jobs(jobs);
      check(reads_seen[0] != 0 && reads_seen[1] != 0 && reads_seen[2] != 0 && reads_seen[3] != 0,
            $sformatf("iteration 1 read cases seen: neither %0d, b %0d, a %0d, both %0d",
                      reads_seen[0], reads_seen[1], reads_seen[2], reads_seen[3]));
    end

    // Loads of the next phase: from layer 0 of iteration 1, and later only
    // after the first layer of the iteration that is not clean.
    $display("layered loads");
    begin
      job_t l;
      int first;
      int mb;
      jobs.delete();
      new_generation(1);
      layered_profile(1, 32, 4, '{1, 2, 255, 255});
      mb = p_rows[1];
      first = load_log_slot.size();
      jobs.push_back(layered_job(1, 4, mb));
      run_jobs(jobs);
      for (int i = first; i < load_log_slot.size(); i++) begin
        $display("  load slot %0d phase %0d set %0d kind %0d iteration %0d layer %0d",
                 load_log_slot[i], load_log_phase[i], load_log_set[i], load_log_kind[i],
                 load_log_iter[i], load_log_layer[i]);
        if (load_log_phase[i] == 1 && load_log_set[i] == SET_CN)
          check(load_log_kind[i] == STEP_LAYER && load_log_iter[i] == 1,
                "next phase of a layered job not loaded in iteration 1");
      end
      check(phase_loads(first, 1, 0, SET_CN) == 1 && phase_loads(first, 1, 0, SET_VN) == 1 &&
                phase_loads(first, 1, 1, SET_CN) == 1 && phase_loads(first, 1, 1, SET_VN) == 1,
            "each set of phases 0 and 1 not loaded exactly once");
      // the variable-node set queues behind the check-node set
      check(load_log_set[first] == SET_CN && load_log_phase[first] == 0 &&
                load_log_set[first+2] == SET_CN && load_log_phase[first+2] == 1 &&
                load_log_set[first+3] == SET_VN && load_log_phase[first+3] == 1,
            "check-node set not loaded first");

      // phase 1 from iteration 3: iteration 2 clean throughout loads nothing
      new_generation(1);
      layered_profile(1, 32, 4, '{1, 3, 255, 255});
      mb = p_rows[1];
      first = load_log_slot.size();
      jobs.delete();
      jobs.push_back(layered_job(1, 5, mb));
      run_jobs(jobs);
      check(phase_loads(first, 1, 1, SET_CN) == 0 && phase_loads(first, 1, 1, SET_VN) == 0,
            "phase 1 loaded for a job that ends in iteration 2");

      // layer 1 of iteration 2 is the first that is not clean
      new_generation(1);
      first = load_log_slot.size();
      l = layered_job(1, 5, 2 * mb);
      l.dirty[mb] = 0;
      jobs.delete();
      jobs.push_back(l);
      run_jobs(jobs);
      check(phase_loads(first, 1, 1, SET_CN) == 1 && phase_loads(first, 1, 1, SET_VN) == 1,
            "phase 1 not loaded once per set");
      for (int i = first; i < load_log_slot.size(); i++)
        if (load_log_phase[i] == 1 && load_log_set[i] == SET_CN)
          check(load_log_iter[i] == 2 && load_log_unclean[i] && load_log_layer[i] >= 2 &&
                    load_log_phase[i+1] == 1 && load_log_set[i+1] == SET_VN,
                $sformatf("phase 1 loaded in iteration %0d layer %0d, before an unclean layer",
                          load_log_iter[i], load_log_layer[i]));

      // only the last layer of iteration 2 is not clean: the load waits for iteration 3
      new_generation(1);
      first = load_log_slot.size();
      l = layered_job(1, 5, mb);
      l.dirty[2*mb-1] = 1;
      jobs.delete();
      jobs.push_back(l);
      run_jobs(jobs);
      for (int i = first; i < load_log_slot.size(); i++)
        if (load_log_phase[i] == 1)
          check(load_log_iter[i] == 3 && load_log_layer[i] == 0,
                "phase 1 not loaded at layer 0 of iteration 3");
      check(phase_loads(first, 1, 1, SET_CN) == 1, "phase 1 check-node set not loaded");
    end

    // Slow loads: layers wait for their sets and the wait shows on table_wait.
    $display("layered set waits");
    begin
      int waits_before;
      waits_before = layer_wait_cycles;
      new_generation(1);
      load_time = 1500;
      jobs.delete();
      jobs.push_back(layered_job(1, 6, 1000));
      run_jobs(jobs);
      load_time = 0;
      check(layer_wait_cycles > waits_before, "no layer waited for its sets");
    end

    // back-to-back layered jobs of one phase load nothing and never wait
    $display("layered steady state");
    begin
      int first;
      int waits_before;
      jobs.delete();
      for (int n = 0; n < 3; n++) jobs.push_back(layered_job(3, 3, p_rows[3] + n));
      run_jobs(jobs);
      first = load_log_slot.size();
      waits_before = table_wait_cycles;
      jobs.delete();
      for (int n = 0; n < 4; n++) jobs.push_back(layered_job(3, 3, p_rows[3] + n));
      run_jobs(jobs);
      check(loads_since(first) == 0 && table_wait_cycles == waits_before, $sformatf(
            "%0d loads and %0d wait cycles in steady state", loads_since(first),
            table_wait_cycles - waits_before));
    end

    // aborts in the middle of a layer, while a layer waits for a set, and
    // while the first layer waits for the decision release
    $display("layered aborts");
    begin
      job_t l;
      int aborted_before;
      longint abort_time;
      aborted_before = status_count[ST_ABORTED];
      jobs.delete();
      l = layered_job(1, 4, 1000);
      l.abort_after = p_z[1] / LANES * row_degree[1][0] + 3;
      jobs.push_back(l);
      run_jobs(jobs);

      new_generation(1);
      load_time = 1500;
      jobs.delete();
      l = layered_job(1, 4, 1000);
      jobs.push_back(l);
      fork
        run_jobs(jobs);
        begin
          wait (table_wait && model_kind == STEP_LAYER);
          repeat (10) @(posedge clk);
          abort_ring[l.ring] <= 1'b1;
          abort_time = now;
          wait (out_job_valid);
          check(now - abort_time <= 8, $sformatf("set wait aborted after %0d cycles",
                                                 now - abort_time));
        end
      join
      load_time = 0;

      jobs.delete();
      jobs.push_back(layered_job(3, 2, 0));
      l = layered_job(3, 3, 0);
      jobs.push_back(l);
      release_extra = 400;
      fork
        run_jobs(jobs);
        begin
          wait (model_active && current_job == l.tag && !dec_owned);
          repeat (20) @(posedge clk);
          check(model_steps_of_job == 0, "layered job started before the decision release");
          abort_ring[l.ring] <= 1'b1;
          abort_time = now;
          wait (out_job_valid);
          check(now - abort_time <= 8, $sformatf("release wait aborted after %0d cycles",
                                                 now - abort_time));
        end
      join
      release_extra = 0;
      check(status_count[ST_ABORTED] == aborted_before + 3, "layered aborts not all seen");
    end

    // layered and flooding jobs mixed, one slot changing schedule between rounds
    $display("mixed schedules");
    for (int round = 0; round < 2; round++) begin
      ready_rate = (round == 1) ? 70 : 100;
      out_rate = (round == 1) ? 40 : 100;
      fe_rate = 60;
      jobs.delete();
      for (int n = 0; n < 16; n++) begin
        job_t j;
        int slot, max_iter;
        slot = $urandom_range(3);
        max_iter = $urandom_range(6, 1);
        if (p_layered[slot]) begin
          j = layered_job(slot, max_iter, $urandom_range((max_iter + 1) * p_rows[slot], 0));
          for (int g = 0; g < 256; g++) begin
            if ($urandom_range(9) == 0) j.dirty[g] = 1;
            j.reason[g] = 2'($urandom_range(3, 1));
          end
        end else begin
          j = make_job(slot, max_iter, 0);
          if ($urandom_range(2) == 0) j.converge_at = $urandom_range(j.max_iter + 1, 2);
        end
        if ($urandom_range(9) == 0) j.status = `KL_ST_DMA_READ_ERR;
        if ($urandom_range(7) == 0) j.abort_after = $urandom_range(200, 1);
        jobs.push_back(j);
      end
      run_jobs(jobs);
      prof_busy[3] = 1'b1;
      repeat (3) @(posedge clk);
      if (round == 0) random_profile(3, 32, '{1, 2, 4, 255});
      else layered_profile(3, 32, 5, '{1, 2, 3, 255});
      new_generation(3);
      prof_busy[3] = 1'b0;
    end

    repeat (20) @(posedge clk);
    $display("%0d jobs, %0d steps, %0d loads, %0d cancels, %0d errors", jobs_done, steps_total,
             loads_accepted, cancels, errors);
    $display("status counts: ok %0d, not converged %0d, read error %0d, aborted %0d",
             status_count[ST_OK], status_count[ST_NOT_CONVERGED],
             status_count[`KL_ST_DMA_READ_ERR], status_count[ST_ABORTED]);
    $display("%0d layer wait cycles, %0d table wait cycles", layer_wait_cycles, table_wait_cycles);
    check(
        status_count[ST_OK] != 0 && status_count[ST_NOT_CONVERGED] != 0 &&
              status_count[`KL_ST_DMA_READ_ERR] != 0 && status_count[ST_ABORTED] > 1,
        "a job outcome was never seen");
    if (errors == 0 && jobs_done > 0 && steps_total > 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
