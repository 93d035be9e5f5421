// Stage-1 rotation of one complex sample, y = x exp(-j theta)
`include "bcpr_defines.vh"

module bcpr_theta_rot (
    input  wire                                 clk,
    input  wire        [ `BCPR_IN_SAMPLE_W-1:0] x_data,
    input  wire signed [        `BCPR_TW_W-1:0] cos_in,
    input  wire signed [        `BCPR_TW_W-1:0] sin_in,
    output wire        [`BCPR_OUT_SAMPLE_W-1:0] y_data
);

  localparam integer PRODUCT_W = `BCPR_IN_W + `BCPR_TW_W;
  localparam integer SUM_W = PRODUCT_W + 1;
  localparam integer SHIFT = 12;
  localparam integer ROUNDED_W = SUM_W - SHIFT;
  localparam integer OUT_W = `BCPR_OUT_W;
  localparam [SUM_W-1:0] ROUND_BIAS = (1 << (SHIFT - 1)) - 1;
  localparam signed [ROUNDED_W-1:0] OUT_MAX = (1 << (OUT_W - 1)) - 1;
  localparam signed [ROUNDED_W-1:0] OUT_MIN = -(1 << (OUT_W - 1));

  // MULTIPLIER INPUTS
  // cos_in and sin_in come straight from registers and arrive with this stage.
  reg signed [`BCPR_IN_W-1:0] x_real_reg;
  reg signed [`BCPR_IN_W-1:0] x_imag_reg;

  always @(posedge clk) begin
    x_real_reg <= x_data[`BCPR_IN_W-1:0];
    x_imag_reg <= x_data[`BCPR_IN_SAMPLE_W-1:`BCPR_IN_W];
  end

  // PRODUCTS
  reg signed [PRODUCT_W-1:0] real_cos_reg;
  reg signed [PRODUCT_W-1:0] imag_sin_reg;
  reg signed [PRODUCT_W-1:0] imag_cos_reg;
  reg signed [PRODUCT_W-1:0] real_sin_reg;

  always @(posedge clk) begin
    real_cos_reg <= x_real_reg * cos_in;
    imag_sin_reg <= x_imag_reg * sin_in;
    imag_cos_reg <= x_imag_reg * cos_in;
    real_sin_reg <= x_real_reg * sin_in;
  end

  // SUMS
  reg signed [SUM_W-1:0] real_sum_reg;
  reg signed [SUM_W-1:0] imag_sum_reg;

  always @(posedge clk) begin
    real_sum_reg <= real_cos_reg + imag_sin_reg;
    imag_sum_reg <= imag_cos_reg - real_sin_reg;
  end

  // ROUNDING AND SATURATION
  // Adding 2^11 - 1 plus the quotient LSB rounds ties to even.
  /* verilator lint_off UNUSEDSIGNAL */  // the remainder bits only carry
  wire [SUM_W-1:0] real_rounded_full = real_sum_reg + ROUND_BIAS + {{(SUM_W - 1) {1'b0}}, real_sum_reg[SHIFT]};
  wire [SUM_W-1:0] imag_rounded_full = imag_sum_reg + ROUND_BIAS + {{(SUM_W - 1) {1'b0}}, imag_sum_reg[SHIFT]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ROUNDED_W-1:0] real_rounded = real_rounded_full[SUM_W-1:SHIFT];
  wire signed [ROUNDED_W-1:0] imag_rounded = imag_rounded_full[SUM_W-1:SHIFT];

  reg [OUT_W-1:0] y_real_reg;
  reg [OUT_W-1:0] y_imag_reg;

  always @(posedge clk) begin
    y_real_reg <= saturate(real_rounded);
    y_imag_reg <= saturate(imag_rounded);
  end

  assign y_data = {y_imag_reg, y_real_reg};

  function [OUT_W-1:0] saturate;
    input signed [ROUNDED_W-1:0] value;
    begin
      if (value > OUT_MAX) begin
        saturate = {1'b0, {(OUT_W - 1) {1'b1}}};
      end else if (value < OUT_MIN) begin
        saturate = {1'b1, {(OUT_W - 1) {1'b0}}};
      end else begin
        saturate = value[OUT_W-1:0];
      end
    end
  endfunction

endmodule
