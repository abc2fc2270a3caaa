`include "kl_defs.vh"

// Descriptor fetch and acceptance. The lowest ring that may fetch gets a
// two-beat read, and once both beats are in the job is accepted into a free
// entry with the state it starts in. A LOAD_PROFILE whose slot is still busy
// is dropped without advancing the ring, which then waits for the slot,
// unless the ring is aborting.
module kl_regs_jobq_fetch (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // descriptor read client
    output wire                  m_desc_rreq_valid,
    input  wire                  m_desc_rreq_ready,
    output wire [`KL_ADDR_W-1:0] m_desc_rreq_addr,
    output wire [ `KL_LEN_W-1:0] m_desc_rreq_beats,
    input  wire                  m_desc_rdata_valid,
    output wire                  m_desc_rdata_ready,
    input  wire [`KL_AXI_DW-1:0] m_desc_rdata,
    input  wire                  m_desc_rdata_last,
    input  wire                  m_desc_rdata_err,

    // rings
    input wire                            halt,
    input wire [           `KL_RINGS-1:0] ring_enable,
    input wire [           `KL_RINGS-1:0] ring_halted,
    input wire [           `KL_RINGS-1:0] ring_aborting,
    input wire [           `KL_RINGS-1:0] ring_fetch_ok,
    input wire [`KL_RINGS*`KL_ADDR_W-1:0] ring_desc_addr,
    input wire [ `KL_RINGS*`KL_LEN_W-1:0] ring_desc_index,
    input wire [         `KL_RINGS*3-1:0] ring_jobs,
    input wire                            write_fail,
    input wire [          `KL_RING_W-1:0] fail_ring,

    // entries and slots
    input wire [`KL_JOBS_MAX-1:0] busy,
    input wire [   `KL_SLOTS-1:0] load_pending,
    input wire [   `KL_SLOTS-1:0] held_job,

    // acceptance
    output wire                    accept,
    output reg  [`KL_JOBS_MAX-1:0] free_pick,
    output reg                     accept_held,
    output reg                     accept_check,
    output reg                     accept_ready,
    output wire                    accept_aborting,
    output wire                    accept_drop,
    output reg  [             1:0] accept_unit,
    output reg  [`KL_STATUS_W-1:0] accept_status,
    output wire [  `KL_RING_W-1:0] fetch_ring,
    output wire [   `KL_LEN_W-1:0] fetch_index,
    output wire                    fetch_err,
    output reg  [   `KL_RINGS-1:0] ring_fetching,
    output wire                    fetch_active,

    // descriptor fields, opcode and cookie 0 after a fetch error
    output wire [`KL_OPCODE_W-1:0] d_opcode,
    output wire [  `KL_SLOT_W-1:0] d_slot,
    output wire                    d_harq_in,
    output wire                    d_harq_out,
    output wire [  `KL_ITER_W-1:0] d_max_iter,
    output wire [            31:0] d_cookie,
    output wire [   `KL_LEN_W-1:0] d_e,
    output wire [   `KL_LEN_W-1:0] d_k0,
    output wire [   `KL_LEN_W-1:0] d_s,
    output wire [   `KL_LEN_W-1:0] d_p,
    output wire [  `KL_ADDR_W-1:0] d_src,
    output wire [  `KL_ADDR_W-1:0] d_dst,
    output wire [  `KL_ADDR_W-1:0] d_harq
);

  localparam integer JOBS = `KL_JOBS_MAX;
  localparam integer RINGS = `KL_RINGS;
  localparam integer LW = `KL_LEN_W;
  localparam integer AW = `KL_ADDR_W;

  localparam [1:0] U_NONE = 2'd0;
  localparam [1:0] U_LOAD = 2'd1;
  localparam [1:0] U_ENC = 2'd2;
  localparam [1:0] U_DEC = 2'd3;

  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_REQ = 3'd1;
  localparam [2:0] F_DATA = 3'd2;
  localparam [2:0] F_ACCEPT = 3'd3;
  localparam [2:0] F_SETTLE = 3'd4;
  localparam [1:0] SETTLE_CYCLES = 2'd3;
  localparam [`KL_LEN_W-1:0] DESC_BEATS = 2;

  integer i;

  reg [2:0] fetch_state_reg;
  reg [`KL_RING_W-1:0] fetch_ring_reg;
  reg [1:0] settle_reg;
  reg rreq_valid_reg;
  reg [AW-1:0] rreq_addr_reg;
  reg [LW-1:0] fetch_index_reg;
  reg beat_reg;
  reg fetch_err_reg;
  reg [RINGS-1:0] blocked_reg;
  reg [`KL_SLOT_W-1:0] blocked_slot_reg[0:RINGS-1];

  wire [2:0] active_jobs;
  kl_popcount #(
      .N(JOBS)
  ) u_active_count (
      .in   (busy),
      .count(active_jobs)
  );

  // a ring whose head is a LOAD_PROFILE that cannot be accepted yet waits
  wire fetch_busy = (fetch_state_reg == F_REQ) || (fetch_state_reg == F_DATA) ||
      (fetch_state_reg == F_ACCEPT);
  reg [RINGS-1:0] ring_blocked;
  reg [RINGS-1:0] ring_room;
  always @(*) begin
    for (i = 0; i < RINGS; i = i + 1) begin
      ring_blocked[i] = blocked_reg[i] &&
          (load_pending[blocked_slot_reg[i]] || held_job[blocked_slot_reg[i]]);
      ring_room[i] = (ring_jobs[i*3+:3] < JOBS[2:0]);
    end
    ring_fetching = {RINGS{1'b0}};
    ring_fetching[fetch_ring_reg] = fetch_busy;
  end

  wire [RINGS-1:0] ring_can_fetch = ring_enable & ~ring_halted & ~ring_aborting &
      ring_fetch_ok & ~ring_blocked & ring_room & {RINGS{!halt && (active_jobs < JOBS[2:0])}};

  // strict priority, ring 0 first
  reg [`KL_RING_W-1:0] fetch_pick;
  always @(*) begin
    fetch_pick = {`KL_RING_W{1'b0}};
    for (i = RINGS - 1; i >= 0; i = i - 1) begin
      if (ring_can_fetch[i]) fetch_pick = i[`KL_RING_W-1:0];
    end
  end

  wire fetch_start = (fetch_state_reg == F_IDLE) && (ring_can_fetch != {RINGS{1'b0}});
  wire desc_beat = m_desc_rdata_valid && m_desc_rdata_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_state_reg <= F_IDLE;
      rreq_valid_reg  <= 1'b0;
      settle_reg      <= 2'd0;
    end else begin
      case (fetch_state_reg)
        F_IDLE: begin
          if (fetch_start) begin
            fetch_state_reg <= F_REQ;
            rreq_valid_reg  <= 1'b1;
          end
        end
        F_REQ: begin
          if (m_desc_rreq_ready) begin
            fetch_state_reg <= F_DATA;
            rreq_valid_reg  <= 1'b0;
          end
        end
        F_DATA: begin
          if (desc_beat && m_desc_rdata_last) fetch_state_reg <= F_ACCEPT;
        end
        F_ACCEPT: begin
          fetch_state_reg <= F_SETTLE;
          settle_reg      <= SETTLE_CYCLES;
        end
        default: begin
          settle_reg <= settle_reg - 2'd1;
          if (settle_reg == 2'd1) fetch_state_reg <= F_IDLE;
        end
      endcase
    end
  end

  // Banks written once per descriptor sit on gated clocks, each gate opened
  // by exactly the write enable of its bank.
  wire request_clk;
  kl_clock_gate u_request_gate (
      .clk    (clk),
      .en     (fetch_start),
      .test_en(test_en),
      .gclk   (request_clk)
  );

  always @(posedge request_clk) begin
    fetch_ring_reg  <= fetch_pick;
    rreq_addr_reg   <= ring_desc_addr[fetch_pick*AW+:AW];
    fetch_index_reg <= ring_desc_index[fetch_pick*LW+:LW];
  end

  always @(posedge clk) begin
    if (!rst_n || fetch_start) begin
      beat_reg      <= 1'b0;
      fetch_err_reg <= 1'b0;
    end else if (desc_beat) begin
      beat_reg      <= 1'b1;
      fetch_err_reg <= fetch_err_reg || m_desc_rdata_err;
    end
  end

  // descriptor fields, words 0 to 3 in the first beat and 4 to 6 in the second
  reg  [`KL_OPCODE_W-1:0] d_opcode_reg;
  reg  [  `KL_SLOT_W-1:0] d_slot_reg;
  reg                     d_harq_in_reg;
  reg                     d_harq_out_reg;
  reg  [  `KL_ITER_W-1:0] d_max_iter_reg;
  reg  [            31:0] d_cookie_reg;
  reg  [          LW-1:0] d_e_reg;
  reg  [          LW-1:0] d_k0_reg;
  reg  [          LW-1:0] d_s_reg;
  reg  [          LW-1:0] d_p_reg;
  reg  [          AW-1:0] d_src_reg;
  reg  [          AW-1:0] d_dst_reg;
  reg  [          AW-1:0] d_harq_reg;

  wire                    first_beat_clk;
  wire                    second_beat_clk;

  kl_clock_gate u_first_beat_gate (
      .clk    (clk),
      .en     (desc_beat && !beat_reg),
      .test_en(test_en),
      .gclk   (first_beat_clk)
  );

  kl_clock_gate u_second_beat_gate (
      .clk    (clk),
      .en     (desc_beat && beat_reg),
      .test_en(test_en),
      .gclk   (second_beat_clk)
  );

  always @(posedge first_beat_clk) begin
    d_opcode_reg   <= m_desc_rdata[7:0];
    d_slot_reg     <= m_desc_rdata[9:8];
    d_harq_in_reg  <= m_desc_rdata[16];
    d_harq_out_reg <= m_desc_rdata[17];
    d_max_iter_reg <= m_desc_rdata[29:24];
    d_cookie_reg   <= m_desc_rdata[63:32];
    d_e_reg        <= m_desc_rdata[79:64];
    d_k0_reg       <= m_desc_rdata[95:80];
    d_s_reg        <= m_desc_rdata[111:96];
    d_p_reg        <= m_desc_rdata[127:112];
  end

  always @(posedge second_beat_clk) begin
    d_src_reg  <= {m_desc_rdata[31:4], 4'd0};
    d_dst_reg  <= {m_desc_rdata[63:36], 4'd0};
    d_harq_reg <= {m_desc_rdata[95:68], 4'd0};
  end

  assign m_desc_rreq_valid  = rreq_valid_reg;
  assign m_desc_rreq_addr   = rreq_addr_reg;
  assign m_desc_rreq_beats  = DESC_BEATS;
  assign m_desc_rdata_ready = (fetch_state_reg == F_DATA);

  // acceptance
  wire accept_cycle = (fetch_state_reg == F_ACCEPT);
  assign accept_aborting = ring_aborting[fetch_ring_reg];
  wire d_is_load = (d_opcode_reg == `KL_OP_LOAD_PROFILE);
  wire d_is_coded = (d_opcode_reg == `KL_OP_DECODE) || (d_opcode_reg == `KL_OP_ENCODE);
  // A LOAD_PROFILE of an aborting ring is accepted whatever its slot holds,
  // and then completes with ABORTED without touching the slot.
  wire load_blocked = !fetch_err_reg && !accept_aborting && d_is_load &&
      (load_pending[d_slot_reg] || held_job[d_slot_reg]);
  assign accept = accept_cycle && !load_blocked;

  always @(*) begin
    free_pick = {JOBS{1'b0}};
    for (i = JOBS - 1; i >= 0; i = i - 1) begin
      if (!busy[i]) begin
        free_pick = {JOBS{1'b0}};
        free_pick[i] = 1'b1;
      end
    end
  end

  always @(*) begin
    accept_unit   = U_NONE;
    accept_status = `KL_ST_OK;
    accept_held   = 1'b0;
    accept_check  = 1'b0;
    accept_ready  = 1'b0;
    if (fetch_err_reg) begin
      accept_status = `KL_ST_DESC_FETCH_ERR;
    end else if (d_is_load) begin
      accept_unit  = U_LOAD;
      accept_ready = !accept_aborting;
    end else if (d_is_coded) begin
      accept_unit  = (d_opcode_reg == `KL_OP_DECODE) ? U_DEC : U_ENC;
      accept_held  = !accept_aborting && load_pending[d_slot_reg];
      accept_check = !accept_aborting && !load_pending[d_slot_reg];
    end else begin
      accept_status = `KL_ST_DESC_INVALID;
    end
  end

  // a job accepted into a ring halted by a record write error is dropped too
  assign accept_drop = ring_halted[fetch_ring_reg] || (write_fail && (fail_ring == fetch_ring_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      blocked_reg <= {RINGS{1'b0}};
    end else begin
      if (fetch_start) blocked_reg[fetch_pick] <= 1'b0;
      if (accept_cycle && load_blocked) begin
        blocked_reg[fetch_ring_reg] <= 1'b1;
        blocked_slot_reg[fetch_ring_reg] <= d_slot_reg;
      end
    end
  end

  assign fetch_ring   = fetch_ring_reg;
  assign fetch_index  = fetch_index_reg;
  assign fetch_err    = fetch_err_reg;
  assign fetch_active = (fetch_state_reg != F_IDLE) && (fetch_state_reg != F_SETTLE);
  assign d_opcode     = fetch_err_reg ? {`KL_OPCODE_W{1'b0}} : d_opcode_reg;
  assign d_slot       = d_slot_reg;
  assign d_harq_in    = d_harq_in_reg;
  assign d_harq_out   = d_harq_out_reg;
  assign d_max_iter   = d_max_iter_reg;
  assign d_cookie     = fetch_err_reg ? 32'd0 : d_cookie_reg;
  assign d_e          = d_e_reg;
  assign d_k0         = d_k0_reg;
  assign d_s          = d_s_reg;
  assign d_p          = d_p_reg;
  assign d_src        = d_src_reg;
  assign d_dst        = d_dst_reg;
  assign d_harq       = d_harq_reg;

endmodule
