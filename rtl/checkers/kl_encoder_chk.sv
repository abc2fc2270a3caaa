// Assertions for kl_encoder
`include "kl_defs.vh"

module kl_encoder_chk #(
    parameter integer LANES = 16,
    parameter integer GF_M_MAX = 4,
    parameter [3:0] ST_IDLE = 4'd0,
    parameter [3:0] ST_REQ = 4'd5,
    parameter [3:0] ST_UNPACK = 4'd6,
    parameter [3:0] ST_OUT = 4'd10
) (
    input wire clk,
    input wire rst_n,

    input wire                    s_job_valid,
    input wire                    s_job_ready,
    input wire [   `KL_TAG_W-1:0] s_job_tag,
    input wire [  `KL_RING_W-1:0] s_job_ring,
    input wire [  `KL_SLOT_W-1:0] s_job_slot,
    input wire [   `KL_LEN_W-1:0] s_job_e,
    input wire [   `KL_LEN_W-1:0] s_job_k0,
    input wire [   `KL_LEN_W-1:0] s_job_s,
    input wire [   `KL_LEN_W-1:0] s_job_p,
    input wire [   `KL_LEN_W-1:0] s_job_t,
    input wire [  `KL_ADDR_W-1:0] s_job_src,
    input wire [  `KL_ADDR_W-1:0] s_job_dst,
    input wire                    m_done_valid,
    input wire                    m_done_ready,
    input wire [   `KL_TAG_W-1:0] m_done_tag,
    input wire [`KL_STATUS_W-1:0] m_done_status,

    input wire                  m_enci_rreq_valid,
    input wire                  m_enci_rreq_ready,
    input wire [`KL_ADDR_W-1:0] m_enci_rreq_addr,
    input wire [ `KL_LEN_W-1:0] m_enci_rreq_beats,
    input wire                  m_enci_rdata_valid,
    input wire                  m_enci_rdata_ready,
    input wire [`KL_AXI_DW-1:0] m_enci_rdata,
    input wire                  m_enci_rdata_last,
    input wire                  m_enci_rdata_err,
    input wire                  m_enco_wreq_valid,
    input wire                  m_enco_wreq_ready,
    input wire [`KL_ADDR_W-1:0] m_enco_wreq_addr,
    input wire [ `KL_LEN_W-1:0] m_enco_wreq_beats,
    input wire                  m_enco_wdata_valid,
    input wire                  m_enco_wdata_ready,
    input wire [`KL_AXI_DW-1:0] m_enco_wdata,
    input wire [`KL_AXI_SW-1:0] m_enco_wstrb,

    // internal
    input wire [3:0] state_reg,
    input wire [`KL_GF_M_W-1:0] gf_m_reg,
    input wire buf_wr_en,
    input wire [LANES*GF_M_MAX-1:0] buf_wr_data,
    input wire group_write,
    input wire parity_write,
    input wire unpack_done_reg,
    input wire synd_read,
    input wire buf_rd_en,
    input wire buf_wr_en_reg,
    input wire synd_busy,
    input wire parity_done,
    input wire walk_idle,
    input wire seg_valid,
    input wire seg_accept,
    input wire [`KL_SHIFT_W-1:0] seg_offset,
    input wire [$clog2(LANES + 1)-1:0] seg_count,
    input wire [`KL_Z_W-1:0] z_reg,
    input wire out_read_reg,
    input wire pack_valid_reg,
    input wire pack_flush,
    input wire pack_out_valid,
    input wire out_s_ready,
    input wire info_valid,
    input wire info_ready,
    input wire info_last,
    input wire [`KL_LEN_W-1:0] info_beats_len
);

  `include "kl_chk_start.svh"

  localparam integer LANE_CNT_W = $clog2(LANES + 1);
  localparam [LANE_CNT_W-1:0] ALL_LANES = LANES[LANE_CNT_W-1:0];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  // Handshakes hold until taken. A reset drops every offer, and the default
  // disable leaves out only the cycle in which reset is low, so each rule
  // starts in a cycle out of reset.
  assert_job_hold :
  assert property (checked_rst_n && s_job_valid && !s_job_ready |=> s_job_valid && $stable(
      {s_job_tag, s_job_ring, s_job_slot, s_job_e, s_job_k0, s_job_s, s_job_p, s_job_t, s_job_src,
       s_job_dst}
  ));
  assert_done_hold :
  assert property (checked_rst_n && m_done_valid && !m_done_ready |=> m_done_valid && $stable(
      {m_done_tag, m_done_status}
  ));
  assert_rreq_hold :
  assert property (checked_rst_n && m_enci_rreq_valid && !m_enci_rreq_ready |=>
      m_enci_rreq_valid && $stable({m_enci_rreq_addr, m_enci_rreq_beats}));
  assert_rdata_hold :
  assert property (checked_rst_n && m_enci_rdata_valid && !m_enci_rdata_ready |=>
      m_enci_rdata_valid && $stable({m_enci_rdata, m_enci_rdata_last, m_enci_rdata_err}));
  assert_wreq_hold :
  assert property (checked_rst_n && m_enco_wreq_valid && !m_enco_wreq_ready |=>
      m_enco_wreq_valid && $stable({m_enco_wreq_addr, m_enco_wreq_beats}));
  assert_wdata_hold :
  assert property (checked_rst_n && m_enco_wdata_valid && !m_enco_wdata_ready |=>
      m_enco_wdata_valid && $stable({m_enco_wdata, m_enco_wstrb}));

  // requests carry at least one beat
  assert_rreq_beats :
  assert property (m_enci_rreq_valid |-> m_enci_rreq_beats != '0);
  assert_wreq_beats :
  assert property (m_enco_wreq_valid |-> m_enco_wreq_beats != '0);

  // write beats never outnumber the request
  reg [`KL_LEN_W:0] beats_left;

  always @(posedge clk) begin
    if (!checked_rst_n) beats_left <= '0;
    else if (m_enco_wreq_valid && m_enco_wreq_ready) beats_left <= {1'b0, m_enco_wreq_beats};
    else if (m_enco_wdata_valid && m_enco_wdata_ready) beats_left <= beats_left - 1'b1;
  end

  assert_wdata_counted :
  assert property (m_enco_wdata_valid |-> beats_left != '0);
  assert_wdata_strobes :
  assert property (m_enco_wdata_valid && beats_left > 1 |-> &m_enco_wstrb);
  assert_wdata_strobe_shape :
  assert property (m_enco_wdata_valid |-> ((m_enco_wstrb + 1'b1) & m_enco_wstrb) == '0);

  // buffer ports and pipeline
  assert_one_writer :
  assert property (!(group_write && parity_write));
  assert_one_reader :
  assert property (!(synd_read && seg_accept));
  assert_read_after_write :
  assert property (!(buf_rd_en && buf_wr_en_reg));
  assert_groups_bounded :
  assert property (group_write |-> state_reg == ST_UNPACK && !unpack_done_reg);
  assert_reads_in_unpack :
  assert property (m_enci_rdata_ready |-> state_reg == ST_UNPACK);
  assert_segment_size :
  assert property (seg_valid |-> seg_count != '0 && seg_count <= ALL_LANES);
  assert_segment_in_column :
  assert property (seg_valid |->
      {1'b0, seg_offset} + {{(`KL_Z_W - LANE_CNT_W) {1'b0}}, seg_count} <= z_reg);
  assert_segments_in_out :
  assert property (seg_accept |-> state_reg == ST_OUT);

  // Between jobs, in idle and setup, no unit still runs or holds a result of
  // the last job, whether it ended after its output or early. Setup loads the
  // new Z before the walk restarts.
  wire between_jobs = (state_reg < ST_REQ);

  assert_walk_idle_between_jobs :
  assert property (between_jobs |-> walk_idle && !seg_valid);
  assert_units_idle_between_jobs :
  assert property (between_jobs |-> !synd_busy && !parity_done && !out_read_reg &&
                   !pack_valid_reg && !pack_flush && !pack_out_valid && !m_enco_wdata_valid);

  assert_beat_room :
  assert property (pack_out_valid |-> out_s_ready);

  // Information beats are taken as they arrive, asked for two bursts at a time,
  // and all of them unless the job stops. None comes after the last.
  assert_rdata_taken :
  assert property (m_enci_rdata_valid |-> m_enci_rdata_ready);
  assert_rreq_size :
  assert property (m_enci_rreq_valid |-> int'(m_enci_rreq_beats) <= 2 * `KL_BURST_MAX);

  int info_asked;
  bit info_last_seen;

  always_ff @(posedge clk) begin
    if (!checked_rst_n || (s_job_valid && s_job_ready)) begin
      info_asked <= 0;
      info_last_seen <= 1'b0;
    end else begin
      if (m_enci_rreq_valid && m_enci_rreq_ready)
        info_asked <= info_asked + int'(m_enci_rreq_beats);
      if (info_valid && info_ready && info_last) info_last_seen <= 1'b1;
    end
  end

  assert_info_asked :
  assert property (m_done_valid && m_done_status == `KL_ST_OK |-> info_asked == int'(info_beats_len));
  assert_nothing_after_last :
  assert property (info_valid |-> !info_last_seen);

  // Every symbol written to the buffer, information or parity, lies in the
  // job's field, so no bit at m or above reaches a multiply or the packer.
  localparam [2:0] FIELD_M_MAX = 3'(GF_M_MAX);
  wire [GF_M_MAX-1:0] symbol_mask = {GF_M_MAX{1'b1}} << gf_m_reg;
  wire [LANES*GF_M_MAX-1:0] field_mask = {LANES{symbol_mask}};

  assert_symbols_in_field :
  assert property (buf_wr_en |-> (buf_wr_data & field_mask) == '0);
  assert_field_in_build :
  assert property (state_reg != ST_IDLE && state_reg >= ST_UNPACK |->
                   gf_m_reg >= 3'd2 && gf_m_reg <= FIELD_M_MAX);

  // encodes in GF(32) and GF(64) that complete
  wire encode_ok = m_done_valid && m_done_ready && m_done_status == `KL_ST_OK;
  cover_encode_gf32 :
  cover property (encode_ok && gf_m_reg == 3'd5);
  cover_encode_gf64 :
  cover property (encode_ok && gf_m_reg == 3'd6);

  // single-expression forms for the formal flow
  formal_one_writer :
  assert property (@(posedge clk) !checked_rst_n || !(group_write && parity_write));
  formal_one_reader :
  assert property (@(posedge clk) !checked_rst_n || !(synd_read && seg_accept));
  formal_read_after_write :
  assert property (@(posedge clk) !checked_rst_n || !(buf_rd_en && buf_wr_en_reg));
  formal_beat_room :
  assert property (@(posedge clk) !checked_rst_n || !pack_out_valid || out_s_ready);
  formal_walk_idle_between_jobs :
  assert property (@(posedge clk) !checked_rst_n || !between_jobs || (walk_idle && !seg_valid));
  formal_idle_quiet :
  assert property (@(posedge clk) !checked_rst_n || state_reg != ST_IDLE || !m_enco_wdata_valid);

endmodule

bind kl_encoder kl_encoder_chk #(
    .LANES    (LANES),
    .GF_M_MAX (GF_M_MAX),
    .ST_IDLE  (ST_IDLE),
    .ST_REQ   (ST_REQ),
    .ST_UNPACK(ST_UNPACK),
    .ST_OUT   (ST_OUT)
) u_kl_encoder_chk (.*);
