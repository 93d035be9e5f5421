// Repacking of shifted output pairs into the inverse-FFT spectra at bins k and N - k
`include "bcpr_defines.vh"

module bcpr_fd_repack #(
    parameter integer SPECTRA = 2  // inverse-FFT spectra per cycle
) (
    input wire clk,

    input wire [SPECTRA*2*2*`BCPR_IFFT_W-1:0] t_shift,
    input wire                                special,  // bins 0 and 1,024

    output reg [SPECTRA*2*`BCPR_IFFT_W-1:0] yk,  // Y1 over Y0 at bin k
    output reg [SPECTRA*2*`BCPR_IFFT_W-1:0] yn   // Y1 over Y0 at bin N - k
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

  genvar spectrum;
  generate
    for (spectrum = 0; spectrum < SPECTRA; spectrum = spectrum + 1) begin : g_spectrum
      wire [TW-1:0] even_real = t_shift[2*TW*(2*spectrum)+:TW];
      wire [TW-1:0] even_imag = t_shift[2*TW*(2*spectrum)+TW+:TW];
      wire [TW-1:0] odd_real = t_shift[2*TW*(2*spectrum+1)+:TW];
      wire [TW-1:0] odd_imag = t_shift[2*TW*(2*spectrum+1)+TW+:TW];

      wire [  TW:0] k_real = {even_real[TW-1], even_real} - {odd_imag[TW-1], odd_imag};
      wire [  TW:0] k_imag = {even_imag[TW-1], even_imag} + {odd_real[TW-1], odd_real};
      wire [  TW:0] n_real = {even_real[TW-1], even_real} + {odd_imag[TW-1], odd_imag};
      wire [  TW:0] n_imag = {odd_real[TW-1], odd_real} - {even_imag[TW-1], even_imag};

      always @(posedge clk) begin
        if (special) begin
          yk[2*TW*spectrum+:2*TW] <= {odd_real, even_real};
          yn[2*TW*spectrum+:2*TW] <= {odd_imag, even_imag};
        end else begin
          yk[2*TW*spectrum+:2*TW] <= {saturate(k_imag), saturate(k_real)};
          yn[2*TW*spectrum+:2*TW] <= {saturate(n_imag), saturate(n_real)};
        end
      end
    end
  endgenerate

endmodule
