`include "kl_defs.vh"

// One active job: its descriptor fields, its place in the job life cycle
// (held, checked, ready, running, done) and its outcome. The entry moves on
// events named by tag. Once the outcome is known the entry is done for one
// cycle, in which its record fields move to the ring's record store, and is
// then free.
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
    input wire [   `KL_TAG_W-1:0] d_store_slot,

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
    input wire [   `KL_TAG_W-1:0] s_load_done_tag,
    input wire [`KL_STATUS_W-1:0] s_load_done_status,
    input wire                    enc_done,
    input wire [   `KL_TAG_W-1:0] s_enc_done_tag,
    input wire [`KL_STATUS_W-1:0] s_enc_done_status,
    input wire                    dec_done,
    input wire [   `KL_TAG_W-1:0] s_dec_done_tag,
    input wire [`KL_STATUS_W-1:0] s_dec_done_status,
    input wire [  `KL_ITER_W-1:0] s_dec_done_iterations,
    input wire [`KL_WEIGHT_W-1:0] s_dec_done_weight,
    input wire [   `KL_CRC_W-1:0] s_dec_done_crc,
    input wire                    s_dec_done_crc_checked,
    input wire                    s_dec_done_crc_ok,
    input wire                    record_fail,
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
    output wire                    aborted,
    output wire                    drop,
    output wire [`KL_JOBS_MAX-1:0] older,

    // fields
    output wire [             1:0] unit,
    output wire [  `KL_RING_W-1:0] ring,
    output wire [  `KL_SLOT_W-1:0] slot,
    output wire [`KL_OPCODE_W-1:0] opcode,
    output wire                    harq_in,
    output wire                    harq_out,
    output wire [  `KL_ITER_W-1:0] max_iter,
    output wire [            31:0] cookie,
    output wire [   `KL_LEN_W-1:0] e,
    output wire [   `KL_LEN_W-1:0] k0,
    output wire [   `KL_LEN_W-1:0] s,
    output wire [   `KL_LEN_W-1:0] p,
    output wire [   `KL_LEN_W-1:0] t,
    output wire [   `KL_LEN_W-1:0] index,
    output wire [   `KL_TAG_W-1:0] store_slot,
    output wire [  `KL_ADDR_W-1:0] src,
    output wire [  `KL_ADDR_W-1:0] dst,
    output wire [  `KL_ADDR_W-1:0] harq,
    output wire [`KL_STATUS_W-1:0] status,
    output wire [  `KL_ITER_W-1:0] iterations,
    output wire [`KL_WEIGHT_W-1:0] weight,
    output wire [   `KL_CRC_W-1:0] crc,
    output wire                    crc_checked,
    output wire                    crc_ok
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

  reg                    aborted_reg;
  reg                    drop_reg;
  reg [`KL_JOBS_MAX-1:0] older_reg;
  reg [             1:0] unit_reg;
  reg [  `KL_RING_W-1:0] ring_reg;
  reg [  `KL_SLOT_W-1:0] slot_reg;
  reg [`KL_OPCODE_W-1:0] opcode_reg;
  reg                    harq_in_reg;
  reg                    harq_out_reg;
  reg [  `KL_ITER_W-1:0] max_iter_reg;
  reg [            31:0] cookie_reg;
  reg [   `KL_LEN_W-1:0] e_reg;
  reg [   `KL_LEN_W-1:0] k0_reg;
  reg [   `KL_LEN_W-1:0] s_reg;
  reg [   `KL_LEN_W-1:0] p_reg;
  reg [   `KL_LEN_W-1:0] t_reg;
  reg [   `KL_LEN_W-1:0] index_reg;
  reg [   `KL_TAG_W-1:0] store_slot_reg;
  reg [  `KL_ADDR_W-1:0] src_reg;
  reg [  `KL_ADDR_W-1:0] dst_reg;
  reg [  `KL_ADDR_W-1:0] harq_reg;
  reg [`KL_STATUS_W-1:0] status_reg;
  reg [  `KL_ITER_W-1:0] iterations_reg;
  reg [`KL_WEIGHT_W-1:0] weight_reg;
  reg [   `KL_CRC_W-1:0] crc_reg;
  reg                    crc_checked_reg;
  reg                    crc_ok_reg;

  assign aborted = aborted_reg;
  assign drop = drop_reg;
  assign older = older_reg;
  assign unit = unit_reg;
  assign ring = ring_reg;
  assign slot = slot_reg;
  assign opcode = opcode_reg;
  assign harq_in = harq_in_reg;
  assign harq_out = harq_out_reg;
  assign max_iter = max_iter_reg;
  assign cookie = cookie_reg;
  assign e = e_reg;
  assign k0 = k0_reg;
  assign s = s_reg;
  assign p = p_reg;
  assign t = t_reg;
  assign index = index_reg;
  assign store_slot = store_slot_reg;
  assign src = src_reg;
  assign dst = dst_reg;
  assign harq = harq_reg;
  assign status = status_reg;
  assign iterations = iterations_reg;
  assign weight = weight_reg;
  assign crc = crc_reg;
  assign crc_checked = crc_checked_reg;
  assign crc_ok = crc_ok_reg;

  // An entry freed by an abort during its check can be allocated again before
  // the check ends, so only the job the check was started for takes its result.
  reg check_owned_reg;
  always @(posedge clk) begin
    if (!rst_n || allocate) check_owned_reg <= 1'b0;
    else if (check_start && (check_start_tag == OWN_TAG)) check_owned_reg <= 1'b1;
  end

  wire checked = check_done && (check_tag == OWN_TAG) && checking && check_owned_reg;
  wire launched = launch && (launch_tag == OWN_TAG);
  wire loaded = load_done && (s_load_done_tag == OWN_TAG) && running;
  wire encoded = enc_done && (s_enc_done_tag == OWN_TAG) && running;
  wire decoded = dec_done && (s_dec_done_tag == OWN_TAG) && running;
  wire waiting = held || checking || ready;

  wire [2:0] start_state = start_held ? E_HELD : start_check ? E_CHECK : start_ready ? E_READY :
      E_DONE;

  // life cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= E_FREE;
    end else if (allocate) begin
      state_reg <= start_state;
    end else if (done) begin
      state_reg <= E_FREE;
    end else if (checked) begin
      state_reg <= (check_status == `KL_ST_OK) ? E_READY : E_DONE;
    end else if (launched) begin
      state_reg <= E_RUN;
    end else if (loaded || encoded || decoded) begin
      state_reg <= E_DONE;
    end else if (waiting && aborted_reg) begin
      state_reg <= E_DONE;
    end else if (held && !load_pending[slot_reg]) begin
      state_reg <= E_CHECK;
    end
  end

  // Abort marks every job of the ring, and a failed record write marks the
  // rest of its ring. A job accepted after the failure starts marked.
  always @(posedge clk) begin
    if (!rst_n) begin
      aborted_reg <= 1'b0;
      drop_reg    <= 1'b0;
    end else if (allocate) begin
      aborted_reg <= start_aborted;
      drop_reg    <= start_drop;
    end else begin
      if (ring_abort_start[ring_reg] && busy) aborted_reg <= 1'b1;
      if (record_fail && record_ring == ring_reg && busy) drop_reg <= 1'b1;
    end
  end

  // age: every busy entry is older than a new one
  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg <= {`KL_JOBS_MAX{1'b0}};
    end else if (allocate) begin
      older_reg <= busy_now;
    end else if (accept) begin
      older_reg <= older_reg & ~free_pick;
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
    unit_reg       <= start_unit;
    ring_reg       <= d_ring;
    slot_reg       <= d_slot;
    opcode_reg     <= d_opcode;
    cookie_reg     <= d_cookie;
    harq_in_reg    <= d_harq_in;
    harq_out_reg   <= d_harq_out;
    max_iter_reg   <= d_max_iter;
    e_reg          <= d_e;
    k0_reg         <= d_k0;
    s_reg          <= d_s;
    p_reg          <= d_p;
    src_reg        <= d_src;
    dst_reg        <= d_dst;
    harq_reg       <= d_harq;
    index_reg      <= d_index;
    store_slot_reg <= d_store_slot;
  end

  // outcome
  always @(posedge status_clk) begin
    if (allocate) status_reg <= start_status;
    else if (checked) status_reg <= check_status;
    else if (loaded) status_reg <= s_load_done_status;
    else if (encoded) status_reg <= s_enc_done_status;
    else status_reg <= s_dec_done_status;
  end

  always @(posedge length_clk) begin
    if (allocate) t_reg <= {`KL_LEN_W{1'b0}};
    else t_reg <= check_t;
  end

  always @(posedge result_clk) begin
    if (allocate) begin
      iterations_reg  <= {`KL_ITER_W{1'b0}};
      weight_reg      <= {`KL_WEIGHT_W{1'b0}};
      crc_reg         <= {`KL_CRC_W{1'b0}};
      crc_checked_reg <= 1'b0;
      crc_ok_reg      <= 1'b0;
    end else begin
      iterations_reg  <= s_dec_done_iterations;
      weight_reg      <= s_dec_done_weight;
      crc_reg         <= s_dec_done_crc;
      crc_checked_reg <= s_dec_done_crc_checked;
      crc_ok_reg      <= s_dec_done_crc_ok;
    end
  end

endmodule
