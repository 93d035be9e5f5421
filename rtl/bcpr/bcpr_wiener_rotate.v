// Final rotation z = y conj(u) on the shared three-multiplication product
`include "bcpr_defines.vh"

module bcpr_wiener_rotate (
    input  wire                                 clk,
    input  wire        [`BCPR_OUT_SAMPLE_W-1:0] y,       // registered, real low
    input  wire signed [                  15:0] u_real,  // registered
    input  wire signed [                  16:0] u_sum,   // u_r - u_i, registered
    input  wire signed [                  16:0] u_dif,   // -u_r - u_i, registered
    output wire        [`BCPR_OUT_SAMPLE_W-1:0] z
);

  localparam integer PART_W = `BCPR_OUT_W;
  localparam integer UNIT_W = 16;
  localparam integer PRODUCT_W = PART_W + UNIT_W + 1;
  localparam integer SHIFT = 14;

  // STAGES 1 TO 3: PRE-ADD, PRODUCTS, POST-ADD
  wire signed [PRODUCT_W-1:0] real_product;
  wire signed [PRODUCT_W-1:0] imag_product;

  bcpr_cmul3 #(
      .A_W   (PART_W),
      .B_W   (UNIT_W),
      .BS_W  (UNIT_W + 1),
      .IN_REG(0),
      .P_W   (PRODUCT_W)
  ) u_product (
      .clk  (clk),
      .a_re (y[PART_W-1:0]),
      .a_im (y[2*PART_W-1:PART_W]),
      .b_re (u_real),
      .b_sum(u_sum),
      .b_dif(u_dif),
      .p_re (real_product),
      .p_im (imag_product)
  );

  // STAGE 4: ROUND AND SATURATE
  // The saturation is decided from the floor and the round-up bit, beside
  // the increment.
  localparam integer QUOTIENT_W = PRODUCT_W - SHIFT;
  localparam signed [QUOTIENT_W-1:0] PART_MAX = (1 << (PART_W - 1)) - 1;
  localparam signed [QUOTIENT_W-1:0] PART_MIN = -(1 << (PART_W - 1));

  function [PART_W-1:0] round_saturate;
    input signed [PRODUCT_W-1:0] value;
    reg signed [QUOTIENT_W-1:0] quotient;
    reg up;
    reg above;
    reg below;
    begin
      quotient = value[PRODUCT_W-1:SHIFT];
      up = value[SHIFT-1] && ((value[SHIFT-2:0] != 0) || value[SHIFT]);
      above = (quotient > PART_MAX) || ((quotient == PART_MAX) && up);
      below = quotient < PART_MIN;
      if (above) begin
        round_saturate = PART_MAX[PART_W-1:0];
      end else if (below) begin
        round_saturate = PART_MIN[PART_W-1:0];
      end else begin
        round_saturate = quotient[PART_W-1:0] + {{(PART_W - 1) {1'b0}}, up};
      end
    end
  endfunction

  reg [2*PART_W-1:0] z_reg;

  always @(posedge clk) begin
    z_reg <= {round_saturate(imag_product), round_saturate(real_product)};
  end

  assign z = z_reg;

endmodule
