// Repacking of shifted pairs into the inverse-FFT spectra
`include "bcpr_defines.vh"

module bcpr_fd_repack #(
    parameter integer SPECTRA = 2  // inverse-FFT spectra per cycle
) (
    input wire clk,

    input wire [SPECTRA*2*2*`BCPR_IFFT_W-1:0] t_shift,
    input wire                                special,  // bins 0 and 1,024
    input wire                                odd,      // odd m, bin 1,024 negated

    output wire [SPECTRA*2*`BCPR_IFFT_W-1:0] yk,  // Y1 over Y0 at bin k
    output wire [SPECTRA*2*`BCPR_IFFT_W-1:0] yn   // Y1 over Y0 at bin N - k
);

  localparam integer TW = `BCPR_IFFT_W;

  function [TW-1:0] saturate;
    input [TW:0] value;
    begin
      if (value[TW] != value[TW-1]) begin
        saturate = {value[TW], {(TW - 1) {!value[TW]}}};
      end else begin
        saturate = value[TW-1:0];
      end
    end
  endfunction

  reg [SPECTRA*2*TW-1:0] yk_reg;
  reg [SPECTRA*2*TW-1:0] yn_reg;

  genvar spectrum;
  generate
    for (spectrum = 0; spectrum < SPECTRA; spectrum = spectrum + 1) begin : g_spectrum
      wire [TW-1:0] even_real = t_shift[2*TW*(2*spectrum)+:TW];
      wire [TW-1:0] even_imag = t_shift[2*TW*(2*spectrum)+TW+:TW];
      wire [TW-1:0] odd_real = t_shift[2*TW*(2*spectrum+1)+:TW];
      wire [TW-1:0] odd_imag = t_shift[2*TW*(2*spectrum+1)+TW+:TW];

      // SUMS
      // The special bins pass their words through the same adders with the
      // other operand masked. For odd m the words of bin 1,024 are negated
      // here, with the base masked instead.
      wire [TW:0] even_real_wide = {even_real[TW-1], even_real};
      wire [TW:0] even_imag_wide = {even_imag[TW-1], even_imag};
      wire [TW:0] odd_real_wide = {odd_real[TW-1], odd_real};
      wire [TW:0] odd_imag_wide = {odd_imag[TW-1], odd_imag};
      wire negate = special && odd;
      wire [TW:0] k_imag_base = special ? {(TW + 1) {1'b0}} : even_imag_wide;
      wire [TW:0] k_real_other = special ? {(TW + 1) {1'b0}} : odd_imag_wide;
      wire [TW:0] n_real_pass = special ? even_imag_wide : even_real_wide;
      wire [TW:0] n_imag_pass = special ? odd_imag_wide : odd_real_wide;
      wire [TW:0] n_real_base = negate ? {(TW + 1) {1'b0}} : n_real_pass;
      wire [TW:0] n_real_other = negate ? even_imag_wide : k_real_other;
      wire [TW:0] n_imag_base = negate ? {(TW + 1) {1'b0}} : n_imag_pass;
      wire [TW:0] n_imag_other = negate ? odd_imag_wide : k_imag_base;

      reg [TW:0] k_real_reg;
      reg [TW:0] k_imag_reg;
      reg [TW:0] n_real_reg;
      reg [TW:0] n_imag_reg;

      always @(posedge clk) begin
        k_real_reg <= even_real_wide - k_real_other;
        k_imag_reg <= k_imag_base + odd_real_wide;
        n_real_reg <= negate ? n_real_base - n_real_other : n_real_base + n_real_other;
        n_imag_reg <= n_imag_base - n_imag_other;
      end

      // SATURATION
      always @(posedge clk) begin
        yk_reg[2*TW*spectrum+:2*TW] <= {saturate(k_imag_reg), saturate(k_real_reg)};
        yn_reg[2*TW*spectrum+:2*TW] <= {saturate(n_imag_reg), saturate(n_real_reg)};
      end
    end
  endgenerate

  assign yk = yk_reg;
  assign yn = yn_reg;

endmodule
