// Assertions for the RAM wrappers kl_ram_1p, kl_ram_1r1w and kl_ram_dp

module kl_ram_chk #(
    parameter string  WRAPPER = "kl_ram_1p",
    parameter integer WIDTH   = 8,
    parameter integer PORTS   = 1
) (
    input                     clk,
    input [      PORTS - 1:0] read,
    input [PORTS*WIDTH - 1:0] read_data
);

  // Read data holds between reads, however the storage is clocked. The check
  // starts from a sampled cycle, so $past never sees a value from before the
  // first clock.
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    a_read_data_hold :
    assert property (@(posedge clk) !read[port] |=> $stable(read_data[port*WIDTH+:WIDTH]))
    else $error("%s: read data of port %0d changed without a read", WRAPPER, port);
  end

endmodule

bind kl_ram_1p kl_ram_chk #(
    .WRAPPER("kl_ram_1p"),
    .WIDTH  (WIDTH)
) u_kl_ram_chk (
    .clk      (clk),
    .read     (en && !we),
    .read_data(rdata)
);

bind kl_ram_1r1w kl_ram_chk #(
    .WRAPPER("kl_ram_1r1w"),
    .WIDTH  (WIDTH)
) u_kl_ram_chk (
    .clk      (clk),
    .read     (rd_en),
    .read_data(rd_data)
);

bind kl_ram_dp kl_ram_chk #(
    .WRAPPER("kl_ram_dp"),
    .WIDTH  (WIDTH),
    .PORTS  (2)
) u_kl_ram_chk (
    .clk      (clk),
    .read     ({b_en && !b_we, a_en && !a_we}),
    .read_data({b_rdata, a_rdata})
);
