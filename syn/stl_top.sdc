# ============================================================================
# stl_top.sdc : clock and port constraints of stl_top
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 cell libraries

current_design stl_top

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set clock_period 1739
set clock_port   [get_ports clk]

# Insertion delay of clk at each corner (Stilton-LB Interface Specification,
# section 13)
set latency_wc 520
set latency_bc 320

create_clock -name clk     -period $clock_period $clock_port
create_clock -name clk_in  -period $clock_period
create_clock -name clk_out -period $clock_period

# The ports are timed against virtual clocks that stand for a neighbour whose
# registers hang on the same clock tree. One file serves both corners, so each
# side takes the insertion delay of the corner where its check is close.
# Inputs are close in setup at WC. Outputs leave registers and are close only
# in hold at BC, where the WC figure would put the neighbour's edge 200 ps
# after that of a real one and pad every output.
#
# The latencies of the virtual clocks are source latencies because clock tree
# synthesis propagates every clock and a propagated clock drops its network
# latency. The network latency of clk holds only while clk is ideal and gives
# the registers the WC figure until the tree is built.
set_clock_latency -source $latency_wc [get_clocks clk_in]
set_clock_latency -source $latency_bc [get_clocks clk_out]
set_clock_latency         $latency_wc [get_clocks clk]

set_clock_uncertainty 30 [get_clocks {clk clk_in clk_out}]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# Neighbouring logic is taken to use 20% of the period on each side. An input
# changes at least 20 ps after the edge, and an output must hold until 20 ps
# after it, which is a negative minimum output delay.
set io_max  [expr {$clock_period * 0.20}]
set io_hold 20

set data_inputs [all_inputs -no_clocks]
set outputs     [all_outputs]

set_input_delay  -max $io_max -clock clk_in  $data_inputs
set_input_delay  -min $io_hold -clock clk_in  $data_inputs
set_output_delay -max $io_max -clock clk_out $outputs
set_output_delay -min [expr {-$io_hold}] -clock clk_out $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $outputs
