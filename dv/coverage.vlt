// ============================================================================
// coverage.vlt : coverage exclusions with their reasons
// ============================================================================
`verilator_config

// Bound checkers are verification code, so their lines are not design coverage
coverage_off -file "*/dv/checkers/*"

// ----------------------------------------------------------------------------
// Constant functions
// ----------------------------------------------------------------------------
// These functions are called only to set localparams, so they run during
// elaboration and never in simulation. The tool takes no function name, so
// each range is given by line, and make coverage fails when a range no
// longer starts at its function and ends at its endfunction.
coverage_off -file "*/rtl/stl_hash.v"       -lines 28-41  // crc_row
coverage_off -file "*/rtl/stl_secded_enc.v" -lines 20-36  // data_position
coverage_off -file "*/rtl/stl_secded_enc.v" -lines 38-47  // check_mask
coverage_off -file "*/rtl/stl_secded_dec.v" -lines 22-38  // data_position
coverage_off -file "*/rtl/stl_secded_dec.v" -lines 40-49  // check_mask

// ----------------------------------------------------------------------------
// Minimal build
// ----------------------------------------------------------------------------
`ifdef STL_MINIMAL
// The build has no flow table (HAS_FTAB=0), so the selection stage keeps the
// table merge with its write inputs tied to zero and no write is ever merged
coverage_off -file "*/rtl/stl_ftab_merge.v"
`endif
