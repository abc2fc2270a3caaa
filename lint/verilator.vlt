`verilator_config

// The RAM wrappers zero-extend address, data and row vectors to the macro
// width and then take the bits they need. The extension bits are unused by
// design.
lint_off -rule UNUSEDSIGNAL -file "*common/kl_ram_*.v" -match "*_wide'*"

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

// kl_output computes job sizes at full width and takes the low bits, which
// hold every legal size.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kl_output.v" -match "*_calc*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kl_output.v" -match "*fill_wrap*"

// The encoder walks only the row-order list, so it uses no column-order entry
// and neither the row degree nor the first flag of a row-order entry.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kl_encoder.v" -match "*list_b_*_entry*"
