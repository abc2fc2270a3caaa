`include "kl_defs.vh"

// AXI4-Lite slave for the register file. Address and data of a write are
// collected in either order and applied together as a one-cycle register
// write, and a read samples the register mux one cycle after its address is
// taken. One read and one write are in progress at a time.
module kl_regs_jobq_axil (
    input wire clk,
    input wire rst_n,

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

  reg                     aw_held_reg;
  reg [  `KL_AXIL_AW-1:2] aw_addr_reg;
  reg                     w_held_reg;
  reg [  `KL_AXIL_DW-1:0] w_data_reg;
  reg [`KL_AXIL_DW/8-1:0] w_strb_reg;
  reg                     bvalid_reg;
  reg                     ar_held_reg;
  reg [  `KL_AXIL_AW-1:2] ar_addr_reg;
  reg                     rvalid_reg;
  reg [  `KL_AXIL_DW-1:0] rdata_reg;

  // Ready is gated with rst_n, so an access is taken at the first edge after
  // reset and none at any edge in reset. A ready flop would miss both by a cycle.
  assign s_axil_awready = rst_n && !aw_held_reg && !bvalid_reg;
  assign s_axil_wready  = rst_n && !w_held_reg && !bvalid_reg;
  assign s_axil_arready = rst_n && !ar_held_reg && !rvalid_reg;

  // channels open to a new transfer, reset aside
  wire aw_open = !aw_held_reg && !bvalid_reg;
  wire w_open = !w_held_reg && !bvalid_reg;
  wire ar_open = !ar_held_reg && !rvalid_reg;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire ar_take = s_axil_arvalid && s_axil_arready;

  assign reg_write = aw_held_reg && w_held_reg && !bvalid_reg;

  // write channel, word addresses only
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
    end else begin
      if (aw_take) aw_held_reg <= 1'b1;
      else if (reg_write) aw_held_reg <= 1'b0;
      if (w_take) w_held_reg <= 1'b1;
      else if (reg_write) w_held_reg <= 1'b0;
      if (reg_write) bvalid_reg <= 1'b1;
      else if (s_axil_bready) bvalid_reg <= 1'b0;
    end
  end

  // The data registers load without rst_n in their enable, which keeps the
  // reset input off their paths. Nothing reads them before the held flags set.
  always @(posedge clk) begin
    if (s_axil_awvalid && aw_open) aw_addr_reg <= s_axil_awaddr;
    if (s_axil_wvalid && w_open) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // read channel
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_held_reg <= 1'b0;
      rvalid_reg  <= 1'b0;
    end else begin
      if (ar_take) ar_held_reg <= 1'b1;
      else if (ar_held_reg) ar_held_reg <= 1'b0;
      if (ar_held_reg) rvalid_reg <= 1'b1;
      else if (s_axil_rready) rvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_axil_arvalid && ar_open) ar_addr_reg <= s_axil_araddr;
    if (ar_held_reg) rdata_reg <= reg_read_data;
  end

  assign reg_write_addr = aw_addr_reg;
  assign reg_write_data = w_data_reg;
  assign reg_write_strb = w_strb_reg;
  assign reg_read_addr  = ar_addr_reg;

  assign s_axil_bresp   = RESP_OKAY;
  assign s_axil_bvalid  = rst_n && bvalid_reg;
  assign s_axil_rresp   = RESP_OKAY;
  assign s_axil_rvalid  = rst_n && rvalid_reg;
  assign s_axil_rdata   = rdata_reg;

endmodule
