// CMA or radius-directed error of one output symbol
`include "bceq_defines.vh"

module bceq_adapt_error (
    input wire clk,

    input wire [`BCEQ_OUT_SAMPLE_W-1:0] symbol,  // y, I low

    // TABLES OF THE SYMBOL'S BANK, ONE CYCLE LATER
    input wire [`BCEQ_RINGS*`BCEQ_R2_W-1:0] thresholds,
    input wire [           `BCEQ_RINGS-1:0] ring_enable, // rings below the count

    // TWO CYCLES LATER
    input wire [`BCEQ_RINGS*`BCEQ_R2_W-1:0] radii,
    input wire [           `BCEQ_RINGS-1:0] last_ring,   // one-hot, count - 1
    input wire [            `BCEQ_R2_W-1:0] cma_radius,
    input wire                              rde,

    output wire [2*`BCEQ_ERR_W-1:0] error  // six cycles after symbol, I low
);

  localparam integer YW = `BCEQ_Y_W;
  localparam integer SQ_W = 2 * YW - 1;
  localparam integer R2_W = `BCEQ_R2_W;
  localparam integer D_W = R2_W + 2;
  localparam integer PRODUCT_W = 32;
  localparam integer RINGS = `BCEQ_RINGS;

  // SQUARES
  wire signed [  YW-1:0] y_re = symbol[0+:YW];
  wire signed [  YW-1:0] y_im = symbol[YW+:YW];
  // a square is never negative, so its sign bit is unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*YW-1:0] square_re = y_re * y_re;
  wire signed [2*YW-1:0] square_im = y_im * y_im;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [SQ_W-1:0] square_re_reg;
  reg         [SQ_W-1:0] square_im_reg;
  reg         [2*YW-1:0] y1_reg;

  always @(posedge clk) begin
    square_re_reg <= square_re[SQ_W-1:0];
    square_im_reg <= square_im[SQ_W-1:0];
    y1_reg        <= symbol;
  end

  // ENERGY AND RING COMPARES
  wire [R2_W-1:0] energy = {1'b0, square_re_reg} + {1'b0, square_im_reg};
  reg [R2_W-1:0] energy_reg;
  reg [RINGS-1:0] below_reg;
  reg [2*YW-1:0] y2_reg;

  integer ring;
  always @(posedge clk) begin
    energy_reg <= energy;
    y2_reg     <= y1_reg;
    for (ring = 0; ring < RINGS; ring = ring + 1) begin
      below_reg[ring] <= ring_enable[ring] && (energy < thresholds[R2_W*ring+:R2_W]);
    end
  end

  // RING SELECT AND DISTANCE
  reg [RINGS-1:0] chosen;
  reg [R2_W-1:0] ring_radius;

  integer lower;
  always @(*) begin
    chosen = below_reg == {RINGS{1'b0}} ? last_ring : {RINGS{1'b0}};
    for (ring = 0; ring < RINGS; ring = ring + 1) begin
      if (below_reg[ring]) begin
        chosen[ring] = 1'b1;
        for (lower = 0; lower < ring; lower = lower + 1) begin
          if (below_reg[lower]) begin
            chosen[ring] = 1'b0;
          end
        end
      end
    end
    ring_radius = {R2_W{1'b0}};
    for (ring = 0; ring < RINGS; ring = ring + 1) begin
      ring_radius = ring_radius | (radii[R2_W*ring+:R2_W] & {R2_W{chosen[ring]}});
    end
  end

  wire [R2_W-1:0] target = rde ? ring_radius : cma_radius;
  reg signed [D_W-1:0] distance_reg;
  reg [2*YW-1:0] y3_reg;

  always @(posedge clk) begin
    distance_reg <= $signed({2'b00, target}) - $signed({2'b00, energy_reg});
    y3_reg       <= y2_reg;
  end

  // ERROR PRODUCTS
  wire signed [YW-1:0] y3_re = y3_reg[0+:YW];
  wire signed [YW-1:0] y3_im = y3_reg[YW+:YW];
  reg signed [PRODUCT_W-1:0] product_re_reg;
  reg signed [PRODUCT_W-1:0] product_im_reg;

  always @(posedge clk) begin
    product_re_reg <= y3_re * distance_reg;
    product_im_reg <= y3_im * distance_reg;
  end

  // ROUNDING AND SATURATION
  wire [`BCEQ_ERR_W-1:0] error_re;
  wire [`BCEQ_ERR_W-1:0] error_im;

  bceq_mimo_round #(
      .IN_W (PRODUCT_W),
      .SHIFT(`BCEQ_ERR_SHIFT),
      .OUT_W(`BCEQ_ERR_W)
  ) u_real_round (
      .clk  (clk),
      .sum  (product_re_reg),
      .carry({PRODUCT_W{1'b0}}),
      .value(error_re)
  );

  bceq_mimo_round #(
      .IN_W (PRODUCT_W),
      .SHIFT(`BCEQ_ERR_SHIFT),
      .OUT_W(`BCEQ_ERR_W)
  ) u_imag_round (
      .clk  (clk),
      .sum  (product_im_reg),
      .carry({PRODUCT_W{1'b0}}),
      .value(error_im)
  );

  assign error = {error_im, error_re};

endmodule
