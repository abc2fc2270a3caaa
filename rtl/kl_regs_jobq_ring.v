`include "kl_defs.vh"

// Registers and fetch eligibility of one descriptor ring. The completion ring
// room test runs over two register stages, so fetch_ok lags the indices by two
// cycles and the fetch sequencer waits that long after each descriptor.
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

  localparam integer BASE_W = `KL_ADDR_W - 4;
  localparam integer IDX_W = `KL_LEN_W;
  localparam [IDX_W-1:0] SIZE_MIN = 2;
  localparam [IDX_W-1:0] SIZE_MAX = 4096;

  // register words
  localparam [3:0] W_RING_CTRL = 4'h0;
  localparam [3:0] W_RING_STATUS = 4'h1;
  localparam [3:0] W_DESC_BASE = 4'h2;
  localparam [3:0] W_DESC_SIZE = 4'h3;
  localparam [3:0] W_DESC_PROD = 4'h4;
  localparam [3:0] W_DESC_CONS = 4'h5;
  localparam [3:0] W_CPL_BASE = 4'h6;
  localparam [3:0] W_CPL_SIZE = 4'h7;
  localparam [3:0] W_CPL_PROD = 4'h8;
  localparam [3:0] W_CPL_CONS = 4'h9;
  localparam [3:0] W_DROP_COUNT = 4'hA;
  localparam [3:0] W_DROP_COOKIE = 4'hB;

  reg                    enable_reg;
  reg                    aborting_reg;
  reg                    halted_reg;
  reg [`KL_STATUS_W-1:0] cause_reg;
  reg [      BASE_W-1:0] desc_base_reg;
  reg [       IDX_W-1:0] desc_size_reg;
  reg [       IDX_W-1:0] desc_prod_reg;
  reg [       IDX_W-1:0] desc_cons_reg;
  reg [      BASE_W-1:0] cpl_base_reg;
  reg [       IDX_W-1:0] cpl_size_reg;
  reg [       IDX_W-1:0] cpl_prod_reg;
  reg [       IDX_W-1:0] cpl_cons_reg;
  reg [       IDX_W-1:0] drop_count_reg;
  reg [ `KL_AXIL_DW-1:0] drop_cookie_reg;

  // byte-strobe merges of a 16-bit index and of a base address
  function [IDX_W-1:0] merge_index;
    input [IDX_W-1:0] old_value;
    input [IDX_W-1:0] new_value;
    input [1:0] strobe;
    begin
      merge_index[7:0]  = strobe[0] ? new_value[7:0] : old_value[7:0];
      merge_index[15:8] = strobe[1] ? new_value[15:8] : old_value[15:8];
    end
  endfunction

  function [BASE_W-1:0] merge_base;
    input [BASE_W-1:0] old_value;
    input [BASE_W-1:0] new_value;
    input [`KL_AXIL_DW/8-1:0] strobe;
    begin
      merge_base[3:0]   = strobe[0] ? new_value[3:0] : old_value[3:0];
      merge_base[11:4]  = strobe[1] ? new_value[11:4] : old_value[11:4];
      merge_base[19:12] = strobe[2] ? new_value[19:12] : old_value[19:12];
      merge_base[27:20] = strobe[3] ? new_value[27:20] : old_value[27:20];
    end
  endfunction

  wire [BASE_W-1:0] write_line = write_data[`KL_AXIL_DW-1:4];
  wire [IDX_W-1:0] write_index = write_data[IDX_W-1:0];

  // set-up registers change only while the ring is off and empty
  wire settled = !enable_reg && (jobs == 3'd0) && !fetching;
  wire ctrl_write = write && (write_word == W_RING_CTRL) && write_strb[0];
  assign abort_start = ctrl_write && write_data[1];
  wire enable_write = ctrl_write && !write_data[1];
  wire enable_rise = enable_write && write_data[0] && !enable_reg;

  reg  desc_size_ok_reg;
  reg  cpl_size_ok_reg;
  always @(posedge clk) begin
    desc_size_ok_reg <= (desc_size_reg >= SIZE_MIN) && (desc_size_reg <= SIZE_MAX);
    cpl_size_ok_reg  <= (cpl_size_reg >= SIZE_MIN) && (cpl_size_reg <= SIZE_MAX);
  end

  wire size_halt = enable_rise && !(desc_size_ok_reg && cpl_size_ok_reg);
  wire abort_end = aborting_reg && (jobs == 3'd0) && !fetching;
  assign halt_event = halt_set || size_halt;

  // control and status
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= 1'b0;
      aborting_reg   <= 1'b0;
      halted_reg     <= 1'b0;
      cause_reg      <= `KL_ST_OK;
      drop_count_reg <= {IDX_W{1'b0}};
    end else begin
      if (enable_rise) begin
        halted_reg     <= 1'b0;
        cause_reg      <= `KL_ST_OK;
        drop_count_reg <= {IDX_W{1'b0}};
      end
      if (enable_write) enable_reg <= write_data[0];

      if (abort_start) begin
        aborting_reg <= 1'b1;
        enable_reg   <= 1'b0;
      end else if (abort_end) begin
        aborting_reg <= 1'b0;
        enable_reg   <= 1'b0;
      end

      if (size_halt) begin
        halted_reg <= 1'b1;
        cause_reg  <= `KL_ST_DESC_INVALID;
        enable_reg <= 1'b0;
      end
      if (halt_set) begin
        halted_reg <= 1'b1;
        enable_reg <= 1'b0;
        if (!halted_reg) cause_reg <= halt_cause;
      end

      if (drop) drop_count_reg <= drop_count_reg + 1'b1;
    end
  end

  // Software set-up and the first dropped cookie change rarely, so they sit
  // on gated clocks. Each gate is also open in reset to load the reset value.
  wire first_drop = drop && (drop_count_reg == {IDX_W{1'b0}});
  wire setup_write = write && settled;
  wire desc_base_write = setup_write && (write_word == W_DESC_BASE);
  wire desc_size_write = setup_write && (write_word == W_DESC_SIZE);
  wire cpl_base_write = setup_write && (write_word == W_CPL_BASE);
  wire cpl_size_write = setup_write && (write_word == W_CPL_SIZE);
  wire drop_cookie_clk;
  wire desc_base_clk;
  wire desc_size_clk;
  wire cpl_base_clk;
  wire cpl_size_clk;

  kl_clock_gate u_drop_cookie_gate (
      .clk    (clk),
      .en     (!rst_n || enable_rise || first_drop),
      .test_en(test_en),
      .gclk   (drop_cookie_clk)
  );

  kl_clock_gate u_desc_base_gate (
      .clk    (clk),
      .en     (!rst_n || desc_base_write),
      .test_en(test_en),
      .gclk   (desc_base_clk)
  );

  kl_clock_gate u_desc_size_gate (
      .clk    (clk),
      .en     (!rst_n || desc_size_write),
      .test_en(test_en),
      .gclk   (desc_size_clk)
  );

  kl_clock_gate u_cpl_base_gate (
      .clk    (clk),
      .en     (!rst_n || cpl_base_write),
      .test_en(test_en),
      .gclk   (cpl_base_clk)
  );

  kl_clock_gate u_cpl_size_gate (
      .clk    (clk),
      .en     (!rst_n || cpl_size_write),
      .test_en(test_en),
      .gclk   (cpl_size_clk)
  );

  always @(posedge drop_cookie_clk) begin
    if (!rst_n) drop_cookie_reg <= {`KL_AXIL_DW{1'b0}};
    else if (first_drop) drop_cookie_reg <= drop_cookie;
    else drop_cookie_reg <= {`KL_AXIL_DW{1'b0}};
  end

  always @(posedge desc_base_clk) begin
    if (!rst_n) desc_base_reg <= {BASE_W{1'b0}};
    else desc_base_reg <= merge_base(desc_base_reg, write_line, write_strb);
  end

  always @(posedge desc_size_clk) begin
    if (!rst_n) desc_size_reg <= {IDX_W{1'b0}};
    else desc_size_reg <= merge_index(desc_size_reg, write_index, write_strb[1:0]);
  end

  always @(posedge cpl_base_clk) begin
    if (!rst_n) cpl_base_reg <= {BASE_W{1'b0}};
    else cpl_base_reg <= merge_base(cpl_base_reg, write_line, write_strb);
  end

  always @(posedge cpl_size_clk) begin
    if (!rst_n) cpl_size_reg <= {IDX_W{1'b0}};
    else cpl_size_reg <= merge_index(cpl_size_reg, write_index, write_strb[1:0]);
  end

  // index registers
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_prod_reg <= {IDX_W{1'b0}};
      desc_cons_reg <= {IDX_W{1'b0}};
      cpl_prod_reg  <= {IDX_W{1'b0}};
      cpl_cons_reg  <= {IDX_W{1'b0}};
    end else begin
      if (setup_write && (write_word == W_DESC_CONS))
        desc_cons_reg <= merge_index(desc_cons_reg, write_index, write_strb[1:0]);
      if (setup_write && (write_word == W_CPL_PROD))
        cpl_prod_reg <= merge_index(cpl_prod_reg, write_index, write_strb[1:0]);
      if (write && (write_word == W_DESC_PROD))
        desc_prod_reg <= merge_index(desc_prod_reg, write_index, write_strb[1:0]);
      if (write && (write_word == W_CPL_CONS))
        cpl_cons_reg <= merge_index(cpl_cons_reg, write_index, write_strb[1:0]);

      if (desc_accept) begin
        desc_cons_reg <= (desc_cons_reg + 1'b1 == desc_size_reg) ? {IDX_W{1'b0}} :
            desc_cons_reg + 1'b1;
      end
      if (cpl_written) begin
        cpl_prod_reg <= (cpl_prod_reg + 1'b1 == cpl_size_reg) ? {IDX_W{1'b0}} : cpl_prod_reg + 1'b1;
      end
    end
  end

  // completion room, first stage: records in use and jobs in flight
  reg              nonempty_reg;
  reg  [IDX_W-1:0] cpl_used_reg;
  reg  [IDX_W-1:0] cpl_limit_reg;
  reg  [      2:0] jobs_reg;
  reg              fetch_ok_reg;

  wire [IDX_W-1:0] cpl_diff = cpl_prod_reg - cpl_cons_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      nonempty_reg <= 1'b0;
      fetch_ok_reg <= 1'b0;
    end else begin
      nonempty_reg <= (desc_prod_reg != desc_cons_reg);
      fetch_ok_reg <= nonempty_reg && ({{(IDX_W - 3) {1'b0}}, jobs_reg} + cpl_used_reg < cpl_limit_reg);
    end
  end

  always @(posedge clk) begin
    cpl_used_reg  <= (cpl_prod_reg >= cpl_cons_reg) ? cpl_diff : cpl_diff + cpl_size_reg;
    cpl_limit_reg <= cpl_size_reg - 1'b1;
    jobs_reg      <= jobs;
  end

  // descriptor and record addresses
  reg [BASE_W-1:0] desc_line_reg;
  reg [BASE_W-1:0] cpl_line_reg;
  always @(posedge clk) begin
    desc_line_reg <= desc_base_reg + {{(BASE_W - IDX_W - 1) {1'b0}}, desc_cons_reg, 1'b0};
    cpl_line_reg  <= cpl_base_reg + {{(BASE_W - IDX_W) {1'b0}}, cpl_prod_reg};
  end

  // read mux
  always @(*) begin
    case (read_word)
      W_RING_CTRL: read_data = {30'd0, aborting_reg, enable_reg};
      W_RING_STATUS: read_data = {8'd0, 5'd0, jobs, cause_reg, 6'd0, aborting_reg, halted_reg};
      W_DESC_BASE: read_data = {desc_base_reg, 4'd0};
      W_DESC_SIZE: read_data = {16'd0, desc_size_reg};
      W_DESC_PROD: read_data = {16'd0, desc_prod_reg};
      W_DESC_CONS: read_data = {16'd0, desc_cons_reg};
      W_CPL_BASE: read_data = {cpl_base_reg, 4'd0};
      W_CPL_SIZE: read_data = {16'd0, cpl_size_reg};
      W_CPL_PROD: read_data = {16'd0, cpl_prod_reg};
      W_CPL_CONS: read_data = {16'd0, cpl_cons_reg};
      W_DROP_COUNT: read_data = {16'd0, drop_count_reg};
      W_DROP_COOKIE: read_data = drop_cookie_reg;
      default: read_data = {`KL_AXIL_DW{1'b0}};
    endcase
  end

  assign enable     = enable_reg;
  assign aborting   = aborting_reg;
  assign halted     = halted_reg;
  assign fetch_ok   = fetch_ok_reg;
  assign desc_addr  = {desc_line_reg, 4'd0};
  assign cpl_addr   = {cpl_line_reg, 4'd0};
  assign desc_index = desc_cons_reg;

endmodule
