// Shared definitions with the output window cut down for the proofs
`include "bcpr_defines.vh"
`undef BCPR_MAX_WINDOW
`ifdef SMALL_MAX_WINDOW
`define BCPR_MAX_WINDOW `SMALL_MAX_WINDOW
`else
`define BCPR_MAX_WINDOW 12
`endif
`ifdef SMALL_SAMPLE_W
`undef BCPR_OUT_SAMPLE_W
`define BCPR_OUT_SAMPLE_W `SMALL_SAMPLE_W
`endif
`ifdef SMALL_LOG2_NFFT
`undef BCPR_NFFT
`undef BCPR_LOG2_NFFT
`define BCPR_LOG2_NFFT `SMALL_LOG2_NFFT
`define BCPR_NFFT (1 << `SMALL_LOG2_NFFT)
`endif
