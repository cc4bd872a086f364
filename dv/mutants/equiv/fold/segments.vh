// Reduced segment count for the fold proofs
`include "xt_defs.vh"

// Override the segment count after the shared header has been read once, so
// its include guard keeps the override when the fold includes it again
`undef XT_F_MAX
`define XT_F_MAX 2
