// Carry-propagate add of a sum and carry pair, split over two stages
`include "bcpr_defines.vh"

module bcpr_wiener_add #(
    parameter integer WIDTH = 35
) (
    input  wire               clk,
    input  wire [2*WIDTH-1:0] pair,  // registered, carry high
    output wire [  WIDTH-1:0] sum
);

  // The low half is added first, because the whole width does not fit one
  // cycle.
  localparam integer LOW_W = WIDTH / 2;
  localparam integer HIGH_W = WIDTH - LOW_W;

  wire [ WIDTH-1:0] pair_sum = pair[WIDTH-1:0];
  wire [ WIDTH-1:0] pair_carry = pair[2*WIDTH-1:WIDTH];
  reg  [   LOW_W:0] low_reg;  // with its carry out
  reg  [HIGH_W-1:0] high_sum_reg;
  reg  [HIGH_W-1:0] high_carry_reg;
  reg  [ WIDTH-1:0] sum_reg;

  always @(posedge clk) begin
    low_reg <= {1'b0, pair_sum[LOW_W-1:0]} + {1'b0, pair_carry[LOW_W-1:0]};
    high_sum_reg <= pair_sum[WIDTH-1:LOW_W];
    high_carry_reg <= pair_carry[WIDTH-1:LOW_W];
    sum_reg <= {
      high_sum_reg + high_carry_reg + {{(HIGH_W - 1) {1'b0}}, low_reg[LOW_W]}, low_reg[LOW_W-1:0]
    };
  end

  assign sum = sum_reg;

endmodule
