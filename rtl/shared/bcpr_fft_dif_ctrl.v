// Sequencing of one forward delay-feedback stage, with the output position
`include "bcpr_shared_defines.vh"

module bcpr_fft_dif_ctrl #(
    parameter integer LANES      = 4,
    parameter integer HALF_BEATS = 256,                        // half-span in beats
    parameter integer BEAT_W     = $clog2(`BCPR_NFFT / LANES)
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              ev_valid,     // beat at the butterfly
    output wire              second_half,  // the next beat would be a second operand
    output wire              out_valid,
    output wire [BEAT_W-1:0] out_beat      // block position of the operand that leaves
);

  localparam integer HALF_BIT = $clog2(HALF_BEATS);
  localparam integer COUNT_W = HALF_BIT + 1;
  localparam integer HALF_MASK_INT = HALF_BEATS - 1;
  localparam integer HALF_BEATS_INT = HALF_BEATS;
  localparam [BEAT_W-1:0] HALF_MASK = HALF_MASK_INT[BEAT_W-1:0];
  localparam [COUNT_W-1:0] DRAIN_BEATS = HALF_BEATS_INT[COUNT_W-1:0];

  reg  [ BEAT_W-1:0] beat_reg;
  reg  [ BEAT_W-1:0] out_beat_reg;
  reg  [COUNT_W-1:0] drain_count_reg;

  // BEAT POSITION
  wire               ev_second;  // beat is the second operand
  wire               group_end = ev_second && ((beat_reg & HALF_MASK) == HALF_MASK);

  assign second_half = beat_reg[HALF_BIT];
  assign ev_second   = ev_valid && second_half;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= {BEAT_W{1'b0}};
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

  // OUTPUT POSITION
  // Sums of a group leave before its differences and groups leave in order,
  // so operands leave in position order.
  assign out_valid = ev_second || drain;
  assign out_beat  = out_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_beat_reg <= {BEAT_W{1'b0}};
    end else if (out_valid) begin
      out_beat_reg <= out_beat_reg + 1'b1;
    end
  end

endmodule
