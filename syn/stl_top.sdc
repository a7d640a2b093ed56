# ============================================================================
# stl_top.sdc : clock and port constraints of stl_top
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 cell libraries

current_design stl_top

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period 1739
set clock_port   [get_ports clk]

create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty 30 [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# Neighbouring logic is taken to use 20% of the period on each side. The
# minimum delays stand for a register of the neighbour close to the port.
set io_max [expr {$clock_period * 0.20}]
set io_min 20

set data_inputs [all_inputs -no_clocks]
set outputs     [all_outputs]

set_input_delay  -max $io_max -clock clk $data_inputs
set_input_delay  -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk $outputs
set_output_delay -min $io_min -clock clk $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $outputs
