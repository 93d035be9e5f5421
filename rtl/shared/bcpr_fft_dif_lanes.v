// Forward radix-2 stage whose butterflies lie inside one beat
`include "bcpr_shared_defines.vh"

module bcpr_fft_dif_lanes #(
    parameter integer LANES = 4,
    parameter integer W     = `BCPR_FFT_W,
    parameter integer STAGE = 10            // in the last group, half-span below LANES
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_valid,
    input  wire [LANES*2*W-1:0] s_data,
    input  wire                 s_first,
    input  wire                 s_last,
    output wire                 m_valid,
    output wire [LANES*2*W-1:0] m_data,
    output wire                 m_first,
    output wire                 m_last
);

  localparam integer HALF = (`BCPR_NFFT / 2) >> STAGE;
  localparam integer LANE_BITS = $clog2(LANES);
  localparam integer SUM_W = W + 1;
  localparam integer PAIRS = LANES / 2;
  // The last group spans 8 points. Its first stage (8) leaves -j, the second
  // (9) folds it and carries the W8 factors, and the third (10) folds the -j
  // that the second left.
  localparam integer PHASE = STAGE % 4;
  localparam integer USE_ROTATE = (PHASE == 1) ? 1 : 0;
  localparam integer LATENCY = (USE_ROTATE != 0) ? 5 : 2;
  // Position bits 0 to 2 decide every factor of the last group. Those above
  // the lane bits come from a count of beats.
  localparam integer COUNT_W = (LANE_BITS < 3) ? 3 - LANE_BITS : 1;
  // By position bits 2 to 0: the second operands that carry -j, and the W8
  // factor m of the outputs (W(128 m), 0 where -j is left for stage 10)
  localparam [7:0] FOLD_MASK = (PHASE == 1) ? 8'b1111_0000 : ((PHASE == 2) ? 8'b0000_1100 : 8'd0);
  localparam [23:0] FACTOR_TABLE = {3'd6, 3'd0, 3'd2, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0};

  // MARKERS
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [LATENCY-1:0] first_pipe_reg;
  reg [LATENCY-1:0] last_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
      first_pipe_reg <= {LATENCY{1'b0}};
      last_pipe_reg  <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], s_valid};
      first_pipe_reg <= {first_pipe_reg[LATENCY-2:0], s_first};
      last_pipe_reg  <= {last_pipe_reg[LATENCY-2:0], s_last};
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];
  assign m_first = first_pipe_reg[LATENCY-1];
  assign m_last  = last_pipe_reg[LATENCY-1];

  // BEAT POSITION
  // position bits 2 to 0 of lane 0 of the beat at the input
  wire [2:0] beat_pos;

  generate
    if (LANE_BITS < 3) begin : g_count
      reg [COUNT_W-1:0] count_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {COUNT_W{1'b0}};
        end else if (s_valid) begin
          count_reg <= count_reg + 1'b1;
        end
      end

      assign beat_pos = {count_reg, {LANE_BITS{1'b0}}};
    end else begin : g_no_count
      assign beat_pos = 3'd0;
    end
  endgenerate

  // BUTTERFLIES
  genvar pair;
  genvar side;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam integer OFFSET = pair % HALF;
      localparam integer LO = (pair / HALF) * 2 * HALF + OFFSET;
      localparam integer HI = LO + HALF;
      localparam [2:0] HI_LANE = HI[2:0];
      wire [2:0] hi_pos = beat_pos | HI_LANE;

      wire fold = FOLD_MASK[hi_pos];

      wire signed [SUM_W-1:0] a_re = {s_data[2*W*LO+W-1], s_data[2*W*LO+:W]};
      wire signed [SUM_W-1:0] a_im = {s_data[2*W*LO+2*W-1], s_data[2*W*LO+W+:W]};
      wire signed [SUM_W-1:0] c_re = {s_data[2*W*HI+W-1], s_data[2*W*HI+:W]};
      wire signed [SUM_W-1:0] c_im = {s_data[2*W*HI+2*W-1], s_data[2*W*HI+W+:W]};

      // a + c and a - c, or a - j c and a + j c with -j folded in
      reg signed [SUM_W-1:0] lo_re_reg;
      reg signed [SUM_W-1:0] lo_im_reg;
      reg signed [SUM_W-1:0] hi_re_reg;
      reg signed [SUM_W-1:0] hi_im_reg;

      always @(posedge clk) begin
        if (!fold) begin
          lo_re_reg <= a_re + c_re;
          lo_im_reg <= a_im + c_im;
          hi_re_reg <= a_re - c_re;
          hi_im_reg <= a_im - c_im;
        end else begin
          lo_re_reg <= a_re + c_im;
          lo_im_reg <= a_im - c_re;
          hi_re_reg <= a_re - c_im;
          hi_im_reg <= a_im + c_re;
        end
      end

      // Side 0 is the low point of the pair, side 1 the high one.
      for (side = 0; side < 2; side = side + 1) begin : g_side
        localparam integer POINT = (side == 0) ? LO : HI;
        wire signed [SUM_W-1:0] v_re = (side == 0) ? lo_re_reg : hi_re_reg;
        wire signed [SUM_W-1:0] v_im = (side == 0) ? lo_im_reg : hi_im_reg;
        wire signed [W-1:0] out_re;
        wire signed [W-1:0] out_im;

        if (USE_ROTATE != 0) begin : g_rotate
          localparam [2:0] POINT_LANE = POINT[2:0];
          wire [2:0] pos = beat_pos | POINT_LANE;
          reg  [2:0] m_reg;

          always @(posedge clk) begin
            m_reg <= FACTOR_TABLE[3*pos+:3];
          end

          bcpr_fft_dif_rotate #(
              .W(W)
          ) u_rotate (
              .clk      (clk),
              .m        (m_reg),
              .v_re     (v_re),
              .v_im     (v_im),
              .result_re(out_re),
              .result_im(out_im)
          );
        end else begin : g_halve
          wire signed [W-1:0] half_re;
          wire signed [W-1:0] half_im;
          reg signed  [W-1:0] half_re_reg;
          reg signed  [W-1:0] half_im_reg;

          bcpr_fft_round #(
              .IN_W (SUM_W),
              .SHIFT(1),
              .OUT_W(W)
          ) u_round_re (
              .value (v_re),
              .result(half_re)
          );

          bcpr_fft_round #(
              .IN_W (SUM_W),
              .SHIFT(1),
              .OUT_W(W)
          ) u_round_im (
              .value (v_im),
              .result(half_im)
          );

          always @(posedge clk) begin
            half_re_reg <= half_re;
            half_im_reg <= half_im;
          end

          assign out_re = half_re_reg;
          assign out_im = half_im_reg;
        end

        assign m_data[2*W*POINT+:2*W] = {out_im, out_re};
      end
    end
  endgenerate

endmodule
