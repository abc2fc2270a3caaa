`verilator_config

// The RAM wrappers zero-extend address, data and row vectors to the macro
// width and then take the bits they need. The extension bits are unused by
// design.
lint_off -rule UNUSEDSIGNAL -file "*common/kl_ram_*.v" -match "*_wide'*"

// The chip select checkers look at the macros of a RAM wrapper, and a wrapper
// built from flops has none, so there they use none of their ports.
lint_off -rule UNUSEDSIGNAL -file "*rtl/checkers/kl_ram_1p_chk.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/checkers/kl_ram_1r1w_chk.sv"

// A RAM wrapper built from macros has no clock gate, so it leaves the scan
// test enable unused.
lint_off -rule UNUSEDSIGNAL -file "*common/kl_ram_*.v" -match "*'test_en'*"

// The clock gate's simulation model is a latch that opens while the clock is
// low. Synthesis replaces it with the PDK's clock gate cell.
lint_off -rule LATCH -file "*common/kl_clock_gate.v"

// The shared localparams are included into every unit and each unit uses only
// some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/kl_params.vh" -match "*"

// HARQ buffer bytes carry the channel index in bits 5:0, and the specification
// ignores bits 7:6 on read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kl_frontend.v" -match "*m_hrd_rdata*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kl_frontend.v" -match "*'hrd_data'*"

// kl_output computes job sizes at full width and takes the low bits, which
// hold every legal size.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kl_output.v" -match "*_calc*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kl_output.v" -match "*fill_wrap*"

// The encoder walks only the row-order list, so it uses no column-order entry
// and neither the row degree nor the first flag of a row-order entry.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kl_encoder.v" -match "*list_b_*_entry*"

// The reset register can start high at power-up, so the logic may run one
// edge from random state before its first reset. The checkers start checking
// at the first reset edge, from a flag that starts at 0.
lint_off -rule PROCASSINIT -file "*rtl/checkers/kl_chk_start.svh" -match "*reset_seen*"
