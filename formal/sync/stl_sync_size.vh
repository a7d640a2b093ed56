// ============================================================================
// stl_sync_size.vh : record queue size of the sync proof
// ============================================================================
`include "stl_defs.vh"

// The queue takes its size from the shared definitions only, so the proof
// reads this file right after them and before the RTL, in one compilation
// unit. The walk gate margin shrinks with the lanes to stay positive.
`undef STL_SQ_DEPTH_W
`undef STL_SQ_INFLIGHT
`define STL_SQ_DEPTH_W      2
`define STL_SQ_INFLIGHT     1
