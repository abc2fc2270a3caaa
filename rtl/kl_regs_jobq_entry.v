`include "kl_defs.vh"

// One in-flight job: its descriptor fields, its place in the job life cycle
// (held, checked, ready, running, done) and its outcome. The entry moves on
// events named by tag and frees itself once its record is written or dropped.
module kl_regs_jobq_entry #(
    parameter integer TAG = 0
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // allocation, with the state the job starts in
    input wire                    allocate,
    input wire                    accept,
    input wire [`KL_JOBS_MAX-1:0] free_pick,
    input wire [`KL_JOBS_MAX-1:0] busy_now,
    input wire                    start_held,
    input wire                    start_check,
    input wire                    start_ready,
    input wire                    start_aborted,
    input wire                    start_drop,
    input wire [             1:0] start_unit,
    input wire [`KL_STATUS_W-1:0] start_status,
    input wire [  `KL_RING_W-1:0] d_ring,
    input wire [`KL_OPCODE_W-1:0] d_opcode,
    input wire [  `KL_SLOT_W-1:0] d_slot,
    input wire                    d_harq_in,
    input wire                    d_harq_out,
    input wire [  `KL_ITER_W-1:0] d_max_iter,
    input wire [            31:0] d_cookie,
    input wire [   `KL_LEN_W-1:0] d_e,
    input wire [   `KL_LEN_W-1:0] d_k0,
    input wire [   `KL_LEN_W-1:0] d_s,
    input wire [   `KL_LEN_W-1:0] d_p,
    input wire [  `KL_ADDR_W-1:0] d_src,
    input wire [  `KL_ADDR_W-1:0] d_dst,
    input wire [  `KL_ADDR_W-1:0] d_harq,
    input wire [   `KL_LEN_W-1:0] d_index,

    // events
    input wire                    check_start,
    input wire [   `KL_TAG_W-1:0] check_start_tag,
    input wire                    check_done,
    input wire [   `KL_TAG_W-1:0] check_tag,
    input wire [`KL_STATUS_W-1:0] check_status,
    input wire [   `KL_LEN_W-1:0] check_t,
    input wire                    launch,
    input wire [   `KL_TAG_W-1:0] launch_tag,
    input wire                    load_done,
    input wire [   `KL_TAG_W-1:0] load_done_tag,
    input wire [`KL_STATUS_W-1:0] load_done_status,
    input wire                    enc_done,
    input wire [   `KL_TAG_W-1:0] enc_done_tag,
    input wire [`KL_STATUS_W-1:0] enc_done_status,
    input wire                    dec_done,
    input wire [   `KL_TAG_W-1:0] dec_done_tag,
    input wire [`KL_STATUS_W-1:0] dec_done_status,
    input wire [  `KL_ITER_W-1:0] dec_done_iterations,
    input wire [`KL_WEIGHT_W-1:0] dec_done_weight,
    input wire [   `KL_CRC_W-1:0] dec_done_crc,
    input wire                    dec_done_crc_checked,
    input wire                    dec_done_crc_ok,
    input wire                    record_held,
    input wire                    record_free,
    input wire                    record_fail,
    input wire [   `KL_TAG_W-1:0] record_tag,
    input wire [  `KL_RING_W-1:0] record_ring,
    input wire [   `KL_RINGS-1:0] ring_abort_start,
    input wire [   `KL_SLOTS-1:0] load_pending,

    // state
    output wire                    busy,
    output wire                    held,
    output wire                    checking,
    output wire                    ready,
    output wire                    running,
    output wire                    done,
    output reg                     aborted,
    output reg                     drop,
    output reg  [`KL_JOBS_MAX-1:0] older,

    // fields
    output reg [             1:0] unit,
    output reg [  `KL_RING_W-1:0] ring,
    output reg [  `KL_SLOT_W-1:0] slot,
    output reg [`KL_OPCODE_W-1:0] opcode,
    output reg                    harq_in,
    output reg                    harq_out,
    output reg [  `KL_ITER_W-1:0] max_iter,
    output reg [            31:0] cookie,
    output reg [   `KL_LEN_W-1:0] e,
    output reg [   `KL_LEN_W-1:0] k0,
    output reg [   `KL_LEN_W-1:0] s,
    output reg [   `KL_LEN_W-1:0] p,
    output reg [   `KL_LEN_W-1:0] t,
    output reg [   `KL_LEN_W-1:0] index,
    output reg [  `KL_ADDR_W-1:0] src,
    output reg [  `KL_ADDR_W-1:0] dst,
    output reg [  `KL_ADDR_W-1:0] harq,
    output reg [`KL_STATUS_W-1:0] status,
    output reg [  `KL_ITER_W-1:0] iterations,
    output reg [`KL_WEIGHT_W-1:0] weight,
    output reg [   `KL_CRC_W-1:0] crc,
    output reg                    crc_checked,
    output reg                    crc_ok
);

  localparam [`KL_TAG_W-1:0] OWN_TAG = TAG[`KL_TAG_W-1:0];

  localparam [2:0] E_FREE = 3'd0;
  localparam [2:0] E_HELD = 3'd1;
  localparam [2:0] E_CHECK = 3'd2;
  localparam [2:0] E_READY = 3'd3;
  localparam [2:0] E_RUN = 3'd4;
  localparam [2:0] E_DONE = 3'd5;

  reg [2:0] state_reg;

  assign busy     = (state_reg != E_FREE);
  assign held     = (state_reg == E_HELD);
  assign checking = (state_reg == E_CHECK);
  assign ready    = (state_reg == E_READY);
  assign running  = (state_reg == E_RUN);
  assign done     = (state_reg == E_DONE);

  // An entry freed by an abort during its check can be allocated again before
  // the check ends, so only the job the check was started for takes its result.
  reg check_owned_reg;
  always @(posedge clk) begin
    if (!rst_n || allocate) check_owned_reg <= 1'b0;
    else if (check_start && (check_start_tag == OWN_TAG)) check_owned_reg <= 1'b1;
  end

  wire checked = check_done && (check_tag == OWN_TAG) && checking && check_owned_reg;
  wire launched = launch && (launch_tag == OWN_TAG);
  wire loaded = load_done && (load_done_tag == OWN_TAG) && running;
  wire encoded = enc_done && (enc_done_tag == OWN_TAG) && running;
  wire decoded = dec_done && (dec_done_tag == OWN_TAG) && running;
  wire recorded = record_free && (record_tag == OWN_TAG);
  wire waiting = held || checking || ready;

  wire [2:0] start_state = start_held ? E_HELD : start_check ? E_CHECK : start_ready ? E_READY :
      E_DONE;

  // life cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= E_FREE;
    end else if (allocate) begin
      state_reg <= start_state;
    end else if (recorded) begin
      state_reg <= E_FREE;
    end else if (checked) begin
      state_reg <= (check_status == `KL_ST_OK) ? E_READY : E_DONE;
    end else if (launched) begin
      state_reg <= E_RUN;
    end else if (loaded || encoded || decoded) begin
      state_reg <= E_DONE;
    end else if (waiting && aborted) begin
      state_reg <= E_DONE;
    end else if (held && !load_pending[slot]) begin
      state_reg <= E_CHECK;
    end
  end

  // Abort marks every job of the ring except one whose record is already
  // being written, and a failed record write marks the rest of its ring. A job
  // accepted after the failure starts marked.
  always @(posedge clk) begin
    if (!rst_n) begin
      aborted <= 1'b0;
      drop    <= 1'b0;
    end else if (allocate) begin
      aborted <= start_aborted;
      drop    <= start_drop;
    end else begin
      if (ring_abort_start[ring] && busy && !(record_held && record_tag == OWN_TAG))
        aborted <= 1'b1;
      if (record_fail && record_ring == ring && busy) drop <= 1'b1;
    end
  end

  // age: every busy entry is older than a new one
  always @(posedge clk) begin
    if (!rst_n) begin
      older <= {`KL_JOBS_MAX{1'b0}};
    end else if (allocate) begin
      older <= busy_now;
    end else if (accept) begin
      older <= older & ~free_pick;
    end
  end

  // Fields and outcome sit on gated clocks, each gate opened by exactly the
  // events that write its bank, so the flops need no hold path.
  wire status_write = allocate || checked || loaded || encoded || decoded;
  wire length_write = allocate || checked;
  wire result_write = allocate || decoded;
  wire fields_clk;
  wire status_clk;
  wire length_clk;
  wire result_clk;

  kl_clock_gate u_fields_gate (
      .clk    (clk),
      .en     (allocate),
      .test_en(test_en),
      .gclk   (fields_clk)
  );

  kl_clock_gate u_status_gate (
      .clk    (clk),
      .en     (status_write),
      .test_en(test_en),
      .gclk   (status_clk)
  );

  kl_clock_gate u_length_gate (
      .clk    (clk),
      .en     (length_write),
      .test_en(test_en),
      .gclk   (length_clk)
  );

  kl_clock_gate u_result_gate (
      .clk    (clk),
      .en     (result_write),
      .test_en(test_en),
      .gclk   (result_clk)
  );

  // descriptor fields
  always @(posedge fields_clk) begin
    unit     <= start_unit;
    ring     <= d_ring;
    slot     <= d_slot;
    opcode   <= d_opcode;
    cookie   <= d_cookie;
    harq_in  <= d_harq_in;
    harq_out <= d_harq_out;
    max_iter <= d_max_iter;
    e        <= d_e;
    k0       <= d_k0;
    s        <= d_s;
    p        <= d_p;
    src      <= d_src;
    dst      <= d_dst;
    harq     <= d_harq;
    index    <= d_index;
  end

  // outcome
  always @(posedge status_clk) begin
    if (allocate) status <= start_status;
    else if (checked) status <= check_status;
    else if (loaded) status <= load_done_status;
    else if (encoded) status <= enc_done_status;
    else status <= dec_done_status;
  end

  always @(posedge length_clk) begin
    if (allocate) t <= {`KL_LEN_W{1'b0}};
    else t <= check_t;
  end

  always @(posedge result_clk) begin
    if (allocate) begin
      iterations  <= {`KL_ITER_W{1'b0}};
      weight      <= {`KL_WEIGHT_W{1'b0}};
      crc         <= {`KL_CRC_W{1'b0}};
      crc_checked <= 1'b0;
      crc_ok      <= 1'b0;
    end else begin
      iterations  <= dec_done_iterations;
      weight      <= dec_done_weight;
      crc         <= dec_done_crc;
      crc_checked <= dec_done_crc_checked;
      crc_ok      <= dec_done_crc_ok;
    end
  end

endmodule
