// Radix-2 stage whose butterflies lie inside one beat
`include "bcpr_defines.vh"

module bcpr_fft_beat_stage #(
    parameter integer LANES   = 4,
    parameter integer W       = `BCPR_FFT_W,
    parameter integer HALF    = 1,            // half-span in points, below LANES
    parameter integer INVERSE = 0             // 0 forward DIF, 1 inverse DIT
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_valid,
    input  wire [LANES*2*W-1:0] s_data,
    input  wire                 s_first,
    input  wire                 s_last,
    output reg                  m_valid,
    output wire [LANES*2*W-1:0] m_data,
    output reg                  m_first,
    output reg                  m_last
);

  localparam integer SUM_W = W + 1;
  localparam integer PAIRS = LANES / 2;
  // the only twiddles inside a beat of four are W(0) = 1 and W(512) = -j
  localparam integer QUARTER = `BCPR_NFFT / 4;

  // MARKERS
  reg valid_reg;
  reg first_reg;
  reg last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      first_reg <= 1'b0;
      last_reg  <= 1'b0;
      m_valid   <= 1'b0;
      m_first   <= 1'b0;
      m_last    <= 1'b0;
    end else begin
      valid_reg <= s_valid;
      first_reg <= s_first;
      last_reg  <= s_last;
      m_valid   <= valid_reg;
      m_first   <= first_reg;
      m_last    <= last_reg;
    end
  end

  // BUTTERFLIES
  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam integer OFFSET = pair % HALF;
      localparam integer LO = (pair / HALF) * 2 * HALF + OFFSET;
      localparam integer HI = LO + HALF;
      localparam integer QUARTER_TURN = ((OFFSET * `BCPR_NFFT / 2 / HALF) == QUARTER) ? 1 : 0;

      wire signed [SUM_W-1:0] a_re = {s_data[2*W*LO+W-1], s_data[2*W*LO+:W]};
      wire signed [SUM_W-1:0] a_im = {s_data[2*W*LO+2*W-1], s_data[2*W*LO+W+:W]};
      wire signed [SUM_W-1:0] c_re = {s_data[2*W*HI+W-1], s_data[2*W*HI+:W]};
      wire signed [SUM_W-1:0] c_im = {s_data[2*W*HI+2*W-1], s_data[2*W*HI+W+:W]};

      reg signed  [SUM_W-1:0] lo_re_reg;
      reg signed  [SUM_W-1:0] lo_im_reg;
      reg signed  [SUM_W-1:0] hi_re_reg;
      reg signed  [SUM_W-1:0] hi_im_reg;

      // sums and differences with the trivial twiddle folded in
      always @(posedge clk) begin
        if (QUARTER_TURN == 0) begin
          lo_re_reg <= a_re + c_re;
          lo_im_reg <= a_im + c_im;
          hi_re_reg <= a_re - c_re;
          hi_im_reg <= a_im - c_im;
        end else if (INVERSE == 0) begin
          // (a - c) (-j)
          lo_re_reg <= a_re + c_re;
          lo_im_reg <= a_im + c_im;
          hi_re_reg <= a_im - c_im;
          hi_im_reg <= c_re - a_re;
        end else begin
          // a +- j c
          lo_re_reg <= a_re - c_im;
          lo_im_reg <= a_im + c_re;
          hi_re_reg <= a_re + c_im;
          hi_im_reg <= a_im - c_re;
        end
      end

      wire signed [W-1:0] lo_re;
      wire signed [W-1:0] lo_im;
      wire signed [W-1:0] hi_re;
      wire signed [W-1:0] hi_im;
      reg signed  [W-1:0] lo_re_out_reg;
      reg signed  [W-1:0] lo_im_out_reg;
      reg signed  [W-1:0] hi_re_out_reg;
      reg signed  [W-1:0] hi_im_out_reg;

      bcpr_fft_round #(
          .IN_W (SUM_W),
          .SHIFT(1),
          .OUT_W(W)
      ) u_round_lo_re (
          .value (lo_re_reg),
          .result(lo_re)
      );

      bcpr_fft_round #(
          .IN_W (SUM_W),
          .SHIFT(1),
          .OUT_W(W)
      ) u_round_lo_im (
          .value (lo_im_reg),
          .result(lo_im)
      );

      bcpr_fft_round #(
          .IN_W (SUM_W),
          .SHIFT(1),
          .OUT_W(W)
      ) u_round_hi_re (
          .value (hi_re_reg),
          .result(hi_re)
      );

      bcpr_fft_round #(
          .IN_W (SUM_W),
          .SHIFT(1),
          .OUT_W(W)
      ) u_round_hi_im (
          .value (hi_im_reg),
          .result(hi_im)
      );

      always @(posedge clk) begin
        lo_re_out_reg <= lo_re;
        lo_im_out_reg <= lo_im;
        hi_re_out_reg <= hi_re;
        hi_im_out_reg <= hi_im;
      end

      assign m_data[2*W*LO+:2*W] = {lo_im_out_reg, lo_re_out_reg};
      assign m_data[2*W*HI+:2*W] = {hi_im_out_reg, hi_re_out_reg};
    end
  endgenerate

endmodule
