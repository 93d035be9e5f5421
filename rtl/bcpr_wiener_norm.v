// Unit vector of one Wiener estimate: shift, seed table, one Newton step
`include "bcpr_defines.vh"

module bcpr_wiener_norm (
    input  wire                      clk,
    input  wire [2*`BCPR_VHAT_W-1:0] vhat,  // registered, real low
    input  wire                      unit,  // with vhat: return (16384, 0)
    output wire [              31:0] u      // real low
);

  localparam integer VHAT_W = `BCPR_VHAT_W;
  localparam integer UNIT_W = 16;
  localparam integer ONE = `BCPR_UNIT_ONE;
  localparam integer LATENCY = 17;
  localparam signed [16:0] ONE_QUOTIENT = 17'sd16384;

  localparam [1:0] AXIS_POS_REAL = 2'd0;
  localparam [1:0] AXIS_NEG_REAL = 2'd1;
  localparam [1:0] AXIS_POS_IMAG = 2'd2;
  localparam [1:0] AXIS_NEG_IMAG = 2'd3;

  integer                  stage;

  // STAGE 1: MAGNITUDES AND AXIS CASES
  wire signed [VHAT_W-1:0] a0 = vhat[VHAT_W-1:0];
  wire signed [VHAT_W-1:0] b0 = vhat[2*VHAT_W-1:VHAT_W];
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [VHAT_W-1:0] mag_a;  // at most 32,767
  reg         [VHAT_W-1:0] mag_b;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [       1:0] axis;

  always @* begin
    mag_a = a0[VHAT_W-1] ? -a0 : a0;
    mag_b = b0[VHAT_W-1] ? -b0 : b0;
    if (b0 == 0) begin
      axis = a0[VHAT_W-1] ? AXIS_NEG_REAL : AXIS_POS_REAL;
    end else begin
      axis = b0[VHAT_W-1] ? AXIS_NEG_IMAG : AXIS_POS_IMAG;
    end
  end

  // The exact cases ride beside the Newton path and replace its result.
  reg                     fixed_reg [1:LATENCY-1];
  reg        [       1:0] axis_reg  [1:LATENCY-1];
  reg        [VHAT_W-2:0] mag_a_reg;
  reg        [VHAT_W-2:0] mag_b_reg;
  reg signed [VHAT_W-1:0] a0_reg    [        1:2];
  reg signed [VHAT_W-1:0] b0_reg    [        1:2];

  always @(posedge clk) begin
    fixed_reg[1] <= unit || (a0 == 0) || (b0 == 0);
    axis_reg[1]  <= unit ? AXIS_POS_REAL : axis;
    for (stage = 2; stage < LATENCY; stage = stage + 1) begin
      fixed_reg[stage] <= fixed_reg[stage-1];
      axis_reg[stage]  <= axis_reg[stage-1];
    end
    mag_a_reg <= mag_a[VHAT_W-2:0];
    mag_b_reg <= mag_b[VHAT_W-2:0];
    a0_reg[1] <= a0;
    b0_reg[1] <= b0;
    a0_reg[2] <= a0_reg[1];
    b0_reg[2] <= b0_reg[1];
  end

  // STAGE 2: SHIFT COUNT
  // The larger magnitude has the same leading one as the OR of both.
  function [3:0] leading_zeros;
    input [VHAT_W-2:0] value;
    integer bit_index;
    begin
      leading_zeros = 4'd14;
      for (bit_index = 0; bit_index < VHAT_W - 1; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_zeros = 4'd14 - bit_index[3:0];
        end
      end
    end
  endfunction

  reg [3:0] shift_reg;

  always @(posedge clk) begin
    shift_reg <= leading_zeros(mag_a_reg | mag_b_reg);
  end

  // STAGE 3: SCALED ESTIMATE
  reg signed [VHAT_W-1:0] a_reg[3:13];
  reg signed [VHAT_W-1:0] b_reg[3:13];

  always @(posedge clk) begin
    a_reg[3] <= a0_reg[2] <<< shift_reg;
    b_reg[3] <= b0_reg[2] <<< shift_reg;
    for (stage = 4; stage <= 13; stage = stage + 1) begin
      a_reg[stage] <= a_reg[stage-1];
      b_reg[stage] <= b_reg[stage-1];
    end
  end

  // PRODUCTS
  // The wide products below are built as AND arrays into a carry-save tree
  // with a split final add, three stages, because the synthesized
  // multipliers with one final add miss the cycle.

  // STAGES 4 TO 6: R = a^2 + b^2
  // Both squares share one tree, taken from the magnitudes so that no row
  // needs a sign.
  localparam integer RADIUS_W = 31;
  localparam integer MAG_W = VHAT_W - 1;
  localparam integer SQUARE_ROWS = MAG_W;

  reg [MAG_W-1:0] mag_a2_reg;
  reg [MAG_W-1:0] mag_b2_reg;
  reg [MAG_W-1:0] abs_a_reg;
  reg [MAG_W-1:0] abs_b_reg;

  always @(posedge clk) begin
    mag_a2_reg <= mag_a_reg;
    mag_b2_reg <= mag_b_reg;
    abs_a_reg  <= mag_a2_reg << shift_reg;
    abs_b_reg  <= mag_b2_reg << shift_reg;
  end

  wire [2*SQUARE_ROWS*RADIUS_W-1:0] square_rows;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              RADIUS_W-1:0] radius;  // only R' / 2^12 is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              RADIUS_W-1:0] a_square_wide = {{(RADIUS_W - MAG_W) {1'b0}}, abs_a_reg};
  wire [              RADIUS_W-1:0] b_square_wide = {{(RADIUS_W - MAG_W) {1'b0}}, abs_b_reg};

  genvar row;
  generate
    for (row = 0; row < SQUARE_ROWS; row = row + 1) begin : g_square_row
      assign square_rows[RADIUS_W*row+:RADIUS_W] = abs_a_reg[row] ? (a_square_wide << row) :
          {RADIUS_W{1'b0}};
      assign square_rows[RADIUS_W*(SQUARE_ROWS+row)+:RADIUS_W] =
          abs_b_reg[row] ? (b_square_wide << row) : {RADIUS_W{1'b0}};
    end
  endgenerate

  /* verilator lint_off PINCONNECTEMPTY */
  bcpr_wiener_csa #(
      .COUNT           (2 * SQUARE_ROWS),
      .WIDTH           (RADIUS_W),
      .LEVELS_PER_STAGE(2 * SQUARE_ROWS)
  ) u_radius (
      .clk     (clk),
      .operands(square_rows),
      .pair    (),
      .sum     (radius)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STAGE 7: RANGE AND SEED
  wire        exponent = radius[30];
  wire [17:0] radius_high = exponent ? {1'b0, radius[30:14]} : radius[29:12];
  wire [15:0] seed;
  wire [16:0] seed_square;
  reg  [17:0] radius_high_reg;
  reg         exponent_reg                                                   [7:16];

  bcpr_rsqrt_rom u_rom (
      .clk        (clk),
      .addr       (radius_high[17:10]),
      .seed       (seed),
      .seed_square(seed_square)
  );

  always @(posedge clk) begin
    radius_high_reg <= radius_high;
    exponent_reg[7] <= exponent;
    for (stage = 8; stage <= 16; stage = stage + 1) begin
      exponent_reg[stage] <= exponent_reg[stage-1];
    end
  end

  // STAGES 8 TO 13: NEWTON STEP
  // h = floor(R' / 2^12) floor(y0^2 / 2^13), t = floor((3 2^33 - h) / 2^17),
  // y1 = rne(y0 t / 2^17). Over every R' the seed table gives t - 2^17
  // within -508 to 507 and y1 within 16,384 to 32,767 (the table generator
  // checks both), so h is needed modulo 2^27 only, t is carried as its
  // 10-bit offset from 2^17 and y1 as its low 14 bits.
  localparam integer H_W = 27;
  localparam integer H_ROWS = 17;

  wire [H_ROWS*H_W-1:0] h_rows;
  wire [       H_W-1:0] h;  // modulo 2^27

  generate
    for (row = 0; row < H_ROWS; row = row + 1) begin : g_h_row
      assign h_rows[H_W*row+:H_W] = seed_square[row] ? ({{(H_W - 18) {1'b0}}, radius_high_reg} << row) :
          {H_W{1'b0}};
    end
  endgenerate

  /* verilator lint_off PINCONNECTEMPTY */
  bcpr_wiener_csa #(
      .COUNT           (H_ROWS),
      .WIDTH           (H_W),
      .LEVELS_PER_STAGE(H_ROWS)
  ) u_h (
      .clk     (clk),
      .operands(h_rows),
      .pair    (),
      .sum     (h)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // (3 2^33 - h) / 2^17 - 2^17 modulo 2^10, less one when the low 17 bits
  // of h are not all zero
  reg signed [9:0] t_offset_reg;
  reg [15:0] seed_reg[8:12];
  reg signed [26:0] y1_offset_reg;  // y0 (t - 2^17)
  reg [13:0] y1_reg;  // below bit 14
  wire h_borrow = h[16:0] != 17'd0;

  // y1 = y0 + floor(y0 (t - 2^17) / 2^17), rounded to even on y1 itself
  wire signed [9:0] y1_step = y1_offset_reg[26:17];
  wire [16:0] y1_rest = y1_offset_reg[16:0];
  wire y1_up = y1_rest[16] && ((y1_rest[15:0] != 16'd0) || (seed_reg[12][0] ^ y1_step[0]));
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] y1 = seed_reg[12] + {{6{y1_step[9]}}, y1_step} + {15'd0, y1_up};  // 2^14 set
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    t_offset_reg  <= -$signed(h[26:17]) - $signed({9'd0, h_borrow});
    y1_offset_reg <= $signed({1'b0, seed_reg[11]}) * t_offset_reg;
    y1_reg        <= y1[13:0];
    seed_reg[8]   <= seed;
    for (stage = 9; stage <= 12; stage = stage + 1) begin
      seed_reg[stage] <= seed_reg[stage-1];
    end
  end

  // STAGES 14 TO 16: SCALED PRODUCTS
  // a y1 and b y1, with bit 14 of y1 always set
  localparam integer ROWS = 15;
  localparam integer PRODUCT_W = 32;

  wire [ROWS*PRODUCT_W-1:0] real_rows;
  wire [ROWS*PRODUCT_W-1:0] imag_rows;
  wire [     PRODUCT_W-1:0] real_product;
  wire [     PRODUCT_W-1:0] imag_product;
  wire [     PRODUCT_W-1:0] a_wide = {{(PRODUCT_W - VHAT_W) {a_reg[13][VHAT_W-1]}}, a_reg[13]};
  wire [     PRODUCT_W-1:0] b_wide = {{(PRODUCT_W - VHAT_W) {b_reg[13][VHAT_W-1]}}, b_reg[13]};
  wire [          ROWS-1:0] y1_bits = {1'b1, y1_reg};

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      assign real_rows[PRODUCT_W*row+:PRODUCT_W] = y1_bits[row] ? (a_wide << row) : {PRODUCT_W{1'b0}};
      assign imag_rows[PRODUCT_W*row+:PRODUCT_W] = y1_bits[row] ? (b_wide << row) : {PRODUCT_W{1'b0}};
    end
  endgenerate

  /* verilator lint_off PINCONNECTEMPTY */
  bcpr_wiener_csa #(
      .COUNT           (ROWS),
      .WIDTH           (PRODUCT_W),
      .LEVELS_PER_STAGE(ROWS)
  ) u_real_product (
      .clk     (clk),
      .operands(real_rows),
      .pair    (),
      .sum     (real_product)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  bcpr_wiener_csa #(
      .COUNT           (ROWS),
      .WIDTH           (PRODUCT_W),
      .LEVELS_PER_STAGE(ROWS)
  ) u_imag_product (
      .clk     (clk),
      .operands(imag_rows),
      .pair    (),
      .sum     (imag_product)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STAGE 17: ROUND, CLAMP AND EXACT CASES
  // Dividing by 2^15 is done as doubling and dividing by 2^16.
  function [UNIT_W-1:0] round_unit;
    input signed [31:0] product;
    input exponent_set;
    reg signed [32:0] value;
    reg signed [16:0] quotient;
    reg up;
    begin
      value = exponent_set ? {product[31], product} : {product, 1'b0};
      up = value[15] && ((value[14:0] != 15'd0) || value[16]);
      quotient = value[32:16] + {16'd0, up};
      if (quotient > ONE_QUOTIENT) begin
        round_unit = ONE[UNIT_W-1:0];
      end else if (quotient < -ONE_QUOTIENT) begin
        round_unit = -ONE[UNIT_W-1:0];
      end else begin
        round_unit = quotient[UNIT_W-1:0];
      end
    end
  endfunction

  reg [31:0] u_reg;

  always @(posedge clk) begin
    if (fixed_reg[LATENCY-1]) begin
      case (axis_reg[LATENCY-1])
        AXIS_POS_REAL: u_reg <= {16'd0, ONE[15:0]};
        AXIS_NEG_REAL: u_reg <= {16'd0, -ONE[15:0]};
        AXIS_POS_IMAG: u_reg <= {ONE[15:0], 16'd0};
        default:       u_reg <= {-ONE[15:0], 16'd0};
      endcase
    end else begin
      u_reg <= {
        round_unit(imag_product, exponent_reg[16]), round_unit(real_product, exponent_reg[16])
      };
    end
  end

  assign u = u_reg;

endmodule
