// Cover points of the register port, the rings and the job queue
`include "kl_defs.vh"

module kl_regs_jobq_cov (
    input logic clk,
    input logic rst_n,

    input logic [`KL_AXIL_AW-1:0] s_axil_araddr,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,

    input logic                  m_desc_rdata_valid,
    input logic                  m_desc_rdata_ready,
    input logic                  m_desc_rdata_err,
    input logic                  m_cpl_wdata_valid,
    input logic                  m_cpl_wdata_ready,
    input logic [`KL_AXI_DW-1:0] m_cpl_wdata,
    input logic                  m_cpl_wdone_valid,
    input logic                  m_cpl_wdone_err,

    input logic                  m_job_load_valid,
    input logic                  m_job_load_ready,
    input logic                  m_job_enc_valid,
    input logic                  m_job_enc_ready,
    input logic                  m_job_dec_valid,
    input logic                  m_job_dec_ready,
    input logic [ `KL_TAG_W-1:0] m_job_tag,
    input logic [`KL_RING_W-1:0] m_job_ring,
    input logic [`KL_ITER_W-1:0] m_job_max_iter,

    input logic                    s_load_done_valid,
    input logic                    s_load_done_ready,
    input logic [   `KL_TAG_W-1:0] s_load_done_tag,
    input logic [`KL_STATUS_W-1:0] s_load_done_status,
    input logic                    s_enc_done_valid,
    input logic                    s_enc_done_ready,
    input logic [   `KL_TAG_W-1:0] s_enc_done_tag,
    input logic                    s_dec_done_valid,
    input logic                    s_dec_done_ready,
    input logic [   `KL_TAG_W-1:0] s_dec_done_tag,

    input logic [`KL_SLOTS-1:0] prof_valid,
    input logic                 halt,
    input logic                 dma_idle,

    // internal state
    input logic [`KL_JOBS_MAX-1:0] busy,
    input logic [`KL_JOBS_MAX-1:0] is_load,
    input logic [`KL_JOBS_MAX-1:0] in_ready,
    input logic [`KL_JOBS_MAX-1:0] in_run,
    input logic [  `KL_RING_W-1:0] e_ring        [`KL_JOBS_MAX],
    input logic [  `KL_SLOT_W-1:0] e_slot        [`KL_JOBS_MAX],
    input logic [   `KL_RINGS-1:0] ring_can_fetch,
    input logic                    fetch_start,
    input logic [  `KL_RING_W-1:0] fetch_ring_reg,
    input logic [  `KL_SLOT_W-1:0] d_slot_reg,
    input logic                    accept_cycle,
    input logic                    load_blocked,
    input logic [   `KL_SLOTS-1:0] held_job,
    input logic [`KL_JOBS_MAX-1:0] dec_head,
    input logic [`KL_JOBS_MAX-1:0] harq_read_blocked,
    input logic [             8:0] irq_status_reg,

    // record stores
    input logic [           `KL_RINGS*3-1:0] ring_jobs,
    input logic [`KL_RINGS*`KL_JOBS_MAX-1:0] present_reg,
    input logic [             `KL_RINGS-1:0] ring_head_done,
    input logic [             `KL_RINGS-1:0] ring_abort_start,
    input logic                              write_fail,
    input logic [            `KL_RING_W-1:0] fail_ring,

    // acceptance of a LOAD_PROFILE on a busy slot, and HALT while idle
    input logic                    accept,
    input logic                    accept_aborting,
    input logic [`KL_OPCODE_W-1:0] d_opcode,
    input logic [  `KL_SLOT_W-1:0] d_slot,
    input logic [   `KL_SLOTS-1:0] load_pending,
    input logic                    status_idle
);

  `include "kl_chk_start.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checked_rst_n);

  localparam int JOBS = `KL_JOBS_MAX;
  localparam int IRQ_IDLE = 8;

  wire record_beat = m_cpl_wdata_valid && m_cpl_wdata_ready;
  wire [7:0] record_status = m_cpl_wdata[39:32];
  wire [7:0] record_opcode = m_cpl_wdata[55:48];

  // status of every completion record, per opcode
  covergroup cg_record @(posedge clk);
    cp_status: coverpoint record_status iff (checked_rst_n && record_beat) {
      bins ok = {`KL_ST_OK};
      bins not_converged = {`KL_ST_NOT_CONVERGED};
      bins crc_fail = {`KL_ST_CRC_FAIL};
      bins desc_invalid = {`KL_ST_DESC_INVALID};
      bins profile_invalid = {`KL_ST_PROFILE_INVALID};
      bins profile_refused = {`KL_ST_PROFILE_REFUSED};
      bins dma_read_err = {`KL_ST_DMA_READ_ERR};
      bins dma_write_err = {`KL_ST_DMA_WRITE_ERR};
      bins desc_fetch_err = {`KL_ST_DESC_FETCH_ERR};
      bins aborted = {`KL_ST_ABORTED};
    }
    cp_opcode: coverpoint record_opcode iff (checked_rst_n && record_beat) {
      bins fetch_error = {0};
      bins decode = {`KL_OP_DECODE};
      bins encode = {`KL_OP_ENCODE};
      bins load = {`KL_OP_LOAD_PROFILE};
      bins invalid = {[4 : 255]};
    }
  endgroup
  cg_record cg_record_inst = new();

  // every mapped register read, global words and the words of any ring
  wire read_take = s_axil_arvalid && s_axil_arready;
  wire read_global = (s_axil_araddr[11:8] == 4'h0);
  wire read_ring = (s_axil_araddr[11:8] == 4'h1);
  covergroup cg_read @(posedge clk);
    cp_global: coverpoint s_axil_araddr[7:0] iff (checked_rst_n && read_take && read_global) {
      bins id = {8'h00};
      bins build = {8'h04};
      bins ctrl = {8'h08};
      bins status = {8'h0C};
      bins irq_status = {8'h10};
      bins irq_enable = {8'h14};
      bins profile_status = {8'h18};
      bins cn_active = {8'h20};
      bins vn_active = {8'h24};
      bins syn_active = {8'h28};
      bins table_loads = {8'h2C};
      bins counter_clear = {8'h30};
      bins table_wait = {8'h34};
    }
    cp_ring: coverpoint s_axil_araddr[5:0] iff (checked_rst_n && read_take && read_ring) {
      bins ring_ctrl = {6'h00};
      bins ring_status = {6'h04};
      bins desc_base = {6'h08};
      bins desc_size = {6'h0C};
      bins desc_prod = {6'h10};
      bins desc_cons = {6'h14};
      bins cpl_base = {6'h18};
      bins cpl_size = {6'h1C};
      bins cpl_prod = {6'h20};
      bins cpl_cons = {6'h24};
      bins drop_count = {6'h28};
      bins drop_cookie = {6'h2C};
    }
  endgroup
  cg_read cg_read_inst = new();

  // register access in the first cycle after reset
  reg rst_seen_reg;
  always @(posedge clk) rst_seen_reg <= checked_rst_n;
  c_reset_in_flight :
  cover property (@(posedge clk) disable iff (1'b0) !checked_rst_n && rst_seen_reg && busy != '0);
  c_access_after_reset :
  cover property (@(posedge clk) checked_rst_n && !rst_seen_reg &&
      ((s_axil_arvalid && s_axil_arready) || (s_axil_awvalid && s_axil_awready)));

  // a LOAD_PROFILE that waits for a load of its slot from another ring
  logic other_ring_load;
  always_comb begin
    other_ring_load = 1'b0;
    for (int entry = 0; entry < JOBS; entry++) begin
      if (is_load[entry] && (in_ready[entry] || in_run[entry]) && e_slot[entry] == d_slot_reg &&
          e_ring[entry] != fetch_ring_reg)
        other_ring_load = 1'b1;
    end
  end

  // fetch decisions and occupancy
  c_two_rings_ready :
  cover property (fetch_start && !$onehot(ring_can_fetch));
  c_four_in_flight :
  cover property (&busy);
  c_load_on_pending_slot :
  cover property (accept_cycle && load_blocked && other_ring_load);
  c_desc_fetch_error :
  cover property (m_desc_rdata_valid && m_desc_rdata_ready && m_desc_rdata_err);
  c_record_write_error :
  cover property (m_cpl_wdone_valid && m_cpl_wdone_err);
  c_halt_in_flight :
  cover property (halt && (busy != '0));
  c_idle_under_halt :
  cover property (halt && dma_idle && (busy != '0));
  c_idle_irq :
  cover property ($rose(irq_status_reg[IRQ_IDLE]));

  // iteration limits at dispatch
  wire dec_dispatch = m_job_dec_valid && m_job_dec_ready;
  c_max_iter_1 :
  cover property (dec_dispatch && m_job_max_iter == 6'd1);
  c_max_iter_32 :
  cover property (dec_dispatch && m_job_max_iter == 6'd32);

  // held jobs: a decode waits on a load, then runs on the new profile or is
  // released by a refused load
  c_held_job :
  cover property (held_job != '0);
  c_held_released_valid :
  cover property ($past(rst_n) && (($past(held_job) & ~held_job) & prof_valid) != '0);
  c_held_after_refused :
  cover property (s_load_done_valid && s_load_done_ready && held_job != '0 &&
      s_load_done_status == `KL_ST_PROFILE_REFUSED);
  // a checked decode with HARQ_IN waits for a held decode with HARQ_OUT
  c_harq_in_waits_for_held :
  cover property ((dec_head & in_ready & harq_read_blocked) != '0);

  // Units finishing a job of a ring before an older job of the same ring.
  // Dispatch follows acceptance within a ring, so dispatch order stands in
  // for acceptance order here.
  reg [JOBS-1:0] open_reg;
  reg [`KL_RING_W-1:0] ring_reg[JOBS];
  reg [7:0] order_reg[JOBS];
  reg [7:0] order_count_reg;
  wire dispatch = (m_job_load_valid && m_job_load_ready) || (m_job_enc_valid && m_job_enc_ready) ||
      dec_dispatch;
  logic [JOBS-1:0] done_now;
  always_comb begin
    done_now = '0;
    if (s_load_done_valid && s_load_done_ready) done_now[s_load_done_tag] = 1'b1;
    if (s_enc_done_valid && s_enc_done_ready) done_now[s_enc_done_tag] = 1'b1;
    if (s_dec_done_valid && s_dec_done_ready) done_now[s_dec_done_tag] = 1'b1;
  end
  logic passed_older;
  always_comb begin
    passed_older = 1'b0;
    for (int done = 0; done < JOBS; done++) begin
      for (int other = 0; other < JOBS; other++) begin
        if (done_now[done] && open_reg[other] && !done_now[other] && other != done &&
            ring_reg[other] == ring_reg[done] && order_reg[other] - order_reg[done] >= 8'd128)
          passed_older = 1'b1;
      end
    end
  end
  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      open_reg <= '0;
      order_count_reg <= '0;
    end else begin
      open_reg <= open_reg & ~done_now;
      if (dispatch) begin
        open_reg[m_job_tag] <= 1'b1;
        ring_reg[m_job_tag] <= m_job_ring;
        order_reg[m_job_tag] <= order_count_reg;
        order_count_reg <= order_count_reg + 8'd1;
      end
    end
  end
  c_ring_out_of_order :
  cover property (passed_older);

  // Records waiting in a ring's store for an earlier job of the ring. The
  // store filled with four jobs in flight of which one is still active, a
  // fetch of another ring meanwhile, and an abort or a record write error
  // while records wait.
  localparam int RINGS = `KL_RINGS;
  logic [RINGS-1:0] ring_waiting;
  logic [RINGS-1:0] ring_full_one_active;
  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      automatic int active = 0;
      for (int entry = 0; entry < JOBS; entry++)
      if (busy[entry] && e_ring[entry] == ring[`KL_RING_W-1:0]) active++;
      ring_waiting[ring] = (present_reg[ring*JOBS+:JOBS] != '0) && !ring_head_done[ring];
      ring_full_one_active[ring] = (ring_jobs[ring*3+:3] == 3'd4) && (active == 1);
    end
  end

  c_record_waits :
  cover property (ring_waiting != '0);
  c_store_full_one_active :
  cover property (ring_full_one_active != '0);
  c_fetch_past_waiting_ring :
  cover property (fetch_start && ring_waiting != '0 && !ring_waiting[fetch_ring_reg]);
  c_abort_with_waiting_records :
  cover property ((ring_abort_start & ring_waiting) != '0);
  c_aborted_load_on_busy_slot :
  cover property (accept && accept_aborting && d_opcode == `KL_OP_LOAD_PROFILE &&
                  (load_pending[d_slot] || held_job[d_slot]));
  c_halt_while_idle :
  cover property ($rose(halt) && $past(status_idle));
  c_write_error_with_waiting_records :
  cover property (write_fail && $countones(present_reg[fail_ring*JOBS+:JOBS]) > 1);

endmodule

bind kl_regs_jobq kl_regs_jobq_cov u_kl_regs_jobq_cov (
    .*,
    .ring_can_fetch(u_fetch.ring_can_fetch),
    .fetch_start   (u_fetch.fetch_start),
    .fetch_ring_reg(u_fetch.fetch_ring_reg),
    .d_slot_reg    (u_fetch.d_slot_reg),
    .accept_cycle  (u_fetch.accept_cycle),
    .load_blocked  (u_fetch.load_blocked),
    .present_reg   (u_record.present_reg),
    .ring_head_done(u_record.ring_head_done)
);
