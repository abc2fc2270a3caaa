// Assertions bound into kl_regs_jobq
`include "kl_defs.vh"

module kl_regs_jobq_chk (
    input logic clk,
    input logic rst_n,
    input logic bus_rst_n,

    input logic [`KL_AXIL_AW-1:0] s_axil_awaddr,
    input logic [            2:0] s_axil_awprot,
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic                   s_axil_wready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [`KL_AXIL_AW-1:0] s_axil_araddr,
    input logic [            2:0] s_axil_arprot,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [`KL_AXIL_DW-1:0] s_axil_rdata,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic                   irq,

    input logic                  m_desc_rreq_valid,
    input logic                  m_desc_rreq_ready,
    input logic [`KL_ADDR_W-1:0] m_desc_rreq_addr,
    input logic [ `KL_LEN_W-1:0] m_desc_rreq_beats,
    input logic                  m_desc_rdata_valid,
    input logic                  m_desc_rdata_ready,
    input logic                  m_cpl_wreq_valid,
    input logic                  m_cpl_wreq_ready,
    input logic [`KL_ADDR_W-1:0] m_cpl_wreq_addr,
    input logic [ `KL_LEN_W-1:0] m_cpl_wreq_beats,
    input logic                  m_cpl_wdata_valid,
    input logic                  m_cpl_wdata_ready,
    input logic [`KL_AXI_DW-1:0] m_cpl_wdata,
    input logic                  m_cpl_wdone_valid,

    input logic                  m_job_load_valid,
    input logic                  m_job_load_ready,
    input logic                  m_job_enc_valid,
    input logic                  m_job_enc_ready,
    input logic                  m_job_dec_valid,
    input logic                  m_job_dec_ready,
    input logic [ `KL_TAG_W-1:0] m_job_tag,
    input logic [`KL_RING_W-1:0] m_job_ring,
    input logic [`KL_SLOT_W-1:0] m_job_slot,
    input logic [ `KL_LEN_W-1:0] m_job_e,
    input logic [ `KL_LEN_W-1:0] m_job_t,
    input logic [`KL_ADDR_W-1:0] m_job_src,
    input logic [`KL_ADDR_W-1:0] m_job_dst,

    input logic                 s_load_done_valid,
    input logic [`KL_TAG_W-1:0] s_load_done_tag,
    input logic                 s_enc_done_valid,
    input logic [`KL_TAG_W-1:0] s_enc_done_tag,
    input logic                 s_dec_done_valid,
    input logic [`KL_TAG_W-1:0] s_dec_done_tag,

    input logic [`KL_RINGS-1:0] abort_ring,
    input logic                 halt,

    // internal state
    input logic [             `KL_JOBS_MAX-1:0] busy,
    input logic [             `KL_JOBS_MAX-1:0] in_run,
    input logic [             `KL_JOBS_MAX-1:0] in_ready,
    input logic [`KL_JOBS_MAX*`KL_JOBS_MAX-1:0] e_older,
    input logic                                 disp_launch,
    input logic [             `KL_JOBS_MAX-1:0] launch_entry,
    input logic [                          2:0] cpl_state_reg,
    input logic [                `KL_RINGS-1:0] cpl_grant,
    input logic [                `KL_RINGS-1:0] ring_enable,
    input logic [                `KL_SLOTS-1:0] load_pending,
    input logic [                `KL_SLOTS-1:0] held_job,
    input logic [                          8:0] irq_status_reg,
    input logic [                          8:0] irq_enable_reg,
    input logic [             `KL_JOBS_MAX-1:0] e_harq_in,
    input logic [             `KL_JOBS_MAX-1:0] e_harq_out,
    input logic [                          1:0] e_unit       [`KL_JOBS_MAX],

    // dispatch
    input logic [2:0] unit_go,
    input logic [2:0] unit_ready_now,
    input logic [2:0] unit_choice,

    // job accounting
    input logic                                        accept,
    input logic [                    `KL_JOBS_MAX-1:0] free_pick,
    input logic [                      `KL_RING_W-1:0] fetch_ring,
    input logic [                       `KL_LEN_W-1:0] fetch_index,
    input logic [                                 2:0] fetch_state_reg,
    input logic                                        fetch_err_reg,
    input logic                                        beat_reg,
    input logic                                        rreq_valid_reg,
    input logic [                                31:0] d_cookie_reg,
    input logic [                                31:0] desc_cookie,
    input logic                                        m_desc_rdata_err,
    input logic                                        m_cpl_wdone_err,
    input logic [                       `KL_RINGS-1:0] ring_cpl_written,
    input logic [                       `KL_RINGS-1:0] ring_drop,
    input logic [                     `KL_RINGS*3-1:0] ring_jobs,
    input logic [                      `KL_RING_W-1:0] cpl_ring_reg,
    input logic [                       `KL_TAG_W-1:0] cpl_slot_reg,
    input logic [                                31:0] record_cookie,
    input logic [                       `KL_LEN_W-1:0] record_index,
    input logic                                        cpl_wreq_valid_reg,
    input logic                                        cpl_wdata_valid_reg,
    input logic [          `KL_RINGS*`KL_JOBS_MAX-1:0] present_reg,
    input logic [       `KL_RINGS*`KL_JOBS_MAX*32-1:0] store_cookie,
    input logic [`KL_RINGS*`KL_JOBS_MAX*`KL_LEN_W-1:0] store_index,
    input logic [                    `KL_JOBS_MAX-1:0] in_held,
    input logic [                    `KL_JOBS_MAX-1:0] in_check,
    input logic [                    `KL_JOBS_MAX-1:0] in_done,
    input logic [                      `KL_RING_W-1:0] e_ring             [`KL_JOBS_MAX],
    input logic [                 `KL_JOBS_MAX*32-1:0] e_cookie,
    input logic [          `KL_JOBS_MAX*`KL_LEN_W-1:0] e_index,
    input logic [          `KL_JOBS_MAX*`KL_TAG_W-1:0] e_store_slot,
    input logic                                        load_done,
    input logic                                        enc_done,
    input logic                                        dec_done,

    // field checks and halts
    input logic                    check_start,
    input logic [   `KL_TAG_W-1:0] check_tag,
    input logic                    check_done,
    input logic [   `KL_TAG_W-1:0] check_done_tag,
    input logic [`KL_STATUS_W-1:0] check_status,
    input logic [   `KL_TAG_W-1:0] launch_tag,
    input logic                    cpl_fail,
    input logic [   `KL_RINGS-1:0] ring_halted,
    input logic [   `KL_RINGS-1:0] ring_halt_set,
    input logic [   `KL_RINGS-1:0] ring_fetch_halt
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  localparam int JOBS = `KL_JOBS_MAX;
  localparam int RINGS = `KL_RINGS;
  localparam int SEQ_W = 3;
  localparam logic [2:0] F_REQ = 3'd1;
  localparam logic [2:0] F_DATA = 3'd2;
  localparam logic [2:0] F_ACCEPT = 3'd3;
  localparam logic [2:0] F_SETTLE = 3'd4;
  localparam logic [2:0] C_IDLE = 3'd0;
  localparam logic [2:0] C_SEND = 3'd2;
  localparam logic [2:0] C_WAIT = 3'd3;
  localparam logic [2:0] C_DROP = 3'd4;

  // register port

  // Reset. The unit is in reset at every edge after one with bus_rst_n low.
  // No ready or valid is high there, and the three readies are high in the
  // first cycle after the last such edge. The explicit disable overrides the
  // default one, which would otherwise switch these off in exactly the cycles
  // they cover. A cycle with the reset unknown is skipped.
  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      bus_rst_n === 1'b0 |=>
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);
  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      $past(bus_rst_n) === 1'b0 && bus_rst_n === 1'b1 |=>
      s_axil_awready && s_axil_wready && s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);
  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata));
  a_aw_known :
  assert property (s_axil_awvalid |-> !$isunknown({s_axil_awaddr, s_axil_awprot}));
  a_ar_known :
  assert property (s_axil_arvalid |-> !$isunknown({s_axil_araddr, s_axil_arprot}));
  // irq is registered, and the reset edge before this one cleared it
  a_irq :
  assert property (irq == ($past(rst_n) && $past((irq_status_reg & irq_enable_reg) != 9'd0)));

  // descriptor fetch and completion record clients
  a_desc_hold :
  assert property (checked_rst_n && m_desc_rreq_valid && !m_desc_rreq_ready |=> m_desc_rreq_valid && $stable(
      m_desc_rreq_addr
  ));
  a_desc_beats :
  assert property (@(posedge clk)
      !checked_rst_n || !m_desc_rreq_valid || m_desc_rreq_beats == 16'd2);
  a_desc_halt :
  assert property ($rose(m_desc_rreq_valid) |-> !$past(halt));
  a_cpl_req_hold :
  assert property (checked_rst_n && m_cpl_wreq_valid && !m_cpl_wreq_ready |=> m_cpl_wreq_valid && $stable(
      m_cpl_wreq_addr
  ));
  a_cpl_data_hold :
  assert property (checked_rst_n && m_cpl_wdata_valid && !m_cpl_wdata_ready |=> m_cpl_wdata_valid && $stable(
      m_cpl_wdata
  ));
  a_cpl_beats :
  assert property (@(posedge clk) !checked_rst_n || !m_cpl_wreq_valid || m_cpl_wreq_beats == 16'd1);
  a_cpl_wdone_expected :
  assert property (@(posedge clk) !checked_rst_n || !m_cpl_wdone_valid || cpl_state_reg == C_WAIT);
  a_cpl_grant :
  assert property (@(posedge clk) !checked_rst_n || $onehot0(cpl_grant));
  a_rdata_expected :
  assert property (@(posedge clk) !checked_rst_n ||
      !((m_desc_rdata_valid || m_desc_rdata_ready) && m_desc_rreq_valid));
  // the DMA's RREADY assertion relies on this reader too
  a_desc_take_on_arrival :
  assert property (@(posedge clk) !checked_rst_n || !m_desc_rdata_valid || m_desc_rdata_ready);

  // dispatch: one unit at a time, held until taken
  a_job_one :
  assert property (@(posedge clk) !checked_rst_n || $onehot0(
      {m_job_load_valid, m_job_enc_valid, m_job_dec_valid}
  ));
  a_job_hold :
  assert property (
      checked_rst_n && ((m_job_load_valid && !m_job_load_ready) ||
      (m_job_enc_valid && !m_job_enc_ready) || (m_job_dec_valid && !m_job_dec_ready)) |=>
      $stable(
      {
        m_job_load_valid,
        m_job_enc_valid,
        m_job_dec_valid,
        m_job_tag,
        m_job_ring,
        m_job_slot,
        m_job_e,
        m_job_t,
        m_job_src,
        m_job_dst
      }
  ));
  a_job_halt :
  assert property ($rose(m_job_load_valid || m_job_enc_valid || m_job_dec_valid) |-> !$past(halt));
  a_launch_ready :
  assert property (@(posedge clk)
      !checked_rst_n || !disp_launch || ((launch_entry & in_ready) != '0));

  // HARQ reads wait for HARQ writes: a decode with HARQ_IN is not launched
  // while an earlier decode with HARQ_OUT is held by a profile load.
  localparam logic [1:0] UNIT_DECODE = 2'd3;
  logic [JOBS-1:0] harq_out_held;
  always_comb begin
    for (int tag = 0; tag < JOBS; tag++) begin
      harq_out_held[tag] = in_held[tag] && e_harq_out[tag] && e_unit[tag] == UNIT_DECODE;
    end
  end
  a_harq_in_after_held_out :
  assert property (disp_launch && unit_choice[2] && e_harq_in[launch_tag] |->
                   (e_older[launch_tag*JOBS+:JOBS] & harq_out_held) == '0);

  // A unit keeps ready until it takes a job, and a job goes only to a unit
  // that is ready, so the unit takes it in the cycle it is offered.
  wire [2:0] job_valid = {m_job_dec_valid, m_job_enc_valid, m_job_load_valid};
  wire [2:0] job_ready = {m_job_dec_ready, m_job_enc_ready, m_job_load_ready};
  generate
    for (genvar u = 0; u < 3; u++) begin : g_unit
      a_unit_ready_hold :
      assert property (checked_rst_n && job_ready[u] && !job_valid[u] |=> job_ready[u]);
      a_job_taken :
      assert property (job_valid[u] |-> job_ready[u]);
      a_launch_to_ready :
      assert property (disp_launch && unit_choice[u] |-> unit_go[u] && unit_ready_now[u]);
      // a ready unit with a job waiting gets one within three cycles, one
      // cycle for each unit ahead of it in the launch order
      a_no_head_blocking :
      assert property (unit_go[u] && unit_ready_now[u] && !job_valid[u] && !halt |->
                       ##[0:2] ((disp_launch && unit_choice[u]) || !unit_go[u] || halt));
    end
  endgenerate

  // completions name a dispatched job
  a_load_done_tag :
  assert property (s_load_done_valid |-> in_run[s_load_done_tag]);
  a_enc_done_tag :
  assert property (s_enc_done_valid |-> in_run[s_enc_done_tag]);
  a_dec_done_tag :
  assert property (s_dec_done_valid |-> in_run[s_dec_done_tag]);

  // the age matrix is a strict order over busy entries
  generate
    for (genvar i = 0; i < JOBS; i++) begin : g_age
      for (genvar j = 0; j < JOBS; j++) begin : g_pair
        if (i != j) begin : g_other
          a_age_order :
          assert property (@(posedge clk) !checked_rst_n || !(busy[i] && busy[j]) ||
              (e_older[i*JOBS+j] != e_older[j*JOBS+i]));
        end
      end
    end
  endgenerate

  // an aborting ring stays disabled, and a held job waits on a load
  a_abort_disabled :
  assert property (@(posedge clk) !checked_rst_n || ((abort_ring & ring_enable) == '0));
  generate
    for (genvar s = 0; s < `KL_SLOTS; s++) begin : g_slot
      a_held_released :
      assert property (held_job[s] && !load_pending[s] |=> !held_job[s]);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Job accounting, the properties of the job queue proof run in simulation.
  // A shadow counts the jobs each ring accepts and the records it ends, and
  // keeps the cookie and index of each job in flight by ring and store slot.

  localparam int SLOT_W = `KL_TAG_W;

  logic [2:0] desc_owed_reg;
  logic [1:0] cpl_req_owed_reg;
  logic [1:0] cpl_data_owed_reg;

  wire desc_request = m_desc_rreq_valid && m_desc_rreq_ready;
  wire desc_beat = m_desc_rdata_valid && m_desc_rdata_ready;
  wire cpl_request = m_cpl_wreq_valid && m_cpl_wreq_ready;
  wire cpl_beat = m_cpl_wdata_valid && m_cpl_wdata_ready;

  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      desc_owed_reg     <= '0;
      cpl_req_owed_reg  <= '0;
      cpl_data_owed_reg <= '0;
    end else begin
      desc_owed_reg     <= desc_owed_reg + (desc_request ? 3'd2 : 3'd0) - 3'(desc_beat);
      cpl_req_owed_reg  <= cpl_req_owed_reg + 2'(cpl_request) - 2'(m_cpl_wdone_valid);
      cpl_data_owed_reg <= cpl_data_owed_reg + 2'(cpl_beat) - 2'(m_cpl_wdone_valid);
    end
  end

  logic [31:0] shadow_cookie_reg;
  logic shadow_err_reg;
  always_ff @(posedge clk) begin
    if (desc_request) shadow_err_reg <= 1'b0;
    else if (desc_beat && m_desc_rdata_err) shadow_err_reg <= 1'b1;
    if (desc_beat && desc_owed_reg == 3'd2) shadow_cookie_reg <= desc_cookie;
  end

  logic [`KL_TAG_W-1:0] accept_tag;
  always_comb begin
    accept_tag = '0;
    for (int tag = 0; tag < JOBS; tag++) if (free_pick[tag]) accept_tag = tag[`KL_TAG_W-1:0];
  end

  wire [RINGS-1:0] ring_ended = ring_cpl_written | ring_drop;
  wire record_end = (ring_ended != '0);
  logic [`KL_RING_W-1:0] record_ring;
  always_comb begin
    record_ring = '0;
    for (int ring = 0; ring < RINGS; ring++)
    if (ring_ended[ring]) record_ring = ring[`KL_RING_W-1:0];
  end

  logic [SEQ_W-1:0] accepted_reg[RINGS];
  logic [SEQ_W-1:0] recorded_reg[RINGS];
  logic [31:0] cookie_of_reg[RINGS][JOBS];
  logic [`KL_LEN_W-1:0] index_of_reg[RINGS][JOBS];

  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        accepted_reg[ring] <= '0;
        recorded_reg[ring] <= '0;
      end
    end else begin
      if (record_end) recorded_reg[record_ring] <= recorded_reg[record_ring] + 1'b1;
      if (accept) accepted_reg[fetch_ring] <= accepted_reg[fetch_ring] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      cookie_of_reg[fetch_ring][accepted_reg[fetch_ring][SLOT_W-1:0]] <=
          shadow_err_reg ? 32'd0 : shadow_cookie_reg;
      index_of_reg[fetch_ring][accepted_reg[fetch_ring][SLOT_W-1:0]] <= fetch_index;
    end
  end

  // jobs in flight per ring, and a job's place in its ring from its store slot
  logic [SEQ_W-1:0] flight[RINGS];
  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) flight[ring] = accepted_reg[ring] - recorded_reg[ring];
  end

  // Sampled values reach a function in an assertion only as arguments, so
  // the ring's record count is passed in.
  function automatic logic [SEQ_W-1:0] place(input logic [SLOT_W-1:0] store_slot,
                                             input logic [SLOT_W-1:0] next_record);
    logic [SLOT_W-1:0] distance;
    distance = store_slot - next_record;
    return SEQ_W'(distance);
  endfunction

  wire [SLOT_W-1:0] next_slot = recorded_reg[cpl_ring_reg][SLOT_W-1:0];

  a_accept_room :
  assert property (accept |-> free_pick != '0 && !busy[accept_tag] && flight[fetch_ring] < 3'd4);

  a_record_in_flight :
  assert property (record_end |-> $onehot(
      ring_ended
  ) && (ring_cpl_written & ring_drop) == '0 && flight[record_ring] != '0);

  a_record_in_order :
  assert property (record_end |-> cpl_ring_reg == record_ring &&
                   cpl_slot_reg == recorded_reg[record_ring][SLOT_W-1:0]);

  a_written_on_response :
  assert property (ring_cpl_written != '0 |-> m_cpl_wdone_valid && !m_cpl_wdone_err);

  a_record_fields :
  assert property (m_cpl_wdata_valid |->
                   m_cpl_wdata[31:0] == cookie_of_reg[cpl_ring_reg][next_slot] &&
                   m_cpl_wdata[95:80] == index_of_reg[cpl_ring_reg][next_slot]);

  // Every job in flight is held by one active entry or waits as one record
  // in its ring's store, at its own slot.
  generate
    for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_count
      logic [SEQ_W-1:0] held;
      always_comb begin
        held = '0;
        for (int tag = 0; tag < JOBS; tag++) begin
          if (busy[tag] && e_ring[tag] == ring[`KL_RING_W-1:0]) held = held + 1'b1;
        end
        for (int slot = 0; slot < JOBS; slot++) begin
          if (present_reg[ring*JOBS+slot]) held = held + 1'b1;
        end
      end

      a_ring_count :
      assert property (ring_jobs[ring*3+:3] == flight[ring] && flight[ring] <= 3'd4 &&
                       held == flight[ring]);

      for (genvar slot = 0; slot < JOBS; slot++) begin : g_store
        localparam int RECORD = ring * JOBS + slot;
        wire [SEQ_W-1:0] store_place = place(slot, recorded_reg[ring][SLOT_W-1:0]);

        a_store_fields :
        assert property (present_reg[RECORD] |->
                         store_place < flight[ring] &&
                         store_cookie[RECORD*32+:32] == cookie_of_reg[ring][slot] &&
                         store_index[RECORD*`KL_LEN_W+:`KL_LEN_W] == index_of_reg[ring][slot]);
      end
    end

    for (genvar tag = 0; tag < JOBS; tag++) begin : g_entry
      wire [4:0] phase = {in_held[tag], in_check[tag], in_ready[tag], in_run[tag], in_done[tag]};
      wire [SLOT_W-1:0] slot = e_store_slot[tag*SLOT_W+:SLOT_W];
      wire [`KL_RING_W-1:0] ring = e_ring[tag];
      wire [SEQ_W-1:0] entry_place = place(slot, recorded_reg[ring][SLOT_W-1:0]);
      wire unit_done = (load_done && s_load_done_tag == tag) ||
          (enc_done && s_enc_done_tag == tag) || (dec_done && s_dec_done_tag == tag);

      a_entry_fields :
      assert property (busy[tag] |->
                       cookie_of_reg[ring][slot] == e_cookie[tag*32+:32] &&
                       index_of_reg[ring][slot] == e_index[tag*`KL_LEN_W+:`KL_LEN_W] &&
                       entry_place < flight[ring] && !present_reg[{ring, slot}] && phase != '0);

      // an entry is free once its job is no longer active
      a_entry_freed :
      assert property (in_done[tag] |=> !busy[tag]);
      a_unit_done_frees :
      assert property (checked_rst_n && unit_done |=> in_done[tag] ##1 !busy[tag]);

      for (genvar other = 0; other < JOBS; other++) begin : g_pair
        if (other != tag) begin : g_distinct
          wire [SLOT_W-1:0] other_slot = e_store_slot[other*SLOT_W+:SLOT_W];
          wire [ SEQ_W-1:0] other_place = place(other_slot, recorded_reg[ring][SLOT_W-1:0]);

          a_age_place :
          assert property (busy[tag] && busy[other] && ring == e_ring[other] |->
                           slot != other_slot &&
                           e_older[tag*JOBS+other] == (other_place < entry_place));
        end
      end
    end
  endgenerate

  a_record_head :
  assert property (cpl_state_reg != C_IDLE |->
                   present_reg[{cpl_ring_reg, cpl_slot_reg}] && cpl_slot_reg == next_slot &&
                   cpl_state_reg <= C_DROP);

  a_record_built :
  assert property (cpl_state_reg == C_SEND || cpl_state_reg == C_WAIT |->
                   record_cookie == cookie_of_reg[cpl_ring_reg][cpl_slot_reg] &&
                   record_index == index_of_reg[cpl_ring_reg][cpl_slot_reg]);

  a_record_owed :
  assert property ((cpl_state_reg == C_SEND) ?
                   (cpl_req_owed_reg == 2'(!cpl_wreq_valid_reg) &&
                    cpl_data_owed_reg == 2'(!cpl_wdata_valid_reg) &&
                    (cpl_wreq_valid_reg || cpl_wdata_valid_reg)) :
                   (cpl_state_reg == C_WAIT) ?
                   (cpl_req_owed_reg == 2'd1 && cpl_data_owed_reg == 2'd1 &&
                    !cpl_wreq_valid_reg && !cpl_wdata_valid_reg) :
                   (cpl_req_owed_reg == '0 && cpl_data_owed_reg == '0 &&
                    !cpl_wreq_valid_reg && !cpl_wdata_valid_reg));

  a_fetch_owed :
  assert property (fetch_state_reg <= F_SETTLE && rreq_valid_reg == (fetch_state_reg == F_REQ) &&
                   desc_owed_reg ==
                       ((fetch_state_reg == F_DATA) ? (beat_reg ? 3'd1 : 3'd2) : 3'd0) &&
                   (fetch_state_reg != F_REQ || (!beat_reg && !fetch_err_reg)));

  a_fetch_room :
  assert property (fetch_state_reg == F_REQ || fetch_state_reg == F_DATA ||
                   fetch_state_reg == F_ACCEPT |-> busy != '1 && flight[fetch_ring] < 3'd4);

  a_fetch_fields :
  assert property (fetch_state_reg == F_ACCEPT || (fetch_state_reg == F_DATA && beat_reg) |->
                   shadow_cookie_reg == d_cookie_reg && shadow_err_reg == fetch_err_reg);

  a_fetch_clean :
  assert property (fetch_state_reg == F_DATA && !beat_reg |->
                   shadow_err_reg == fetch_err_reg && !fetch_err_reg);

  // A coded job is dispatched only on a passed check of its own. The check
  // stays with the job it was started for even when that job is aborted and
  // its entry is allocated again before the check ends.
  logic [`KL_TAG_W-1:0] check_owner_reg;
  logic check_live_reg;
  logic [JOBS-1:0] check_passed_reg;
  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      check_live_reg   <= 1'b0;
      check_passed_reg <= '0;
    end else begin
      if (check_done && check_live_reg && in_check[check_owner_reg] && check_status == `KL_ST_OK)
        check_passed_reg[check_owner_reg] <= 1'b1;
      if (check_start) begin
        check_owner_reg <= check_tag;
        check_live_reg  <= 1'b1;
      end else if (check_done) begin
        check_live_reg <= 1'b0;
      end
      if (accept) begin
        check_passed_reg[accept_tag] <= 1'b0;
        if (accept_tag == check_owner_reg) check_live_reg <= 1'b0;
      end
    end
  end

  a_check_done_tag :
  assert property (check_done |-> check_done_tag == check_owner_reg);

  a_dispatch_own_check :
  assert property (disp_launch && (unit_choice[1] || unit_choice[2]) |->
                   check_passed_reg[launch_tag]);

  // While a ring is halted by a failed record write, none of its records is
  // sent, those of jobs accepted during the halt included.
  logic [RINGS-1:0] write_halt_reg;
  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      write_halt_reg <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (cpl_fail && cpl_ring_reg == ring[`KL_RING_W-1:0]) write_halt_reg[ring] <= 1'b1;
        else if (!ring_halted[ring]) write_halt_reg[ring] <= 1'b0;
      end
    end
  end

  a_no_record_after_write_halt :
  assert property (cpl_state_reg == C_SEND |->
                   !(write_halt_reg[cpl_ring_reg] && ring_halted[cpl_ring_reg]));

  // each ring's halt names its own cause
  generate
    for (genvar ring = 0; ring < RINGS; ring++) begin : g_halt_cause
      a_halt_cause :
      assert property (ring_halt_set[ring] |-> (ring_fetch_halt[ring] ?
                       (accept && fetch_err_reg && fetch_ring == ring) :
                       (cpl_fail && cpl_ring_reg == ring)));
    end
  endgenerate

  c_four_in_flight :
  cover property (record_end && flight[record_ring] == 3'd4);
  c_drop :
  cover property (cpl_state_reg == C_DROP);
  c_held :
  cover property (held_job != '0);
  c_abort :
  cover property (abort_ring != '0);

endmodule

bind kl_regs_jobq kl_regs_jobq_chk u_kl_regs_jobq_chk (
    .*,
    .cpl_state_reg      (u_record.cpl_state_reg),
    .cpl_grant          (u_record.cpl_grant),
    .fetch_state_reg    (u_fetch.fetch_state_reg),
    .fetch_err_reg      (u_fetch.fetch_err_reg),
    .beat_reg           (u_fetch.beat_reg),
    .rreq_valid_reg     (u_fetch.rreq_valid_reg),
    .d_cookie_reg       (u_fetch.d_cookie_reg),
    .desc_cookie        (m_desc_rdata[63:32]),
    .cpl_ring_reg       (u_record.cpl_ring_reg),
    .cpl_slot_reg       (u_record.cpl_slot_reg),
    .record_cookie      (u_record.cpl_record_reg[31:0]),
    .record_index       (u_record.cpl_record_reg[95:80]),
    .cpl_wreq_valid_reg (u_record.cpl_wreq_valid_reg),
    .cpl_wdata_valid_reg(u_record.cpl_wdata_valid_reg),
    .present_reg        (u_record.present_reg),
    .store_cookie       (u_record.store_cookie),
    .store_index        (u_record.store_index),
    .cpl_fail           (u_record.cpl_fail)
);
