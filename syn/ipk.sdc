# =============================================================================
# ipk.sdc : clock and port constraints of the engine
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period   2780
set input_max      [expr {0.40 * $clock_period}]
set input_min      50
set output_max     [expr {0.40 * $clock_period}]
set output_min     0

create_clock -name core_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 100 [get_clocks core_clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay  -max $input_max  -clock core_clk $data_inputs
set_input_delay  -min $input_min  -clock core_clk $data_inputs
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]
