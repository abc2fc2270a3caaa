`include "kl_defs.vh"

// Per-ring record stores and the completion record writer. A job whose
// outcome is known leaves its entry and waits in its ring's store, in the
// slot given by the low bits of its acceptance count. The writer takes, round
// robin over the rings, a ring whose next record in acceptance order is in the
// store and writes it, or drops it after a failed record write of the ring.
module kl_regs_jobq_record (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // record write client
    output wire                  m_cpl_wreq_valid,
    input  wire                  m_cpl_wreq_ready,
    output wire [`KL_ADDR_W-1:0] m_cpl_wreq_addr,
    output wire [ `KL_LEN_W-1:0] m_cpl_wreq_beats,
    output wire                  m_cpl_wdata_valid,
    input  wire                  m_cpl_wdata_ready,
    output wire [`KL_AXI_DW-1:0] m_cpl_wdata,
    output wire [`KL_AXI_SW-1:0] m_cpl_wstrb,
    input  wire                  m_cpl_wdone_valid,
    input  wire                  m_cpl_wdone_err,

    // acceptance
    input  wire                  accept,
    input  wire [`KL_RING_W-1:0] accept_ring,
    output wire [ `KL_TAG_W-1:0] accept_store_slot,

    // entries whose outcome is known, with their record fields
    input wire [             `KL_JOBS_MAX-1:0] entry_done,
    input wire [  `KL_JOBS_MAX*`KL_RING_W-1:0] entry_ring,
    input wire [   `KL_JOBS_MAX*`KL_TAG_W-1:0] entry_store_slot,
    input wire [             `KL_JOBS_MAX-1:0] entry_drop,
    input wire [          `KL_JOBS_MAX*32-1:0] entry_cookie,
    input wire [`KL_JOBS_MAX*`KL_OPCODE_W-1:0] entry_opcode,
    input wire [   `KL_JOBS_MAX*`KL_LEN_W-1:0] entry_index,
    input wire [`KL_JOBS_MAX*`KL_STATUS_W-1:0] entry_status,
    input wire [  `KL_JOBS_MAX*`KL_ITER_W-1:0] entry_iterations,
    input wire [`KL_JOBS_MAX*`KL_WEIGHT_W-1:0] entry_weight,
    input wire [   `KL_JOBS_MAX*`KL_CRC_W-1:0] entry_crc,
    input wire [             `KL_JOBS_MAX-1:0] entry_crc_checked,
    input wire [             `KL_JOBS_MAX-1:0] entry_crc_ok,

    // rings
    input  wire [           `KL_RINGS-1:0] ring_aborting,
    input  wire [`KL_RINGS*`KL_ADDR_W-1:0] ring_cpl_addr,
    output wire [         `KL_RINGS*3-1:0] ring_jobs,
    output wire                            in_flight,
    output reg  [           `KL_RINGS-1:0] ring_cpl_written,
    output reg  [           `KL_RINGS-1:0] ring_drop,
    output wire [                    31:0] drop_cookie,
    output wire                            write_fail,
    output wire [          `KL_RING_W-1:0] fail_ring
);

  localparam integer JOBS = `KL_JOBS_MAX;
  localparam integer RINGS = `KL_RINGS;
  localparam integer RECORDS = RINGS * JOBS;
  localparam integer AW = `KL_ADDR_W;
  localparam integer SLOT_W = `KL_TAG_W;
  localparam integer COUNT_W = 3;

  // stored record word
  localparam integer COOKIE_LSB = 0;
  localparam integer OPCODE_LSB = COOKIE_LSB + 32;
  localparam integer INDEX_LSB = OPCODE_LSB + `KL_OPCODE_W;
  localparam integer STATUS_LSB = INDEX_LSB + `KL_LEN_W;
  localparam integer ITER_LSB = STATUS_LSB + `KL_STATUS_W;
  localparam integer WEIGHT_LSB = ITER_LSB + `KL_ITER_W;
  localparam integer CRC_LSB = WEIGHT_LSB + `KL_WEIGHT_W;
  localparam integer CHECKED_BIT = CRC_LSB + `KL_CRC_W;
  localparam integer CRC_OK_BIT = CHECKED_BIT + 1;
  localparam integer WORD_W = CRC_OK_BIT + 1;

  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_BUILD = 3'd1;
  localparam [2:0] C_SEND = 3'd2;
  localparam [2:0] C_WAIT = 3'd3;
  localparam [2:0] C_DROP = 3'd4;

  genvar g;
  integer i;

  // Acceptance and record counts per ring. Their difference is the number of
  // jobs in flight, at most four, and the low bits of the acceptance count
  // name a job's slot in the store.
  wire [RINGS*COUNT_W-1:0] accepted;
  wire [RINGS*COUNT_W-1:0] recorded;

  reg [RECORDS-1:0] present_reg;
  reg [RECORDS-1:0] drop_reg;
  wire [RECORDS-1:0] store_write;
  wire [RECORDS-1:0] store_drop;
  wire [RECORDS*32-1:0] store_cookie;
  wire [RECORDS*`KL_OPCODE_W-1:0] store_opcode;
  wire [RECORDS*`KL_LEN_W-1:0] store_index;
  wire [RECORDS*`KL_STATUS_W-1:0] store_status;
  wire [RECORDS*`KL_ITER_W-1:0] store_iterations;
  wire [RECORDS*`KL_WEIGHT_W-1:0] store_weight;
  wire [RECORDS*`KL_CRC_W-1:0] store_crc;
  wire [RECORDS-1:0] store_crc_checked;
  wire [RECORDS-1:0] store_crc_ok;

  reg [2:0] cpl_state_reg;
  reg [`KL_RING_W-1:0] cpl_ring_reg;
  reg [SLOT_W-1:0] cpl_slot_reg;
  reg cpl_wreq_valid_reg;
  reg cpl_wdata_valid_reg;
  reg [AW-1:0] cpl_addr_reg;
  reg [`KL_AXI_DW-1:0] cpl_record_reg;

  wire [`KL_RING_W+SLOT_W-1:0] cpl_record = {cpl_ring_reg, cpl_slot_reg};
  wire cpl_wdone = (cpl_state_reg == C_WAIT) && m_cpl_wdone_valid;
  wire cpl_ok = cpl_wdone && !m_cpl_wdone_err;
  wire cpl_fail = cpl_wdone && m_cpl_wdone_err;
  wire cpl_dropped = (cpl_state_reg == C_DROP);
  wire cpl_free = cpl_ok || cpl_fail || cpl_dropped;

  // record word of each entry
  wire [JOBS*WORD_W-1:0] entry_words;
  generate
    for (g = 0; g < JOBS; g = g + 1) begin : g_entry_word
      assign entry_words[g*WORD_W+:WORD_W] = {
        entry_crc_ok[g],
        entry_crc_checked[g],
        entry_crc[g*`KL_CRC_W+:`KL_CRC_W],
        entry_weight[g*`KL_WEIGHT_W+:`KL_WEIGHT_W],
        entry_iterations[g*`KL_ITER_W+:`KL_ITER_W],
        entry_status[g*`KL_STATUS_W+:`KL_STATUS_W],
        entry_index[g*`KL_LEN_W+:`KL_LEN_W],
        entry_opcode[g*`KL_OPCODE_W+:`KL_OPCODE_W],
        entry_cookie[g*32+:32]
      };
    end
  endgenerate

  // Store, one record per ring and slot. Jobs of a ring in flight have
  // distinct slots, so at most one entry writes a record in a cycle, while
  // entries of several rings or slots may move at once. A record that arrives
  // in the cycle of a failed record write of its ring is dropped too.
  generate
    for (g = 0; g < RECORDS; g = g + 1) begin : g_store
      localparam [`KL_RING_W+SLOT_W-1:0] RECORD = g;
      localparam [`KL_RING_W-1:0] RING = RECORD[`KL_RING_W+SLOT_W-1:SLOT_W];
      localparam [SLOT_W-1:0] SLOT = RECORD[SLOT_W-1:0];

      reg [  JOBS-1:0] from_entry;
      reg [WORD_W-1:0] word_in;
      always @(*) begin
        word_in = {WORD_W{1'b0}};
        for (i = 0; i < JOBS; i = i + 1) begin
          from_entry[i] = entry_done[i] && (entry_ring[i*`KL_RING_W+:`KL_RING_W] == RING) &&
              (entry_store_slot[i*SLOT_W+:SLOT_W] == SLOT);
          if (from_entry[i]) word_in = word_in | entry_words[i*WORD_W+:WORD_W];
        end
      end
      assign store_write[g] = (from_entry != {JOBS{1'b0}});
      assign store_drop[g]  = ((from_entry & entry_drop) != {JOBS{1'b0}}) ||
          (cpl_fail && (cpl_ring_reg == RING));

      wire record_clk;
      kl_clock_gate u_record_gate (
          .clk    (clk),
          .en     (store_write[g]),
          .test_en(test_en),
          .gclk   (record_clk)
      );

      reg [WORD_W-1:0] word_reg;
      always @(posedge record_clk) word_reg <= word_in;
      assign store_cookie[g*32+:32] = word_reg[COOKIE_LSB+:32];
      assign store_opcode[g*`KL_OPCODE_W+:`KL_OPCODE_W] = word_reg[OPCODE_LSB+:`KL_OPCODE_W];
      assign store_index[g*`KL_LEN_W+:`KL_LEN_W] = word_reg[INDEX_LSB+:`KL_LEN_W];
      assign store_status[g*`KL_STATUS_W+:`KL_STATUS_W] = word_reg[STATUS_LSB+:`KL_STATUS_W];
      assign store_iterations[g*`KL_ITER_W+:`KL_ITER_W] = word_reg[ITER_LSB+:`KL_ITER_W];
      assign store_weight[g*`KL_WEIGHT_W+:`KL_WEIGHT_W] = word_reg[WEIGHT_LSB+:`KL_WEIGHT_W];
      assign store_crc[g*`KL_CRC_W+:`KL_CRC_W] = word_reg[CRC_LSB+:`KL_CRC_W];
      assign store_crc_checked[g] = word_reg[CHECKED_BIT];
      assign store_crc_ok[g] = word_reg[CRC_OK_BIT];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      present_reg <= {RECORDS{1'b0}};
      drop_reg    <= {RECORDS{1'b0}};
    end else begin
      for (i = 0; i < RECORDS; i = i + 1) begin
        if (store_write[i]) begin
          present_reg[i] <= 1'b1;
          drop_reg[i]    <= store_drop[i];
        end else if (store_drop[i]) begin
          drop_reg[i] <= 1'b1;
        end
      end
      if (cpl_free) present_reg[cpl_record] <= 1'b0;
    end
  end

  // counts, and the ring's next record in acceptance order
  wire [RINGS-1:0] ring_head_done;
  generate
    for (g = 0; g < RINGS; g = g + 1) begin : g_ring_jobs
      localparam [`KL_RING_W-1:0] RING = g;

      reg [COUNT_W-1:0] accepted_reg;
      reg [COUNT_W-1:0] recorded_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          accepted_reg <= {COUNT_W{1'b0}};
          recorded_reg <= {COUNT_W{1'b0}};
        end else begin
          if (accept && (accept_ring == RING)) accepted_reg <= accepted_reg + 1'b1;
          if (cpl_free && (cpl_ring_reg == RING)) recorded_reg <= recorded_reg + 1'b1;
        end
      end

      wire [JOBS-1:0] head = {{(JOBS - 1) {1'b0}}, 1'b1} << recorded_reg[SLOT_W-1:0];
      wire [JOBS-1:0] in_done = present_reg[g*JOBS+:JOBS];
      assign ring_head_done[g] = ((head & in_done) != {JOBS{1'b0}});
      assign ring_jobs[g*3+:3] = accepted_reg - recorded_reg;
      assign accepted[g*COUNT_W+:COUNT_W] = accepted_reg;
      assign recorded[g*COUNT_W+:COUNT_W] = recorded_reg;
    end
  endgenerate

  assign accept_store_slot = accepted[accept_ring*COUNT_W+:SLOT_W];
  assign in_flight = (ring_jobs != {(RINGS * 3) {1'b0}});

  // round robin over rings with a record ready
  wire [     RINGS-1:0] cpl_grant;
  wire [`KL_RING_W-1:0] cpl_pick;
  wire                  cpl_start = (cpl_state_reg == C_IDLE) && (ring_head_done != {RINGS{1'b0}});

  kl_rr_arb #(
      .N      (RINGS),
      .INDEX_W(`KL_RING_W)
  ) u_cpl_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ring_head_done),
      .advance    (cpl_start),
      .grant      (cpl_grant),
      .grant_index(cpl_pick)
  );

  wire cpl_sent_req = cpl_wreq_valid_reg && m_cpl_wreq_ready;
  wire cpl_sent_data = cpl_wdata_valid_reg && m_cpl_wdata_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_state_reg       <= C_IDLE;
      cpl_wreq_valid_reg  <= 1'b0;
      cpl_wdata_valid_reg <= 1'b0;
    end else begin
      case (cpl_state_reg)
        C_IDLE: begin
          if (cpl_start) cpl_state_reg <= C_BUILD;
        end
        C_BUILD: begin
          if (drop_reg[cpl_record]) begin
            cpl_state_reg <= C_DROP;
          end else begin
            cpl_state_reg       <= C_SEND;
            cpl_wreq_valid_reg  <= 1'b1;
            cpl_wdata_valid_reg <= 1'b1;
          end
        end
        C_SEND: begin
          if (cpl_sent_req) cpl_wreq_valid_reg <= 1'b0;
          if (cpl_sent_data) cpl_wdata_valid_reg <= 1'b0;
          if ((cpl_sent_req || !cpl_wreq_valid_reg) && (cpl_sent_data || !cpl_wdata_valid_reg))
            cpl_state_reg <= C_WAIT;
        end
        C_WAIT: begin
          if (m_cpl_wdone_valid) cpl_state_reg <= C_IDLE;
        end
        default: cpl_state_reg <= C_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (cpl_start) begin
      cpl_ring_reg <= cpl_pick;
      cpl_slot_reg <= recorded[cpl_pick*COUNT_W+:SLOT_W];
    end
  end

  // Record fields, the decode results only where they apply. The ring's
  // ABORTING flag is sampled when the record is built, so from then on the
  // record keeps the unit's status.
  wire r_aborted = ring_aborting[cpl_ring_reg];
  wire [`KL_OPCODE_W-1:0] r_opcode = store_opcode[cpl_record*`KL_OPCODE_W+:`KL_OPCODE_W];
  wire [`KL_STATUS_W-1:0] r_status = r_aborted ? `KL_ST_ABORTED :
      store_status[cpl_record*`KL_STATUS_W+:`KL_STATUS_W];
  wire r_results = !r_aborted && (r_opcode == `KL_OP_DECODE);
  wire [`KL_ITER_W-1:0] r_iterations = r_results ?
      store_iterations[cpl_record*`KL_ITER_W+:`KL_ITER_W] : {`KL_ITER_W{1'b0}};
  wire [`KL_WEIGHT_W-1:0] r_weight = r_results ?
      store_weight[cpl_record*`KL_WEIGHT_W+:`KL_WEIGHT_W] : {`KL_WEIGHT_W{1'b0}};
  wire [`KL_CRC_W-1:0] r_crc = r_results ? store_crc[cpl_record*`KL_CRC_W+:`KL_CRC_W] :
      {`KL_CRC_W{1'b0}};
  wire r_crc_checked = r_results && store_crc_checked[cpl_record];
  wire r_crc_ok = r_results && store_crc_ok[cpl_record];

  wire build_clk;
  kl_clock_gate u_build_gate (
      .clk    (clk),
      .en     (cpl_state_reg == C_BUILD),
      .test_en(test_en),
      .gclk   (build_clk)
  );

  always @(posedge build_clk) begin
    cpl_addr_reg <= ring_cpl_addr[cpl_ring_reg*AW+:AW];
    cpl_record_reg <= {
      6'd0,
      r_crc_ok,
      r_crc_checked,
      r_crc,
      store_index[cpl_record*`KL_LEN_W+:`KL_LEN_W],
      r_weight,
      8'd0,
      r_opcode,
      {(8 - `KL_ITER_W) {1'b0}},
      r_iterations,
      r_status,
      store_cookie[cpl_record*32+:32]
    };
  end

  assign m_cpl_wreq_valid  = cpl_wreq_valid_reg;
  assign m_cpl_wreq_addr   = cpl_addr_reg;
  assign m_cpl_wreq_beats  = {{(`KL_LEN_W - 1) {1'b0}}, 1'b1};
  assign m_cpl_wdata_valid = cpl_wdata_valid_reg;
  assign m_cpl_wdata       = cpl_record_reg;
  assign m_cpl_wstrb       = {`KL_AXI_SW{1'b1}};

  // ring events
  always @(*) begin
    ring_cpl_written = {RINGS{1'b0}};
    ring_drop        = {RINGS{1'b0}};
    if (cpl_ok) ring_cpl_written[cpl_ring_reg] = 1'b1;
    if (cpl_fail || cpl_dropped) ring_drop[cpl_ring_reg] = 1'b1;
  end

  assign drop_cookie = cpl_record_reg[31:0];
  assign write_fail  = cpl_fail;
  assign fail_ring   = cpl_ring_reg;

endmodule
