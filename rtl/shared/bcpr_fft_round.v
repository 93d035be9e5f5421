// Convergent rounding by a power of two followed by saturation
`include "bcpr_shared_defines.vh"

module bcpr_fft_round #(
    parameter integer IN_W  = 36,
    parameter integer SHIFT = 15,
    parameter integer OUT_W = 18
) (
    input  wire signed [ IN_W-1:0] value,
    output wire signed [OUT_W-1:0] result
);

  localparam integer FLOOR_W = IN_W - SHIFT;
  localparam integer SUM_W = FLOOR_W + 1;
  // TIES TO EVEN
  wire signed [FLOOR_W-1:0] floor_part = value[IN_W-1:SHIFT];
  wire guard = value[SHIFT-1];
  wire sticky;

  generate
    if (SHIFT > 1) begin : g_sticky
      assign sticky = |value[SHIFT-2:0];
    end else begin : g_no_sticky
      assign sticky = 1'b0;
    end
  endgenerate

  wire round_up = guard & (sticky | floor_part[0]);
  wire signed [SUM_W-1:0] rounded = {floor_part[FLOOR_W-1], floor_part} +
      {{(SUM_W - 1) {1'b0}}, round_up};

  // SATURATION
  // The range check looks at the bits above the output sign instead of
  // comparing, which keeps a second carry chain out of the rounding stage.
  generate
    if (SUM_W > OUT_W) begin : g_saturate
      wire [SUM_W-OUT_W:0] top_bits = rounded[SUM_W-1:OUT_W-1];
      wire in_range = (&top_bits) | ~(|top_bits);
      wire negative = rounded[SUM_W-1];
      assign result = in_range ? rounded[OUT_W-1:0] : {negative, {(OUT_W - 1) {~negative}}};
    end else begin : g_fits
      assign result = {{(OUT_W - SUM_W) {rounded[SUM_W-1]}}, rounded};
    end
  endgenerate

endmodule
