// ============================================================================
// coverage.vlt : coverage exclusions with their reasons
// ============================================================================
`verilator_config

// Bound checkers are verification code, so their lines are not design coverage
coverage_off -file "*/dv/checkers/*"
