// Formal harness for kl_output: the completion keeps the decoder's verdict
`include "kl_defs.vh"

module kl_output_fv #(
    parameter integer LANES  = 8,
    parameter integer EDGES  = 2048,
    parameter integer MSG_W  = 4,
    parameter integer SYM_AW = $clog2(`KL_N_MAX / LANES),
    parameter integer GF_M_MAX = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                    out_job_valid,
    input logic [   `KL_TAG_W-1:0] out_job_tag,
    input logic [  `KL_RING_W-1:0] out_job_ring,
    input logic [  `KL_SLOT_W-1:0] out_job_slot,
    input logic [`KL_STATUS_W-1:0] out_job_status,
    input logic [  `KL_ITER_W-1:0] out_job_iterations,
    input logic [`KL_WEIGHT_W-1:0] out_job_weight,
    input logic [   `KL_LEN_W-1:0] out_job_s,
    input logic [  `KL_ADDR_W-1:0] out_job_dst,
    input logic [   `KL_RINGS-1:0] abort_ring,

    input logic [LANES*GF_M_MAX-1:0] dec_rd_data,

    input logic [    `KL_SLOTS*`KL_GF_M_W-1:0] prof_gf_m,
    input logic [       `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input logic [      `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input logic [      `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input logic [`KL_SLOTS*`KL_CRC_TYPE_W-1:0] prof_crc,

    input logic m_res_wreq_ready,
    input logic m_res_wdata_ready,
    input logic m_res_wdone_valid,
    input logic m_res_wdone_err,
    input logic done_ready
);

  localparam [`KL_STATUS_W-1:0] STATUS_OK = `KL_ST_OK;
  localparam [`KL_STATUS_W-1:0] STATUS_NOT_CONVERGED = `KL_ST_NOT_CONVERGED;
  localparam [`KL_STATUS_W-1:0] STATUS_DMA_WRITE_ERR = `KL_ST_DMA_WRITE_ERR;
  localparam [`KL_STATUS_W-1:0] STATUS_ABORTED = `KL_ST_ABORTED;

  logic                    out_job_ready;
  logic                    dec_rd_en;
  logic [      SYM_AW-1:0] dec_rd_addr;
  logic                    dec_release_valid;
  logic                    m_res_wreq_valid;
  logic [  `KL_ADDR_W-1:0] m_res_wreq_addr;
  logic [   `KL_LEN_W-1:0] m_res_wreq_beats;
  logic                    m_res_wdata_valid;
  logic [  `KL_AXI_DW-1:0] m_res_wdata;
  logic [  `KL_AXI_SW-1:0] m_res_wstrb;
  logic                    done_valid;
  logic [   `KL_TAG_W-1:0] done_tag;
  logic [`KL_STATUS_W-1:0] done_status;
  logic [  `KL_ITER_W-1:0] done_iterations;
  logic [`KL_WEIGHT_W-1:0] done_weight;
  logic [   `KL_CRC_W-1:0] done_crc;
  logic                    done_crc_checked;
  logic                    done_crc_ok;
  logic                    busy;

  kl_output #(
      .LANES (LANES),
      .EDGES (EDGES),
      .MSG_W (MSG_W),
      .SYM_AW(SYM_AW),
      .GF_M_MAX(GF_M_MAX)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_out_job_valid     (out_job_valid),
      .s_out_job_ready     (out_job_ready),
      .s_out_job_tag       (out_job_tag),
      .s_out_job_ring      (out_job_ring),
      .s_out_job_slot      (out_job_slot),
      .s_out_job_status    (out_job_status),
      .s_out_job_iterations(out_job_iterations),
      .s_out_job_weight    (out_job_weight),
      .s_out_job_s         (out_job_s),
      .s_out_job_dst       (out_job_dst),
      .abort_ring          (abort_ring),
      .dec_rd_en           (dec_rd_en),
      .dec_rd_addr         (dec_rd_addr),
      .dec_rd_data         (dec_rd_data),
      .dec_release_valid   (dec_release_valid),
      .prof_gf_m           (prof_gf_m),
      .prof_z              (prof_z),
      .prof_mb             (prof_mb),
      .prof_nb             (prof_nb),
      .prof_crc            (prof_crc),
      .m_res_wreq_valid    (m_res_wreq_valid),
      .m_res_wreq_ready    (m_res_wreq_ready),
      .m_res_wreq_addr     (m_res_wreq_addr),
      .m_res_wreq_beats    (m_res_wreq_beats),
      .m_res_wdata_valid   (m_res_wdata_valid),
      .m_res_wdata_ready   (m_res_wdata_ready),
      .m_res_wdata         (m_res_wdata),
      .m_res_wstrb         (m_res_wstrb),
      .m_res_wdone_valid   (m_res_wdone_valid),
      .m_res_wdone_err     (m_res_wdone_err),
      .m_done_valid        (done_valid),
      .m_done_ready        (done_ready),
      .m_done_tag          (done_tag),
      .m_done_status       (done_status),
      .m_done_iterations   (done_iterations),
      .m_done_weight       (done_weight),
      .m_done_crc          (done_crc),
      .m_done_crc_checked  (done_crc_checked),
      .m_done_crc_ok       (done_crc_ok),
      .busy                (busy)
  );

  // reset in the first cycle
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  wire live = !init_reg && rst_n;

  a_reset_first :
  assume property (@(posedge clk) !init_reg || !rst_n);

  // decoded job handshake
  localparam integer JOB_W = `KL_TAG_W + `KL_RING_W + `KL_SLOT_W + `KL_STATUS_W + `KL_ITER_W +
      `KL_WEIGHT_W + `KL_LEN_W + `KL_ADDR_W;
  wire [JOB_W-1:0] job_fields = {
    out_job_tag,
    out_job_ring,
    out_job_slot,
    out_job_status,
    out_job_iterations,
    out_job_weight,
    out_job_s,
    out_job_dst
  };
  logic [JOB_W-1:0] job_fields_reg;
  logic job_wait_reg;

  always_ff @(posedge clk) begin
    job_wait_reg   <= rst_n && out_job_valid && !out_job_ready;
    job_fields_reg <= job_fields;
  end

  a_job_hold :
  assume property (@(posedge clk) !(live && job_wait_reg) ||
                   (out_job_valid && job_fields == job_fields_reg));

  // Shadow of the job in the unit, taken at acceptance
  wire                     job_take = out_job_valid && out_job_ready;
  wire                     done_take = done_valid && done_ready;
  logic                    held_reg;
  logic [   `KL_TAG_W-1:0] held_tag_reg;
  logic [`KL_STATUS_W-1:0] held_status_reg;
  logic                    held_aborted_reg;
  logic [  `KL_ITER_W-1:0] held_iterations_reg;
  logic [`KL_WEIGHT_W-1:0] held_weight_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) held_reg <= 1'b0;
    else if (job_take) held_reg <= 1'b1;
    else if (done_take) held_reg <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      held_tag_reg        <= out_job_tag;
      held_status_reg     <= out_job_status;
      held_aborted_reg    <= abort_ring[out_job_ring];
      held_iterations_reg <= out_job_iterations;
      held_weight_reg     <= out_job_weight;
    end
  end

  wire held_decoded = !held_aborted_reg &&
      (held_status_reg == STATUS_OK || held_status_reg == STATUS_NOT_CONVERGED);

  // Properties

  // one completion per job, and only for a job it holds
  p_done_held :
  assert property (@(posedge clk) !(live && done_valid) || held_reg);

  p_ready_empty :
  assert property (@(posedge clk) !(live && out_job_ready) || !held_reg);

  // never OK unless the decoder said OK
  p_ok_from_ok :
  assert property (@(posedge clk) !(live && done_valid && done_status == STATUS_OK) ||
                   (held_decoded && held_status_reg == STATUS_OK));

  // a failed decode stays failed, at most turned into a write error
  p_not_converged_kept :
  assert property (@(posedge clk) !(live && done_valid && held_decoded &&
                                    held_status_reg == STATUS_NOT_CONVERGED) ||
                   done_status == STATUS_NOT_CONVERGED || done_status == STATUS_DMA_WRITE_ERR);

  p_error_kept :
  assert property (@(posedge clk) !(live && done_valid && !held_aborted_reg && !held_decoded) ||
                   done_status == held_status_reg);

  p_aborted :
  assert property (@(posedge clk) !(live && done_valid && held_aborted_reg) ||
                   done_status == STATUS_ABORTED);

  p_fields_kept :
  assert property (@(posedge clk) !(live && done_valid) ||
                   (done_tag == held_tag_reg && done_iterations == held_iterations_reg &&
                    done_weight == held_weight_reg));

  // reachability
  c_ok :
  cover property (@(posedge clk) live && done_valid && done_status == STATUS_OK);

  c_not_converged :
  cover property (@(posedge clk) live && done_valid && done_status == STATUS_NOT_CONVERGED);

endmodule
