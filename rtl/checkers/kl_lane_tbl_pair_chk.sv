// Assertions for one copy of the lane tables (kl_lane_tbl_pair)
module kl_lane_tbl_pair_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] read_bank,
    input logic       write_valid,
    input logic       write_set,
    input logic       write_bank,
    input logic [3:0] loading,
    input logic       load_done,
    input logic       word_pending,
    input logic       cancel_closed
);

  `include "kl_chk_start.svh"

  // A lane never reads a bank that is being loaded, in any copy and either set.
  a_write_not_selected :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      write_valid |-> write_bank != read_bank[write_set])
  else $error("%m: table word written into the active bank of set %0d", write_set);

  a_write_while_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      write_valid |-> loading[{write_set, write_bank}])
  else $error("%m: table word written into set %0d bank %0d after its load ended", write_set,
              write_bank);

  a_no_write_after_cancel :
  assert property (@(posedge clk) disable iff (!checked_rst_n) cancel_closed |-> !write_valid)
  else $error("%m: table word of a cancelled load written into set %0d bank %0d", write_set,
              write_bank);

  // the last word is in every copy when load_done rises
  a_done_after_last_write :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      load_done |-> !write_valid && !word_pending)
  else $error("%m: load_done with a table word still on its way");

endmodule

bind kl_lane_tbl_pair kl_lane_tbl_pair_chk u_kl_lane_tbl_pair_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .read_bank    (read_bank),
    .write_valid  (stage_valid_reg),
    .write_set    (stage_set_reg),
    .write_bank   (stage_bank_reg),
    .loading      (kl_lane_tbl.loading),
    .load_done    (kl_lane_tbl.s_load_done),
    .word_pending (word_load),
    .cancel_closed(kl_lane_tbl.u_kl_lane_tbl_chk.copies_closed)
);
