`include "kl_defs.vh"

// Completion records. Each ring's oldest job is written once it is done, one
// record at a time, picked round robin over the rings. A record of an
// aborted job says ABORTED, and the records of a ring halted by a failed
// record write are dropped and counted.
module kl_regs_jobq_record (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // record write client
    output wire                  m_cpl_wreq_valid,
    input  wire                  m_cpl_wreq_ready,
    output wire [`KL_ADDR_W-1:0] m_cpl_wreq_addr,
    output wire [ `KL_LEN_W-1:0] m_cpl_wreq_beats,
    output wire                  m_cpl_wdata_valid,
    input  wire                  m_cpl_wdata_ready,
    output wire [`KL_AXI_DW-1:0] m_cpl_wdata,
    output wire [`KL_AXI_SW-1:0] m_cpl_wstrb,
    input  wire                  m_cpl_wdone_valid,
    input  wire                  m_cpl_wdone_err,

    // entries
    input wire [             `KL_JOBS_MAX-1:0] busy,
    input wire [             `KL_JOBS_MAX-1:0] in_done,
    input wire [`KL_JOBS_MAX*`KL_JOBS_MAX-1:0] e_older,
    input wire [  `KL_JOBS_MAX*`KL_RING_W-1:0] e_ring,
    input wire [             `KL_JOBS_MAX-1:0] e_aborted,
    input wire [             `KL_JOBS_MAX-1:0] e_drop,
    input wire [          `KL_JOBS_MAX*32-1:0] e_cookie,
    input wire [`KL_JOBS_MAX*`KL_OPCODE_W-1:0] e_opcode,
    input wire [   `KL_JOBS_MAX*`KL_LEN_W-1:0] e_index,
    input wire [`KL_JOBS_MAX*`KL_STATUS_W-1:0] e_status,
    input wire [  `KL_JOBS_MAX*`KL_ITER_W-1:0] e_iterations,
    input wire [`KL_JOBS_MAX*`KL_WEIGHT_W-1:0] e_weight,
    input wire [   `KL_JOBS_MAX*`KL_CRC_W-1:0] e_crc,
    input wire [             `KL_JOBS_MAX-1:0] e_crc_checked,
    input wire [             `KL_JOBS_MAX-1:0] e_crc_ok,

    // rings
    input  wire [`KL_RINGS*`KL_ADDR_W-1:0] ring_cpl_addr,
    output wire [         `KL_RINGS*3-1:0] ring_jobs,
    output reg  [           `KL_RINGS-1:0] ring_cpl_written,
    output reg  [           `KL_RINGS-1:0] ring_drop,
    output wire [                    31:0] drop_cookie,
    output wire                            write_fail,
    output wire [          `KL_RING_W-1:0] fail_ring,

    // the record being written
    output wire                 record_held,
    output wire                 record_free,
    output wire [`KL_TAG_W-1:0] record_tag
);

  localparam integer JOBS = `KL_JOBS_MAX;
  localparam integer RINGS = `KL_RINGS;
  localparam integer AW = `KL_ADDR_W;

  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_BUILD = 3'd1;
  localparam [2:0] C_SEND = 3'd2;
  localparam [2:0] C_WAIT = 3'd3;
  localparam [2:0] C_DROP = 3'd4;

  genvar g;
  integer i;

  function [JOBS-1:0] oldest;
    input [JOBS-1:0] members;
    input [JOBS*JOBS-1:0] older;
    integer entry;
    begin
      oldest = {JOBS{1'b0}};
      for (entry = 0; entry < JOBS; entry = entry + 1) begin
        oldest[entry] = members[entry] && ((older[entry*JOBS+:JOBS] & members) == {JOBS{1'b0}});
      end
    end
  endfunction

  function [`KL_TAG_W-1:0] index_of;
    input [JOBS-1:0] one_hot;
    integer entry;
    begin
      index_of = {`KL_TAG_W{1'b0}};
      for (entry = 0; entry < JOBS; entry = entry + 1) begin
        if (one_hot[entry]) index_of = entry[`KL_TAG_W-1:0];
      end
    end
  endfunction

  // jobs in flight per ring, and the oldest of each ring
  wire [    RINGS-1:0] ring_head_done;
  wire [`KL_TAG_W-1:0] ring_head_tag  [0:RINGS-1];
  generate
    for (g = 0; g < RINGS; g = g + 1) begin : g_ring_jobs
      localparam [`KL_RING_W-1:0] RING = g;
      reg [JOBS-1:0] members;
      always @(*) begin
        for (i = 0; i < JOBS; i = i + 1) begin
          members[i] = busy[i] && (e_ring[i*`KL_RING_W+:`KL_RING_W] == RING);
        end
      end
      wire [JOBS-1:0] head = oldest(members, e_older);
      kl_popcount #(
          .N(JOBS)
      ) u_count (
          .in   (members),
          .count(ring_jobs[g*3+:3])
      );
      assign ring_head_done[g] = ((head & in_done) != {JOBS{1'b0}});
      assign ring_head_tag[g]  = index_of(head);
    end
  endgenerate

  reg  [           2:0] cpl_state_reg;
  reg  [`KL_RING_W-1:0] cpl_ring_reg;
  reg  [ `KL_TAG_W-1:0] cpl_tag_reg;
  reg                   cpl_wreq_valid_reg;
  reg                   cpl_wdata_valid_reg;
  reg  [        AW-1:0] cpl_addr_reg;
  reg  [`KL_AXI_DW-1:0] cpl_record_reg;

  // round robin over rings with a record ready
  wire [     RINGS-1:0] cpl_grant;
  wire [`KL_RING_W-1:0] cpl_pick;
  wire                  cpl_start = (cpl_state_reg == C_IDLE) && (ring_head_done != {RINGS{1'b0}});

  kl_rr_arb #(
      .N      (RINGS),
      .INDEX_W(`KL_RING_W)
  ) u_cpl_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ring_head_done),
      .advance    (cpl_start),
      .grant      (cpl_grant),
      .grant_index(cpl_pick)
  );

  wire cpl_sent_req = cpl_wreq_valid_reg && m_cpl_wreq_ready;
  wire cpl_sent_data = cpl_wdata_valid_reg && m_cpl_wdata_ready;
  wire cpl_wdone = (cpl_state_reg == C_WAIT) && m_cpl_wdone_valid;
  wire cpl_ok = cpl_wdone && !m_cpl_wdone_err;
  wire cpl_fail = cpl_wdone && m_cpl_wdone_err;
  wire cpl_dropped = (cpl_state_reg == C_DROP);
  wire cpl_free = cpl_ok || cpl_fail || cpl_dropped;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_state_reg       <= C_IDLE;
      cpl_wreq_valid_reg  <= 1'b0;
      cpl_wdata_valid_reg <= 1'b0;
    end else begin
      case (cpl_state_reg)
        C_IDLE: begin
          if (cpl_start) cpl_state_reg <= C_BUILD;
        end
        C_BUILD: begin
          if (e_drop[cpl_tag_reg]) begin
            cpl_state_reg <= C_DROP;
          end else begin
            cpl_state_reg       <= C_SEND;
            cpl_wreq_valid_reg  <= 1'b1;
            cpl_wdata_valid_reg <= 1'b1;
          end
        end
        C_SEND: begin
          if (cpl_sent_req) cpl_wreq_valid_reg <= 1'b0;
          if (cpl_sent_data) cpl_wdata_valid_reg <= 1'b0;
          if ((cpl_sent_req || !cpl_wreq_valid_reg) && (cpl_sent_data || !cpl_wdata_valid_reg))
            cpl_state_reg <= C_WAIT;
        end
        C_WAIT: begin
          if (m_cpl_wdone_valid) cpl_state_reg <= C_IDLE;
        end
        default: cpl_state_reg <= C_IDLE;
      endcase
    end
  end

  // record fields, the decode results only where they apply
  wire [`KL_STATUS_W-1:0] r_status = e_aborted[cpl_tag_reg] ? `KL_ST_ABORTED :
      e_status[cpl_tag_reg*`KL_STATUS_W+:`KL_STATUS_W];
  wire r_results = !e_aborted[cpl_tag_reg] &&
      (e_opcode[cpl_tag_reg*`KL_OPCODE_W+:`KL_OPCODE_W] == `KL_OP_DECODE);
  wire [`KL_ITER_W-1:0] r_iterations = r_results ?
      e_iterations[cpl_tag_reg*`KL_ITER_W+:`KL_ITER_W] : {`KL_ITER_W{1'b0}};
  wire [`KL_WEIGHT_W-1:0] r_weight = r_results ?
      e_weight[cpl_tag_reg*`KL_WEIGHT_W+:`KL_WEIGHT_W] : {`KL_WEIGHT_W{1'b0}};
  wire [`KL_CRC_W-1:0] r_crc = r_results ? e_crc[cpl_tag_reg*`KL_CRC_W+:`KL_CRC_W] :
      {`KL_CRC_W{1'b0}};
  wire r_crc_checked = r_results && e_crc_checked[cpl_tag_reg];
  wire r_crc_ok = r_results && e_crc_ok[cpl_tag_reg];

  always @(posedge clk) begin
    if (cpl_start) begin
      cpl_ring_reg <= cpl_pick;
      cpl_tag_reg  <= ring_head_tag[cpl_pick];
    end
  end

  wire record_clk;
  kl_clock_gate u_record_gate (
      .clk    (clk),
      .en     (cpl_state_reg == C_BUILD),
      .test_en(test_en),
      .gclk   (record_clk)
  );

  always @(posedge record_clk) begin
    cpl_addr_reg <= ring_cpl_addr[cpl_ring_reg*AW+:AW];
    cpl_record_reg <= {
      6'd0,
      r_crc_ok,
      r_crc_checked,
      r_crc,
      e_index[cpl_tag_reg*`KL_LEN_W+:`KL_LEN_W],
      r_weight,
      8'd0,
      e_opcode[cpl_tag_reg*`KL_OPCODE_W+:`KL_OPCODE_W],
      {(8 - `KL_ITER_W) {1'b0}},
      r_iterations,
      r_status,
      e_cookie[cpl_tag_reg*32+:32]
    };
  end

  assign m_cpl_wreq_valid  = cpl_wreq_valid_reg;
  assign m_cpl_wreq_addr   = cpl_addr_reg;
  assign m_cpl_wreq_beats  = {{(`KL_LEN_W - 1) {1'b0}}, 1'b1};
  assign m_cpl_wdata_valid = cpl_wdata_valid_reg;
  assign m_cpl_wdata       = cpl_record_reg;
  assign m_cpl_wstrb       = {`KL_AXI_SW{1'b1}};

  // ring events
  always @(*) begin
    ring_cpl_written = {RINGS{1'b0}};
    ring_drop        = {RINGS{1'b0}};
    if (cpl_ok) ring_cpl_written[cpl_ring_reg] = 1'b1;
    if (cpl_fail || cpl_dropped) ring_drop[cpl_ring_reg] = 1'b1;
  end

  assign drop_cookie = e_cookie[cpl_tag_reg*32+:32];
  assign write_fail  = cpl_fail;
  assign fail_ring   = cpl_ring_reg;
  assign record_held = (cpl_state_reg != C_IDLE);
  assign record_free = cpl_free;
  assign record_tag  = cpl_tag_reg;

endmodule
