// Cover points of rate de-matching and HARQ in the frontend
`include "kl_defs.vh"

module kl_frontend_cov #(
    parameter integer LANES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                  s_job_valid,
    input logic                  s_job_ready,
    input logic [`KL_SLOT_W-1:0] s_job_slot,
    input logic                  s_job_harq_in,
    input logic                  s_job_harq_out,
    input logic [ `KL_LEN_W-1:0] s_job_e,
    input logic [ `KL_LEN_W-1:0] s_job_k0,
    input logic [ `KL_LEN_W-1:0] s_job_s,
    input logic [ `KL_LEN_W-1:0] s_job_p,
    input logic [ `KL_LEN_W-1:0] s_job_t,
    input logic [`KL_ADDR_W-1:0] s_job_harq_addr,

    input logic [   `KL_SLOTS*`KL_Z_W-1:0] prof_z,
    input logic [  `KL_SLOTS*`KL_MB_W-1:0] prof_mb,
    input logic [  `KL_SLOTS*`KL_NB_W-1:0] prof_nb,
    input logic [`KL_SLOTS*`KL_NB_MAX-1:0] prof_punct,

    input logic m_smp_rdata_valid,
    input logic m_smp_rdata_ready,
    input logic m_smp_rdata_err,
    input logic m_hrd_rdata_valid,
    input logic m_hrd_rdata_ready,
    input logic m_hrd_rdata_err,
    input logic m_hwr_wdone_valid,
    input logic m_hwr_wdone_err,

    // internal state
    input logic                  aborted_reg,
    input logic [`KL_GF_M_W-1:0] gf_m_reg,
    input logic                  chan_start,
    input logic                  chan_pop,
    input logic                  index_valid,
    input logic                  index_ready,
    input logic                  rmatch_second_cycle
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  wire accept = s_job_valid && s_job_ready;
  wire [`KL_Z_W-1:0] z = prof_z[s_job_slot*`KL_Z_W+:`KL_Z_W];
  wire [`KL_MB_W-1:0] mb = prof_mb[s_job_slot*`KL_MB_W+:`KL_MB_W];
  wire [`KL_NB_W-1:0] nb = prof_nb[s_job_slot*`KL_NB_W+:`KL_NB_W];
  wire [`KL_NB_MAX-1:0] punct = prof_punct[s_job_slot*`KL_NB_MAX+:`KL_NB_MAX];

  logic [`KL_NB_MAX-1:0] parity_columns;
  always_comb begin
    for (int unsigned column = 0; column < `KL_NB_MAX; column++)
    parity_columns[column] = column + mb >= 32'(nb) && column < 32'(nb);
  end

  // shortening and puncturing that end inside a lane group, S and P modulo
  // LANES at its last three values
  wire [`KL_LEN_W-1:0] lane_mask = `KL_LEN_W'(LANES - 1);
  wire [`KL_LEN_W-1:0] s_residue = s_job_s & lane_mask;
  wire [`KL_LEN_W-1:0] p_residue = s_job_p & lane_mask;
  covergroup cg_rate_match @(posedge clk);
    cp_s_residue: coverpoint s_residue iff (checked_rst_n && accept) {
      bins lanes_minus_3 = {LANES - 3};
      bins lanes_minus_2 = {LANES - 2};
      bins lanes_minus_1 = {LANES - 1};
    }
    cp_p_residue: coverpoint p_residue iff (checked_rst_n && accept) {
      bins lanes_minus_3 = {LANES - 3};
      bins lanes_minus_2 = {LANES - 2};
      bins lanes_minus_1 = {LANES - 1};
    }
  endgroup
  cg_rate_match cg_rate_match_inst = new();

  c_k0_near_end :
  cover property (accept && s_job_t > 16'd2 && s_job_k0 + 16'd2 >= s_job_t);
  c_e_much_larger :
  cover property (accept && {3'd0, s_job_e} >= {s_job_t, 3'd0});
  c_t_1 :
  cover property (accept && s_job_t == 16'd1);
  c_t_3_e_12 :
  cover property (accept && s_job_t == 16'd3 && s_job_e == 16'd12);
  c_parity_column_masked :
  cover property (accept && (punct & parity_columns) != '0);
  c_parity_column_tail :
  cover property (accept && s_job_p >= {8'd0, z});

  // A decode that combines with a buffer written by a job that had combined
  // itself, which is the third transmission of one codeword.
  reg combined_valid_reg;
  reg [`KL_ADDR_W-1:0] combined_addr_reg;
  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      combined_valid_reg <= 1'b0;
    end else if (accept && s_job_harq_out) begin
      combined_valid_reg <= s_job_harq_in;
      combined_addr_reg  <= s_job_harq_addr;
    end
  end
  c_harq_third :
  cover property (accept && s_job_harq_in && combined_valid_reg &&
                  s_job_harq_addr == combined_addr_reg);
  c_harq_out_only :
  cover property (accept && s_job_harq_out && !s_job_harq_in);

  // a group that reaches past the ends of two runs and takes a second cycle
  c_group_second_cycle :
  cover property (rmatch_second_cycle);

  // Chains of five and six samples, and groups in which a symbol's samples
  // come from two beats. The group offset counts nibbles from the start of
  // the job's first beat, modulo a beat.
  reg [4:0] group_offset_reg;
  always_ff @(posedge clk) begin
    if (chan_start) group_offset_reg <= 5'd0;
    else if (chan_pop) group_offset_reg <= group_offset_reg + {gf_m_reg, 2'b00};
  end

  logic straddle;
  always_comb begin
    straddle = 1'b0;
    for (int k = 0; k < 4; k++) begin
      automatic int start = (int'(group_offset_reg) + k * int'(gf_m_reg)) % 32;
      if (start + int'(gf_m_reg) > 32) straddle = 1'b1;
    end
  end

  c_chain_gf32 :
  cover property (index_valid && index_ready && gf_m_reg == 3'd5);
  c_chain_gf64 :
  cover property (index_valid && index_ready && gf_m_reg == 3'd6);
  c_straddle_gf32 :
  cover property (chan_pop && straddle && gf_m_reg == 3'd5);
  c_straddle_gf64 :
  cover property (chan_pop && straddle && gf_m_reg == 3'd6);

  // read and write errors, aborts
  c_sample_read_error :
  cover property (m_smp_rdata_valid && m_smp_rdata_ready && m_smp_rdata_err);
  c_harq_read_error :
  cover property (m_hrd_rdata_valid && m_hrd_rdata_ready && m_hrd_rdata_err);
  c_harq_write_error :
  cover property (m_hwr_wdone_valid && m_hwr_wdone_err);
  c_abort_in_fill :
  cover property ($rose(aborted_reg));

endmodule

bind kl_frontend kl_frontend_cov #(
    .LANES(LANES)
) u_kl_frontend_cov (
    .chan_start         (prep_start_reg || flush),
    .chan_pop           (u_chan.pop),
    .rmatch_second_cycle(u_rmatch.gen_go && u_rmatch.fill_reg != 3'd0),
    .*
);
