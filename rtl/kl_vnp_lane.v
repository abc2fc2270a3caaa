`include "kl_defs.vh"

// Datapath of one variable-node lane, driven by the shared control in kl_vnp.
// Every arriving edge is looked up in VN_A with the channel index, and the messages
// and VN_A results of two column groups are kept. The outputs are read back in edge
// order over the node's cycles, one VN_B lookup a cycle for degree 3, and the
// decision follows from output 0 through VN_DEC.
module kl_vnp_lane #(
    parameter integer MSG_W = 5,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,

    // lane inputs
    input wire [   MSG_W-1:0] in_msg,
    input wire [`KL_CH_W-1:0] in_ch,
    input wire                in_en,

    // arrival stores
    input wire                  store_en,
    input wire                  store_group,
    input wire [`KL_VDEG_W-1:0] store_edge,

    // departure
    input wire read_group,
    input wire step_first,
    input wire step_second,
    input wire out_from_b,
    input wire out_en,

    // decision
    input wire dec_en,
    input wire dec_group,

    output wire [    MSG_W-1:0] out_msg,
    output wire [GF_M_MAX-1:0] dec,

    // table ports
    output wire [`KL_CH_W+MSG_W-1:0] a_addr,
    input  wire [         MSG_W-1:0] a_data,
    output wire [       2*MSG_W-1:0] b_addr,
    input  wire [         MSG_W-1:0] b_data,
    output wire [       2*MSG_W-1:0] dec_addr,
    input  wire [     GF_M_MAX-1:0] dec_data
);

  reg [MSG_W-1:0] in_msg_reg;
  reg [`KL_CH_W-1:0] in_ch_reg;
  reg [MSG_W-1:0] a0_store[0:1];
  reg [MSG_W-1:0] a1_store[0:1];
  reg [MSG_W-1:0] y0_store[0:1];
  reg [MSG_W-1:0] y1_store[0:1];
  reg [MSG_W-1:0] y2_store[0:1];
  reg [MSG_W-1:0] out_reg;
  reg [GF_M_MAX-1:0] dec_reg;

  // input registers
  always @(posedge clk) begin
    if (in_en) begin
      in_msg_reg <= in_msg;
      in_ch_reg  <= in_ch;
    end
  end

  // per-edge stores of both groups
  genvar group;
  generate
    for (group = 0; group < 2; group = group + 1) begin : g_group
      wire here = store_en && (store_group == group);

      always @(posedge clk) begin
        if (here && store_edge == 2'd0) begin
          a0_store[group] <= a_data;
          y0_store[group] <= in_msg_reg;
        end
      end

      always @(posedge clk) begin
        if (here && store_edge == 2'd1) begin
          a1_store[group] <= a_data;
          y1_store[group] <= in_msg_reg;
        end
      end

      always @(posedge clk) begin
        if (here && store_edge == 2'd2) y2_store[group] <= in_msg_reg;
      end
    end
  endgenerate

  // Departure. In the first step the last edge is still in the input register, so
  // it is used from there rather than from the store.
  wire [MSG_W-1:0] b_first_arg = step_first ? a1_store[read_group] : a0_store[read_group];
  wire [MSG_W-1:0] b_second_arg = step_first ? in_msg_reg :
      step_second ? y2_store[read_group] : y1_store[read_group];

  reg [MSG_W-1:0] out_next;
  always @(*) begin
    if (out_from_b) out_next = b_data;
    else if (step_first) out_next = a_data;
    else out_next = a0_store[read_group];
  end

  always @(posedge clk) begin
    if (out_en) out_reg <= out_next;
  end

  // Decision from output 0 and y_0. The whole VN_DEC entry is kept. The
  // syndrome multiply and the output packer read only its low m bits, so the
  // lane needs no field mask for m below GF_M_MAX.
  always @(posedge clk) begin
    if (dec_en) dec_reg <= dec_data;
  end

  assign a_addr = {in_ch_reg, in_msg_reg};
  assign b_addr = {b_first_arg, b_second_arg};
  assign dec_addr = {out_reg, y0_store[dec_group]};

  assign out_msg = out_reg;
  assign dec = dec_reg;

endmodule
