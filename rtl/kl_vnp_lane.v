`include "kl_defs.vh"

// Datapath of one variable-node lane, driven by the shared control in kl_vnp, which
// looks up every arriving edge in VN_A with the channel index and keeps the messages
// and VN_A results of two column groups. The outputs are read back in edge order
// over the node's cycles, one VN_B lookup a cycle for degree 3, and the decision
// follows from output 0 through VN_DEC, both addresses registered a cycle ahead. A
// layered edge streams through the same two lookups into the output register.
module kl_vnp_lane #(
    parameter integer MSG_W = 5,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,

    // lane inputs
    input wire [   MSG_W-1:0] in_msg,
    input wire [`KL_CH_W-1:0] in_ch,
    input wire                in_en,

    // layered edges
    input wire [MSG_W-1:0] in_msg_b,
    input wire             layer_en,
    input wire             layer_read_a,
    input wire             layer_b_en,

    // arrival stores
    input wire                  store_en,
    input wire                  store_group,
    input wire [`KL_VDEG_W-1:0] store_edge,

    // departure
    input wire read_group,
    input wire step_first,
    input wire out_from_b,
    input wire out_en,

    // departure selects of the next cycle
    input wire next_out_en,
    input wire next_first,
    input wire next_second,
    input wire next_group,

    // decision
    input wire dec_en,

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
  reg [2*MSG_W-1:0] b_addr_reg;
  reg [2*MSG_W-1:0] dec_addr_reg;

  // message stores of the next cycle
  wire [MSG_W-1:0] y0_next[0:1];
  wire [MSG_W-1:0] y1_next[0:1];
  wire [MSG_W-1:0] y2_next[0:1];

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

      assign y0_next[group] = (here && store_edge == 2'd0) ? in_msg_reg : y0_store[group];
      assign y1_next[group] = (here && store_edge == 2'd1) ? in_msg_reg : y1_store[group];
      assign y2_next[group] = (here && store_edge == 2'd2) ? in_msg_reg : y2_store[group];
    end
  endgenerate

  // Departure. In the first step the last edge is still in the input register, so
  // it is used from there rather than from the store. The VN_B address of the
  // next cycle is built from the next store contents and selects. A VN_A result
  // that is stored in this cycle is taken straight from the table, with a
  // single mux after the lookup.
  wire [`KL_VDEG_W-1:0] b_first_edge = next_first ? 2'd1 : 2'd0;
  wire b_first_from_a = store_en && (store_group == next_group) && (store_edge == b_first_edge);
  wire [MSG_W-1:0] b_first_held = next_first ? a1_store[next_group] : a0_store[next_group];
  wire [MSG_W-1:0] b_first_next = b_first_from_a ? a_data : b_first_held;
  wire [MSG_W-1:0] in_msg_next = in_en ? in_msg : in_msg_reg;
  wire [MSG_W-1:0] b_second_next = next_first ? in_msg_next :
      next_second ? y2_next[next_group] : y1_next[next_group];

  // A layered edge keeps its VN_A result and y_b in the VN_B address register,
  // so the second lookup needs no register of its own.
  wire [2*MSG_W-1:0] b_addr_next = layer_en ? {a_data, in_msg_b} : {b_first_next, b_second_next};

  always @(posedge clk) begin
    if (next_out_en || layer_en) b_addr_reg <= b_addr_next;
  end

  reg [MSG_W-1:0] out_next;
  always @(*) begin
    if (out_from_b) out_next = b_data;
    else if (layer_b_en) out_next = b_addr_reg[MSG_W+:MSG_W];
    else if (step_first) out_next = a_data;
    else out_next = a0_store[read_group];
  end

  always @(posedge clk) begin
    if (out_en || layer_b_en) out_reg <= out_next;
  end

  // Decision from output 0 and y_0. The whole VN_DEC entry is kept. The
  // syndrome multiply and the output packer read only its low m bits, so the
  // lane needs no field mask for m below GF_M_MAX.
  // The address has its own register, loaded only in a node's first step,
  // because the output register also carries layered v2c and would otherwise
  // toggle the VN_DEC read trees while the check-node lanes use that port.
  always @(posedge clk) begin
    if (step_first) dec_addr_reg <= {out_next, y0_next[read_group]};
  end

  always @(posedge clk) begin
    if (dec_en) dec_reg <= dec_data;
  end

  // A layered edge is looked up straight from the lane bus, one cycle ahead of
  // a flooding edge, so that v2c meets its row group at the check-node lanes.
  wire [MSG_W-1:0] layer_msg = layer_read_a ? in_msg : in_msg_b;

  assign a_addr = layer_en ? {in_ch, layer_msg} : {in_ch_reg, in_msg_reg};
  assign b_addr = b_addr_reg;
  assign dec_addr = dec_addr_reg;

  assign out_msg = out_reg;
  assign dec = dec_reg;

endmodule
