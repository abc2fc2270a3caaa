# Timing constraints of kl_top, in the library unit of ASAP7 (ps)

set clock_period 2600
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# test_en is a static scan-mode input that opens every clock gate. It takes
# the port budgets below like any other input and has no case analysis, so
# the enable checks of the clock gates time it as well.
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Port budgets: an input arrives at most 30% of the period after the clock,
# an output is needed 30% of the period before the next one. The minimum
# delays give hold margin against the surrounding logic.
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $clock_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clock_period}] $data_outputs
set_output_delay -clock clk -min [expr {0.02 * $clock_period}] $data_outputs

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs
