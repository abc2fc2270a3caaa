// Formal harness for kl_dma: legal bursts, outstanding limits and W order
`include "kl_defs.vh"

module kl_dma_fv #(
    parameter integer LANES = 8,
    parameter integer EDGES = 2048,
    parameter integer MSG_W = 4
) (
    input logic clk,
    // the block's reset port, free after the first cycle
    input logic rst_n,

    // AXI slave, free within the assumptions below
    input logic                   m_axi_awready,
    input logic                   m_axi_wready,
    input logic [`KL_AXI_IDW-1:0] m_axi_bid,
    input logic [            1:0] m_axi_bresp,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_arready,
    input logic [`KL_AXI_IDW-1:0] m_axi_rid,
    input logic [ `KL_AXI_DW-1:0] m_axi_rdata,
    input logic [            1:0] m_axi_rresp,
    input logic                   m_axi_rlast,
    input logic                   m_axi_rvalid,

    // clients, free
    input logic [           `KL_RD_CLIENTS-1:0] s_rreq_valid,
    input logic [`KL_RD_CLIENTS*`KL_ADDR_W-1:0] s_rreq_addr,
    input logic [ `KL_RD_CLIENTS*`KL_LEN_W-1:0] s_rreq_beats,
    input logic [           `KL_RD_CLIENTS-1:0] s_rdata_ready,
    input logic [           `KL_WR_CLIENTS-1:0] s_wreq_valid,
    input logic [`KL_WR_CLIENTS*`KL_ADDR_W-1:0] s_wreq_addr,
    input logic [ `KL_WR_CLIENTS*`KL_LEN_W-1:0] s_wreq_beats,
    input logic [           `KL_WR_CLIENTS-1:0] s_wdata_valid,
    input logic [`KL_WR_CLIENTS*`KL_AXI_DW-1:0] s_wdata,
    input logic [`KL_WR_CLIENTS*`KL_AXI_SW-1:0] s_wstrb,
    input logic                                 halt
);

  localparam integer OUT_W = 5;
  localparam integer QUEUE_DEPTH = 16;
  localparam integer QUEUE_AW = 4;

  logic [   `KL_AXI_IDW-1:0] m_axi_awid;
  logic [    `KL_ADDR_W-1:0] m_axi_awaddr;
  logic [               7:0] m_axi_awlen;
  logic [               2:0] m_axi_awsize;
  logic [               1:0] m_axi_awburst;
  logic                      m_axi_awlock;
  logic [               3:0] m_axi_awcache;
  logic [               2:0] m_axi_awprot;
  logic                      m_axi_awvalid;
  logic [    `KL_AXI_DW-1:0] m_axi_wdata;
  logic [    `KL_AXI_SW-1:0] m_axi_wstrb;
  logic                      m_axi_wlast;
  logic                      m_axi_wvalid;
  logic                      m_axi_bready;
  logic [   `KL_AXI_IDW-1:0] m_axi_arid;
  logic [    `KL_ADDR_W-1:0] m_axi_araddr;
  logic [               7:0] m_axi_arlen;
  logic [               2:0] m_axi_arsize;
  logic [               1:0] m_axi_arburst;
  logic                      m_axi_arlock;
  logic [               3:0] m_axi_arcache;
  logic [               2:0] m_axi_arprot;
  logic                      m_axi_arvalid;
  logic                      m_axi_rready;
  logic [`KL_RD_CLIENTS-1:0] s_rreq_ready;
  logic [`KL_RD_CLIENTS-1:0] s_rdata_valid;
  logic [    `KL_AXI_DW-1:0] s_rdata;
  logic                      s_rdata_last;
  logic                      s_rdata_err;
  logic [`KL_WR_CLIENTS-1:0] s_wreq_ready;
  logic [`KL_WR_CLIENTS-1:0] s_wdata_ready;
  logic [`KL_WR_CLIENTS-1:0] s_wdone_valid;
  logic                      s_wdone_err;
  logic                      idle;

  // the unit's own reset, registered as in kl_top
  logic                      unit_rst_n;

  kl_reset_reg u_reset_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(unit_rst_n)
  );

  kl_dma #(
      .LANES(LANES),
      .EDGES(EDGES),
      .MSG_W(MSG_W)
  ) dut (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .bus_rst_n    (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .s_rreq_valid (s_rreq_valid),
      .s_rreq_ready (s_rreq_ready),
      .s_rreq_addr  (s_rreq_addr),
      .s_rreq_beats (s_rreq_beats),
      .s_rdata_valid(s_rdata_valid),
      .s_rdata_ready(s_rdata_ready),
      .s_rdata      (s_rdata),
      .s_rdata_last (s_rdata_last),
      .s_rdata_err  (s_rdata_err),
      .s_wreq_valid (s_wreq_valid),
      .s_wreq_ready (s_wreq_ready),
      .s_wreq_addr  (s_wreq_addr),
      .s_wreq_beats (s_wreq_beats),
      .s_wdata_valid(s_wdata_valid),
      .s_wdata_ready(s_wdata_ready),
      .s_wdata      (s_wdata),
      .s_wstrb      (s_wstrb),
      .s_wdone_valid(s_wdone_valid),
      .s_wdone_err  (s_wdone_err),
      .halt         (halt),
      .idle         (idle)
  );

  // Reset in the first cycle. The unit is live in every cycle after an edge
  // at which rst_n was high. The slave is reset with it, so the harness state
  // below follows unit_rst_n.
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  wire live = !init_reg && unit_rst_n;

  a_reset_first :
  assume property (@(posedge clk) !init_reg || !rst_n);

  // ---------------------------------------------------------------------
  // Slave side: responses only for bursts it has taken

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire b_take = m_axi_bvalid && m_axi_bready;

  logic [OUT_W-1:0] rd_open_reg;
  logic [OUT_W-1:0] wr_open_reg;
  logic [OUT_W-1:0] wr_written_reg;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      rd_open_reg    <= '0;
      wr_open_reg    <= '0;
      wr_written_reg <= '0;
    end else begin
      rd_open_reg    <= rd_open_reg + ar_take - r_end;
      wr_open_reg    <= wr_open_reg + aw_take - b_take;
      wr_written_reg <= wr_written_reg + (w_take && m_axi_wlast) - b_take;
    end
  end

  a_r_after_ar :
  assume property (@(posedge clk) !(live && m_axi_rvalid) || rd_open_reg != '0);

  // a write response follows both the AW and the last W beat of its burst
  a_b_after_w :
  assume property (@(posedge clk) !(live && m_axi_bvalid) ||
                   (wr_open_reg != '0 && wr_written_reg != '0));

  // ---------------------------------------------------------------------
  // Burst lengths in AW order, to check every W beat against. W beats may come
  // before the AW handshake, so a burst is counted from its first AWVALID.

  logic [QUEUE_DEPTH-1:0][4:0] queue_mem;
  logic [QUEUE_AW-1:0] queue_head_reg;
  logic [QUEUE_AW-1:0] queue_tail_reg;
  logic [QUEUE_AW:0] queue_count_reg;
  logic [4:0] w_beat_reg;

  logic aw_wait_reg;
  wire aw_offer = m_axi_awvalid && !aw_wait_reg;
  wire [4:0] head_beats = queue_mem[queue_head_reg];
  wire w_burst_end = w_take && (w_beat_reg + 5'd1 == head_beats);

  always_ff @(posedge clk) begin
    if (aw_offer) queue_mem[queue_tail_reg] <= m_axi_awlen[4:0] + 5'd1;
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      queue_head_reg  <= '0;
      queue_tail_reg  <= '0;
      queue_count_reg <= '0;
      w_beat_reg      <= '0;
      aw_wait_reg     <= 1'b0;
    end else begin
      aw_wait_reg <= m_axi_awvalid && !m_axi_awready;
      if (aw_offer) queue_tail_reg <= queue_tail_reg + 1'b1;
      if (w_burst_end) queue_head_reg <= queue_head_reg + 1'b1;
      queue_count_reg <= queue_count_reg + aw_offer - w_burst_end;
      if (w_burst_end) w_beat_reg <= '0;
      else if (w_take) w_beat_reg <= w_beat_reg + 5'd1;
    end
  end

  // ---------------------------------------------------------------------
  // Properties

  // bursts: INCR of 16-byte beats, at most 16 beats, inside one 4 KB page
  p_ar_shape :
  assert property (@(posedge clk) !(live && m_axi_arvalid) ||
                   (m_axi_arlen <= 8'd15 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'd1 &&
                    m_axi_araddr[3:0] == 4'd0 && m_axi_arlock == 1'b0 &&
                    m_axi_arcache == 4'd0 && m_axi_arprot == 3'd0 &&
                    {1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen} < 9'd256));

  p_aw_shape :
  assert property (@(posedge clk) !(live && m_axi_awvalid) ||
                   (m_axi_awlen <= 8'd15 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'd1 &&
                    m_axi_awaddr[3:0] == 4'd0 && m_axi_awlock == 1'b0 &&
                    m_axi_awcache == 4'd0 && m_axi_awprot == 3'd0 &&
                    {1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen} < 9'd256));

  p_ar_id :
  assert property (@(posedge clk) !(live && m_axi_arvalid) || m_axi_arid < `KL_RD_CLIENTS);

  p_aw_id :
  assert property (@(posedge clk) !(live && m_axi_awvalid) || m_axi_awid < `KL_WR_CLIENTS);

  // at most eight bursts of each direction outstanding on the bus
  p_rd_outstanding :
  assert property (@(posedge clk) !live || rd_open_reg + m_axi_arvalid <= 5'd8);

  p_wr_outstanding :
  assert property (@(posedge clk) !live || wr_open_reg + m_axi_awvalid <= 5'd8);

  // W beats only for bursts on the AW channel, in AW order, WLAST on the last
  // beat
  p_w_after_aw :
  assert property (@(posedge clk) !(live && m_axi_wvalid) || queue_count_reg != '0);

  p_wlast :
  assert property (@(posedge clk) !(live && m_axi_wvalid) ||
                   (m_axi_wlast == (w_beat_reg + 5'd1 == head_beats) &&
                    w_beat_reg < head_beats));

  // no new address request while halted
  logic halt_reg;
  logic arvalid_reg;
  logic awvalid_reg;

  always_ff @(posedge clk) begin
    halt_reg    <= halt;
    arvalid_reg <= m_axi_arvalid;
    awvalid_reg <= m_axi_awvalid;
  end

  p_halt_ar :
  assert property (@(posedge clk) !(live && m_axi_arvalid && !arvalid_reg) || !halt_reg);

  p_halt_aw :
  assert property (@(posedge clk) !(live && m_axi_awvalid && !awvalid_reg) || !halt_reg);

  // no read beat taken without room in the read buffer
  p_r_buf_room :
  assert property (@(posedge clk) !(live && m_axi_rvalid && m_axi_rready) || dut.r_buf_ready);

  // idle only with nothing on the bus
  p_idle :
  assert property (@(posedge clk) !(live && idle) ||
                   (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && rd_open_reg == '0 &&
                    wr_open_reg == '0));

  // ---------------------------------------------------------------------
  // Invariants that make the proof inductive, each proven like the above

  localparam integer W_DEPTH = 8;
  localparam integer W_QUEUE_W = 7;

  // request splitters: a burst offered is 1 to 16 beats inside the page
  for (genvar c = 0; c < `KL_RD_CLIENTS + `KL_WR_CLIENTS; c++) begin : g_split_lemma
    logic active;
    logic sized;
    logic last;
    logic [7:0] line_low;
    logic [`KL_LEN_W-1:0] left;
    logic [4:0] beats;

    if (c < `KL_RD_CLIENTS) begin : g_rd
      assign active = dut.g_rd_client[c].u_split.active_reg;
      assign sized = dut.g_rd_client[c].u_split.sized_reg;
      assign last = dut.g_rd_client[c].u_split.last_reg;
      assign line_low = dut.g_rd_client[c].u_split.line_reg[7:0];
      assign left = dut.g_rd_client[c].u_split.left_reg;
      assign beats = dut.g_rd_client[c].u_split.beats_reg;
    end else begin : g_wr
      assign active = dut.g_wr_client[c-`KL_RD_CLIENTS].u_split.active_reg;
      assign sized = dut.g_wr_client[c-`KL_RD_CLIENTS].u_split.sized_reg;
      assign last = dut.g_wr_client[c-`KL_RD_CLIENTS].u_split.last_reg;
      assign line_low = dut.g_wr_client[c-`KL_RD_CLIENTS].u_split.line_reg[7:0];
      assign left = dut.g_wr_client[c-`KL_RD_CLIENTS].u_split.left_reg;
      assign beats = dut.g_wr_client[c-`KL_RD_CLIENTS].u_split.beats_reg;
    end

    i_split :
    assert property (@(posedge clk) !(live && active) ||
                     (left != '0 && (!sized ||
                      (beats != '0 && beats <= 5'd16 && beats <= left &&
                       {1'b0, line_low} + beats <= 9'd256 && last == (left == beats)))));
  end

  // outstanding counters agree with the bus, one cycle behind on burst ends
  i_rd_out :
  assert property (@(posedge clk) !live ||
                   (rd_open_reg <= 5'd8 &&
                    {1'b0, dut.rd_out_reg} == rd_open_reg + m_axi_arvalid + dut.r_burst_end_reg &&
                    dut.rd_out_reg <= 4'd8));

  i_wr_out :
  assert property (@(posedge clk) !live ||
                   (wr_open_reg <= 5'd8 &&
                    {1'b0, dut.wr_out_reg} == wr_open_reg + m_axi_awvalid + dut.b_valid_reg &&
                    dut.wr_out_reg <= 4'd8 && (!aw_wait_reg || m_axi_awvalid) &&
                    6'(queue_count_reg) + 6'(wr_written_reg) ==
                    6'(wr_open_reg) + 6'(m_axi_awvalid && !aw_offer)));

  // read buffer fill within its depth, for p_r_buf_room
  i_r_buf :
  assert property (@(posedge clk) !live || dut.r_buf_count <= 3'd4);

  // W queue of the unit against the bursts the harness saw taken
  wire [3:0] w_count = dut.u_w_queue.count_reg;
  wire [2:0] w_read = dut.u_w_queue.read_ptr_reg;
  wire [2:0] w_write = dut.u_w_queue.write_ptr_reg;
  wire w_on_bus_last = dut.wvalid_reg && dut.wlast_reg;
  logic [W_DEPTH-1:0][4:0] unit_beats;
  logic [W_DEPTH-1:0][4:0] seen_beats;
  logic [W_QUEUE_W-1:0] unit_oldest;

  always_comb begin
    unit_oldest = dut.u_w_queue.memory[w_read];
    for (int k = 0; k < W_DEPTH; k++) begin
      unit_beats[k] = dut.u_w_queue.memory[3'(w_read+k)][4:0];
      seen_beats[k] = (aw_offer && 5'(k + w_on_bus_last) == queue_count_reg) ?
          m_axi_awlen[4:0] + 5'd1 : queue_mem[4'(queue_head_reg+k+w_on_bus_last)];
    end
  end

  i_w_fifo :
  assert property (@(posedge clk) !live ||
                   (w_count <= 4'd8 && w_write == 3'(w_read + w_count) &&
                    (w_count == '0 ||
                     dut.u_w_queue.head_reg == unit_oldest)));

  for (genvar k = 0; k < W_DEPTH; k++) begin : g_w_entry
    i_w_entry :
    assert property (@(posedge clk) !(live && k < w_count) ||
                     (unit_beats[k] == seen_beats[k] && unit_beats[k] != '0 &&
                      unit_beats[k] <= 5'd16));
  end

  i_w_seen :
  assert property (@(posedge clk) !live ||
                   (queue_count_reg <= 5'd8 &&
                    queue_tail_reg == QUEUE_AW'(queue_head_reg + queue_count_reg)));

  i_w_burst :
  assert property (@(posedge clk) !live ||
                   (queue_count_reg + aw_offer == w_count + w_on_bus_last &&
                    (w_on_bus_last ?
                     (head_beats == w_beat_reg + 5'd1 && dut.w_count_reg == '0) :
                     (w_beat_reg + dut.wvalid_reg == dut.w_count_reg &&
                      (w_count != '0 ? dut.w_count_reg < unit_beats[0] :
                                       (dut.w_count_reg == '0 && !dut.wvalid_reg))))));

`ifdef RESET_QUIET
  // No valid or ready at any edge at which the unit is in reset, and both
  // readies up with every valid low in the first cycle out of it. The port
  // flops clear at the first edge with rst_n low, one edge before the unit.
  logic unit_rst_past_reg;

  always_ff @(posedge clk) unit_rst_past_reg <= unit_rst_n;

  p_quiet_in_reset :
  assert property (@(posedge clk) init_reg || unit_rst_n ||
                   (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready &&
                    !m_axi_bready));

  p_ready_after_reset :
  assert property (@(posedge clk) init_reg || !unit_rst_n || unit_rst_past_reg ||
                   (m_axi_rready && m_axi_bready && !m_axi_arvalid && !m_axi_awvalid &&
                    !m_axi_wvalid));
`endif

  // reachability
  c_eight_reads :
  cover property (@(posedge clk) live && rd_open_reg == 5'd8);

  c_w_before_aw :
  cover property (@(posedge clk) live && m_axi_wvalid && m_axi_wready && m_axi_awvalid &&
                  !m_axi_awready);

  c_page_end :
  cover property (@(posedge clk) live && m_axi_awvalid && m_axi_awaddr[11:4] == 8'hFF);

endmodule
