// kl_profile_tbl: good, refused, failed and aborted loads, list ports and
// set broadcasts, against images built here
`timescale 1ns / 1ps
`include "kl_defs.vh"

module tb;
  parameter int GF_M_MAX = 4;
  parameter integer LANES = 16;
  parameter integer EDGES = 6144;
  parameter integer MSG_W = 5;
  parameter integer LOADS = 12;

  `include "kl_params.vh"
  `include "kl_profile_gen.svh"

  localparam integer IMAGE_BEATS = PROF_BEATS;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  reg                                 job_valid = 1'b0;
  wire                                job_ready;
  reg  [               `KL_TAG_W-1:0] job_tag = '0;
  reg  [              `KL_RING_W-1:0] job_ring = '0;
  reg  [              `KL_SLOT_W-1:0] job_slot = '0;
  reg  [              `KL_ADDR_W-1:0] job_src = '0;
  wire                                done_valid;
  reg                                 done_ready = 1'b0;
  wire [               `KL_TAG_W-1:0] done_tag;
  wire [            `KL_STATUS_W-1:0] done_status;
  reg  [               `KL_RINGS-1:0] abort_ring = '0;
  wire                                m_prof_rreq_valid;
  reg                                 m_prof_rreq_ready = 1'b0;
  wire [              `KL_ADDR_W-1:0] m_prof_rreq_addr;
  wire [               `KL_LEN_W-1:0] m_prof_rreq_beats;
  reg                                 m_prof_rdata_valid = 1'b0;
  wire                                m_prof_rdata_ready;
  reg  [              `KL_AXI_DW-1:0] m_prof_rdata = '0;
  reg                                 m_prof_rdata_last = 1'b0;
  reg                                 m_prof_rdata_err = 1'b0;
  wire [               `KL_SLOTS-1:0] prof_valid;
  wire [               `KL_SLOTS-1:0] prof_busy;
  wire [     `KL_SLOTS*`KL_GEN_W-1:0] prof_gen;
  wire [    `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m;
  wire [       `KL_SLOTS*`KL_Z_W-1:0] prof_z;
  wire [      `KL_SLOTS*`KL_MB_W-1:0] prof_mb;
  wire [      `KL_SLOTS*`KL_NB_W-1:0] prof_nb;
  wire [    `KL_SLOTS*`KL_CIRC_W-1:0] prof_ncirc;
  wire [`KL_SLOTS*`KL_CRC_TYPE_W-1:0] prof_crc;
  wire [    `KL_SLOTS*`KL_NB_MAX-1:0] prof_punct;
  wire [      `KL_SLOTS*`KL_CH_W-1:0] prof_erase_idx;
  wire [      `KL_SLOTS*`KL_CH_W-1:0] prof_zero_idx;
  wire [  `KL_SLOTS*`KL_PHASES*8-1:0] prof_phase_start;
  wire [               `KL_SLOTS-1:0] prof_layered;
  reg  [              `KL_SLOT_W-1:0] list_a_slot = '0;
  reg  [              `KL_CIRC_W-1:0] list_a_index = '0;
  wire [         `KL_ROW_ENTRY_W-1:0] list_a_row_entry;
  wire [         `KL_COL_ENTRY_W-1:0] list_a_col_entry;
  reg  [              `KL_SLOT_W-1:0] list_b_slot = '0;
  reg  [              `KL_CIRC_W-1:0] list_b_index = '0;
  wire [         `KL_ROW_ENTRY_W-1:0] list_b_row_entry;
  reg                                 tl_req_valid = 1'b0;
  wire                                tl_req_ready;
  reg  [              `KL_SLOT_W-1:0] tl_req_slot = '0;
  reg  [             `KL_PHASE_W-1:0] tl_req_phase = '0;
  reg                                 tl_req_set = 1'b0;
  reg                                 tl_cancel = 1'b0;
  wire                                tl_word_valid;
  wire [            `KL_PH_IDX_W-1:0] tl_word_index;
  wire [              `KL_TBL_DW-1:0] tl_word_data;
  wire                                tl_done;
  reg                                 ft_req_valid = 1'b0;
  wire                                ft_req_ready;
  reg  [              `KL_SLOT_W-1:0] ft_req_slot = '0;
  wire                                ft_word_valid;
  wire [            `KL_FE_IDX_W-1:0] ft_word_index;
  wire [              `KL_TBL_DW-1:0] ft_word_data;
  wire                                ft_done;
  wire                                busy;

  kl_profile_tbl #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W),
      .GF_M_MAX(GF_M_MAX)
  ) dut (
      .clk               (clk),
      .test_en           (1'b0),
      .rst_n             (rst_n),
      .s_job_valid       (job_valid),
      .s_job_ready       (job_ready),
      .s_job_tag         (job_tag),
      .s_job_ring        (job_ring),
      .s_job_slot        (job_slot),
      .s_job_src         (job_src),
      .m_done_valid      (done_valid),
      .m_done_ready      (done_ready),
      .m_done_tag        (done_tag),
      .m_done_status     (done_status),
      .abort_ring        (abort_ring),
      .m_prof_rreq_valid (m_prof_rreq_valid),
      .m_prof_rreq_ready (m_prof_rreq_ready),
      .m_prof_rreq_addr  (m_prof_rreq_addr),
      .m_prof_rreq_beats (m_prof_rreq_beats),
      .m_prof_rdata_valid(m_prof_rdata_valid),
      .m_prof_rdata_ready(m_prof_rdata_ready),
      .m_prof_rdata      (m_prof_rdata),
      .m_prof_rdata_last (m_prof_rdata_last),
      .m_prof_rdata_err  (m_prof_rdata_err),
      .prof_valid        (prof_valid),
      .prof_busy         (prof_busy),
      .prof_gen          (prof_gen),
      .prof_gf_m         (prof_gf_m),
      .prof_z            (prof_z),
      .prof_mb           (prof_mb),
      .prof_nb           (prof_nb),
      .prof_ncirc        (prof_ncirc),
      .prof_crc          (prof_crc),
      .prof_punct        (prof_punct),
      .prof_erase_idx    (prof_erase_idx),
      .prof_zero_idx     (prof_zero_idx),
      .prof_phase_start  (prof_phase_start),
      .prof_layered      (prof_layered),
      .list_a_slot       (list_a_slot),
      .list_a_index      (list_a_index),
      .list_a_row_entry  (list_a_row_entry),
      .list_a_col_entry  (list_a_col_entry),
      .list_b_slot       (list_b_slot),
      .list_b_index      (list_b_index),
      .list_b_row_entry  (list_b_row_entry),
      .s_tl_req_valid    (tl_req_valid),
      .s_tl_req_ready    (tl_req_ready),
      .s_tl_req_slot     (tl_req_slot),
      .s_tl_req_phase    (tl_req_phase),
      .s_tl_req_set      (tl_req_set),
      .s_tl_cancel       (tl_cancel),
      .s_tl_word_valid   (tl_word_valid),
      .s_tl_word_index   (tl_word_index),
      .s_tl_word_data    (tl_word_data),
      .s_tl_done         (tl_done),
      .s_ft_req_valid    (ft_req_valid),
      .s_ft_req_ready    (ft_req_ready),
      .s_ft_req_slot     (ft_req_slot),
      .s_ft_word_valid   (ft_word_valid),
      .s_ft_word_index   (ft_word_index),
      .s_ft_word_data    (ft_word_data),
      .s_ft_done         (ft_done),
      .busy              (busy)
  );

  int errors = 0;
  int checks = 0;

  task automatic expect_value(input string what, input longint got, input longint expected);
    checks++;
    if (got != expected) begin
      errors++;
      if (errors < 20) $error("%s: got %0d, expected %0d", what, got, expected);
    end
  endtask

  initial begin
    #4000000;
    $fatal(1, "watchdog: test did not finish");
  end

  // ---------------------------------------------------------------------------
  // Memory model with the DMA's limits: up to four requests queued, cut into
  // bursts of at most 16 beats, at most eight bursts outstanding and one
  // issued a cycle. A burst's beats may start read_latency cycles after its
  // issue, and the bursts are served in order.

  localparam int REQUESTS_MAX = 4;
  localparam int BURSTS_MAX = 8;

  bit [127:0] image[IMAGE_BEATS];
  int error_beat = -1;
  int stall_percent = 0;
  int read_latency = 2;
  int sent = 0;
  int asked = 0;
  int requests = 0;
  int beats_held = 0;
  longint model_cycle = 0;
  int requests_open = 0;
  int burst_offset[$];
  int burst_beats[$];
  bit burst_last[$];
  longint burst_start[$];
  int bursts_issued = 0;
  int beat_in_burst = 0;

  always @(posedge clk) begin
    model_cycle++;
    if (!rst_n) begin
      m_prof_rreq_ready  <= 1'b0;
      m_prof_rdata_valid <= 1'b0;
      burst_offset.delete();
      burst_beats.delete();
      burst_last.delete();
      burst_start.delete();
      requests_open = 0;
      bursts_issued = 0;
      beat_in_burst = 0;
    end else begin
      if (m_prof_rdata_valid && !m_prof_rdata_ready) beats_held++;
      if (m_prof_rreq_valid && m_prof_rreq_ready) begin
        expect_value("request address", m_prof_rreq_addr, job_src + 16 * asked);
        expect_value("request inside the image", asked + m_prof_rreq_beats <= IMAGE_BEATS, 1);
        expect_value("request not empty", m_prof_rreq_beats != 0, 1);
        for (int first = 0; first < m_prof_rreq_beats; first += 16) begin
          burst_offset.push_back(asked + first);
          burst_beats.push_back((m_prof_rreq_beats - first < 16) ? m_prof_rreq_beats - first : 16);
          burst_last.push_back(first + 16 >= m_prof_rreq_beats);
          burst_start.push_back(0);
        end
        asked += m_prof_rreq_beats;
        requests++;
        requests_open++;
      end
      if (m_prof_rdata_valid && m_prof_rdata_ready) begin
        sent++;
        beat_in_burst++;
        if (beat_in_burst == burst_beats[0]) begin
          if (burst_last[0]) requests_open--;
          void'(burst_offset.pop_front());
          void'(burst_beats.pop_front());
          void'(burst_last.pop_front());
          void'(burst_start.pop_front());
          bursts_issued--;
          beat_in_burst = 0;
        end
      end
      if (bursts_issued < burst_beats.size() && bursts_issued < BURSTS_MAX) begin
        burst_start[bursts_issued] = model_cycle + read_latency;
        bursts_issued++;
      end
      m_prof_rreq_ready <= (requests_open < REQUESTS_MAX) &&
          ($urandom_range(0, 99) >= stall_percent);
      if (!m_prof_rdata_valid || m_prof_rdata_ready) begin
        if (bursts_issued != 0 && model_cycle >= burst_start[0] &&
            $urandom_range(0, 99) >= stall_percent) begin
          automatic int beat = burst_offset[0] + beat_in_burst;
          m_prof_rdata_valid <= 1'b1;
          m_prof_rdata <= image[beat];
          m_prof_rdata_last <= burst_last[0] && (beat_in_burst == burst_beats[0] - 1);
          m_prof_rdata_err <= (beat == error_beat);
        end else begin
          m_prof_rdata_valid <= 1'b0;
          m_prof_rdata <= {$urandom, $urandom, $urandom, $urandom};
          m_prof_rdata_last <= $urandom_range(0, 1);
          m_prof_rdata_err <= $urandom_range(0, 1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot model

  bit model_valid[4];
  int model_gen[4];
  kl_profile model_profile[4];
  bit [255:0] model_phase[4][4][PH_WORDS];
  bit [255:0] model_fe[4][FE_WORDS];
  bit [255:0] next_phase[4][PH_WORDS];
  bit [255:0] next_fe[FE_WORDS];

  localparam int HDR = `KL_PROF_HDR_BEATS;

  // A load refused in its header reads the header and at most the 64 words
  // of two beats that the loader may have asked for ahead.
  localparam int REFUSED_BEATS_MAX = HDR + 2 * 64;

  function automatic void build_image(kl_profile profile);
    for (int b = 0; b < HDR; b++) begin
      for (int k = 0; k < 16; k++) image[b][8*k+:8] = profile.header[16*b+k];
    end
    for (int p = 0; p < 4; p++) begin
      for (int w = 0; w < PH_WORDS; w++) begin
        next_phase[p][w] = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        image[HDR+2*(p*PH_WORDS+w)] = next_phase[p][w][127:0];
        image[HDR+1+2*(p*PH_WORDS+w)] = next_phase[p][w][255:128];
      end
    end
    for (int w = 0; w < FE_WORDS; w++) begin
      next_fe[w] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      image[HDR+2*(4*PH_WORDS+w)] = next_fe[w][127:0];
      image[HDR+1+2*(4*PH_WORDS+w)] = next_fe[w][255:128];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Broadcast monitors

  bit [255:0] tl_seen[$];
  int tl_index_seen[$];
  int tl_done_count = 0;
  bit [255:0] ft_seen[$];
  int ft_index_seen[$];
  int ft_done_count = 0;

  longint cycle = 0;
  longint tl_word_cycle = 0;
  longint tl_done_cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (tl_word_valid) begin
      tl_seen.push_back(tl_word_data);
      tl_index_seen.push_back(tl_word_index);
      tl_word_cycle = cycle;
    end
    if (tl_done) begin
      tl_done_count++;
      tl_done_cycle = cycle;
    end
    if (ft_word_valid) begin
      ft_seen.push_back(ft_word_data);
      ft_index_seen.push_back(ft_word_index);
    end
    if (ft_done) ft_done_count++;
  end

  int broadcasts = 0;
  int loading_slot = -1;
  int tl_user = -1;
  int ft_user = -1;

  // One set of a phase image: the check-node set is words 0 to
  // TBL_CN_WORDS - 1 and the variable-node set the rest, each word with its
  // index in the phase image, and done in the cycle after the last word.
  int set_broadcasts[2] = '{0, 0};
  int loaded_wide[2] = '{0, 0};

  task automatic phase_broadcast(input int slot, input int phase, input int set);
    int dones = tl_done_count;
    int first = (set != 0) ? TBL_CN_WORDS : 0;
    int words = (set != 0) ? PH_WORDS - TBL_CN_WORDS : TBL_CN_WORDS;
    tl_user = slot;
    tl_seen.delete();
    tl_index_seen.delete();
    tl_req_valid <= 1'b1;
    tl_req_slot  <= slot;
    tl_req_phase <= phase;
    tl_req_set   <= set[0];
    do @(posedge clk); while (!tl_req_ready);
    tl_req_valid <= 1'b0;
    tl_req_set   <= $urandom_range(0, 1);
    while (tl_done_count == dones) @(posedge clk);
    expect_value("done a cycle after the last word", tl_done_cycle - tl_word_cycle, 1);
    expect_value("set words", tl_seen.size(), words);
    foreach (tl_seen[w]) begin
      if (w < words) begin
        expect_value("set word index", tl_index_seen[w], first + w);
        checks++;
        if (tl_seen[w] !== model_phase[slot][phase][first+w]) begin
          errors++;
          $error("slot %0d phase %0d set %0d word %0d differs", slot, phase, set, first + w);
        end
      end
    end
    broadcasts++;
    set_broadcasts[set]++;
    tl_user = -1;
  endtask

  task automatic frontend_broadcast(input int slot);
    int dones = ft_done_count;
    ft_user = slot;
    ft_seen.delete();
    ft_index_seen.delete();
    ft_req_valid <= 1'b1;
    ft_req_slot  <= slot;
    do @(posedge clk); while (!ft_req_ready);
    ft_req_valid <= 1'b0;
    while (ft_done_count == dones) @(posedge clk);
    expect_value("frontend words", ft_seen.size(), FE_WORDS);
    foreach (ft_seen[w]) begin
      if (w < FE_WORDS) begin
        expect_value("frontend word index", ft_index_seen[w], w);
        checks++;
        if (ft_seen[w] !== model_fe[slot][w]) begin
          errors++;
          $error("slot %0d frontend word %0d differs", slot, w);
        end
      end
    end
    broadcasts++;
    ft_user = -1;
  endtask

  // A phase broadcast cut short: no done, and the next one is whole
  task automatic cancelled_broadcast(input int slot);
    int dones = tl_done_count;
    tl_user = slot;
    tl_req_valid <= 1'b1;
    tl_req_slot  <= slot;
    tl_req_phase <= 2'd1;
    tl_req_set   <= $urandom_range(0, 1);
    do @(posedge clk); while (!tl_req_ready);
    tl_req_valid <= 1'b0;
    repeat ($urandom_range(1, TBL_CN_WORDS)) @(posedge clk);
    tl_cancel <= 1'b1;
    @(posedge clk);
    tl_cancel <= 1'b0;
    @(posedge clk);
    tl_seen.delete();
    repeat (PH_WORDS + 10) @(posedge clk);
    expect_value("words after cancel", tl_seen.size(), 0);
    expect_value("done after cancel", tl_done_count, dones);
    tl_user = -1;
  endtask

  // A phase broadcast that a load of its own slot overtakes, cut short
  // cancel_after cycles after its start, or whole when cancel_after is
  // negative. Its words are not checked, because the lane tables drop the
  // words of a slot that turned busy.
  task automatic overtaken_broadcast(input int slot, input int cancel_after);
    int dones = tl_done_count;
    tl_req_valid <= 1'b1;
    tl_req_slot  <= slot;
    tl_req_phase <= $urandom_range(0, 3);
    tl_req_set   <= $urandom_range(0, 1);
    do @(posedge clk); while (!tl_req_ready);
    tl_req_valid <= 1'b0;
    if (cancel_after >= 0) begin
      repeat (cancel_after) @(posedge clk);
      tl_cancel <= 1'b1;
      @(posedge clk);
      tl_cancel <= 1'b0;
    end else begin
      while (tl_done_count == dones) @(posedge clk);
    end
  endtask

  // broadcasts from valid slots other than the one loading
  bit background_on = 0;

  initial begin
    forever begin
      @(posedge clk);
      if (background_on) begin
        automatic int slot = $urandom_range(0, 3);
        if (model_valid[slot] && slot != loading_slot && !prof_busy[slot]) begin
          if ($urandom_range(0, 1))
            phase_broadcast(slot, $urandom_range(0, 3), $urandom_range(0, 1));
          else frontend_broadcast(slot);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loads

  int abort_beat = -1;
  bit abort_at_done = 0;
  int reset_beat = -1;
  bit after_reset = 0;
  int resets = 0;
  int error_beat_list[4] = '{0, 5, 300, IMAGE_BEATS - 1};
  int abort_beat_list[3] = '{2, 200, IMAGE_BEATS - 3};
  int reset_beat_list[2] = '{7, 400};
  int latency_list[4] = '{2, 24, 64, 128};

  longint load_cycles = 0;

  // set by the caller for an image refused on a header rule
  bit header_refusal = 0;
  int refused_asked_most[2] = '{0, 0};

  task automatic run_load(input int slot, input kl_profile profile, input int expected_status);
    int old_gen = model_gen[slot];
    int tag = $urandom_range(0, 3);
    int ring = $urandom_range(0, 3);
    longint start_cycle;
    loading_slot = slot;
    while (tl_user == slot || ft_user == slot) @(posedge clk);
    build_image(profile);
    sent = 0;
    asked = 0;
    beats_held = 0;

    job_valid <= 1'b1;
    job_tag   <= tag;
    job_ring  <= ring;
    job_slot  <= slot;
    job_src   <= {$urandom_range(0, 'hFFFF), 4'h0};
    begin
      int waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!job_ready);
      if (after_reset) expect_value("load taken in the first cycle after reset", waited, 1);
      after_reset = 0;
    end
    job_valid <= 1'b0;
    model_valid[slot] = 0;
    start_cycle = model_cycle;

    while (!done_valid) begin
      @(posedge clk);
      if (abort_beat >= 0 && sent >= abort_beat) abort_ring[ring] <= 1'b1;

      // a reset in mid-load clears every slot, and the caller's next job
      // arrives in the first cycle after it
      if (reset_beat >= 0 && sent >= reset_beat) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        expect_value("valid in reset", prof_valid, 0);
        expect_value("busy in reset", prof_busy, 0);
        expect_value("no read data taken in reset", m_prof_rdata_ready, 0);
        for (int s = 0; s < 4; s++) begin
          model_valid[s] = 0;
          model_gen[s]   = 0;
        end
        loading_slot = -1;
        after_reset  = 1;
        resets++;
        rst_n <= 1'b1;
        return;
      end
    end
    load_cycles = model_cycle - start_cycle;
    expect_value("image beats held by the unit", beats_held, 0);
    if (expected_status == `KL_ST_OK) expect_value("image beats asked for", asked, IMAGE_BEATS);
    if (expected_status == `KL_ST_PROFILE_REFUSED) begin
      int limit = header_refusal ? REFUSED_BEATS_MAX : IMAGE_BEATS;
      expect_value("refused image: header asked for", asked >= HDR, 1);
      checks++;
      if (asked > limit) begin
        errors++;
        $error("refused image: %0d beats asked for, at most %0d allowed", asked, limit);
      end
      if (asked > refused_asked_most[header_refusal]) refused_asked_most[header_refusal] = asked;
    end
    // an error or abort in the header stops the reads well before the tables
    if ((error_beat >= 0 && error_beat < HDR) || (abort_beat >= 0 && abort_beat < HDR))
      expect_value("reads stopped early", asked < IMAGE_BEATS, 1);
    if (abort_at_done) abort_ring[ring] <= 1'b1;
    repeat ($urandom_range(0, 3)) @(posedge clk);
    expect_value("busy while done waits", prof_busy[slot], 1);
    expect_value("valid while done waits", prof_valid[slot], 0);
    done_ready <= 1'b1;
    @(posedge clk);
    done_ready <= 1'b0;
    abort_ring <= '0;
    expect_value("done tag", done_tag, tag);
    expect_value("done status", done_status, expected_status);
    @(posedge clk);
    expect_value("image beats still due after the completion", asked - sent, 0);

    // a completion that waited through an abort is rewritten as ABORTED by
    // the job queue, so the slot must not become valid
    if (expected_status == `KL_ST_OK && !abort_at_done) begin
      model_valid[slot] = 1;
      model_gen[slot] = (old_gen + 1) % 16;
      model_profile[slot] = profile;
      model_phase[slot] = next_phase;
      model_fe[slot] = next_fe;
    end
    expect_value("slot valid", prof_valid[slot], model_valid[slot]);
    expect_value("slot busy", prof_busy[slot], 0);
    expect_value("generation", prof_gen[4*slot+:4], model_gen[slot]);
    loading_slot = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Records and list ports

  int layered_seen[2] = '{0, 0};

  // row-order entries checked, by column degree and by which of a and b come
  // earlier in the row-order list (bit 0 a, bit 1 b)
  int links_seen[2][4];

  task automatic check_records(input int slot);
    kl_profile p = model_profile[slot];
    expect_value("gf m", prof_gf_m[3*slot+:3], p.m);
    if (p.m >= 5) loaded_wide[p.m-5]++;
    expect_value("z", prof_z[8*slot+:8], p.z);
    expect_value("mb", prof_mb[4*slot+:4], p.mb);
    expect_value("nb", prof_nb[5*slot+:5], p.nb);
    expect_value("circulants", prof_ncirc[6*slot+:6], p.c);
    expect_value("crc", prof_crc[2*slot+:2], p.crc);
    expect_value("puncture", prof_punct[16*slot+:16], p.punct);
    expect_value("erasure", prof_erase_idx[6*slot+:6], p.erase_index);
    expect_value("known zero", prof_zero_idx[6*slot+:6], p.zero_index);
    for (int ph = 0; ph < 4; ph++) begin
      expect_value("phase start", prof_phase_start[32*slot+8*ph+:8], p.phase_start[ph]);
    end
    expect_value("layered", prof_layered[slot], p.schedule);
    layered_seen[p.schedule]++;
  endtask

  task automatic check_lists(input int slot);
    kl_profile p = model_profile[slot];
    for (int i = 0; i < p.c; i++) begin
      int other = $urandom_range(0, 3);
      int other_index = $urandom_range(0, 47);
      list_a_slot  <= slot;
      list_a_index <= i;
      list_b_slot  <= other;
      list_b_index <= other_index;
      @(posedge clk);
      expect_value("row entry A", list_a_row_entry, p.row_entry(i));
      begin
        int others[$];
        int earlier = 0;
        p.others_of(i, others);
        foreach (others[k]) if (others[k] < i) earlier |= 1 << k;
        links_seen[others.size()-1][earlier]++;
      end
      expect_value("col entry A", list_a_col_entry, p.col_entry(i));
      if (model_valid[other] && other_index < model_profile[other].c) begin
        expect_value("row entry B", list_b_row_entry, model_profile[other].row_entry(other_index));
      end
    end
  endtask

  task automatic check_slot(input int slot);
    check_records(slot);
    check_lists(slot);
    for (int ph = 0; ph < 4; ph++) begin
      phase_broadcast(slot, ph, 0);
      phase_broadcast(slot, ph, 1);
    end
    frontend_broadcast(slot);
  endtask

  // ---------------------------------------------------------------------------
  // Refused images, one per rule

  localparam integer RULES = 52;

  // rules decided on the header beats: scalars, row-order entry ranges and
  // the layout and schedule bytes
  function automatic bit header_rule(input int rule);
    return (rule <= 25) || (rule >= 40 && rule <= 46) || (rule >= 49 && rule <= 51);
  endfunction

  function automatic string refused_image(input int rule, inout kl_profile p);
    int z = (LANES > 16) ? LANES : 16;
    p.make_base(z);
    case (rule)
      0: begin
        p.header[0] = 8'h4C;
        return "magic";
      end
      1: begin
        p.header[1] = 8'd1;
        return "version 1";
      end
      2: begin
        p.header[2] = 8'd1;
        return "m below 2";
      end
      3: begin
        p.header[2] = GF_M_MAX + 1;
        return "m above GF_M_MAX";
      end
      4: begin
        p.header[3] = 8'd40;
        return "Z not a multiple of 16";
      end
      5: begin
        p.header[3] = 8'd144;
        return "Z above 128";
      end
      6: begin
        if (LANES <= 16) return "";
        p.header[3] = LANES + 16;
        return "Z not a multiple of LANES";
      end
      7: begin
        p.header[4] = 8'd1;
        return "Mb below 2";
      end
      8: begin
        p.header[4] = 8'd9;
        return "Mb above 8";
      end
      9: begin
        p.header[5] = 8'd2;
        return "Nb not above Mb";
      end
      10: begin
        p.header[5] = 8'd17;
        return "Nb above 16";
      end
      11: begin
        p.header[6] = 8'd0;
        return "no circulants";
      end
      12: begin
        p.header[6] = 8'd49;
        return "more than 48 circulants";
      end
      13: begin
        if (EDGES >= 3072) return "";
        p.make_base(128, 10);
        return "C Z above EDGES";
      end
      14: begin
        p.header[7] = 8'd3;
        return "CRC type";
      end
      15: begin
        p.header[8] = 8'd2;
        return "phase 0 start";
      end
      16: begin
        p.header[10] = 8'd1;
        return "phase starts decrease";
      end
      17: begin
        p.header[12] = 8'd64;
        return "erasure index";
      end
      18: begin
        p.header[13] = 8'd64;
        return "known-zero index";
      end
      19: begin
        p.header[14] = 8'h40;
        return "puncture bit at Nb";
      end
      20: begin
        p.header[15] = 8'h80;
        return "puncture bit 15";
      end
      21: begin
        p.header[16+4*6] = 8'd2;
        return "entry row";
      end
      22: begin
        p.header[17] = 8'd6;
        return "entry column";
      end
      23: begin
        p.header[18] = z;
        return "entry shift";
      end
      24: begin
        p.header[19] = 8'd0;
        return "label 0";
      end
      25: begin
        p.header[19] = 8'd4;
        return "label above the field";
      end
      26: begin
        p.insert_entry(1, 0, 0, 5, 1);
        p.make_col_order(0);
        p.build_header();
        return "duplicate row and column";
      end
      27: begin
        p.insert_entry(p.c, 0, 0, 0, 1);
        p.remove_entry(0);
        p.make_col_order(0);
        p.build_header();
        return "row not contiguous";
      end
      28: begin
        p.make_base(z, 1);
        return "row degree 3";
      end
      29: begin
        p.make_base(z, 11);
        return "row degree 13";
      end
      30: begin
        p.header[208] = p.c;
        return "column order index";
      end
      31: begin
        p.header[209] = p.header[208];
        return "column order repeat";
      end
      32: begin
        p.header[209] = p.order[2];
        p.header[210] = p.order[1];
        return "column not contiguous";
      end
      33: begin
        p.remove_entry(6);
        p.make_col_order(0);
        p.build_header();
        return "information column degree 1";
      end
      34: begin
        p.remove_entry(9);
        p.remove_entry(3);
        p.make_col_order(0);
        p.build_header();
        return "empty column";
      end
      35: begin
        p.header[18+4*4] = 8'd1;
        return "parity shift";
      end
      36: begin
        // a valid Mb = 3 code, loaded before the refusals
        p.make_cells(z, 3, 7, '{0, 2, 3, 4, 6, 16, 17, 19, 20, 21, 33, 34, 37, 38});
        p.label[8] = 2;
        p.build_header();
        return "";
      end
      37: begin
        // parity column 4 on rows 0 and 2 instead of 0 and 1
        p.make_cells(z, 3, 7, '{0, 2, 3, 4, 6, 16, 17, 19, 21, 33, 34, 36, 37, 38});
        p.label[11] = 2;
        p.build_header();
        return "parity rows";
      end
      38: begin
        p.header[19+4*10] = 8'd1;
        return "label ratio 1";
      end
      40: begin
        p.header[1] = 8'd4;
        return "version 4";
      end
      41: begin
        p.header[256] = MSG_W - 1;
        return "message width below MSG_W";
      end
      42: begin
        p.header[256] = MSG_W + 1;
        return "message width above MSG_W";
      end
      43: begin
        p.header[257] = (GF_M_MAX == 4) ? 6 : 4;
        return "field limit";
      end
      44: begin
        p.header[2] = 8'd7;
        return "m 7";
      end
      45: begin
        if (GF_M_MAX < 5) return "";
        p.make_base_field(z, 5, 3, 7, 1, gen_gf_mul(5, 3, 7) ^ 1);
        p.header[19+4*2] = 8'd32;
        return "label 32 at m = 5";
      end
      46: begin
        if (GF_M_MAX < 6) return "";
        p.make_base_field(z, 6, 3, 7, 1, gen_gf_mul(6, 3, 7) ^ 1);
        p.header[19+4*7] = 8'd64;
        return "label 64 at m = 6";
      end
      47: begin
        if (GF_M_MAX < 5) return "";
        p.make_base_field(z, 5, 29, 17, 1, gen_gf_mul(5, 29, 17));
        return "label ratio 1 at m = 5";
      end
      48: begin
        if (GF_M_MAX < 6) return "";
        p.make_base_field(z, 6, 45, 58, 3, gen_gf_mul(6, gen_gf_mul(6, 45, 58), gen_gf_inv(6, 3)));
        return "label ratio 1 at m = 6";
      end
      49: begin
        if (GF_M_MAX < 5) return "";
        p.make_base_field(z, 5, 3, 7, 1, gen_gf_mul(5, 3, 7) ^ 1);
        p.header[19+4*3] = 8'd40;
        return "label 40 at m = 5";
      end
      50: begin
        p.header[1] = 8'd3;
        p.header[258] = 8'd2;
        return "schedule 2";
      end
      51: begin
        p.header[1] = 8'd3;
        p.header[258] = 8'd255;
        return "schedule 255";
      end
      default: begin
        p.make_cells(z, 3, 7, '{0, 2, 3, 4, 6, 16, 17, 19, 20, 21, 33, 34, 37, 38});
        p.label[3]  = 2;
        p.label[8]  = 3;
        p.label[9]  = 3;
        p.label[12] = 2;
        p.build_header();
        return "label ratio 1 over three rows";
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence

  initial begin
    kl_profile profile;
    int slot;
    kl_profile::msg_w = MSG_W;
    kl_profile::field_limit = GF_M_MAX;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    expect_value("valid after reset", prof_valid, 0);

    // the phase store is 16 slots of PH_SLOT_WORDS words on 256 x 256 macros
    expect_value("phase store depth", $size(dut.u_phase_store.addr), $clog2(16 * PH_SLOT_WORDS));
    expect_value("phase store macro shape", dut.u_phase_store.SHAPE, 0);
    expect_value("phase store macro rows", dut.u_phase_store.g_macros.ROWS,
                 (16 * PH_SLOT_WORDS + 255) / 256);
    expect_value("busy after reset", prof_busy, 0);

    // Load time with no broadcast, from the memory's own latency to about a
    // round trip through a large interconnect. Up to 24 cycles the load must
    // stay within 5% of one beat a cycle.
    foreach (latency_list[k]) begin
      read_latency = latency_list[k];
      profile = new();
      if (GF_M_MAX >= 6)
        profile.make_base_field((LANES > 16) ? LANES : 16, 6, 63, 33, 1,
                                gen_gf_mul(6, 63, 33) ^ 4);
      else profile.make_base((LANES > 16) ? LANES : 16);
      run_load(0, profile, `KL_ST_OK);
      $display("load time: GF(%0d) image of %0d beats in %0d cycles at read latency %0d",
               1 << profile.m, IMAGE_BEATS, load_cycles, read_latency);
      if (read_latency <= 24) begin
        expect_value("load time near one beat a cycle",
                     load_cycles <= (IMAGE_BEATS + read_latency) * 105 / 100 + 40, 1);
      end
    end
    read_latency = 2;
    check_slot(0);

    // the base code and its Mb = 3 form load
    profile = new();
    profile.make_base((LANES > 16) ? LANES : 16);
    run_load(0, profile, `KL_ST_OK);
    check_slot(0);
    profile = new();
    void'(refused_image(36, profile));
    run_load(1, profile, `KL_ST_OK);
    check_slot(1);

    // A load that starts with back-to-back variable-node set broadcasts of
    // another slot: its requests wait for buffer room, and no image beat waits
    // for the unit.
    profile = new();
    profile.make_random(LANES, EDGES);
    fork
      begin
        for (int ph = 0; ph < 4; ph++) phase_broadcast(0, ph, 1);
      end
      begin
        repeat (2) @(posedge clk);
        run_load(2, profile, `KL_ST_OK);
      end
    join
    $display("load time: %0d cycles with set broadcasts of another slot", load_cycles);
    check_slot(2);

    // entries past C are ignored
    profile = new();
    profile.make_base((LANES > 16) ? LANES : 16);
    for (int i = profile.c; i < 48; i++) begin
      profile.header[16+4*i] = 8'hFF;
      profile.header[19+4*i] = 8'h00;
      profile.header[208+i]  = 8'hEE;
    end
    run_load(2, profile, `KL_ST_OK);
    check_slot(2);

    // GF(32) and GF(64) codes, with labels up to 2^m - 1 and a label ratio
    // just off 1
    if (GF_M_MAX >= 5) begin
      profile = new();
      profile.make_base_field((LANES > 16) ? LANES : 16, 5, 31, 17, 1, gen_gf_mul(5, 31, 17) ^ 2);
      run_load(3, profile, `KL_ST_OK);
      check_slot(3);
      for (int n = 0; n < 3; n++) begin
        profile = new();
        profile.make_random(LANES, EDGES, 128, 0, 5);
        slot = $urandom_range(0, 3);
        run_load(slot, profile, `KL_ST_OK);
        check_slot(slot);
      end
    end
    if (GF_M_MAX >= 6) begin
      profile = new();
      profile.make_base_field((LANES > 16) ? LANES : 16, 6, 63, 33, 1, gen_gf_mul(6, 63, 33) ^ 4);
      run_load(3, profile, `KL_ST_OK);
      check_slot(3);
      for (int n = 0; n < 3; n++) begin
        profile = new();
        profile.make_random(LANES, EDGES, 128, 0, 6);
        slot = $urandom_range(0, 3);
        run_load(slot, profile, `KL_ST_OK);
        check_slot(slot);
      end
    end

    // random profiles with broadcasts of other slots running alongside
    background_on = 1;
    for (int n = 0; n < LOADS; n++) begin
      stall_percent = (n % 3 == 0) ? 0 : $urandom_range(5, 60);
      slot = $urandom_range(0, 3);
      profile = new();
      profile.make_random(LANES, EDGES);
      run_load(slot, profile, `KL_ST_OK);
      check_records(slot);
      check_lists(slot);
    end
    background_on = 0;
    while (tl_user >= 0 || ft_user >= 0) @(posedge clk);
    for (int s = 0; s < 4; s++) if (model_valid[s]) check_slot(s);
    stall_percent = 0;

    // a cancelled broadcast, then a whole one
    cancelled_broadcast(0);
    phase_broadcast(0, 1, 0);
    phase_broadcast(0, 1, 1);

    // A load that starts in the cycle a set broadcast of its slot starts, as
    // when the decoder control copies a set of the slot until it cancels the
    // copy. The broadcast is cut short up to five cycles later or runs whole,
    // and the slot then holds the new image.
    for (int cut = -1; cut < 5; cut++) begin
      profile = new();
      profile.make_random(LANES, EDGES);
      fork
        overtaken_broadcast(0, (cut < 0) ? -1 : 1 + cut);
        run_load(0, profile, `KL_ST_OK);
      join
      $display("load of a slot overtaking its own set broadcast, cut at %0d", cut);
      check_slot(0);
    end

    // Refused images, at each read latency and with stalls. The rules found
    // in the header must stop the reads within the bound, and the list rules
    // within the image.
    for (int rule = 0; rule < RULES; rule++) begin
      string name;
      profile = new();
      name = refused_image(rule, profile);
      if (name == "") continue;
      slot = $urandom_range(0, 3);
      read_latency = latency_list[rule%4];
      stall_percent = (rule % 3 == 0) ? 0 : $urandom_range(5, 60);
      header_refusal = header_rule(rule);
      run_load(slot, profile, `KL_ST_PROFILE_REFUSED);
      $display("refused: %s, %0d of %0d image beats asked for, read latency %0d", name, asked,
               IMAGE_BEATS, read_latency);
      header_refusal = 0;
      read_latency = 2;
      stall_percent = 0;
      profile = new();
      profile.make_random(LANES, EDGES);
      run_load(slot, profile, `KL_ST_OK);
    end
    background_on = 1;

    // read errors in the header and in the tables
    foreach (error_beat_list[k]) begin
      profile = new();
      profile.make_random(LANES, EDGES);
      error_beat = error_beat_list[k];
      slot = $urandom_range(0, 3);
      run_load(slot, profile, `KL_ST_DMA_READ_ERR);
      error_beat = -1;
    end

    // aborts in the header, in the tables and at the end
    foreach (abort_beat_list[k]) begin
      profile = new();
      profile.make_random(LANES, EDGES);
      abort_beat = abort_beat_list[k];
      slot = $urandom_range(0, 3);
      run_load(slot, profile, `KL_ST_ABORTED);
      abort_beat = -1;
    end
    // reset in the header and in the tables, each followed at once by a load
    background_on = 0;
    while (tl_user >= 0 || ft_user >= 0) @(posedge clk);
    foreach (reset_beat_list[k]) begin
      profile = new();
      profile.make_random(LANES, EDGES);
      reset_beat = reset_beat_list[k];
      run_load(1, profile, `KL_ST_OK);
      reset_beat = -1;
      profile = new();
      profile.make_random(LANES, EDGES);
      run_load(1, profile, `KL_ST_OK);
      check_slot(1);
    end
    background_on = 1;

    profile = new();
    profile.make_random(LANES, EDGES);
    abort_at_done = 1;
    run_load(2, profile, `KL_ST_OK);
    abort_at_done = 0;

    // a good load after all that
    profile = new();
    profile.make_random(LANES, EDGES);
    run_load(3, profile, `KL_ST_OK);
    background_on = 0;
    while (tl_user >= 0 || ft_user >= 0) @(posedge clk);
    check_slot(3);
    repeat (5) @(posedge clk);
    expect_value("idle at the end", busy, 0);

    $display("loads checked, %0d resets, %0d broadcasts, %0d checks, %0d errors", resets,
             broadcasts, checks, errors);
    $display("set broadcasts %0d check-node, %0d variable-node; GF(32) loads %0d, GF(64) loads %0d",
             set_broadcasts[0], set_broadcasts[1], loaded_wide[0], loaded_wide[1]);
    $display("slots checked: %0d flooding, %0d layered", layered_seen[0], layered_seen[1]);
    $display("entries of degree-2 columns with a later / earlier: %0d / %0d", links_seen[0][0],
             links_seen[0][1]);
    $display("entries of degree-3 columns with none, a, b, both earlier: %0d, %0d, %0d, %0d",
             links_seen[1][0], links_seen[1][1], links_seen[1][2], links_seen[1][3]);
    $display("beats asked for by a refused load: at most %0d for a header rule (bound %0d),",
             refused_asked_most[1], REFUSED_BEATS_MAX);
    $display("  %0d for a list rule, of %0d image beats", refused_asked_most[0], IMAGE_BEATS);
    expect_value("flooding slots checked", layered_seen[0] > 0, 1);
    expect_value("layered slots checked", layered_seen[1] > 0, 1);
    for (int degree = 0; degree < 2; degree++) begin
      for (int earlier = 0; earlier < (degree == 0 ? 2 : 4); earlier++) begin
        expect_value($sformatf("entries of degree %0d with earlier set %0d", degree + 2, earlier),
                     links_seen[degree][earlier] > 0, 1);
      end
    end
    expect_value("check-node set broadcasts seen", set_broadcasts[0] > 0, 1);
    expect_value("variable-node set broadcasts seen", set_broadcasts[1] > 0, 1);
    if (GF_M_MAX >= 5) expect_value("GF(32) loads checked", loaded_wide[0] > 0, 1);
    if (GF_M_MAX >= 6) expect_value("GF(64) loads checked", loaded_wide[1] > 0, 1);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
