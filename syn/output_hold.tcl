# ============================================================================
# output_hold.tcl : hold padding of the outputs after clock tree synthesis
# ============================================================================

# The placement estimate puts the clock tree at the output registers about
# 60 ps later at BC than extraction of the routed layout does (361 ps against
# 299 ps at m_sync_tdata[80] in run 15), so an output that meets hold here
# can miss it after routing. Hold is therefore repaired once more with the
# minimum output delay lowered by that gap and a little more, and the
# constraint is then put back. Only the outputs see the absolute insertion
# delay, so the register paths keep the flow's own repair.
set output_hold_gap 70

set constraints_file [open $::env(PORT_SDC_FILE)]
set constraints [read $constraints_file]
close $constraints_file
if {![regexp -line {^set\s+io_hold\s+(\S+)} $constraints -> output_hold]} {
    error "output_hold: no io_hold in $::env(PORT_SDC_FILE)"
}

set output_ports [all_outputs]
set_output_delay -min [expr {-$output_hold - $output_hold_gap}] -clock clk_out $output_ports
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose
set_output_delay -min [expr {-$output_hold}] -clock clk_out $output_ports

detailed_placement
check_placement -verbose
