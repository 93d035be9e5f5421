// Sequencing of one elastic delay-feedback inverse FFT stage
`include "bcpr_shared_defines.vh"

module bcpr_fft_dit_ctrl #(
    parameter integer HALF_BEATS = 256,  // half-span in beats
    parameter integer OFFSET_W   = 1     // top bits of the beat offset given out
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                ev_valid,     // beat at the butterfly
    output wire                second_half,  // a beat at the butterfly is a second operand
    output wire [OFFSET_W-1:0] offset,       // top bits of its beat within the half-span
    output wire                take          // the delay head leaves and a result is formed
);

  localparam integer HALF_BIT = $clog2(HALF_BEATS);
  localparam integer COUNT_W = HALF_BIT + 1;
  localparam integer HALF_MASK_INT = HALF_BEATS - 1;
  localparam integer HALF_BEATS_INT = HALF_BEATS;
  localparam [COUNT_W-1:0] HALF_MASK = HALF_MASK_INT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] DRAIN_BEATS = HALF_BEATS_INT[COUNT_W-1:0];

  reg  [COUNT_W-1:0] beat_reg;  // beat within the group of two half-spans
  reg  [COUNT_W-1:0] drain_count_reg;

  // BEAT POSITION
  wire               ev_second = ev_valid && second_half;
  wire               group_end = ev_second && ((beat_reg & HALF_MASK) == HALF_MASK);

  assign second_half = beat_reg[HALF_BIT];

  generate
    if (HALF_BIT >= OFFSET_W) begin : g_offset
      assign offset = beat_reg[HALF_BIT-1-:OFFSET_W];
    end else begin : g_no_offset
      assign offset = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= {COUNT_W{1'b0}};
    end else if (ev_valid) begin
      beat_reg <= beat_reg + 1'b1;
    end
  end

  // TAIL DRAIN
  // The differences of a group leave one per cycle from the cycle after its
  // last second operand, whether or not new beats arrive meanwhile.
  wire drain = |drain_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_count_reg <= {COUNT_W{1'b0}};
    end else if (group_end) begin
      drain_count_reg <= DRAIN_BEATS;
    end else if (drain) begin
      drain_count_reg <= drain_count_reg - 1'b1;
    end
  end

  assign take = ev_second || drain;

endmodule
