// Unpacking of two packed spectra into four intensity spectra
`include "bcpr_defines.vh"

module bcpr_fd_unpack (
    input wire clk,

    input wire [4*`BCPR_FFT_W-1:0] zk,      // Z1 over Z0 at bin k
    input wire [4*`BCPR_FFT_W-1:0] zn,      // Z1 over Z0 at bin N - k
    input wire                     special, // bins 0 and 1,024

    output wire [4*2*(`BCPR_FFT_W+1)-1:0] f
);

  localparam integer ZW = `BCPR_FFT_W;
  localparam integer FW = `BCPR_FFT_W + 1;

  // Half of a sum or difference, rounded to even, as one add of the operands
  // without their low bits. The low two bits of each operand give the carry
  // in, which is 0, 1 or 2 for a difference because ~b stands for -b - 1.
  function [FW-1:0] half_sum;
    input [ZW-1:0] a;
    input [ZW-1:0] b;
    reg carry_in;
    begin
      carry_in = (a[0] & b[0]) | ((a[0] ^ b[0]) & (a[1] ^ b[1]));
      half_sum = {{2{a[ZW-1]}}, a[ZW-1:1]} + {{2{b[ZW-1]}}, b[ZW-1:1]} +
          {{(FW - 1) {1'b0}}, carry_in};
    end
  endfunction

  function [FW-1:0] half_difference;
    input [ZW-1:0] a;
    input [ZW-1:0] b;
    reg round_up;
    reg round_down;
    begin
      round_up = a[0] && !b[0] && (a[1] ^ b[1]);
      round_down = !a[0] && b[0] && (a[1] ^ b[1]);
      half_difference = {{2{a[ZW-1]}}, a[ZW-1:1]} + ~{{2{b[ZW-1]}}, b[ZW-1:1]} +
          {{(FW - 2) {1'b0}}, round_up, !round_up && !round_down};
    end
  endfunction

  reg [4*2*FW-1:0] f_reg;

  genvar spectrum;
  generate
    for (spectrum = 0; spectrum < 2; spectrum = spectrum + 1) begin : g_spectrum
      wire [ZW-1:0] k_real = zk[2*ZW*spectrum+:ZW];
      wire [ZW-1:0] k_imag = zk[2*ZW*spectrum+ZW+:ZW];
      wire [ZW-1:0] n_real = zn[2*ZW*spectrum+:ZW];
      wire [ZW-1:0] n_imag = zn[2*ZW*spectrum+ZW+:ZW];

      // F(2 spectrum) from A, F(2 spectrum + 1) from B
      always @(posedge clk) begin
        if (special) begin
          f_reg[4*FW*spectrum+:FW]      <= {k_real[ZW-1], k_real};
          f_reg[4*FW*spectrum+FW+:FW]   <= {n_real[ZW-1], n_real};
          f_reg[4*FW*spectrum+2*FW+:FW] <= {k_imag[ZW-1], k_imag};
          f_reg[4*FW*spectrum+3*FW+:FW] <= {n_imag[ZW-1], n_imag};
        end else begin
          f_reg[4*FW*spectrum+:FW]      <= half_sum(k_real, n_real);
          f_reg[4*FW*spectrum+FW+:FW]   <= half_difference(k_imag, n_imag);
          f_reg[4*FW*spectrum+2*FW+:FW] <= half_sum(k_imag, n_imag);
          f_reg[4*FW*spectrum+3*FW+:FW] <= half_difference(n_real, k_real);
        end
      end
    end
  endgenerate

  assign f = f_reg;

endmodule
