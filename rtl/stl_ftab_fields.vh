// ============================================================================
// stl_ftab_fields.vh : flow-table entry fields and view locations
// ============================================================================
`ifndef STL_FTAB_FIELDS_VH
`define STL_FTAB_FIELDS_VH

// ----------------------------------------------------------------------------
// Entry
// ----------------------------------------------------------------------------
`define STL_ENT_W           86
`define STL_ENT_TICK        7:0
`define STL_ENT_SLOT        19:8
`define STL_ENT_SLOT_LSB    8
`define STL_ENT_FP          83:20
`define STL_ENT_FP_LSB      20
`define STL_ENT_CLOSING     84
`define STL_ENT_VALID       85
`define STL_ENT_CHECK_W     8

// ----------------------------------------------------------------------------
// Locations of one view (A ways, B ways, stash entries)
// ----------------------------------------------------------------------------
`define STL_LOC_N           16
`define STL_LOC_WAYS        8
`define STL_LOC_A_LSB       0
`define STL_LOC_B_LSB       4
`define STL_LOC_STASH_LSB   8

`endif
