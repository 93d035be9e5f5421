// Cosine and sine of a 12-bit angle with linear correction
`include "bcpr_defines.vh"

module bcpr_theta_sincos (
    input  wire                            clk,
    input  wire        [`BCPR_THETA_W-1:0] angle,
    output wire signed [   `BCPR_TW_W-1:0] cos_out,  // five cycles after angle
    output wire signed [   `BCPR_TW_W-1:0] sin_out
);

  localparam integer TABLE_W = 15;  // T[j] up to 16384
  localparam integer STEP_W = 7;  // T[j + 1] - T[j] up to 101
  localparam integer PRODUCT_W = STEP_W + 2;

  // ANGLE REGISTER
  reg [`BCPR_THETA_W-1:0] angle_reg;

  always @(posedge clk) begin
    angle_reg <= angle;
  end

  wire [        1:0] quadrant = angle_reg[11:10];
  wire [        7:0] index = angle_reg[9:2];
  wire [        1:0] fraction = angle_reg[1:0];
  wire               fraction_zero = (fraction == 2'd0);

  // TABLE READ
  // f(phase) steps from T[j] towards T[j + 1]. f(1024 - phase) steps from
  // T[255 - j] with weight 4 - fraction, or is T[256 - j] alone when the
  // fraction is zero.
  wire [        8:0] sin_addr = {1'b0, index};
  wire [        8:0] cos_addr = fraction_zero ? 9'd256 - {1'b0, index} : {1'b0, ~index};
  wire [TABLE_W-1:0] sin_base;
  wire [TABLE_W-1:0] cos_base;
  wire [ STEP_W-1:0] sin_step;
  wire [ STEP_W-1:0] cos_step;
  reg  [        1:0] quadrant_read_reg;
  reg  [        1:0] fraction_read_reg;

  bcpr_sine_rom u_sin_rom (
      .clk  (clk),
      .addr (sin_addr),
      .value(sin_base),
      .step (sin_step)
  );

  bcpr_sine_rom u_cos_rom (
      .clk  (clk),
      .addr (cos_addr),
      .value(cos_base),
      .step (cos_step)
  );

  always @(posedge clk) begin
    quadrant_read_reg <= quadrant;
    fraction_read_reg <= fraction;
  end

  // STEP TIMES WEIGHT
  // The weight is the fraction for the sine and 4 - fraction for the cosine.
  wire [1:0] sin_weight = fraction_read_reg;
  wire [1:0] cos_weight = {fraction_read_reg[1] ^ fraction_read_reg[0], fraction_read_reg[0]};
  wire [PRODUCT_W-1:0] sin_step_once = {2'b00, sin_step};
  wire [PRODUCT_W-1:0] sin_step_twice = {1'b0, sin_step, 1'b0};
  wire [PRODUCT_W-1:0] cos_step_once = {2'b00, cos_step};
  wire [PRODUCT_W-1:0] cos_step_twice = {1'b0, cos_step, 1'b0};
  wire [PRODUCT_W-1:0] sin_term_high = sin_weight[1] ? sin_step_twice : {PRODUCT_W{1'b0}};
  wire [PRODUCT_W-1:0] sin_term_low = sin_weight[0] ? sin_step_once : {PRODUCT_W{1'b0}};
  wire [PRODUCT_W-1:0] cos_term_high = cos_weight[1] ? cos_step_twice : {PRODUCT_W{1'b0}};
  wire [PRODUCT_W-1:0] cos_term_low = cos_weight[0] ? cos_step_once : {PRODUCT_W{1'b0}};

  reg [TABLE_W-1:0] sin_base_product_reg;
  reg [TABLE_W-1:0] cos_base_product_reg;
  reg [PRODUCT_W-1:0] sin_product_reg;
  reg [PRODUCT_W-1:0] cos_product_reg;
  reg [1:0] quadrant_product_reg;

  always @(posedge clk) begin
    sin_base_product_reg <= sin_base;
    cos_base_product_reg <= cos_base;
    sin_product_reg      <= sin_term_high + sin_term_low;
    cos_product_reg      <= cos_term_high + cos_term_low;
    quadrant_product_reg <= quadrant_read_reg;
  end

  // INTERPOLATION
  // base + rne(p / 4), with the rounding increment as the carry in
  wire sin_round_up = sin_product_reg[1] && (sin_product_reg[0] || sin_product_reg[2]);
  wire cos_round_up = cos_product_reg[1] && (cos_product_reg[0] || cos_product_reg[2]);

  reg [TABLE_W-1:0] sin_value_reg;
  reg [TABLE_W-1:0] cos_value_reg;
  reg [1:0] quadrant_value_reg;

  always @(posedge clk) begin
    sin_value_reg <= sin_base_product_reg +
        {{(TABLE_W - PRODUCT_W + 2) {1'b0}}, sin_product_reg[PRODUCT_W-1:2]} +
        {{(TABLE_W - 1) {1'b0}}, sin_round_up};
    cos_value_reg <= cos_base_product_reg +
        {{(TABLE_W - PRODUCT_W + 2) {1'b0}}, cos_product_reg[PRODUCT_W-1:2]} +
        {{(TABLE_W - 1) {1'b0}}, cos_round_up};
    quadrant_value_reg <= quadrant_product_reg;
  end

  // QUADRANT
  wire [`BCPR_TW_W-1:0] cos_magnitude = {
    1'b0, quadrant_value_reg[0] ? sin_value_reg : cos_value_reg
  };
  wire [`BCPR_TW_W-1:0] sin_magnitude = {
    1'b0, quadrant_value_reg[0] ? cos_value_reg : sin_value_reg
  };
  wire cos_negate = quadrant_value_reg[1] ^ quadrant_value_reg[0];
  wire sin_negate = quadrant_value_reg[1];

  reg signed [`BCPR_TW_W-1:0] cos_out_reg;
  reg signed [`BCPR_TW_W-1:0] sin_out_reg;

  always @(posedge clk) begin
    cos_out_reg <= cos_negate ? -cos_magnitude : cos_magnitude;
    sin_out_reg <= sin_negate ? -sin_magnitude : sin_magnitude;
  end

  assign cos_out = cos_out_reg;
  assign sin_out = sin_out_reg;

endmodule
