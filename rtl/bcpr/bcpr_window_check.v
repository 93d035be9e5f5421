// Window legality and stage-1 output range of an admitted segment
`include "bcpr_defines.vh"

module bcpr_window_check #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    input wire        check_start,   // one cycle after admission
    input wire        s1_en,
    input wire        s2_en,
    input wire        p32,
    input wire        nd5,
    input wire [10:0] window_start,
    input wire [10:0] window_len,
    input wire [ 4:0] phase,

    output wire        check_done,
    output wire        legal,
    output wire [10:0] first_s2,     // m and e when stage 2 runs
    output wire [10:0] last_s2,
    output wire [10:0] first_plain,  // m and e otherwise
    output wire [10:0] last_plain
);

  localparam integer LANE_MASK_INT = LANES - 1;
  localparam [10:0] LANE_MASK = LANE_MASK_INT[10:0];
  localparam integer SW = 14;  // signed sample positions
  localparam [SW-1:0] VALID_FIRST = `BCPR_VALID_FIRST;
  localparam [SW-1:0] VALID_LAST = `BCPR_VALID_LAST;

  // STAGE VALIDS
  reg [4:0] stage_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= 5'd0;
    end else begin
      stage_reg <= {stage_reg[3:0], check_start};
    end
  end

  // STAGE 1: OFFSETS
  // n(k) = floor((k - phi + P/2) / P); the end uses k = s + W - 1.
  wire [SW-1:0] half_period = p32 ? 14'd16 : 14'd8;
  wire [SW-1:0] phase_wide = {9'd0, phase};
  reg  [SW-1:0] offset_start_reg;
  reg  [SW-1:0] offset_end_reg;
  reg  [SW-1:0] start_plus_len_reg;

  always @(posedge clk) begin
    if (check_start) begin
      offset_start_reg   <= half_period - phase_wide;
      offset_end_reg     <= half_period + ~phase_wide;
      start_plus_len_reg <= {3'd0, window_start} + {3'd0, window_len};
    end
  end

  // STAGE 2: SHIFTED POSITIONS AND WINDOW END
  reg [SW-1:0] shifted_start_reg;
  reg [SW-1:0] shifted_end_reg;
  reg [SW-1:0] window_end_reg;

  always @(posedge clk) begin
    if (stage_reg[0]) begin
      shifted_start_reg <= {3'd0, window_start} + offset_start_reg;
      shifted_end_reg   <= start_plus_len_reg + offset_end_reg;
      window_end_reg    <= start_plus_len_reg - 1'b1;
    end
  end

  // STAGE 3: PILOT NUMBERS OF THE OUTER ESTIMATES
  wire signed [SW-1:0] pilot_start = p32 ? ($signed(
      shifted_start_reg
  ) >>> 5) : ($signed(
      shifted_start_reg
  ) >>> 4);
  wire signed [SW-1:0] pilot_end = p32 ? ($signed(
      shifted_end_reg
  ) >>> 5) : ($signed(
      shifted_end_reg
  ) >>> 4);
  wire signed [SW-1:0] half_span = nd5 ? 14'sd2 : 14'sd1;
  reg signed [SW-1:0] pilot_low_reg;
  reg signed [SW-1:0] pilot_high_reg;

  always @(posedge clk) begin
    if (stage_reg[1]) begin
      pilot_low_reg  <= pilot_start - half_span;
      pilot_high_reg <= pilot_end + half_span;
    end
  end

  // STAGE 4: PILOT POSITIONS
  reg signed [SW-1:0] position_low_reg;
  reg signed [SW-1:0] position_high_reg;

  always @(posedge clk) begin
    if (stage_reg[2]) begin
      position_low_reg <= $signed(phase_wide) + (p32 ? pilot_low_reg <<< 5 : pilot_low_reg <<< 4);
      position_high_reg <= $signed(
          phase_wide
      ) + (p32 ? pilot_high_reg <<< 5 : pilot_high_reg <<< 4);
    end
  end

  // STAGE 5: COMPARISONS
  reg legal_reg;

  wire phase_ok = p32 || !phase[4];
  wire s2_ok = phase_ok && (position_low_reg >= $signed(
      VALID_FIRST
  )) && (position_high_reg <= $signed(
      VALID_LAST
  ));
  wire s1_ok = ({3'd0, window_start} >= VALID_FIRST) && (window_end_reg <= VALID_LAST);

  always @(posedge clk) begin
    if (stage_reg[3]) begin
      legal_reg <= s2_en ? s2_ok : (s1_en ? s1_ok : 1'b1);
    end
  end

  assign check_done = stage_reg[4];
  assign legal = legal_reg;
  assign first_s2 = position_low_reg[10:0] & ~LANE_MASK;
  assign last_s2 = position_high_reg[10:0];
  assign first_plain = window_start & ~LANE_MASK;
  assign last_plain = window_end_reg[10:0];

endmodule
