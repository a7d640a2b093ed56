// ============================================================================
// waivers.vlt : Verilator lint waivers with their reasons
// ============================================================================
`verilator_config

