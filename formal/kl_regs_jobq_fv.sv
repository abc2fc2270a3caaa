// Formal harness for kl_regs_jobq: every accepted job gets exactly one
// completion record, written or dropped, and a ring's records follow its
// acceptance order
`include "kl_defs.vh"

module kl_regs_jobq_fv #(
    parameter integer LANES = 8,
    parameter integer EDGES = 2048,
    parameter integer MSG_W = 4,
    parameter integer LANE_CNT_W = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,

    // register port, cut away in the proof but kept on the ports
    input logic [  `KL_AXIL_AW-1:0] s_axil_awaddr,
    input logic [              2:0] s_axil_awprot,
    input logic                     s_axil_awvalid,
    input logic [  `KL_AXIL_DW-1:0] s_axil_wdata,
    input logic [`KL_AXIL_DW/8-1:0] s_axil_wstrb,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_bready,
    input logic [  `KL_AXIL_AW-1:0] s_axil_araddr,
    input logic [              2:0] s_axil_arprot,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_rready,

    // DMA clients
    input logic                  m_desc_rreq_ready,
    input logic                  m_desc_rdata_valid,
    input logic [`KL_AXI_DW-1:0] m_desc_rdata,
    input logic                  m_desc_rdata_last,
    input logic                  m_desc_rdata_err,
    input logic                  m_cpl_wreq_ready,
    input logic                  m_cpl_wdata_ready,
    input logic                  m_cpl_wdone_valid,
    input logic                  m_cpl_wdone_err,

    // units
    input logic                    job_load_ready,
    input logic                    job_enc_ready,
    input logic                    job_dec_ready,
    input logic                    load_done_valid,
    input logic [   `KL_TAG_W-1:0] load_done_tag,
    input logic [`KL_STATUS_W-1:0] load_done_status,
    input logic                    enc_done_valid,
    input logic [   `KL_TAG_W-1:0] enc_done_tag,
    input logic [`KL_STATUS_W-1:0] enc_done_status,
    input logic                    dec_done_valid,
    input logic [   `KL_TAG_W-1:0] dec_done_tag,
    input logic [`KL_STATUS_W-1:0] dec_done_status,
    input logic [  `KL_ITER_W-1:0] dec_done_iterations,
    input logic [`KL_WEIGHT_W-1:0] dec_done_weight,
    input logic [   `KL_CRC_W-1:0] dec_done_crc,
    input logic                    dec_done_crc_checked,
    input logic                    dec_done_crc_ok,

    // profiles, status and activity, all free
    input logic [               `KL_SLOTS-1:0] prof_valid,
    input logic [     `KL_SLOTS*`KL_GEN_W-1:0] prof_gen,
    input logic [    `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input logic [       `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input logic [      `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input logic [      `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input logic [`KL_SLOTS*`KL_CRC_TYPE_W-1:0] prof_crc,
    input logic [    `KL_SLOTS*`KL_NB_MAX-1:0] prof_punct,
    input logic                                dma_idle,
    input logic                                core_quiet,
    input logic [              LANE_CNT_W-1:0] cn_active_count,
    input logic [              LANE_CNT_W-1:0] vn_active_count,
    input logic [              LANE_CNT_W-1:0] syn_active_count,
    input logic                                table_load_pulse,
    input logic                                table_wait_pulse
);

  localparam integer JOBS = `KL_JOBS_MAX;
  localparam integer RINGS = `KL_RINGS;
  localparam integer SEQ_W = 3;
  localparam [1:0] UNIT_NONE = 2'd0;
  localparam [1:0] UNIT_LOAD = 2'd1;
  localparam [1:0] UNIT_ENC = 2'd2;
  localparam [1:0] UNIT_DEC = 2'd3;

  logic                   s_axil_awready;
  logic                   s_axil_wready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_bvalid;
  logic                   s_axil_arready;
  logic [`KL_AXIL_DW-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   s_axil_rvalid;
  logic                   irq;
  logic                   m_desc_rreq_valid;
  logic [ `KL_ADDR_W-1:0] m_desc_rreq_addr;
  logic [  `KL_LEN_W-1:0] m_desc_rreq_beats;
  logic                   m_desc_rdata_ready;
  logic                   m_cpl_wreq_valid;
  logic [ `KL_ADDR_W-1:0] m_cpl_wreq_addr;
  logic [  `KL_LEN_W-1:0] m_cpl_wreq_beats;
  logic                   m_cpl_wdata_valid;
  logic [ `KL_AXI_DW-1:0] m_cpl_wdata;
  logic [ `KL_AXI_SW-1:0] m_cpl_wstrb;
  logic                   job_load_valid;
  logic                   job_enc_valid;
  logic                   job_dec_valid;
  logic [  `KL_TAG_W-1:0] job_tag;
  logic [ `KL_RING_W-1:0] job_ring;
  logic [ `KL_SLOT_W-1:0] job_slot;
  logic                   job_harq_in;
  logic                   job_harq_out;
  logic [ `KL_ITER_W-1:0] job_max_iter;
  logic [  `KL_LEN_W-1:0] job_e;
  logic [  `KL_LEN_W-1:0] job_k0;
  logic [  `KL_LEN_W-1:0] job_s;
  logic [  `KL_LEN_W-1:0] job_p;
  logic [  `KL_LEN_W-1:0] job_t;
  logic [ `KL_ADDR_W-1:0] job_src;
  logic [ `KL_ADDR_W-1:0] job_dst;
  logic [ `KL_ADDR_W-1:0] job_harq_addr;
  logic                   load_done_ready;
  logic                   enc_done_ready;
  logic                   dec_done_ready;
  logic [  `KL_RINGS-1:0] abort_ring;
  logic                   halt;

  // the unit's own reset, registered as in kl_top
  logic unit_rst_n;

  kl_reset_reg u_reset_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(unit_rst_n)
  );

  kl_regs_jobq #(
      .LANES     (LANES),
      .EDGES     (EDGES),
      .MSG_W     (MSG_W),
      .LANE_CNT_W(LANE_CNT_W)
  ) dut (
      .clk                   (clk),
      .rst_n                 (unit_rst_n),
      .bus_rst_n             (rst_n),
      .test_en               (1'b0),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .irq                   (irq),
      .m_desc_rreq_valid     (m_desc_rreq_valid),
      .m_desc_rreq_ready     (m_desc_rreq_ready),
      .m_desc_rreq_addr      (m_desc_rreq_addr),
      .m_desc_rreq_beats     (m_desc_rreq_beats),
      .m_desc_rdata_valid    (m_desc_rdata_valid),
      .m_desc_rdata_ready    (m_desc_rdata_ready),
      .m_desc_rdata          (m_desc_rdata),
      .m_desc_rdata_last     (m_desc_rdata_last),
      .m_desc_rdata_err      (m_desc_rdata_err),
      .m_cpl_wreq_valid      (m_cpl_wreq_valid),
      .m_cpl_wreq_ready      (m_cpl_wreq_ready),
      .m_cpl_wreq_addr       (m_cpl_wreq_addr),
      .m_cpl_wreq_beats      (m_cpl_wreq_beats),
      .m_cpl_wdata_valid     (m_cpl_wdata_valid),
      .m_cpl_wdata_ready     (m_cpl_wdata_ready),
      .m_cpl_wdata           (m_cpl_wdata),
      .m_cpl_wstrb           (m_cpl_wstrb),
      .m_cpl_wdone_valid     (m_cpl_wdone_valid),
      .m_cpl_wdone_err       (m_cpl_wdone_err),
      .m_job_load_valid      (job_load_valid),
      .m_job_load_ready      (job_load_ready),
      .m_job_enc_valid       (job_enc_valid),
      .m_job_enc_ready       (job_enc_ready),
      .m_job_dec_valid       (job_dec_valid),
      .m_job_dec_ready       (job_dec_ready),
      .m_job_tag             (job_tag),
      .m_job_ring            (job_ring),
      .m_job_slot            (job_slot),
      .m_job_harq_in         (job_harq_in),
      .m_job_harq_out        (job_harq_out),
      .m_job_max_iter        (job_max_iter),
      .m_job_e               (job_e),
      .m_job_k0              (job_k0),
      .m_job_s               (job_s),
      .m_job_p               (job_p),
      .m_job_t               (job_t),
      .m_job_src             (job_src),
      .m_job_dst             (job_dst),
      .m_job_harq_addr       (job_harq_addr),
      .s_load_done_valid     (load_done_valid),
      .s_load_done_ready     (load_done_ready),
      .s_load_done_tag       (load_done_tag),
      .s_load_done_status    (load_done_status),
      .s_enc_done_valid      (enc_done_valid),
      .s_enc_done_ready      (enc_done_ready),
      .s_enc_done_tag        (enc_done_tag),
      .s_enc_done_status     (enc_done_status),
      .s_dec_done_valid      (dec_done_valid),
      .s_dec_done_ready      (dec_done_ready),
      .s_dec_done_tag        (dec_done_tag),
      .s_dec_done_status     (dec_done_status),
      .s_dec_done_iterations (dec_done_iterations),
      .s_dec_done_weight     (dec_done_weight),
      .s_dec_done_crc        (dec_done_crc),
      .s_dec_done_crc_checked(dec_done_crc_checked),
      .s_dec_done_crc_ok     (dec_done_crc_ok),
      .prof_valid            (prof_valid),
      .prof_gen              (prof_gen),
      .prof_gf_m             (prof_gf_m),
      .prof_z                (prof_z),
      .prof_mb               (prof_mb),
      .prof_nb               (prof_nb),
      .prof_crc              (prof_crc),
      .prof_punct            (prof_punct),
      .abort_ring            (abort_ring),
      .halt                  (halt),
      .dma_idle              (dma_idle),
      .core_quiet            (core_quiet),
      .cn_active_count       (cn_active_count),
      .vn_active_count       (vn_active_count),
      .syn_active_count      (syn_active_count),
      .table_load_pulse      (table_load_pulse),
      .table_wait_pulse      (table_wait_pulse)
  );

  // Reset in the first cycle. The unit is live in every cycle after an edge
  // at which rst_n was high, and the harness state below follows unit_rst_n.
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  wire live = !init_reg && unit_rst_n;

  a_reset_first :
  assume property (@(posedge clk) !init_reg || !rst_n);

  // ---------------------------------------------------------------------
  // Memory side: two beats per descriptor request, LAST on the second, and
  // a write response only for a record whose request and beat were sent

  logic [2:0] desc_owed_reg;
  logic [1:0] cpl_req_owed_reg;
  logic [1:0] cpl_data_owed_reg;

  wire desc_request = m_desc_rreq_valid && m_desc_rreq_ready;
  wire desc_beat = m_desc_rdata_valid && m_desc_rdata_ready;
  wire cpl_request = m_cpl_wreq_valid && m_cpl_wreq_ready;
  wire cpl_beat = m_cpl_wdata_valid && m_cpl_wdata_ready;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      desc_owed_reg     <= '0;
      cpl_req_owed_reg  <= '0;
      cpl_data_owed_reg <= '0;
    end else begin
      desc_owed_reg     <= desc_owed_reg + (desc_request ? 3'd2 : 3'd0) - desc_beat;
      cpl_req_owed_reg  <= cpl_req_owed_reg + cpl_request - m_cpl_wdone_valid;
      cpl_data_owed_reg <= cpl_data_owed_reg + cpl_beat - m_cpl_wdone_valid;
    end
  end

  a_desc_beats :
  assume property (@(posedge clk) !(live && m_desc_rdata_valid) ||
                   (desc_owed_reg != '0 && m_desc_rdata_last == (desc_owed_reg == 3'd1)));

  a_cpl_response :
  assume property (@(posedge clk) !(live && m_cpl_wdone_valid) ||
                   (cpl_req_owed_reg != '0 && cpl_data_owed_reg != '0));

  // ---------------------------------------------------------------------
  // Unit side: one completion per dispatched job, from the unit it went to

  logic [JOBS-1:0][1:0] unit_of_reg;

  wire dispatch = (job_load_valid && job_load_ready) || (job_enc_valid && job_enc_ready) ||
      (job_dec_valid && job_dec_ready);
  wire [1:0] dispatch_unit = job_dec_valid ? UNIT_DEC : job_enc_valid ? UNIT_ENC : UNIT_LOAD;

  always_ff @(posedge clk) begin
    for (int tag = 0; tag < JOBS; tag++) begin
      if (!unit_rst_n) begin
        unit_of_reg[tag] <= UNIT_NONE;
      end else if (dispatch && job_tag == tag) begin
        unit_of_reg[tag] <= dispatch_unit;
      end else if ((load_done_valid && load_done_tag == tag) ||
                   (enc_done_valid && enc_done_tag == tag) ||
                   (dec_done_valid && dec_done_tag == tag)) begin
        unit_of_reg[tag] <= UNIT_NONE;
      end
    end
  end

  wire [1:0] load_done_unit = unit_of_reg[load_done_tag];
  wire [1:0] enc_done_unit = unit_of_reg[enc_done_tag];
  wire [1:0] dec_done_unit = unit_of_reg[dec_done_tag];

  a_load_done :
  assume property (@(posedge clk) !(live && load_done_valid) || load_done_unit == UNIT_LOAD);

  a_enc_done :
  assume property (@(posedge clk) !(live && enc_done_valid) || enc_done_unit == UNIT_ENC);

  a_dec_done :
  assume property (@(posedge clk) !(live && dec_done_valid) || dec_done_unit == UNIT_DEC);

  a_one_done :
  assume property (@(posedge clk) !live ||
                   !((load_done_valid && enc_done_valid && load_done_tag == enc_done_tag) ||
                     (load_done_valid && dec_done_valid && load_done_tag == dec_done_tag) ||
                     (enc_done_valid && dec_done_valid && enc_done_tag == dec_done_tag)));

  // ---------------------------------------------------------------------
  // Shadow of the jobs in flight. Each ring counts the jobs it accepts and
  // the records it ends, and keeps the cookie and index of each job in flight
  // by its store slot, the low bits of its acceptance count.

  localparam integer SLOT_W = `KL_TAG_W;

  logic [31:0] fetch_cookie_reg;
  logic fetch_err_reg;

  always_ff @(posedge clk) begin
    if (desc_request) fetch_err_reg <= 1'b0;
    else if (desc_beat && m_desc_rdata_err) fetch_err_reg <= 1'b1;
    if (desc_beat && desc_owed_reg == 3'd2) fetch_cookie_reg <= m_desc_rdata[63:32];
  end

  wire accept = dut.accept;
  wire [`KL_RING_W-1:0] accept_ring = dut.fetch_ring;
  logic [`KL_TAG_W-1:0] accept_tag;

  always_comb begin
    accept_tag = '0;
    for (int tag = 0; tag < JOBS; tag++) if (dut.free_pick[tag]) accept_tag = tag;
  end

  // A record ends a job when the ring counts it: written (CPL_PROD moves) or
  // dropped (DROP_COUNT moves).
  wire [RINGS-1:0] ring_written = dut.ring_cpl_written;
  wire [RINGS-1:0] ring_dropped = dut.ring_drop;
  wire [RINGS-1:0] ring_ended = ring_written | ring_dropped;
  wire record_end = (ring_ended != '0);
  logic [`KL_RING_W-1:0] record_ring;

  always_comb begin
    record_ring = '0;
    for (int ring = 0; ring < RINGS; ring++) if (ring_ended[ring]) record_ring = ring;
  end

  logic [RINGS-1:0][SEQ_W-1:0] accepted_reg;
  logic [RINGS-1:0][SEQ_W-1:0] recorded_reg;
  logic [RINGS-1:0][JOBS-1:0][31:0] cookie_of_reg;
  logic [RINGS-1:0][JOBS-1:0][`KL_LEN_W-1:0] index_of_reg;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        accepted_reg[ring] <= '0;
        recorded_reg[ring] <= '0;
      end
    end else begin
      if (record_end) recorded_reg[record_ring] <= recorded_reg[record_ring] + 1'b1;
      if (accept) accepted_reg[accept_ring] <= accepted_reg[accept_ring] + 1'b1;
    end
  end

  wire [SLOT_W-1:0] accept_slot = accepted_reg[accept_ring][SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (accept) begin
      cookie_of_reg[accept_ring][accept_slot] <= fetch_err_reg ? 32'd0 : fetch_cookie_reg;
      index_of_reg[accept_ring][accept_slot]  <= dut.fetch_index;
    end
  end

  // jobs in flight per ring
  logic [RINGS-1:0][SEQ_W-1:0] flight;
  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) flight[ring] = accepted_reg[ring] - recorded_reg[ring];
  end

  // the record being written, and the next record of its ring
  wire [`KL_RING_W-1:0] cpl_ring = dut.u_record.cpl_ring_reg;
  wire [SLOT_W-1:0] cpl_slot = dut.u_record.cpl_slot_reg;
  wire [SLOT_W-1:0] next_slot = recorded_reg[cpl_ring][SLOT_W-1:0];
  wire [31:0] next_cookie = cookie_of_reg[cpl_ring][next_slot];
  wire [`KL_LEN_W-1:0] next_index = index_of_reg[cpl_ring][next_slot];

  // units that complete a job, by tag
  logic [JOBS-1:0] unit_done;
  logic [JOBS-1:0] unit_done_reg;
  logic [JOBS-1:0] unit_done_past_reg;
  logic [JOBS-1:0] done_past_reg;
  logic live_past_reg;

  always_comb begin
    unit_done = '0;
    if (load_done_valid && load_done_ready) unit_done[load_done_tag] = 1'b1;
    if (enc_done_valid && enc_done_ready) unit_done[enc_done_tag] = 1'b1;
    if (dec_done_valid && dec_done_ready) unit_done[dec_done_tag] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      unit_done_reg      <= '0;
      unit_done_past_reg <= '0;
      done_past_reg      <= '0;
    end else begin
      unit_done_reg      <= unit_done;
      unit_done_past_reg <= unit_done_reg;
      done_past_reg      <= dut.in_done;
    end
    live_past_reg <= live;
  end

  // The ready rule below only narrows what the units may do, so the order
  // properties proven without it hold under it too, and the dispatch task
  // proves the dispatch properties alone.
`ifndef READY_RULE
  // ---------------------------------------------------------------------
  // Properties

  // a new job takes a free entry, and its ring has fewer than four in flight
  p_accept_room :
  assert property (@(posedge clk) !(live && accept) ||
                   (dut.free_pick != '0 && !dut.busy[accept_tag] && flight[accept_ring] < 3'd4));

  // every record, written or dropped, ends one job in flight on its ring
  p_record_in_flight :
  assert property (@(posedge clk) !(live && record_end) ||
                   ((ring_ended & (ring_ended - 1'b1)) == '0 &&
                    (ring_written & ring_dropped) == '0 && flight[record_ring] != '0));

  // and it is the ring's oldest job without a record
  p_record_in_order :
  assert property (@(posedge clk) !(live && record_end) ||
                   (cpl_ring == record_ring && cpl_slot == recorded_reg[record_ring][SLOT_W-1:0]));

  // CPL_PROD moves only on the record's good write response
  p_written_on_response :
  assert property (@(posedge clk) !(live && ring_written != '0) ||
                   (m_cpl_wdone_valid && !m_cpl_wdone_err));

  // the record names the ring's oldest descriptor without a record
  p_record_fields :
  assert property (@(posedge clk) !(live && m_cpl_wdata_valid) ||
                   (m_cpl_wdata[31:0] == next_cookie && m_cpl_wdata[95:80] == next_index));

  // a job leaves its ring only through its record
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_property
    p_flight_count :
    assert property (@(posedge clk) !live || dut.ring_jobs[ring*3+:3] == flight[ring]);
  end

  // An entry is never held by a job that is no longer active: it is done
  // for one cycle only, and two cycles after a unit completes its job.
  for (genvar tag = 0; tag < JOBS; tag++) begin : g_tag_property
    p_entry_freed :
    assert property (@(posedge clk) !(live && live_past_reg && done_past_reg[tag]) ||
                     !dut.busy[tag]);

    p_unit_done_frees :
    assert property (@(posedge clk) !(live && live_past_reg && unit_done_past_reg[tag]) ||
                     !dut.busy[tag]);
  end

  // ---------------------------------------------------------------------
  // Invariants that make the proof inductive, each proven like the above

  localparam [2:0] ENTRY_RUN = 3'd4;
  localparam [2:0] ENTRY_DONE = 3'd5;
  localparam [2:0] F_REQ = 3'd1;
  localparam [2:0] F_DATA = 3'd2;
  localparam [2:0] F_ACCEPT = 3'd3;
  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_SEND = 3'd2;
  localparam [2:0] C_WAIT = 3'd3;
  localparam [2:0] C_DROP = 3'd4;

  wire [RINGS*JOBS-1:0] present = dut.u_record.present_reg;

  // the store slot of a job, counted from the ring's oldest job in flight
  function automatic logic [SEQ_W-1:0] place(input logic [SLOT_W-1:0] store_slot,
                                             input logic [SLOT_W-1:0] next_record);
    logic [SLOT_W-1:0] distance;
    distance = store_slot - next_record;
    return SEQ_W'(distance);
  endfunction

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_lemma
    // every job in flight is held by one entry or waits in the store
    logic [SEQ_W-1:0] held;
    always_comb begin
      held = '0;
      for (int tag = 0; tag < JOBS; tag++) begin
        if (dut.busy[tag] && dut.entry_ring[tag*`KL_RING_W+:`KL_RING_W] == ring) held = held + 1'b1;
      end
      for (int slot = 0; slot < JOBS; slot++) begin
        if (present[ring*JOBS+slot]) held = held + 1'b1;
      end
    end

    i_ring_count :
    assert property (@(posedge clk) !live ||
                     (dut.u_record.accepted[ring*SEQ_W+:SEQ_W] == accepted_reg[ring] &&
                      dut.u_record.recorded[ring*SEQ_W+:SEQ_W] == recorded_reg[ring] &&
                      flight[ring] <= 3'd4));

    for (genvar slot = 0; slot < JOBS; slot++) begin : g_store_lemma
      localparam integer RECORD = ring * JOBS + slot;

      wire [SEQ_W-1:0] store_place = place(slot, recorded_reg[ring][SLOT_W-1:0]);

      i_store_fields :
      assert property (@(posedge clk) !(live && present[RECORD]) ||
                       (store_place < flight[ring] &&
                        dut.u_record.store_cookie[RECORD*32+:32] == cookie_of_reg[ring][slot] &&
                        dut.u_record.store_index[RECORD*`KL_LEN_W+:`KL_LEN_W] ==
                        index_of_reg[ring][slot]));
    end
  end

  for (genvar tag = 0; tag < JOBS; tag++) begin : g_tag_lemma
    wire [2:0] entry_state = dut.g_entry[tag].u_entry.state_reg;
    wire [`KL_RING_W-1:0] entry_ring = dut.entry_ring[tag*`KL_RING_W+:`KL_RING_W];
    wire [SLOT_W-1:0] entry_slot = dut.e_store_slot[tag*SLOT_W+:SLOT_W];
    wire [SEQ_W-1:0] entry_place = place(entry_slot, recorded_reg[entry_ring][SLOT_W-1:0]);

    i_entry_fields :
    assert property (@(posedge clk) !(live && dut.busy[tag]) ||
                     (cookie_of_reg[entry_ring][entry_slot] == dut.e_cookie[tag*32+:32] &&
                      index_of_reg[entry_ring][entry_slot] == dut.e_index[tag*`KL_LEN_W+:`KL_LEN_W] &&
                      entry_place < flight[entry_ring] && !present[{entry_ring, entry_slot}] &&
                      entry_state <= ENTRY_DONE));

    // a job offered to or taken by a unit is running, and done in the cycle
    // after the unit completes it
    i_unit_job_running :
    assert property (@(posedge clk) !(live && (unit_of_reg[tag] != UNIT_NONE ||
                                               (dut.disp_valid_reg && job_tag == tag))) ||
                     (entry_state == ENTRY_RUN &&
                      !(unit_of_reg[tag] != UNIT_NONE && dut.disp_valid_reg && job_tag == tag)));

    i_unit_done_running :
    assert property (@(posedge clk) !(live && unit_done_reg[tag]) || entry_state == ENTRY_DONE);

    for (genvar other = 0; other < JOBS; other++) begin : g_pair
      if (other != tag) begin : g_distinct
        i_distinct_slots :
        assert property (@(posedge clk)
                         !(live && dut.busy[tag] && dut.busy[other] &&
                           entry_ring == dut.entry_ring[other*`KL_RING_W+:`KL_RING_W]) ||
                         entry_slot != dut.e_store_slot[other*SLOT_W+:SLOT_W]);

        // the age matrix orders every pair of active jobs, so each unit has
        // one oldest waiting job
        i_age_order :
        assert property (@(posedge clk) !(live && dut.busy[tag] && dut.busy[other]) ||
                         dut.e_older[tag*JOBS+other] != dut.e_older[other*JOBS+tag]);
      end
    end
  end

  // the record being written is the next of its ring
  wire [2:0] cpl_state = dut.u_record.cpl_state_reg;

  i_record_head :
  assert property (@(posedge clk) !(live && cpl_state != C_IDLE) ||
                   (present[{cpl_ring, cpl_slot}] && cpl_slot == next_slot && cpl_state <= C_DROP));

  i_record_built :
  assert property (@(posedge clk) !(live && (cpl_state == C_SEND || cpl_state == C_WAIT)) ||
                   (dut.u_record.cpl_record_reg[31:0] == next_cookie &&
                    dut.u_record.cpl_record_reg[95:80] == next_index));

  i_record_owed :
  assert property (@(posedge clk) !live ||
                   ((cpl_state == C_SEND) ?
                    (cpl_req_owed_reg == !dut.u_record.cpl_wreq_valid_reg &&
                     cpl_data_owed_reg == !dut.u_record.cpl_wdata_valid_reg &&
                     (dut.u_record.cpl_wreq_valid_reg || dut.u_record.cpl_wdata_valid_reg)) :
                    (cpl_state == C_WAIT) ?
                    (cpl_req_owed_reg == 2'd1 && cpl_data_owed_reg == 2'd1 &&
                     !dut.u_record.cpl_wreq_valid_reg && !dut.u_record.cpl_wdata_valid_reg) :
                    (cpl_req_owed_reg == '0 && cpl_data_owed_reg == '0 &&
                     !dut.u_record.cpl_wreq_valid_reg && !dut.u_record.cpl_wdata_valid_reg)));

  // the descriptor being fetched
  wire [2:0] fetch_state = dut.u_fetch.fetch_state_reg;

  i_fetch_owed :
  assert property (@(posedge clk) !live ||
                   (fetch_state <= 3'd4 && dut.u_fetch.rreq_valid_reg == (fetch_state == F_REQ) &&
                    desc_owed_reg == ((fetch_state == F_DATA) ? (dut.u_fetch.beat_reg ? 3'd1 : 3'd2) :
                                      3'd0) &&
                    (fetch_state != F_REQ || (!dut.u_fetch.beat_reg && !dut.u_fetch.fetch_err_reg))));

  // a fetch starts only with a free entry and room in its ring
  i_fetch_room :
  assert property (@(posedge clk) !(live && (fetch_state == F_REQ || fetch_state == F_DATA ||
                                             fetch_state == F_ACCEPT)) ||
                   (dut.busy != '1 && flight[accept_ring] < 3'd4));

  i_fetch_fields :
  assert property (@(posedge clk) !(live && (fetch_state == F_ACCEPT ||
                                             (fetch_state == F_DATA && dut.u_fetch.beat_reg))) ||
                   (fetch_cookie_reg == dut.u_fetch.d_cookie_reg &&
                    fetch_err_reg == dut.u_fetch.fetch_err_reg));

  i_fetch_clean :
  assert property (@(posedge clk) !(live && fetch_state == F_DATA && !dut.u_fetch.beat_reg) ||
                   (fetch_err_reg == dut.u_fetch.fetch_err_reg && !dut.u_fetch.fetch_err_reg));

  // reachability: a ring with four jobs in flight writes a record, a record
  // is dropped, and a ring fills its store while only one of its jobs is active
  c_four_in_flight :
  cover property (@(posedge clk) live && record_end && flight[record_ring] == 3'd4);

  c_drop :
  cover property (@(posedge clk) live && dut.u_record.cpl_dropped);

  c_store_wait :
  cover property (@(posedge clk) live && flight[0] == 3'd3 && present[2:1] == 2'b11 && !present[0]);

`else
  // Units keep ready until they take a job. Under that rule every job is
  // offered only to a ready unit and taken in the cycle it is offered, so
  // the shared dispatch fields never wait on a busy unit.
  logic [2:0] ready_past_reg;
  logic [2:0] valid_past_reg;
  wire  [2:0] unit_valid = {job_dec_valid, job_enc_valid, job_load_valid};
  wire  [2:0] unit_ready = {job_dec_ready, job_enc_ready, job_load_ready};

  always_ff @(posedge clk) begin
    ready_past_reg <= unit_ready;
    valid_past_reg <= unit_valid;
  end

  a_ready_hold :
  assume property (@(posedge clk) !(live && live_past_reg) ||
                   (unit_ready & ready_past_reg & ~valid_past_reg) == (ready_past_reg & ~valid_past_reg));

  p_job_taken :
  assert property (@(posedge clk) !live || (unit_valid & ~unit_ready) == '0);

  p_launch_to_ready :
  assert property (@(posedge clk) !(live && dut.disp_launch) ||
                   (dut.unit_choice & ~(dut.unit_go & dut.unit_ready_now)) == '0);
`endif

endmodule
