// Two-stage final add, convergent rounding and saturation of a carry-save pair
`include "bceq_defines.vh"

module bceq_mimo_round #(
    parameter integer IN_W  = 34,
    parameter integer SHIFT = 14,
    parameter integer OUT_W = 10
) (
    input  wire                    clk,
    input  wire signed [ IN_W-1:0] sum,
    input  wire signed [ IN_W-1:0] carry,
    output wire signed [OUT_W-1:0] value   // two cycles after sum and carry
);

  localparam integer Q_W = IN_W - SHIFT;
  localparam [IN_W-1:0] HALF = {{(IN_W - 1) {1'b0}}, 1'b1} << (SHIFT - 1);
  localparam signed [Q_W-1:0] MAX_VALUE = {{(Q_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}};
  localparam signed [Q_W-1:0] MIN_VALUE = {{(Q_W - OUT_W + 1) {1'b1}}, {(OUT_W - 1) {1'b0}}};

  // FINAL ADD WITH THE HALF
  reg [IN_W-1:0] total_reg;

  always @(posedge clk) begin
    total_reg <= sum + carry + HALF;
  end

  // TIES TO EVEN AND SATURATION
  // A tie leaves the low bits of total at zero and the quotient one above
  // the lower neighbour, so clearing the quotient's LSB picks the even one.
  wire                    tie = total_reg[SHIFT-1:0] == {SHIFT{1'b0}};
  wire signed [  Q_W-1:0] quotient = $signed({total_reg[IN_W-1:SHIFT+1], total_reg[SHIFT] & ~tie});
  reg signed  [OUT_W-1:0] value_reg;

  always @(posedge clk) begin
    if (quotient > MAX_VALUE) begin
      value_reg <= MAX_VALUE[OUT_W-1:0];
    end else if (quotient < MIN_VALUE) begin
      value_reg <= MIN_VALUE[OUT_W-1:0];
    end else begin
      value_reg <= quotient[OUT_W-1:0];
    end
  end

  assign value = value_reg;

endmodule
