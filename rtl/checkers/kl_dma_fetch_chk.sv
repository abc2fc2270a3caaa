// Bound checker of kl_dma_fetch
`include "kl_defs.vh"

module kl_dma_fetch_chk #(
    parameter integer DEPTH = 128,
    parameter integer ASK = 32,
    parameter integer BUFFER = 1,
    parameter integer CREDIT_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                  start,
    input logic [ `KL_LEN_W-1:0] start_beats,
    input logic                  stop,
    input logic                  m_rreq_valid,
    input logic                  m_rreq_ready,
    input logic [`KL_ADDR_W-1:0] m_rreq_addr,
    input logic [ `KL_LEN_W-1:0] m_rreq_beats,
    input logic                  m_rdata_valid,
    input logic                  m_rdata_ready,
    input logic [`KL_AXI_DW-1:0] m_rdata,
    input logic                  m_valid,
    input logic                  m_ready,
    input logic [`KL_AXI_DW-1:0] m_data,
    input logic                  m_last,
    input logic                  idle,

    // internal
    input logic [CREDIT_W-1:0] credit_reg,
    input logic [CREDIT_W-1:0] due_reg,
    input logic [CREDIT_W-1:0] held,
    input logic                keep
);

  `include "kl_chk_start.svh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  initial begin
    if (DEPTH < 2 * ASK || (DEPTH & (DEPTH - 1)) != 0)
      $fatal(1, "kl_dma_fetch: DEPTH %0d must be a power of two of at least 2 x %0d", DEPTH, ASK);
  end

  // requests hold until taken, and never ask for more than ASK beats
  a_rreq_hold :
  assert property (checked_rst_n && m_rreq_valid && !m_rreq_ready |=> m_rreq_valid && $stable(
      {m_rreq_addr, m_rreq_beats}
  ));
  a_rreq_size :
  assert property (m_rreq_valid |-> m_rreq_beats != '0 && int'(m_rreq_beats) <= ASK);

  // every beat is taken in the cycle it arrives, and only beats asked for come
  a_take_on_arrival :
  assert property (m_rdata_valid |-> m_rdata_ready);
  a_beat_due :
  assert property (m_rdata_valid |-> due_reg != '0);

  // room: the credit, the beats due and the beats held always make DEPTH
  a_credit_sum :
  assert property (int'(credit_reg) + int'(due_reg) + int'(held) == DEPTH);

  // without a buffer the reader takes every beat as it arrives
  if (BUFFER == 0) begin : g_unbuffered
    a_unbuffered_taken :
    assert property (m_valid |-> m_ready);
  end

  // a run starts only on an idle unit, and a stop ends in idle with no
  // request left
  a_start_idle :
  assert property (start |-> idle);
  a_out_quiet_on_stop :
  assert property (stop |-> !m_valid);
  a_stop_settles :
  assert property (stop && !m_rreq_valid && due_reg == '0 |-> ##[0:DEPTH+4] idle);

  // beats leave in the order they came, and the last of a run is marked
  logic [`KL_AXI_DW-1:0] beats[$];
  int left;

  always @(posedge clk) begin
    if (!checked_rst_n) begin
      beats.delete();
      left <= 0;
    end else begin
      if (start) begin
        a_start_empty :
        assert (beats.size() == 0)
        else $error("kl_dma_fetch: %0d beats left at a start", beats.size());
        left <= int'(start_beats);
      end
      if (keep) beats.push_back(m_rdata);
      if (stop) beats.delete();
      if (m_valid && m_ready) begin
        a_order :
        assert (beats.size() != 0 && m_data == beats[0])
        else $error("kl_dma_fetch: beat out of order");
        a_last :
        assert (m_last == (left == 1))
        else $error("kl_dma_fetch: last flag %0d with %0d beats left", m_last, left);
        if (beats.size() != 0) void'(beats.pop_front());
        if (!start) left <= left - 1;
      end
    end
  end

endmodule

bind kl_dma_fetch kl_dma_fetch_chk #(
    .DEPTH   (DEPTH),
    .ASK     (ASK),
    .BUFFER  (BUFFER),
    .CREDIT_W(CREDIT_W)
) u_kl_dma_fetch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .start_beats  (start_beats),
    .stop         (stop),
    .m_rreq_valid (m_rreq_valid),
    .m_rreq_ready (m_rreq_ready),
    .m_rreq_addr  (m_rreq_addr),
    .m_rreq_beats (m_rreq_beats),
    .m_rdata_valid(m_rdata_valid),
    .m_rdata_ready(m_rdata_ready),
    .m_rdata      (m_rdata),
    .m_valid      (m_valid),
    .m_ready      (m_ready),
    .m_data       (m_data),
    .m_last       (m_last),
    .idle         (idle),
    .credit_reg   (credit_reg),
    .due_reg      (due_reg),
    .held         (held),
    .keep         (keep)
);
