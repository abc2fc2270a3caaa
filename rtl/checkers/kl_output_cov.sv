// Cover points of result packing and the CRC
`include "kl_defs.vh"

module kl_output_cov (
    input logic clk,
    input logic rst_n,

    input logic m_res_wreq_valid,
    input logic m_res_wreq_ready,
    input logic m_res_wdone_valid,
    input logic m_res_wdone_err,

    input logic m_done_valid,
    input logic m_done_ready,
    input logic m_done_crc_checked,
    input logic m_done_crc_ok,

    // internal state
    input logic [`KL_GF_M_W-1:0] gf_m_reg,
    input logic [`KL_CRC_TYPE_W-1:0] crc_type_reg,
    input logic [13:0] total_bits_reg,
    input logic crc_beat_valid_reg,
    input logic crc_last_reg
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  wire result_request = m_res_wreq_valid && m_res_wreq_ready;
  wire crc_done = m_done_valid && m_done_ready && m_done_crc_checked;

  // field sizes of written results, and CRC outcomes per CRC length
  covergroup cg_result @(posedge clk);
    cp_field: coverpoint gf_m_reg iff (checked_rst_n && result_request) {
      bins m2 = {2};
      bins m3 = {3};
      bins m4 = {4};
      bins m5 = {5};
      bins m6 = {6};
    }
    cp_crc_type: coverpoint crc_type_reg iff (checked_rst_n && crc_done) {
      bins crc16 = {1};
      bins crc24 = {2};
    }
    cp_crc_ok: coverpoint m_done_crc_ok iff (checked_rst_n && crc_done) {
      bins fail = {0};
      bins pass = {1};
    }
    crc_outcome: cross cp_crc_type, cp_crc_ok;
  endgroup
  cg_result cg_result_inst = new();

  c_result_ends_in_byte :
  cover property (result_request && total_bits_reg[2:0] != 3'd0);
  // GF(32) and GF(64) results with a CRC, whose symbols straddle bytes
  c_pack_gf32_crc :
  cover property (crc_done && gf_m_reg == 3'd5);
  c_pack_gf64_crc :
  cover property (crc_done && gf_m_reg == 3'd6);
  // CRC steps on a whole beat, on a last beat that the stream only partly
  // fills, and on two beats in a row
  c_crc_full_beat :
  cover property (crc_beat_valid_reg && !crc_last_reg);
  c_crc_partial_last :
  cover property (crc_beat_valid_reg && crc_last_reg && total_bits_reg[6:0] != 7'd0);
  c_crc_back_to_back :
  cover property (crc_beat_valid_reg ##1 crc_beat_valid_reg);
  c_result_write_error :
  cover property (m_res_wdone_valid && m_res_wdone_err);

endmodule

bind kl_output kl_output_cov u_kl_output_cov (.*);
