// Convergent rounding by a power of two followed by saturation
`include "bcpr_defines.vh"

module bcpr_fd_round #(
    parameter integer IN_W  = 38,
    parameter integer SHIFT = 7,
    parameter integer OUT_W = 24
) (
    input  wire [ IN_W-1:0] value,
    output wire [OUT_W-1:0] result
);

  localparam integer QUOTIENT_W = IN_W - SHIFT;
  localparam integer SUM_W = QUOTIENT_W + 1;

  // ROUND HALF TO EVEN
  wire [QUOTIENT_W-1:0] quotient = value[IN_W-1:SHIFT];
  wire                  half = value[SHIFT-1];
  wire                  sticky;
  wire                  round_up;

  generate
    if (SHIFT > 1) begin : g_sticky
      assign sticky = |value[SHIFT-2:0];
    end else begin : g_no_sticky
      assign sticky = 1'b0;
    end
  endgenerate

  assign round_up = half && (sticky || quotient[0]);

  wire [SUM_W-1:0] rounded = {quotient[QUOTIENT_W-1], quotient} + {{(SUM_W - 1) {1'b0}}, round_up};

  // SATURATION
  wire high_ones = &rounded[SUM_W-1:OUT_W-1];
  wire high_zeros = ~|rounded[SUM_W-1:OUT_W-1];

  assign result = (high_ones || high_zeros) ? rounded[OUT_W-1:0] :
      {rounded[SUM_W-1], {(OUT_W - 1) {!rounded[SUM_W-1]}}};

endmodule
