// Unit vector of one Wiener estimate
`include "bcpr_defines.vh"

module bcpr_wiener_norm (
    input  wire                             clk,
    input  wire        [2*`BCPR_VHAT_W-1:0] vhat,    // registered, real low
    input  wire                             unit,    // with vhat: return (16384, 0)
    output wire signed [              15:0] u_real,
    output wire signed [              16:0] u_sum,   // u_r - u_i
    output wire signed [              16:0] u_dif    // -u_r - u_i
);

  localparam integer VHAT_W = `BCPR_VHAT_W;
  localparam integer MAG_W = VHAT_W - 1;  // |v^| is at most 32,767
  localparam integer UNIT_W = 16;
  localparam integer SQUARE_W = 2 * MAG_W;
  localparam integer RADIUS_W = SQUARE_W + 1;
  localparam integer SCALED_W = RADIUS_W - 1;  // R'
  localparam integer INDEX_W = 14;  // t
  localparam integer COARSE_W = 5;  // t0
  localparam integer FINE_A_W = 5;  // t1
  localparam integer FINE_B_W = 4;  // t2
  localparam integer RSA_W = 17;
  localparam integer RSB_W = 6;
  localparam integer Y1_W = 17;
  localparam integer PRODUCT_W = VHAT_W + Y1_W;
  localparam integer SHIFT = 18;  // 17 + e, with the product doubled when e = 0
  localparam integer QUOTIENT_W = PRODUCT_W + 1 - SHIFT;
  localparam integer ONE = `BCPR_UNIT_ONE;
  localparam integer ROUND_STAGE = 9;
  localparam signed [QUOTIENT_W-1:0] ONE_QUOTIENT = ONE[QUOTIENT_W-1:0];

  localparam [1:0] AXIS_POS_REAL = 2'd0;
  localparam [1:0] AXIS_NEG_REAL = 2'd1;
  localparam [1:0] AXIS_POS_IMAG = 2'd2;
  localparam [1:0] AXIS_NEG_IMAG = 2'd3;

  integer                  stage;

  // STAGE 1: MAGNITUDES AND AXIS CASES
  wire signed [VHAT_W-1:0] a0 = vhat[VHAT_W-1:0];
  wire signed [VHAT_W-1:0] b0 = vhat[2*VHAT_W-1:VHAT_W];
  wire        [ MAG_W-1:0] abs_a0 = a0[VHAT_W-1] ? -a0[MAG_W-1:0] : a0[MAG_W-1:0];
  wire        [ MAG_W-1:0] abs_b0 = b0[VHAT_W-1] ? -b0[MAG_W-1:0] : b0[MAG_W-1:0];
  reg         [       1:0] axis;

  always @* begin
    if (b0 == 0) begin
      axis = a0[VHAT_W-1] ? AXIS_NEG_REAL : AXIS_POS_REAL;
    end else begin
      axis = b0[VHAT_W-1] ? AXIS_NEG_IMAG : AXIS_POS_IMAG;
    end
  end

  // The exact cases ride beside the table path and replace its result.
  reg                     fixed_reg [1:ROUND_STAGE-1];
  reg        [       1:0] axis_reg  [1:ROUND_STAGE-1];
  reg        [ MAG_W-1:0] mag_a_reg;
  reg        [ MAG_W-1:0] mag_b_reg;
  reg signed [VHAT_W-1:0] a0_reg;
  reg signed [VHAT_W-1:0] b0_reg;

  always @(posedge clk) begin
    fixed_reg[1] <= unit || (a0 == 0) || (b0 == 0);
    axis_reg[1]  <= unit ? AXIS_POS_REAL : axis;
    for (stage = 2; stage < ROUND_STAGE; stage = stage + 1) begin
      fixed_reg[stage] <= fixed_reg[stage-1];
      axis_reg[stage]  <= axis_reg[stage-1];
    end
    mag_a_reg <= abs_a0;
    mag_b_reg <= abs_b0;
    a0_reg    <= a0;
    b0_reg    <= b0;
  end

  // STAGE 2: SHIFT BY g
  // The larger magnitude has the same leading one as the OR of both.
  function [3:0] leading_zeros;
    input [MAG_W-1:0] value;
    integer bit_index;
    begin
      leading_zeros = 4'd14;
      for (bit_index = 0; bit_index < MAG_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_zeros = 4'd14 - bit_index[3:0];
        end
      end
    end
  endfunction

  wire       [       3:0] shift = leading_zeros(mag_a_reg | mag_b_reg);
  reg        [ MAG_W-1:0] abs_a_reg;
  reg        [ MAG_W-1:0] abs_b_reg;
  reg signed [VHAT_W-1:0] a_reg                                        [2:7];
  reg signed [VHAT_W-1:0] b_reg                                        [2:7];

  always @(posedge clk) begin
    abs_a_reg <= mag_a_reg << shift;
    abs_b_reg <= mag_b_reg << shift;
    a_reg[2]  <= a0_reg <<< shift;
    b_reg[2]  <= b0_reg <<< shift;
    for (stage = 3; stage <= 7; stage = stage + 1) begin
      a_reg[stage] <= a_reg[stage-1];
      b_reg[stage] <= b_reg[stage-1];
    end
  end

  // STAGE 3: SQUARES
  reg [SQUARE_W-1:0] square_a_reg;
  reg [SQUARE_W-1:0] square_b_reg;

  always @(posedge clk) begin
    square_a_reg <= abs_a_reg * abs_a_reg;
    square_b_reg <= abs_b_reg * abs_b_reg;
  end

  // STAGE 4: R = a^2 + b^2
  reg [RADIUS_W-1:0] radius_reg;

  always @(posedge clk) begin
    radius_reg <= {1'b0, square_a_reg} + {1'b0, square_b_reg};
  end

  // STAGE 5: RANGE AND TABLE INDEX
  // R' lies in 2^28 to 2^30 - 1, so t is a field of R' below its leading one.
  wire exponent = radius_reg[RADIUS_W-1];
  wire [SCALED_W-1:0] scaled = exponent ? {1'b0, radius_reg[RADIUS_W-1:2]} :
      radius_reg[SCALED_W-1:0];
  wire section = scaled[SCALED_W-1];
  wire [INDEX_W-1:0] index = section ? scaled[SCALED_W-2-:INDEX_W] : scaled[SCALED_W-3-:INDEX_W];
  wire [COARSE_W-1:0] coarse = index[INDEX_W-1-:COARSE_W];
  wire [FINE_A_W-1:0] fine_a = index[FINE_B_W+:FINE_A_W];
  wire [FINE_B_W-1:0] fine_b = index[FINE_B_W-1:0];

  reg [COARSE_W+FINE_A_W:0] index_a_reg;
  reg [COARSE_W+FINE_B_W:0] index_b_reg;
  reg exponent_reg[5:8];

  always @(posedge clk) begin
    index_a_reg     <= {section, coarse, fine_a};
    index_b_reg     <= {section, coarse, fine_b};
    exponent_reg[5] <= exponent;
    for (stage = 6; stage <= 8; stage = stage + 1) begin
      exponent_reg[stage] <= exponent_reg[stage-1];
    end
  end

  // STAGE 6: TABLE READS
  wire        [RSA_W-1:0] rsa;
  wire signed [RSB_W-1:0] rsb;

  bcpr_rsqrt_rom u_rom (
      .clk    (clk),
      .index_a(index_a_reg),
      .index_b(index_b_reg),
      .rsa    (rsa),
      .rsb    (rsb)
  );

  // STAGE 7: y1 = RSA + RSB
  // RSA is at least 65,544 and |RSB| at most 29, so y1 is positive.
  reg [Y1_W-1:0] y1_reg;

  always @(posedge clk) begin
    y1_reg <= rsa + {{(Y1_W - RSB_W) {rsb[RSB_W-1]}}, rsb};
  end

  // STAGE 8: SCALINGS a y1 AND b y1
  reg signed [PRODUCT_W-1:0] real_product_reg;
  reg signed [PRODUCT_W-1:0] imag_product_reg;

  always @(posedge clk) begin
    real_product_reg <= a_reg[7] * $signed({1'b0, y1_reg});
    imag_product_reg <= b_reg[7] * $signed({1'b0, y1_reg});
  end

  // STAGE 9: ROUND, CLAMP AND EXACT CASES
  // Dividing by 2^17 is done as doubling and dividing by 2^18. The clamp is
  // decided from the floor and the round-up bit, beside the increment.
  function [UNIT_W-1:0] round_unit;
    input signed [PRODUCT_W-1:0] product;
    input exponent_set;
    reg signed [PRODUCT_W:0] value;
    reg signed [QUOTIENT_W-1:0] quotient;
    reg up;
    reg above;
    reg below;
    begin
      value = exponent_set ? {product[PRODUCT_W-1], product} : {product, 1'b0};
      quotient = value[PRODUCT_W:SHIFT];
      up = value[SHIFT-1] && ((value[SHIFT-2:0] != 0) || value[SHIFT]);
      above = (quotient > ONE_QUOTIENT) || ((quotient == ONE_QUOTIENT) && up);
      below = (quotient < -ONE_QUOTIENT - 1) || ((quotient == -ONE_QUOTIENT - 1) && !up);
      if (above) begin
        round_unit = ONE[UNIT_W-1:0];
      end else if (below) begin
        round_unit = -ONE[UNIT_W-1:0];
      end else begin
        round_unit = quotient[UNIT_W-1:0] + {{(UNIT_W - 1) {1'b0}}, up};
      end
    end
  endfunction

  reg signed [UNIT_W-1:0] unit_real_reg;
  reg signed [UNIT_W-1:0] unit_imag_reg;

  always @(posedge clk) begin
    if (fixed_reg[ROUND_STAGE-1]) begin
      case (axis_reg[ROUND_STAGE-1])
        AXIS_POS_REAL: begin
          unit_real_reg <= ONE[UNIT_W-1:0];
          unit_imag_reg <= {UNIT_W{1'b0}};
        end
        AXIS_NEG_REAL: begin
          unit_real_reg <= -ONE[UNIT_W-1:0];
          unit_imag_reg <= {UNIT_W{1'b0}};
        end
        AXIS_POS_IMAG: begin
          unit_real_reg <= {UNIT_W{1'b0}};
          unit_imag_reg <= ONE[UNIT_W-1:0];
        end
        default: begin
          unit_real_reg <= {UNIT_W{1'b0}};
          unit_imag_reg <= -ONE[UNIT_W-1:0];
        end
      endcase
    end else begin
      unit_real_reg <= round_unit(real_product_reg, exponent_reg[8]);
      unit_imag_reg <= round_unit(imag_product_reg, exponent_reg[8]);
    end
  end

  // STAGE 10: SUMS FOR THE CONJUGATE PRODUCT
  reg signed [UNIT_W-1:0] u_real_reg;
  reg signed [  UNIT_W:0] u_sum_reg;
  reg signed [  UNIT_W:0] u_dif_reg;

  always @(posedge clk) begin
    u_real_reg <= unit_real_reg;
    u_sum_reg  <= {unit_real_reg[UNIT_W-1], unit_real_reg} -
        {unit_imag_reg[UNIT_W-1], unit_imag_reg};
    u_dif_reg  <= -{unit_real_reg[UNIT_W-1], unit_real_reg} -
        {unit_imag_reg[UNIT_W-1], unit_imag_reg};
  end

  assign u_real = u_real_reg;
  assign u_sum  = u_sum_reg;
  assign u_dif  = u_dif_reg;

endmodule
