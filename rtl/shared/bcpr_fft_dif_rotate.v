// Constant factor of one forward FFT lane, then rounding
`include "bcpr_shared_defines.vh"

module bcpr_fft_dif_rotate #(
    parameter integer W = `BCPR_FFT_W
) (
    input  wire                clk,
    input  wire        [  2:0] m,          // W(128 m), 0 where the factor is none or -j
    input  wire signed [  W:0] v_re,       // exact butterfly output
    input  wire signed [  W:0] v_im,
    output wire signed [W-1:0] result_re,  // four cycles after v
    output wire signed [W-1:0] result_im
);

  localparam integer V_W = W + 1;
  localparam integer PROD_W = V_W + 15;

  // PRODUCT
  wire signed [PROD_W-1:0] prod_re;
  wire signed [PROD_W-1:0] prod_im;

  bcpr_fft_rotate #(
      .V_W    (V_W),
      .INVERSE(0),
      .P_W    (PROD_W)
  ) u_rotate (
      .clk (clk),
      .m   (m),
      .v_re(v_re),
      .v_im(v_im),
      .p_re(prod_re),
      .p_im(prod_im)
  );

  // ROUNDING AND SATURATION
  wire signed [W-1:0] round_re;
  wire signed [W-1:0] round_im;

  bcpr_fft_round #(
      .IN_W (PROD_W),
      .SHIFT(15),
      .OUT_W(W)
  ) u_round_re (
      .value (prod_re),
      .result(round_re)
  );

  bcpr_fft_round #(
      .IN_W (PROD_W),
      .SHIFT(15),
      .OUT_W(W)
  ) u_round_im (
      .value (prod_im),
      .result(round_im)
  );

  reg signed [W-1:0] result_re_reg;
  reg signed [W-1:0] result_im_reg;

  always @(posedge clk) begin
    result_re_reg <= round_re;
    result_im_reg <= round_im;
  end

  assign result_re = result_re_reg;
  assign result_im = result_im_reg;

endmodule
