// Synthesized kl_top from unknown state: every control output is known once
// the reset is released
//
// The netlist starts with every flop and latch at x. We hold rst_n low for
// RESET_CYCLES clocks with every input idle and known, release it, and then
// sample the AXI valid and ready outputs and irq at every falling edge for
// CHECK_CYCLES clocks. Any x or z there fails the run.
`timescale 1ns / 1ps

module tb_reset_x;

  parameter integer RESET_CYCLES = 10;
  parameter integer CHECK_CYCLES = 4000;
  localparam real HALF_PERIOD_NS = 1.3;
  localparam integer CONTROL_OUTPUTS = 11;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg test_en = 1'b0;

  // register port inputs
  reg [11:0] s_axil_awaddr = '0;
  reg [2:0] s_axil_awprot = '0;
  reg s_axil_awvalid = 1'b0;
  reg [31:0] s_axil_wdata = '0;
  reg [3:0] s_axil_wstrb = '0;
  reg s_axil_wvalid = 1'b0;
  reg s_axil_bready = 1'b0;
  reg [11:0] s_axil_araddr = '0;
  reg [2:0] s_axil_arprot = '0;
  reg s_axil_arvalid = 1'b0;
  reg s_axil_rready = 1'b0;

  // memory port inputs
  reg m_axi_awready = 1'b0;
  reg m_axi_wready = 1'b0;
  reg [3:0] m_axi_bid = '0;
  reg [1:0] m_axi_bresp = '0;
  reg m_axi_bvalid = 1'b0;
  reg m_axi_arready = 1'b0;
  reg [3:0] m_axi_rid = '0;
  reg [127:0] m_axi_rdata = '0;
  reg [1:0] m_axi_rresp = '0;
  reg m_axi_rlast = 1'b0;
  reg m_axi_rvalid = 1'b0;

  `include "kl_top_dut.svh"

  always #(HALF_PERIOD_NS) clk = ~clk;

  wire [CONTROL_OUTPUTS-1:0] controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  function automatic string unknown_names(input logic [CONTROL_OUTPUTS-1:0] value);
    string names[CONTROL_OUTPUTS] = '{
        "s_axil_awready",
        "s_axil_wready",
        "s_axil_bvalid",
        "s_axil_arready",
        "s_axil_rvalid",
        "m_axi_awvalid",
        "m_axi_wvalid",
        "m_axi_bready",
        "m_axi_arvalid",
        "m_axi_rready",
        "irq"
    };
    string list = "";
    for (int i = 0; i < CONTROL_OUTPUTS; i++) begin
      if ($isunknown(value[CONTROL_OUTPUTS-1-i])) list = {list, " ", names[i]};
    end
    return list;
  endfunction

  int errors = 0;
  int checked = 0;

  initial begin
    $display("reset for %0d clocks, then %0d clocks checked", RESET_CYCLES, CHECK_CYCLES);

    // The check means little unless the flops really start at x, so some
    // control output must be unknown before the first clock edge.
    #(HALF_PERIOD_NS / 2);
    if (!$isunknown(controls)) begin
      errors++;
      $error("every control output known before the first clock: the start state is not x");
    end
    $display("unknown before the first clock:%s", unknown_names(controls));

    repeat (RESET_CYCLES) @(posedge clk);
    #(HALF_PERIOD_NS / 2) rst_n = 1'b1;

    // unknown control outputs after the release
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      checked++;
      if ($isunknown(controls)) begin
        errors++;
        if (errors <= 10) $error("clock %0d after reset: unknown%s", checked, unknown_names(controls));
      end
    end

    if (errors == 0) begin
      $display("%0d clocks checked, every control output known", checked);
      $display("TEST PASSED");
    end else begin
      $error("%0d of %0d clocks with an unknown control output", errors, checked);
    end
    $finish;
  end

endmodule
