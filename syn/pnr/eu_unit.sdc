# =============================================================================
# eu_unit.sdc : layout constraints of one unit at 425 MHz
# =============================================================================

# Time unit is ps, capacitance unit is fF. The period is 425 MHz, written as
# a number because the flow reads it from this line for synthesis.
set clk_period 2352.94
set clk_port   clk_i

# =============================================================================
# Clock
# =============================================================================

create_clock -name clk_i -period $clk_period [get_ports $clk_port]
set_clock_uncertainty 20 [get_clocks clk_i]

# =============================================================================
# Port delays
# =============================================================================

# Each unit port faces a register or a short path in the neighbouring unit,
# so either side of a unit boundary gets 30 percent of the period.
set input_max  [expr {0.30 * $clk_period}]
set input_min  [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min [expr {0.05 * $clk_period}]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clk_port]]

set_input_delay  -max $input_max  -clock clk_i $data_inputs
set_input_delay  -min $input_min  -clock clk_i $data_inputs
set_output_delay -max $output_max -clock clk_i [all_outputs]
set_output_delay -min $output_min -clock clk_i [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
