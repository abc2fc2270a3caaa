// Assertions for kl_output
`include "kl_defs.vh"

module kl_output_chk (
    input clk,
    input rst_n,
    input s_out_job_valid,
    input s_out_job_ready,
    input [`KL_TAG_W-1:0] s_out_job_tag,
    input [`KL_RING_W-1:0] s_out_job_ring,
    input [`KL_STATUS_W-1:0] s_out_job_status,
    input [`KL_ITER_W-1:0] s_out_job_iterations,
    input [`KL_WEIGHT_W-1:0] s_out_job_weight,
    input [`KL_RINGS-1:0] abort_ring,
    input dec_rd_en,
    input dec_release_valid,
    input m_res_wreq_valid,
    input m_res_wreq_ready,
    input [`KL_ADDR_W-1:0] m_res_wreq_addr,
    input [`KL_LEN_W-1:0] m_res_wreq_beats,
    input m_res_wdata_valid,
    input m_res_wdata_ready,
    input [`KL_AXI_DW-1:0] m_res_wdata,
    input [`KL_AXI_SW-1:0] m_res_wstrb,
    input m_done_valid,
    input m_done_ready,
    input [`KL_TAG_W-1:0] m_done_tag,
    input [`KL_STATUS_W-1:0] m_done_status,
    input [`KL_ITER_W-1:0] m_done_iterations,
    input [`KL_WEIGHT_W-1:0] m_done_weight,
    input [`KL_CRC_W-1:0] m_done_crc,
    input m_done_crc_checked,
    input m_done_crc_ok,
    input [2:0] state_reg,
    input push_beat,
    input beat_fifo_ready,
    input crc_on,
    input [`KL_AXI_DW-1:0] push_data,
    input crc_beat_valid_reg,
    input crc_last_reg,
    input [13:0] total_bits_reg,
    input [7:0] beats_reg,
    input [7:0] beats_sent_reg,
    input [7:0] beats_out_reg
);

  `include "kl_chk_start.svh"

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_STREAM = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [`KL_STATUS_W-1:0] STATUS_OK = `KL_ST_OK;
  localparam [`KL_STATUS_W-1:0] STATUS_NOT_CONVERGED = `KL_ST_NOT_CONVERGED;
  localparam [`KL_STATUS_W-1:0] STATUS_DMA_WRITE_ERR = `KL_ST_DMA_WRITE_ERR;
  localparam [`KL_STATUS_W-1:0] STATUS_ABORTED = `KL_ST_ABORTED;

  // handshakes
  a_job_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (checked_rst_n && s_out_job_valid && !s_out_job_ready) |=> (s_out_job_valid && $stable(
      s_out_job_tag
  ) && $stable(
      s_out_job_status
  )))
  else $error("kl_output: job changed while stalled");

  a_wreq_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (checked_rst_n && m_res_wreq_valid && !m_res_wreq_ready) |=> (m_res_wreq_valid && $stable(
      m_res_wreq_addr
  ) && $stable(
      m_res_wreq_beats
  )))
  else $error("kl_output: write request changed while stalled");

  a_wdata_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (checked_rst_n && m_res_wdata_valid && !m_res_wdata_ready) |=> (m_res_wdata_valid && $stable(
      m_res_wdata
  ) && $stable(
      m_res_wstrb
  )))
  else $error("kl_output: write data changed while stalled");

  a_done_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (checked_rst_n && m_done_valid && !m_done_ready) |=> (m_done_valid && $stable(
      m_done_tag
  ) && $stable(
      m_done_status
  )))
  else $error("kl_output: completion changed while stalled");

  // beat FIFO never overruns
  a_beat_room :
  assert property (@(posedge clk) disable iff (!checked_rst_n) push_beat |-> beat_fifo_ready)
  else $error("kl_output: beat pushed into a full FIFO");

  // the CRC steps once for every beat of the job, and only while streaming
  logic [7:0] crc_steps_reg;

  always @(posedge clk) begin
    if (state_reg == ST_SETUP) crc_steps_reg <= 8'd0;
    else if (crc_beat_valid_reg) crc_steps_reg <= crc_steps_reg + 8'd1;
  end

  a_crc_step_window :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      crc_beat_valid_reg |-> (state_reg == ST_STREAM && crc_on))
  else $error("kl_output: CRC step outside a CRC job's stream");

  a_crc_steps :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (state_reg == ST_DRAIN && crc_on) |-> crc_steps_reg == beats_reg)
  else $error("kl_output: CRC took %0d beats of %0d", crc_steps_reg, beats_reg);

  a_crc_last :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      crc_last_reg |-> (crc_beat_valid_reg && crc_steps_reg + 8'd1 == beats_reg))
  else $error("kl_output: CRC last beat flag on beat %0d of %0d", crc_steps_reg, beats_reg);

  // The check runs over whole beats, so the bits past the stream's end in
  // the last beat must be zero.
  wire [13:0] last_beat_bits = total_bits_reg - {beats_reg[6:0] - 7'd1, 7'd0};

  a_crc_tail_zero :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (push_beat && beats_out_reg + 8'd1 == beats_reg) |->
      (push_data >> last_beat_bits) == '0)
  else $error("kl_output: last beat has stream bits past bit %0d", last_beat_bits);

  // exactly the requested beats
  a_beats_made :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (state_reg == ST_STREAM) |-> (beats_out_reg <= beats_reg && beats_sent_reg <= beats_out_reg))
  else $error("kl_output: more beats than requested");

  // decision reads only while streaming
  a_read_window :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      dec_rd_en |-> (state_reg == ST_STREAM))
  else $error("kl_output: decision read outside a job");

  // one release a job, before the next job is taken
  a_release_once :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      dec_release_valid |=> !dec_release_valid)
  else $error("kl_output: release held for two cycles");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (state_reg == ST_IDLE) |-> (!m_res_wreq_valid && !m_res_wdata_valid && !m_done_valid))
  else $error("kl_output: activity while idle");

  // the job in the unit, as taken
  wire job_take = s_out_job_valid && s_out_job_ready;
  wire done_take = m_done_valid && m_done_ready;

  logic held_reg;
  logic [`KL_TAG_W-1:0] held_tag_reg;
  logic [`KL_STATUS_W-1:0] held_status_reg;
  logic held_aborted_reg;
  logic [`KL_ITER_W-1:0] held_iterations_reg;
  logic [`KL_WEIGHT_W-1:0] held_weight_reg;

  always @(posedge clk) begin
    if (!checked_rst_n) held_reg <= 1'b0;
    else if (job_take) held_reg <= 1'b1;
    else if (done_take) held_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (job_take) begin
      held_tag_reg        <= s_out_job_tag;
      held_status_reg     <= s_out_job_status;
      held_aborted_reg    <= abort_ring[s_out_job_ring];
      held_iterations_reg <= s_out_job_iterations;
      held_weight_reg     <= s_out_job_weight;
    end
  end

  wire held_decoded = !held_aborted_reg &&
      (held_status_reg == STATUS_OK || held_status_reg == STATUS_NOT_CONVERGED);

  // one completion a job
  a_done_held :
  assert property (@(posedge clk) disable iff (!checked_rst_n) m_done_valid |-> held_reg)
  else $error("kl_output: completion with no job taken");

  a_ready_empty :
  assert property (@(posedge clk) disable iff (!checked_rst_n) s_out_job_ready |-> !held_reg)
  else $error("kl_output: new job taken before the last one completed");

  // status follows the decoder
  a_ok_from_ok :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (m_done_valid && m_done_status == STATUS_OK) |-> held_decoded && held_status_reg == STATUS_OK)
  else $error("kl_output: OK for a job that arrived with status %0d", held_status_reg);

  a_not_converged_kept :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (m_done_valid && held_decoded && held_status_reg == STATUS_NOT_CONVERGED) |->
      m_done_status == STATUS_NOT_CONVERGED || m_done_status == STATUS_DMA_WRITE_ERR)
  else $error("kl_output: NOT_CONVERGED job completed with status %0d", m_done_status);

  a_error_kept :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (m_done_valid && !held_aborted_reg && !held_decoded) |-> m_done_status == held_status_reg)
  else $error("kl_output: error status %0d completed as %0d", held_status_reg, m_done_status);

  a_aborted :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      (m_done_valid && held_aborted_reg) |-> m_done_status == STATUS_ABORTED)
  else $error("kl_output: job of an aborted ring completed with status %0d", m_done_status);

  a_fields_kept :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_done_valid |-> m_done_tag == held_tag_reg && m_done_iterations == held_iterations_reg &&
      m_done_weight == held_weight_reg)
  else $error("kl_output: completion tag, iterations or weight differ from the job");

  // the three CRC fields are filled together, and never beside a write error
  a_crc_fields_agree :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_done_valid |-> (m_done_crc_checked ? m_done_status != STATUS_DMA_WRITE_ERR :
                      (m_done_crc == '0 && !m_done_crc_ok)))
  else $error("kl_output: CRC fields disagree beside status %0d", m_done_status);

endmodule

bind kl_output kl_output_chk u_kl_output_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_out_job_valid     (s_out_job_valid),
    .s_out_job_ready     (s_out_job_ready),
    .s_out_job_tag       (s_out_job_tag),
    .s_out_job_ring      (s_out_job_ring),
    .s_out_job_status    (s_out_job_status),
    .s_out_job_iterations(s_out_job_iterations),
    .s_out_job_weight    (s_out_job_weight),
    .abort_ring          (abort_ring),
    .dec_rd_en           (dec_rd_en),
    .dec_release_valid   (dec_release_valid),
    .m_res_wreq_valid    (m_res_wreq_valid),
    .m_res_wreq_ready    (m_res_wreq_ready),
    .m_res_wreq_addr     (m_res_wreq_addr),
    .m_res_wreq_beats    (m_res_wreq_beats),
    .m_res_wdata_valid   (m_res_wdata_valid),
    .m_res_wdata_ready   (m_res_wdata_ready),
    .m_res_wdata         (m_res_wdata),
    .m_res_wstrb         (m_res_wstrb),
    .m_done_valid        (m_done_valid),
    .m_done_ready        (m_done_ready),
    .m_done_tag          (m_done_tag),
    .m_done_status       (m_done_status),
    .m_done_iterations   (m_done_iterations),
    .m_done_weight       (m_done_weight),
    .m_done_crc          (m_done_crc),
    .m_done_crc_checked  (m_done_crc_checked),
    .m_done_crc_ok       (m_done_crc_ok),
    .state_reg           (state_reg),
    .push_beat           (push_beat),
    .beat_fifo_ready     (beat_fifo_ready),
    .crc_on              (crc_on),
    .push_data           (push_data),
    .crc_beat_valid_reg  (crc_beat_valid_reg),
    .crc_last_reg        (crc_last_reg),
    .total_bits_reg      (total_bits_reg),
    .beats_reg           (beats_reg),
    .beats_sent_reg      (beats_sent_reg),
    .beats_out_reg       (beats_out_reg)
);
