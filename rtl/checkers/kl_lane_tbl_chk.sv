// Assertions for kl_lane_tbl
module kl_lane_tbl_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       sel_bank,
    input logic       load_valid,
    input logic       load_ready,
    input logic       load_bank,
    input logic [1:0] load_slot,
    input logic [3:0] load_gen,
    input logic [1:0] load_phase,
    input logic       load_cancel,
    input logic       load_done,
    input logic [1:0] tag_valid,
    input logic [3:0] tag_slot,
    input logic [1:0] loading,
    input logic [3:0] prof_busy,
    input logic       load_pulse,
    input logic       tl_req_valid,
    input logic       tl_req_ready,
    input logic [1:0] tl_req_slot,
    input logic [1:0] tl_req_phase,
    input logic       tl_cancel,
    input logic       tl_word_valid,
    input logic [8:0] tl_word_index,
    input logic       tl_done,
    input logic       word_valid,
    input logic       word_bank,
    input logic [8:0] image_words
);

  // checks begin at the first reset edge
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  wire checked_rst_n = rst_n && reset_seen;

  // A lane never reads a bank that is being loaded.
  a_load_not_active_bank :
  assert property (@(posedge clk) disable iff (!checked_rst_n) load_valid |-> load_bank != sel_bank)
  else $error("kl_lane_tbl: load requested into the active bank %0d", sel_bank);

  a_word_not_selected :
  assert property (@(posedge clk) disable iff (!checked_rst_n) word_valid |-> word_bank != sel_bank)
  else $error("kl_lane_tbl: table word written into the active bank %0d", sel_bank);

  a_active_bank_not_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !loading[sel_bank])
  else $error("kl_lane_tbl: active bank %0d is being loaded", sel_bank);

  a_load_slot_not_busy :
  assert property (@(posedge clk) disable iff (!checked_rst_n) load_valid |-> !prof_busy[load_slot])
  else $error("kl_lane_tbl: load requested from busy slot %0d", load_slot);

  // load request handshake
  a_load_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      load_valid && !load_ready |=> load_valid && $stable(
      {load_bank, load_slot, load_gen, load_phase}
  ))
  else $error("kl_lane_tbl: load request dropped or changed while waiting");

  // broadcast request, withdrawn only by a cancel
  a_tl_req_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      tl_req_valid && !tl_req_ready |=> tl_cancel || (tl_req_valid && $stable(
      {tl_req_slot, tl_req_phase}
  )))
  else $error("kl_lane_tbl: broadcast request dropped or changed while waiting");

  a_tl_req_slot_not_busy :
  assert property (@(posedge clk) disable iff (!checked_rst_n) tl_req_valid |-> !prof_busy[tl_req_slot])
  else $error("kl_lane_tbl: broadcast requested from busy slot %0d", tl_req_slot);

  a_tl_cancel_only_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) tl_cancel |-> loading != 2'b00)
  else $error("kl_lane_tbl: tl_cancel with no load");

  // broadcast words only into a load
  a_word_only_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) tl_word_valid |-> loading != 2'b00)
  else $error("kl_lane_tbl: broadcast word with no load");

  a_word_index_range :
  assert property (@(posedge clk) disable iff (!checked_rst_n) tl_word_valid |-> tl_word_index < image_words)
  else $error("kl_lane_tbl: broadcast word %0d beyond the image", tl_word_index);

  a_cancel_ends_load :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      load_cancel && loading != 2'b00 |=> loading == 2'b00 && !load_done)
  else $error("kl_lane_tbl: load still running after a cancel");

  a_done_only_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) tl_done |-> loading != 2'b00)
  else $error("kl_lane_tbl: tl_done with no load");

  // bank state
  a_one_bank_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) loading != 2'b11)
  else $error("kl_lane_tbl: both banks loading");

  a_loading_untagged :
  assert property (@(posedge clk) disable iff (!checked_rst_n) (tag_valid & loading) == 2'b00)
  else $error("kl_lane_tbl: a bank being loaded has a valid tag");

  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!checked_rst_n) load_ready == (loading == 2'b00))
  else $error("kl_lane_tbl: load_ready disagrees with loading");

  a_pulses_agree :
  assert property (@(posedge clk) disable iff (!checked_rst_n) load_pulse == load_done)
  else $error("kl_lane_tbl: load_pulse and load_done differ");

  a_done_ends_load :
  assert property (@(posedge clk) disable iff (!checked_rst_n) load_done |-> loading == 2'b00)
  else $error("kl_lane_tbl: load_done while a load is still running");

  // tags follow their slot
  a_tag0_dropped :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      tag_valid[0] && prof_busy[tag_slot[1:0]] |=> !tag_valid[0])
  else $error("kl_lane_tbl: bank 0 tag kept while its slot is busy");

  a_tag1_dropped :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      tag_valid[1] && prof_busy[tag_slot[3:2]] |=> !tag_valid[1])
  else $error("kl_lane_tbl: bank 1 tag kept while its slot is busy");

  a_reset_state :
  assert property (@(posedge clk) reset_seen && !rst_n |=> tag_valid == 2'b00 && loading == 2'b00 && !load_done)
  else $error("kl_lane_tbl: tags, loading or load_done after reset");

endmodule

bind kl_lane_tbl kl_lane_tbl_chk u_kl_lane_tbl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sel_bank     (sel_bank),
    .load_valid   (load_valid),
    .load_ready   (load_ready),
    .load_bank    (load_bank),
    .load_slot    (load_slot),
    .load_gen     (load_gen),
    .load_phase   (load_phase),
    .load_cancel  (load_cancel),
    .load_done    (load_done),
    .tag_valid    (tag_valid),
    .tag_slot     (tag_slot),
    .loading      (loading),
    .prof_busy    (prof_busy),
    .load_pulse   (load_pulse),
    .tl_req_valid (tl_req_valid),
    .tl_req_ready (tl_req_ready),
    .tl_req_slot  (tl_req_slot),
    .tl_req_phase (tl_req_phase),
    .tl_cancel    (tl_cancel),
    .tl_word_valid(tl_word_valid),
    .tl_word_index(tl_word_index),
    .tl_done      (tl_done),
    .word_valid   (word_valid_reg),
    .word_bank    (current_bank_reg),
    .image_words  (PH_WORDS[8:0])
);
