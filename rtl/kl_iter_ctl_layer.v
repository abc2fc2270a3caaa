`include "kl_defs.vh"

// Layer order and stop window of a layered job. The layers are the rows of the
// row-order list, one round an iteration, and we count the clean layers in a
// row from layer 0 of iteration 2 on. Mb of them end the job with success. An
// iteration that has had a layer that was not clean cannot close the window
// any more, so from then on the sets of the next phase may load.
module kl_iter_ctl_layer (
    input wire clk,
    input wire rst_n,

    // job and iteration
    input wire                job_start,
    input wire [`KL_MB_W-1:0] job_mb,
    input wire                first_iter,

    // layer start and drain, with the lanes' results of the layer
    input wire layer_start,
    input wire layer_done,
    input wire syn_zero,
    input wire cn_out_valid,
    input wire cn_out_changed,

    output wire [`KL_ROW_W-1:0] layer,
    output wire                 layer_last,
    output wire                 window_closed,
    output wire                 unclean_seen
);

  reg  [`KL_ROW_W-1:0] layer_reg;
  reg  [ `KL_MB_W-1:0] clean_count_reg;
  reg                  changed_reg;
  reg                  unclean_reg;

  // Decisions read in iteration 1 can still be unwritten memory, so every
  // result of the lanes is masked there before it reaches a register.
  wire                 counted = !first_iter;
  wire                 changed_now = counted && cn_out_valid && cn_out_changed;
  wire                 layer_changed = changed_reg || changed_now;
  wire                 layer_clean = counted && syn_zero && !layer_changed;
  wire [ `KL_MB_W-1:0] clean_count_next = clean_count_reg + 1'b1;
  wire [ `KL_MB_W-1:0] layer_next = {1'b0, layer_reg} + 1'b1;

  assign layer_last = (layer_next == job_mb);
  assign window_closed = layer_done && layer_clean && (clean_count_next == job_mb);

  always @(posedge clk) begin
    if (!rst_n) begin
      layer_reg       <= {`KL_ROW_W{1'b0}};
      clean_count_reg <= {`KL_MB_W{1'b0}};
      changed_reg     <= 1'b0;
      unclean_reg     <= 1'b0;
    end else if (job_start) begin
      layer_reg       <= {`KL_ROW_W{1'b0}};
      clean_count_reg <= {`KL_MB_W{1'b0}};
      changed_reg     <= 1'b0;
      unclean_reg     <= 1'b0;
    end else begin
      if (layer_start) changed_reg <= 1'b0;
      else if (changed_now) changed_reg <= 1'b1;

      if (layer_done) begin
        layer_reg       <= layer_last ? {`KL_ROW_W{1'b0}} : layer_next[`KL_ROW_W-1:0];
        clean_count_reg <= layer_clean ? clean_count_next : {`KL_MB_W{1'b0}};
        if (layer_last) unclean_reg <= 1'b0;
        else if (counted && !layer_clean) unclean_reg <= 1'b1;
      end
    end
  end

  assign layer = layer_reg;
  assign unclean_seen = unclean_reg;

endmodule
