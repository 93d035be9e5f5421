// Carry-save final add with convergent rounding and saturation
module bcpr_fd_round #(
    parameter integer IN_W    = 38,
    parameter integer SHIFT   = 7,
    parameter integer OUT_W   = 24,
    parameter integer SPLIT_W = 19  // bits of the first add, above SHIFT
) (
    input wire clk,

    input  wire [ IN_W-1:0] sum,
    input  wire [ IN_W-1:0] carry,
    output wire [OUT_W-1:0] result  // two cycles after sum and carry
);

  localparam integer HIGH_W = IN_W - SPLIT_W;
  localparam integer QUOTIENT_W = IN_W - SHIFT;
  localparam [SPLIT_W:0] HALF = 1 << (SHIFT - 1);

  // LOW ADD
  // Half a step is added here, so the quotient is the rounded value except on
  // a tie, where the low bits come out zero and an odd quotient is one too
  // high.
  wire [SPLIT_W:0] low_total = {1'b0, sum[SPLIT_W-1:0]} + {1'b0, carry[SPLIT_W-1:0]} + HALF;

  reg [SPLIT_W-SHIFT-1:0] low_quotient_reg;
  reg low_carry_reg;
  reg tie_reg;
  reg [HIGH_W-1:0] high_sum_reg;
  reg [HIGH_W-1:0] high_carry_reg;

  always @(posedge clk) begin
    low_quotient_reg <= low_total[SPLIT_W-1:SHIFT];
    low_carry_reg    <= low_total[SPLIT_W];
    tie_reg          <= (low_total[SHIFT-1:0] == {SHIFT{1'b0}});
    high_sum_reg     <= sum[IN_W-1:SPLIT_W];
    high_carry_reg   <= carry[IN_W-1:SPLIT_W];
  end

  // HIGH ADD AND SATURATION
  // Clearing the low bit on a tie never crosses a limit, so the saturation
  // test reads the quotient before it.
  wire [HIGH_W-1:0] low_carry = {{(HIGH_W - 1) {1'b0}}, low_carry_reg};
  wire [HIGH_W-1:0] high_total = high_sum_reg + high_carry_reg + low_carry;
  wire [QUOTIENT_W-1:0] quotient = {high_total, low_quotient_reg};
  wire high_ones = &quotient[QUOTIENT_W-1:OUT_W-1];
  wire high_zeros = ~|quotient[QUOTIENT_W-1:OUT_W-1];
  reg [OUT_W-1:0] result_reg;

  always @(posedge clk) begin
    if (high_ones || high_zeros) begin
      result_reg <= {quotient[OUT_W-1:1], quotient[0] && !tie_reg};
    end else begin
      result_reg <= {quotient[QUOTIENT_W-1], {(OUT_W - 1) {!quotient[QUOTIENT_W-1]}}};
    end
  end

  assign result = result_reg;

endmodule
