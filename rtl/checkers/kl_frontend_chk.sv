// Bound checker of kl_frontend
`include "kl_defs.vh"

module kl_frontend_chk #(
    parameter integer LANES = 16,
    parameter integer SYM_W = $clog2(`KL_N_MAX),
    parameter integer GF_M_MAX = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                  s_job_valid,
    input logic                  s_job_ready,
    input logic [ `KL_TAG_W-1:0] s_job_tag,
    input logic [`KL_SLOT_W-1:0] s_job_slot,
    input logic [ `KL_LEN_W-1:0] s_job_e,
    input logic [`KL_ADDR_W-1:0] s_job_src,
    input logic [ `KL_SLOTS-1:0] prof_busy,

    input logic                  m_ft_req_valid,
    input logic                  m_ft_req_ready,
    input logic [`KL_SLOT_W-1:0] m_ft_req_slot,

    input logic                  m_smp_rreq_valid,
    input logic                  m_smp_rreq_ready,
    input logic [`KL_ADDR_W-1:0] m_smp_rreq_addr,
    input logic [ `KL_LEN_W-1:0] m_smp_rreq_beats,
    input logic                  m_hrd_rreq_valid,
    input logic                  m_hrd_rreq_ready,
    input logic [`KL_ADDR_W-1:0] m_hrd_rreq_addr,
    input logic [ `KL_LEN_W-1:0] m_hrd_rreq_beats,
    input logic                  m_smp_rdata_valid,
    input logic                  m_smp_rdata_ready,
    input logic                  m_smp_rdata_last,
    input logic                  m_hrd_rdata_valid,
    input logic                  m_hrd_rdata_ready,
    input logic                  m_hrd_rdata_last,
    input logic                  m_hwr_wreq_valid,
    input logic                  m_hwr_wreq_ready,
    input logic [`KL_ADDR_W-1:0] m_hwr_wreq_addr,
    input logic [ `KL_LEN_W-1:0] m_hwr_wreq_beats,
    input logic                  m_hwr_wdata_valid,
    input logic                  m_hwr_wdata_ready,
    input logic [`KL_AXI_DW-1:0] m_hwr_wdata,
    input logic                  m_hwr_wdone_valid,

    input logic [LANES-1:0] ch_rd_en,
    input logic             ch_rd_half,

    input logic                    m_fe_job_valid,
    input logic                    m_fe_job_ready,
    input logic [   `KL_TAG_W-1:0] m_fe_job_tag,
    input logic                    m_fe_job_half,
    input logic [`KL_STATUS_W-1:0] m_fe_job_status,
    input logic                    ch_release_valid,
    input logic                    ch_release_half,
    input logic                    busy,

    // internal
    input logic                   filling,
    input logic                   fill_half,
    input logic [ `KL_SLOT_W-1:0] fill_slot,
    input logic                   tables_ready,
    input logic [            3:0] wr_valid,
    input logic [    4*SYM_W-1:0] wr_sym,
    input logic [4*`KL_LEN_W-1:0] wr_index,
    input logic                   beat_push,
    input logic                   beat_room,
    input logic [ `KL_GF_M_W-1:0] job_m,
    input logic [  `KL_LEN_W-1:0] job_e,
    input logic [            6:0] sample_count,
    input logic                   harq_beat,
    input logic                   harq_last,
    input logic                   init_last
);

  `include "kl_chk_start.svh"

  localparam integer LANE_W = $clog2(LANES);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  // handshakes hold until taken
  a_job_hold :
  assert property (checked_rst_n && s_job_valid && !s_job_ready |=> s_job_valid && $stable(
      {s_job_tag, s_job_slot, s_job_e, s_job_src}
  ));
  a_ft_req_hold :
  assert property (checked_rst_n && m_ft_req_valid && !m_ft_req_ready |=>
                   m_ft_req_valid && $stable(m_ft_req_slot));
  a_smp_req_hold :
  assert property (checked_rst_n && m_smp_rreq_valid && !m_smp_rreq_ready |=>
                   m_smp_rreq_valid && $stable(
      {m_smp_rreq_addr, m_smp_rreq_beats}
  ));
  a_hrd_req_hold :
  assert property (checked_rst_n && m_hrd_rreq_valid && !m_hrd_rreq_ready |=>
                   m_hrd_rreq_valid && $stable(
      {m_hrd_rreq_addr, m_hrd_rreq_beats}
  ));
  a_hwr_req_hold :
  assert property (checked_rst_n && m_hwr_wreq_valid && !m_hwr_wreq_ready |=>
                   m_hwr_wreq_valid && $stable(
      {m_hwr_wreq_addr, m_hwr_wreq_beats}
  ));
  a_hwr_data_hold :
  assert property (checked_rst_n && m_hwr_wdata_valid && !m_hwr_wdata_ready |=>
                   m_hwr_wdata_valid && $stable(
      m_hwr_wdata
  ));
  a_fe_job_hold :
  assert property (checked_rst_n && m_fe_job_valid && !m_fe_job_ready |=> m_fe_job_valid && $stable(
      {m_fe_job_tag, m_fe_job_half, m_fe_job_status}
  ));

  // channel halves
  logic [1:0] decoder_owns;

  always_ff @(posedge clk) begin
    if (!checked_rst_n) decoder_owns <= 2'b00;
    else begin
      if (m_fe_job_valid && m_fe_job_ready) decoder_owns[m_fe_job_half] <= 1'b1;
      if (ch_release_valid) decoder_owns[ch_release_half] <= 1'b0;
    end
  end

  a_decoder_reads_own_half :
  assert property (|ch_rd_en |-> !(filling && ch_rd_half == fill_half));
  a_release_owned_half :
  assert property (ch_release_valid |-> decoder_owns[ch_release_half]);
  a_fill_not_decoder_half :
  assert property (filling |-> !decoder_owns[fill_half]);

  // tables present before samples, no reload of the job's slot meanwhile
  a_tables_before_samples :
  assert property (m_smp_rreq_valid |-> tables_ready);
  a_slot_not_reloading :
  assert property (filling |-> !prof_busy[fill_slot]);

  // HARQ reads wait for every earlier HARQ write
  logic hwr_outstanding;

  always_ff @(posedge clk) begin
    if (!checked_rst_n) hwr_outstanding <= 1'b0;
    else if (m_hwr_wreq_valid && m_hwr_wreq_ready) hwr_outstanding <= 1'b1;
    else if (m_hwr_wdone_valid) hwr_outstanding <= 1'b0;
  end

  a_harq_read_after_write :
  assert property (m_hrd_rreq_valid |-> !hwr_outstanding);
  a_one_harq_write :
  assert property (m_hwr_wreq_valid |-> !hwr_outstanding);
  a_beat_fifo_room :
  assert property (beat_push |-> beat_room);

  // m samples a symbol, m of the build, and a sample buffer of 64 nibbles
  a_job_field :
  assert property (filling |-> job_m >= 3'd2 && int'(job_m) <= GF_M_MAX);

  // Read beats are taken as they arrive. A job asks for all of its sample
  // beats, in requests of at most two bursts, unless it stops early.
  a_smp_take :
  assert property (m_smp_rdata_valid |-> m_smp_rdata_ready);
  a_hrd_take :
  assert property (m_hrd_rdata_valid |-> m_hrd_rdata_ready);
  a_smp_req_size :
  assert property (m_smp_rreq_valid |-> int'(m_smp_rreq_beats) <= 2 * `KL_BURST_MAX);
  a_hrd_req_size :
  assert property (m_hrd_rreq_valid |-> int'(m_hrd_rreq_beats) <= 2 * `KL_BURST_MAX);

  int smp_asked;
  int smp_run;
  int hrd_run;

  always_ff @(posedge clk) begin
    if (!checked_rst_n || (s_job_valid && s_job_ready)) smp_asked <= 0;
    else if (m_smp_rreq_valid && m_smp_rreq_ready) smp_asked <= smp_asked + int'(m_smp_rreq_beats);
  end

  a_sample_beats :
  assert property (m_fe_job_valid && m_fe_job_status == `KL_ST_OK |->
      smp_asked == (int'(job_e) * int'(job_m) + 31) / 32);

  // the last HARQ beat fills the last chunk of the half
  a_harq_last :
  assert property (harq_beat && harq_last |-> init_last);

  // the DMA marks the end of each request
  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      smp_run <= 0;
      hrd_run <= 0;
    end else begin
      if (m_smp_rdata_valid && m_smp_rdata_ready) smp_run <= m_smp_rdata_last ? 0 : smp_run + 1;
      if (m_hrd_rdata_valid && m_hrd_rdata_ready) hrd_run <= m_hrd_rdata_last ? 0 : hrd_run + 1;
    end
  end

  a_smp_request_end :
  assert property (smp_run < 2 * `KL_BURST_MAX);
  a_hrd_request_end :
  assert property (hrd_run < 2 * `KL_BURST_MAX);
  a_sample_buffer :
  assert property (sample_count <= 7'd64);

  // idle means nothing in flight
  a_idle_quiet :
  assert property (!busy |-> !(m_smp_rreq_valid || m_hrd_rreq_valid || m_hwr_wreq_valid ||
                              m_hwr_wdata_valid || m_fe_job_valid || m_ft_req_valid || |wr_valid));

  // single-expression forms for formal tools
  a_f_decoder_half :
  assert property (@(posedge clk)
      !checked_rst_n || !(|ch_rd_en && filling && ch_rd_half == fill_half));
  a_f_harq_order :
  assert property (@(posedge clk) !checked_rst_n || !(m_hrd_rreq_valid && hwr_outstanding));
  a_f_tables :
  assert property (@(posedge clk) !checked_rst_n || !m_smp_rreq_valid || tables_ready);
  a_f_release :
  assert property (@(posedge clk)
      !checked_rst_n || !ch_release_valid || decoder_owns[ch_release_half]);

  // one combine write per bank and cycle
  function automatic int bank_writes(input logic [3:0] valid, input logic [4*SYM_W-1:0] sym,
                                     input logic [LANE_W-1:0] bank);
    int count = 0;
    for (int k = 0; k < 4; k++) begin
      if (valid[k] && sym[k*SYM_W+:LANE_W] == bank) count++;
    end
    return count;
  endfunction

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    a_one_write_per_bank :
    assert property (bank_writes(wr_valid, wr_sym, LANE_W'(bank)) <= 1);
  end

  // combines of a symbol in transmission order
  int last_index[`KL_N_MAX];

  always_ff @(posedge clk) begin
    if (!checked_rst_n || (s_job_valid && s_job_ready)) begin
      for (int v = 0; v < `KL_N_MAX; v++) last_index[v] <= -1;
    end else begin
      for (int k = 0; k < 4; k++) begin
        if (wr_valid[k]) begin
          automatic int v = int'(wr_sym[k*SYM_W+:SYM_W]);
          automatic int i = int'(wr_index[k*`KL_LEN_W+:`KL_LEN_W]);
          a_combine_order :
          assert (i > last_index[v])
          else $error("symbol %0d combined with index %0d after %0d", v, i, last_index[v]);
          last_index[v] <= i;
        end
      end
    end
  end

endmodule

bind kl_frontend kl_frontend_chk #(
    .LANES   (LANES),
    .GF_M_MAX(GF_M_MAX)
) u_kl_frontend_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_job_valid      (s_job_valid),
    .s_job_ready      (s_job_ready),
    .s_job_tag        (s_job_tag),
    .s_job_slot       (s_job_slot),
    .s_job_e          (s_job_e),
    .s_job_src        (s_job_src),
    .prof_busy        (prof_busy),
    .m_ft_req_valid   (m_ft_req_valid),
    .m_ft_req_ready   (m_ft_req_ready),
    .m_ft_req_slot    (m_ft_req_slot),
    .m_smp_rreq_valid (m_smp_rreq_valid),
    .m_smp_rreq_ready (m_smp_rreq_ready),
    .m_smp_rreq_addr  (m_smp_rreq_addr),
    .m_smp_rreq_beats (m_smp_rreq_beats),
    .m_hrd_rreq_valid (m_hrd_rreq_valid),
    .m_hrd_rreq_ready (m_hrd_rreq_ready),
    .m_hrd_rreq_addr  (m_hrd_rreq_addr),
    .m_hrd_rreq_beats (m_hrd_rreq_beats),
    .m_smp_rdata_valid(m_smp_rdata_valid),
    .m_smp_rdata_ready(m_smp_rdata_ready),
    .m_smp_rdata_last (m_smp_rdata_last),
    .m_hrd_rdata_valid(m_hrd_rdata_valid),
    .m_hrd_rdata_ready(m_hrd_rdata_ready),
    .m_hrd_rdata_last (m_hrd_rdata_last),
    .m_hwr_wreq_valid (m_hwr_wreq_valid),
    .m_hwr_wreq_ready (m_hwr_wreq_ready),
    .m_hwr_wreq_addr  (m_hwr_wreq_addr),
    .m_hwr_wreq_beats (m_hwr_wreq_beats),
    .m_hwr_wdata_valid(m_hwr_wdata_valid),
    .m_hwr_wdata_ready(m_hwr_wdata_ready),
    .m_hwr_wdata      (m_hwr_wdata),
    .m_hwr_wdone_valid(m_hwr_wdone_valid),
    .ch_rd_en         (ch_rd_en),
    .ch_rd_half       (ch_rd_half),
    .m_fe_job_valid   (m_fe_job_valid),
    .m_fe_job_ready   (m_fe_job_ready),
    .m_fe_job_tag     (m_fe_job_tag),
    .m_fe_job_half    (m_fe_job_half),
    .m_fe_job_status  (m_fe_job_status),
    .ch_release_valid (ch_release_valid),
    .ch_release_half  (ch_release_half),
    .busy             (busy),
    .filling          (state_reg != 3'd0),
    .fill_half        (fill_half_reg),
    .fill_slot        (slot_reg),
    .tables_ready     (tables_ready),
    .wr_valid         (obs_wr_valid),
    .wr_sym           (obs_wr_sym),
    .wr_index         (obs_wr_index),
    .beat_push        (rb_push),
    .beat_room        (fifo_ready),
    .job_m            (gf_m_reg),
    .job_e            (e_reg),
    .sample_count     (u_chan.count_reg),
    .harq_beat        (hrd_valid && hrd_part_last),
    .harq_last        (hrd_last),
    .init_last        (init_last)
);
