# ============================================================================
# signoff.tcl : corner timing, routed nets and power of the layout
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set out_dir $::env(SIGNOFF_DIR)
file mkdir $out_dir

# The flow's own final report extracts parasitics with the platform's rules,
# so a missing file means that step did not run
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
    error "signoff: no parasitics file $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

# ----------------------------------------------------------------------------
# Timing at each corner
# ----------------------------------------------------------------------------
set summary [open $out_dir/signoff.rpt w]

foreach corner $::env(CORNERS) {
    foreach {check side} {setup -max hold -min} {
        set worst [worst_slack $side -corner $corner]
        set total [total_negative_slack $side -corner $corner]
        puts $summary [format "timing %-4s %-6s worst %12.2f tns %14.2f" $corner $check $worst $total]

        set paths $out_dir/paths_${corner}_${check}.rpt
        report_checks -path_delay [string range $side 1 end] -corner $corner \
            -group_path_count 20 -endpoint_path_count 1 -slack_max 0 -format summary > $paths
    }
}

# ----------------------------------------------------------------------------
# Routed nets
# ----------------------------------------------------------------------------
# A net with fewer than two pins has nothing to route
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
        continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
        continue
    }
    incr signal_nets
    if {[$net getWire] ne "NULL"} {
        incr routed_nets
    }
}
puts $summary [format "nets signal %d routed %d unrouted %d" \
    $signal_nets $routed_nets [expr {$signal_nets - $routed_nets}]]
close $summary

# ----------------------------------------------------------------------------
# Power with the activity of the power test
# ----------------------------------------------------------------------------
if {[info exists ::env(SIGNOFF_SAIF)] && $::env(SIGNOFF_SAIF) ne ""} {
    read_saif -scope $::env(DESIGN_NAME) $::env(SIGNOFF_SAIF)
    foreach corner $::env(CORNERS) {
        puts "power at corner $corner with the activity of the power test"
        report_power -corner $corner
        report_power -corner $corner > $out_dir/power_${corner}.rpt
    }
}
