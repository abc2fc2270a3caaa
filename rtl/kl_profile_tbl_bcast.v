`include "kl_defs.vh"

// Table store broadcast reader
//
// After start it reads consecutive store words from base_addr, one a cycle,
// numbered first_index to last_index, and presents them from an output
// register with their number, then pulses done. The store read is registered,
// so a word leaves two cycles after its address. Cancel drops everything in
// flight and sends no done.
module kl_profile_tbl_bcast #(
    parameter integer AW = 11,
    parameter integer IDX_W = 9,
    parameter integer DW = 256
) (
    input wire clk,
    input wire rst_n,

    input  wire             start,
    input  wire [   AW-1:0] base_addr,
    input  wire [IDX_W-1:0] first_index,
    input  wire [IDX_W-1:0] last_index,
    input  wire             cancel,
    output wire             active,

    output wire          rd_en,
    output wire [AW-1:0] rd_addr,
    input  wire [DW-1:0] rd_data,

    output wire             word_valid,
    output wire [IDX_W-1:0] word_index,
    output wire [   DW-1:0] word_data,
    output wire             done
);

  reg active_reg;
  reg issue_reg;
  reg [AW-1:0] addr_reg;
  reg [IDX_W-1:0] issue_index_reg;
  reg [IDX_W-1:0] last_index_reg;

  reg read_valid_reg;
  reg read_last_reg;
  reg [IDX_W-1:0] read_index_reg;

  reg out_valid_reg;
  reg out_last_reg;
  reg [IDX_W-1:0] out_index_reg;
  reg [DW-1:0] out_data_reg;
  reg done_reg;

  wire issue_last = (issue_index_reg == last_index_reg);

  // address issue
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      issue_reg  <= 1'b0;
    end else if (cancel) begin
      active_reg <= 1'b0;
      issue_reg  <= 1'b0;
    end else if (start) begin
      active_reg <= 1'b1;
      issue_reg  <= 1'b1;
    end else begin
      if (issue_reg && issue_last) issue_reg <= 1'b0;
      if (done_reg) active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      addr_reg <= base_addr;
      issue_index_reg <= first_index;
      last_index_reg <= last_index;
    end else if (issue_reg) begin
      addr_reg <= addr_reg + 1'b1;
      issue_index_reg <= issue_index_reg + 1'b1;
    end
  end

  // read data stage and output register
  always @(posedge clk) begin
    if (!rst_n || cancel) begin
      read_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      read_valid_reg <= issue_reg;
      out_valid_reg <= read_valid_reg;
      done_reg <= out_valid_reg && out_last_reg;
    end
  end

  always @(posedge clk) begin
    if (issue_reg) begin
      read_index_reg <= issue_index_reg;
      read_last_reg  <= issue_last;
    end
  end

  always @(posedge clk) begin
    if (read_valid_reg) begin
      out_index_reg <= read_index_reg;
      out_last_reg  <= read_last_reg;
      out_data_reg  <= rd_data;
    end
  end

  assign active = active_reg;
  assign rd_en = issue_reg;
  assign rd_addr = addr_reg;
  assign word_valid = out_valid_reg;
  assign word_index = out_index_reg;
  assign word_data = out_data_reg;
  assign done = done_reg;

endmodule
