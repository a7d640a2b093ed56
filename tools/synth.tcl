# ============================================================================
# synth.tcl : synthesis of one build with its reports
# ============================================================================

# Words: top file_list sdc out_dir threads dont_use_patterns library...
lassign $argv top file_list sdc out_dir threads dont_use
set libraries [lrange $argv 6 end]

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# The first library sets the time unit, so the caller lists the macros last
read_liberty -dont_use $dont_use {*}$libraries
set_thread_count $threads

# ----------------------------------------------------------------------------
# Sources from the build's file list
# ----------------------------------------------------------------------------
set includes {}
set defines  {}
set sources  {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
    set word [string trim [regsub {//.*$} $line ""]]
    if {$word eq ""} {
        continue
    } elseif {[string match "+incdir+*" $word]} {
        lappend includes -include [string range $word 8 end]
    } elseif {[string match "+define+*" $word]} {
        lappend defines -define [string range $word 8 end]
    } else {
        lappend sources $word
    }
}
close $handle

# The RAM wrapper maps arrays over 4,096 bits to the register-file macros
lappend defines -define STL_RAM_MACROS

read_rtl -top $top {*}$includes {*}$defines {*}$sources

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# Registers keep the polarity of the source for the equivalence check
set_design_rules -same_polarity
read_sdc $sdc

# The stages guide the equivalence check of the netlist
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
