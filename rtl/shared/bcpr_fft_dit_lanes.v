// Inverse radix-2 stage with its butterflies inside one beat
`include "bcpr_shared_defines.vh"

module bcpr_fft_dit_lanes #(
    parameter integer LANES      = 4,
    parameter integer W          = `BCPR_IFFT_W,
    parameter integer HALF       = 1,             // half-span in points, below LANES
    parameter integer TRANSFORMS = 1              // transforms run in lockstep
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            s_valid,
    input  wire [TRANSFORMS*LANES*2*W-1:0] s_data,
    output wire                            m_valid,
    output wire [TRANSFORMS*LANES*2*W-1:0] m_data
);

  localparam integer SUM_W = W + 1;
  localparam integer PAIRS = TRANSFORMS * LANES / 2;

  reg valid_reg;
  reg m_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= 1'b0;
      m_valid_reg <= 1'b0;
    end else begin
      valid_reg   <= s_valid;
      m_valid_reg <= valid_reg;
    end
  end

  assign m_valid = m_valid_reg;

  // BUTTERFLIES
  // Of the second operands inside a beat, only the odd ones of half-span 2
  // take a factor, j.
  genvar pair;
  genvar part;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      // the lanes of transform t start at point t LANES
      localparam integer OFFSET = pair % HALF;
      localparam integer LO = (pair / HALF) * 2 * HALF + OFFSET;
      localparam integer HI = LO + HALF;
      localparam integer ROTATE = (HALF == 2 && OFFSET == 1) ? 1 : 0;

      wire signed [SUM_W-1:0] a_re = {s_data[2*W*LO+W-1], s_data[2*W*LO+:W]};
      wire signed [SUM_W-1:0] a_im = {s_data[2*W*LO+2*W-1], s_data[2*W*LO+W+:W]};
      wire signed [SUM_W-1:0] c_re = {s_data[2*W*HI+W-1], s_data[2*W*HI+:W]};
      wire signed [SUM_W-1:0] c_im = {s_data[2*W*HI+2*W-1], s_data[2*W*HI+W+:W]};
      reg signed  [SUM_W-1:0] sum_reg                                            [0:3];

      // a + c and a - c, or a + jc and a - jc with the j folded in
      always @(posedge clk) begin
        if (ROTATE == 0) begin
          sum_reg[0] <= a_re + c_re;
          sum_reg[1] <= a_im + c_im;
          sum_reg[2] <= a_re - c_re;
          sum_reg[3] <= a_im - c_im;
        end else begin
          sum_reg[0] <= a_re - c_im;
          sum_reg[1] <= a_im + c_re;
          sum_reg[2] <= a_re + c_im;
          sum_reg[3] <= a_im - c_re;
        end
      end

      // Parts 0 and 1 are the low point, 2 and 3 the high one, real first.
      for (part = 0; part < 4; part = part + 1) begin : g_part
        localparam integer POINT = (part < 2) ? LO : HI;
        wire [W-1:0] result;
        reg  [W-1:0] out_reg;

        bcpr_fft_round #(
            .IN_W (SUM_W),
            .SHIFT(1),
            .OUT_W(W)
        ) u_round (
            .value (sum_reg[part]),
            .result(result)
        );

        always @(posedge clk) begin
          out_reg <= result;
        end

        assign m_data[2*W*POINT+W*(part%2)+:W] = out_reg;
      end
    end
  endgenerate

endmodule
