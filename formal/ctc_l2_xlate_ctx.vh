`include "ctc_defs.vh"

// The walk slots are indexed by the context field, so two contexts need a 1-bit field. The
// definitions are read once, ahead of the RTL, whose own includes are then skipped.
`undef CTC_CTX_W
`define CTC_CTX_W 1
