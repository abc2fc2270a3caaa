`include "kl_defs.vh"

// AXI4-Lite slave for the register file. Address and data of a write are
// collected in either order and applied together as a one-cycle register
// write, and a read samples the register mux one cycle after its address is
// taken. One read and one write are in progress at a time. Every ready and
// valid output is a flop loaded with the value the channel state will give.
module kl_regs_jobq_axil (
    input wire clk,
    input wire rst_n,
    // rst_n before its register, for the ready and valid flops only
    input wire bus_rst_n,

    input  wire [  `KL_AXIL_AW-1:2] s_axil_awaddr,
    input  wire                     s_axil_awvalid,
    output wire                     s_axil_awready,
    input  wire [  `KL_AXIL_DW-1:0] s_axil_wdata,
    input  wire [`KL_AXIL_DW/8-1:0] s_axil_wstrb,
    input  wire                     s_axil_wvalid,
    output wire                     s_axil_wready,
    output wire [              1:0] s_axil_bresp,
    output wire                     s_axil_bvalid,
    input  wire                     s_axil_bready,
    input  wire [  `KL_AXIL_AW-1:2] s_axil_araddr,
    input  wire                     s_axil_arvalid,
    output wire                     s_axil_arready,
    output wire [  `KL_AXIL_DW-1:0] s_axil_rdata,
    output wire [              1:0] s_axil_rresp,
    output wire                     s_axil_rvalid,
    input  wire                     s_axil_rready,

    // register file side
    output wire                     reg_write,
    output wire [  `KL_AXIL_AW-1:2] reg_write_addr,
    output wire [  `KL_AXIL_DW-1:0] reg_write_data,
    output wire [`KL_AXIL_DW/8-1:0] reg_write_strb,
    output wire [  `KL_AXIL_AW-1:2] reg_read_addr,
    input  wire [  `KL_AXIL_DW-1:0] reg_read_data
);

  localparam [1:0] RESP_OKAY = 2'd0;

  reg                      aw_held_reg;
  reg                      aw_held_next;
  reg  [  `KL_AXIL_AW-1:2] aw_addr_reg;
  reg                      w_held_reg;
  reg                      w_held_next;
  reg  [  `KL_AXIL_DW-1:0] w_data_reg;
  reg  [`KL_AXIL_DW/8-1:0] w_strb_reg;
  reg                      bvalid_reg;
  reg                      bvalid_next;
  reg                      ar_held_reg;
  reg                      ar_held_next;
  reg  [  `KL_AXIL_AW-1:2] ar_addr_reg;
  reg                      rvalid_reg;
  reg                      rvalid_next;
  reg  [  `KL_AXIL_DW-1:0] rdata_reg;

  // port flops
  reg                      awready_reg;
  reg                      wready_reg;
  reg                      arready_reg;
  reg                      bvalid_out_reg;
  reg                      rvalid_out_reg;

  wire                     aw_take = s_axil_awvalid && awready_reg;
  wire                     w_take = s_axil_wvalid && wready_reg;
  wire                     ar_take = s_axil_arvalid && arready_reg;

  assign reg_write = aw_held_reg && w_held_reg && !bvalid_reg;

  // write channel, word addresses only
  always @(*) begin
    aw_held_next = aw_held_reg;
    w_held_next  = w_held_reg;
    bvalid_next  = bvalid_reg;
    if (aw_take) aw_held_next = 1'b1;
    else if (reg_write) aw_held_next = 1'b0;
    if (w_take) w_held_next = 1'b1;
    else if (reg_write) w_held_next = 1'b0;
    if (reg_write) bvalid_next = 1'b1;
    else if (s_axil_bready) bvalid_next = 1'b0;
    if (!rst_n) begin
      aw_held_next = 1'b0;
      w_held_next  = 1'b0;
      bvalid_next  = 1'b0;
    end
  end

  // read channel
  always @(*) begin
    ar_held_next = ar_held_reg;
    rvalid_next  = rvalid_reg;
    if (ar_take) ar_held_next = 1'b1;
    else if (ar_held_reg) ar_held_next = 1'b0;
    if (ar_held_reg) rvalid_next = 1'b1;
    else if (s_axil_rready) rvalid_next = 1'b0;
    if (!rst_n) begin
      ar_held_next = 1'b0;
      rvalid_next  = 1'b0;
    end
  end

  always @(posedge clk) begin
    aw_held_reg <= aw_held_next;
    w_held_reg  <= w_held_next;
    bvalid_reg  <= bvalid_next;
    ar_held_reg <= ar_held_next;
    rvalid_reg  <= rvalid_next;
  end

  // The port flops clear at the first edge with bus_rst_n low, one edge
  // before the channel state, so no ready or valid is high at any edge at
  // which the state resets. In every other cycle they equal the state's view.
  always @(posedge clk) begin
    awready_reg    <= bus_rst_n && !aw_held_next && !bvalid_next;
    wready_reg     <= bus_rst_n && !w_held_next && !bvalid_next;
    arready_reg    <= bus_rst_n && !ar_held_next && !rvalid_next;
    bvalid_out_reg <= bus_rst_n && bvalid_next;
    rvalid_out_reg <= bus_rst_n && rvalid_next;
  end

  // data, loaded without a reset
  always @(posedge clk) begin
    if (aw_take) aw_addr_reg <= s_axil_awaddr;
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
    if (ar_take) ar_addr_reg <= s_axil_araddr;
    if (ar_held_reg) rdata_reg <= reg_read_data;
  end

  assign s_axil_awready = awready_reg;
  assign s_axil_wready  = wready_reg;
  assign s_axil_arready = arready_reg;

  assign reg_write_addr = aw_addr_reg;
  assign reg_write_data = w_data_reg;
  assign reg_write_strb = w_strb_reg;
  assign reg_read_addr  = ar_addr_reg;

  assign s_axil_bresp   = RESP_OKAY;
  assign s_axil_bvalid  = bvalid_out_reg;
  assign s_axil_rresp   = RESP_OKAY;
  assign s_axil_rvalid  = rvalid_out_reg;
  assign s_axil_rdata   = rdata_reg;

endmodule
