// kl_msgmem_perm with random codes, flooding and layered jobs, fake lanes and a model of the memory banking
`include "kl_defs.vh"

module tb;
  parameter int GF_M_MAX = 4;

  parameter integer LANES = 16;
  parameter integer EDGES = 6144;
  parameter integer MSG_W = 5;
  parameter integer CODES = 6;
  // then codes at Z = 128 with two rows, so every row holds every column
  parameter integer RING_CODES = 2;
  parameter integer CYCLES = 2000000;

  localparam integer LANE_W = $clog2(LANES);
  localparam integer EDGE_DEPTH = EDGES / LANES;
  localparam integer SYM_DEPTH = `KL_N_MAX / LANES;
  localparam integer EDGE_AW = $clog2(EDGE_DEPTH);
  localparam integer SYM_AW = $clog2(SYM_DEPTH);
  localparam integer CH_W = `KL_CH_W;
  localparam integer SYM_W = GF_M_MAX;
  localparam integer MSG_MASK = (1 << MSG_W) - 1;

  localparam [1:0] STEP_CN = 2'd0;
  localparam [1:0] STEP_VN = 2'd1;
  localparam [1:0] STEP_CHECK = 2'd2;
  localparam [1:0] STEP_LAYER = 2'd3;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  // step stream
  reg                     step_valid = 1'b0;
  wire                    step_ready;
  reg  [             1:0] step_kind = 0;
  reg                     step_first_pass = 0;
  reg                     step_syn = 0;
  reg                     step_half = 0;
  reg  [     EDGE_AW-1:0] step_base = 0;
  reg                     step_read_a = 0;
  reg                     step_read_b = 0;
  reg  [     EDGE_AW-1:0] step_base_a = 0;
  reg  [     EDGE_AW-1:0] step_base_b = 0;
  reg  [   `KL_COL_W-1:0] step_col = 0;
  reg  [ `KL_SHIFT_W-1:0] step_shift = 0;
  reg  [ GF_M_MAX-1:0] step_label = 0;
  reg  [     `KL_Z_W-1:0] step_z = 0;
  reg  [     `KL_Z_W-1:0] step_z0 = 0;
  reg                     step_node_start = 0;
  reg                     step_node_end = 0;
  reg  [   `KL_DEG_W-1:0] step_edge = 0;
  reg  [   `KL_DEG_W-1:0] step_degree = 0;
  wire                    mm_idle;

  // channel memory
  wire [       LANES-1:0] ch_rd_en;
  wire                    ch_rd_half;
  wire [LANES*SYM_AW-1:0] ch_rd_addr;
  reg  [  LANES*CH_W-1:0] ch_rd_data;

  // lanes
  wire                    cn_in_valid;
  wire                    cn_in_layered;
  wire                    cn_in_first_pass;
  wire                    cn_in_table_en;
  wire                    cn_in_syn_en;
  wire                    cn_in_node_start;
  wire                    cn_in_node_end;
  wire [   `KL_DEG_W-1:0] cn_in_edge;
  wire [   `KL_DEG_W-1:0] cn_in_degree;
  wire                    cn_in_group;
  wire [ GF_M_MAX-1:0] cn_in_label;
  wire [  LANES*CH_W-1:0] cn_in_msg;
  wire [ LANES*SYM_W-1:0] cn_in_dec;
  reg                     cn_out_valid = 0;
  reg  [   `KL_DEG_W-1:0] cn_out_edge = 0;
  reg                     cn_out_group = 0;
  reg  [ LANES*MSG_W-1:0] cn_out_msg = 0;
  reg                     cn_out_layered = 0;
  reg  [ LANES*SYM_W-1:0] cn_out_dec = 0;
  wire                    vn_in_valid;
  wire                    vn_in_layered;
  wire                    vn_in_read_a;
  wire                    vn_in_read_b;
  wire                    vn_in_node_start;
  wire                    vn_in_node_end;
  wire [  `KL_VDEG_W-1:0] vn_in_edge;
  wire [  `KL_VDEG_W-1:0] vn_in_degree;
  wire                    vn_in_group;
  wire [ LANES*MSG_W-1:0] vn_in_msg;
  wire [ LANES*MSG_W-1:0] vn_in_msg_b;
  wire [  LANES*CH_W-1:0] vn_in_ch;
  reg                     vn_out_valid = 0;
  reg  [  `KL_VDEG_W-1:0] vn_out_edge = 0;
  reg                     vn_out_group = 0;
  reg  [ LANES*MSG_W-1:0] vn_out_msg = 0;
  reg                     vn_dec_valid = 0;
  reg                     vn_dec_group = 0;
  reg  [ LANES*SYM_W-1:0] vn_dec = 0;

  // decision read port
  reg                     dec_rd_en = 0;
  reg  [      SYM_AW-1:0] dec_rd_addr = 0;
  wire [ LANES*SYM_W-1:0] dec_rd_data;

  kl_msgmem_perm #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) dut (
      .clk              (clk),
      .test_en          (1'b0),
      .rst_n            (rst_n),
      .s_step_valid     (step_valid),
      .s_step_ready     (step_ready),
      .s_step_kind      (step_kind),
      .s_step_first_pass(step_first_pass),
      .s_step_syn       (step_syn),
      .s_step_half      (step_half),
      .s_step_base      (step_base),
      .s_step_read_a    (step_read_a),
      .s_step_read_b    (step_read_b),
      .s_step_base_a    (step_base_a),
      .s_step_base_b    (step_base_b),
      .s_step_col       (step_col),
      .s_step_shift     (step_shift),
      .s_step_label     (step_label),
      .s_step_z         (step_z),
      .s_step_z0        (step_z0),
      .s_step_node_start(step_node_start),
      .s_step_node_end  (step_node_end),
      .s_step_edge      (step_edge),
      .s_step_degree    (step_degree),
      .mm_idle          (mm_idle),
      .ch_rd_en         (ch_rd_en),
      .ch_rd_half       (ch_rd_half),
      .ch_rd_addr       (ch_rd_addr),
      .ch_rd_data       (ch_rd_data),
      .cn_in_valid      (cn_in_valid),
      .cn_in_layered    (cn_in_layered),
      .cn_in_first_pass (cn_in_first_pass),
      .cn_in_table_en   (cn_in_table_en),
      .cn_in_syn_en     (cn_in_syn_en),
      .cn_in_node_start (cn_in_node_start),
      .cn_in_node_end   (cn_in_node_end),
      .cn_in_edge       (cn_in_edge),
      .cn_in_degree     (cn_in_degree),
      .cn_in_group      (cn_in_group),
      .cn_in_label      (cn_in_label),
      .cn_in_msg        (cn_in_msg),
      .cn_in_dec        (cn_in_dec),
      .cn_out_valid     (cn_out_valid),
      .cn_out_edge      (cn_out_edge),
      .cn_out_group     (cn_out_group),
      .cn_out_msg       (cn_out_msg),
      .cn_out_layered   (cn_out_layered),
      .cn_out_dec       (cn_out_dec),
      .vn_in_valid      (vn_in_valid),
      .vn_in_layered    (vn_in_layered),
      .vn_in_read_a     (vn_in_read_a),
      .vn_in_read_b     (vn_in_read_b),
      .vn_in_node_start (vn_in_node_start),
      .vn_in_node_end   (vn_in_node_end),
      .vn_in_edge       (vn_in_edge),
      .vn_in_degree     (vn_in_degree),
      .vn_in_group      (vn_in_group),
      .vn_in_msg        (vn_in_msg),
      .vn_in_msg_b      (vn_in_msg_b),
      .vn_in_ch         (vn_in_ch),
      .vn_out_valid     (vn_out_valid),
      .vn_out_edge      (vn_out_edge),
      .vn_out_group     (vn_out_group),
      .vn_out_msg       (vn_out_msg),
      .vn_dec_valid     (vn_dec_valid),
      .vn_dec_group     (vn_dec_group),
      .vn_dec           (vn_dec),
      .dec_rd_en        (dec_rd_en),
      .dec_rd_addr      (dec_rd_addr),
      .dec_rd_data      (dec_rd_data)
  );

  // watchdog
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
  // Code under test

  int z_size;
  int block_words;
  int rows;
  int columns;
  int circulants;
  int circ_row[48];
  int circ_col[48];
  int circ_shift[48];
  int circ_label[48];
  int row_order[$];  // row numbers in list order
  int row_list[8][$];  // circulant indices of each row, in edge order
  int col_order[$];
  int col_list[16][$];
  int min_row_degree;

  // ---------------------------------------------------------------------
  // Memory model, by bank and word, with both edge copies

  int edge_model[LANES][EDGE_DEPTH];
  int edge_b_model[LANES][EDGE_DEPTH];
  // Decisions start unknown (-1) after reset, and a layered job reads the
  // previous job's decisions in its first layers, so unknown words are not compared.
  int dec_model[LANES][SYM_DEPTH];
  initial foreach (dec_model[b, w]) dec_model[b][w] = -1;
  int ch_model[2][LANES][SYM_DEPTH];

  function automatic void edge_loc(input int c, input int lift, output int bank, output int word);
    bank = lift % LANES;
    word = c * block_words + lift / LANES;
  endfunction

  function automatic void sym_loc(input int column, input int lift, output int bank,
                                  output int word);
    bank = lift % LANES;
    word = column * block_words + lift / LANES;
  endfunction

  // channel memory of the frontend, one cycle of latency
  always @(posedge clk) begin
    for (int b = 0; b < LANES; b++) begin
      if (ch_rd_en[b]) begin
        int word;
        word = ch_rd_addr[b*SYM_AW+:SYM_AW];
        ch_rd_data[b*CH_W+:CH_W] <= CH_W'(ch_model[ch_rd_half][b][word]);
      end
    end
  end

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------
  // Steps

  typedef struct {
    bit [1:0] kind;
    bit first;
    bit syn;
    bit half;
    int c;
    int col;
    int shift;
    int label;
    int z0;
    bit node_start;
    bit node_end;
    int edge_number;
    int degree;
    int pass_id;
    // layered steps: other circulants of the column, -1 when absent
    int other_a;
    int other_b;
    bit read_a;
    bit read_b;
  } step_t;

  step_t step_queue[$];  // to be driven
  step_t sent_queue[$];  // accepted, waiting for the lanes
  int pass_id = 0;
  int step_rate = 100;
  int out_rate = 100;

  task automatic build_pass(input bit [1:0] kind, input bit first, input bit syn, input bit half);
    step_t s;
    s.kind = kind;
    s.first = first;
    s.syn = syn;
    s.half = half;
    s.pass_id = pass_id;
    s.other_a = -1;
    s.other_b = -1;
    s.read_a = 1'b0;
    s.read_b = 1'b0;
    if (kind == STEP_VN) begin
      foreach (col_order[k]) begin
        int column = col_order[k];
        int d = col_list[column].size();
        for (int z0 = 0; z0 < z_size; z0 += LANES) begin
          for (int e = 0; e < d; e++) begin
            s.c = col_list[column][e];
            s.col = column;
            s.shift = circ_shift[s.c];
            s.label = circ_label[s.c];
            s.z0 = z0;
            s.node_start = (e == 0);
            s.node_end = (e == d - 1);
            s.edge_number = e;
            s.degree = d;
            step_queue.push_back(s);
          end
        end
      end
    end else begin
      foreach (row_order[k]) begin
        int row = row_order[k];
        int d = row_list[row].size();
        for (int z0 = 0; z0 < z_size; z0 += LANES) begin
          for (int e = d - 1; e >= 0; e--) begin
            s.c = row_list[row][e];
            s.col = circ_col[s.c];
            s.shift = circ_shift[s.c];
            s.label = circ_label[s.c];
            s.z0 = z0;
            s.node_start = (e == d - 1);
            s.node_end = (e == 0);
            s.edge_number = e;
            s.degree = d;
            step_queue.push_back(s);
          end
        end
      end
    end
  endtask

  // One layer, a row's groups as in a check-node pass. Circulant numbers are
  // row-order indices, so in iteration 1 an other edge is read only when its
  // number is below the step's own.
  task automatic build_layer(input int row, input int iteration, input bit half);
    step_t s;
    int d = row_list[row].size();
    s.kind = STEP_LAYER;
    s.syn = 1'b1;
    s.half = half;
    s.pass_id = pass_id;
    for (int z0 = 0; z0 < z_size; z0 += LANES) begin
      for (int e = d - 1; e >= 0; e--) begin
        s.c = row_list[row][e];
        s.col = circ_col[s.c];
        s.shift = circ_shift[s.c];
        s.label = circ_label[s.c];
        s.z0 = z0;
        s.node_start = (e == d - 1);
        s.node_end = (e == 0);
        s.edge_number = e;
        s.degree = d;
        s.other_a = -1;
        s.other_b = -1;
        foreach (col_list[s.col][k]) begin
          int other = col_list[s.col][k];
          if (other == s.c) continue;
          if (s.other_a < 0) s.other_a = other;
          else s.other_b = other;
        end
        s.read_a = (s.other_a >= 0) && (iteration > 1 || s.other_a < s.c);
        s.read_b = (s.other_b >= 0) && (iteration > 1 || s.other_b < s.c);
        s.first = !s.read_a && !s.read_b;
        step_queue.push_back(s);
      end
    end
  endtask

  // driver, valid held and payload stable until ready
  always @(posedge clk) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
    end else begin
      if (step_valid && step_ready) begin
        step_t s;
        s = step_queue.pop_front();
        sent_queue.push_back(s);
      end
      if ((!step_valid || step_ready) && step_queue.size() != 0 && $urandom_range(
              99
          ) < step_rate) begin
        step_t s;
        s = step_queue[0];
        step_valid      <= 1'b1;
        step_kind       <= s.kind;
        step_first_pass <= s.first;
        step_syn        <= s.syn;
        step_half       <= s.half;
        step_base       <= EDGE_AW'(s.c * block_words);
        step_read_a     <= s.read_a;
        step_read_b     <= s.read_b;
        // absent other circulants get a random base, which must not be read
        step_base_a     <= EDGE_AW'((s.other_a >= 0) ? s.other_a * block_words : $urandom_range(EDGE_DEPTH - 1));
        step_base_b     <= EDGE_AW'((s.other_b >= 0) ? s.other_b * block_words : $urandom_range(EDGE_DEPTH - 1));
        step_col        <= `KL_COL_W'(s.col);
        step_shift      <= `KL_SHIFT_W'(s.shift);
        step_label      <= GF_M_MAX'(s.label);
        step_z          <= `KL_Z_W'(z_size);
        step_z0         <= `KL_Z_W'(s.z0);
        step_node_start <= s.node_start;
        step_node_end   <= s.node_end;
        step_edge       <= `KL_DEG_W'(s.edge_number);
        step_degree     <= `KL_DEG_W'(s.degree);
      end else if (step_valid && step_ready) begin
        step_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Fake lanes: outputs are known functions of the inputs

  function automatic int cn_function(input int message, input int edge_number, input int lane,
                                     input int id);
    return (message * 5 + edge_number * 3 + lane + id * 7 + 1) & MSG_MASK;
  endfunction

  function automatic int vn_function(input int message, input int channel, input int edge_number,
                                     input int lane, input int id);
    return (message * 3 + channel + edge_number * 11 + lane * 2 + id) & MSG_MASK;
  endfunction

  function automatic int dec_function(input int channel, input int lane, input int id);
    return (channel * 7 + lane + id * 3) & ((1 << SYM_W) - 1);
  endfunction

  // stand-in for the layered check node, from the channel and the other edges read
  function automatic int c2v_function(input int channel, input int y_a, input int y_b,
                                      input int edge_number, input int lane, input int id);
    return (channel * 3 + y_a * 5 + y_b * 9 + edge_number * 7 + lane + id * 11 + 2) & MSG_MASK;
  endfunction

  function automatic int layer_dec_function(input int channel, input int y_a, input int y_b,
                                            input int edge_number, input int lane, input int id);
    return (channel * 5 + y_a * 3 + y_b * 7 + edge_number + lane * 3 + id) & ((1 << SYM_W) - 1);
  endfunction

  typedef struct {
    step_t steps[12];
    int msg[12][LANES];
    int msg_b[12][LANES];
    int ch[12][LANES];
    int degree;
    bit group;
    bit layered;
    int ready_cycle;
  } node_t;

  typedef struct {
    step_t step;
    bit group;
    int vn_cycle;
    int ch[LANES];
  } layer_entry_t;

  node_t cn_nodes[$];
  node_t vn_nodes[$];
  node_t vn_dec_nodes[$];
  node_t cn_current;
  node_t vn_current;
  layer_entry_t layer_queue[$];  // layered steps between the two lane buses
  // each lane bus toggles its own group bit from node to node
  bit cn_expected_group = 1'b0;
  bit vn_expected_group = 1'b0;
  bit expected_group;
  int cn_out_next = 0;
  int vn_out_next = 0;
  int lane_inputs = 0;
  int layer_inputs = 0;
  int layer_reads[4];
  int stalls = 0;
  int layer_stalls = 0;

  // Layered steps on the check-node bus, exactly two cycles after the
  // variable-node bus. A check-node output leaves five cycles after the
  // group's last edge, as in kl_cnp.
  always @(posedge clk) begin
    if (rst_n && cn_in_valid && cn_in_layered) begin
      layer_entry_t entry;
      step_t s;
      check(layer_queue.size() != 0, "layered check-node input without a layered step");
      if (layer_queue.size() != 0) begin
        entry = layer_queue.pop_front();
        s = entry.step;
        check(cycle == entry.vn_cycle + 2, $sformatf(
              "layered step on the check-node bus %0d cycles after the variable-node bus",
              cycle - entry.vn_cycle
              ));
        check(cn_in_node_start == s.node_start && cn_in_node_end == s.node_end,
              "layered cn node flags");
        check(cn_in_edge == s.edge_number && cn_in_degree == s.degree, "layered cn edge or degree");
        check(cn_in_group == entry.group, "layered cn group");
        check(cn_in_label == s.label, "layered cn label");
        check(cn_in_first_pass == s.first, "layered cn first_pass");
        check(cn_in_table_en && cn_in_syn_en, "layered cn table_en or syn_en low");
        for (int i = 0; i < LANES; i++) begin
          int lift, sym_bank, sym_word;
          lift = (s.z0 + i + s.shift) % z_size;
          sym_loc(s.col, lift, sym_bank, sym_word);
          check(cn_in_msg[i*CH_W+:CH_W] == entry.ch[i], $sformatf(
                "layered cn channel lane %0d: %0d, model %0d", i, cn_in_msg[i*CH_W+:CH_W],
                entry.ch[i]));
          check(dec_model[sym_bank][sym_word] < 0 ||
                    cn_in_dec[i*SYM_W+:SYM_W] == dec_model[sym_bank][sym_word], $sformatf(
                "layered cn dec lane %0d circ %0d shift %0d z0 %0d: %0d, model %0d",
                i,
                s.c,
                s.shift,
                s.z0,
                cn_in_dec[i*SYM_W+:SYM_W],
                dec_model[sym_bank][sym_word]
                ));
        end
        cn_current.steps[s.edge_number] = s;
        if (s.node_end) begin
          cn_current.degree = s.degree;
          cn_current.group = entry.group;
          cn_current.layered = 1'b1;
          cn_current.ready_cycle = cycle + 5;
          cn_nodes.push_back(cn_current);
        end
      end
    end
  end

  // lane inputs in step order against the model
  always @(posedge clk) begin
    if (rst_n && (vn_in_valid || (cn_in_valid && !cn_in_layered))) begin
      step_t s;
      check(!(cn_in_valid && vn_in_valid) || (cn_in_layered && vn_in_layered),
            "both lane kinds valid");
      check(sent_queue.size() != 0, "lane input without a step");
      if (sent_queue.size() != 0) begin
        s = sent_queue.pop_front();
        lane_inputs++;
        if (s.node_start && s.kind == STEP_VN) vn_expected_group = !vn_expected_group;
        else if (s.node_start) cn_expected_group = !cn_expected_group;
        expected_group = (s.kind == STEP_VN) ? vn_expected_group : cn_expected_group;
        if (s.kind == STEP_LAYER) begin
          layer_entry_t entry;
          check(vn_in_valid && vn_in_layered, "layered step not on the variable-node bus");
          check(vn_in_read_a == s.read_a && vn_in_read_b == s.read_b, "layered read flags");
          check(!vn_in_node_start && !vn_in_node_end, "layered step with variable-node flags");
          layer_inputs++;
          layer_reads[{s.read_b, s.read_a}]++;
          for (int i = 0; i < LANES; i++) begin
            int lift, bank, word, sym_bank, sym_word, y_a, y_b;
            lift = (s.z0 + i + s.shift) % z_size;
            sym_loc(s.col, lift, sym_bank, sym_word);
            entry.ch[i] = ch_model[s.half][sym_bank][sym_word];
            check(vn_in_ch[i*CH_W+:CH_W] == entry.ch[i], $sformatf(
                  "layered vn channel lane %0d: %0d, model %0d", i, vn_in_ch[i*CH_W+:CH_W],
                  entry.ch[i]));
            y_a = 0;
            y_b = 0;
            if (s.read_a) begin
              edge_loc(s.other_a, lift, bank, word);
              y_a = edge_model[bank][word];
              check(vn_in_msg[i*MSG_W+:MSG_W] == y_a, $sformatf(
                    "layered copy A lane %0d circ %0d of %0d z0 %0d: %0d, model %0d",
                    i,
                    s.other_a,
                    s.c,
                    s.z0,
                    vn_in_msg[i*MSG_W+:MSG_W],
                    y_a
                    ));
            end
            if (s.read_b) begin
              edge_loc(s.other_b, lift, bank, word);
              y_b = edge_b_model[bank][word];
              check(vn_in_msg_b[i*MSG_W+:MSG_W] == y_b, $sformatf(
                    "layered copy B lane %0d circ %0d of %0d z0 %0d: %0d, model %0d",
                    i,
                    s.other_b,
                    s.c,
                    s.z0,
                    vn_in_msg_b[i*MSG_W+:MSG_W],
                    y_b
                    ));
            end
            cn_current.msg[s.edge_number][i] = y_a;
            cn_current.msg_b[s.edge_number][i] = y_b;
            cn_current.ch[s.edge_number][i] = entry.ch[i];
          end
          entry.step = s;
          entry.group = expected_group;
          entry.vn_cycle = cycle;
          layer_queue.push_back(entry);
        end else if (s.kind == STEP_VN) begin
          check(vn_in_valid && !vn_in_layered, "variable-node step not on the variable-node bus");
          check(vn_in_node_start == s.node_start && vn_in_node_end == s.node_end, "vn node flags");
          check(vn_in_edge == s.edge_number && vn_in_degree == s.degree, "vn edge or degree");
          check(vn_in_group == expected_group, "vn group");
          for (int i = 0; i < LANES; i++) begin
            int bank, word, ch_bank, ch_word;
            edge_loc(s.c, s.z0 + i, bank, word);
            sym_loc(s.col, s.z0 + i, ch_bank, ch_word);
            check(vn_in_msg[i*MSG_W+:MSG_W] == edge_model[bank][word], $sformatf(
                  "vn msg lane %0d circ %0d z0 %0d: %0d, model %0d",
                  i,
                  s.c,
                  s.z0,
                  vn_in_msg[i*MSG_W+:MSG_W],
                  edge_model[bank][word]
                  ));
            check(vn_in_ch[i*CH_W+:CH_W] == ch_model[s.half][ch_bank][ch_word], $sformatf(
                  "vn channel lane %0d", i));
            vn_current.msg[s.edge_number][i] = edge_model[bank][word];
            vn_current.ch[s.edge_number][i]  = ch_model[s.half][ch_bank][ch_word];
          end
          vn_current.steps[s.edge_number] = s;
          if (s.node_end) begin
            vn_current.degree = s.degree;
            vn_current.group  = expected_group;
            vn_nodes.push_back(vn_current);
            vn_dec_nodes.push_back(vn_current);
          end
        end else begin
          check(cn_in_valid && !cn_in_layered, "check-node step not on the check-node bus");
          check(cn_in_node_start == s.node_start && cn_in_node_end == s.node_end, "cn node flags");
          check(cn_in_edge == s.edge_number && cn_in_degree == s.degree, "cn edge or degree");
          check(cn_in_group == expected_group, "cn group");
          check(cn_in_label == s.label, "cn label");
          check(cn_in_table_en == (s.kind == STEP_CN), "cn table_en");
          check(cn_in_syn_en == (s.syn || s.kind == STEP_CHECK), "cn syn_en");
          if (s.kind == STEP_CN) check(cn_in_first_pass == s.first, "cn first_pass");
          for (int i = 0; i < LANES; i++) begin
            int lift, bank, word, sym_bank, sym_word, expected;
            lift = (s.z0 + i + s.shift) % z_size;
            edge_loc(s.c, lift, bank, word);
            sym_loc(s.col, lift, sym_bank, sym_word);
            if (s.kind == STEP_CN) begin
              expected = s.first ? ch_model[s.half][sym_bank][sym_word] : edge_model[bank][word];
              check(cn_in_msg[i*CH_W+:CH_W] == expected, $sformatf(
                    "cn msg lane %0d circ %0d shift %0d z0 %0d: %0d, model %0d",
                    i,
                    s.c,
                    s.shift,
                    s.z0,
                    cn_in_msg[i*CH_W+:CH_W],
                    expected
                    ));
              cn_current.msg[s.edge_number][i] = expected;
            end
            if (s.syn || s.kind == STEP_CHECK) begin
              check(cn_in_dec[i*SYM_W+:SYM_W] == dec_model[sym_bank][sym_word], $sformatf(
                    "cn dec lane %0d circ %0d shift %0d z0 %0d: %0d, model %0d",
                    i,
                    s.c,
                    s.shift,
                    s.z0,
                    cn_in_dec[i*SYM_W+:SYM_W],
                    dec_model[sym_bank][sym_word]
                    ));
            end
          end
          cn_current.steps[s.edge_number] = s;
          if (s.node_end && s.kind == STEP_CN) begin
            cn_current.degree = s.degree;
            cn_current.group = expected_group;
            cn_current.layered = 1'b0;
            cn_current.ready_cycle = 0;
            cn_nodes.push_back(cn_current);
          end
        end
      end
    end
  end

  // lane outputs, node by node in edge order, with random gaps
  always @(posedge clk) begin
    cn_out_valid <= 1'b0;
    vn_out_valid <= 1'b0;
    vn_dec_valid <= 1'b0;
    if (rst_n && cn_nodes.size() != 0 && cycle >= cn_nodes[0].ready_cycle &&
        $urandom_range(99) < out_rate) begin
      int k;
      k = cn_out_next;
      cn_out_valid   <= 1'b1;
      cn_out_edge    <= `KL_DEG_W'(k);
      cn_out_group   <= cn_nodes[0].group;
      cn_out_layered <= cn_nodes[0].layered;
      for (int i = 0; i < LANES; i++) begin
        int value, decision, lift, bank, word;
        step_t s;
        s = cn_nodes[0].steps[k];
        lift = (s.z0 + i + s.shift) % z_size;
        edge_loc(s.c, lift, bank, word);
        if (cn_nodes[0].layered) begin
          int sym_bank, sym_word;
          value = c2v_function(cn_nodes[0].ch[k][i], cn_nodes[0].msg[k][i],
                               cn_nodes[0].msg_b[k][i], k, i, s.pass_id);
          decision = layer_dec_function(cn_nodes[0].ch[k][i], cn_nodes[0].msg[k][i],
                                        cn_nodes[0].msg_b[k][i], k, i, s.pass_id);
          cn_out_dec[i*SYM_W+:SYM_W] <= SYM_W'(decision);
          sym_loc(s.col, lift, sym_bank, sym_word);
          edge_b_model[bank][word] = value;
          dec_model[sym_bank][sym_word] = decision;
        end else begin
          value = cn_function(cn_nodes[0].msg[k][i], k, i, s.pass_id);
          // no decision comes with a flooding output
          cn_out_dec[i*SYM_W+:SYM_W] <= SYM_W'($urandom);
        end
        cn_out_msg[i*MSG_W+:MSG_W] <= MSG_W'(value);
        edge_model[bank][word] = value;
      end
      if (k == cn_nodes[0].degree - 1) begin
        void'(cn_nodes.pop_front());
        cn_out_next = 0;
      end else begin
        cn_out_next = k + 1;
      end
    end
    if (rst_n && vn_nodes.size() != 0 && $urandom_range(99) < out_rate) begin
      int k;
      k = vn_out_next;
      vn_out_valid <= 1'b1;
      vn_out_edge  <= `KL_VDEG_W'(k);
      vn_out_group <= vn_nodes[0].group;
      for (int i = 0; i < LANES; i++) begin
        int value, bank, word;
        step_t s;
        s = vn_nodes[0].steps[k];
        value = vn_function(vn_nodes[0].msg[k][i], vn_nodes[0].ch[k][i], k, i, s.pass_id);
        vn_out_msg[i*MSG_W+:MSG_W] <= MSG_W'(value);
        edge_loc(s.c, s.z0 + i, bank, word);
        edge_model[bank][word] = value;
      end
      if (k == vn_nodes[0].degree - 1) begin
        void'(vn_nodes.pop_front());
        vn_out_next = 0;
      end else begin
        vn_out_next = k + 1;
      end
    end
    if (rst_n && vn_dec_nodes.size() != 0 && $urandom_range(99) < out_rate / 2) begin
      step_t s;
      s = vn_dec_nodes[0].steps[0];
      vn_dec_valid <= 1'b1;
      vn_dec_group <= vn_dec_nodes[0].group;
      for (int i = 0; i < LANES; i++) begin
        int value, bank, word;
        value = dec_function(vn_dec_nodes[0].ch[0][i], i, s.pass_id);
        vn_dec[i*SYM_W+:SYM_W] <= SYM_W'(value);
        sym_loc(s.col, s.z0 + i, bank, word);
        dec_model[bank][word] = value;
      end
      void'(vn_dec_nodes.pop_front());
    end
  end

  // idle must mean nothing left to write
  always @(negedge clk) begin
    if (rst_n && mm_idle) begin
      check(cn_nodes.size() == 0 && vn_nodes.size() == 0 && vn_dec_nodes.size() == 0,
            "mm_idle with lane outputs still to write");
      check(sent_queue.size() == 0 && layer_queue.size() == 0,
            "mm_idle with steps on their way to the lanes");
    end
  end

  always @(posedge clk) begin
    if (rst_n && step_valid && !step_ready) begin
      stalls++;
      if (step_kind == STEP_LAYER) layer_stalls++;
    end
  end

  bit in_layered_job = 1'b0;

  // deepest use of the node ring by layered steps
  int layer_ring_max = 0;
  always @(posedge clk) begin
    if (rst_n && in_layered_job && int'(dut.node_count) > layer_ring_max)
      layer_ring_max = int'(dut.node_count);
  end

  // Copy B stays unselected outside layered jobs. All banks share the enables,
  // so the first and last bank stand for all.
  always @(posedge clk) begin
    if (rst_n && !in_layered_job) begin
      check(!dut.g_bank[0].u_edge_b_ram.rd_en && !dut.g_bank[0].u_edge_b_ram.wr_en &&
                !dut.g_bank[LANES-1].u_edge_b_ram.rd_en && !dut.g_bank[LANES-1].u_edge_b_ram.wr_en,
            "copy B selected outside a layered job");
    end
  end

  // ---------------------------------------------------------------------
  // Decision read port

  int dec_reads = 0;
  int dec_words = 0;

  task automatic read_decisions(input int count, input bit random_words);
    for (int n = 0; n < count; n++) begin
      int word;
      word = random_words ? $urandom_range(dec_words - 1) : n;
      @(posedge clk);
      dec_rd_en   <= 1'b1;
      dec_rd_addr <= SYM_AW'(word);
      @(posedge clk);
      dec_rd_en <= 1'b0;
      @(negedge clk);
      for (int b = 0; b < LANES; b++) begin
        check(dec_rd_data[b*SYM_W+:SYM_W] == dec_model[b][word], $sformatf(
              "dec_rd word %0d bank %0d: %0d, model %0d",
              word,
              b,
              dec_rd_data[b*SYM_W+:SYM_W],
              dec_model[b][word]
              ));
      end
      dec_reads++;
    end
  endtask

  // ---------------------------------------------------------------------
  // Code generation

  task automatic new_code(input int index);
    int z_choices[$];
    int max_circ;
    int rows_used[8];
    int shuffle  [$];
    for (int z = 16; z <= 128; z += 16) if (z % LANES == 0) z_choices.push_back(z);
    case (index % 3)
      0: z_size = z_choices[0];
      1: z_size = 128;
      default: z_size = z_choices[$urandom_range(z_choices.size()-1)];
    endcase
    if (index >= CODES) z_size = 128;
    block_words = z_size / LANES;
    max_circ = EDGES / z_size;
    if (max_circ > 48) max_circ = 48;

    // columns of degree 2 or 3 over distinct rows
    do begin
      rows = (index >= CODES) ? 2 : $urandom_range(4, 2);
      columns = (index >= CODES) ? $urandom_range(8, 4) : $urandom_range(12, rows + 1);
      circulants = 0;
      foreach (row_list[r]) row_list[r].delete();
      foreach (col_list[j]) col_list[j].delete();
      for (int j = 0; j < columns; j++) begin
        int degree;
        degree = (rows >= 3 && $urandom_range(1)) ? 3 : 2;
        shuffle.delete();
        for (int r = 0; r < rows; r++) shuffle.push_back(r);
        shuffle.shuffle();
        for (int e = 0; e < degree; e++) begin
          circ_row[circulants] = shuffle[e];
          circ_col[circulants] = j;
          circulants++;
          if (circulants == 48) break;
        end
        if (circulants == 48) break;
      end
    end while (circulants > max_circ);

    // row-order list: rows in random order, circulants of a row in random order
    row_order.delete();
    for (int r = 0; r < rows; r++) row_order.push_back(r);
    row_order.shuffle();
    begin
      int tmp_row[48], tmp_col[48];
      int count;
      count = 0;
      foreach (row_order[k]) begin
        shuffle.delete();
        for (int c = 0; c < circulants; c++) if (circ_row[c] == row_order[k]) shuffle.push_back(c);
        shuffle.shuffle();
        foreach (shuffle[e]) begin
          tmp_row[count] = circ_row[shuffle[e]];
          tmp_col[count] = circ_col[shuffle[e]];
          count++;
        end
      end
      for (int c = 0; c < circulants; c++) begin
        circ_row[c]   = tmp_row[c];
        circ_col[c]   = tmp_col[c];
        circ_shift[c] = $urandom_range(z_size - 1);
        circ_label[c] = $urandom_range((1 << GF_M_MAX) - 1, 1);
        row_list[circ_row[c]].push_back(c);
        col_list[circ_col[c]].push_back(c);
      end
    end
    circ_shift[0] = z_size - 1;
    if (circulants > 1) circ_shift[circulants-1] = 0;
    for (int j = 0; j < columns; j++) col_list[j].shuffle();
    col_order.delete();
    for (int j = 0; j < columns; j++) col_order.push_back(j);
    col_order.shuffle();

    for (int h = 0; h < 2; h++)
      for (int b = 0; b < LANES; b++)
        for (int w = 0; w < SYM_DEPTH; w++) ch_model[h][b][w] = $urandom_range(63);
    min_row_degree = 12;
    for (int r = 0; r < rows; r++)
      if (row_list[r].size() < min_row_degree) min_row_degree = row_list[r].size();
    $display("code %0d: Z %0d, %0d x %0d, %0d circulants, row degree %0d and up", index, z_size,
             rows, columns, circulants, min_row_degree);
  endtask

  task automatic run_pass(input bit [1:0] kind, input bit first, input bit syn, input bit half);
    pass_id++;
    build_pass(kind, first, syn, half);
    wait (step_queue.size() == 0);
    @(posedge clk);
    while (!mm_idle || step_valid) @(posedge clk);
  endtask

  // a layer waits for every write of the layer before it, as kl_iter_ctl does
  task automatic run_layer(input int row, input int iteration, input bit half);
    pass_id++;
    build_layer(row, iteration, half);
    wait (step_queue.size() == 0);
    @(posedge clk);
    while (!mm_idle || step_valid) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------
  // Jobs

  localparam integer LAYER_ITERATIONS = 3;
  int jobs = 0;
  int layered_jobs = 0;

  task automatic flooding_job(input bit half);
    // first pass, with the previous decisions read out beside it
    if (jobs > 0) begin
      fork
        run_pass(STEP_CN, 1'b1, 1'b0, half);
        read_decisions(40, 1'b1);
      join
    end else begin
      run_pass(STEP_CN, 1'b1, 1'b0, half);
    end
    run_pass(STEP_VN, 1'b0, 1'b0, half);
    run_pass(STEP_CN, 1'b0, 1'b1, half);
    run_pass(STEP_VN, 1'b0, 1'b0, half);
    run_pass(STEP_CN, 1'b0, 1'b1, half);
    run_pass(STEP_VN, 1'b0, 1'b0, half);
    run_pass(STEP_CHECK, 1'b0, 1'b1, half);
    dec_words = columns * block_words;
    read_decisions(dec_words, 1'b0);
    // a last read pass covers the final write-back
    run_pass(STEP_VN, 1'b0, 1'b0, half);
    jobs++;
  endtask

  // The decisions are read out only between layered jobs, because every layer
  // reads and writes them.
  task automatic layered_job(input bit half);
    int stalls_before;
    in_layered_job = 1'b1;
    stalls_before = layer_stalls;
    for (int iteration = 1; iteration <= LAYER_ITERATIONS; iteration++) begin
      foreach (row_order[k]) run_layer(row_order[k], iteration, half);
    end
    $display("layered job: out rate %0d, %0d stalled cycles", out_rate, layer_stalls - stalls_before);
    // Lanes with their own timing never fill the node ring at row degree 4
    // and up, so layered steps are not throttled then.
    if (out_rate == 100 && min_row_degree >= 4) begin
      check(layer_stalls == stalls_before, $sformatf(
            "%0d stalled layered cycles at row degree %0d and up", layer_stalls - stalls_before,
            min_row_degree));
    end
    run_pass(STEP_CHECK, 1'b0, 1'b1, half);
    dec_words = columns * block_words;
    read_decisions(dec_words, 1'b0);
    // a last iteration reads back the final write-back of both copies
    foreach (row_order[k]) run_layer(row_order[k], LAYER_ITERATIONS + 1, half);
    in_layered_job = 1'b0;
    jobs++;
    layered_jobs++;
  endtask

  // ---------------------------------------------------------------------
  // Sequence

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // flooding and layered jobs of one code alternate, each kind going first in turn
    for (int code = 0; code < CODES + RING_CODES; code++) begin
      bit half;
      half = code[0];
      new_code(code);
      step_rate = (code % 2 || code >= CODES) ? 100 : 70;
      out_rate  = (code % 3 == 2 && code < CODES) ? 15 : 100;
      if (code % 2 == 0) begin
        flooding_job(half);
        layered_job(half);
      end else begin
        layered_job(half);
        flooding_job(half);
      end
    end

    repeat (10) @(posedge clk);
    $display("%0d lane inputs, %0d layered, %0d decision reads, %0d stalled cycles, %0d errors",
             lane_inputs, layer_inputs, dec_reads, stalls, errors);
    $display("layered steps reading neither, a, b, both: %0d %0d %0d %0d", layer_reads[0],
             layer_reads[1], layer_reads[2], layer_reads[3]);
    $display("layered: %0d stalled cycles, at most %0d of 8 node records in use", layer_stalls,
             layer_ring_max);
    check(layer_reads[0] > 0 && layer_reads[1] > 0 && layer_reads[2] > 0 && layer_reads[3] > 0,
          "a combination of layered reads never ran");
    if (errors == 0 && lane_inputs > 0 && layered_jobs > 0 && dec_reads > 0)
      $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
