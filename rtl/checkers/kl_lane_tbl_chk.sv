// Assertions for kl_lane_tbl
`include "kl_defs.vh"
module kl_lane_tbl_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic [             1:0] sel_bank,
    input logic                    s_load_valid,
    input logic                    s_load_ready,
    input logic                    s_load_set,
    input logic                    s_load_bank,
    input logic [             1:0] s_load_slot,
    input logic [             3:0] s_load_gen,
    input logic [             1:0] s_load_phase,
    input logic                    s_load_cancel,
    input logic                    s_load_done,
    input logic [             3:0] tag_valid,
    input logic [             7:0] tag_slot,
    input logic [             3:0] loading,
    input logic [             3:0] prof_busy,
    input logic                    load_pulse,
    input logic                    m_tl_req_valid,
    input logic                    m_tl_req_ready,
    input logic [             1:0] m_tl_req_slot,
    input logic [             1:0] m_tl_req_phase,
    input logic                    m_tl_req_set,
    input logic                    m_tl_cancel,
    input logic                    m_tl_word_valid,
    input logic [`KL_PH_IDX_W-1:0] m_tl_word_index,
    input logic                    m_tl_done,
    input logic                    word_valid,
    input logic                    word_set,
    input logic                    word_bank,
    input logic [`KL_PH_IDX_W-1:0] word_index,
    input logic                    word_load,
    input logic [`KL_PH_IDX_W-1:0] cn_words,
    input logic [`KL_PH_IDX_W-1:0] image_words
);

  `include "kl_chk_start.svh"

  wire [1:0] cn_loading = loading[1:0];
  wire [1:0] vn_loading = loading[3:2];

  // A lane never reads a bank that is being loaded, in either set.
  a_load_not_active_bank :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      s_load_valid |-> s_load_bank != sel_bank[s_load_set])
  else $error("kl_lane_tbl: load requested into the active bank of set %0d", s_load_set);

  a_word_not_selected :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      word_valid |-> word_bank != sel_bank[word_set])
  else $error("kl_lane_tbl: table word written into the active bank of set %0d", word_set);

  a_active_cn_bank_not_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !cn_loading[sel_bank[0]])
  else $error("kl_lane_tbl: active check-node bank %0d is being loaded", sel_bank[0]);

  a_active_vn_bank_not_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !vn_loading[sel_bank[1]])
  else $error("kl_lane_tbl: active variable-node bank %0d is being loaded", sel_bank[1]);

  // only words of the set being loaded go on to the copies
  a_word_in_set :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      word_valid |-> (word_set ? (word_index >= cn_words && word_index < image_words) :
                      word_index < cn_words))
  else $error("kl_lane_tbl: word %0d taken into set %0d", word_index, word_set);

  a_word_set_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      word_valid && !s_load_cancel |-> loading[{word_set, word_bank}])
  else $error("kl_lane_tbl: word on its way to a bank that is not loading");

  a_load_slot_not_busy :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      s_load_valid |-> !prof_busy[s_load_slot])
  else $error("kl_lane_tbl: load requested from busy slot %0d", s_load_slot);

  // load request handshake
  a_load_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      checked_rst_n && s_load_valid && !s_load_ready |=> s_load_valid && $stable(
      {s_load_set, s_load_bank, s_load_slot, s_load_gen, s_load_phase}
  ))
  else $error("kl_lane_tbl: load request dropped or changed while waiting");

  // broadcast request, withdrawn only by a cancel
  a_tl_req_hold :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      checked_rst_n && m_tl_req_valid && !m_tl_req_ready |=>
      m_tl_cancel || (m_tl_req_valid && $stable(
      {m_tl_req_set, m_tl_req_slot, m_tl_req_phase}
  )))
  else $error("kl_lane_tbl: broadcast request dropped or changed while waiting");

  a_tl_req_set_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_tl_req_valid |-> (m_tl_req_set ? vn_loading : cn_loading) != 2'b00)
  else $error("kl_lane_tbl: broadcast request for set %0d with no load of it", m_tl_req_set);

  a_tl_req_slot_not_busy :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_tl_req_valid |-> !prof_busy[m_tl_req_slot])
  else $error("kl_lane_tbl: broadcast requested from busy slot %0d", m_tl_req_slot);

  a_tl_cancel_only_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) m_tl_cancel |-> loading != 4'b0000)
  else $error("kl_lane_tbl: m_tl_cancel with no load");

  // broadcast words only into a load
  a_word_only_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_tl_word_valid |-> loading != 4'b0000)
  else $error("kl_lane_tbl: broadcast word with no load");

  a_word_index_range :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      m_tl_word_valid |-> m_tl_word_index < image_words)
  else $error("kl_lane_tbl: broadcast word %0d beyond the image", m_tl_word_index);

  // a cancelled load ends at once and leaves its bank untagged
  a_cancel_ends_load :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      s_load_cancel && loading != 4'b0000 |=> loading == 4'b0000 && !s_load_done)
  else $error("kl_lane_tbl: load still running after a cancel");

  a_cancel_leaves_untagged :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      s_load_cancel && loading != 4'b0000 |=> (tag_valid & $past(loading)) == 4'b0000)
  else $error("kl_lane_tbl: a cancelled bank has a valid tag");

  // After a cancel the lane tables have two cycles to go quiet, the other two
  // of the four being the decoder control's. From then on the copies take no
  // word, the store sends none until a new broadcast is requested, and the
  // bank stays untagged and the load uncounted until the next load request.
  wire load_accept = s_load_valid && s_load_ready;
  wire cancel_taken = s_load_cancel && loading != 4'b0000;

  logic cancel_words_reg;
  logic cancel_load_reg;
  logic [1:0] cancel_age_reg;
  logic [1:0] cancel_entry_reg;

  always @(posedge clk) begin
    if (!checked_rst_n) begin
      cancel_words_reg <= 1'b0;
      cancel_load_reg  <= 1'b0;
      cancel_age_reg   <= '0;
    end else if (cancel_taken) begin
      cancel_words_reg <= 1'b1;
      cancel_load_reg  <= 1'b1;
      cancel_age_reg   <= 2'd1;
      cancel_entry_reg <= loading[3] ? 2'd3 : loading[2] ? 2'd2 : loading[1] ? 2'd1 : 2'd0;
    end else begin
      if (m_tl_req_valid && m_tl_req_ready) cancel_words_reg <= 1'b0;
      if (load_accept) cancel_load_reg <= 1'b0;
      if (cancel_age_reg != 2'd3) cancel_age_reg <= cancel_age_reg + 2'd1;
    end
  end

  // read by the copies' checkers
  wire copies_closed = cancel_words_reg && cancel_age_reg >= 2'd2;

  a_cancel_stops_copies :
  assert property (@(posedge clk) disable iff (!checked_rst_n) cancel_words_reg |-> !word_load)
  else $error("kl_lane_tbl: a word of a cancelled load went on to the copies");

  a_cancel_stops_broadcast :
  assert property (@(posedge clk) disable iff (!checked_rst_n) copies_closed |-> !m_tl_word_valid)
  else $error("kl_lane_tbl: broadcast word %0d two cycles after a cancel", m_tl_word_index);

  a_cancel_withdraws_request :
  assert property (@(posedge clk) disable iff (!checked_rst_n) cancel_load_reg |-> !m_tl_req_valid)
  else $error("kl_lane_tbl: broadcast requested for a cancelled load");

  a_cancel_not_counted :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cancel_load_reg |-> !s_load_done && !load_pulse)
  else $error("kl_lane_tbl: a cancelled load reported done");

  a_cancel_tag_cleared :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      cancel_load_reg && cancel_age_reg >= 2'd2 |->
      !tag_valid[cancel_entry_reg] && !loading[cancel_entry_reg])
  else $error("kl_lane_tbl: set %0d bank %0d tagged or loading two cycles after its cancel",
              cancel_entry_reg[1], cancel_entry_reg[0]);

  a_done_only_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) m_tl_done |-> loading != 4'b0000)
  else $error("kl_lane_tbl: m_tl_done with no load");

  // bank state
  a_one_bank_loading :
  assert property (@(posedge clk) disable iff (!checked_rst_n) $countones(loading) <= 1)
  else $error("kl_lane_tbl: more than one bank loading");

  a_loading_untagged :
  assert property (@(posedge clk) disable iff (!checked_rst_n) (tag_valid & loading) == 4'b0000)
  else $error("kl_lane_tbl: a bank being loaded has a valid tag");

  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!checked_rst_n) s_load_ready == (loading == 4'b0000))
  else $error("kl_lane_tbl: s_load_ready disagrees with loading");

  a_pulses_agree :
  assert property (@(posedge clk) disable iff (!checked_rst_n) load_pulse == s_load_done)
  else $error("kl_lane_tbl: load_pulse and s_load_done differ");

  a_done_ends_load :
  assert property (@(posedge clk) disable iff (!checked_rst_n) s_load_done |-> loading == 4'b0000)
  else $error("kl_lane_tbl: s_load_done while a load is still running");

  // tags follow their slot
  genvar tag;
  generate
    for (tag = 0; tag < 4; tag = tag + 1) begin : g_tag
      a_tag_dropped :
      assert property (@(posedge clk) disable iff (!checked_rst_n)
          tag_valid[tag] && prof_busy[tag_slot[tag*2+:2]] |=> !tag_valid[tag])
      else $error("kl_lane_tbl: tag %0d kept while its slot is busy", tag);
    end
  endgenerate

  a_reset_state :
  assert property (@(posedge clk)
      reset_seen && !rst_n |=> tag_valid == 4'b0000 && loading == 4'b0000 && !s_load_done)
  else $error("kl_lane_tbl: tags, loading or s_load_done after reset");

endmodule

bind kl_lane_tbl kl_lane_tbl_chk u_kl_lane_tbl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sel_bank       (sel_bank),
    .s_load_valid   (s_load_valid),
    .s_load_ready   (s_load_ready),
    .s_load_set     (s_load_set),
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
    .m_tl_req_set   (m_tl_req_set),
    .m_tl_cancel    (m_tl_cancel),
    .m_tl_word_valid(m_tl_word_valid),
    .m_tl_word_index(m_tl_word_index),
    .m_tl_done      (m_tl_done),
    .word_valid     (word_valid_reg),
    .word_set       (current_set_reg),
    .word_bank      (current_bank_reg),
    .word_index     (word_index_reg),
    .word_load      (word_load),
    .cn_words       (CN_END),
    .image_words    (IMAGE_END)
);
