// ============================================================================
// waivers.vlt : Verilator lint waivers with their reasons
// ============================================================================
`verilator_config

// Only the minimal build drops these units, so the default build keeps the
// full check
`ifdef STL_MINIMAL

// Builds without the flow table or the tree leave the wires of the removed
// unit undriven or unread at the top level
lint_off -rule UNUSEDSIGNAL -file "*rtl/stl_top.v" -match "*Signal is not used: 'tick_period'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stl_top.v" -match "*Signal is not used: 'scan_interval'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stl_top.v" -match "*Signal is not used: 'ecc_inject_bit_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stl_top.v" -match "*Signal is not used: 'ecc_inject_double'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stl_top.v" -match "*Signal is not used: 'scan_grant'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stl_top.v" -match "*Signal is not used: 'ftab_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stl_top.v" -match "*Signal is not used: 'tree_upd_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stl_top.v" -match "*Signal is not used: 'root_pool'*"

`endif
