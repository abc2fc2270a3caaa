// Variable-node lanes against a model of the variable-node equations, flooding
// and layered, with the tables loaded through the broadcast port
`timescale 1ns / 1ps

module tb;
  import tb_tables_pkg::*;

  parameter int LANES = 16;
  parameter int MSG_W = 5;
  parameter int GF_M_MAX = 4;
  parameter int NODES = 600;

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
  logic vn_in_valid;
  logic vn_in_node_start;
  logic vn_in_node_end;
  logic [1:0] vn_in_edge;
  logic [1:0] vn_in_degree;
  logic vn_in_group;
  logic [LANES*MSG_W-1:0] vn_in_msg;
  logic [LANES*6-1:0] vn_in_ch;
  logic vn_in_layered;
  logic vn_in_read_a;
  logic vn_in_read_b;
  logic [LANES*MSG_W-1:0] vn_in_msg_b;
  // v2c valid is internal, and the checkers read it the same way
  wire vn_v2c_valid = dut.v2c_valid_reg;
  logic [LANES*MSG_W-1:0] vn_v2c;
  logic cn_vdec_en;
  logic [LANES*2*MSG_W-1:0] cn_vdec_addr;
  logic vn_out_valid;
  logic [1:0] vn_out_edge;
  logic vn_out_group;
  logic [LANES*MSG_W-1:0] vn_out_msg;
  logic vn_dec_valid;
  logic vn_dec_group;
  logic [LANES*GF_M_MAX-1:0] vn_dec;
  logic [CNT_W-1:0] vn_active_count;
  logic busy;

  // lookups
  wire [LANES*(6+MSG_W)-1:0] vn_a_addr;
  wire [LANES*MSG_W-1:0] vn_a_data;
  wire [LANES*2*MSG_W-1:0] vn_b_addr;
  wire [LANES*MSG_W-1:0] vn_b_data;
  wire [LANES*2*MSG_W-1:0] vn_dec_addr;
  wire [LANES*GF_M_MAX-1:0] vn_dec_data;
  wire [LANES*MSG_W-1:0] cn_mul_data;
  wire [LANES*3*MSG_W-1:0] cn_conv_data;
  wire [LANES*MSG_W-1:0] cn_inv_data;
  wire [LANES*MSG_W-1:0] cn_ch2msg_data;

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
      .s_load_set     (1'b1),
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
      .cn_mul_addr    ('0),
      .cn_mul_data    (cn_mul_data),
      .cn_conv_addr   ('0),
      .cn_conv_data   (cn_conv_data),
      .cn_inv_addr    ('0),
      .cn_inv_data    (cn_inv_data),
      .cn_ch2msg_addr ('0),
      .cn_ch2msg_data (cn_ch2msg_data),
      .vn_a_addr      (vn_a_addr),
      .vn_a_data      (vn_a_data),
      .vn_b_addr      (vn_b_addr),
      .vn_b_data      (vn_b_data),
      .vn_dec_addr    (vn_dec_addr),
      .vn_dec_data    (vn_dec_data)
  );

  kl_vnp #(
      .LANES(LANES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .vn_in_valid     (vn_in_valid),
      .vn_in_node_start(vn_in_node_start),
      .vn_in_node_end  (vn_in_node_end),
      .vn_in_edge      (vn_in_edge),
      .vn_in_degree    (vn_in_degree),
      .vn_in_group     (vn_in_group),
      .vn_in_msg       (vn_in_msg),
      .vn_in_ch        (vn_in_ch),
      .vn_in_layered   (vn_in_layered),
      .vn_in_read_a    (vn_in_read_a),
      .vn_in_read_b    (vn_in_read_b),
      .vn_in_msg_b     (vn_in_msg_b),
      .vn_out_valid    (vn_out_valid),
      .vn_out_edge     (vn_out_edge),
      .vn_out_group    (vn_out_group),
      .vn_out_msg      (vn_out_msg),
      .vn_dec_valid    (vn_dec_valid),
      .vn_dec_group    (vn_dec_group),
      .vn_dec          (vn_dec),
      .vn_v2c          (vn_v2c),
      .vn_a_addr       (vn_a_addr),
      .vn_a_data       (vn_a_data),
      .vn_b_addr       (vn_b_addr),
      .vn_b_data       (vn_b_data),
      .vn_dec_addr     (vn_dec_addr),
      .vn_dec_data     (vn_dec_data),
      .cn_vdec_en      (cn_vdec_en),
      .cn_vdec_addr    (cn_vdec_addr),
      .vn_active_count (vn_active_count),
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
    int msg[LANES];
  } out_t;

  typedef struct {
    bit group;
    int symbol[LANES];
  } dec_t;

  typedef struct {
    int cycle;
    bit check;
    int msg[LANES];
  } v2c_t;

  out_t out_queue[$];
  dec_t dec_queue[$];
  v2c_t v2c_queue[$];

  int errors = 0;
  int cycle = 0;
  int outputs_checked = 0;
  int decisions_checked = 0;
  int layered_checked = 0;
  int forwards_checked = 0;
  bit layered_phase = 0;
  bit layer_prev_reg = 0;
  int edges_driven = 0;
  int active_cycles = 0;
  int group_bit = 0;
  int previous_degree = 0;

  // image in each bank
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
      if (vn_active_count != 0 && vn_active_count != LANES)
        fail($sformatf("vn_active_count %0d", vn_active_count));
      active_cycles <= active_cycles + (vn_active_count != 0);

      // A layered edge enables the lanes in its own cycle and the next one only.
      if (layered_phase
          && (vn_active_count != 0) != ((vn_in_valid && vn_in_layered) || layer_prev_reg))
        fail($sformatf("vn_active_count %0d in a layered pass", vn_active_count));
    end
    layer_prev_reg <= rst_n && vn_in_valid && vn_in_layered;
  end

  // scoreboard
  always @(negedge clk) begin
    if (rst_n && vn_out_valid) begin
      if (out_queue.size() == 0) begin
        fail("output with none expected");
      end else begin
        automatic out_t expected = out_queue.pop_front();
        if (vn_out_edge !== expected.edge_number[1:0] || vn_out_group !== expected.group)
          fail($sformatf(
               "output edge %0d group %0d, expected edge %0d group %0d",
               vn_out_edge,
               vn_out_group,
               expected.edge_number,
               expected.group
               ));
        for (int lane = 0; lane < LANES; lane++) begin
          if (vn_out_msg[lane*MSG_W+:MSG_W] !== expected.msg[lane][MSG_W-1:0])
            fail($sformatf(
                 "lane %0d edge %0d message %0d, expected %0d",
                 lane,
                 expected.edge_number,
                 vn_out_msg[lane*MSG_W+:MSG_W],
                 expected.msg[lane]
                 ));
        end
        outputs_checked++;
      end
    end
    if (rst_n && vn_v2c_valid) begin
      if (v2c_queue.size() == 0) begin
        fail("v2c with none expected");
      end else begin
        automatic v2c_t expected = v2c_queue.pop_front();
        if (cycle != expected.cycle)
          fail($sformatf("v2c in cycle %0d, expected %0d", cycle, expected.cycle));
        for (int lane = 0; lane < LANES; lane++) begin
          if (expected.check && vn_v2c[lane*MSG_W+:MSG_W] !== expected.msg[lane][MSG_W-1:0])
            fail($sformatf(
                 "lane %0d v2c %0d, expected %0d", lane, vn_v2c[lane*MSG_W+:MSG_W],
                 expected.msg[lane]
                 ));
        end
        layered_checked += expected.check;
      end
    end
    if (rst_n && layered_phase && (vn_out_valid || vn_dec_valid))
      fail("flooding output in a layered pass");

    // The check-node lanes' VN_DEC addresses pass through while enabled.
    if (rst_n && cn_vdec_en) begin
      if (vn_dec_addr !== cn_vdec_addr) fail("VN_DEC address not forwarded");
      forwards_checked++;
    end
    if (rst_n && vn_dec_valid) begin
      if (dec_queue.size() == 0) begin
        fail("decision with none expected");
      end else begin
        automatic dec_t expected = dec_queue.pop_front();
        if (vn_dec_group !== expected.group) fail("decision group");
        for (int lane = 0; lane < LANES; lane++) begin
          if (vn_dec[lane*GF_M_MAX+:GF_M_MAX] !== expected.symbol[lane][GF_M_MAX-1:0])
            fail($sformatf(
                 "lane %0d decision %0d, expected %0d",
                 lane,
                 vn_dec[lane*GF_M_MAX+:GF_M_MAX],
                 expected.symbol[lane]
                 ));
        end
        decisions_checked++;
      end
    end
  end

  function automatic int lookup(table_t which, int first, int second);
    int bank = sel_bank;
    return source.entry(bank_slot[bank], bank_phase[bank], which, first * MSG_N + second);
  endfunction

  // One column group: model, then the edges in column order.
  task automatic drive_group(input int degree, input bit inner_gaps);
    int x[LANES];
    int y[LANES][3];
    out_t result[3];
    dec_t decision;

    for (int lane = 0; lane < LANES; lane++) begin
      x[lane] = $urandom_range(0, 63);
      for (int k = 0; k < degree; k++) y[lane][k] = $urandom_range(0, MSG_N - 1);
    end

    // variable-node equations
    for (int k = 0; k < degree; k++) begin
      result[k].edge_number = k;
      result[k].group = group_bit[0];
    end
    decision.group = group_bit[0];
    for (int lane = 0; lane < LANES; lane++) begin
      if (degree == 2) begin
        result[0].msg[lane] = lookup(VNA, x[lane], y[lane][1]);
        result[1].msg[lane] = lookup(VNA, x[lane], y[lane][0]);
      end else begin
        int a0 = lookup(VNA, x[lane], y[lane][0]);
        int a1 = lookup(VNA, x[lane], y[lane][1]);
        result[0].msg[lane] = lookup(VNB, a1, y[lane][2]);
        result[1].msg[lane] = lookup(VNB, a0, y[lane][2]);
        result[2].msg[lane] = lookup(VNB, a0, y[lane][1]);
      end
      decision.symbol[lane] = lookup(DEC, result[0].msg[lane], y[lane][0]);
    end
    for (int k = 0; k < degree; k++) out_queue.push_back(result[k]);
    dec_queue.push_back(decision);

    // a bubble where the degree drops
    repeat ((previous_degree > degree) ? previous_degree - degree : 0) step();
    previous_degree = degree;

    for (int k = 0; k < degree; k++) begin
      if (inner_gaps && k != 0 && $urandom_range(0, 2) == 0) repeat ($urandom_range(1, 2)) step();
      vn_in_valid = 1;
      vn_in_layered = 0;
      vn_in_node_start = (k == 0);
      vn_in_node_end = (k == degree - 1);
      vn_in_edge = k[1:0];
      vn_in_degree = degree[1:0];
      vn_in_group = group_bit[0];
      for (int lane = 0; lane < LANES; lane++) begin
        vn_in_msg[lane*MSG_W+:MSG_W] = y[lane][k][MSG_W-1:0];
        vn_in_ch[lane*6+:6] = x[lane][5:0];
      end
      edges_driven++;
      step();
      idle_inputs();
    end
    group_bit ^= 1;
  endtask

  task automatic idle_inputs();
    vn_in_valid = 0;
    vn_in_layered = $urandom;
    vn_in_read_a = $urandom;
    vn_in_read_b = $urandom;
    cn_vdec_en = layered_phase && $urandom_range(0, 1);
    vn_in_node_start = $urandom;
    vn_in_node_end = $urandom;
    vn_in_edge = $urandom;
    vn_in_degree = $urandom;
    vn_in_group = $urandom;
    for (int lane = 0; lane < LANES; lane++) begin
      vn_in_msg[lane*MSG_W+:MSG_W] = $urandom;
      vn_in_ch[lane*6+:6] = $urandom;
      vn_in_msg_b[lane*MSG_W+:MSG_W] = $urandom;
      cn_vdec_addr[lane*2*MSG_W+:2*MSG_W] = $urandom;
    end
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (busy) begin
      step();
      waited++;
      if (waited > 16) begin
        fail("lane still busy 16 cycles after its last input");
        break;
      end
    end
    if (vn_active_count != 0) fail("activity while not busy");
    previous_degree = 0;
  endtask

  // One layered edge, each lane with its own channel index and the column's
  // other messages y_a (copy A) and y_b (copy B). The v2c of an edge that reads
  // neither is not used and not checked.
  task automatic drive_layered_edge(input bit read_a, input bit read_b);
    v2c_t expected;
    expected.check = read_a || read_b;
    vn_in_valid = 1;
    vn_in_layered = 1;
    vn_in_read_a = read_a;
    vn_in_read_b = read_b;
    for (int lane = 0; lane < LANES; lane++) begin
      int x = $urandom_range(0, 63);
      int y_a = $urandom_range(0, MSG_N - 1);
      int y_b = $urandom_range(0, MSG_N - 1);
      if (read_a && read_b) expected.msg[lane] = lookup(VNB, lookup(VNA, x, y_a), y_b);
      else if (read_a) expected.msg[lane] = lookup(VNA, x, y_a);
      else expected.msg[lane] = lookup(VNA, x, y_b);
      vn_in_ch[lane*6+:6] = x[5:0];
      vn_in_msg[lane*MSG_W+:MSG_W] = y_a[MSG_W-1:0];
      vn_in_msg_b[lane*MSG_W+:MSG_W] = y_b[MSG_W-1:0];
    end
    expected.cycle = cycle + 2;
    v2c_queue.push_back(expected);
    edges_driven++;
  endtask

  // A layered pass: edges back to back or with gaps, every mix of read flags,
  // and the check-node lanes' VN_DEC lookups in random cycles beside them.
  task automatic run_layers(input int edges);
    layered_phase = 1;
    for (int index = 0; index < edges; index++) begin
      if ($urandom_range(0, 5) == 0) repeat ($urandom_range(1, 3)) step();
      drive_layered_edge($urandom_range(0, 1), $urandom_range(0, 1));
      cn_vdec_en = $urandom_range(0, 1);
      for (int lane = 0; lane < LANES; lane++) cn_vdec_addr[lane*2*MSG_W+:2*MSG_W] = $urandom;
      step();
      idle_inputs();
    end
    wait_idle();
    layered_phase = 0;
    cn_vdec_en = 0;
  endtask

  // A pass of column groups, degree 3 and 2 mixed with drops, or the designer's
  // order (all degree 3 first).
  task automatic run_pass(input int nodes, input bit sorted);
    for (int index = 0; index < nodes; index++) begin
      int degree = sorted ? ((index < nodes / 2) ? 2 : 3) : $urandom_range(2, 3);
      if ($urandom_range(0, 7) == 0) repeat ($urandom_range(1, 3)) step();
      drive_group(degree, $urandom_range(0, 7) == 0);
    end
  endtask

  task automatic load(input bit bank, input int slot, input int phase);
    load_valid = 1;
    load_bank  = bank;
    load_slot  = slot[1:0];
    load_gen   = $urandom;
    load_phase = phase[1:0];
    while (!load_ready) step();
    step();
    load_valid = 0;
    while (!load_done) step();
    bank_slot[bank]  = slot;
    bank_phase[bank] = phase;
  endtask

  initial begin
    sel_bank   = 1;
    load_valid = 0;
    load_bank  = 0;
    load_slot  = 0;
    load_gen   = 0;
    load_phase = 0;
    idle_inputs();
    for (int slot = 0; slot < 4; slot++)
    for (int phase = 0; phase < 4; phase++) source.randomize_image(slot, phase);

    repeat (5) step();
    rst_n = 1;
    step();

    load(0, 1, 0);
    sel_bank = 0;
    step();

    // bank 0 while bank 1 loads, then bank 1, with layered passes between
    fork
      begin
        run_pass(NODES / 4, 0);
        wait_idle();
        run_layers(NODES);
        run_pass(NODES / 4, 1);
        wait_idle();
      end
      load(1, 3, 3);
    join
    sel_bank = 1;
    step();
    run_layers(NODES);
    run_pass(NODES / 4, 0);
    run_pass(NODES / 8, 1);
    wait_idle();
    run_layers(NODES);

    // reset in the middle of a pass, then a pass in the first cycle after it
    fork
      run_pass(NODES / 8, 0);
      begin
        repeat (25) step();
        rst_n = 0;
      end
    join_any
    disable fork;
    idle_inputs();
    step();
    rst_n = 1;
    out_queue.delete();
    dec_queue.delete();
    previous_degree = 0;
    run_pass(NODES / 4, 0);
    wait_idle();

    // reset in the middle of a layered pass, then layered edges at once
    fork
      run_layers(NODES / 4);
      begin
        repeat (37) step();
        rst_n = 0;
      end
    join_any
    disable fork;
    idle_inputs();
    step();
    rst_n = 1;
    v2c_queue.delete();
    if (busy || vn_v2c_valid) fail("lane busy or v2c after reset");
    run_layers(NODES / 4);
    run_pass(NODES / 8, 0);
    wait_idle();
    repeat (5) step();

    if (out_queue.size() != 0 || dec_queue.size() != 0 || v2c_queue.size() != 0)
      fail($sformatf("%0d outputs, %0d decisions and %0d v2c never came", out_queue.size(),
                     dec_queue.size(), v2c_queue.size()));
    $display("%0d edges, %0d outputs, %0d decisions, %0d v2c, %0d forwarded lookups checked",
             edges_driven, outputs_checked, decisions_checked, layered_checked, forwards_checked);
    $display("%0d active cycles, %0d errors", active_cycles, errors);
    if (errors == 0 && outputs_checked > 0 && decisions_checked > 0 && layered_checked > 0
        && forwards_checked > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
