// Radix-2 stage whose butterflies lie inside one beat
`include "bcpr_shared_defines.vh"

module bcpr_fft_beat_stage #(
    parameter integer LANES = 4,
    parameter integer W     = `BCPR_FFT_W,
    parameter integer HALF  = 1             // half-span in points, below LANES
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

  localparam integer SUM_W = W + 1;
  localparam integer PAIRS = LANES / 2;
  localparam integer SUM_BEAT_W = LANES * 2 * SUM_W;

  // MARKERS
  reg valid_reg;
  reg first_reg;
  reg last_reg;
  reg m_valid_reg;
  reg m_first_reg;
  reg m_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= 1'b0;
      first_reg   <= 1'b0;
      last_reg    <= 1'b0;
      m_valid_reg <= 1'b0;
      m_first_reg <= 1'b0;
      m_last_reg  <= 1'b0;
    end else begin
      valid_reg   <= s_valid;
      first_reg   <= s_first;
      last_reg    <= s_last;
      m_valid_reg <= valid_reg;
      m_first_reg <= first_reg;
      m_last_reg  <= last_reg;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_first = m_first_reg;
  assign m_last  = m_last_reg;

  // BUTTERFLIES
  // Sums and differences of all lanes, as the rounding reads them
  wire [SUM_BEAT_W-1:0] sum_data;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam integer OFFSET = pair % HALF;
      localparam integer LO = (pair / HALF) * 2 * HALF + OFFSET;
      localparam integer HI = LO + HALF;
      // The last group leaves -j on position 3 of every four after its first
      // stage, and its second stage folds that into the add and subtract.
      localparam integer QUARTER_TURN = ((HALF == 1) && (HI % 4 == 3)) ? 1 : 0;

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
        end else begin
          // a +- (-j) c
          lo_re_reg <= a_re + c_im;
          lo_im_reg <= a_im - c_re;
          hi_re_reg <= a_re - c_im;
          hi_im_reg <= a_im + c_re;
        end
      end

      assign sum_data[2*SUM_W*LO+:2*SUM_W] = {lo_im_reg, lo_re_reg};
      assign sum_data[2*SUM_W*HI+:2*SUM_W] = {hi_im_reg, hi_re_reg};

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
          .value (sum_data[2*SUM_W*LO+0+:SUM_W]),
          .result(lo_re)
      );

      bcpr_fft_round #(
          .IN_W (SUM_W),
          .SHIFT(1),
          .OUT_W(W)
      ) u_round_lo_im (
          .value (sum_data[2*SUM_W*LO+SUM_W+:SUM_W]),
          .result(lo_im)
      );

      bcpr_fft_round #(
          .IN_W (SUM_W),
          .SHIFT(1),
          .OUT_W(W)
      ) u_round_hi_re (
          .value (sum_data[2*SUM_W*HI+0+:SUM_W]),
          .result(hi_re)
      );

      bcpr_fft_round #(
          .IN_W (SUM_W),
          .SHIFT(1),
          .OUT_W(W)
      ) u_round_hi_im (
          .value (sum_data[2*SUM_W*HI+SUM_W+:SUM_W]),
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
