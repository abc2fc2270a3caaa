// Enables of one clock gate, RAM or lane, low while the block must be quiet
module kl_quiet_chk #(
    parameter integer ENABLES = 1
) (
    input wire               quiet_required,
    input wire [ENABLES-1:0] enables
);

  // The register and job queue side answers software while the block is
  // quiet, so the gates under u_regs_jobq are not held to the rule.
  function automatic bit in_job_queue(input string path);
    for (int i = 0; i + 12 <= path.len(); i++) begin
      if (path.substr(i, i + 11) == ".u_regs_jobq") return 1'b1;
    end
    return 1'b0;
  endfunction

  bit exempt;
  initial exempt = in_job_queue($sformatf("%m"));

  // clocked by the edges at which quiet is required, see kl_top_chk
  a_quiet :
  assert property (@(kl_top.u_kl_top_chk.quiet_edge) quiet_required && !exempt |-> enables == '0)
  else $error("%m: enables %b while the block must be quiet", enables);

endmodule
