`include "kl_defs.vh"

// Datapath of one check-node lane, driven by the shared control in kl_cnp.
// Arriving edges go through CH2MSG and CN_MUL into the backward chain, and t and b
// are kept per edge for two row groups. The departing group runs the forward
// chain and the combine, starting as edge 0 reaches CN_MUL, then CN_INV. The GF
// syndrome of the decisions is accumulated beside it, and a layered edge also keeps
// its v2c and decision for a VN_DEC lookup after CN_INV.
module kl_cnp_lane #(
    parameter integer MSG_W = 5,
    parameter integer GF_M_MAX = 4
) (
    input wire clk,
    // only the bound checker reads the reset, since the datapath has none
    input wire rst_n,

    // lane inputs
    input wire [ `KL_CH_W-1:0] in_msg,
    input wire [GF_M_MAX-1:0] in_dec,
    input wire                 in_msg_en,
    input wire                 in_dec_en,
    input wire [    MSG_W-1:0] in_v2c,
    input wire                 in_take_v2c,

    // arrival
    input wire                     first_pass,
    input wire                     y_en,
    input wire [  GF_M_MAX-1:0] mul_row,
    input wire                     t_en,
    input wire                     chain_en,
    input wire                     chain_start,
    input wire [2*(`KL_DEG_MAX-3)-1:0] t_store_clk,
    input wire [2*(`KL_DEG_MAX-2)-1:0] b_store_clk,

    // departure
    input wire                   read_en,
    input wire                   read_slot,
    input wire [  `KL_DEG_W-1:0] read_edge,
    input wire                   forward_en,
    input wire                   combine_en,
    input wire                   depart_first,
    input wire                   depart_last,
    input wire                   first_bypass,
    input wire                   out_en,
    input wire [GF_M_MAX-1:0] inv_row,

    // layered edges
    input wire [2*`KL_DEG_MAX-1:0] used_store_clk,
    input wire                     used_read_en,
    input wire                     used_read_slot,
    input wire [    `KL_DEG_W-1:0] used_read_edge,
    input wire                     late_en,
    input wire                     late_out,
    input wire [     GF_M_MAX-1:0] field_mask,

    // syndrome
    // column j the row label times x^j
    input  wire [GF_M_MAX*GF_M_MAX-1:0] syn_matrix,
    input  wire                   syn_en,
    input  wire                   syn_start,
    input  wire                   syn_report,
    output wire                   syn_nonzero,

    output wire [   MSG_W-1:0] out_msg,
    output wire [GF_M_MAX-1:0] out_dec,
    output wire                dec_changed,

    // table ports
    output wire [GF_M_MAX+MSG_W-1:0] mul_addr,
    input  wire [            MSG_W-1:0] mul_data,
    output wire [          6*MSG_W-1:0] conv_addr,
    input  wire [          3*MSG_W-1:0] conv_data,
    output wire [GF_M_MAX+MSG_W-1:0] inv_addr,
    input  wire [            MSG_W-1:0] inv_data,
    output wire [         `KL_CH_W-1:0] ch2msg_addr,
    input  wire [            MSG_W-1:0] ch2msg_data,
    output wire [          2*MSG_W-1:0] vdec_addr,
    input  wire [         GF_M_MAX-1:0] vdec_data
);

  `include "kl_gf.vh"

  localparam integer EDGE_SLOTS = `KL_DEG_MAX;
  localparam integer STORE_DEPTH = 2 * EDGE_SLOTS;

  reg [`KL_CH_W-1:0] in_msg_reg;
  reg [GF_M_MAX-1:0] in_dec_reg;
  reg [MSG_W-1:0] y_reg;
  reg [MSG_W-1:0] t_reg;
  reg [MSG_W-1:0] backward_reg;
  reg [MSG_W-1:0] read_t_reg;
  reg [MSG_W-1:0] read_b_reg;
  reg [MSG_W-1:0] forward_reg;
  reg [MSG_W-1:0] combine_reg;
  reg [MSG_W-1:0] out_reg;
  reg [GF_M_MAX-1:0] syn_reg;
  reg syn_nonzero_reg;
  reg [MSG_W-1:0] used_msg_reg;
  reg [GF_M_MAX-1:0] used_dec_reg;
  reg [MSG_W-1:0] late_msg_reg;
  reg [GF_M_MAX-1:0] new_dec_reg;
  reg [GF_M_MAX-1:0] old_dec_reg;

  wire [MSG_W-1:0] backward_data = conv_data[0*MSG_W+:MSG_W];
  wire [MSG_W-1:0] forward_data = conv_data[1*MSG_W+:MSG_W];
  wire [MSG_W-1:0] combine_data = conv_data[2*MSG_W+:MSG_W];

  // input registers, v2c in place of the message in a layered edge
  wire [`KL_CH_W-1:0] in_v2c_wide = {{(`KL_CH_W - MSG_W) {1'b0}}, in_v2c};

  always @(posedge clk) begin
    if (in_msg_en) in_msg_reg <= in_take_v2c ? in_v2c_wide : in_msg;
  end

  always @(posedge clk) begin
    if (in_dec_en) in_dec_reg <= in_dec;
  end

  // channel index to message
  wire [MSG_W-1:0] y_next = first_pass ? ch2msg_data : in_msg_reg[MSG_W-1:0];

  always @(posedge clk) begin
    if (y_en) y_reg <= y_next;
  end

  // label product
  always @(posedge clk) begin
    if (t_en) t_reg <= mul_data;
  end

  // Backward chain. The start select sits after the lookup, so the loop is one
  // CN_CONV read and a 2:1 mux.
  wire [MSG_W-1:0] backward_next = chain_start ? t_reg : backward_data;

  always @(posedge clk) begin
    if (chain_en) backward_reg <= backward_next;
  end

  // Per-edge stores, one gated clock per entry from kl_cnp. b_k goes to entry
  // k - 1 because b_0 is never used. Only the entries a departure reads are
  // built, t_2 to t_10 and b_2 to b_11 of each slot. Reads go through a 32-entry
  // view with zeros elsewhere, so an index past the end reads the same in
  // simulation and in every netlist.
  localparam integer T_PORTS = EDGE_SLOTS - 3;
  localparam integer B_PORTS = EDGE_SLOTS - 2;

  wire [MSG_W-1:0] t_view[0:31];
  wire [MSG_W-1:0] b_view[0:31];

  genvar entry;
  generate
    for (entry = 0; entry < 32; entry = entry + 1) begin : g_store
      localparam integer SLOT = entry / EDGE_SLOTS;
      localparam integer EDGE = entry % EDGE_SLOTS;

      if (entry < STORE_DEPTH && EDGE >= 2 && EDGE < EDGE_SLOTS - 1) begin : g_t_used
        reg [MSG_W-1:0] t_entry_reg;

        always @(posedge t_store_clk[SLOT*T_PORTS+EDGE-2]) begin
          t_entry_reg <= t_reg;
        end

        assign t_view[entry] = t_entry_reg;
      end else begin : g_t_pad
        assign t_view[entry] = {MSG_W{1'b0}};
      end

      if (entry < STORE_DEPTH && EDGE >= 1 && EDGE < EDGE_SLOTS - 1) begin : g_b_used
        reg [MSG_W-1:0] b_entry_reg;

        always @(posedge b_store_clk[SLOT*B_PORTS+EDGE-1]) begin
          b_entry_reg <= backward_next;
        end

        assign b_view[entry] = b_entry_reg;
      end else begin : g_b_pad
        assign b_view[entry] = {MSG_W{1'b0}};
      end
    end
  endgenerate

  // Departure reads for the next step, t_k and b_(k+1) of edge k = read_edge.
  // Step 0 reads for edge 1, whose t_1 is still in the product register.
  wire [4:0] read_base = read_slot ? EDGE_SLOTS[4:0] : 5'd0;
  wire [4:0] read_index = read_base + {1'b0, read_edge};

  always @(posedge clk) begin
    if (read_en) begin
      read_t_reg <= depart_first ? t_reg : t_view[read_index];
      read_b_reg <= b_view[read_index];
    end
  end

  // Forward chain, loop operand in the high address bits. Step 0 loads t_0
  // from CN_MUL, where edge 0 is in that cycle.
  always @(posedge clk) begin
    if (forward_en) forward_reg <= depart_first ? mul_data : forward_data;
  end

  // Combine. Step 0 passes b_1 on, from the backward lookup when edge 1 is in
  // the store stage, or from the chain register after a gap before edge 0.
  wire [MSG_W-1:0] first_combine = first_bypass ? backward_data : backward_reg;
  reg  [MSG_W-1:0] combine_next;

  always @(*) begin
    if (depart_first) combine_next = first_combine;
    else if (depart_last) combine_next = forward_reg;
    else combine_next = combine_data;
  end

  always @(posedge clk) begin
    if (combine_en) combine_reg <= combine_next;
  end

  // inverse label product
  always @(posedge clk) begin
    if (out_en) out_reg <= inv_data;
  end

  // Layered store of the message used and the decision read, written as the
  // edge leaves the input stage and read for the VN_DEC stage of its departure.
  wire [MSG_W-1:0] used_msg_view[0:31];
  wire [GF_M_MAX-1:0] used_dec_view[0:31];

  generate
    for (entry = 0; entry < 32; entry = entry + 1) begin : g_used
      if (entry < STORE_DEPTH) begin : g_entry
        reg [MSG_W-1:0] msg_entry_reg;
        reg [GF_M_MAX-1:0] dec_entry_reg;

        always @(posedge used_store_clk[entry]) begin
          msg_entry_reg <= y_next;
          dec_entry_reg <= in_dec_reg;
        end

        assign used_msg_view[entry] = msg_entry_reg;
        assign used_dec_view[entry] = dec_entry_reg;
      end else begin : g_pad
        assign used_msg_view[entry] = {MSG_W{1'b0}};
        assign used_dec_view[entry] = {GF_M_MAX{1'b0}};
      end
    end
  endgenerate

  wire [4:0] used_index = (used_read_slot ? EDGE_SLOTS[4:0] : 5'd0) + {1'b0, used_read_edge};

  always @(posedge clk) begin
    if (used_read_en) begin
      used_msg_reg <= used_msg_view[used_index];
      used_dec_reg <= used_dec_view[used_index];
    end
  end

  // new decision, with c2v held back to leave beside it
  always @(posedge clk) begin
    if (late_en) begin
      late_msg_reg <= out_reg;
      new_dec_reg  <= vdec_data;
      old_dec_reg  <= used_dec_reg;
    end
  end

  // syndrome
  wire [GF_M_MAX-1:0] syn_term = kl_gf_matrix_product(syn_matrix, in_dec_reg);
  wire [GF_M_MAX-1:0] syn_next = (syn_start ? {GF_M_MAX{1'b0}} : syn_reg) ^ syn_term;

  always @(posedge clk) begin
    if (syn_en) syn_reg <= syn_next;
  end

  always @(posedge clk) begin
    if (syn_report) syn_nonzero_reg <= |syn_next;
  end

  // table addresses, first argument in the high bits, label rows as label - 1
  assign ch2msg_addr = in_msg_reg;
  assign mul_addr = {mul_row, y_reg};
  assign conv_addr = {forward_reg, read_b_reg, forward_reg, read_t_reg, t_reg, backward_reg};
  assign inv_addr = {inv_row, combine_reg};
  assign vdec_addr = {used_msg_reg, out_reg};

  assign out_msg = late_out ? late_msg_reg : out_reg;
  assign out_dec = new_dec_reg;
  assign dec_changed = |((new_dec_reg ^ old_dec_reg) & field_mask);
  assign syn_nonzero = syn_nonzero_reg;

endmodule
