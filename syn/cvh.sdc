# ============================================================================
# cvh.sdc
# Clock and port constraints of one slice
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period 2604
set io_delay   [expr {0.3 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay  $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
