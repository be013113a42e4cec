# =============================================================================
# eu_top.sdc : eu_top timing constraints, ASAP7 slow corner
# =============================================================================

# Time unit is ps, capacitance unit is fF
set clk_period 2353
set clk_port   clk_i

# =============================================================================
# Clock
# =============================================================================

create_clock -name clk_i -period $clk_period [get_ports $clk_port]

# =============================================================================
# Port delays
# =============================================================================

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

# =============================================================================
# Exceptions
# =============================================================================

# The reset net has no buffer tree before placement, so its timing is only
# meaningful after it is built. Reset deassertion is timed in layout.
set_false_path -from [get_ports rst_ni]
