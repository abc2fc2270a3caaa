`include "kl_defs.vh"

// AXI4 master shared by every DMA client of the block. Each client request is
// split into INCR bursts of at most 16 beats that never cross 4 KB, and the
// read and write address channels are granted round robin with at most eight
// bursts of each direction outstanding. Read beats are routed back by ID, with
// rdata_last marking the end of each client request, and write beats are
// streamed in AW order from a queue of issued bursts, ahead of AWREADY. Every
// valid and ready of the AXI port comes straight from a flop.
module kl_dma #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    input wire rst_n,
    // rst_n before its register, for the AXI valid and ready flops
    input wire bus_rst_n,

    // AXI4 master
    output wire [`KL_AXI_IDW-1:0] m_axi_awid,
    output wire [ `KL_ADDR_W-1:0] m_axi_awaddr,
    output wire [            7:0] m_axi_awlen,
    output wire [            2:0] m_axi_awsize,
    output wire [            1:0] m_axi_awburst,
    output wire                   m_axi_awlock,
    output wire [            3:0] m_axi_awcache,
    output wire [            2:0] m_axi_awprot,
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [ `KL_AXI_DW-1:0] m_axi_wdata,
    output wire [ `KL_AXI_SW-1:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    input  wire [`KL_AXI_IDW-1:0] m_axi_bid,
    input  wire [            1:0] m_axi_bresp,
    input  wire                   m_axi_bvalid,
    output wire                   m_axi_bready,
    output wire [`KL_AXI_IDW-1:0] m_axi_arid,
    output wire [ `KL_ADDR_W-1:0] m_axi_araddr,
    output wire [            7:0] m_axi_arlen,
    output wire [            2:0] m_axi_arsize,
    output wire [            1:0] m_axi_arburst,
    output wire                   m_axi_arlock,
    output wire [            3:0] m_axi_arcache,
    output wire [            2:0] m_axi_arprot,
    output wire                   m_axi_arvalid,
    input  wire                   m_axi_arready,
    input  wire [`KL_AXI_IDW-1:0] m_axi_rid,
    input  wire [ `KL_AXI_DW-1:0] m_axi_rdata,
    input  wire [            1:0] m_axi_rresp,
    input  wire                   m_axi_rlast,
    input  wire                   m_axi_rvalid,
    output wire                   m_axi_rready,

    // read clients, client c uses AXI ID c
    input  wire [           `KL_RD_CLIENTS-1:0] s_rreq_valid,
    output wire [           `KL_RD_CLIENTS-1:0] s_rreq_ready,
    input  wire [`KL_RD_CLIENTS*`KL_ADDR_W-1:0] s_rreq_addr,
    input  wire [ `KL_RD_CLIENTS*`KL_LEN_W-1:0] s_rreq_beats,
    output wire [           `KL_RD_CLIENTS-1:0] s_rdata_valid,
    input  wire [           `KL_RD_CLIENTS-1:0] s_rdata_ready,
    output wire [               `KL_AXI_DW-1:0] s_rdata,
    output wire                                 s_rdata_last,
    output wire                                 s_rdata_err,

    // write clients, client c uses AXI ID c
    input  wire [           `KL_WR_CLIENTS-1:0] s_wreq_valid,
    output wire [           `KL_WR_CLIENTS-1:0] s_wreq_ready,
    input  wire [`KL_WR_CLIENTS*`KL_ADDR_W-1:0] s_wreq_addr,
    input  wire [ `KL_WR_CLIENTS*`KL_LEN_W-1:0] s_wreq_beats,
    input  wire [           `KL_WR_CLIENTS-1:0] s_wdata_valid,
    output wire [           `KL_WR_CLIENTS-1:0] s_wdata_ready,
    input  wire [`KL_WR_CLIENTS*`KL_AXI_DW-1:0] s_wdata,
    input  wire [`KL_WR_CLIENTS*`KL_AXI_SW-1:0] s_wstrb,
    output wire [           `KL_WR_CLIENTS-1:0] s_wdone_valid,
    output wire                                 s_wdone_err,

    // HALT: no new AR or AW while high; idle once nothing is outstanding
    input  wire halt,
    output wire idle
);

  `include "kl_params.vh"

  localparam integer RD = `KL_RD_CLIENTS;
  localparam integer WR = `KL_WR_CLIENTS;
  localparam integer RD_IDX_W = 3;
  localparam integer WR_IDX_W = 2;
  localparam integer OUTSTANDING_MAX = 8;
  localparam integer OUT_W = 4;
  localparam integer REQ_QUEUE_DEPTH = 4;
  localparam integer BURST_QUEUE_DEPTH = 8;
  localparam integer R_BUF_W = `KL_AXI_IDW + 1 + `KL_AXI_DW;
  localparam integer R_BUF_DEPTH = 4;
  localparam integer W_QUEUE_W = WR_IDX_W + 5;
  localparam [2:0] AXI_SIZE_16 = 3'd4;
  localparam [1:0] AXI_BURST_INCR = 2'd1;

  genvar g;

  // no new burst in the first cycle out of reset
  reg run_reg;
  always @(posedge clk) begin
    if (!rst_n) run_reg <= 1'b0;
    else run_reg <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Read requests

  wire [        RD-1:0] rd_burst_valid;
  wire [        RD-1:0] rd_burst_take;
  wire [`KL_ADDR_W-1:0] rd_burst_addr   [0:RD-1];
  wire [           4:0] rd_burst_beats  [0:RD-1];
  wire [        RD-1:0] rd_burst_last;
  wire [        RD-1:0] rd_queue_ready;
  wire [        RD-1:0] rd_queue_valid;
  wire [ `KL_LEN_W-1:0] rd_queue_len    [0:RD-1];
  wire [        RD-1:0] rd_request_done;
  wire [      RD*3-1:0] rd_queue_count;

  generate
    for (g = 0; g < RD; g = g + 1) begin : g_rd_client
      kl_dma_split u_split (
          .clk        (clk),
          .rst_n      (rst_n),
          .req_valid  (s_rreq_valid[g]),
          .req_ready  (s_rreq_ready[g]),
          .req_line   (s_rreq_addr[g*`KL_ADDR_W+4+:`KL_ADDR_W-4]),
          .req_beats  (s_rreq_beats[g*`KL_LEN_W+:`KL_LEN_W]),
          .req_room   (rd_queue_ready[g]),
          .burst_valid(rd_burst_valid[g]),
          .burst_take (rd_burst_take[g]),
          .burst_addr (rd_burst_addr[g]),
          .burst_beats(rd_burst_beats[g]),
          .burst_last (rd_burst_last[g])
      );

      // request lengths, for rdata_last
      kl_fifo #(
          .WIDTH(`KL_LEN_W),
          .DEPTH(REQ_QUEUE_DEPTH)
      ) u_len_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_rreq_valid[g] && s_rreq_ready[g]),
          .s_ready(rd_queue_ready[g]),
          .s_data (s_rreq_beats[g*`KL_LEN_W+:`KL_LEN_W]),
          .m_valid(rd_queue_valid[g]),
          .m_ready(rd_request_done[g]),
          .m_data (rd_queue_len[g]),
          .count  (rd_queue_count[g*3+:3])
      );
    end
  endgenerate

  // AR issue
  reg arvalid_reg;
  reg [`KL_AXI_IDW-1:0] arid_reg;
  reg [`KL_ADDR_W-1:0] araddr_reg;
  reg [7:0] arlen_reg;
  reg [OUT_W-1:0] rd_out_reg;

  wire [RD-1:0] ar_grant;
  wire [RD_IDX_W-1:0] ar_grant_index;
  wire ar_open = run_reg && !halt && !arvalid_reg && (rd_out_reg < OUTSTANDING_MAX[OUT_W-1:0]);
  wire ar_issue = ar_open && (rd_burst_valid != {RD{1'b0}});

  // The outstanding count takes a burst's end a cycle late, from a register at
  // the port, for the same hold buffer reason as the write responses below.
  reg r_burst_end_reg;

  always @(posedge clk) begin
    if (!rst_n) r_burst_end_reg <= 1'b0;
    else r_burst_end_reg <= m_axi_rvalid && m_axi_rready && m_axi_rlast;
  end

  wire r_burst_end = r_burst_end_reg;

  kl_rr_arb #(
      .N      (RD),
      .INDEX_W(RD_IDX_W)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (rd_burst_valid),
      .advance    (ar_issue),
      .grant      (ar_grant),
      .grant_index(ar_grant_index)
  );

  assign rd_burst_take = ar_grant & {RD{ar_issue}};

  // The valids clear at the first edge with bus_rst_n low, one edge before
  // the rest of the unit. An issue in the cycle between only reaches state
  // that the next edge resets (splitters, arbiters, counts, queues) and
  // address flops that nothing reads while the valid is low.
  always @(posedge clk) begin
    if (!rst_n || !bus_rst_n) begin
      arvalid_reg <= 1'b0;
    end else if (ar_issue) begin
      arvalid_reg <= 1'b1;
    end else if (m_axi_arready) begin
      arvalid_reg <= 1'b0;
    end
  end

  // granted burst, an AND-OR mux over the one-hot grant
  reg     [`KL_ADDR_W-1:0] ar_pick_addr;
  reg     [           4:0] ar_pick_beats;
  integer                  k;
  always @(*) begin
    ar_pick_addr  = {`KL_ADDR_W{1'b0}};
    ar_pick_beats = 5'd0;
    for (k = 0; k < RD; k = k + 1) begin
      ar_pick_addr  = ar_pick_addr | (rd_burst_addr[k] & {`KL_ADDR_W{ar_grant[k]}});
      ar_pick_beats = ar_pick_beats | (rd_burst_beats[k] & {5{ar_grant[k]}});
    end
  end

  always @(posedge clk) begin
    if (ar_issue) begin
      arid_reg   <= {{(`KL_AXI_IDW - RD_IDX_W) {1'b0}}, ar_grant_index};
      araddr_reg <= ar_pick_addr;
      arlen_reg  <= {3'd0, ar_pick_beats} - 8'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) rd_out_reg <= {OUT_W{1'b0}};
    else if (ar_issue && !r_burst_end) rd_out_reg <= rd_out_reg + 1'b1;
    else if (!ar_issue && r_burst_end) rd_out_reg <= rd_out_reg - 1'b1;
  end

  assign m_axi_arvalid = arvalid_reg;
  assign m_axi_arid    = arid_reg;
  assign m_axi_araddr  = araddr_reg;
  assign m_axi_arlen   = arlen_reg;
  assign m_axi_arsize  = AXI_SIZE_16;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'd0;
  assign m_axi_arprot  = 3'd0;

  // ---------------------------------------------------------------------------
  // Read data

  wire               r_buf_ready;
  wire               r_buf_valid;
  wire [R_BUF_W-1:0] r_buf_data;
  wire [        2:0] r_buf_count;
  wire               r_buf_take;
  wire [        2:0] r_buf_fill;
  reg                rready_reg;

  // RREADY is set a cycle ahead from the buffer fill alone, so it does not
  // wait on a client. It counts the beat taken at this edge but not the one
  // leaving, so the buffer keeps one place more than a current-cycle rule
  // would need and never overflows.
  assign r_buf_fill = r_buf_count + {2'd0, m_axi_rvalid && rready_reg};

  always @(posedge clk) begin
    rready_reg <= bus_rst_n && (!rst_n || r_buf_fill < R_BUF_DEPTH[2:0]);
  end

  assign m_axi_rready = rready_reg;

  kl_fifo #(
      .WIDTH(R_BUF_W),
      .DEPTH(R_BUF_DEPTH)
  ) u_r_buf (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(m_axi_rvalid && m_axi_rready),
      .s_ready(r_buf_ready),
      .s_data ({m_axi_rid, m_axi_rresp[1], m_axi_rdata}),
      .m_valid(r_buf_valid),
      .m_ready(r_buf_take),
      .m_data (r_buf_data),
      .count  (r_buf_count)
  );

  wire [`KL_AXI_IDW-1:0] r_buf_id = r_buf_data[R_BUF_W-1-:`KL_AXI_IDW];
  wire [   RD_IDX_W-1:0] r_client = r_buf_id[RD_IDX_W-1:0];

  // beats delivered of each client's oldest request
  reg  [  `KL_LEN_W-1:0] rd_count_reg                                  [0:RD-1];
  wire [         RD-1:0] rd_last_beat;

  generate
    for (g = 0; g < RD; g = g + 1) begin : g_rd_track
      assign rd_last_beat[g] = (rd_count_reg[g] + 1'b1 == rd_queue_len[g]);
      assign s_rdata_valid[g] = r_buf_valid && (r_client == g);
      assign rd_request_done[g] = s_rdata_valid[g] && s_rdata_ready[g] && rd_last_beat[g];

      always @(posedge clk) begin
        if (!rst_n) rd_count_reg[g] <= {`KL_LEN_W{1'b0}};
        else if (rd_request_done[g]) rd_count_reg[g] <= {`KL_LEN_W{1'b0}};
        else if (s_rdata_valid[g] && s_rdata_ready[g]) rd_count_reg[g] <= rd_count_reg[g] + 1'b1;
      end
    end
  endgenerate

  // client flags padded to the reach of the ID bits
  wire [(1<<RD_IDX_W)-1:0] ready_by_id = {{((1 << RD_IDX_W) - RD) {1'b0}}, s_rdata_ready};
  wire [(1<<RD_IDX_W)-1:0] last_by_id = {{((1 << RD_IDX_W) - RD) {1'b0}}, rd_last_beat};

  assign r_buf_take   = r_buf_valid && ready_by_id[r_client];
  assign s_rdata      = r_buf_data[`KL_AXI_DW-1:0];
  assign s_rdata_err  = r_buf_data[`KL_AXI_DW];
  assign s_rdata_last = last_by_id[r_client];

  // ---------------------------------------------------------------------------
  // Write requests

  wire [WR-1:0] wr_burst_valid;
  wire [WR-1:0] wr_burst_take;
  wire [`KL_ADDR_W-1:0] wr_burst_addr[0:WR-1];
  wire [4:0] wr_burst_beats[0:WR-1];
  wire [WR-1:0] wr_burst_last;
  wire [WR-1:0] b_queue_ready;
  wire [WR-1:0] b_queue_valid;
  wire [WR-1:0] b_queue_last;
  wire [WR-1:0] b_take;
  wire [WR*4-1:0] b_queue_count;
  wire [`KL_AXI_DW-1:0] client_wdata[0:WR-1];
  wire [`KL_AXI_SW-1:0] client_wstrb[0:WR-1];

  reg awvalid_reg;
  reg [`KL_AXI_IDW-1:0] awid_reg;
  reg [`KL_ADDR_W-1:0] awaddr_reg;
  reg [7:0] awlen_reg;
  reg [OUT_W-1:0] wr_out_reg;

  wire [WR-1:0] aw_grant;
  wire [WR_IDX_W-1:0] aw_grant_index;
  wire aw_open = run_reg && !halt && !awvalid_reg && (wr_out_reg < OUTSTANDING_MAX[OUT_W-1:0]);
  wire aw_issue = aw_open && (wr_burst_valid != {WR{1'b0}});

  // Write responses are registered at the port before they reach the client
  // queues. The input ports need long hold buffer chains against the clock
  // tree's insertion delay, which leaves no room for the ID decode behind them.
  reg                   b_valid_reg;
  reg [`KL_AXI_IDW-1:0] b_id_reg;
  reg                   b_error_reg;

  always @(posedge clk) begin
    if (!rst_n) b_valid_reg <= 1'b0;
    else b_valid_reg <= m_axi_bvalid && m_axi_bready;
  end

  always @(posedge clk) begin
    if (m_axi_bvalid) begin
      b_id_reg    <= m_axi_bid;
      b_error_reg <= m_axi_bresp[1];
    end
  end

  wire b_fire = b_valid_reg;

  assign wr_burst_take = aw_grant & {WR{aw_issue}};

  generate
    for (g = 0; g < WR; g = g + 1) begin : g_wr_client
      kl_dma_split u_split (
          .clk        (clk),
          .rst_n      (rst_n),
          .req_valid  (s_wreq_valid[g]),
          .req_ready  (s_wreq_ready[g]),
          .req_line   (s_wreq_addr[g*`KL_ADDR_W+4+:`KL_ADDR_W-4]),
          .req_beats  (s_wreq_beats[g*`KL_LEN_W+:`KL_LEN_W]),
          .req_room   (1'b1),
          .burst_valid(wr_burst_valid[g]),
          .burst_take (wr_burst_take[g]),
          .burst_addr (wr_burst_addr[g]),
          .burst_beats(wr_burst_beats[g]),
          .burst_last (wr_burst_last[g])
      );

      // last-burst flags in AW order; B responses of one ID return in order
      kl_fifo #(
          .WIDTH(1),
          .DEPTH(BURST_QUEUE_DEPTH)
      ) u_b_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(wr_burst_take[g]),
          .s_ready(b_queue_ready[g]),
          .s_data (wr_burst_last[g]),
          .m_valid(b_queue_valid[g]),
          .m_ready(b_take[g]),
          .m_data (b_queue_last[g]),
          .count  (b_queue_count[g*4+:4])
      );

      assign b_take[g] = b_fire && (b_id_reg == g);
      assign client_wdata[g] = s_wdata[g*`KL_AXI_DW+:`KL_AXI_DW];
      assign client_wstrb[g] = s_wstrb[g*`KL_AXI_SW+:`KL_AXI_SW];
    end
  endgenerate

  kl_rr_arb #(
      .N      (WR),
      .INDEX_W(WR_IDX_W)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (wr_burst_valid),
      .advance    (aw_issue),
      .grant      (aw_grant),
      .grant_index(aw_grant_index)
  );

  always @(posedge clk) begin
    if (!rst_n || !bus_rst_n) begin
      awvalid_reg <= 1'b0;
    end else if (aw_issue) begin
      awvalid_reg <= 1'b1;
    end else if (m_axi_awready) begin
      awvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_issue) begin
      awid_reg   <= {{(`KL_AXI_IDW - WR_IDX_W) {1'b0}}, aw_grant_index};
      awaddr_reg <= wr_burst_addr[aw_grant_index];
      awlen_reg  <= {3'd0, wr_burst_beats[aw_grant_index]} - 8'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) wr_out_reg <= {OUT_W{1'b0}};
    else if (aw_issue && !b_fire) wr_out_reg <= wr_out_reg + 1'b1;
    else if (!aw_issue && b_fire) wr_out_reg <= wr_out_reg - 1'b1;
  end

  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_awid    = awid_reg;
  assign m_axi_awaddr  = awaddr_reg;
  assign m_axi_awlen   = awlen_reg;
  assign m_axi_awsize  = AXI_SIZE_16;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'd0;
  assign m_axi_awprot  = 3'd0;

  // ---------------------------------------------------------------------------
  // Write data, in AW order

  // AXI lets a slave wait for WVALID before it raises AWREADY, so a burst is
  // queued for its W beats when its AW is issued, not when the AW is taken.
  wire                 w_queue_push = aw_issue;
  wire                 w_queue_ready;
  wire                 w_queue_valid;
  wire [W_QUEUE_W-1:0] w_queue_data;
  wire                 w_queue_pop;
  wire [          3:0] w_queue_count;
  wire [ WR_IDX_W-1:0] w_client = w_queue_data[W_QUEUE_W-1-:WR_IDX_W];
  wire [          4:0] w_beats = w_queue_data[4:0];

  kl_fifo #(
      .WIDTH(W_QUEUE_W),
      .DEPTH(BURST_QUEUE_DEPTH)
  ) u_w_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(w_queue_push),
      .s_ready(w_queue_ready),
      .s_data ({aw_grant_index, wr_burst_beats[aw_grant_index]}),
      .m_valid(w_queue_valid),
      .m_ready(w_queue_pop),
      .m_data (w_queue_data),
      .count  (w_queue_count)
  );

  reg                   wvalid_reg;
  reg  [`KL_AXI_DW-1:0] wdata_reg;
  reg  [`KL_AXI_SW-1:0] wstrb_reg;
  reg                   wlast_reg;
  reg  [           4:0] w_count_reg;

  wire                  w_slot_free = !wvalid_reg || m_axi_wready;
  wire                  w_burst_end = (w_count_reg + 5'd1 == w_beats);
  wire                  w_load = w_queue_valid && s_wdata_valid[w_client] && w_slot_free;
  assign w_queue_pop = w_load && w_burst_end;

  generate
    for (g = 0; g < WR; g = g + 1) begin : g_wr_ready
      assign s_wdata_ready[g] = w_queue_valid && (w_client == g) && w_slot_free;
    end
  endgenerate

  // WVALID clears early like the address valids. A client beat loaded in the
  // cycle between is dropped with the client's own state at the next edge.
  always @(posedge clk) begin
    if (!rst_n || !bus_rst_n) wvalid_reg <= 1'b0;
    else if (w_load) wvalid_reg <= 1'b1;
    else if (m_axi_wready) wvalid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) w_count_reg <= 5'd0;
    else if (w_queue_pop) w_count_reg <= 5'd0;
    else if (w_load) w_count_reg <= w_count_reg + 5'd1;
  end

  always @(posedge clk) begin
    if (w_load) begin
      wdata_reg <= client_wdata[w_client];
      wstrb_reg <= client_wstrb[w_client];
      wlast_reg <= w_burst_end;
    end
  end

  assign m_axi_wvalid = wvalid_reg;
  assign m_axi_wdata  = wdata_reg;
  assign m_axi_wstrb  = wstrb_reg;
  assign m_axi_wlast  = wlast_reg;

  // ---------------------------------------------------------------------------
  // Write responses

  reg                 bready_reg;
  reg  [      WR-1:0] b_err_reg;
  reg  [      WR-1:0] wdone_valid_reg;
  reg                 wdone_err_reg;

  wire [WR_IDX_W-1:0] b_client = b_id_reg[WR_IDX_W-1:0];
  wire                b_error = b_error_reg;

  always @(posedge clk) begin
    bready_reg <= bus_rst_n;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_err_reg       <= {WR{1'b0}};
      wdone_valid_reg <= {WR{1'b0}};
      wdone_err_reg   <= 1'b0;
    end else begin
      wdone_valid_reg <= {WR{1'b0}};
      if (b_fire && b_queue_valid[b_client]) begin
        if (b_queue_last[b_client]) begin
          b_err_reg[b_client] <= 1'b0;
          wdone_valid_reg[b_client] <= 1'b1;
          wdone_err_reg <= b_err_reg[b_client] || b_error;
        end else begin
          b_err_reg[b_client] <= b_err_reg[b_client] || b_error;
        end
      end
    end
  end

  assign m_axi_bready  = bready_reg;
  assign s_wdone_valid = wdone_valid_reg;
  assign s_wdone_err   = wdone_err_reg;

  // ---------------------------------------------------------------------------
  // Idle

  reg idle_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b1;
    end else begin
      idle_reg <= !ar_issue && !aw_issue && !arvalid_reg && !awvalid_reg && !wvalid_reg &&
          !r_buf_valid && (rd_out_reg == {OUT_W{1'b0}}) && (wr_out_reg == {OUT_W{1'b0}});
    end
  end

  assign idle = idle_reg;


endmodule
