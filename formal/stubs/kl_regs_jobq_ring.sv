`include "kl_defs.vh"

// Ring registers cut away for the job queue proof. Enable, abort, halt,
// room and indices are left undriven and so take any value on any cycle.
module kl_regs_jobq_ring (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // register access, word offset within the ring block
    input  wire                     write,
    input  wire [              3:0] write_word,
    input  wire [  `KL_AXIL_DW-1:0] write_data,
    input  wire [`KL_AXIL_DW/8-1:0] write_strb,
    input  wire [              3:0] read_word,
    output reg  [  `KL_AXIL_DW-1:0] read_data,

    // job state of the ring
    input wire [             2:0] jobs,
    input wire                    fetching,
    input wire                    desc_accept,
    input wire                    cpl_written,
    input wire                    halt_set,
    input wire [`KL_STATUS_W-1:0] halt_cause,
    input wire                    drop,
    input wire [ `KL_AXIL_DW-1:0] drop_cookie,

    output wire                  enable,
    output wire                  aborting,
    output wire                  halted,
    output wire                  abort_start,
    output wire                  halt_event,
    output wire                  fetch_ok,
    output wire [`KL_ADDR_W-1:0] desc_addr,
    output wire [`KL_ADDR_W-1:0] cpl_addr,
    output wire [ `KL_LEN_W-1:0] desc_index
);
endmodule
