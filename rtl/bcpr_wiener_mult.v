// Signed multiplier over three stages: AND array into a carry-save tree, split final add
`include "bcpr_defines.vh"

module bcpr_wiener_mult #(
    parameter integer A_W = 16,
    parameter integer B_W = 13,
    parameter integer PRODUCT_W = A_W + B_W
) (
    input  wire                 clk,
    input  wire [      A_W-1:0] a,       // registered
    input  wire [      B_W-1:0] b,       // registered
    output wire [PRODUCT_W-1:0] product
);

  // PARTIAL PRODUCTS
  // Rows 0 to B_W - 2 add a 2^i for each set bit of b. The sign bit of b
  // subtracts a 2^(B_W - 1), as its inverted row plus one more row holding 1.
  localparam integer ROWS = B_W + 1;

  wire [PRODUCT_W-1:0] a_wide = {{(PRODUCT_W - A_W) {a[A_W-1]}}, a};
  wire [ROWS*PRODUCT_W-1:0] rows;

  genvar row;
  generate
    for (row = 0; row < B_W - 1; row = row + 1) begin : g_row
      assign rows[PRODUCT_W*row+:PRODUCT_W] = b[row] ? (a_wide << row) : {PRODUCT_W{1'b0}};
    end
  endgenerate

  assign rows[PRODUCT_W*(B_W-1)+:PRODUCT_W] = b[B_W-1] ? ~(a_wide << (B_W - 1)) : {PRODUCT_W{1'b0}};
  assign rows[PRODUCT_W*B_W+:PRODUCT_W] = {{(PRODUCT_W - 1) {1'b0}}, b[B_W-1]};

  /* verilator lint_off PINCONNECTEMPTY */
  bcpr_wiener_csa #(
      .COUNT           (ROWS),
      .WIDTH           (PRODUCT_W),
      .LEVELS_PER_STAGE(ROWS)
  ) u_tree (
      .clk     (clk),
      .operands(rows),
      .pair    (),
      .sum     (product)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
