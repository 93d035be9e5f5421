// Wiener estimate of one component: 40 real taps times complex estimates
`include "bcpr_defines.vh"

module bcpr_wiener_mac (
    input  wire                        clk,
    input  wire [  40*`BCPR_TAP_W-1:0] taps,       // registered, c' x 5 + slot
    input  wire [40*2*`BCPR_EST_W-1:0] estimates,  // registered, real low
    output wire [  2*`BCPR_VHAT_W-1:0] vhat        // real low
);

  localparam integer TERMS = 40;
  localparam integer TAP_W = `BCPR_TAP_W;
  localparam integer EST_W = `BCPR_EST_W;
  localparam integer PRODUCT_W = TAP_W + EST_W;
  localparam integer ACC_W = PRODUCT_W + 6;
  localparam integer VHAT_W = `BCPR_VHAT_W;
  localparam integer SHIFT = 14;
  localparam integer QUOTIENT_W = ACC_W - SHIFT;
  localparam signed [QUOTIENT_W-1:0] VHAT_MAX = (1 << (VHAT_W - 1)) - 1;

  // PRODUCTS
  // Each product is an AND array, one row per estimate bit, reduced to a
  // registered carry-save pair at the width of the sum. The pairs then
  // join one tree, so no product has a carry-propagate add of its own. The
  // sign bit of the estimate subtracts its row, as the inverted row and a
  // row holding 1.
  localparam integer ROWS = EST_W + 1;

  wire [2*TERMS*ACC_W-1:0] real_pairs;
  wire [2*TERMS*ACC_W-1:0] imag_pairs;

  genvar term;
  genvar row;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire [ACC_W-1:0] tap = {
        {(ACC_W - TAP_W) {taps[TAP_W*term+TAP_W-1]}}, taps[TAP_W*term+:TAP_W]
      };
      wire [EST_W-1:0] est_real = estimates[2*EST_W*term+:EST_W];
      wire [EST_W-1:0] est_imag = estimates[2*EST_W*term+EST_W+:EST_W];
      wire [ROWS*ACC_W-1:0] real_rows;
      wire [ROWS*ACC_W-1:0] imag_rows;

      for (row = 0; row < EST_W - 1; row = row + 1) begin : g_row
        assign real_rows[ACC_W*row+:ACC_W] = est_real[row] ? (tap << row) : {ACC_W{1'b0}};
        assign imag_rows[ACC_W*row+:ACC_W] = est_imag[row] ? (tap << row) : {ACC_W{1'b0}};
      end

      assign real_rows[ACC_W*(EST_W-1)+:ACC_W] = est_real[EST_W-1] ? ~(tap << (EST_W - 1)) :
          {ACC_W{1'b0}};
      assign imag_rows[ACC_W*(EST_W-1)+:ACC_W] = est_imag[EST_W-1] ? ~(tap << (EST_W - 1)) :
          {ACC_W{1'b0}};
      assign real_rows[ACC_W*EST_W+:ACC_W] = {{(ACC_W - 1) {1'b0}}, est_real[EST_W-1]};
      assign imag_rows[ACC_W*EST_W+:ACC_W] = {{(ACC_W - 1) {1'b0}}, est_imag[EST_W-1]};

      bcpr_wiener_csa #(
          .COUNT           (ROWS),
          .WIDTH           (ACC_W),
          .LEVELS_PER_STAGE(ROWS)
      ) u_real_product (
          .clk     (clk),
          .operands(real_rows),
          .pair    (real_pairs[2*ACC_W*term+:2*ACC_W])
      );

      bcpr_wiener_csa #(
          .COUNT           (ROWS),
          .WIDTH           (ACC_W),
          .LEVELS_PER_STAGE(ROWS)
      ) u_imag_product (
          .clk     (clk),
          .operands(imag_rows),
          .pair    (imag_pairs[2*ACC_W*term+:2*ACC_W])
      );
    end
  endgenerate

  // SUMS
  // The tree takes 2^13 as one more operand, so that its sum divided by
  // 2^14 is rounded half up. A tie then shows as 14 zero bits and is moved
  // to the even neighbour, which gives rne(acc / 2^14) without another add.
  localparam [ACC_W-1:0] HALF = 1 << (SHIFT - 1);

  wire [2*ACC_W-1:0] real_pair;
  wire [2*ACC_W-1:0] imag_pair;
  wire [  ACC_W-1:0] real_sum;
  wire [  ACC_W-1:0] imag_sum;

  bcpr_wiener_csa #(
      .COUNT(2 * TERMS + 1),
      .WIDTH(ACC_W)
  ) u_real_tree (
      .clk     (clk),
      .operands({HALF, real_pairs}),
      .pair    (real_pair)
  );

  bcpr_wiener_csa #(
      .COUNT(2 * TERMS + 1),
      .WIDTH(ACC_W)
  ) u_imag_tree (
      .clk     (clk),
      .operands({HALF, imag_pairs}),
      .pair    (imag_pair)
  );

  bcpr_wiener_add #(
      .WIDTH(ACC_W)
  ) u_real_add (
      .clk (clk),
      .pair(real_pair),
      .sum (real_sum)
  );

  bcpr_wiener_add #(
      .WIDTH(ACC_W)
  ) u_imag_add (
      .clk (clk),
      .pair(imag_pair),
      .sum (imag_sum)
  );

  // TIES TO EVEN AND CLAMP TO +-32767
  function [VHAT_W-1:0] round_clamp;
    input [ACC_W-1:0] sum;
    reg signed [QUOTIENT_W-1:0] quotient;
    begin
      quotient = sum[ACC_W-1:SHIFT];
      if (sum[SHIFT-1:0] == {SHIFT{1'b0}}) begin
        quotient[0] = 1'b0;
      end
      if (quotient > VHAT_MAX) begin
        round_clamp = VHAT_MAX[VHAT_W-1:0];
      end else if (quotient < -VHAT_MAX) begin
        round_clamp = -VHAT_MAX[VHAT_W-1:0];
      end else begin
        round_clamp = quotient[VHAT_W-1:0];
      end
    end
  endfunction

  reg [2*VHAT_W-1:0] vhat_reg;

  always @(posedge clk) begin
    vhat_reg <= {round_clamp(imag_sum), round_clamp(real_sum)};
  end

  assign vhat = vhat_reg;

endmodule
