// Quiescing of the whole block once the job queue is empty, and the stop of
// set loads that no job needs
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
    input wire [LANE_CNT_W-1:0] syn_active_count,

    // set load cancel, from the decoder control's checker
    input wire        unneeded_first,
    input wire        cancel_overdue,
    input wire        tl_req_taken,
    input wire        tl_active,
    input wire        tl_word_valid,
    input wire        lane_word_valid,
    input wire        copy_write,
    input wire        table_load_pulse,
    input wire        counter_clear,
    input wire [31:0] table_loads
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

  // The checkers in the gates, RAM wrappers and lanes wake on this event, at
  // the edges where quiet_required is sampled high, rather than at every
  // edge. There are over 18,000 of them, and their wake-ups cost more CPU
  // than their checks.
  event quiet_edge;

  always @(posedge clk) if ($sampled(quiet_required)) ->quiet_edge;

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

  // A set load that no job needs any longer is over, at the store and in the
  // lane tables, four cycles after the condition arose, unless the store has
  // begun a new broadcast since.
  reg restarted_reg;

  always @(posedge clk) begin
    if (!checked_rst_n || unneeded_first) restarted_reg <= 1'b0;
    else if (tl_req_taken) restarted_reg <= 1'b1;
  end

  a_cancel_within_four :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cancel_overdue && !restarted_reg |->
      !tl_active && !tl_word_valid && !lane_word_valid && !copy_write)
  else $error("kl_top: a set load that no job needs still runs four cycles on");

  // TABLE_LOADS moves only for a completed load. A reset of one edge clears
  // the count, so the cycle after a reset is left out.
  a_table_loads_completed :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      $past(checked_rst_n) && !$past(counter_clear) && table_loads != $past(table_loads) |->
      table_loads == $past(table_loads) + 32'd1 && $past(table_load_pulse, 2) &&
      !$past(counter_clear, 2))
  else $error("kl_top: TABLE_LOADS moved without a completed set load");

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
    .syn_active_count(syn_active_count),
    .unneeded_first  (u_iter_ctl.u_kl_iter_ctl_chk.unneeded_first),
    .cancel_overdue  (u_iter_ctl.u_kl_iter_ctl_chk.cancel_overdue),
    .tl_req_taken    (tl_req_valid && tl_req_ready),
    .tl_active       (u_profile_tbl.tl_active),
    .tl_word_valid   (tl_word_valid),
    .lane_word_valid (u_lane_tbl.word_valid_reg),
    .copy_write      (u_lane_tbl.g_pair[0].u_pair.stage_valid_reg),  // the copies are identical
    .table_load_pulse(table_load_pulse),
    .counter_clear   (u_regs_jobq.counter_clear),
    .table_loads     (u_regs_jobq.table_loads_reg)
);

// The checkers in the gates, RAM wrappers and lanes read the flag of
// u_kl_top_chk by an upward name, so they only bind under kl_top.
bind kl_clock_gate kl_quiet_chk #(
    .ENABLES(1)
) u_kl_quiet_chk (
    .quiet_required(kl_top.u_kl_top_chk.quiet_required),
    .enables       (en)
);

bind kl_ram_1p kl_quiet_chk #(
    .ENABLES(1)
) u_kl_quiet_chk (
    .quiet_required(kl_top.u_kl_top_chk.quiet_required),
    .enables       (en)
);

bind kl_ram_1r1w kl_quiet_chk #(
    .ENABLES(2)
) u_kl_quiet_chk (
    .quiet_required(kl_top.u_kl_top_chk.quiet_required),
    .enables       ({rd_en, wr_en})
);

bind kl_ram_dp kl_quiet_chk #(
    .ENABLES(2)
) u_kl_quiet_chk (
    .quiet_required(kl_top.u_kl_top_chk.quiet_required),
    .enables       ({a_en, b_en})
);

bind kl_cnp_lane kl_quiet_chk #(
    .ENABLES(13)
) u_kl_quiet_chk (
    .quiet_required(kl_top.u_kl_top_chk.quiet_required),
    .enables({
      used_read_en,
      late_en,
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
    .ENABLES(6)
) u_kl_quiet_chk (
    .quiet_required(kl_top.u_kl_top_chk.quiet_required),
    .enables       ({layer_en, layer_b_en, in_en, store_en, out_en, dec_en})
);
