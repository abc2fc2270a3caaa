// Cover points of one descriptor ring's registers
`include "kl_defs.vh"

module kl_regs_jobq_ring_cov (
    input logic clk,
    input logic rst_n,

    input logic       write,
    input logic [3:0] write_word,
    input logic [2:0] jobs,
    input logic       abort_start,
    input logic       halt_set,
    input logic       drop,

    // internal state
    input logic                 enable_reg,
    input logic                 aborting_reg,
    input logic                 settled,
    input logic                 size_halt,
    input logic                 nonempty_reg,
    input logic [`KL_LEN_W-1:0] cpl_used_reg,
    input logic [`KL_LEN_W-1:0] cpl_limit_reg
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  localparam logic [3:0] W_DESC_BASE = 4'h2;
  localparam logic [3:0] W_DESC_SIZE = 4'h3;
  localparam logic [3:0] W_DESC_CONS = 4'h5;
  localparam logic [3:0] W_CPL_BASE = 4'h6;
  localparam logic [3:0] W_CPL_SIZE = 4'h7;
  localparam logic [3:0] W_CPL_PROD = 4'h8;

  wire protected_word = (write_word == W_DESC_BASE) || (write_word == W_DESC_SIZE) ||
      (write_word == W_DESC_CONS) || (write_word == W_CPL_BASE) || (write_word == W_CPL_SIZE) ||
      (write_word == W_CPL_PROD);

  c_protected_write_enabled :
  cover property (write && protected_word && !settled && enable_reg);
  c_protected_write_in_flight :
  cover property (write && protected_word && !settled && !enable_reg && jobs != 3'd0);
  c_cpl_ring_full :
  cover property (enable_reg && nonempty_reg && cpl_used_reg >= cpl_limit_reg);
  c_abort_in_flight :
  cover property (abort_start && jobs != 3'd0);
  c_abort_idle :
  cover property (abort_start && jobs == 3'd0 && !aborting_reg);
  c_size_halt :
  cover property (size_halt);
  c_halt_set :
  cover property (halt_set);
  c_record_dropped :
  cover property (drop);

endmodule

bind kl_regs_jobq_ring kl_regs_jobq_ring_cov u_kl_regs_jobq_ring_cov (.*);
