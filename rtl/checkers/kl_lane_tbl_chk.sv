// Assertions for kl_lane_tbl
module kl_lane_tbl_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       sel_bank,
    input logic       s_load_valid,
    input logic       s_load_ready,
    input logic       s_load_bank,
    input logic [1:0] s_load_slot,
    input logic [3:0] s_load_gen,
    input logic [1:0] s_load_phase,
    input logic       s_load_cancel,
    input logic       s_load_done,
    input logic [1:0] tag_valid,
    input logic [3:0] tag_slot,
    input logic [1:0] loading,
    input logic [3:0] prof_busy,
    input logic       load_pulse,
    input logic       m_tl_req_valid,
    input logic       m_tl_req_ready,
    input logic [1:0] m_tl_req_slot,
    input logic [1:0] m_tl_req_phase,
    input logic       m_tl_cancel,
    input logic       m_tl_word_valid,
    input logic [8:0] m_tl_word_index,
    input logic       m_tl_done,
    input logic       word_valid,
    input logic       word_bank,
    input logic [8:0] image_words
);

  `include "kl_chk_start.svh"

  // A lane never reads a bank that is being loaded.
  a_load_not_active_bank :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      s_load_valid |-> s_load_bank != sel_bank)
  else $error("kl_lane_tbl: load requested into the active bank %0d", sel_bank);

  a_word_not_selected :
  assert property (@(posedge clk) disable iff (!checked_rst_n) word_valid |-> word_bank != sel_bank)
  else $error("kl_lane_tbl: table word written into the active bank %0d", sel_bank);

  a_active_bank_not_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !loading[sel_bank])
  else $error("kl_lane_tbl: active bank %0d is being loaded", sel_bank);

  a_load_slot_not_busy :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      s_load_valid |-> !prof_busy[s_load_slot])
  else $error("kl_lane_tbl: load requested from busy slot %0d", s_load_slot);

  // load request handshake
  a_load_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      s_load_valid && !s_load_ready |=> s_load_valid && $stable(
      {s_load_bank, s_load_slot, s_load_gen, s_load_phase}
  ))
  else $error("kl_lane_tbl: load request dropped or changed while waiting");

  // broadcast request, withdrawn only by a cancel
  a_tl_req_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_tl_req_valid && !m_tl_req_ready |=> m_tl_cancel || (m_tl_req_valid && $stable(
      {m_tl_req_slot, m_tl_req_phase}
  )))
  else $error("kl_lane_tbl: broadcast request dropped or changed while waiting");

  a_tl_req_slot_not_busy :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_tl_req_valid |-> !prof_busy[m_tl_req_slot])
  else $error("kl_lane_tbl: broadcast requested from busy slot %0d", m_tl_req_slot);

  a_tl_cancel_only_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) m_tl_cancel |-> loading != 2'b00)
  else $error("kl_lane_tbl: m_tl_cancel with no load");

  // broadcast words only into a load
  a_word_only_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) m_tl_word_valid |-> loading != 2'b00)
  else $error("kl_lane_tbl: broadcast word with no load");

  a_word_index_range :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_tl_word_valid |-> m_tl_word_index < image_words)
  else $error("kl_lane_tbl: broadcast word %0d beyond the image", m_tl_word_index);

  a_cancel_ends_load :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      s_load_cancel && loading != 2'b00 |=> loading == 2'b00 && !s_load_done)
  else $error("kl_lane_tbl: load still running after a cancel");

  a_done_only_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) m_tl_done |-> loading != 2'b00)
  else $error("kl_lane_tbl: m_tl_done with no load");

  // bank state
  a_one_bank_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) loading != 2'b11)
  else $error("kl_lane_tbl: both banks loading");

  a_loading_untagged :
  assert property (@(posedge clk) disable iff (!checked_rst_n) (tag_valid & loading) == 2'b00)
  else $error("kl_lane_tbl: a bank being loaded has a valid tag");

  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!checked_rst_n) s_load_ready == (loading == 2'b00))
  else $error("kl_lane_tbl: s_load_ready disagrees with loading");

  a_pulses_agree :
  assert property (@(posedge clk) disable iff (!checked_rst_n) load_pulse == s_load_done)
  else $error("kl_lane_tbl: load_pulse and s_load_done differ");

  a_done_ends_load :
  assert property (@(posedge clk) disable iff (!checked_rst_n) s_load_done |-> loading == 2'b00)
  else $error("kl_lane_tbl: s_load_done while a load is still running");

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
  assert property (@(posedge clk)
      reset_seen && !rst_n |=> tag_valid == 2'b00 && loading == 2'b00 && !s_load_done)
  else $error("kl_lane_tbl: tags, loading or s_load_done after reset");

endmodule

bind kl_lane_tbl kl_lane_tbl_chk u_kl_lane_tbl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sel_bank       (sel_bank),
    .s_load_valid   (s_load_valid),
    .s_load_ready   (s_load_ready),
    .s_load_bank    (s_load_bank),
    .s_load_slot    (s_load_slot),
    .s_load_gen     (s_load_gen),
    .s_load_phase   (s_load_phase),
    .s_load_cancel  (s_load_cancel),
    .s_load_done    (s_load_done),
    .tag_valid      (tag_valid),
    .tag_slot       (tag_slot),
    .loading        (loading),
    .prof_busy      (prof_busy),
    .load_pulse     (load_pulse),
    .m_tl_req_valid (m_tl_req_valid),
    .m_tl_req_ready (m_tl_req_ready),
    .m_tl_req_slot  (m_tl_req_slot),
    .m_tl_req_phase (m_tl_req_phase),
    .m_tl_cancel    (m_tl_cancel),
    .m_tl_word_valid(m_tl_word_valid),
    .m_tl_word_index(m_tl_word_index),
    .m_tl_done      (m_tl_done),
    .word_valid     (word_valid_reg),
    .word_bank      (current_bank_reg),
    .image_words    (PH_WORDS[8:0])
);
