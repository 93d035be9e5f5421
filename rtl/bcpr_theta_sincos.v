// Cosine and sine of a 12-bit angle from the quarter-wave table with linear correction
`include "bcpr_defines.vh"

module bcpr_theta_sincos (
    input  wire                           clk,
    input  wire       [`BCPR_THETA_W-1:0] angle,
    output reg signed [   `BCPR_TW_W-1:0] cos_out,
    output reg signed [   `BCPR_TW_W-1:0] sin_out
);

  localparam integer TABLE_W = 15;  // T[j] up to 16384
  localparam integer STEP_W = 8;  // T[j + 1] - T[j] up to 101
  localparam integer PRODUCT_W = STEP_W + 2;
  localparam integer SUM_W = TABLE_W + 2;

  // ANGLE REGISTER
  reg [`BCPR_THETA_W-1:0] angle_reg;

  always @(posedge clk) begin
    angle_reg <= angle;
  end

  wire [        1:0] quadrant = angle_reg[11:10];
  wire [        7:0] index = angle_reg[9:2];
  wire [        1:0] fraction = angle_reg[1:0];
  wire               fraction_zero = (fraction == 2'd0);

  // TABLE ADDRESSES
  // f(phase) interpolates between T[j] and T[j + 1]. For f(1024 - phase) the
  // step runs from T[255 - j] up to T[256 - j] with weight 4 - fraction, or
  // is T[256 - j] alone when the fraction is zero.
  wire [        8:0] sin_base_addr = {1'b0, index};
  wire [        8:0] sin_next_addr = {1'b0, index} + 9'd1;
  wire [        8:0] cos_next_addr = 9'd256 - {1'b0, index};
  wire [        8:0] cos_base_addr = fraction_zero ? cos_next_addr : {1'b0, ~index};

  // TABLE READ
  wire [TABLE_W-1:0] sin_base;
  wire [TABLE_W-1:0] cos_base;
  /* verilator lint_off UNUSEDSIGNAL */  // only the low bits feed the step
  wire [TABLE_W-1:0] sin_next;
  wire [TABLE_W-1:0] cos_next;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [        1:0] quadrant_read_reg;
  reg  [        1:0] fraction_read_reg;

  bcpr_sine_rom u_sin_base_rom (
      .clk  (clk),
      .addr (sin_base_addr),
      .value(sin_base)
  );

  bcpr_sine_rom u_sin_next_rom (
      .clk  (clk),
      .addr (sin_next_addr),
      .value(sin_next)
  );

  bcpr_sine_rom u_cos_base_rom (
      .clk  (clk),
      .addr (cos_base_addr),
      .value(cos_base)
  );

  bcpr_sine_rom u_cos_next_rom (
      .clk  (clk),
      .addr (cos_next_addr),
      .value(cos_next)
  );

  always @(posedge clk) begin
    quadrant_read_reg <= quadrant;
    fraction_read_reg <= fraction;
  end

  // TABLE STEPS
  reg  [TABLE_W-1:0] sin_base_step_reg;
  reg  [TABLE_W-1:0] cos_base_step_reg;
  reg  [ STEP_W-1:0] sin_step_reg;
  reg  [ STEP_W-1:0] cos_step_reg;
  reg  [        1:0] quadrant_step_reg;
  reg  [        1:0] fraction_step_reg;

  // Adjacent entries differ by less than 256, so the low eight bits of
  // each entry give the exact step.
  wire [ STEP_W-1:0] sin_difference = sin_next[STEP_W-1:0] - sin_base[STEP_W-1:0];
  wire [ STEP_W-1:0] cos_difference = cos_next[STEP_W-1:0] - cos_base[STEP_W-1:0];

  always @(posedge clk) begin
    sin_base_step_reg <= sin_base;
    cos_base_step_reg <= cos_base;
    sin_step_reg      <= sin_difference;
    cos_step_reg      <= cos_difference;
    quadrant_step_reg <= quadrant_read_reg;
    fraction_step_reg <= fraction_read_reg;
  end

  // STEP TIMES WEIGHT
  // The weight is the fraction for the sine and 4 - fraction for the cosine.
  wire [1:0] sin_weight = fraction_step_reg;
  wire [1:0] cos_weight = {fraction_step_reg[1] ^ fraction_step_reg[0], fraction_step_reg[0]};
  wire [PRODUCT_W-1:0] sin_step_once = {2'b00, sin_step_reg};
  wire [PRODUCT_W-1:0] sin_step_twice = {1'b0, sin_step_reg, 1'b0};
  wire [PRODUCT_W-1:0] cos_step_once = {2'b00, cos_step_reg};
  wire [PRODUCT_W-1:0] cos_step_twice = {1'b0, cos_step_reg, 1'b0};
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
    sin_base_product_reg <= sin_base_step_reg;
    cos_base_product_reg <= cos_base_step_reg;
    sin_product_reg      <= sin_term_high + sin_term_low;
    cos_product_reg      <= cos_term_high + cos_term_low;
    quadrant_product_reg <= quadrant_step_reg;
  end

  // INTERPOLATION
  // rne(p / 4) added to the base is (4 base + p + 1 + p[2]) / 4, and the
  // constant 1 + p[2] fills the two free low bits of 4 base without a carry.
  /* verilator lint_off UNUSEDSIGNAL */  // the two fraction bits only carry
  wire [SUM_W-1:0] sin_sum = {
    sin_base_product_reg, sin_product_reg[2], ~sin_product_reg[2]
  } + {{(SUM_W - PRODUCT_W) {1'b0}}, sin_product_reg};
  wire [SUM_W-1:0] cos_sum = {
    cos_base_product_reg, cos_product_reg[2], ~cos_product_reg[2]
  } + {{(SUM_W - PRODUCT_W) {1'b0}}, cos_product_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [TABLE_W-1:0] sin_value_reg;
  reg [TABLE_W-1:0] cos_value_reg;
  reg [1:0] quadrant_value_reg;

  always @(posedge clk) begin
    sin_value_reg      <= sin_sum[SUM_W-1:2];
    cos_value_reg      <= cos_sum[SUM_W-1:2];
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

  always @(posedge clk) begin
    cos_out <= cos_negate ? -cos_magnitude : cos_magnitude;
    sin_out <= sin_negate ? -sin_magnitude : sin_magnitude;
  end

endmodule
