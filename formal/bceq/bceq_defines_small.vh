// Block definitions with the output FIFO, segment and samples cut down for the proofs
`include "bceq_defines.vh"
`ifdef SMALL_OUT_SYMBOLS
`undef BCEQ_OUT_SYMBOLS
`define BCEQ_OUT_SYMBOLS `SMALL_OUT_SYMBOLS
`endif
`ifdef SMALL_SAMPLE_W
`undef BCEQ_OUT_SAMPLE_W
`define BCEQ_OUT_SAMPLE_W `SMALL_SAMPLE_W
`endif
`ifdef SMALL_NFFT
`undef BCEQ_NFFT
`define BCEQ_NFFT `SMALL_NFFT
`endif
