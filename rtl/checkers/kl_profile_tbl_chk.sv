// Assertions for kl_profile_tbl
`include "kl_defs.vh"

module kl_profile_tbl_chk #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter [1:0] ST_IDLE = 2'd0,
    parameter [1:0] ST_DATA = 2'd1,
    parameter integer STORE_AW = 11,
    parameter integer PH_STORE_AW = 11,
    parameter integer PH_STORE_DEPTH = 2048,
    parameter integer GF_M_MAX = 4,
    parameter integer LOAD_DEPTH = 64,
    parameter integer CREDIT_W = 7,
    parameter integer DUE_W = 8,
    parameter integer HDR_W = 5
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

    input wire [           `KL_SLOTS-1:0] prof_valid,
    input wire [           `KL_SLOTS-1:0] prof_busy,
    input wire [`KL_SLOTS*`KL_CIRC_W-1:0] prof_ncirc,
    input wire [           `KL_SLOTS-1:0] prof_layered,

    input wire [     `KL_SLOT_W-1:0] list_a_slot,
    input wire [     `KL_CIRC_W-1:0] list_a_index,
    input wire [`KL_ROW_ENTRY_W-1:0] list_a_row_entry,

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
    input wire [1:0] state_reg,
    input wire [`KL_SLOT_W-1:0] slot_reg,
    input wire load_push,
    input wire load_pop,
    input wire load_valid,
    input wire [CREDIT_W-1:0] load_count,
    input wire [CREDIT_W-1:0] credit_reg,
    input wire [DUE_W-1:0] due_reg,
    input wire ask,
    input wire ask_header,
    input wire [CREDIT_W-1:0] ask_words,
    input wire word_dropped,
    input wire half_reg,
    input wire tl_rd_en,
    input wire ft_rd_en,
    input wire ph_write,
    input wire [STORE_AW-1:0] head_addr,
    input wire [PH_STORE_AW-1:0] tl_rd_addr,
    input wire [7:0] image_m_reg,
    input wire refuse_reg,
    input wire scalar_beat,
    input wire scalar_bad,
    input wire [3:0] entry_bad,
    input wire layout_beat,
    input wire layout_bad,
    input wire schedule_bad,
    input wire [`KL_AXI_DW-1:0] header_data_reg,
    input wire row_beat,
    input wire [`KL_CIRC_W-1:0] row_beat_base,
    input wire [4*`KL_RE_FIRST_BIT-1:0] beat_fields,
    input wire col_beat,
    input wire [HDR_W-1:0] header_index_reg,
    input wire header_valid_reg,
    input wire [7:0] image_c_reg,
    input wire link_we,
    input wire [`KL_CIRC_W-1:0] link_index,
    input wire [`KL_ROW_ENTRY_W-`KL_RE_OTHER_A_LSB-1:0] link_data,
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
  assert property (checked_rst_n && s_job_valid && !s_job_ready |=> s_job_valid && $stable(
      {s_job_tag, s_job_ring, s_job_slot, s_job_src}
  ));
  assert_done_hold :
  assert property (checked_rst_n && m_done_valid && !m_done_ready |=> m_done_valid && $stable(
      {m_done_tag, m_done_status}
  ));
  assert_rreq_hold :
  assert property (checked_rst_n && m_prof_rreq_valid && !m_prof_rreq_ready |=>
                   m_prof_rreq_valid && $stable(
      {m_prof_rreq_addr, m_prof_rreq_beats}
  ));
  assert_rdata_hold :
  assert property (checked_rst_n && m_prof_rdata_valid && !m_prof_rdata_ready |=>
                   m_prof_rdata_valid && $stable(
      {m_prof_rdata, m_prof_rdata_last, m_prof_rdata_err}
  ));
  assert_tl_req_hold :
  assert property (checked_rst_n && s_tl_req_valid && !s_tl_req_ready && !s_tl_cancel |=>
                   s_tl_req_valid && $stable(
      {s_tl_req_slot, s_tl_req_phase, s_tl_req_set}
  ));
  assert_ft_req_hold :
  assert property (checked_rst_n && s_ft_req_valid && !s_ft_req_ready |=>
                   s_ft_req_valid && $stable(s_ft_req_slot));

  // the header first, then requests of 1 to 16 beat pairs
  assert_rreq_beats :
  assert property (m_prof_rreq_valid |-> (m_prof_rreq_beats == `KL_PROF_HDR_BEATS) ||
                   (m_prof_rreq_beats != '0 && m_prof_rreq_beats <= 2 * `KL_BURST_MAX &&
                    !m_prof_rreq_beats[0]));

  // Image requests in order: each starts where the one before ended, and
  // together they cover the image exactly once.
  reg [`KL_ADDR_W-1:0] next_addr;
  reg [`KL_LEN_W:0] asked;

  always @(posedge clk) begin
    if (s_job_valid && s_job_ready) begin
      next_addr <= s_job_src;
      asked <= '0;
    end else if (m_prof_rreq_valid && m_prof_rreq_ready) begin
      next_addr <= next_addr + `KL_ADDR_W'({m_prof_rreq_beats, 4'd0});
      asked <= asked + (`KL_LEN_W + 1)'(m_prof_rreq_beats);
    end
  end

  assert_rreq_addr :
  assert property (m_prof_rreq_valid |-> m_prof_rreq_addr == next_addr);
  assert_rreq_within_image :
  assert property (m_prof_rreq_valid |-> int'(asked) + int'(m_prof_rreq_beats) <= PROF_BEATS);
  assert_rreq_header_first :
  assert property (m_prof_rreq_valid && asked == '0 |->
                   m_prof_rreq_beats == `KL_PROF_HDR_BEATS);
  assert_rreq_loading :
  assert property (m_prof_rreq_valid |-> state_reg == ST_DATA);

  // Every beat presented is taken in the same cycle, and only beats that were
  // asked for arrive, so the unit never holds the shared read channel.
  assert_rdata_taken :
  assert property (m_prof_rdata_valid |-> m_prof_rdata_ready);
  assert_rdata_asked :
  assert property (m_prof_rdata_valid |-> due_reg != '0);
  assert_done_after_beats :
  assert property (m_done_valid |-> due_reg == '0);

  // A refused load asks for nothing more. Refused in its header, it has asked
  // for the header and at most the 64 words that the buffer's credit allows.
  reg header_refused_reg;

  always @(posedge clk) begin
    if (s_job_valid && s_job_ready) header_refused_reg <= 1'b0;
    else if ((scalar_beat && scalar_bad) || entry_bad != '0 ||
             (layout_beat && (layout_bad || schedule_bad)))
      header_refused_reg <= 1'b1;
  end

  assert_refused_no_ask :
  assert property (refuse_reg |-> !ask);
  assert_refused_header_reads :
  assert property (m_done_valid && header_refused_reg |->
                   int'(asked) <= `KL_PROF_HDR_BEATS + 2 * LOAD_DEPTH);

  // Credit: the buffer room not yet promised. The words promised are those
  // of table requests issued (charged at issue) less the words that left the
  // buffer or were dropped, so credit plus promised words is the depth.
  int promised;

  always @(posedge clk) begin
    if (!checked_rst_n) promised <= 0;
    else promised <= promised + (ask ? int'(ask_words) : 0) - int'(load_pop) - int'(word_dropped);
  end

  assert_credit_range :
  assert property (int'(credit_reg) <= LOAD_DEPTH);
  assert_credit_covers_ask :
  assert property (ask |-> credit_reg >= ask_words);
  assert_credit_sum :
  assert property (int'(credit_reg) + promised == LOAD_DEPTH);
  assert_header_free :
  assert property (ask && ask_header |-> ask_words == '0);
  assert_credit_idle :
  assert property (state_reg == ST_IDLE |-> int'(credit_reg) == LOAD_DEPTH && due_reg == '0);

  // the buffer holds only words that were promised a place, so it never
  // overflows
  assert_buffer_promised :
  assert property (int'(load_count) + int'(half_reg) <= promised);
  assert_buffer_room :
  assert property (load_push |-> int'(load_count) < LOAD_DEPTH || load_pop);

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

  // load buffer and store ports
  assert_buffer_count :
  assert property (int'(load_count) <= LOAD_DEPTH);
  assert_buffer_empty_idle :
  assert property (state_reg == ST_IDLE |-> !load_valid && load_count == '0);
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

  // A load completes OK only with a known schedule, and a valid slot shows
  // the schedule of its image. A version 2 image has no schedule byte and is
  // flooding.
  reg [7:0] schedule_reg;
  reg [7:0] version_reg;
  reg [`KL_SLOTS-1:0] layered_model_reg;

  always @(posedge clk) begin
    if (header_valid_reg && header_index_reg == '0) version_reg <= header_data_reg[15:8];
    if (s_job_valid && s_job_ready) schedule_reg <= 8'hFF;
    else if (layout_beat) schedule_reg <= (version_reg == 8'd2) ? 8'd0 : header_data_reg[23:16];
    if (m_done_valid && m_done_ready) layered_model_reg[slot_reg] <= (schedule_reg == 8'd1);
  end

  assert_ok_schedule :
  assert property (m_done_valid && m_done_status == `KL_ST_OK |-> schedule_reg <= 8'd1);
  assert_ok_version :
  assert property (m_done_valid && m_done_status == `KL_ST_OK |-> version_reg inside {8'd2, 8'd3});
  assert_schedule_refused :
  assert property (layout_beat && version_reg == 8'd3 && header_data_reg[23:16] > 8'd1 |-> schedule_bad);

  generate
    for (genvar slot = 0; slot < `KL_SLOTS; slot++) begin : g_layered
      assert_layered_record :
      assert property (prof_valid[slot] |-> prof_layered[slot] == layered_model_reg[slot]);
    end
  endgenerate

  // Column links written by a load, against the lists of its own header: one
  // write per entry, the others in the entry's column and in column-order
  // list order, b zero in a degree-2 column, and the availability bits the
  // index comparisons. The image may still be refused while they are written,
  // so each rule sets a flag that an OK completion must find clear.
  localparam integer FIELD_W = `KL_RE_FIRST_BIT;
  localparam integer COL_FIRST_BEAT = 1 + `KL_CIRC_MAX * 4 / 16;

  reg [`KL_COL_W-1:0] column_of[`KL_CIRC_MAX];
  int order_place[`KL_CIRC_MAX];
  reg [`KL_CIRC_MAX-1:0] linked_reg;
  reg link_twice_reg;
  reg link_range_reg;
  reg link_column_reg;
  reg link_order_reg;
  reg link_degree_reg;
  reg link_avail_reg;

  wire [`KL_CIRC_W-1:0] link_a = link_data[0+:`KL_CIRC_W];
  wire [`KL_CIRC_W-1:0] link_b = link_data[`KL_CIRC_W+:`KL_CIRC_W];
  wire link_avail_a = link_data[2*`KL_CIRC_W];
  wire link_avail_b = link_data[2*`KL_CIRC_W+1];
  wire link_deg3 = link_data[2*`KL_CIRC_W+2];

  function automatic int column_degree(input int column);
    int count = 0;
    for (int index = 0; index < int'(image_c_reg) && index < `KL_CIRC_MAX; index++) begin
      if (int'(column_of[index]) == column) count++;
    end
    return count;
  endfunction

  always @(posedge clk) begin
    if (row_beat) begin
      for (int lane = 0; lane < 4; lane++) begin
        column_of[int'(row_beat_base)+lane] <= beat_fields[lane*FIELD_W+`KL_RE_COL_LSB+:`KL_COL_W];
      end
    end
    if (col_beat) begin
      for (int lane = 0; lane < 16; lane++) begin
        int place;
        int circ;
        place = (int'(header_index_reg) - COL_FIRST_BEAT) * 16 + lane;
        circ  = int'(header_data_reg[8*lane+:8]);
        if (place < int'(image_c_reg) && circ < `KL_CIRC_MAX) order_place[circ] <= place;
      end
    end
  end

  always @(posedge clk) begin
    if (!checked_rst_n || (s_job_valid && s_job_ready)) begin
      linked_reg <= '0;
      link_twice_reg <= 1'b0;
      link_range_reg <= 1'b0;
      link_column_reg <= 1'b0;
      link_order_reg <= 1'b0;
      link_degree_reg <= 1'b0;
      link_avail_reg <= 1'b0;
    end else if (link_we) begin
      int own;
      int degree;
      own = int'(link_index);
      linked_reg[link_index] <= 1'b1;
      if (own >= int'(image_c_reg) || int'(link_a) >= int'(image_c_reg)) link_range_reg <= 1'b1;
      else begin
        if (linked_reg[link_index]) link_twice_reg <= 1'b1;
        degree = column_degree(int'(column_of[own]));
        if (link_deg3 != (degree == 3)) link_degree_reg <= 1'b1;
        if (link_a == link_index || column_of[link_a] != column_of[own]) link_column_reg <= 1'b1;
        if (link_avail_a != (link_a < link_index)) link_avail_reg <= 1'b1;
        if (link_deg3) begin
          if (int'(link_b) >= int'(image_c_reg)) link_range_reg <= 1'b1;
          else begin
            if (link_b == link_index || link_b == link_a || column_of[link_b] != column_of[own])
              link_column_reg <= 1'b1;
            if (order_place[link_a] >= order_place[link_b]) link_order_reg <= 1'b1;
            if (link_avail_b != (link_b < link_index)) link_avail_reg <= 1'b1;
          end
        end else if (link_b != '0 || link_avail_b) link_degree_reg <= 1'b1;
      end
    end
  end

  wire load_ok_done = m_done_valid && m_done_status == `KL_ST_OK;

  assert_link_every_entry :
  assert property (load_ok_done |-> linked_reg == `KL_CIRC_MAX'((64'd1 << image_c_reg) - 1));
  assert_link_once :
  assert property (load_ok_done |-> !link_twice_reg);
  assert_link_range :
  assert property (load_ok_done |-> !link_range_reg);
  assert_link_same_column :
  assert property (load_ok_done |-> !link_column_reg);
  assert_link_column_order :
  assert property (load_ok_done |-> !link_order_reg);
  assert_link_degree :
  assert property (load_ok_done |-> !link_degree_reg);
  assert_link_avail :
  assert property (load_ok_done |-> !link_avail_reg);

  // the link fields as list port A shows them for a valid slot
  wire [`KL_CIRC_W-1:0] port_c = prof_ncirc[list_a_slot*`KL_CIRC_W+:`KL_CIRC_W];
  wire port_used = prof_valid[list_a_slot] && list_a_index < port_c;
  wire [`KL_CIRC_W-1:0] port_a = list_a_row_entry[`KL_RE_OTHER_A_LSB+:`KL_CIRC_W];
  wire [`KL_CIRC_W-1:0] port_b = list_a_row_entry[`KL_RE_OTHER_B_LSB+:`KL_CIRC_W];
  wire port_avail_a = list_a_row_entry[`KL_RE_AVAIL_A_BIT];
  wire port_avail_b = list_a_row_entry[`KL_RE_AVAIL_B_BIT];
  wire port_deg3 = list_a_row_entry[`KL_RE_VDEG3_BIT];

  assert_port_other_a :
  assert property (port_used |-> port_a < port_c && port_a != list_a_index &&
                   port_avail_a == (port_a < list_a_index));
  assert_port_other_b :
  assert property (port_used && port_deg3 |-> port_b < port_c && port_b != list_a_index &&
                   port_b != port_a && port_avail_b == (port_b < list_a_index));
  assert_port_degree_2 :
  assert property (port_used && !port_deg3 |-> port_b == '0 && !port_avail_b);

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
    .GF_M_MAX(GF_M_MAX),
    .LOAD_DEPTH(LOAD_DEPTH),
    .CREDIT_W(CREDIT_W),
    .DUE_W(DUE_W),
    .HDR_W(HDR_W)
) u_kl_profile_tbl_chk (.*);
