// Lane table banks of both sets: loads, bank switch, every read port of every
// pair, cancel and tag drop, and cancels and busy slots at the end of a load
`timescale 1ns / 1ps
`include "kl_defs.vh"

module tb;
  import tb_tables_pkg::*;

  parameter int LANES = 16;
  parameter int MSG_W = 5;
  parameter int GF_M_MAX = 4;

  localparam int PAIRS = LANES / 2;
  localparam int MSG_N = 1 << MSG_W;
  localparam int LABEL_ROWS = (1 << GF_M_MAX) - 1;
  localparam int MUL_AW = GF_M_MAX + MSG_W;
  localparam int CYCLE_LIMIT = 1000000;
  localparam bit CN = 1'b0;
  localparam bit VN = 1'b1;

  logic clk = 0;
  logic rst_n = 0;
  always #1.3 clk = !clk;

  logic [1:0] sel_bank;
  logic load_valid;
  logic load_ready;
  logic load_set;
  logic load_bank;
  logic [1:0] load_slot;
  logic [3:0] load_gen;
  logic [1:0] load_phase;
  logic load_cancel;
  logic load_done;
  logic [3:0] tag_valid;
  logic [7:0] tag_slot;
  logic [15:0] tag_gen;
  logic [7:0] tag_phase;
  logic [3:0] loading;
  logic [3:0] prof_busy;
  logic load_pulse;
  logic tl_req_valid;
  logic tl_req_ready;
  logic [1:0] tl_req_slot;
  logic [1:0] tl_req_phase;
  logic tl_req_set;
  logic tl_cancel;
  logic tl_word_valid;
  logic [`KL_PH_IDX_W-1:0] tl_word_index;
  logic [255:0] tl_word_data;
  logic tl_done;

  logic [LANES*MUL_AW-1:0] cn_mul_addr;
  logic [LANES*MSG_W-1:0] cn_mul_data;
  logic [LANES*6*MSG_W-1:0] cn_conv_addr;
  logic [LANES*3*MSG_W-1:0] cn_conv_data;
  logic [LANES*MUL_AW-1:0] cn_inv_addr;
  logic [LANES*MSG_W-1:0] cn_inv_data;
  logic [LANES*6-1:0] cn_ch2msg_addr;
  logic [LANES*MSG_W-1:0] cn_ch2msg_data;
  logic [LANES*(6+MSG_W)-1:0] vn_a_addr;
  logic [LANES*MSG_W-1:0] vn_a_data;
  logic [LANES*2*MSG_W-1:0] vn_b_addr;
  logic [LANES*MSG_W-1:0] vn_b_data;
  logic [LANES*2*MSG_W-1:0] vn_dec_addr;
  logic [LANES*GF_M_MAX-1:0] vn_dec_data;

  kl_lane_tbl #(
      .LANES(LANES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) dut (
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

  tb_image_source #(
      .MSG_W   (MSG_W),
      .GF_M_MAX(GF_M_MAX),
      .INDEX_W (`KL_PH_IDX_W)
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

  int errors = 0;
  int checks = 0;
  int done_pulses = 0;
  int load_pulses = 0;
  int cancel_pulses = 0;
  int cycle = 0;

  // watchdog and pulse counters
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
    if (rst_n && load_done) done_pulses <= done_pulses + 1;
    if (rst_n && load_pulse) load_pulses <= load_pulses + 1;
    if (rst_n && tl_cancel) cancel_pulses <= cancel_pulses + 1;
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("%s", what);
  endtask

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Drive one set load and wait for its end. A cancel_after of zero or more
  // cancels it that many cycles after acceptance. With read_at_done the lanes
  // switch to the loaded bank in the cycle of load_done and read the last word
  // of the set at once.
  task automatic load(input bit set, input bit bank, input int slot, input int gen,
                      input int phase, input int cancel_after = -1, input int busy_after = -1,
                      input bit read_at_done = 0);
    int waited = 0;
    int entry = set * 2 + bank;
    load_valid = 1;
    load_set   = set;
    load_bank  = bank;
    load_slot  = slot[1:0];
    load_gen   = gen[3:0];
    load_phase = phase[1:0];
    while (!load_ready) step();
    step();
    load_valid = 0;
    if (tag_valid[entry] || loading != 4'b0001 << entry)
      fail("bank not marked loading alone after acceptance");
    while (!load_done) begin
      if (waited == cancel_after) begin
        load_cancel = 1;
        step();
        load_cancel = 0;
        step();
        if (loading != 4'b0000 || tag_valid[entry]) fail("cancelled bank still loading or tagged");
        return;
      end
      if (waited == busy_after) begin
        prof_busy[slot] = 1;
        step();
        prof_busy[slot] = 0;
        waited++;
        continue;
      end
      if (tag_valid[entry] || !loading[entry])
        fail("bank tag valid or loading low during its load");
      step();
      waited++;
    end
    if (read_at_done) begin
      sel_bank[set] = bank;
      check_last_word(set, slot, phase);
    end
    step();
    if (loading != 4'b0000) fail("loading still high after load_done");
  endtask

  // Wait for the cycle in which the lane tables sample the store's done, then
  // drive a cancel or a slot's busy bit for the cycle that is offset cycles
  // later. The time step is 2.2 ns after the edge, after the source's drive.
  task automatic at_done(input int offset, input bit cancel, input int slot);
    do begin
      @(posedge clk);
      #2.2;
    end while (!tl_done);
    repeat (offset) begin
      @(posedge clk);
      #0.2;
    end
    if (cancel) load_cancel = 1;
    else prof_busy[slot] = 1;
    @(posedge clk);
    #0.2;
    load_cancel = 0;
    prof_busy = 0;
  endtask

  // A cancel or a busy slot near the end of a set load. A load completes
  // when s_load_done rises. A cancel sampled before that leaves the load
  // uncounted and the bank untagged, and a cancel sampled with or after it
  // is too late, so the load counts and its tag is valid. The last word
  // passes two registers before it is written, so a cancel in the cycle of
  // the store's done or the one after it is never too late. A slot that is
  // busy at any of these cycles leaves the tag invalid.
  task automatic load_end_race(input bit set, input bit bank, input int slot, input int gen,
                               input int phase, input int offset, input bit cancel,
                               output bit counted);
    int entry = set * 2 + bank;
    int pulses = done_pulses;
    int done_cycle = -1;
    int drive_cycle = -1;
    load_valid = 1;
    load_set   = set;
    load_bank  = bank;
    load_slot  = slot[1:0];
    load_gen   = gen[3:0];
    load_phase = phase[1:0];
    while (!load_ready) step();
    step();
    load_valid = 0;
    fork
      at_done(offset, cancel, slot);
      begin
        for (int age = 0; age < 4 * source.IMAGE_WORDS + 40; age++) begin
          @(posedge clk);
          if (load_done && done_cycle < 0) done_cycle = cycle;
          if ((cancel ? load_cancel : prof_busy[slot]) && drive_cycle < 0) drive_cycle = cycle;
          if (drive_cycle >= 0 && age > 8 && !loading[entry]) break;
        end
      end
    join
    repeat (3) step();
    counted = (done_pulses != pulses);
    if (loading != 4'b0000) fail("a load still running after its end");
    if (drive_cycle < 0) fail("the cancel or busy cycle was never driven");
    if (cancel && offset <= 1 && counted)
      fail($sformatf("a cancel %0d cycles after the store's done was too late", offset));
    if (cancel && counted && done_cycle > drive_cycle)
      fail("a load completed after its cancel");
    if (cancel && counted != tag_valid[entry])
      fail($sformatf("set %0d bank %0d counted %0d with tag valid %0d after a cancel",
                     set, bank, counted, tag_valid[entry]));
    if (cancel && counted) check_tag(set, bank, slot, gen, phase);
    if (!cancel && tag_valid[entry])
      fail($sformatf("set %0d bank %0d tagged with its slot busy %0d cycles after done",
                     set, bank, offset));
  endtask

  // both sets of one phase, check-node set first
  task automatic load_phase_image(input bit bank, input int slot, input int gen, input int phase);
    load(CN, bank, slot, gen, phase);
    load(VN, bank, slot, gen, phase);
  endtask

  task automatic check_tag(input bit set, input bit bank, input int slot, input int gen,
                           input int phase);
    int entry = set * 2 + bank;
    if (!tag_valid[entry]) fail($sformatf("set %0d bank %0d tag not valid", set, bank));
    if (tag_slot[entry*2+:2] != slot[1:0] || tag_gen[entry*4+:4] != gen[3:0]
        || tag_phase[entry*2+:2] != phase[1:0])
      fail($sformatf(
           "set %0d bank %0d tag %0d/%0d/%0d, expected %0d/%0d/%0d",
           set,
           bank,
           tag_slot[entry*2+:2],
           tag_gen[entry*4+:4],
           tag_phase[entry*2+:2],
           slot,
           gen,
           phase
           ));
  endtask

  function automatic int port_address(int sweep, int cycle_index, int lane, int port, int entries);
    if (sweep) return (cycle_index + lane * 37 + port * 101) % entries;
    return $urandom_range(0, entries - 1);
  endfunction

  // Put an address on every port, then compare every port with the image of
  // the check-node set's (cn_slot, cn_phase) and the variable-node set's
  // (vn_slot, vn_phase).
  task automatic check_ports(input int cn_slot, input int cn_phase, input int vn_slot,
                             input int vn_phase, input int cycles, input bit sweep);
    int address;
    for (int index = 0; index < cycles; index++) begin
      int address_of[LANES][13];
      for (int lane = 0; lane < LANES; lane++) begin
        address = port_address(sweep, index, lane, 0, LABEL_ROWS * MSG_N);
        cn_mul_addr[lane*MUL_AW+:MUL_AW] = address[MUL_AW-1:0];
        address_of[lane][0] = address;
        for (int port = 0; port < 3; port++) begin
          address = port_address(sweep, index, lane, 1 + port, MSG_N * MSG_N);
          cn_conv_addr[(lane*3+port)*2*MSG_W+:2*MSG_W] = address[2*MSG_W-1:0];
          address_of[lane][1+port] = address;
        end
        address = port_address(sweep, index, lane, 4, LABEL_ROWS * MSG_N);
        cn_inv_addr[lane*MUL_AW+:MUL_AW] = address[MUL_AW-1:0];
        address_of[lane][4] = address;
        address = port_address(sweep, index, lane, 5, 64);
        cn_ch2msg_addr[lane*6+:6] = address[5:0];
        address_of[lane][5] = address;
        address = port_address(sweep, index, lane, 6, 64 * MSG_N);
        vn_a_addr[lane*(6+MSG_W)+:6+MSG_W] = address[6+MSG_W-1:0];
        address_of[lane][6] = address;
        address = port_address(sweep, index, lane, 7, MSG_N * MSG_N);
        vn_b_addr[lane*2*MSG_W+:2*MSG_W] = address[2*MSG_W-1:0];
        address_of[lane][7] = address;
        address = port_address(sweep, index, lane, 8, MSG_N * MSG_N);
        vn_dec_addr[lane*2*MSG_W+:2*MSG_W] = address[2*MSG_W-1:0];
        address_of[lane][8] = address;
      end
      #0.5;
      for (int lane = 0; lane < LANES; lane++) begin
        compare(lane, "CN_MUL", cn_mul_data[lane*MSG_W+:MSG_W], source.entry(
                cn_slot, cn_phase, MUL, address_of[lane][0]));
        for (int port = 0; port < 3; port++)
        compare(lane, "CN_CONV", cn_conv_data[(lane*3+port)*MSG_W+:MSG_W], source.entry(
                cn_slot, cn_phase, CONV, address_of[lane][1+port]));
        compare(lane, "CN_INV", cn_inv_data[lane*MSG_W+:MSG_W], source.entry(
                cn_slot, cn_phase, INV, address_of[lane][4]));
        compare(lane, "CH2MSG", cn_ch2msg_data[lane*MSG_W+:MSG_W], source.entry(
                cn_slot, cn_phase, CH2MSG, address_of[lane][5]));
        compare(lane, "VN_A", vn_a_data[lane*MSG_W+:MSG_W], source.entry(
                vn_slot, vn_phase, VNA, address_of[lane][6]));
        compare(lane, "VN_B", vn_b_data[lane*MSG_W+:MSG_W], source.entry(
                vn_slot, vn_phase, VNB, address_of[lane][7]));
        compare(lane, "VN_DEC", 32'(vn_dec_data[lane*GF_M_MAX+:GF_M_MAX]), source.entry(
                vn_slot, vn_phase, DEC, address_of[lane][8]));
      end
      step();
    end
  endtask

  // The last word of a set holds the top entries of CH2MSG or of VN_DEC. Every
  // lane reads one of them, so every copy shows whether that word has arrived.
  localparam int CH2MSG_WORDS = (64 * MSG_W + 255) / 256;
  localparam int CH2MSG_LAST_FIRST = ((CH2MSG_WORDS - 1) * 256 + MSG_W - 1) / MSG_W;
  localparam int CH2MSG_LAST_COUNT = 64 - CH2MSG_LAST_FIRST;

  task automatic check_last_word(input bit set, input int slot, input int phase);
    int address_of[LANES];
    for (int lane = 0; lane < LANES; lane++) begin
      if (set == CN) begin
        address_of[lane] = 63 - lane % CH2MSG_LAST_COUNT;
        cn_ch2msg_addr[lane*6+:6] = address_of[lane][5:0];
      end else begin
        address_of[lane] = MSG_N * MSG_N - 1 - lane;
        vn_dec_addr[lane*2*MSG_W+:2*MSG_W] = address_of[lane][2*MSG_W-1:0];
      end
    end
    #0.5;
    for (int lane = 0; lane < LANES; lane++) begin
      if (set == CN)
        compare(lane, "CH2MSG at load_done", 32'(cn_ch2msg_data[lane*MSG_W+:MSG_W]), source.entry(
                slot, phase, CH2MSG, address_of[lane]));
      else
        compare(lane, "VN_DEC at load_done", 32'(vn_dec_data[lane*GF_M_MAX+:GF_M_MAX]),
                source.entry(slot, phase, DEC, address_of[lane]));
    end
  endtask

  task automatic compare(input int lane, input string name, input logic [31:0] got,
                         input int expected);
    checks++;
    if (got !== expected)
      fail($sformatf("lane %0d %s read %0d, expected %0d", lane, name, got, expected));
  endtask

  initial begin
    int entries_max;
    int loads_expected;
    sel_bank = 2'b11;
    load_valid = 0;
    load_set = 0;
    load_bank = 0;
    load_slot = 0;
    load_gen = 0;
    load_phase = 0;
    load_cancel = 0;
    prof_busy = 0;
    cn_mul_addr = '0;
    cn_conv_addr = '0;
    cn_inv_addr = '0;
    cn_ch2msg_addr = '0;
    vn_a_addr = '0;
    vn_b_addr = '0;
    vn_dec_addr = '0;
    entries_max = 64 * MSG_N;
    for (int slot = 0; slot < 4; slot++)
    for (int phase = 0; phase < 4; phase++) source.randomize_image(slot, phase);

    repeat (5) step();
    rst_n = 1;
    step();
    if (tag_valid != 4'b0000 || loading != 4'b0000 || !load_ready) fail("state after reset");

    // bank 0 of both sets while the lanes point at bank 1
    load(CN, 0, 1, 3, 2);
    check_tag(CN, 0, 1, 3, 2);
    if (tag_valid[1] || tag_valid[2] || tag_valid[3]) fail("a bank tagged without its load");
    load(VN, 0, 1, 3, 2);
    check_tag(VN, 0, 1, 3, 2);
    if (source.set_requests[0] != 1 || source.set_requests[1] != 1)
      fail("broadcast requests do not name the sets loaded");

    // bank 1 of both sets while bank 0 of both is read
    sel_bank = 2'b00;
    fork
      load_phase_image(1, 2, 5, 0);
      check_ports(1, 2, 1, 2, source.IMAGE_WORDS * 4 + 40, 0);
    join_any
    wait fork;
    check_tag(CN, 1, 2, 5, 0);
    check_tag(VN, 1, 2, 5, 0);
    check_tag(CN, 0, 1, 3, 2);
    check_tag(VN, 0, 1, 3, 2);

    // every entry of every port, in each combination of the two selects
    check_ports(1, 2, 1, 2, entries_max, 1);
    sel_bank = 2'b11;
    step();
    check_ports(2, 0, 2, 0, entries_max, 1);
    sel_bank = 2'b01;
    step();
    check_ports(2, 0, 1, 2, entries_max, 1);
    sel_bank = 2'b10;
    step();
    check_ports(1, 2, 2, 0, entries_max, 1);
    $display("banks checked, %0d reads", checks);

    // The variable-node set loads into bank 0 while the lanes read check-node
    // bank 0, and the check-node set into bank 1 while they read
    // variable-node bank 0. A store sending the whole image on each request
    // must not disturb the other set.
    source.whole_image = 1;
    sel_bank = 2'b10;
    fork
      load(VN, 0, 3, 6, 1);
      check_ports(1, 2, 2, 0, source.IMAGE_WORDS * 2 + 40, 0);
    join_any
    wait fork;
    check_tag(VN, 0, 3, 6, 1);
    check_tag(CN, 0, 1, 3, 2);
    sel_bank = 2'b00;
    fork
      load(CN, 1, 3, 6, 1);
      check_ports(1, 2, 3, 1, source.IMAGE_WORDS * 2 + 40, 0);
    join_any
    wait fork;
    check_tag(CN, 1, 3, 6, 1);
    check_tag(VN, 1, 2, 5, 0);
    sel_bank = 2'b01;
    step();
    check_ports(3, 1, 3, 1, entries_max, 1);
    source.whole_image = 0;
    loads_expected = 6;

    // cancel right after acceptance, then early and late in the words, in
    // each set
    sel_bank = 2'b00;
    for (int set = 0; set < 2; set++) begin
      load(set, 1, 3, 7, 1, 0);
      load(set, 1, 3, 7, 1, 1 + $urandom_range(0, source.CN_WORDS / 2 - 1));
      load(set, 1, 3, 7, 1, source.CN_WORDS / 2 + $urandom_range(0, source.CN_WORDS / 2));
    end
    if (cancel_pulses != 6) fail($sformatf("%0d tl_cancel pulses, expected 6", cancel_pulses));
    if (tag_valid != 4'b0101) fail("cancelled banks tagged, or the others dropped");
    check_tag(CN, 0, 1, 3, 2);
    check_tag(VN, 0, 3, 6, 1);
    load_phase_image(1, 0, 9, 3);
    loads_expected += 2;
    check_tag(CN, 1, 0, 9, 3);
    check_tag(VN, 1, 0, 9, 3);
    sel_bank = 2'b11;
    step();
    check_ports(0, 3, 0, 3, entries_max, 1);

    // a tag is dropped when its slot becomes busy, and only then
    prof_busy[2] = 1;
    step();
    prof_busy[2] = 0;
    step();
    if (tag_valid != 4'b1111) fail("a tag dropped for another slot");
    prof_busy[3] = 1;
    step();
    prof_busy[3] = 0;
    if (tag_valid != 4'b1011) fail("variable-node bank 0 tag kept while its slot was busy");
    prof_busy[1] = 1;
    step();
    prof_busy[1] = 0;
    if (tag_valid != 4'b1010) fail("check-node bank 0 tag kept while its slot was busy");
    check_tag(CN, 1, 0, 9, 3);
    check_tag(VN, 1, 0, 9, 3);

    // a slot that turns busy during the load leaves the bank untagged
    load(CN, 0, 2, 6, 1, -1, source.CN_WORDS / 2);
    if (tag_valid[0]) fail("check-node bank 0 tagged after its slot was busy during the load");
    load(VN, 0, 2, 6, 1, -1, source.CN_WORDS / 2);
    if (tag_valid[2]) fail("variable-node bank 0 tagged after its slot was busy during the load");
    loads_expected += 2;
    load_phase_image(0, 2, 6, 1);
    loads_expected += 2;
    check_tag(CN, 0, 2, 6, 1);
    check_tag(VN, 0, 2, 6, 1);

    // reset in the middle of a load, and a load in the first cycle after it
    sel_bank = 2'b11;
    fork
      load(VN, 0, 1, 1, 1);
      begin
        repeat (4 + source.CN_WORDS / 2) step();
        rst_n = 0;
      end
    join_any
    disable fork;
    load_valid = 0;
    step();
    step();
    rst_n = 1;
    if (tag_valid != 4'b0000 || loading != 4'b0000) fail("tags or loading after reset");
    load_phase_image(0, 3, 2, 3);
    loads_expected += 2;
    check_tag(CN, 0, 3, 2, 3);
    check_tag(VN, 0, 3, 2, 3);
    sel_bank = 2'b00;
    step();
    check_ports(3, 3, 3, 3, 2 * MSG_N * MSG_N, 0);

    // done in the same cycle as the last word, with and without gaps, and the
    // lanes reading the set at load_done
    source.done_with_last = 1;
    source.gaps = 0;
    for (int set = 0; set < 2; set++) load(set, 1, 1, 4, 0, -1, -1, 1);
    check_tag(CN, 1, 1, 4, 0);
    check_tag(VN, 1, 1, 4, 0);
    check_ports(1, 0, 1, 0, entries_max, 1);
    source.gaps = 1;
    for (int set = 0; set < 2; set++) load(set, 0, 2, 8, 3, -1, -1, 1);
    check_tag(CN, 0, 2, 8, 3);
    check_tag(VN, 0, 2, 8, 3);
    check_ports(2, 3, 2, 3, entries_max, 1);
    source.done_with_last = 0;
    source.gaps = 0;
    sel_bank = 2'b00;
    for (int set = 0; set < 2; set++) load(set, 1, 0, 11, 2, -1, -1, 1);
    check_tag(CN, 1, 0, 11, 2);
    check_tag(VN, 1, 0, 11, 2);
    check_ports(0, 2, 0, 2, 2 * MSG_N * MSG_N, 0);
    loads_expected += 6;

    // cancels and busy slots from the cycle of the store's done to just after
    // the load's end, in both sets and with the done apart from the last word
    // and with it
    sel_bank = 2'b00;
    for (int with_last = 0; with_last < 2; with_last++) begin
      source.done_with_last = with_last[0];
      for (int set = 0; set < 2; set++) begin
        for (int offset = 0; offset < 4; offset++) begin
          bit counted;
          load_end_race(set, 1, 2, 13, 1, offset, 1, counted);
          loads_expected += counted;
          if (offset == 3 && !counted) fail("a cancel after s_load_done stopped the load");
          load_end_race(set, 1, 2, 13, 1, offset, 0, counted);
          loads_expected += counted;
        end
      end
    end
    source.done_with_last = 0;
    load_phase_image(1, 2, 14, 1);
    loads_expected += 2;
    sel_bank = 2'b11;
    step();
    check_ports(2, 1, 2, 1, 2 * MSG_N * MSG_N, 0);

    if (done_pulses != load_pulses) fail("load_done and load_pulse counts differ");
    if (done_pulses != loads_expected)
      fail($sformatf("%0d load_done pulses, expected %0d", done_pulses, loads_expected));
    $display("%0d port reads checked, %0d set loads done, %0d errors", checks, done_pulses, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
