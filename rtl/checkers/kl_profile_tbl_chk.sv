// Assertions for kl_profile_tbl
`include "kl_defs.vh"

module kl_profile_tbl_chk #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter [2:0] ST_IDLE = 3'd0,
    parameter [2:0] ST_DATA = 3'd2,
    parameter integer STORE_AW = 11,
    parameter integer PH_STORE_AW = 11,
    parameter integer PH_STORE_DEPTH = 2048,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                    s_job_valid,
    input wire                    s_job_ready,
    input wire [   `KL_TAG_W-1:0] s_job_tag,
    input wire [  `KL_RING_W-1:0] s_job_ring,
    input wire [  `KL_SLOT_W-1:0] s_job_slot,
    input wire [  `KL_ADDR_W-1:0] s_job_src,
    input wire                    m_done_valid,
    input wire                    m_done_ready,
    input wire [   `KL_TAG_W-1:0] m_done_tag,
    input wire [`KL_STATUS_W-1:0] m_done_status,

    input wire                  m_prof_rreq_valid,
    input wire                  m_prof_rreq_ready,
    input wire [`KL_ADDR_W-1:0] m_prof_rreq_addr,
    input wire [ `KL_LEN_W-1:0] m_prof_rreq_beats,
    input wire                  m_prof_rdata_valid,
    input wire                  m_prof_rdata_ready,
    input wire [`KL_AXI_DW-1:0] m_prof_rdata,
    input wire                  m_prof_rdata_last,
    input wire                  m_prof_rdata_err,

    input wire [`KL_SLOTS-1:0] prof_valid,
    input wire [`KL_SLOTS-1:0] prof_busy,

    input wire                    s_tl_req_valid,
    input wire                    s_tl_req_ready,
    input wire [  `KL_SLOT_W-1:0] s_tl_req_slot,
    input wire [ `KL_PHASE_W-1:0] s_tl_req_phase,
    input wire                    s_tl_req_set,
    input wire                    s_tl_cancel,
    input wire                    s_tl_word_valid,
    input wire [`KL_PH_IDX_W-1:0] s_tl_word_index,
    input wire                    s_tl_done,
    input wire                    s_ft_req_valid,
    input wire                    s_ft_req_ready,
    input wire [  `KL_SLOT_W-1:0] s_ft_req_slot,
    input wire                    s_ft_word_valid,
    input wire [`KL_FE_IDX_W-1:0] s_ft_word_index,
    input wire                    s_ft_done,
    input wire                    busy,

    // internal
    input wire [2:0] state_reg,
    input wire [`KL_SLOT_W-1:0] slot_reg,
    input wire load_push,
    input wire fifo_s_ready,
    input wire fifo_m_valid,
    input wire [1:0] fifo_count,
    input wire tl_rd_en,
    input wire ft_rd_en,
    input wire ph_write,
    input wire [STORE_AW-1:0] head_addr,
    input wire [PH_STORE_AW-1:0] tl_rd_addr,
    input wire [7:0] image_m_reg,
    input wire layout_beat,
    input wire layout_bad,
    input wire fe_write,
    input wire tl_active,
    input wire ft_active
);

  `include "kl_chk_start.svh"

  `include "kl_params.vh"


  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  // handshakes hold until taken
  assert_job_hold :
  assert property (s_job_valid && !s_job_ready |=> s_job_valid && $stable(
      {s_job_tag, s_job_ring, s_job_slot, s_job_src}
  ));
  assert_done_hold :
  assert property (m_done_valid && !m_done_ready |=> m_done_valid && $stable(
      {m_done_tag, m_done_status}
  ));
  assert_rreq_hold :
  assert property (m_prof_rreq_valid && !m_prof_rreq_ready |=> m_prof_rreq_valid && $stable(
      {m_prof_rreq_addr, m_prof_rreq_beats}
  ));
  assert_rdata_hold :
  assert property (m_prof_rdata_valid && !m_prof_rdata_ready |=> m_prof_rdata_valid && $stable(
      {m_prof_rdata, m_prof_rdata_last, m_prof_rdata_err}
  ));
  assert_tl_req_hold :
  assert property (s_tl_req_valid && !s_tl_req_ready && !s_tl_cancel |=> s_tl_req_valid && $stable(
      {s_tl_req_slot, s_tl_req_phase, s_tl_req_set}
  ));
  assert_ft_req_hold :
  assert property (s_ft_req_valid && !s_ft_req_ready |=> s_ft_req_valid && $stable(s_ft_req_slot));

  // a whole image in one request
  assert_rreq_beats :
  assert property (m_prof_rreq_valid |-> m_prof_rreq_beats == PROF_BEATS[`KL_LEN_W-1:0]);

  // no broadcast starts from a slot being loaded
  assert_tl_not_busy :
  assert property (s_tl_req_valid && s_tl_req_ready |-> !prof_busy[s_tl_req_slot]);
  assert_ft_not_busy :
  assert property (s_ft_req_valid && s_ft_req_ready |-> !prof_busy[s_ft_req_slot]);

  // slot state
  assert_valid_or_busy :
  assert property (!(|(prof_valid & prof_busy)));
  assert_one_busy :
  assert property ($onehot0(prof_busy));
  assert_busy_while_loading :
  assert property (state_reg != ST_IDLE |-> prof_busy[slot_reg]);
  assert_job_only_idle :
  assert property (s_job_ready |-> state_reg == ST_IDLE);
  assert_rdata_only_loading :
  assert property (m_prof_rdata_ready |-> state_reg == ST_DATA);

  // load FIFO and store ports
  assert_fifo_push :
  assert property (load_push |-> fifo_s_ready);
  assert_fifo_count :
  assert property (fifo_count <= 2'd2);
  assert_fifo_empty_idle :
  assert property (state_reg == ST_IDLE |-> !fifo_m_valid);
  assert_phase_port :
  assert property (!(ph_write && tl_rd_en));
  assert_frontend_port :
  assert property (!(fe_write && ft_rd_en));
  assert_busy_output :
  assert property ((tl_active || ft_active || state_reg != ST_IDLE) |-> busy);

  // phase store accesses stay inside the store
  assert_phase_write_range :
  assert property (ph_write |-> int'(head_addr) < PH_STORE_DEPTH);
  assert_phase_read_range :
  assert property (tl_rd_en |-> int'(tl_rd_addr) < PH_STORE_DEPTH);

  // a load completes OK only with a field and layout of the build
  reg layout_ok_reg;
  always @(posedge clk) begin
    if (s_job_valid && s_job_ready) layout_ok_reg <= 1'b0;
    else if (layout_beat) layout_ok_reg <= !layout_bad;
  end

  assert_ok_layout :
  assert property (m_done_valid && m_done_status == `KL_ST_OK |-> layout_ok_reg);
  assert_ok_field :
  assert property (m_done_valid && m_done_status ==
  `KL_ST_OK
  |-> image_m_reg >= 8'd2 && int'(image_m_reg) <= GF_M_MAX);

  // Broadcasts: a set's words in index order from the set's first word, and
  // done right after its last one
  reg [`KL_PH_IDX_W:0] tl_count;
  reg [`KL_PH_IDX_W:0] tl_end;
  reg [`KL_FE_IDX_W:0] ft_count;

  always @(posedge clk) begin
    if (s_tl_req_valid && s_tl_req_ready) begin
      tl_end <= s_tl_req_set ? PH_WORDS[`KL_PH_IDX_W:0] : TBL_CN_WORDS[`KL_PH_IDX_W:0];
    end
    if (!checked_rst_n || s_tl_cancel) tl_count <= '0;
    else if (s_tl_req_valid && s_tl_req_ready) begin
      tl_count <= s_tl_req_set ? TBL_CN_WORDS[`KL_PH_IDX_W:0] : '0;
    end else if (s_tl_word_valid) tl_count <= tl_count + 1'b1;
    if (!checked_rst_n || (s_ft_req_valid && s_ft_req_ready)) ft_count <= '0;
    else if (s_ft_word_valid) ft_count <= ft_count + 1'b1;
  end

  assert_tl_index :
  assert property (s_tl_word_valid |-> s_tl_word_index == tl_count[`KL_PH_IDX_W-1:0]);
  assert_tl_done_count :
  assert property (s_tl_done |-> tl_count == tl_end);
  assert_tl_done_alone :
  assert property (s_tl_done |-> !s_tl_word_valid);
  assert_ft_index :
  assert property (s_ft_word_valid |-> s_ft_word_index == ft_count[`KL_FE_IDX_W-1:0]);
  assert_ft_done_count :
  assert property (s_ft_done |-> ft_count == FE_WORDS[`KL_FE_IDX_W:0]);
  assert_tl_words_active :
  assert property (s_tl_word_valid |-> tl_active);
  assert_ft_words_active :
  assert property (s_ft_word_valid |-> ft_active);
  assert_tl_after_cancel :
  assert property (s_tl_cancel |=> !s_tl_word_valid && !s_tl_done && !tl_active && !tl_rd_en);

  // single-expression forms for the formal flow
  formal_valid_or_busy :
  assert property (@(posedge clk) !checked_rst_n || !(|(prof_valid & prof_busy)));
  formal_phase_port :
  assert property (@(posedge clk) !checked_rst_n || !(ph_write && tl_rd_en));
  formal_frontend_port :
  assert property (@(posedge clk) !checked_rst_n || !(fe_write && ft_rd_en));
  formal_one_busy :
  assert property (@(posedge clk) !checked_rst_n || $onehot0(prof_busy));

endmodule

bind kl_profile_tbl kl_profile_tbl_chk #(
    .LANES(LANES),
    .EDGES(EDGES),
    .MSG_W(MSG_W),
    .ST_IDLE(ST_IDLE),
    .ST_DATA(ST_DATA),
    .STORE_AW(STORE_AW),
    .PH_STORE_AW(PH_STORE_AW),
    .PH_STORE_DEPTH(PH_STORE_DEPTH),
    .GF_M_MAX(GF_M_MAX)
) u_kl_profile_tbl_chk (.*);
