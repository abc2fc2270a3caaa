// Quiescing of the whole block once the job queue is empty
module kl_top_chk #(
    parameter integer LANE_CNT_W = 5
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  test_en,
    input wire                  status_idle,
    input wire                  status_busy,
    input wire                  status_quiet,
    input wire [LANE_CNT_W-1:0] cn_active_count,
    input wire [LANE_CNT_W-1:0] vn_active_count,
    input wire [LANE_CNT_W-1:0] syn_active_count
);

  `include "kl_chk_start.svh"

  localparam integer QUIET_CYCLES = 16;

  // Cycles since the queue became empty, saturating. Every gate, RAM and lane
  // enable must be low from 16 cycles on, and whenever STATUS.QUIET reads 1.
  wire queue_empty = status_idle && !status_busy;
  reg [4:0] empty_cycles_reg;

  always @(posedge clk) begin
    if (!checked_rst_n || !queue_empty) empty_cycles_reg <= 5'd0;
    else if (empty_cycles_reg != QUIET_CYCLES[4:0]) empty_cycles_reg <= empty_cycles_reg + 5'd1;
  end

  wire quiet_due = checked_rst_n && queue_empty && (empty_cycles_reg == QUIET_CYCLES[4:0]);
  wire quiet_required = quiet_due || (checked_rst_n && status_quiet);

  // scan test mode stays off in every functional test
  a_no_test_mode :
  assert property (@(posedge clk) checked_rst_n |-> !test_en)
  else $error("kl_top: test_en is not low");

  a_quiet_status :
  assert property (@(posedge clk) quiet_due |-> status_quiet)
  else $error("kl_top: STATUS.QUIET clear 16 cycles after the queue emptied");

  a_quiet_lanes :
  assert property (@(posedge clk)
      quiet_due |-> cn_active_count == '0 && vn_active_count == '0 && syn_active_count == '0)
  else $error("kl_top: lanes active 16 cycles after the queue emptied");

endmodule

bind kl_top kl_top_chk #(
    .LANE_CNT_W(LANE_CNT_W)
) u_kl_top_chk (
    .clk             (clk),
    .rst_n           (unit_rst_n),
    .test_en         (test_en),
    .status_idle     (u_regs_jobq.status_idle),
    .status_busy     (u_regs_jobq.status_busy),
    .status_quiet    (u_regs_jobq.status_quiet),
    .cn_active_count (cn_active_count),
    .vn_active_count (vn_active_count),
    .syn_active_count(syn_active_count)
);

// The checkers in the gates, RAM wrappers and lanes read the flag of
// u_kl_top_chk by an upward name, so they only bind under kl_top.
bind kl_clock_gate kl_quiet_chk #(
    .ENABLES(1)
) u_kl_quiet_chk (
    .clk           (clk),
    .quiet_required(kl_top.u_kl_top_chk.quiet_required),
    .enables       (en)
);

bind kl_ram_1p kl_quiet_chk #(
    .ENABLES(1)
) u_kl_quiet_chk (
    .clk           (clk),
    .quiet_required(kl_top.u_kl_top_chk.quiet_required),
    .enables       (en)
);

bind kl_ram_1r1w kl_quiet_chk #(
    .ENABLES(2)
) u_kl_quiet_chk (
    .clk           (clk),
    .quiet_required(kl_top.u_kl_top_chk.quiet_required),
    .enables       ({rd_en, wr_en})
);

bind kl_ram_dp kl_quiet_chk #(
    .ENABLES(2)
) u_kl_quiet_chk (
    .clk           (clk),
    .quiet_required(kl_top.u_kl_top_chk.quiet_required),
    .enables       ({a_en, b_en})
);

bind kl_cnp_lane kl_quiet_chk #(
    .ENABLES(11)
) u_kl_quiet_chk (
    .clk(clk),
    .quiet_required(kl_top.u_kl_top_chk.quiet_required),
    .enables({
      in_msg_en,
      in_dec_en,
      y_en,
      t_en,
      chain_en,
      read_en,
      forward_en,
      combine_en,
      out_en,
      syn_en,
      syn_report
    })
);

bind kl_vnp_lane kl_quiet_chk #(
    .ENABLES(4)
) u_kl_quiet_chk (
    .clk           (clk),
    .quiet_required(kl_top.u_kl_top_chk.quiet_required),
    .enables       ({in_en, store_en, out_en, dec_en})
);
