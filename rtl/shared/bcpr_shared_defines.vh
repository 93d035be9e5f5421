// Transform size and word widths of the shared FFT blocks
`ifndef BCPR_SHARED_DEFINES_VH
`define BCPR_SHARED_DEFINES_VH

// TRANSFORM
`define BCPR_NFFT 2048
`define BCPR_LOG2_NFFT 11

// WORD WIDTHS
`define BCPR_FFT_W 18  // forward FFT I or Q
`define BCPR_IFFT_W 24  // spectrum slot and inverse FFT I or Q
`define BCPR_TW_W 16  // twiddle I or Q, 1.0 = 16384

`endif
