// Final rotation z = y conj(u) with three multiplies
`include "bcpr_defines.vh"

module bcpr_wiener_rotate (
    input  wire                          clk,
    input  wire [`BCPR_OUT_SAMPLE_W-1:0] y,    // registered, real low
    input  wire [                  31:0] u,    // registered, real low
    output wire [`BCPR_OUT_SAMPLE_W-1:0] z
);

  localparam integer PART_W = `BCPR_OUT_W;
  localparam integer UNIT_W = 16;
  localparam integer PRODUCT_W = 30;
  localparam integer SHIFT = 14;

  wire signed [PART_W-1:0] y_real = y[PART_W-1:0];
  wire signed [PART_W-1:0] y_imag = y[2*PART_W-1:PART_W];
  wire signed [UNIT_W-1:0] u_real = u[UNIT_W-1:0];
  wire signed [UNIT_W-1:0] u_imag = u[2*UNIT_W-1:UNIT_W];

  // STAGE 1: PRE-ADDS
  // With c = u_r and d = -u_i: k1 = c (y_r + y_i), k2 = y_r (d - c),
  // k3 = y_i (c + d), real = k1 - k3, imaginary = k1 + k2.
  reg signed  [  PART_W:0] y_sum_reg;
  reg signed  [  UNIT_W:0] u_minus_reg;
  reg signed  [  UNIT_W:0] u_plus_reg;
  reg signed  [UNIT_W-1:0] cos_reg;
  reg signed  [PART_W-1:0] y_real_reg;
  reg signed  [PART_W-1:0] y_imag_reg;

  always @(posedge clk) begin
    y_sum_reg   <= {y_real[PART_W-1], y_real} + {y_imag[PART_W-1], y_imag};
    u_minus_reg <= -{u_imag[UNIT_W-1], u_imag} - {u_real[UNIT_W-1], u_real};
    u_plus_reg  <= {u_real[UNIT_W-1], u_real} - {u_imag[UNIT_W-1], u_imag};
    cos_reg     <= u_real;
    y_real_reg  <= y_real;
    y_imag_reg  <= y_imag;
  end

  // STAGES 2 TO 4: PRODUCTS
  wire signed [PRODUCT_W-1:0] k1;
  wire signed [PRODUCT_W-1:0] k2;
  wire signed [PRODUCT_W-1:0] k3;

  bcpr_wiener_mult #(
      .A_W      (UNIT_W),
      .B_W      (PART_W + 1),
      .PRODUCT_W(PRODUCT_W)
  ) u_k1 (
      .clk    (clk),
      .a      (cos_reg),
      .b      (y_sum_reg),
      .product(k1)
  );

  bcpr_wiener_mult #(
      .A_W      (UNIT_W + 1),
      .B_W      (PART_W),
      .PRODUCT_W(PRODUCT_W)
  ) u_k2 (
      .clk    (clk),
      .a      (u_minus_reg),
      .b      (y_real_reg),
      .product(k2)
  );

  bcpr_wiener_mult #(
      .A_W      (UNIT_W + 1),
      .B_W      (PART_W),
      .PRODUCT_W(PRODUCT_W)
  ) u_k3 (
      .clk    (clk),
      .a      (u_plus_reg),
      .b      (y_imag_reg),
      .product(k3)
  );

  // STAGE 5: SUMS
  reg signed [PRODUCT_W:0] real_reg;
  reg signed [PRODUCT_W:0] imag_reg;

  always @(posedge clk) begin
    real_reg <= {k1[PRODUCT_W-1], k1} - {k3[PRODUCT_W-1], k3};
    imag_reg <= {k1[PRODUCT_W-1], k1} + {k2[PRODUCT_W-1], k2};
  end

  // STAGE 6: ROUND AND SATURATE
  localparam integer QUOTIENT_W = PRODUCT_W + 1 - SHIFT + 1;
  localparam signed [QUOTIENT_W-1:0] PART_MAX = (1 << (PART_W - 1)) - 1;
  localparam signed [QUOTIENT_W-1:0] PART_MIN = -(1 << (PART_W - 1));

  function [PART_W-1:0] round_saturate;
    input signed [PRODUCT_W:0] value;
    reg signed [QUOTIENT_W-1:0] quotient;
    reg up;
    begin
      up = value[SHIFT-1] && ((value[SHIFT-2:0] != 0) || value[SHIFT]);
      quotient = {value[PRODUCT_W], value[PRODUCT_W:SHIFT]} + {{(QUOTIENT_W - 1) {1'b0}}, up};
      if (quotient > PART_MAX) begin
        round_saturate = PART_MAX[PART_W-1:0];
      end else if (quotient < PART_MIN) begin
        round_saturate = PART_MIN[PART_W-1:0];
      end else begin
        round_saturate = quotient[PART_W-1:0];
      end
    end
  endfunction

  reg [2*PART_W-1:0] z_reg;

  always @(posedge clk) begin
    z_reg <= {round_saturate(imag_reg), round_saturate(real_reg)};
  end

  assign z = z_reg;

endmodule
