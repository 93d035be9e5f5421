// Sequencing of one elastic delay-feedback FFT stage
`include "bcpr_defines.vh"

module bcpr_fft_sdf_ctrl #(
    parameter integer LANES      = 4,
    parameter integer HALF_BEATS = 256,                                       // half-span in beats
    parameter integer INDEX_W    = (HALF_BEATS > 1) ? $clog2(HALF_BEATS) : 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               ev_valid,     // beat at the butterfly
    output wire               second_half,  // the next beat would be a second operand
    output wire               drain,        // a stored difference leaves
    output wire [INDEX_W-1:0] drain_index,  // its beat within the half-span
    output wire               out_valid,
    output wire               out_first,
    output wire               out_last
);

  localparam integer BLOCK_BEATS = `BCPR_NFFT / LANES;
  localparam integer BEAT_W = $clog2(BLOCK_BEATS);
  localparam integer HALF_BIT = $clog2(HALF_BEATS);
  localparam integer COUNT_W = HALF_BIT + 1;
  localparam integer HALF_MASK_INT = HALF_BEATS - 1;
  localparam integer HALF_BEATS_INT = HALF_BEATS;
  localparam [BEAT_W-1:0] HALF_MASK = HALF_MASK_INT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] FIRST_SECOND = HALF_BEATS_INT[BEAT_W-1:0];
  localparam [COUNT_W-1:0] DRAIN_BEATS = HALF_BEATS_INT[COUNT_W-1:0];

  reg  [ BEAT_W-1:0] beat_reg;
  reg  [COUNT_W-1:0] drain_count_reg;
  reg  [INDEX_W-1:0] drain_index_reg;
  reg                drain_final_reg;

  // BEAT POSITION
  wire               ev_second;  // beat is the second operand
  wire               group_end = ev_second && ((beat_reg & HALF_MASK) == HALF_MASK);
  wire               block_end = ev_second && (&beat_reg);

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
  assign drain = |drain_count_reg;
  assign drain_index = drain_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_count_reg <= {COUNT_W{1'b0}};
      drain_index_reg <= {INDEX_W{1'b0}};
      drain_final_reg <= 1'b0;
    end else if (group_end) begin
      drain_count_reg <= DRAIN_BEATS;
      drain_index_reg <= {INDEX_W{1'b0}};
      drain_final_reg <= block_end;
    end else if (drain) begin
      drain_count_reg <= drain_count_reg - 1'b1;
      drain_index_reg <= drain_index_reg + 1'b1;
    end
  end

  // OUTPUT MARKERS
  assign out_valid = ev_second || drain;
  assign out_first = ev_second && (beat_reg == FIRST_SECOND);
  assign out_last = drain && (drain_count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}) && drain_final_reg;

endmodule
