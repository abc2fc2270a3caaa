// Check-node lanes against a model of the check-node equations, flooding and
// layered, with the tables loaded through the broadcast port
`timescale 1ns / 1ps

module tb;
  import tb_tables_pkg::*;
  import tb_gf_pkg::*;

  parameter int LANES = 16;
  parameter int MSG_W = 5;
  parameter int GF_M_MAX = 4;
  parameter int GROUPS = 240;

  localparam int MSG_N = 1 << MSG_W;
  localparam int CNT_W = $clog2(LANES + 1);
  localparam int CYCLE_LIMIT = 200000;

  logic clk = 0;
  logic rst_n = 0;
  always #1.3 clk = !clk;

  // bank control
  logic sel_bank;
  logic load_valid;
  logic load_ready;
  logic load_set;
  logic load_bank;
  logic [1:0] load_slot;
  logic [3:0] load_gen;
  logic [1:0] load_phase;
  logic load_done;
  logic [3:0] tag_valid;
  logic [3:0] loading;
  logic tl_req_valid;
  logic tl_req_ready;
  logic [1:0] tl_req_slot;
  logic [1:0] tl_req_phase;
  logic tl_cancel;
  logic tl_word_valid;
  logic tl_req_set;
  logic [9:0] tl_word_index;
  logic [255:0] tl_word_data;
  logic tl_done;

  // lane bus
  logic [2:0] gf_m;
  logic cn_in_valid;
  logic cn_in_first_pass;
  logic cn_in_table_en;
  logic cn_in_syn_en;
  logic cn_in_node_start;
  logic cn_in_node_end;
  logic [3:0] cn_in_edge;
  logic [3:0] cn_in_degree;
  logic cn_in_group;
  logic [GF_M_MAX-1:0] cn_in_label;
  logic [LANES*6-1:0] cn_in_msg;
  logic [LANES*GF_M_MAX-1:0] cn_in_dec;
  logic cn_in_layered;
  logic [LANES*MSG_W-1:0] cn_in_v2c;
  logic cn_out_valid;
  logic [3:0] cn_out_edge;
  logic cn_out_group;
  logic [LANES*MSG_W-1:0] cn_out_msg;
  logic cn_out_layered;
  logic [LANES*GF_M_MAX-1:0] cn_out_dec;
  logic cn_out_changed;
  logic cn_vdec_en;
  logic [LANES*2*MSG_W-1:0] cn_vdec_addr;
  logic cn_syn_valid;
  logic [LANES-1:0] cn_syn_nonzero;
  logic [CNT_W-1:0] cn_active_count;
  logic [CNT_W-1:0] syn_active_count;
  logic busy;

  // lookups
  wire [LANES*(GF_M_MAX+MSG_W)-1:0] cn_mul_addr;
  wire [LANES*MSG_W-1:0] cn_mul_data;
  wire [LANES*6*MSG_W-1:0] cn_conv_addr;
  wire [LANES*3*MSG_W-1:0] cn_conv_data;
  wire [LANES*(GF_M_MAX+MSG_W)-1:0] cn_inv_addr;
  wire [LANES*MSG_W-1:0] cn_inv_data;
  wire [LANES*6-1:0] cn_ch2msg_addr;
  wire [LANES*MSG_W-1:0] cn_ch2msg_data;
  wire [LANES*MSG_W-1:0] vn_a_data;
  wire [LANES*MSG_W-1:0] vn_b_data;
  wire [LANES*GF_M_MAX-1:0] vn_dec_data;

  // The VN_DEC ports carry junk unless the lanes enable them, as kl_vnp does.
  logic [LANES*2*MSG_W-1:0] junk_dec_addr;
  wire [LANES*2*MSG_W-1:0] vn_dec_addr = cn_vdec_en ? cn_vdec_addr : junk_dec_addr;

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) junk_dec_addr[lane*2*MSG_W+:2*MSG_W] <= $urandom;
  end

  kl_lane_tbl #(
      .LANES(LANES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) u_lane_tbl (
      .clk            (clk),
      .test_en        (1'b0),
      .rst_n          (rst_n),
      .sel_bank       ({sel_bank, sel_bank}),
      .s_load_valid   (load_valid),
      .s_load_ready   (load_ready),
      .s_load_set     (load_set),
      .s_load_bank    (load_bank),
      .s_load_slot    (load_slot),
      .s_load_gen     (load_gen),
      .s_load_phase   (load_phase),
      .s_load_cancel  (1'b0),
      .s_load_done    (load_done),
      .tag_valid      (tag_valid),
      .tag_slot       (),
      .tag_gen        (),
      .tag_phase      (),
      .loading        (loading),
      .prof_busy      (4'b0000),
      .load_pulse     (),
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
      .vn_a_addr      ('0),
      .vn_a_data      (vn_a_data),
      .vn_b_addr      ('0),
      .vn_b_data      (vn_b_data),
      .vn_dec_addr    (vn_dec_addr),
      .vn_dec_data    (vn_dec_data)
  );

  kl_cnp #(
      .LANES(LANES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) dut (
      .clk             (clk),
      .test_en         (1'b0),
      .rst_n           (rst_n),
      .gf_m            (gf_m),
      .cn_in_valid     (cn_in_valid),
      .cn_in_first_pass(cn_in_first_pass),
      .cn_in_table_en  (cn_in_table_en),
      .cn_in_syn_en    (cn_in_syn_en),
      .cn_in_node_start(cn_in_node_start),
      .cn_in_node_end  (cn_in_node_end),
      .cn_in_edge      (cn_in_edge),
      .cn_in_degree    (cn_in_degree),
      .cn_in_group     (cn_in_group),
      .cn_in_label     (cn_in_label),
      .cn_in_msg       (cn_in_msg),
      .cn_in_dec       (cn_in_dec),
      .cn_in_layered   (cn_in_layered),
      .cn_in_v2c       (cn_in_v2c),
      .cn_out_valid    (cn_out_valid),
      .cn_out_edge     (cn_out_edge),
      .cn_out_group    (cn_out_group),
      .cn_out_msg      (cn_out_msg),
      .cn_out_layered  (cn_out_layered),
      .cn_out_dec      (cn_out_dec),
      .cn_out_changed  (cn_out_changed),
      .cn_syn_valid    (cn_syn_valid),
      .cn_syn_nonzero  (cn_syn_nonzero),
      .cn_mul_addr     (cn_mul_addr),
      .cn_mul_data     (cn_mul_data),
      .cn_conv_addr    (cn_conv_addr),
      .cn_conv_data    (cn_conv_data),
      .cn_inv_addr     (cn_inv_addr),
      .cn_inv_data     (cn_inv_data),
      .cn_ch2msg_addr  (cn_ch2msg_addr),
      .cn_ch2msg_data  (cn_ch2msg_data),
      .cn_vdec_en      (cn_vdec_en),
      .cn_vdec_addr    (cn_vdec_addr),
      .vn_dec_data     (vn_dec_data),
      .cn_active_count (cn_active_count),
      .syn_active_count(syn_active_count),
      .busy            (busy)
  );

  tb_image_source #(
      .MSG_W   (MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) source (
      .clk          (clk),
      .rst_n        (rst_n),
      .tl_req_valid (tl_req_valid),
      .tl_req_ready (tl_req_ready),
      .tl_req_slot  (tl_req_slot),
      .tl_req_phase (tl_req_phase),
      .tl_req_set   (tl_req_set),
      .tl_cancel    (tl_cancel),
      .tl_word_valid(tl_word_valid),
      .tl_word_index(tl_word_index),
      .tl_word_data (tl_word_data),
      .tl_done      (tl_done)
  );

  // expected outputs
  typedef struct {
    int edge_number;
    bit group;
    bit layered;
    int cycle;
    int msg[LANES];
    int dec[LANES];
    bit changed;
  } out_t;

  out_t out_queue[$];
  bit [LANES-1:0] syn_queue[$];

  int errors = 0;
  int cycle = 0;
  int outputs_checked = 0;
  int layered_checked = 0;
  int unchanged_checked = 0;
  int syndromes_checked = 0;
  int edges_driven = 0;
  int active_cycles = 0;
  int syn_active_cycles = 0;
  int group_bit = 0;
  int previous_degree = 0;

  // image in the active bank
  int bank_slot[2];
  int bank_phase[2];

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // watchdog, activity
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
    if (rst_n) begin
      if (cn_active_count != 0 && cn_active_count != LANES)
        fail($sformatf("cn_active_count %0d", cn_active_count));
      if (syn_active_count != 0 && syn_active_count != LANES)
        fail($sformatf("syn_active_count %0d", syn_active_count));
      active_cycles <= active_cycles + (cn_active_count != 0);
      syn_active_cycles <= syn_active_cycles + (syn_active_count != 0);
    end
  end

  // scoreboard
  always @(negedge clk) begin
    if (rst_n && cn_out_valid) begin
      if (out_queue.size() == 0) begin
        fail("output with none expected");
      end else begin
        automatic out_t expected = out_queue.pop_front();
        if (cn_out_edge !== expected.edge_number[3:0] || cn_out_group !== expected.group)
          fail($sformatf(
               "output edge %0d group %0d, expected edge %0d group %0d",
               cn_out_edge,
               cn_out_group,
               expected.edge_number,
               expected.group
               ));
        if (cycle != expected.cycle)
          fail($sformatf("edge %0d left in cycle %0d, expected %0d", expected.edge_number, cycle,
                         expected.cycle));
        if (cn_out_layered !== expected.layered)
          fail($sformatf("edge %0d cn_out_layered %0d", expected.edge_number, cn_out_layered));
        if (expected.layered) begin
          if (cn_out_changed !== expected.changed)
            fail($sformatf("edge %0d cn_out_changed %0d, expected %0d", expected.edge_number,
                           cn_out_changed, expected.changed));
          for (int lane = 0; lane < LANES; lane++) begin
            if (cn_out_dec[lane*GF_M_MAX+:GF_M_MAX] !== expected.dec[lane][GF_M_MAX-1:0])
              fail($sformatf(
                   "lane %0d edge %0d decision %0d, expected %0d",
                   lane,
                   expected.edge_number,
                   cn_out_dec[lane*GF_M_MAX+:GF_M_MAX],
                   expected.dec[lane]
                   ));
          end
          layered_checked++;
          unchanged_checked += !expected.changed;
        end else if (cn_out_changed !== 1'b0) begin
          fail("cn_out_changed on a flooding output");
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (cn_out_msg[lane*MSG_W+:MSG_W] !== expected.msg[lane][MSG_W-1:0])
            fail($sformatf(
                 "lane %0d edge %0d message %0d, expected %0d",
                 lane,
                 expected.edge_number,
                 cn_out_msg[lane*MSG_W+:MSG_W],
                 expected.msg[lane]
                 ));
        end
        outputs_checked++;
      end
    end
    if (rst_n && !cn_out_valid && (cn_out_layered !== 1'b0 || cn_out_changed !== 1'b0))
      fail("cn_out_layered or cn_out_changed without an output");
    if (rst_n && cn_syn_valid) begin
      if (syn_queue.size() == 0) begin
        fail("syndrome with none expected");
      end else begin
        automatic bit [LANES-1:0] expected = syn_queue.pop_front();
        if (cn_syn_nonzero !== expected)
          fail($sformatf("syndrome flags %h, expected %h", cn_syn_nonzero, expected));
        syndromes_checked++;
      end
    end
  end

  // CN_MUL and CN_INV rows are label - 1
  function automatic int lookup(table_t which, int first, int second);
    int bank = sel_bank;
    int row = (which == MUL || which == INV) ? first - 1 : first;
    int index = (which == CH2MSG) ? first : row * MSG_N + second;
    return source.entry(bank_slot[bank], bank_phase[bank], which, index);
  endfunction

  // Old decisions of a layered row group: random, or equal to the new ones in
  // the field's bits on every lane, or on all lanes but one. Bits at m and
  // above are random in every case and must not count.
  typedef enum int {
    DEC_RANDOM,
    DEC_SAME,
    DEC_ONE_LANE
  } dec_mode_t;

  // One row group: model, then the edges in reverse order. A layered group
  // reads v2c from cn_in_v2c and the channel index from cn_in_msg, with first
  // pass flags of its own on every edge.
  task automatic drive_group(input bit first_pass, input bit table_en, input bit syn_en,
                             input int m, input int degree, input bit special_labels,
                             input bit inner_gaps, input bit layered = 0,
                             input dec_mode_t dec_mode = DEC_RANDOM);
    int label[12];
    int msg[LANES][12];
    int v2c[LANES][12];
    int dec[LANES][12];
    bit edge_first[12];
    out_t result[12];
    bit [LANES-1:0] flags;
    int mask = (1 << m) - 1;
    int start_cycle;

    for (int k = 0; k < degree; k++) begin
      label[k] = special_labels ? alpha_power(m, (1 << m) - 2) : $urandom_range(1, (1 << m) - 1);
      edge_first[k] = layered ? ($urandom_range(0, 2) == 0) : first_pass;
      for (int lane = 0; lane < LANES; lane++) begin
        msg[lane][k] = (edge_first[k] || layered) ? $urandom_range(0, 63) :
            $urandom_range(0, MSG_N - 1);
        v2c[lane][k] = $urandom_range(0, MSG_N - 1);
        dec[lane][k] = $urandom_range(0, (1 << GF_M_MAX) - 1);
      end
    end

    // check-node equations
    for (int k = 0; k < degree; k++) begin
      result[k].edge_number = k;
      result[k].group = group_bit[0];
      result[k].layered = layered;
      result[k].changed = 0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      int t[12];
      int f[12];
      int b[12];
      int y[12];
      int syndrome = 0;
      for (int k = 0; k < degree; k++) begin
        if (edge_first[k]) y[k] = lookup(CH2MSG, msg[lane][k], 0);
        else y[k] = layered ? v2c[lane][k] : msg[lane][k];
        t[k] = lookup(MUL, label[k], y[k]);
      end
      f[0] = t[0];
      for (int k = 1; k < degree; k++) f[k] = lookup(CONV, f[k-1], t[k]);
      b[degree-1] = t[degree-1];
      for (int k = degree - 2; k >= 0; k--) b[k] = lookup(CONV, t[k], b[k+1]);
      for (int k = 0; k < degree; k++) begin
        int c;
        if (k == 0) c = b[1];
        else if (k == degree - 1) c = f[degree-2];
        else c = lookup(CONV, f[k-1], b[k+1]);
        result[k].msg[lane] = lookup(INV, label[k], c);
        result[k].dec[lane] = lookup(DEC, y[k], result[k].msg[lane]);
      end

      // layered decisions read, then their change flags
      if (layered && dec_mode != DEC_RANDOM) begin
        for (int k = 0; k < degree; k++) begin
          int high = $urandom_range(0, (1 << GF_M_MAX) - 1) & ~mask;
          dec[lane][k] = (result[k].dec[lane] & mask) | high;
        end
      end
      for (int k = 0; k < degree; k++)
      if (((dec[lane][k] ^ result[k].dec[lane]) & mask) != 0) result[k].changed = 1;
      for (int k = 0; k < degree; k++) syndrome ^= multiply(m, label[k], dec[lane][k]);
      flags[lane] = (syndrome != 0);
    end
    if (layered && dec_mode == DEC_ONE_LANE) begin
      int lane = $urandom_range(0, LANES - 1);
      for (int k = 0; k < degree; k++) begin
        if ($urandom_range(0, 1) == 0) begin
          dec[lane][k] ^= 1 << $urandom_range(0, m - 1);
          result[k].changed = 1;
        end
      end
      begin
        int syndrome = 0;
        for (int k = 0; k < degree; k++) syndrome ^= multiply(m, label[k], dec[lane][k]);
        flags[lane] = (syndrome != 0);
      end
    end

    // bubbles where the degree drops
    repeat ((previous_degree > degree) ? previous_degree - degree : 0) step();
    previous_degree = degree;

    for (int k = degree - 1; k >= 0; k--) begin
      if (inner_gaps && k != degree - 1 && $urandom_range(0, 3) == 0)
        repeat ($urandom_range(1, 2)) step();
      cn_in_valid = 1;
      cn_in_layered = layered;
      cn_in_first_pass = edge_first[k];
      cn_in_table_en = table_en;
      cn_in_syn_en = syn_en;
      cn_in_node_start = (k == degree - 1);
      cn_in_node_end = (k == 0);
      cn_in_edge = k[3:0];
      cn_in_degree = degree[3:0];
      cn_in_group = group_bit[0];
      cn_in_label = GF_M_MAX'(label[k]);
      for (int lane = 0; lane < LANES; lane++) begin
        cn_in_msg[lane*6+:6] = msg[lane][k][5:0];
        cn_in_dec[lane*GF_M_MAX+:GF_M_MAX] = GF_M_MAX'(dec[lane][k]);
        cn_in_v2c[lane*MSG_W+:MSG_W] = MSG_W'(edge_first[k] ? $urandom : v2c[lane][k]);
      end
      edges_driven++;
      start_cycle = cycle;
      step();
      idle_inputs();
    end

    // Edge k leaves k + 4 cycles after edge 0 arrives, and a layered edge one
    // cycle later.
    for (int k = 0; k < degree; k++) begin
      result[k].cycle = start_cycle + 4 + k + layered;
      if (table_en) out_queue.push_back(result[k]);
    end
    if (syn_en) syn_queue.push_back(flags);
    group_bit ^= 1;
  endtask

  task automatic idle_inputs();
    cn_in_valid = 0;
    cn_in_layered = $urandom;
    cn_in_first_pass = $urandom;
    cn_in_node_start = $urandom;
    cn_in_node_end = $urandom;
    cn_in_edge = $urandom;
    cn_in_degree = $urandom;
    cn_in_label = $urandom;
    cn_in_group = $urandom;
    for (int lane = 0; lane < LANES; lane++) begin
      cn_in_msg[lane*6+:6] = $urandom;
      cn_in_dec[lane*GF_M_MAX+:GF_M_MAX] = $urandom;
      cn_in_v2c[lane*MSG_W+:MSG_W] = $urandom;
    end
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (busy) begin
      step();
      waited++;
      if (waited > 40) begin
        fail("lane still busy 40 cycles after its last input");
        break;
      end
    end
    if (cn_active_count != 0 || syn_active_count != 0) fail("activity while not busy");
    previous_degree = 0;
  endtask

  // A pass of row groups. Degrees are random, with drops, and a few rows of
  // degree 12 with every label alpha^(q-2).
  task automatic run_pass(input bit first_pass, input bit table_en, input bit syn_en, input int m,
                          input int groups);
    for (int index = 0; index < groups; index++) begin
      bit special = ($urandom_range(0, 9) == 0);
      int degree = special ? 12 : $urandom_range(4, 12);
      if ($urandom_range(0, 7) == 0) repeat ($urandom_range(1, 4)) step();
      drive_group(first_pass, table_en, syn_en, m, degree, special, $urandom_range(0, 7) == 0);
    end
  endtask

  // A layer-like pass: layered row groups with random first pass flags, and
  // old decisions that the new ones change or leave as they are.
  task automatic run_layers(input int m, input int groups);
    for (int index = 0; index < groups; index++) begin
      bit special = ($urandom_range(0, 9) == 0);
      int degree = special ? 12 : $urandom_range(4, 12);
      int draw = $urandom_range(0, 7);
      dec_mode_t mode = (draw < 4) ? DEC_RANDOM : (draw < 6) ? DEC_SAME : DEC_ONE_LANE;
      if ($urandom_range(0, 7) == 0) repeat ($urandom_range(1, 4)) step();
      drive_group(0, 1, 1, m, degree, special, $urandom_range(0, 7) == 0, 1, mode);
    end
  endtask

  // both sets of an image, the variable-node set for the layered VN_DEC lookups
  task automatic load(input bit bank, input int slot, input int phase);
    for (int set = 0; set < 2; set++) begin
      load_valid = 1;
      load_set   = set[0];
      load_bank  = bank;
      load_slot  = slot[1:0];
      load_gen   = $urandom;
      load_phase = phase[1:0];
      while (!load_ready) step();
      step();
      load_valid = 0;
      while (!load_done) step();
    end
    bank_slot[bank]  = slot;
    bank_phase[bank] = phase;
  endtask

  // one decode-like sequence of passes on the active bank
  task automatic run_job(input int m, input int groups);
    gf_m = m[2:0];
    run_pass(1, 1, 0, m, groups);
    run_pass(0, 1, 1, m, groups);
    wait_idle();
    run_pass(0, 1, 1, m, groups);
    wait_idle();
    run_pass(0, 0, 1, m, groups / 2);
    wait_idle();
  endtask

  // a layered job between the flooding ones, drained at both ends
  task automatic run_layered_job(input int m, input int groups);
    gf_m = m[2:0];
    run_layers(m, groups);
    wait_idle();
  endtask

  initial begin
    sel_bank = 1;
    load_valid = 0;
    load_set = 0;
    load_bank = 0;
    load_slot = 0;
    load_gen = 0;
    load_phase = 0;
    gf_m = 2;
    cn_in_first_pass = 0;
    cn_in_table_en = 0;
    cn_in_syn_en = 0;
    idle_inputs();
    for (int slot = 0; slot < 4; slot++)
    for (int phase = 0; phase < 4; phase++) source.randomize_image(slot, phase);

    repeat (5) step();
    rst_n = 1;
    step();

    load(0, 0, 0);
    sel_bank = 0;
    step();

    // GF(4) on bank 0 while bank 1 loads, then GF(8) up to the largest field on bank 1
    fork
      begin
        run_job(2, GROUPS / 4);
        run_layered_job(2, GROUPS / 4);
      end
      load(1, 2, 1);
    join
    wait_idle();
    sel_bank = 1;
    step();
    for (int m = 3; m <= GF_M_MAX; m++) begin
      run_layered_job(m, GROUPS / 4);
      run_job(m, GROUPS / 4);
      run_layered_job(m, GROUPS / 4);
    end

    // back to bank 0 with a new image, then reset in the middle of a pass
    load(0, 3, 2);
    sel_bank = 0;
    step();
    run_job(GF_M_MAX, GROUPS / 8);
    gf_m = 3;
    fork
      run_pass(0, 1, 1, 3, GROUPS / 8);
      begin
        repeat (30) step();
        rst_n = 0;
      end
    join_any
    disable fork;
    idle_inputs();
    step();
    rst_n = 1;
    out_queue.delete();
    syn_queue.delete();
    previous_degree = 0;
    if (busy || cn_out_valid || cn_syn_valid) fail("lane busy or output after reset");
    run_job(2, GROUPS / 8);
    wait_idle();

    // reset in the middle of a layered pass, then a layered and a flooding job
    gf_m = GF_M_MAX;
    fork
      run_layers(GF_M_MAX, GROUPS / 8);
      begin
        repeat (41) step();
        rst_n = 0;
      end
    join_any
    disable fork;
    idle_inputs();
    step();
    rst_n = 1;
    out_queue.delete();
    syn_queue.delete();
    previous_degree = 0;
    if (busy || cn_out_valid || cn_syn_valid || cn_vdec_en) fail("lane busy or output after reset");
    run_layered_job(GF_M_MAX, GROUPS / 8);
    run_job(3, GROUPS / 8);
    wait_idle();
    repeat (5) step();

    if (out_queue.size() != 0 || syn_queue.size() != 0)
      fail($sformatf("%0d outputs and %0d syndromes never came", out_queue.size(), syn_queue.size()
           ));
    $display("%0d edges, %0d outputs (%0d layered, %0d of them unchanged), %0d syndromes checked",
             edges_driven, outputs_checked, layered_checked, unchanged_checked, syndromes_checked);
    $display("%0d active cycles, %0d errors", active_cycles, errors);
    if (errors == 0 && outputs_checked > 0 && syndromes_checked > 0 && layered_checked > 0
        && unchanged_checked > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
