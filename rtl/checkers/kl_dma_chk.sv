// Assertions bound into kl_dma
`include "kl_defs.vh"

module kl_dma_chk (
    input logic clk,
    input logic rst_n,
    input logic bus_rst_n,

    input logic [`KL_AXI_IDW-1:0] m_axi_awid,
    input logic [ `KL_ADDR_W-1:0] m_axi_awaddr,
    input logic [            7:0] m_axi_awlen,
    input logic [            2:0] m_axi_awsize,
    input logic [            1:0] m_axi_awburst,
    input logic                   m_axi_awlock,
    input logic [            3:0] m_axi_awcache,
    input logic [            2:0] m_axi_awprot,
    input logic                   m_axi_awvalid,
    input logic                   m_axi_awready,
    input logic [ `KL_AXI_DW-1:0] m_axi_wdata,
    input logic [ `KL_AXI_SW-1:0] m_axi_wstrb,
    input logic                   m_axi_wlast,
    input logic                   m_axi_wvalid,
    input logic                   m_axi_wready,
    input logic [`KL_AXI_IDW-1:0] m_axi_bid,
    input logic [            1:0] m_axi_bresp,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_bready,
    input logic [`KL_AXI_IDW-1:0] m_axi_arid,
    input logic [ `KL_ADDR_W-1:0] m_axi_araddr,
    input logic [            7:0] m_axi_arlen,
    input logic [            2:0] m_axi_arsize,
    input logic [            1:0] m_axi_arburst,
    input logic                   m_axi_arlock,
    input logic [            3:0] m_axi_arcache,
    input logic [            2:0] m_axi_arprot,
    input logic                   m_axi_arvalid,
    input logic                   m_axi_arready,
    input logic [`KL_AXI_IDW-1:0] m_axi_rid,
    input logic [            1:0] m_axi_rresp,
    input logic                   m_axi_rlast,
    input logic                   m_axi_rvalid,
    input logic                   m_axi_rready,

    input logic [           `KL_RD_CLIENTS-1:0] s_rreq_valid,
    input logic [           `KL_RD_CLIENTS-1:0] s_rreq_ready,
    input logic [`KL_RD_CLIENTS*`KL_ADDR_W-1:0] s_rreq_addr,
    input logic [ `KL_RD_CLIENTS*`KL_LEN_W-1:0] s_rreq_beats,
    input logic [           `KL_RD_CLIENTS-1:0] s_rdata_valid,
    input logic [           `KL_RD_CLIENTS-1:0] s_rdata_ready,
    input logic [               `KL_AXI_DW-1:0] s_rdata,
    input logic                                 s_rdata_last,
    input logic                                 s_rdata_err,
    input logic [           `KL_WR_CLIENTS-1:0] s_wreq_valid,
    input logic [           `KL_WR_CLIENTS-1:0] s_wreq_ready,
    input logic [`KL_WR_CLIENTS*`KL_ADDR_W-1:0] s_wreq_addr,
    input logic [ `KL_WR_CLIENTS*`KL_LEN_W-1:0] s_wreq_beats,
    input logic [           `KL_WR_CLIENTS-1:0] s_wdata_valid,
    input logic [           `KL_WR_CLIENTS-1:0] s_wdone_valid,
    input logic                                 halt,
    input logic                                 idle,

    // internal state
    input logic [                 3:0] rd_out_reg,
    input logic [                 3:0] wr_out_reg,
    input logic                        r_buf_ready,
    input logic                        r_buf_valid,
    input logic [                 2:0] r_buf_count,
    input logic [     `KL_AXI_IDW-1:0] r_buf_id,
    input logic [  `KL_RD_CLIENTS-1:0] rd_queue_valid,
    input logic [`KL_RD_CLIENTS*3-1:0] rd_queue_count,
    input logic [  `KL_RD_CLIENTS-1:0] rd_burst_valid,
    input logic [  `KL_RD_CLIENTS-1:0] rd_burst_take,
    input logic [  `KL_RD_CLIENTS-1:0] rd_burst_last,
    input logic [  `KL_WR_CLIENTS-1:0] wr_burst_take,
    input logic [  `KL_WR_CLIENTS-1:0] b_queue_ready,
    input logic [  `KL_WR_CLIENTS-1:0] b_queue_valid,
    input logic [`KL_WR_CLIENTS*4-1:0] b_queue_count,
    input logic                        w_queue_push,
    input logic                        w_queue_ready,
    input logic [                 3:0] w_queue_count
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  // The first edge after power-up follows no edge, so the unit is not yet in
  // reset there and its state is arbitrary. These checks skip every edge with
  // bus_rst_n low, that edge included, because a testbench holds rst_n low
  // from time 0.
  default disable iff (!checked_rst_n || !bus_rst_n);

  localparam int RD = `KL_RD_CLIENTS;
  localparam int WR = `KL_WR_CLIENTS;

  // AXI address channels: held until taken, legal bursts only
  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));
  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));
  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_ar_shape :
  assert property (@(posedge clk) !checked_rst_n || !m_axi_arvalid ||
      (m_axi_arlen <= 8'd15 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'd1 &&
       m_axi_araddr[3:0] == 4'd0 &&
       {1'b0, m_axi_araddr[11:0]} + {1'b0, m_axi_arlen, 4'd0} + 13'd16 <= 13'd4096));
  a_aw_shape :
  assert property (@(posedge clk) !checked_rst_n || !m_axi_awvalid ||
      (m_axi_awlen <= 8'd15 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'd1 &&
       m_axi_awaddr[3:0] == 4'd0 &&
       {1'b0, m_axi_awaddr[11:0]} + {1'b0, m_axi_awlen, 4'd0} + 13'd16 <= 13'd4096));
  // lock, cache and protection are tied to 0 on both address channels
  a_ar_attributes :
  assert property (@(posedge clk) !checked_rst_n || !m_axi_arvalid ||
      (!m_axi_arlock && m_axi_arcache == 4'd0 && m_axi_arprot == 3'd0));
  a_aw_attributes :
  assert property (@(posedge clk) !checked_rst_n || !m_axi_awvalid ||
      (!m_axi_awlock && m_axi_awcache == 4'd0 && m_axi_awprot == 3'd0));
  a_ar_id :
  assert property (@(posedge clk) !checked_rst_n || !m_axi_arvalid || m_axi_arid < 4'd5);
  a_aw_id :
  assert property (@(posedge clk) !checked_rst_n || !m_axi_awvalid || m_axi_awid < 4'd4);

  // outstanding bursts
  a_rd_out :
  assert property (@(posedge clk) !checked_rst_n || rd_out_reg <= 4'd8);
  a_wr_out :
  assert property (@(posedge clk) !checked_rst_n || wr_out_reg <= 4'd8);
  a_r_known_id :
  assert property (m_axi_rvalid |-> m_axi_rid < 4'd5 && !$isunknown(m_axi_rresp));
  a_b_known_id :
  assert property (m_axi_bvalid |-> m_axi_bid < 4'd4 && !$isunknown(m_axi_bresp));

  // bursts open on the bus, counted from the handshakes
  localparam int OPEN_W = 5;

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire b_take = m_axi_bvalid && m_axi_bready;

  logic [OPEN_W-1:0] rd_open_reg;
  logic [OPEN_W-1:0] wr_open_reg;

  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      rd_open_reg <= '0;
      wr_open_reg <= '0;
    end else begin
      rd_open_reg <= rd_open_reg + OPEN_W'(ar_take) - OPEN_W'(r_end);
      wr_open_reg <= wr_open_reg + OPEN_W'(aw_take) - OPEN_W'(b_take);
    end
  end

  a_rd_open :
  assert property (@(posedge clk) !checked_rst_n || rd_open_reg + OPEN_W'(m_axi_arvalid) <= 5'd8);
  a_wr_open :
  assert property (@(posedge clk) !checked_rst_n || wr_open_reg + OPEN_W'(m_axi_awvalid) <= 5'd8);

  // RREADY is a flop set a cycle ahead from the fill of the four-place read
  // buffer, which counts the beat taken at the edge but not the one leaving.
  // We count the buffer from the R and reader handshakes, and after every cycle
  // in which that fill leaves a place free, RREADY must be high. Readers that
  // take each beat as it arrives keep one beat in the buffer, so at the top
  // level RREADY stays high while read bursts are open. The stand-in readers
  // of the unit testbench hold beats back, and the rule is checked there too.
  localparam logic [2:0] R_BUF_PLACES = 3'd4;

  wire r_in = m_axi_rvalid && m_axi_rready;
  wire r_out = (s_rdata_valid & s_rdata_ready) != '0;
  logic [2:0] r_held_reg;
  logic r_room_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) r_held_reg <= '0;
    else r_held_reg <= r_held_reg + 3'(r_in) - 3'(r_out);
    r_room_reg <= bus_rst_n && (!rst_n || r_held_reg + 3'(r_in) < R_BUF_PLACES);
  end

  a_rready_open :
  assert property (r_room_reg |-> m_axi_rready)
  else $error("kl_dma: RREADY low after a cycle with %0d beats held and %0d arriving",
              $past(r_held_reg), $past(r_in));

  // W beats against the burst lengths of the AW requests, in order. A W beat
  // may come before its AW handshake, so bursts are tracked from the first
  // cycle their AWVALID is high.
  localparam int TRACK_DEPTH = 16;
  localparam int TRACK_AW = 4;

  logic [4:0] track_beats_mem[TRACK_DEPTH];
  logic [TRACK_AW-1:0] track_head_reg;
  logic [TRACK_AW-1:0] track_tail_reg;
  logic [TRACK_AW:0] track_count_reg;
  logic [4:0] w_beat_reg;

  logic aw_wait_reg;
  wire aw_offer = m_axi_awvalid && !aw_wait_reg;
  wire [4:0] head_beats = track_beats_mem[track_head_reg];
  wire w_burst_end = w_take && (w_beat_reg + 5'd1 == head_beats);

  always_ff @(posedge clk) begin
    if (aw_offer) track_beats_mem[track_tail_reg] <= m_axi_awlen[4:0] + 5'd1;
  end

  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      track_head_reg  <= '0;
      track_tail_reg  <= '0;
      track_count_reg <= '0;
      w_beat_reg      <= '0;
      aw_wait_reg     <= 1'b0;
    end else begin
      aw_wait_reg <= m_axi_awvalid && !m_axi_awready;
      if (aw_offer) track_tail_reg <= track_tail_reg + 1'b1;
      if (w_burst_end) track_head_reg <= track_head_reg + 1'b1;
      track_count_reg <= track_count_reg + (TRACK_AW + 1)'(aw_offer) - (TRACK_AW + 1)'(w_burst_end);
      if (w_burst_end) w_beat_reg <= '0;
      else if (w_take) w_beat_reg <= w_beat_reg + 5'd1;
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) !checked_rst_n || !m_axi_wvalid || track_count_reg != '0);
  a_wlast :
  assert property (@(posedge clk) !checked_rst_n || !m_axi_wvalid ||
      (m_axi_wlast == (w_beat_reg + 5'd1 == head_beats) && w_beat_reg < head_beats));

  // The master does not wait for AWREADY before WVALID. When the only burst
  // with W beats left is the one waiting for AWREADY and its client has data,
  // a W beat is offered within a cycle. The waiting burst is in the count
  // only from its second cycle of AWVALID.
  a_w_ahead_of_awready :
  assert property (m_axi_awvalid && aw_wait_reg && !m_axi_awready && track_count_reg == 1 &&
                   s_wdata_valid[m_axi_awid[1:0]] |-> ##[0:1] m_axi_wvalid);

  // no new burst while halted, and idle means nothing in flight
  a_halt_ar :
  assert property ($rose(m_axi_arvalid) |-> !$past(halt));
  a_halt_aw :
  assert property ($rose(m_axi_awvalid) |-> !$past(halt));
  a_idle :
  assert property (@(posedge clk) !checked_rst_n || !idle ||
      (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && rd_out_reg == 4'd0 &&
       wr_out_reg == 4'd0 && rd_open_reg == '0 && wr_open_reg == '0));

  // Reset. The unit is in reset at every edge after one with bus_rst_n low.
  // No valid or ready is high there, and both readies are high with every
  // valid low in the first cycle after the last such edge. These override
  // the default disable, which would otherwise switch them off in exactly the
  // cycles they check. They skip a cycle with a reset unknown.
  a_reset_bus :
  assert property (@(posedge clk) disable iff (1'b0)
      bus_rst_n === 1'b0 |=>
      !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready);
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
      rst_n !== 1'b0 || (s_rreq_ready == '0 && s_wreq_ready == '0));
  a_reset_ready :
  assert property (@(posedge clk) disable iff (1'b0)
      $past(bus_rst_n) === 1'b0 && bus_rst_n === 1'b1 |=>
      m_axi_rready && m_axi_bready && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);

  // Client side. The request readies are low at every edge at which the unit
  // is reset, and the clients drop their requests there, so the holds start
  // only at edges out of reset.
  a_rdata_one :
  assert property (@(posedge clk) !checked_rst_n || $onehot0(s_rdata_valid));
  a_wdone_one :
  assert property (@(posedge clk) !checked_rst_n || $onehot0(s_wdone_valid));
  a_rdata_hold :
  assert property (checked_rst_n && (s_rdata_valid & ~s_rdata_ready) != '0 |=> $stable(
      s_rdata_valid
  ) && $stable(
      {s_rdata, s_rdata_last, s_rdata_err}
  ));

  generate
    for (genvar c = 0; c < RD; c++) begin : g_rd
      a_req_hold :
      assert property (checked_rst_n && s_rreq_valid[c] && !s_rreq_ready[c] |=>
          s_rreq_valid[c] && $stable(
          s_rreq_addr[c*`KL_ADDR_W+:`KL_ADDR_W]
      ) && $stable(
          s_rreq_beats[c*`KL_LEN_W+:`KL_LEN_W]
      ));
      a_req_shape :
      assert property (s_rreq_valid[c] |->
          s_rreq_addr[c*`KL_ADDR_W+:4] == 4'd0 && s_rreq_beats[c*`KL_LEN_W+:`KL_LEN_W] != '0);
      a_data_owned :
      assert property (s_rdata_valid[c] |-> rd_queue_valid[c]);
      a_queue_depth :
      assert property (@(posedge clk) !checked_rst_n || rd_queue_count[c*3+:3] <= 3'd4);
      a_last_ends :
      assert property (rd_burst_take[c] && rd_burst_last[c] |=> !rd_burst_valid[c]);
    end
    for (genvar c = 0; c < WR; c++) begin : g_wr
      a_req_hold :
      assert property (checked_rst_n && s_wreq_valid[c] && !s_wreq_ready[c] |=>
          s_wreq_valid[c] && $stable(
          s_wreq_addr[c*`KL_ADDR_W+:`KL_ADDR_W]
      ) && $stable(
          s_wreq_beats[c*`KL_LEN_W+:`KL_LEN_W]
      ));
      a_req_shape :
      assert property (s_wreq_valid[c] |->
          s_wreq_addr[c*`KL_ADDR_W+:4] == 4'd0 && s_wreq_beats[c*`KL_LEN_W+:`KL_LEN_W] != '0);
      a_b_queue_room :
      assert property (@(posedge clk) !checked_rst_n || !wr_burst_take[c] || b_queue_ready[c]);
      a_b_queue_depth :
      assert property (@(posedge clk) !checked_rst_n || b_queue_count[c*4+:4] <= 4'd8);
      a_b_expected :
      assert property (m_axi_bvalid && m_axi_bready && m_axi_bid == c |-> b_queue_valid[c]);
    end
  endgenerate

  // internal queues never overflow
  a_r_buf_room :
  assert property (@(posedge clk) !checked_rst_n || !(m_axi_rvalid && m_axi_rready) || r_buf_ready);
  a_r_buf_depth :
  assert property (@(posedge clk) !checked_rst_n || r_buf_count <= 3'd4);
  a_r_buf_id :
  assert property (@(posedge clk) !checked_rst_n || !r_buf_valid || r_buf_id < 4'd5);
  a_w_queue_room :
  assert property (@(posedge clk) !checked_rst_n || !w_queue_push || w_queue_ready);
  a_w_queue_depth :
  assert property (@(posedge clk) !checked_rst_n || w_queue_count <= 4'd8);

  // a full burst of reads carries RLAST on its last beat only once per burst
  c_full_burst :
  cover property (m_axi_arvalid && m_axi_arready && m_axi_arlen == 8'd15);
  c_eight_out :
  cover property (rd_out_reg == 4'd8);

  // response low bits are read only here
  a_resp_known :
  assert property (m_axi_rvalid |-> !$isunknown(m_axi_rlast));

endmodule

bind kl_dma kl_dma_chk u_kl_dma_chk (.*);
