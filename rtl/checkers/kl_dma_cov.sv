// Cover points of DMA errors and HALT
`include "kl_defs.vh"

module kl_dma_cov (
    input logic clk,
    input logic rst_n,

    input logic [`KL_RD_CLIENTS-1:0] s_rdata_valid,
    input logic [`KL_RD_CLIENTS-1:0] s_rdata_ready,
    input logic                      s_rdata_err,
    input logic [`KL_WR_CLIENTS-1:0] s_wdone_valid,
    input logic                      s_wdone_err,

    input logic halt,
    input logic idle
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  wire [`KL_RD_CLIENTS-1:0] read_error =
      s_rdata_valid & s_rdata_ready & {`KL_RD_CLIENTS{s_rdata_err}};
  wire [`KL_WR_CLIENTS-1:0] write_error = s_wdone_valid & {`KL_WR_CLIENTS{s_wdone_err}};

  // an error response reaches every client
  c_error_descriptor :
  cover property (read_error[`KL_RD_DESC]);
  c_error_profile :
  cover property (read_error[`KL_RD_PROFILE]);
  c_error_samples :
  cover property (read_error[`KL_RD_SAMPLE]);
  c_error_harq_read :
  cover property (read_error[`KL_RD_HARQ]);
  c_error_information :
  cover property (read_error[`KL_RD_ENC]);
  c_error_record :
  cover property (write_error[`KL_WR_CPL]);
  c_error_harq_write :
  cover property (write_error[`KL_WR_HARQ]);
  c_error_transmission :
  cover property (write_error[`KL_WR_ENC]);
  c_error_result :
  cover property (write_error[`KL_WR_RESULT]);

  // HALT with bursts outstanding, then IDLE
  c_halt_draining :
  cover property (halt && !idle);
  c_halt_idle :
  cover property (halt && $rose(idle));

endmodule

bind kl_dma kl_dma_cov u_kl_dma_cov (.*);
