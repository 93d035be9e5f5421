// Stage-1 rotation of one complex sample
`include "bcpr_defines.vh"

module bcpr_theta_rot (
    input  wire                                 clk,
    input  wire        [ `BCPR_IN_SAMPLE_W-1:0] x_data,
    input  wire signed [        `BCPR_TW_W-1:0] cos_in,  // with x_data
    input  wire signed [        `BCPR_TW_W-1:0] sin_in,
    output wire        [`BCPR_OUT_SAMPLE_W-1:0] y_data   // four cycles after x_data
);

  localparam integer XW = `BCPR_IN_W;
  localparam integer WW = `BCPR_TW_W;
  localparam integer SUM_W = XW + WW + 1;
  localparam integer SHIFT = 12;
  localparam integer QUOTIENT_W = SUM_W - SHIFT;
  localparam integer OUT_W = `BCPR_OUT_W;

  // PRE-ADDS
  // y_re = k1 - k3 and y_im = k1 - k2, with
  //   k1 = cos (x_re + x_im), k2 = x_re (cos + sin), k3 = x_im (cos - sin)
  // x_data, cos_in and sin_in all leave registers.
  wire signed [XW-1:0] x_real = x_data[XW-1:0];
  wire signed [XW-1:0] x_imag = x_data[2*XW-1:XW];
  wire signed [  XW:0] x_real_wide = {x_real[XW-1], x_real};
  wire signed [  XW:0] x_imag_wide = {x_imag[XW-1], x_imag};
  wire signed [  WW:0] cos_wide = {cos_in[WW-1], cos_in};
  wire signed [  WW:0] sin_wide = {sin_in[WW-1], sin_in};

  reg signed  [  XW:0] x_sum_reg;
  reg signed  [XW-1:0] x_real_reg;
  reg signed  [XW-1:0] x_imag_reg;
  reg signed  [WW-1:0] cos_reg;
  reg signed  [  WW:0] cos_sin_sum_reg;
  reg signed  [  WW:0] cos_sin_dif_reg;

  always @(posedge clk) begin
    x_sum_reg       <= x_real_wide + x_imag_wide;
    x_real_reg      <= x_real;
    x_imag_reg      <= x_imag;
    cos_reg         <= cos_in;
    cos_sin_sum_reg <= cos_wide + sin_wide;
    cos_sin_dif_reg <= cos_wide - sin_wide;
  end

  // PRODUCTS
  reg signed [XW+WW:0] k1_reg;
  reg signed [XW+WW:0] k2_reg;
  reg signed [XW+WW:0] k3_reg;

  always @(posedge clk) begin
    k1_reg <= x_sum_reg * cos_reg;
    k2_reg <= x_real_reg * cos_sin_sum_reg;
    k3_reg <= x_imag_reg * cos_sin_dif_reg;
  end

  // POST-ADDS
  reg [SUM_W-1:0] real_sum_reg;
  reg [SUM_W-1:0] imag_sum_reg;

  always @(posedge clk) begin
    real_sum_reg <= k1_reg - k3_reg;
    imag_sum_reg <= k1_reg - k2_reg;
  end

  // ROUNDING AND SATURATION
  function [OUT_W-1:0] round_saturate;
    input [SUM_W-1:0] value;
    reg [QUOTIENT_W-1:0] quotient;
    reg round_up;
    reg [QUOTIENT_W:0] rounded;
    begin
      quotient = value[SUM_W-1:SHIFT];
      round_up = value[SHIFT-1] && ((|value[SHIFT-2:0]) || value[SHIFT]);
      rounded  = {quotient[QUOTIENT_W-1], quotient} + {{QUOTIENT_W{1'b0}}, round_up};
      if ((&rounded[QUOTIENT_W:OUT_W-1]) || !(|rounded[QUOTIENT_W:OUT_W-1])) begin
        round_saturate = rounded[OUT_W-1:0];
      end else if (rounded[QUOTIENT_W]) begin
        round_saturate = {1'b1, {(OUT_W - 1) {1'b0}}};
      end else begin
        round_saturate = {1'b0, {(OUT_W - 1) {1'b1}}};
      end
    end
  endfunction

  reg [`BCPR_OUT_SAMPLE_W-1:0] y_data_reg;

  always @(posedge clk) begin
    y_data_reg <= {round_saturate(imag_sum_reg), round_saturate(real_sum_reg)};
  end

  assign y_data = y_data_reg;

endmodule
