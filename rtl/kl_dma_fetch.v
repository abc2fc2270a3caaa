`include "kl_defs.vh"

// Client side of one DMA read stream. The run of beats is asked for in
// requests of at most ASK beats, each issued only when fewer than DEPTH beats
// are asked for and not yet handed out, so the DMA never waits on us for a
// beat. Beats wait in a read-ahead buffer of DEPTH places, or pass straight
// through while it is empty. BUFFER = 0 leaves the buffer out for a reader
// that takes every beat in the cycle it arrives. A stop cancels what is not
// yet asked for, and the beats still due or buffered are taken and dropped,
// so the unit goes idle with nothing left in the DMA.
module kl_dma_fetch #(
    parameter integer DEPTH = 128,
    parameter integer ASK = 32,
    parameter integer BUFFER = 1
) (
    input wire clk,
    input wire rst_n,
    // the RAM's scan control, unused without a buffer
    /* verilator lint_off UNUSEDSIGNAL */
    input wire test_en,
    /* verilator lint_on UNUSEDSIGNAL */

    // run setup, only while idle
    input wire                  start,
    input wire [`KL_ADDR_W-1:0] start_addr,
    input wire [ `KL_LEN_W-1:0] start_beats,
    input wire                  stop,

    // DMA client port
    output wire                  m_rreq_valid,
    input  wire                  m_rreq_ready,
    output wire [`KL_ADDR_W-1:0] m_rreq_addr,
    output wire [ `KL_LEN_W-1:0] m_rreq_beats,
    input  wire                  m_rdata_valid,
    output wire                  m_rdata_ready,
    input  wire [`KL_AXI_DW-1:0] m_rdata,
    input  wire                  m_rdata_err,

    // beats in order, the last of the run marked
    output wire                  m_valid,
    input  wire                  m_ready,
    output wire [`KL_AXI_DW-1:0] m_data,
    output wire                  m_last,

    output wire error,
    output wire idle
);

  localparam integer AW = $clog2(DEPTH);
  localparam integer CREDIT_W = AW + 1;
  localparam integer ASK_W = $clog2(ASK) + 1;
  localparam [CREDIT_W-1:0] CREDIT_FULL = DEPTH[CREDIT_W-1:0];
  localparam [`KL_LEN_W-1:0] ASK_LEN = ASK[`KL_LEN_W-1:0];

  reg                  rreq_valid_reg;
  reg [`KL_ADDR_W-1:0] read_addr_reg;
  reg [     ASK_W-1:0] rreq_beats_reg;
  reg [ `KL_LEN_W-1:0] unasked_reg;
  reg [ `KL_LEN_W-1:0] undelivered_reg;
  reg [  CREDIT_W-1:0] credit_reg;
  reg [  CREDIT_W-1:0] due_reg;

  // Requests. The first is raised in the start cycle, from the start fields.
  wire rreq_accept = m_rreq_valid && m_rreq_ready;
  wire [`KL_LEN_W-1:0] ask_left = start ? start_beats : unasked_reg;
  wire [CREDIT_W-1:0] credit_now = start ? CREDIT_FULL : credit_reg;
  wire [ASK_W-1:0] ask_beats = (ask_left < ASK_LEN) ? ask_left[ASK_W-1:0] : ASK_LEN[ASK_W-1:0];
  wire [CREDIT_W-1:0] ask_credit = {{(CREDIT_W - ASK_W) {1'b0}}, ask_beats};
  wire ask = !stop && !rreq_valid_reg && (ask_left != {`KL_LEN_W{1'b0}}) &&
      (credit_now >= ask_credit);

  always @(posedge clk) begin
    if (!rst_n) rreq_valid_reg <= 1'b0;
    else if (ask) rreq_valid_reg <= 1'b1;
    else if (m_rreq_ready) rreq_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (ask) rreq_beats_reg <= ask_beats;
  end

  // A request already raised stays up until the DMA takes it, so a stop
  // clears the count of beats still to ask for instead.
  always @(posedge clk) begin
    if (!rst_n) begin
      unasked_reg <= {`KL_LEN_W{1'b0}};
    end else if (start) begin
      read_addr_reg <= start_addr;
      unasked_reg   <= start_beats;
    end else if (stop) begin
      unasked_reg <= {`KL_LEN_W{1'b0}};
    end else if (rreq_accept) begin
      read_addr_reg <= read_addr_reg + {{(`KL_ADDR_W - ASK_W - 4) {1'b0}}, rreq_beats_reg, 4'd0};
      unasked_reg   <= unasked_reg - {{(`KL_LEN_W - ASK_W) {1'b0}}, rreq_beats_reg};
    end
  end

  // arrivals: kept, or dropped after a stop
  wire arrive = m_rdata_valid && m_rdata_ready;
  wire keep = arrive && !stop;
  wire dropped = arrive && stop;

  always @(posedge clk) begin
    if (!rst_n) due_reg <= {CREDIT_W{1'b0}};
    else if (ask) due_reg <= due_reg + ask_credit - {{(CREDIT_W - 1) {1'b0}}, arrive};
    else if (arrive) due_reg <= due_reg - 1'b1;
  end

  // Beats wait in the read-ahead buffer, which a stop drains. A reader that
  // takes every beat in the cycle it arrives needs no buffer.
  wire [CREDIT_W-1:0] held;
  wire out_valid;
  wire out_pop = out_valid && (m_ready || stop);

  generate
    if (BUFFER != 0) begin : g_buffer
      kl_dma_read_buffer #(
          .WIDTH(`KL_AXI_DW),
          .DEPTH(DEPTH),
          .PASS (1)
      ) u_buffer (
          .clk    (clk),
          .rst_n  (rst_n),
          .test_en(test_en),
          .s_valid(keep),
          .s_data (m_rdata),
          .m_valid(out_valid),
          .m_ready(m_ready || stop),
          .m_data (m_data),
          .count  (held)
      );
    end else begin : g_direct
      assign out_valid = keep;
      assign m_data = m_rdata;
      assign held = {CREDIT_W{1'b0}};
    end
  endgenerate

  // Credit is the buffer room not promised to a request. A beat gives its
  // place back when it leaves the buffer or is dropped on arrival.
  wire [CREDIT_W-1:0] credit_back = {{(CREDIT_W - 1) {1'b0}}, out_pop} +
      {{(CREDIT_W - 1) {1'b0}}, dropped};

  always @(posedge clk) begin
    if (!rst_n) credit_reg <= CREDIT_FULL;
    else if (ask) credit_reg <= credit_now - ask_credit + credit_back;
    else credit_reg <= credit_now + credit_back;
  end

  // beats of the run not yet handed out
  always @(posedge clk) begin
    if (!rst_n) undelivered_reg <= {`KL_LEN_W{1'b0}};
    else if (start) undelivered_reg <= start_beats;
    else if (out_pop && !stop) undelivered_reg <= undelivered_reg - 1'b1;
  end

  assign m_rreq_valid = rreq_valid_reg;
  assign m_rreq_addr = read_addr_reg;
  assign m_rreq_beats = {{(`KL_LEN_W - ASK_W) {1'b0}}, rreq_beats_reg};
  assign m_rdata_ready = (due_reg != {CREDIT_W{1'b0}});

  assign m_valid = out_valid && !stop;
  assign m_last = (undelivered_reg == {{(`KL_LEN_W - 1) {1'b0}}, 1'b1});

  assign error = arrive && m_rdata_err;
  assign idle = !rreq_valid_reg && (unasked_reg == {`KL_LEN_W{1'b0}}) &&
      (due_reg == {CREDIT_W{1'b0}}) && (held == {CREDIT_W{1'b0}});

endmodule
