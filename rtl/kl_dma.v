`include "kl_defs.vh"

module kl_dma #(
    parameter integer LANES = 16,
    parameter integer EDGES = 6144,
    parameter integer MSG_W = 5
) (
    input wire clk,
    input wire rst_n,

    // AXI4 master
    output wire [ `KL_AXI_IDW-1:0] m_axi_awid,
    output wire [  `KL_ADDR_W-1:0] m_axi_awaddr,
    output wire [             7:0] m_axi_awlen,
    output wire [             2:0] m_axi_awsize,
    output wire [             1:0] m_axi_awburst,
    output wire                    m_axi_awlock,
    output wire [             3:0] m_axi_awcache,
    output wire [             2:0] m_axi_awprot,
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [  `KL_AXI_DW-1:0] m_axi_wdata,
    output wire [  `KL_AXI_SW-1:0] m_axi_wstrb,
    output wire                    m_axi_wlast,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    input  wire [ `KL_AXI_IDW-1:0] m_axi_bid,
    input  wire [             1:0] m_axi_bresp,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,
    output wire [ `KL_AXI_IDW-1:0] m_axi_arid,
    output wire [  `KL_ADDR_W-1:0] m_axi_araddr,
    output wire [             7:0] m_axi_arlen,
    output wire [             2:0] m_axi_arsize,
    output wire [             1:0] m_axi_arburst,
    output wire                    m_axi_arlock,
    output wire [             3:0] m_axi_arcache,
    output wire [             2:0] m_axi_arprot,
    output wire                    m_axi_arvalid,
    input  wire                    m_axi_arready,
    input  wire [ `KL_AXI_IDW-1:0] m_axi_rid,
    input  wire [  `KL_AXI_DW-1:0] m_axi_rdata,
    input  wire [             1:0] m_axi_rresp,
    input  wire                    m_axi_rlast,
    input  wire                    m_axi_rvalid,
    output wire                    m_axi_rready,

    // read clients, client c uses AXI ID c
    input  wire [            `KL_RD_CLIENTS-1:0] s_rreq_valid,
    output wire [            `KL_RD_CLIENTS-1:0] s_rreq_ready,
    input  wire [`KL_RD_CLIENTS*`KL_ADDR_W-1:0] s_rreq_addr,
    input  wire [ `KL_RD_CLIENTS*`KL_LEN_W-1:0] s_rreq_beats,
    output wire [            `KL_RD_CLIENTS-1:0] s_rdata_valid,
    input  wire [            `KL_RD_CLIENTS-1:0] s_rdata_ready,
    output wire [                `KL_AXI_DW-1:0] s_rdata,
    output wire                                  s_rdata_last,
    output wire                                  s_rdata_err,

    // write clients, client c uses AXI ID c
    input  wire [             `KL_WR_CLIENTS-1:0] s_wreq_valid,
    output wire [             `KL_WR_CLIENTS-1:0] s_wreq_ready,
    input  wire [ `KL_WR_CLIENTS*`KL_ADDR_W-1:0] s_wreq_addr,
    input  wire [  `KL_WR_CLIENTS*`KL_LEN_W-1:0] s_wreq_beats,
    input  wire [             `KL_WR_CLIENTS-1:0] s_wdata_valid,
    output wire [             `KL_WR_CLIENTS-1:0] s_wdata_ready,
    input  wire [`KL_WR_CLIENTS*`KL_AXI_DW-1:0] s_wdata,
    input  wire [`KL_WR_CLIENTS*`KL_AXI_SW-1:0] s_wstrb,
    output wire [             `KL_WR_CLIENTS-1:0] s_wdone_valid,
    output wire                                   s_wdone_err,

    // HALT: no new AR or AW while high; idle once nothing is outstanding
    input  wire halt,
    output wire idle
);

  `include "kl_params.vh"

endmodule
