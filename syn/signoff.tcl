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

# Hold repair names the buffers that it adds hold<n>
set hold_buffers 0
foreach inst [[ord::get_db_block] getInsts] {
    if {[string match "hold*" [$inst getName]]} {
        incr hold_buffers
    }
}
puts $summary [format "buffers hold %d" $hold_buffers]
close $summary

# ----------------------------------------------------------------------------
# Buffers at the ports
# ----------------------------------------------------------------------------
# Hold repair pads port paths with buffers. The buffers between each data
# port and its first logic cell are counted, with the longest chain.
proc is_buffer_master {master} {
    global buffer_masters
    set name [$master getName]
    if {![info exists buffer_masters($name)]} {
        set cell [lindex [get_lib_cells -quiet $name] 0]
        set buffer_masters($name) [expr {$cell ne "" && [get_property $cell is_buffer]}]
    }
    return $buffer_masters($name)
}

# Buffers that fan out from a net, and the deepest chain of them
proc input_buffers {net} {
    set count 0
    set longest 0
    foreach iterm [$net getITerms] {
        if {![$iterm isInputSignal] || ![is_buffer_master [[$iterm getInst] getMaster]]} {
            continue
        }
        foreach output [[$iterm getInst] getITerms] {
            if {[$output isOutputSignal] && [$output getNet] ne "NULL"} {
                lassign [input_buffers [$output getNet]] below deepest
                incr count [expr {$below + 1}]
                set longest [expr {max($longest, $deepest + 1)}]
            }
        }
    }
    return [list $count $longest]
}

# Buffers in the chain that drives a net
proc output_buffers {net} {
    set count 0
    while {$net ne "NULL"} {
        set driver ""
        foreach iterm [$net getITerms] {
            if {[$iterm isOutputSignal]} {
                set driver [$iterm getInst]
            }
        }
        if {$driver eq "" || ![is_buffer_master [$driver getMaster]]} {
            break
        }
        incr count
        set net "NULL"
        foreach iterm [$driver getITerms] {
            if {[$iterm isInputSignal]} {
                set net [$iterm getNet]
            }
        }
    }
    return $count
}

set ports_report [open $out_dir/ports.rpt w]
set block [ord::get_db_block]
foreach {side ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
    foreach port $ports {
        set net [[$block findBTerm [get_name $port]] getNet]
        if {$net eq "NULL"} {
            set count 0
            set chain 0
        } elseif {$side eq "input"} {
            lassign [input_buffers $net] count chain
        } else {
            set count [output_buffers $net]
            set chain $count
        }
        puts $ports_report [format "%-6s %-24s buffers %6d chain %3d" $side [get_name $port] $count $chain]
    }
}
close $ports_report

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

# ----------------------------------------------------------------------------
# Clock tree insertion delay
# ----------------------------------------------------------------------------
# The range at the registers of each corner, from which the insertion delays
# of the constraints are taken
foreach corner $::env(CORNERS) {
    report_clock_latency -clock clk -corner $corner > $out_dir/latency_${corner}.rpt
}

# ----------------------------------------------------------------------------
# Ports at the insertion delay of each corner
# ----------------------------------------------------------------------------
# The virtual clocks of the ports carry one latency for both corners. Every
# port is timed again at each corner with all virtual clocks at that corner's
# figure (latency_wc or latency_bc of the constraints), as one set of
# constraints per corner would time it.
set constraints_file [open $::env(SDC_FILE)]
set constraints [read $constraints_file]
close $constraints_file

set port_clocks {}
foreach clock [all_clocks] {
    if {[get_property $clock is_virtual]} {
        lappend port_clocks $clock
    }
}

proc port_slack {corner side} {
    set worst ""
    foreach ends [list [list -from [all_inputs -no_clocks]] [list -to [all_outputs]]] {
        foreach path [find_timing_paths {*}$ends -path_delay $side -corner $corner] {
            set slack [get_property $path slack]
            if {$worst eq "" || $slack < $worst} {
                set worst $slack
            }
        }
    }
    return $worst
}

set summary [open $out_dir/signoff.rpt a]
foreach corner $::env(CORNERS) {
    set name latency_[string tolower $corner]
    if {![regexp -line "^set\\s+$name\\s+(\\S+)" $constraints -> latency]} {
        error "signoff: no $name in $::env(SDC_FILE)"
    }
    set_clock_latency -source $latency $port_clocks
    puts $summary [format "ports %-4s latency %8.2f setup %12.2f hold %12.2f" \
        $corner $latency [port_slack $corner max] [port_slack $corner min]]
}
close $summary
