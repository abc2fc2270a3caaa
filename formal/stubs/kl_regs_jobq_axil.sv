`include "kl_defs.vh"

// Register port cut away for the job queue proof. Register writes arrive
// as free inputs on any cycle.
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
endmodule
