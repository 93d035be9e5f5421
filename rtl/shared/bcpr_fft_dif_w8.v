// Multiplication by a W8 constant of one forward FFT lane, then rounding
`include "bcpr_shared_defines.vh"

module bcpr_fft_dif_w8 #(
    parameter integer W = `BCPR_FFT_W
) (
    input  wire                clk,
    input  wire                scale,      // w = (K, -K), or (-K, -K) with minus
    input  wire                minus,
    input  wire signed [  W:0] v_re,       // exact butterfly output
    input  wire signed [  W:0] v_im,
    output wire signed [W-1:0] result_re,
    output wire signed [W-1:0] result_im
);

  localparam integer V_W = W + 1;
  localparam integer PRE_W = V_W + 2;  // -(v_re + v_im) reaches +2^(W+1)
  localparam integer PROD_W = PRE_W + 14;

  // PRE-ADD
  // (K, -K) v = K (v_re + v_im, v_im - v_re) and (-K, -K) v = K (v_im - v_re,
  // -v_re - v_im). Unscaled operands take 16,384 instead of K below.
  wire signed [PRE_W-1:0] re_ext = {{(PRE_W - V_W) {v_re[V_W-1]}}, v_re};
  wire signed [PRE_W-1:0] im_ext = {{(PRE_W - V_W) {v_im[V_W-1]}}, v_im};
  reg                     scale_pre_reg;
  reg signed  [PRE_W-1:0] pre_re_reg;
  reg signed  [PRE_W-1:0] pre_im_reg;

  always @(posedge clk) begin
    scale_pre_reg <= scale;
    if (!scale) begin
      pre_re_reg <= re_ext;
      pre_im_reg <= im_ext;
    end else if (!minus) begin
      pre_re_reg <= re_ext + im_ext;
      pre_im_reg <= im_ext - re_ext;
    end else begin
      pre_re_reg <= im_ext - re_ext;
      pre_im_reg <= -re_ext - im_ext;
    end
  end

  // PRODUCT BY K
  // K = 11,585 = 2^13 + 2^11 + 2^10 + 2^8 + 2^6 + 1, the quantized 1/sqrt(2)
  // of the twiddle table.
  wire signed [PROD_W-1:0] pre_re_wide = {{(PROD_W - PRE_W) {pre_re_reg[PRE_W-1]}}, pre_re_reg};
  wire signed [PROD_W-1:0] pre_im_wide = {{(PROD_W - PRE_W) {pre_im_reg[PRE_W-1]}}, pre_im_reg};
  wire signed [PROD_W-1:0] k_re = (pre_re_wide <<< 13) + (pre_re_wide <<< 11) +
      (pre_re_wide <<< 10) + (pre_re_wide <<< 8) + (pre_re_wide <<< 6) + pre_re_wide;
  wire signed [PROD_W-1:0] k_im = (pre_im_wide <<< 13) + (pre_im_wide <<< 11) +
      (pre_im_wide <<< 10) + (pre_im_wide <<< 8) + (pre_im_wide <<< 6) + pre_im_wide;
  reg signed [PROD_W-1:0] prod_re_reg;
  reg signed [PROD_W-1:0] prod_im_reg;

  always @(posedge clk) begin
    prod_re_reg <= scale_pre_reg ? k_re : (pre_re_wide <<< 14);
    prod_im_reg <= scale_pre_reg ? k_im : (pre_im_wide <<< 14);
  end

  // ROUNDING AND SATURATION
  wire signed [W-1:0] round_re;
  wire signed [W-1:0] round_im;

  bcpr_fft_round #(
      .IN_W (PROD_W),
      .SHIFT(15),
      .OUT_W(W)
  ) u_round_re (
      .value (prod_re_reg),
      .result(round_re)
  );

  bcpr_fft_round #(
      .IN_W (PROD_W),
      .SHIFT(15),
      .OUT_W(W)
  ) u_round_im (
      .value (prod_im_reg),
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
